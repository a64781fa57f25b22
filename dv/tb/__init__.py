# ============================================================================
# __init__.py : Chambal-PCU testbench environment
# ============================================================================

from .agents import (CORES_PER_CLUSTER, NUM_CLUSTERS, NUM_CORES, NUM_EVENTS,
                     NUM_SENSORS, CoreAgent, SensorAgent, pack, unpack)
from .apb import ApbAgent, ApbTransfer
from .clocking import CLOCK_PERIOD_PS, EPOCH_CYCLES, ClockReset, WatchdogExpired
from .env import ChbEnv, ChbTest, Tb, test
from .monitors import PortMonitor, Scoreboard
from .responders import (AFTER_RESET, DOUBLE, LATE, MISS_FIRST, NEVER, NORMAL, STUCK,
                         CoreRegulatorResponder, Handshake, PllResponder, RegulatorResponder)
from .scoreboards import DvfsScoreboard, FastPathScoreboard, IrqScoreboard, ReleaseChecker
from .telemetry import TelemetryScoreboard

__all__ = [
    "AFTER_RESET", "CLOCK_PERIOD_PS", "CORES_PER_CLUSTER", "DOUBLE", "EPOCH_CYCLES", "LATE",
    "MISS_FIRST", "NEVER", "NORMAL", "NUM_CLUSTERS", "NUM_CORES", "NUM_EVENTS", "NUM_SENSORS", "STUCK",
    "ApbAgent", "ApbTransfer", "ChbEnv", "ChbTest", "ClockReset", "CoreAgent",
    "CoreRegulatorResponder", "DvfsScoreboard",
    "FastPathScoreboard", "Handshake", "IrqScoreboard", "PllResponder", "PortMonitor",
    "RegulatorResponder", "ReleaseChecker", "Scoreboard", "SensorAgent", "Tb",
    "TelemetryScoreboard", "WatchdogExpired", "pack", "test", "unpack",
]
