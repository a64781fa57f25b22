# ============================================================================
# scoreboards.py : fast-path, release, DVFS and interrupt scoreboards
# ============================================================================

from model.dvfs import NUM_CLUSTERS as DVFS_CLUSTERS
from model.dvfs import (FREQ, TICK_SHIFT, TIMER_MAX, VOLT, DvfsModel, OrderingChecker,
                        dvfs_settings_from)
from model.fast_path import NUM_CLUSTERS, FastPathModel, SlotTimer, fast_path_settings
from model.regs import (IRQ_ALL, IRQ_LIMIT_OVERRUN, IRQ_LNS_OVERFLOW, IRQ_LOG_DROP, IRQ_LOG_LEVEL,
                        IRQ_SOURCES)

from .clocking import EPOCH_CYCLES
from .failures import FailureTally
from .monitors import Scoreboard
from .stages import EpochStages

# Register fields that feed the fast-path settings
FAST_PATH_FIELDS = {
    "MARGIN_DEBOUNCE": [("DEBOUNCE", "debounce")],
    "DROOP_LEVEL": [("WARN_LEVEL", "warn_level"), ("CRIT_LEVEL", "crit_level"),
                    ("EXT_LEVEL", "ext_level")],
    "DROOP_TIMING": [("HOLD", "hold"), ("DWELL", "dwell")],
    "DROOP_SLOT": [("SLOT_LEN", "slot_len")],
    "THERMAL_CTRL": [("FILTER_SHIFT", "filter_shift"), ("EXT_IN_ENABLE", "ext_in_enable"),
                     ("EXT_OUT_SELECT", "ext_out_select"), ("INVALID_LIMIT", "invalid_limit")],
    "THERMAL_HOT": [("SET", "hot_set"), ("CLEAR", "hot_clear")],
    "THERMAL_CRIT": [("SET", "crit_set"), ("CLEAR", "crit_clear")],
}


class FastPathScoreboard(Scoreboard):
    """Steps the fast-path model beside the design and compares every cycle.

    Compared per cycle: the issue-throttle code of every core, clock stretch
    and the external throttle output. Settings follow the APB writes the
    design accepted, from the cycle after the access phase. The limit source
    of the external output comes from the stage model of the interrupt
    scoreboard.
    """

    def attach(self, tb):
        self.tb = tb
        self.model = FastPathModel()
        self.enabled = True
        self.apb_seen = 0
        self.clear_next = 0
        self.fault_source = None
        self.limit_source = None
        self.dvfs_fault_source = None
        self.ext_out_open = 0
        self.history = []
        tb.clock.checkers.append(self._check)

    def start(self):
        """Compare from now on. The model itself runs from reset, so earlier mismatches stay."""
        self.enabled = True

    def _check(self, cycle):
        tb = self.tb
        if not self.enabled:
            return
        if tb.clock.in_reset:
            self.model.settings = fast_path_settings()
            self.model.reset()
            self.clear_next = 0
            self.apb_seen = len(tb.apb.transfers)
            return
        ports = tb.ports
        model = self.model

        # Outputs of this cycle
        expected_throttle = model.throttle_codes()
        expected_stretch = sum(bit << cluster for cluster, bit in enumerate(model.stretch))
        self.compared += 1
        # The external output is not compared in a cycle whose limit source the stage model
        # leaves open, because that window average is too close to its limit to call.
        if model.ext_out is None:
            self.ext_out_open += 1
        differs = [kind for kind, wrong in (
            ("issue throttle differs", ports.throttle != expected_throttle),
            ("clock stretch differs", ports.stretch != expected_stretch),
            ("external throttle output differs", model.ext_out not in (None, ports.ext_out)))
            if wrong]
        for kind in differs:
            self.fail(kind, f"cycle {cycle} (epoch cycle {tb.epoch_cycle(cycle)}): throttle "
                            f"{self._clusters(ports.throttle)} expected "
                            f"{self._clusters(expected_throttle)}, stretch {ports.stretch:02x} "
                            f"expected {expected_stretch:02x}, ext_out {ports.ext_out} expected "
                            f"{model.ext_out}")

        self.history.append((cycle, self.status_snapshot()))
        if len(self.history) > 64:
            self.history.pop(0)

        # Step with the inputs of this cycle
        fault = self.fault_source(cycle) if self.fault_source else None
        limit = self.limit_source(cycle) if self.limit_source else 0
        dvfs_fault = self.dvfs_fault_source(cycle) if self.dvfs_fault_source else 0
        model.step(tb.cores.margin, tb.sensors.code, tb.sensors.valid, tb.sensors.ext_throttle,
                   fault=fault, limit_exceeded=limit, dvfs_fault=dvfs_fault,
                   sensor_clear=self.clear_next)

        # Settings written in this cycle apply from the next
        self.clear_next = 0
        transfers = tb.apb.transfers
        while self.apb_seen < len(transfers):
            transfer = transfers[self.apb_seen]
            self.apb_seen += 1
            if transfer.write and transfer.effective:
                self._apply(transfer.addr, transfer.wdata)

    def status_snapshot(self):
        model = self.model
        status = {
            "temperature": [sensor.temperature for sensor in model.sensors],
            "hot": model.hot(),
            "critical": model.critical(),
            "invalid": [sensor.invalid_latch for sensor in model.sensors],
            "warning": list(model.warning),
            "emergency": model.emergency(),
            "event_end": model.event_end(),
            "level": list(model.level),
            "stretch": list(model.stretch),
            "ext_active": model.ext_active,
            "last_event": list(model.last_event),
            "event_start": model.event_start_now(),
        }
        previous = self.history[-1][1] if self.history else None
        for name in ("hot", "critical", "invalid"):
            rose = previous is not None and any(now and not before for now, before
                                                in zip(status[name], previous[name]))
            status[name + "_rise"] = int(rose)
        return status

    @staticmethod
    def words(status):
        """Register words of the fast-path status registers."""
        def bits(values, shift=0):
            return sum(int(bit) << (index + shift) for index, bit in enumerate(values))

        result = {
            "MARGIN_STATE": bits(status["warning"]) | bits(status["emergency"], 8)
            | bits(status["event_end"], 16),
            "DROOP_LEVEL_STATE": sum(level << (4 * n) for n, level in enumerate(status["level"])),
            "DROOP_STRETCH": bits(status["stretch"]),
            "THERMAL_STATE": bits(status["hot"]) | bits(status["critical"], 8)
            | bits(status["invalid"], 16) | status["ext_active"] << 24 | status["hot_rise"] << 25
            | status["critical_rise"] << 26 | status["invalid_rise"] << 27,
            "SENSOR_INVALID": bits(status["invalid"]),
        }
        for n in range(NUM_CLUSTERS):
            start, minimum = status["last_event"][n]
            result[f"MARGIN_LAST_EVENT{n}"] = (start << 6) | minimum
            result[f"THERMAL_TEMP{n}"] = status["temperature"][n]
        return result

    def status_at(self, cycle):
        """Model status as it was in `cycle` (kept for the last 64 cycles)."""
        for when, status in self.history:
            if when == cycle:
                return status
        raise KeyError(f"no model status for cycle {cycle}")

    @staticmethod
    def _clusters(codes):
        return "".join(str(codes[cluster * 4]) if len(set(codes[cluster * 4:cluster * 4 + 4])) == 1
                       else "?" for cluster in range(NUM_CLUSTERS))

    def _apply(self, address, data):
        regs = self.tb.regs
        if address not in regs.by_address:
            return
        register = regs.by_address[address]
        settings = self.model.settings
        if register.name.startswith("MARGIN_THRESHOLD"):
            cluster = int(register.name[len("MARGIN_THRESHOLD"):])
            settings["warn_threshold"][cluster] = register.get_field(data, "WARN")
            settings["emerg_threshold"][cluster] = register.get_field(data, "EMERG")
        elif register.name in FAST_PATH_FIELDS:
            for field_name, key in FAST_PATH_FIELDS[register.name]:
                settings[key] = register.get_field(data, field_name)
        elif register.name == "SENSOR_INVALID":
            self.clear_next = data & 0xFF


class ReleaseChecker(Scoreboard):
    """Port-level release rules, independent of the model.

    Every core of a cluster shows one code. A code falls by exactly one and
    only in the cycle after a visit of its cluster, so no two clusters step
    in the same slot. The slots are followed from DROOP_SLOT writes.
    """

    def attach(self, tb):
        self.tb = tb
        self.slots = SlotTimer()
        self.slot_len = 8
        self.previous = None
        self.visited = None
        self.apb_seen = 0
        self.steps = 0
        self.enabled = True
        tb.clock.checkers.append(self._check)

    def start(self):
        self.enabled = True

    def _check(self, cycle):
        tb = self.tb
        if not self.enabled:
            return
        if tb.clock.in_reset:
            self.slots = SlotTimer()
            self.slot_len = 8
            self.previous = None
            self.visited = None
            self.apb_seen = len(tb.apb.transfers)
            return
        codes = tb.ports.throttle
        levels = []
        for cluster in range(NUM_CLUSTERS):
            group = codes[cluster * 4:cluster * 4 + 4]
            if len(set(group)) != 1:
                self.fail("cores of a cluster disagree",
                          f"cycle {cycle}: cluster {cluster} cores {group}")
            levels.append(group[0])
        self.compared += 1
        if self.previous is not None:
            for cluster in range(NUM_CLUSTERS):
                before, after = self.previous[cluster], levels[cluster]
                if after < before:
                    self.steps += 1
                    if before - after != 1:
                        self.fail("release step larger than one",
                                  f"cycle {cycle}: cluster {cluster} fell {before} -> {after}")
                    if self.visited != cluster:
                        self.fail("release outside its slot",
                                  f"cycle {cycle}: cluster {cluster} fell {before} -> {after}, "
                                  f"last visit {self.visited}")
        self.previous = levels
        self.visited = self.slots.index if self.slots.start else None
        self.slots.step(self.slot_len)

        transfers = tb.apb.transfers
        while self.apb_seen < len(transfers):
            transfer = transfers[self.apb_seen]
            self.apb_seen += 1
            if transfer.write and transfer.effective and transfer.addr == 0x148:
                self.slot_len = transfer.wdata & 0xFF


class DvfsScoreboard(Scoreboard):
    """Steps the DVFS model beside the design and checks port ordering.

    The model takes its caps from the fast-path scoreboard when one is
    running, and its settings from the active register copies.
    """

    def attach(self, tb, fast_path=None):
        self.tb = tb
        self.fast_path = fast_path
        self.model = DvfsModel()
        self.ordering_failures = FailureTally(self.get_name())
        self.ordering = OrderingChecker(self.ordering_failures)
        self.ack_history = [(0, 0), (0, 0)]
        self.clear_next = 0
        self.apb_seen = 0
        self.previous_settings = None
        self.table_commits = 0
        self.stale_cluster = None
        self.compare_model = True
        self.stuck_now = [0] * 8
        self.fault_now = 0
        self.commit_hold = False
        self.history = []
        self.timeout_history = []
        self.requests_prev = (0, 0)
        self.adopted = 0
        self.enabled = True
        tb.clock.checkers.append(self._check)

    # The DVFS checker runs first in a cycle, so the fast-path scoreboard
    # reads these flags as they were before the model stepped.
    def stuck_flags(self, cycle):
        return self.stuck_now if self.enabled else None

    def fault_flag(self, cycle):
        return self.fault_now if self.enabled else 0

    def start(self, compare_model=True, follow=False):
        """Compare from now on. The model itself runs from reset, so earlier mismatches stay.

        With the limit controller posting targets the model cannot follow
        the source targets, so such runs check the ordering alone, and model
        mismatches recorded before the call are dropped. With `follow` set the
        model takes every new request from the ports and models the rest.
        """
        if not compare_model:
            self.failures = FailureTally(self.get_name())
        self.compare_model = compare_model
        self.model.follow = follow
        self.enabled = True

    def _check(self, cycle):
        tb = self.tb
        if not self.enabled:
            return
        if tb.clock.in_reset:
            self.model.reset()
            self.ordering.reset()
            self.clear_next = 0
            self.apb_seen = len(tb.apb.transfers)
            self.previous_settings = dvfs_settings_from(tb.regs)
            self.table_commits = tb.regs.table_commits
            self.stale_cluster = None
            self.stuck_now = [0] * 8
            self.fault_now = 0
            self.commit_hold = False
            self.requests_prev = (0, 0)
            self.ack_history.append((tb.regulators.ack_word(), tb.plls.ack_word()))
            self.ack_history.pop(0)
            return
        dut = tb.dut
        volt_req = int(dut.volt_req.value)
        freq_req = int(dut.freq_req.value)
        volt_target = int(dut.volt_target.value)
        volt_slew = int(dut.volt_slew.value)
        freq_ratio = int(dut.freq_ratio.value)
        volt_done = tb.regulators.ack_word()
        freq_lock = tb.plls.ack_word()
        settings = self._settings()
        timeouts = (settings["volt_timeout"], settings["pll_timeout"])
        if not self.timeout_history or self.timeout_history[-1][1:] != timeouts:
            self.timeout_history.append((cycle, *timeouts))

        # Ordering on the ports
        self.ordering.cycle(cycle, self.previous_settings, volt_req, volt_target, freq_req,
                            freq_ratio, volt_done, freq_lock, table_now=settings,
                            stale=self.stale_cluster)
        self.compared += 1

        # New requests of a follower come from the ports
        if self.model.follow:
            self._adopt(cycle, volt_req, volt_target, volt_slew, freq_req, freq_ratio)
        self.requests_prev = (volt_req, freq_req)

        # Model against the ports
        expected = self.model.ports()
        seen = (volt_req, volt_target, volt_slew, freq_req, freq_ratio)
        if self.compare_model and seen != expected:
            self.fail("cluster ports differ from the model",
                      f"cycle {cycle} (local {cycle - tb.clock.release_cycle}): "
                      f"volt_req {volt_req:02x}/{expected[0]:02x} target {volt_target:016x}/"
                      f"{expected[1]:016x} slew {volt_slew:06x}/{expected[2]:06x} "
                      f"freq_req {freq_req:02x}/{expected[3]:02x} ratio {freq_ratio:016x}/"
                      f"{expected[4]:016x}")

        # Step with this cycle's inputs
        volt_sync, freq_sync = self.ack_history[0]
        if self.fast_path is not None and self.fast_path.enabled:
            fast = self.fast_path.model
            critical, hot, ext_active = fast.critical(), fast.hot(), fast.ext_active
        else:
            critical, hot, ext_active = [0] * 8, [0] * 8, 0
        self.history.append((cycle, self.status_snapshot()))
        if len(self.history) > 64:
            self.history.pop(0)
        self.stuck_now = self.model.stuck()
        self.fault_now = self.model.any_fault()
        # Without the model in step, the hold is read from the requests on the ports
        if self.compare_model:
            self.commit_hold = self.model.commit_hold()
        else:
            self.commit_hold = self.ordering.hold_in_flight()
        table_loaded = tb.regs.table_commits != self.table_commits
        self.table_commits = tb.regs.table_commits
        visit = cycle - tb.clock.release_cycle
        self.stale_cluster = visit % DVFS_CLUSTERS if table_loaded and visit >= 2 else None
        self.model.step(cycle - tb.clock.release_cycle, settings, volt_sync, freq_sync,
                        critical, hot, ext_active, fault_clear=self.clear_next,
                        commit_pending=tb.regs.table_pending_in(cycle),
                        epoch_last=tb.clock.epoch_cycle(cycle) == EPOCH_CYCLES - 1,
                        table_loaded=table_loaded)
        self.ack_history.append((volt_done, freq_lock))
        self.ack_history.pop(0)
        self.previous_settings = settings

        self.clear_next = 0
        transfers = tb.apb.transfers
        while self.apb_seen < len(transfers):
            transfer = transfers[self.apb_seen]
            self.apb_seen += 1
            if transfer.write and transfer.effective and transfer.addr == 0x914:
                self.clear_next = transfer.wdata & 0xFF

    def _adopt(self, cycle, volt_req, volt_target, volt_slew, freq_req, freq_ratio):
        visit = cycle - self.tb.clock.release_cycle - 1
        volt_rise = volt_req & ~self.requests_prev[0]
        freq_rise = freq_req & ~self.requests_prev[1]
        for cluster, state in enumerate(self.model.clusters):
            if volt_rise >> cluster & 1 and not state.volt_req:
                payload = (volt_target >> (8 * cluster) & 0xFF, volt_slew >> (3 * cluster) & 0x7)
                self.adopted += self.model.adopt(visit, cluster, VOLT, payload)
            elif freq_rise >> cluster & 1 and not state.freq_req:
                payload = (freq_ratio >> (8 * cluster) & 0xFF,)
                self.adopted += self.model.adopt(visit, cluster, FREQ, payload)

    def status_snapshot(self):
        """DVFS status register words as the model has them in this cycle."""
        model = self.model
        ratio = vcode = busy = fault = stuck = 0
        for cluster, state in enumerate(model.clusters):
            ratio |= state.ratio << (8 * cluster)
            vcode |= state.vlow << (8 * cluster)
            pending = state.volt_req or state.freq_req or state.drain is not None
            busy |= int(bool(pending)) << cluster
            fault |= int(state.fault) << cluster
            stuck |= int(state.stuck) << cluster
        return {
            "DVFS_RATIO_LO": ratio & 0xFFFF_FFFF,
            "DVFS_RATIO_HI": ratio >> 32,
            "DVFS_VCODE_LO": vcode & 0xFFFF_FFFF,
            "DVFS_VCODE_HI": vcode >> 32,
            "DVFS_STATE": busy | (fault << 8) | (stuck << 16) | (model.timeout_pulse << 24)
            | (model.fault_rise << 25),
        }

    def status_at(self, cycle):
        for when, status in self.history:
            if when == cycle:
                return status
        raise KeyError(f"no DVFS model status for cycle {cycle}")

    def _settings(self):
        key = (self.tb.regs.commits, self.tb.clock.reset_count)
        if key != getattr(self, "_settings_key", None):
            self._settings_key = key
            self._settings_value = dvfs_settings_from(self.tb.regs)
        return self._settings_value

    def timeouts_in_force(self, start, end):
        """Timeout settings (volt, pll) active at any cycle from `start` to `end`."""
        found = []
        for index, (cycle, volt, pll) in enumerate(self.timeout_history):
            following = self.timeout_history[index + 1][0] if index + 1 < len(self.timeout_history) else None
            if cycle <= end and (following is None or following > start):
                found.append((volt, pll))
        return found

    def request_bounds(self):
        """Every request is high for at most N x 2^K x (Bt + 1) cycles, B the largest in force."""
        now = self.tb.cycle

        def cycles(bound):
            ticks = min(-(-bound >> TICK_SHIFT), TIMER_MAX)
            return DVFS_CLUSTERS * (ticks + 1) << TICK_SHIFT

        for responder in (self.tb.regulators, self.tb.plls):
            for shake in responder.log:
                if shake.req_cycle is None:
                    continue
                end = shake.req_fall_cycle if shake.req_fall_cycle is not None else now
                in_force = self.timeouts_in_force(shake.req_cycle - 1, end)
                if not in_force:
                    continue
                if responder is self.tb.regulators:
                    bound = cycles(max(volt for volt, _ in in_force) + (255 << shake.payload[1]))
                else:
                    bound = cycles(max(pll for _, pll in in_force))
                self.compare(f"{responder.get_name()} request of cluster {shake.cluster} at cycle "
                             f"{shake.req_cycle} high {end - shake.req_cycle} cycles, bound {bound}",
                             end - shake.req_cycle <= bound, True, kind="request longer than its bound")

    def report(self):
        self.request_bounds()
        for line in self.ordering_failures.details[:20]:
            self.logger.error(line)
        return self.ordering_failures.lines() + super().report()


STATUS_MASK  = IRQ_ALL
LNS_MASK     = 0x3
COUNT_MAX    = 0xFFFF
STATUS_READS = {0x010: "IRQ_STATUS", 0x018: "LNS_STATUS"}
STATUS_BITS  = 32
IRQ_NAMES    = ("DROOP_END", "EMERGENCY", "HOT", "CRITICAL", "SENSOR_INVALID", "POWER_OVERRUN",
                "LIMIT_OVERRUN", "LIMIT_EXCEEDED", "DVFS_FAULT", "DVFS_TIMEOUT", "LNS_OVERFLOW",
                "LNS_UNDERFLOW", "LOG_LEVEL", "LOG_DROP")
LNS_NAMES    = ("OVERFLOW", "UNDERFLOW")


def status_kind(name, bit):
    """Failure kind of one status bit, such as `IRQ_STATUS bit 7 (LIMIT_EXCEEDED) differs`."""
    names = LNS_NAMES if name == "LNS_STATUS" else IRQ_NAMES
    label = names[bit] if bit < len(names) else "reserved"
    return f"{name} bit {bit} ({label}) differs"


class IrqScoreboard(Scoreboard):
    """IRQ_STATUS, LNS_STATUS, the irq pin and the event counters.

    Sources come from the fast-path, DVFS and telemetry models of the same
    cycle and from the power and limit runs of `EpochStages`. Neither stage
    can overrun with its fixed request list, so POWER_OVERRUN and its counter
    stay 0, and so do LIMIT_OVERRUN and its counter unless a test starves the
    limit stage. A stage source whose value the model cannot tell leaves its
    bit open, and an open bit is not compared until a clear or a status read
    settles it. Every status read is compared on its known bits, and the pin
    in every cycle in which no open bit is enabled.
    """

    def attach(self, tb):
        self.tb = tb
        self.enabled = True
        self.history = []
        self.stages = EpochStages(tb)
        self.pin_open = 0
        self._reset_state()
        tb.clock.checkers.append(self._check)

    def _reset_state(self):
        self.status = 0
        self.open = 0
        self.lns_status = 0
        self.lns_open = 0
        self.opened = {}
        self.enable = 0
        self.irq = 0
        self.previous_emergency = [0] * NUM_CLUSTERS
        self.droop_count = [0] * NUM_CLUSTERS
        self.timeout_count = 0
        self.limit_overruns = 0
        self.stages.reset()
        self.apb_seen = len(self.tb.apb.transfers)

    def start(self):
        self.enabled = True

    def limit_exceeded(self, cycle):
        """Limit source of the external output, open while the stages are not followed."""
        return self.stages.limit_exceeded(cycle) if self.enabled else None

    def words(self):
        result = {
            "IRQ_STATUS": self.status,
            "IRQ_STATUS_OPEN": self.open,
            "IRQ_ENABLE": self.enable,
            "LNS_STATUS": self.lns_status,
            "LNS_STATUS_OPEN": self.lns_open,
            "DVFS_TIMEOUT_COUNT": self.timeout_count,
            "POWER_OVERRUN_COUNT": 0,
            "LIMIT_OVERRUN_COUNT": self.limit_overruns,
        }
        for cluster in range(NUM_CLUSTERS):
            result[f"DROOP_COUNT{cluster}"] = self.droop_count[cluster]
        return result

    def status_at(self, cycle):
        for when, words in self.history:
            if when == cycle:
                return words
        raise KeyError(f"no interrupt model state for cycle {cycle}")

    def settle(self, name, setup, value):
        """Take the open bits of a status read, either value being allowed.

        A bit is settled only when no open source has fired since the setup
        phase, so the read shows everything that can set it.
        """
        shift = IRQ_LNS_OVERFLOW if name == "LNS_STATUS" else 0
        now = self.lns_open if name == "LNS_STATUS" else self.open
        bits = self.status_at(setup)[f"{name}_OPEN"] & now
        for bit in range(IRQ_SOURCES):
            if not bits >> bit & 1 or self.opened.get(bit + shift, setup) >= setup:
                continue
            if name == "LNS_STATUS":
                self.lns_open &= ~(1 << bit)
                self.lns_status |= value & 1 << bit
            else:
                self.open &= ~(1 << bit)
                self.status |= value & 1 << bit

    def _compare_read(self, name, transfer):
        setup = transfer.cycle - 1
        words = next((words for when, words in self.history if when == setup), None)
        if words is None:
            return
        known = ~words[f"{name}_OPEN"]
        seen, expected = transfer.rdata & known, words[name] & known
        self.compared += 1
        for bit in range(STATUS_BITS):
            if (seen ^ expected) >> bit & 1:
                self.fail(status_kind(name, bit), f"{name} read in cycle {transfer.cycle}: seen "
                                                  f"0x{seen:04x}, expected 0x{expected:04x}")
        self.settle(name, setup, transfer.rdata)

    def summary(self):
        stages = self.stages
        certain, unknown = stages.posted
        self.logger.info(f"{stages.limit_runs} limit runs modelled, {certain} stage sources "
                         f"certain and {unknown} open, irq open in {self.pin_open} cycles, "
                         f"ext_throttle_out open in {self.tb.fast_path.ext_out_open} cycles")

    def report(self):
        self.summary()
        return super().report()

    def _check(self, cycle):
        tb = self.tb
        if not self.enabled:
            return
        if tb.clock.in_reset:
            self._reset_state()
            return

        # Pin and register state of this cycle
        if self.irq is None:
            self.pin_open += 1
        else:
            self.compare(f"irq in cycle {cycle}", tb.ports.irq, self.irq, kind="irq pin differs")
        self.history.append((cycle, self.words()))
        if len(self.history) > 64:
            self.history.pop(0)

        # Sources of this cycle
        fast = tb.fast_path.history[-1][1]
        dvfs = tb.dvfs.history[-1][1]["DVFS_STATE"]
        event_end = fast["event_end"]
        sources = int(any(event_end))
        rises = [now and not before for now, before in zip(fast["emergency"], self.previous_emergency)]
        sources |= int(any(rises)) << 1
        sources |= fast["hot_rise"] << 2 | fast["critical_rise"] << 3 | fast["invalid_rise"] << 4
        sources |= (dvfs >> 25 & 1) << 8 | (dvfs >> 24 & 1) << 9
        log_level, log_drop = tb.telemetry.sources if tb.telemetry.enabled else (0, 0)
        sources |= log_level << IRQ_LOG_LEVEL | log_drop << IRQ_LOG_DROP
        stage_sources, stage_open = self.stages.step(cycle)
        sources |= stage_sources
        for bit in range(IRQ_SOURCES):
            if stage_open >> bit & 1:
                self.opened[bit] = cycle
        self.previous_emergency = fast["emergency"]

        # Writes accepted in this cycle
        clear_status = clear_lns = 0
        enable = self.enable
        clear_counts = set()
        transfers = tb.apb.transfers
        while self.apb_seen < len(transfers):
            transfer = transfers[self.apb_seen]
            self.apb_seen += 1
            if not transfer.effective:
                continue
            if not transfer.write:
                if transfer.addr in STATUS_READS:
                    self._compare_read(STATUS_READS[transfer.addr], transfer)
                continue
            if transfer.addr == 0x010:
                clear_status = transfer.wdata & STATUS_MASK
            elif transfer.addr == 0x014:
                enable = transfer.wdata & STATUS_MASK
            elif transfer.addr == 0x018:
                clear_lns = transfer.wdata & LNS_MASK
            elif 0x040 <= transfer.addr <= 0x05C or transfer.addr in (0x060, 0x068):
                clear_counts.add(transfer.addr)

        # Next cycle. The pin follows the status and enable of this cycle.
        if self.status & self.enable:
            self.irq = 1
        else:
            self.irq = None if self.open & self.enable else 0
        self.status = (self.status & ~clear_status) | sources
        self.open = ((self.open & ~clear_status) | stage_open) & ~self.status
        lns_sources = sources >> IRQ_LNS_OVERFLOW & LNS_MASK
        lns_open = stage_open >> IRQ_LNS_OVERFLOW & LNS_MASK
        self.lns_status = (self.lns_status & ~clear_lns) | lns_sources
        self.lns_open = ((self.lns_open & ~clear_lns) | lns_open) & ~self.lns_status
        self.enable = enable
        for cluster in range(NUM_CLUSTERS):
            if 0x040 + 4 * cluster in clear_counts:
                self.droop_count[cluster] = 0
            else:
                self.droop_count[cluster] = min(COUNT_MAX, self.droop_count[cluster] + event_end[cluster])
        if 0x060 in clear_counts:
            self.timeout_count = 0
        else:
            self.timeout_count = min(COUNT_MAX, self.timeout_count + (dvfs >> 24 & 1))
        if 0x068 in clear_counts:
            self.limit_overruns = 0
        else:
            self.limit_overruns = min(COUNT_MAX, self.limit_overruns
                                      + (stage_sources >> IRQ_LIMIT_OVERRUN & 1))
