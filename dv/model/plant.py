# ============================================================================
# plant.py : die power, thermal and supply plant
# ============================================================================

from dataclasses import dataclass

import numpy as np

# ============================================================================
# Constants
# ============================================================================
NUM_CORES         = 32
NUM_CLUSTERS      = 8
CORES_PER_CLUSTER = 4
NUM_EVENTS        = 8
NUM_OP_POINTS     = 16
BOOT_RATIO        = 16
BOOT_VCODE        = 64
BOOT_CORE_VCODE   = 64
EPOCH_SECONDS     = 1.0e-6
RATIO_HZ          = 100.0e6
INC_MAX           = 7

# Supply check failure kinds
RAIL_BELOW_NEED = "rail below need"
CORE_BELOW_NEED = "core below need plus trim"
CORE_ABOVE_RAIL = "core above rail less dropout"

# Increments are driven in 32 blocks of 8 cycles at the start of the epoch and
# held at 0 for the rest. Every window of 320 cycles that closes in cycles
# 288 to 319 then holds exactly the increments of its own epoch, whatever the
# accumulator's visit order.
BLOCK_CYCLES  = 8
ACTIVE_BLOCKS = 32
ACTIVE_CYCLES = BLOCK_CYCLES * ACTIVE_BLOCKS


@dataclass
class PlantConfig:
    # Peak event rates per core cycle at full activity, and the relative
    # spread of each core's activity from epoch to epoch
    peak_rate: tuple      = (0.40, 0.30, 0.25, 0.20, 0.15, 0.10, 0.08, 0.05)
    activity_noise: float = 0.0

    # Event energy at 1 V, mantissa x 2^shift in units of energy_unit
    mantissa: tuple       = (8, 12, 10, 9, 15, 11, 13, 9)
    shift: tuple          = (0, 0, 1, 1, 1, 2, 2, 3)
    energy_unit: float    = 2.0 ** -35

    # V = (code + volt_offset) x 2^volt_exponent
    volt_offset: int      = 64
    volt_exponent: int    = -7

    # Leakage log2 P = leak_a + leak_b x thermal code + leak_c x voltage code
    leak_a: float         = -6.5
    leak_b: float         = 6.375 / 1024
    leak_c: float         = 40.0 / 1024

    # Thermal RC per cluster, code = degrees C x 8
    ambient_c: float      = 45.0
    resistance_k_w: float = 1.2
    tau_epochs: float     = 300.0
    code_per_c: float     = 8.0

    # Regulator response plus cycles_per_code << slew per code step, PLL lock
    regulator_base_cycles: int = 4
    cycles_per_code: int       = 4
    lock_cycles: int           = 40

    # Core regulators: dropout below the cluster rail in codes, and the
    # cycles without a request or acknowledge after which a cluster has
    # caught up with a table bank that raised its need
    core_dropout: int          = 0
    quiet_cycles: int          = 24


@dataclass
class ClusterState:
    ratio: int = 16
    vcode: int = 64
    temperature_c: float = 45.0


@dataclass
class Ramp:
    """Linear move of a regulator output from `start` at cycle `begin` to `end` at cycle `finish`."""
    start: float
    end: float
    begin: int = 0
    finish: int = 0

    def at(self, cycle):
        if cycle >= self.finish or self.finish <= self.begin:
            return float(self.end)
        if cycle <= self.begin:
            return float(self.start)
        share = (cycle - self.begin) / (self.finish - self.begin)
        return self.start + (self.end - self.start) * share


class Plant:
    """Clusters of cores whose events, power and temperature follow their V and f."""

    def __init__(self, config: PlantConfig = None, seed: int = 0, boot_ratio: int = 16,
                 boot_vcode: int = 64):
        self.config = config or PlantConfig()
        self.rng = np.random.default_rng(seed)
        self.clusters = [ClusterState(ratio=boot_ratio, vcode=boot_vcode,
                                      temperature_c=self.config.ambient_c)
                         for _ in range(NUM_CLUSTERS)]
        self.activity = np.zeros(NUM_CORES)
        self.freeze_thermal = False
        self.reset_supplies()

    # ========================================================================
    # Regulators and PLLs
    # ========================================================================
    def reset_supplies(self, cycle=0):
        """Every rail, core rail and PLL at the boot point, as the platform holds them in reset."""
        self.rails = [Ramp(BOOT_VCODE, BOOT_VCODE) for _ in range(NUM_CLUSTERS)]
        self.core_rails = [Ramp(BOOT_CORE_VCODE, BOOT_CORE_VCODE) for _ in range(NUM_CORES)]
        self.pll_ratio = [BOOT_RATIO] * NUM_CLUSTERS
        self.pll_high = [BOOT_RATIO] * NUM_CLUSTERS
        self.banks = []
        self.excused = [None] * NUM_CLUSTERS
        self.quiet = [0] * NUM_CLUSTERS
        self.faulted = [False] * NUM_CLUSTERS
        self.unchecked = [False] * NUM_CLUSTERS
        self.supply_checks = 0
        self.need_checks = 0
        self.fault_skips = 0

    def move_rail(self, cluster, cycle, target, cycles):
        start = self.rails[cluster].at(cycle)
        self.rails[cluster] = Ramp(start, target, cycle, cycle + cycles)

    def move_core(self, core, cycle, target, cycles):
        start = self.core_rails[core].at(cycle)
        self.core_rails[core] = Ramp(start, target, cycle, cycle + cycles)

    def pll_request(self, cluster, ratio):
        """The PLL may run anywhere between its old and new ratio until it locks."""
        self.pll_high[cluster] = max(self.pll_high[cluster], ratio)

    def pll_locked(self, cluster, ratio):
        self.pll_ratio[cluster] = self.pll_high[cluster] = ratio

    def rail_code(self, cluster, cycle):
        return self.rails[cluster].at(cycle)

    def core_code(self, core, cycle):
        """A linear regulator cannot rise above its input less the dropout."""
        rail = self.rail_code(core // CORES_PER_CLUSTER, cycle)
        return min(self.core_rails[core].at(cycle), rail - self.config.core_dropout)

    # ========================================================================
    # Supply check
    # ========================================================================
    def set_bank(self, cycle, bank):
        """Table bank (op_ratio, op_vcode, core_trim) active from `cycle`.

        The sequencer can raise a rail only after a commit has raised its
        need, so every cluster may still run on the bank before until it has
        been quiet for `quiet_cycles` on its ports after the change.
        """
        key = (tuple(bank["op_ratio"]), tuple(bank["op_vcode"]), tuple(bank["core_trim"]))
        if self.banks and self.banks[-1][0] == key:
            return
        self.banks.append((key, {}))
        for cluster in range(NUM_CLUSTERS):
            if len(self.banks) > 1 and self.excused[cluster] is None:
                self.excused[cluster] = self.banks[-2][0]
            self.quiet[cluster] = -self.config.quiet_cycles
        kept = {key} | {old for old in self.excused if old is not None}
        self.banks = [entry for entry in self.banks if entry[0] in kept]

    def set_fault(self, cluster, faulted):
        """Fault flag of the cluster in this cycle.

        A faulted cluster issues no rail or core request, so its need is not
        checked. After the fault clears the cluster first raises what it
        needs, so the check waits for `quiet_cycles` of quiet ports, as after
        a commit.
        """
        if faulted:
            self.unchecked[cluster] = True
        elif self.faulted[cluster]:
            self.quiet[cluster] = -self.config.quiet_cycles
        self.faulted[cluster] = faulted

    def cluster_activity(self, cluster, busy):
        """A request or acknowledge of the cluster is high on the ports in this cycle, or not."""
        self.quiet[cluster] = 0 if busy else self.quiet[cluster] + 1
        if self.quiet[cluster] >= self.config.quiet_cycles:
            self.excused[cluster] = None
            if not self.faulted[cluster]:
                self.unchecked[cluster] = False

    @staticmethod
    def _need(key, cache, ratio):
        if ratio not in cache:
            op_ratio, op_vcode, _ = key
            cache[ratio] = next((op_vcode[index] for index in range(NUM_OP_POINTS - 1)
                                 if op_ratio[index] >= ratio), op_vcode[NUM_OP_POINTS - 1])
        return cache[ratio]

    def check_supplies(self, cycle, check_need=True):
        """Faults of this cycle as (kind, detail): a rail below its need or a core below need + trim
        at the running ratio, or a regulator asked for more than its rail less the dropout allows.
        Without `check_need`, and for a cluster that is faulted or has not yet followed the clear
        of its fault, only the dropout is checked."""
        if not self.banks:
            return []
        self.supply_checks += 1
        self.need_checks += check_need
        found = []
        for cluster in range(NUM_CLUSTERS):
            ratio = self.pll_high[cluster]
            cluster_need = check_need and not self.unchecked[cluster]
            self.fault_skips += check_need and self.unchecked[cluster]
            rail = self.rail_code(cluster, cycle)
            allowed = (self.banks[-1][0], self.excused[cluster])
            needs = [(self._need(key, cache, ratio), key[2]) for key, cache in self.banks
                     if key in allowed]
            rail_need = min(code for code, _ in needs)
            if cluster_need and rail < rail_need:
                found.append((RAIL_BELOW_NEED, f"cluster {cluster} rail at {rail:.1f} below "
                                               f"{rail_need} needed by ratio {ratio}"))
            for core in range(CORES_PER_CLUSTER * cluster, CORES_PER_CLUSTER * (cluster + 1)):
                wanted = self.core_rails[core].at(cycle)
                ceiling = rail - self.config.core_dropout
                if wanted > ceiling:
                    found.append((CORE_ABOVE_RAIL, f"core {core} regulating to {wanted:.1f}, above "
                                                   f"its rail {rail:.1f} less the dropout "
                                                   f"{self.config.core_dropout}"))
                actual = min(wanted, ceiling)
                required = min(code + trims[core] for code, trims in needs)
                if cluster_need and actual < required:
                    found.append((CORE_BELOW_NEED, f"core {core} at {actual:.1f} below {required}, "
                                                   f"the need plus trim of ratio {ratio}"))
        return found

    # ========================================================================
    # Supplies
    # ========================================================================
    def volts(self, cluster: int) -> float:
        config = self.config
        code = self.clusters[cluster].vcode
        return (code + config.volt_offset) * 2.0 ** config.volt_exponent

    def regulator_cycles(self, present: int, target: int, slew: int) -> int:
        """Cycles a rail takes to move from `present` to `target` at slew setting `slew`."""
        config = self.config
        step_cycles = config.cycles_per_code << slew
        return config.regulator_base_cycles + abs(target - present) * step_cycles

    def set_ratio(self, cluster: int, ratio: int):
        self.clusters[cluster].ratio = ratio

    def set_voltage(self, cluster: int, code: int):
        self.clusters[cluster].vcode = code

    # ========================================================================
    # Events
    # ========================================================================
    def event_counts(self) -> np.ndarray:
        """Events per core and type this epoch, as the increments will carry them."""
        config = self.config
        ratios = np.repeat([state.ratio for state in self.clusters], CORES_PER_CLUSTER)
        core_cycles = ratios * RATIO_HZ * EPOCH_SECONDS
        activity = self.activity
        if config.activity_noise:
            noise = config.activity_noise * self.rng.standard_normal(NUM_CORES)
            activity = activity * (1.0 + noise)
        activity = np.clip(activity, 0.0, 1.0)
        wanted = activity[:, None] * np.array(config.peak_rate)[None, :] * core_cycles[:, None]
        counts = np.rint(wanted / BLOCK_CYCLES).astype(np.int64) * BLOCK_CYCLES
        return np.clip(counts, 0, INC_MAX * ACTIVE_CYCLES)

    @staticmethod
    def increment_blocks(counts: np.ndarray) -> list:
        """Packed event_inc value for each 8-cycle block, so sum x 8 = counts."""
        per_block = counts // BLOCK_CYCLES
        base = per_block // ACTIVE_BLOCKS
        extra = per_block % ACTIVE_BLOCKS
        blocks = []
        shifts = (np.arange(NUM_CORES)[:, None] * NUM_EVENTS + np.arange(NUM_EVENTS)[None, :]) * 3
        for block in range(ACTIVE_BLOCKS):
            values = base + (block < extra)
            word = 0
            for shift, value in zip(shifts.ravel(), values.ravel()):
                if value:
                    word |= int(value) << int(shift)
            blocks.append(word)
        return blocks

    # ========================================================================
    # Power
    # ========================================================================
    def event_energy(self) -> np.ndarray:
        config = self.config
        weights = np.array(config.mantissa) * np.exp2(np.array(config.shift))
        return weights * config.energy_unit

    def thermal_code(self, cluster: int) -> int:
        temperature = self.clusters[cluster].temperature_c
        return int(np.clip(np.rint(temperature * self.config.code_per_c), 2, 1022))

    def core_codes(self) -> np.ndarray:
        """Present code of every core rail, the cluster rail code where none is set."""
        codes = getattr(self, "core_vcode", None)
        if codes is None:
            return np.repeat([state.vcode for state in self.clusters], CORES_PER_CLUSTER)
        return np.asarray(codes)

    def code_volts(self, codes) -> np.ndarray:
        config = self.config
        return (np.asarray(codes, dtype=np.float64) + config.volt_offset) * 2.0 ** config.volt_exponent

    def power(self, counts: np.ndarray) -> dict:
        """Core, leakage and rail currents and powers per cluster for one epoch of counts.

        A linear core regulator passes its core's current from the cluster rail,
        so the rail power is the rail voltage times the sum of the core currents.
        Each core leaks a quarter of the cluster leakage at its own voltage.
        """
        config = self.config
        rail_volts = np.array([self.volts(c) for c in range(NUM_CLUSTERS)])
        core_codes = self.core_codes()
        core_volts = self.code_volts(core_codes)

        # Core currents
        energy = counts @ self.event_energy()
        core_current = energy * core_volts / EPOCH_SECONDS
        core_dynamic = core_current * core_volts
        codes = np.repeat([self.thermal_code(c) for c in range(NUM_CLUSTERS)], CORES_PER_CLUSTER)
        core_leakage = np.exp2(config.leak_a + config.leak_b * codes
                               + config.leak_c * core_codes) / CORES_PER_CLUSTER
        core_leakage_current = core_leakage / core_volts

        # Rail current and power
        def per_cluster(values):
            return values.reshape(NUM_CLUSTERS, CORES_PER_CLUSTER).sum(axis=1)

        rail_current = per_cluster(core_current + core_leakage_current)
        cluster = rail_current * rail_volts
        return {
            "core_dynamic": core_dynamic,
            "core_current": core_current,
            "leakage": per_cluster(core_leakage),
            "leakage_current": per_cluster(core_leakage_current),
            "rail_current": rail_current,
            "rail_volts": rail_volts,
            "core_volts": core_volts,
            "cluster": cluster,
            "die": float(cluster.sum()),
        }

    # ========================================================================
    # Epoch step
    # ========================================================================
    def step(self) -> dict:
        """Advance one epoch and return its counts, power and thermal codes."""
        counts = self.event_counts()
        result = self.power(counts)
        result["counts"] = counts
        result["thermal_codes"] = [self.thermal_code(c) for c in range(NUM_CLUSTERS)]
        if not self.freeze_thermal:
            config = self.config
            decay = 1.0 - np.exp(-1.0 / config.tau_epochs)
            for c, state in enumerate(self.clusters):
                steady = config.ambient_c + config.resistance_k_w * result["cluster"][c]
                state.temperature_c += (steady - state.temperature_c) * decay
        return result
