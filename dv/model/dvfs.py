# ============================================================================
# dvfs.py : DVFS sequencer model and ordering checker
# ============================================================================

from dataclasses import dataclass

NUM_CLUSTERS      = 8
NUM_CORES         = 32
CORES_PER_CLUSTER = NUM_CORES // NUM_CLUSTERS
NUM_OP_POINTS     = 16
BOOT_RATIO        = 16
BOOT_VCODE        = 64
BOOT_CORE_VCODE   = 64
CODE_MAX          = 255
IDLE_CYCLES       = 2
UNCERTAIN_STEP    = 255
TICK_SHIFT        = 5
TIMER_MAX         = (1 << 12) - 1
VOLT              = "volt"
FREQ              = "freq"
CORE              = "core"


def dvfs_settings_from(regs, copy="active"):
    """Decode the DVFS settings from a RegisterMap copy ("active" or "program")."""
    store = regs.active if copy == "active" else regs.program

    def get(name, field_name):
        register = regs.lookup(name)
        return register.get_field(store[register.address], field_name)

    manual = [get("MANUAL_RATIO_LO", f"RATIO_{n}") for n in range(4)]
    manual += [get("MANUAL_RATIO_HI", f"RATIO_{n}") for n in range(4, 8)]
    return {
        "manual_enable": get("DVFS_CTRL", "MANUAL_ENABLE"),
        "volt_slew": get("DVFS_CTRL", "VOLT_SLEW"),
        "volt_timeout": get("DVFS_TIMEOUT", "VOLT"),
        "pll_timeout": get("DVFS_TIMEOUT", "PLL"),
        "drain_time": get("DVFS_DRAIN", "DRAIN_TIME"),
        "core_timeout": get("DVFS_CORE", "CORE_TIMEOUT"),
        "core_slew": get("DVFS_CORE", "CORE_SLEW"),
        "safe_ratio": get("DVFS_CAP_RATIO", "SAFE"),
        "hot_ratio": get("DVFS_CAP_RATIO", "HOT"),
        "ext_ratio": get("DVFS_CAP_RATIO", "EXT"),
        "manual_ratio": manual,
        "op_ratio": [get(f"OP_POINT{i}", "RATIO") for i in range(NUM_OP_POINTS)],
        "op_vcode": [get(f"OP_POINT{i}", "VCODE") for i in range(NUM_OP_POINTS)],
        "core_trim": [get(f"CORE_TRIM{n // 8}", f"TRIM_{n % 8}") for n in range(NUM_CORES)],
        "dropout": get("DVFS_DROPOUT", "DROPOUT"),
    }


def need(settings, ratio):
    """Voltage code of the first of entries 0 to 14 that reaches `ratio`, else of entry 15."""
    for index in range(NUM_OP_POINTS - 1):
        if settings["op_ratio"][index] >= ratio:
            return settings["op_vcode"][index]
    return settings["op_vcode"][NUM_OP_POINTS - 1]


def cores_of(cluster):
    return range(CORES_PER_CLUSTER * cluster, CORES_PER_CLUSTER * (cluster + 1))


def core_need(settings, ratio, core):
    """need(ratio) + trim, unclamped."""
    return need(settings, ratio) + settings["core_trim"][core]


def core_target(settings, ratio, core):
    return min(CODE_MAX, max(0, core_need(settings, ratio, core)))


@dataclass
class CoreState:
    payload: int = BOOT_CORE_VCODE
    old: int = BOOT_CORE_VCODE
    req: int = 0
    uncertain: bool = False
    cause: bool = False

    @property
    def low(self):
        return min(self.old, self.payload)

    @property
    def high(self):
        return max(self.old, self.payload)


@dataclass
class ClusterState:
    ratio: int = BOOT_RATIO
    vlow: int = BOOT_VCODE
    uncertain: bool = False
    source: int = BOOT_RATIO
    elapsed: int = 0
    retry: bool = False
    holding: bool = False
    fault: bool = False
    stuck: bool = False
    volt_req: int = 0
    volt_target: int = BOOT_VCODE
    volt_slew: int = 0
    freq_req: int = 0
    freq_ratio: int = BOOT_RATIO
    drain: str = None
    clear_pending: bool = False
    cores: list = None

    def __post_init__(self):
        if self.cores is None:
            self.cores = [CoreState() for _ in range(CORES_PER_CLUSTER)]

    @property
    def core_step(self):
        return any(core.req for core in self.cores)

    @property
    def busy(self):
        """A request or a drain wait is pending, as DVFS_STATE.BUSY shows it."""
        return bool(self.volt_req or self.freq_req or self.core_step or self.drain is not None)


class DvfsModel:
    """Cycle model of the DVFS sequencer at the top-level ports.

    `step(t, ...)` takes the inputs of local cycle t (0 is the first cycle out
    of reset) and moves the state to cycle t + 1. The acknowledges passed in
    are the synchronized ones, that is the pin values of cycle t - 2.
    Waits count ticks of 2^TICK_SHIFT visits, taken at the tick visits only.

    The visit in cycle t decides on the settings, caps, source targets and
    fault clears of cycle t - 1, which the model keeps from the previous
    step, and on the acknowledges, commit_pending and epoch_last of cycle t.
    `table_loaded` marks a step whose cycle is the first with a newly
    committed table bank. Its visit still reads the old bank and raises
    nothing.
    """

    def __init__(self):
        self.follow = False
        self.core_done = 0
        self.reset()

    def reset(self):
        self.clusters = [ClusterState() for _ in range(NUM_CLUSTERS)]
        self.ready_visit = [None] * NUM_CLUSTERS
        self.lower_visit = [None] * NUM_CLUSTERS
        self.commit_pending = False
        self.epoch_last = False
        self.tick = False
        self.timeouts = []
        self.faults = []
        self.requests = []
        self.timeout_pulse = 0
        self.fault_rise = 0
        self.ahead = None

    def effective_target(self, settings, cluster, critical, hot, ext_active, source=None):
        state = self.clusters[cluster]
        source = state.source if source is None else source
        target = settings["manual_ratio"][cluster] if settings["manual_enable"] else source
        if state.fault or critical:
            target = min(target, settings["safe_ratio"])
        if ext_active:
            target = min(target, settings["ext_ratio"])
        if hot:
            target = min(target, settings["hot_ratio"])
        return min(target, settings["op_ratio"][NUM_OP_POINTS - 1])

    def step(self, time, settings, volt_done, freq_lock, critical, hot, ext_active,
             fault_clear=0, target_valid=False, target_ratio=None, commit_pending=False,
             core_done=None, epoch_last=False, table_loaded=False):
        """`core_done` holds the synchronized core dones, bit n for core n, by default the
        `core_done` attribute, which a scoreboard that knows nothing of cores leaves to its owner.
        A target given with `target_valid` is the source target from cycle t + 1 on."""
        core_done = self.core_done if core_done is None else core_done
        self.commit_pending = commit_pending
        self.epoch_last = epoch_last
        self.tick = (time // NUM_CLUSTERS) % (1 << TICK_SHIFT) == 0
        self.timeout_pulse = 0
        self.fault_rise = 0

        # Inputs read one cycle ahead of the visit
        ahead = self.ahead
        self.ahead = {
            "settings": settings,
            "critical": list(critical),
            "hot": list(hot),
            "ext_active": ext_active,
            "sources": [state.source for state in self.clusters],
        }
        if ahead is None:
            ahead = self.ahead

        if time >= IDLE_CYCLES:
            cluster = time % NUM_CLUSTERS
            dones = core_done >> (CORES_PER_CLUSTER * cluster) & ((1 << CORES_PER_CLUSTER) - 1)
            self._visit(time, cluster, ahead["settings"], volt_done >> cluster & 1,
                        freq_lock >> cluster & 1, dones, ahead["critical"][cluster],
                        ahead["hot"][cluster], ahead["ext_active"], ahead["sources"][cluster],
                        table_loaded)

        # A clear pulse of this cycle is seen from the next visit of its cluster
        for cluster in range(NUM_CLUSTERS):
            if fault_clear >> cluster & 1:
                self.clusters[cluster].clear_pending = True
        if target_valid:
            for cluster in range(NUM_CLUSTERS):
                self.clusters[cluster].source = target_ratio[cluster]

    # ========================================================================
    # One visit
    # ========================================================================
    def _visit(self, time, cluster, settings, volt_ack, freq_ack, core_acks, critical, hot,
               ext_active, source, stale=False):
        """One visit. `stale` marks the visit that still reads the table bank replaced on the
        edge before it, which raises no request and no retry."""
        state = self.clusters[cluster]

        # A clear undone by an event of the same visit leaves the flag high over the edge, so it
        # does not rise
        fault_before = state.fault
        if state.clear_pending:
            state.fault = False
            state.stuck = False
            for core in state.cores:
                core.cause = False
            state.clear_pending = False
        target = self.effective_target(settings, cluster, critical, hot, ext_active, source)

        if state.volt_req:
            self._wait_request(time, cluster, state, settings, VOLT, volt_ack)
        elif state.freq_req:
            self._wait_request(time, cluster, state, settings, FREQ, freq_ack)
        elif state.core_step:
            self._wait_cores(time, cluster, state, settings, core_acks)
        elif state.drain is not None:
            ack = {VOLT: volt_ack, FREQ: freq_ack, CORE: core_acks}[state.drain]
            if not ack:
                rail = state.drain
                state.drain = None
                if state.retry and stale:
                    self._start_drain(state, rail)
                elif state.retry:
                    if self._retry_holds(settings, cluster, state, rail):
                        self._raise(time, cluster, state, rail, retry=True)
                    else:
                        state.retry = False
                        state.holding = False
                else:
                    self._ready(time, cluster, state, settings, target, volt_ack, freq_ack,
                                core_acks, stale)
            elif self._expired(state, settings["drain_time"]):
                self._set_cause(state, core_acks if state.drain == CORE else 0)
                state.fault = True
                state.stuck = True
                state.retry = False
                state.holding = False
                state.drain = None
        else:
            self._ready(time, cluster, state, settings, target, volt_ack, freq_ack, core_acks,
                        stale)

        if state.fault and not fault_before:
            self.fault_rise = 1
            self.faults.append((time, cluster))

    def rail_target(self, settings, cluster, ratio):
        """Core targets c_n and the rail target V of the cluster at ratio X."""
        state = self.clusters[cluster]
        needed = need(settings, ratio)
        targets = [core_target(settings, ratio, core) for core in cores_of(cluster)]
        top = max(max(target, core.high) for target, core in zip(targets, state.cores))
        return targets, min(CODE_MAX, max(needed, top + settings["dropout"]))

    def _ready(self, time, cluster, state, settings, target, volt_ack, freq_ack, core_acks,
               stale=False):
        # A stuck cluster lowers its PLL past a regulator or core done stuck high
        past_done = state.stuck and not freq_ack and (volt_ack or core_acks)
        if self.follow and past_done and not stale:
            # A follower does not know T, so it starts the drain and lets a frequency lower seen
            # on the ports for this visit replace it
            self._start_drain(state, VOLT if volt_ack else CORE)
            self.lower_visit[cluster] = time
            return
        lower_past_done = past_done and target < state.ratio
        if volt_ack and not lower_past_done:
            self._start_drain(state, VOLT)
            return
        if core_acks and not lower_past_done:
            self._start_drain(state, CORE)
            return
        if freq_ack:
            self._start_drain(state, FREQ)
            return

        # The lookups of the old bank raise nothing
        if stale:
            return

        # A follower leaves the choice of a new request to the ports
        if self.follow:
            self.ready_visit[cluster] = time
            return

        ratio = target if state.fault else max(state.ratio, target)
        targets, rail = self.rail_target(settings, cluster, ratio)
        payloads = {}
        for index, (core_code, core) in enumerate(zip(targets, state.cores)):
            if core.uncertain:
                payloads[index] = max(core_code, core.high)
            elif core.payload != core_code:
                payloads[index] = core_code
        step_fits = all(code <= state.vlow - settings["dropout"] for code in payloads.values())
        # A step that restores a need at the running ratio may start under a pending commit,
        # except on the edge that can make the commit
        restore = (target == state.ratio and not self.epoch_last
                   and any(code > core.low for code, core in zip(targets, state.cores)))
        raise_fits = self._cores_carry(settings, cluster, state, target)

        if not state.fault and state.vlow < rail:
            self._volt_request(time, cluster, state, settings, rail)
        elif (not state.fault and target >= state.ratio and (not self.commit_pending or restore)
              and payloads and step_fits):
            for index, code in payloads.items():
                core = state.cores[index]
                core.old = core.low
                core.payload = code
                core.req = 1
            state.elapsed = 0
            state.holding = True
            self.requests.append((time, cluster, CORE, tuple(sorted(payloads.items())), False))
        elif target < state.ratio or (target > state.ratio and need(settings, target) <= state.vlow
                                      and raise_fits and not self.commit_pending):
            state.freq_ratio = target
            self._raise(time, cluster, state, FREQ)
            state.holding = target > state.ratio
        elif (not state.fault and target == state.ratio and not payloads
              and (state.vlow > rail or state.uncertain) and not self.commit_pending):
            self._volt_request(time, cluster, state, settings, rail)
            state.holding = True

    def _volt_request(self, time, cluster, state, settings, code):
        state.volt_target = code
        state.volt_slew = settings["volt_slew"]
        self._raise(time, cluster, state, VOLT)

    def _start_drain(self, state, rail):
        state.drain = rail
        state.elapsed = 0

    @staticmethod
    def _set_cause(state, bits):
        for index, core in enumerate(state.cores):
            core.cause = bool(bits >> index & 1)

    def adopt(self, time, cluster, rail, payload):
        """Take a request seen on the ports as raised by the ready visit at `time`.

        Returns False when the cluster was not ready at that visit, or when no
        target could give the request: a voltage request of a faulted cluster,
        or one for the code the rail already holds, or a ratio already applied.
        A stuck cluster that started a drain at that visit past a done stuck
        high takes a frequency lower in place of the drain.
        """
        state = self.clusters[cluster]
        lower_past_done = (rail == FREQ and self.lower_visit[cluster] == time
                           and payload[0] < state.ratio)
        if lower_past_done:
            self.lower_visit[cluster] = None
            state.drain = None
        elif self.ready_visit[cluster] != time:
            return False
        if rail == VOLT and (state.fault or (payload[0] == state.vlow and not state.uncertain)):
            return False
        if rail == FREQ and payload[0] == state.ratio:
            return False
        self.ready_visit[cluster] = None
        if rail == VOLT:
            state.volt_target, state.volt_slew = payload
            state.holding = state.volt_target <= state.vlow
        else:
            state.freq_ratio = payload[0]
            state.holding = state.freq_ratio > state.ratio
        self._raise(time, cluster, state, rail)
        return True

    def adopt_cores(self, time, cluster, payloads):
        """Take a core step seen on the ports, `payloads` by core index in the cluster."""
        state = self.clusters[cluster]
        if self.ready_visit[cluster] != time or state.fault:
            return False
        self.ready_visit[cluster] = None
        for index, code in payloads.items():
            core = state.cores[index]
            core.old = core.low
            core.payload = code
            core.req = 1
        state.elapsed = 0
        state.holding = True
        self.requests.append((time, cluster, CORE, tuple(sorted(payloads.items())), False))
        return True

    def _raise(self, time, cluster, state, rail, retry=False):
        if rail == VOLT:
            state.volt_req = 1
            payload = (state.volt_target, state.volt_slew)
        elif rail == FREQ:
            state.freq_req = 1
            payload = (state.freq_ratio,)
        else:
            payload = []
            for index, core in enumerate(state.cores):
                if core.uncertain:
                    core.req = 1
                    payload.append((index, core.payload))
            payload = tuple(payload)
        state.elapsed = 0
        self.requests.append((time, cluster, rail, payload, retry))

    def _cores_carry(self, settings, cluster, state, ratio):
        """need(ratio) + t_n fits lo_n and the rail less the dropout, for every core."""
        top = state.vlow - settings["dropout"]
        return all(core_need(settings, ratio, core) <= min(state.cores[index].low, top)
                   for index, core in enumerate(cores_of(cluster)))

    def _retry_holds(self, settings, cluster, state, rail):
        if rail == VOLT:
            floor = min(CODE_MAX, max(core.high for core in state.cores) + settings["dropout"])
            return (not state.fault and state.volt_target >= need(settings, state.ratio)
                    and state.volt_target >= floor)
        if rail == CORE:
            return True
        if state.freq_ratio < state.ratio:
            return True
        return (need(settings, state.freq_ratio) <= state.vlow
                and self._cores_carry(settings, cluster, state, state.freq_ratio))

    def _bound(self, settings, state, rail):
        if rail == VOLT:
            step = UNCERTAIN_STEP if state.uncertain else abs(state.volt_target - state.vlow)
            return settings["volt_timeout"] + (step << state.volt_slew)
        if rail == CORE:
            # G is taken over the cores whose requests are still high as the visit reads them
            step = max(abs(core.payload - core.old) for core in state.cores if core.req)
            return settings["core_timeout"] + (step << settings["core_slew"])
        return settings["pll_timeout"]

    def _expired(self, state, bound):
        """Tick-visit check of a wait against its bound in visits, counting on when not expired."""
        if not self.tick:
            return False
        if state.elapsed << TICK_SHIFT >= bound or state.elapsed == TIMER_MAX:
            return True
        state.elapsed += 1
        return False

    def _wait_request(self, time, cluster, state, settings, rail, ack):
        if ack:
            if rail == VOLT:
                state.vlow = state.volt_target
                state.uncertain = False
                state.volt_req = 0
            else:
                state.ratio = state.freq_ratio
                state.freq_req = 0
            state.retry = False
            state.holding = False
            self._start_drain(state, rail)
        elif self._expired(state, self._bound(settings, state, rail)):
            if rail == VOLT:
                state.vlow = min(state.vlow, state.volt_target)
                state.uncertain = True
                state.volt_req = 0
            else:
                state.ratio = max(state.ratio, state.freq_ratio)
                state.freq_req = 0
            self._set_cause(state, 0)
            self._timed_out(time, cluster, state, rail)

    def _wait_cores(self, time, cluster, state, settings, acks):
        bound = self._bound(settings, state, CORE)
        for index, core in enumerate(state.cores):
            if core.req and acks >> index & 1:
                core.req = 0
                core.old = core.payload
                core.uncertain = False
        if not state.core_step:
            state.retry = False
            state.holding = False
            self._start_drain(state, CORE)
        elif self._expired(state, bound):
            for core in state.cores:
                core.cause = bool(core.req)
                if core.req:
                    core.req = 0
                    core.uncertain = True
            self._timed_out(time, cluster, state, CORE)

    def _timed_out(self, time, cluster, state, rail):
        self.timeout_pulse = 1
        self.timeouts.append((time, cluster, rail))
        if state.retry:
            state.retry = False
            state.fault = True
            state.holding = False
        else:
            state.retry = True
        self._start_drain(state, rail)

    # ========================================================================
    # Port views
    # ========================================================================
    def ports(self):
        volt_req = freq_req = 0
        volt_target = freq_ratio = volt_slew = 0
        for cluster, state in enumerate(self.clusters):
            volt_req |= state.volt_req << cluster
            freq_req |= state.freq_req << cluster
            volt_target |= state.volt_target << (8 * cluster)
            volt_slew |= state.volt_slew << (3 * cluster)
            freq_ratio |= state.freq_ratio << (8 * cluster)
        return volt_req, volt_target, volt_slew, freq_req, freq_ratio

    def core_ports(self):
        """core_vreq and core_vtarget."""
        req = target = 0
        for number, core in enumerate(self.all_cores()):
            req |= core.req << number
            target |= core.payload << (8 * number)
        return req, target

    def all_cores(self):
        return [core for state in self.clusters for core in state.cores]

    def core_status(self):
        """Core status words, as DVFS_CORE_REQ, _UNCERTAIN, _VCODEn and _CAUSE read them."""
        cores = self.all_cores()
        words = {
            "DVFS_CORE_REQ": sum(core.req << n for n, core in enumerate(cores)),
            "DVFS_CORE_UNCERTAIN": sum(int(core.uncertain) << n for n, core in enumerate(cores)),
            "DVFS_CORE_CAUSE": sum(int(core.cause) << n for n, core in enumerate(cores)),
        }
        for cluster, state in enumerate(self.clusters):
            words[f"DVFS_CORE_VCODE{cluster}"] = sum(core.payload << (8 * index)
                                                     for index, core in enumerate(state.cores))
        return words

    def stuck(self):
        return [int(state.stuck) for state in self.clusters]

    def any_fault(self):
        return int(any(state.fault for state in self.clusters))

    def commit_hold(self):
        """A lower, a frequency raise or a core step is in flight (L), so a table commit waits."""
        return any(state.holding for state in self.clusters)


class OrderingChecker:
    """Voltage and frequency ordering, judged from the ports alone.

    The rail is known from completed handshakes. A request that times out
    leaves the rail anywhere between the old and the new point. Every
    frequency raise must be supported by the lowest voltage the rail may
    hold, and every voltage request must support the highest applied ratio,
    both in the active table of the cycle before the request is seen. A lower
    (a code below the rail, or the retry of one) must keep supporting that
    ratio in the table in force in every cycle until it completes, and a
    frequency raise (a ratio above the applied one, or the retry of one) must
    stay supported by the rail in that table until it completes. No request
    rises from the visit in the cycle after a table commit.
    """

    def __init__(self, failures):
        self.reset()
        self.failures = failures
        self.checked = 0

    def fail(self, kind, detail):
        self.failures.add(kind, detail)

    def reset(self):
        self.core_low = [BOOT_CORE_VCODE] * NUM_CORES
        self.core_high = [BOOT_CORE_VCODE] * NUM_CORES
        self.core_open = [None] * NUM_CORES
        self.core_hold = [False] * NUM_CLUSTERS
        self.core_req = 0
        self.core_prev = 0
        self.vlow = [BOOT_VCODE] * NUM_CLUSTERS
        self.rhigh = [BOOT_RATIO] * NUM_CLUSTERS
        self.volt_open = [None] * NUM_CLUSTERS
        self.freq_open = [None] * NUM_CLUSTERS
        self.lower_code = [None] * NUM_CLUSTERS
        self.raise_ratio = [None] * NUM_CLUSTERS
        self.volt_prev = 0
        self.freq_prev = 0
        self.done_prev = 0
        self.lock_prev = 0

    def cycle(self, cycle, settings, volt_req, volt_target, freq_req, freq_ratio, volt_done, freq_lock,
              table_now=None, stale=None):
        """Check one cycle. `settings` is the active table of the previous cycle, `table_now` of this
        one. `stale` is the cluster visited in the previous cycle when a table commit took effect on
        the edge before that visit."""
        table_now = table_now or settings
        rising = (volt_req & ~self.volt_prev) | (freq_req & ~self.freq_prev)
        if stale is not None and rising >> stale & 1:
            self.fail("request raised on the replaced table bank",
                      f"cycle {cycle}: cluster {stale} raised a request at the visit after a table "
                      f"commit")
        for cluster in range(NUM_CLUSTERS):
            bit = 1 << cluster
            cores = list(cores_of(cluster))
            core_bits = self.core_req >> cores[0] & ((1 << CORES_PER_CLUSTER) - 1)
            if volt_req & bit and freq_req & bit:
                self.fail("voltage and frequency requests both high",
                          f"cycle {cycle}: cluster {cluster} has both requests high")
            if core_bits and (volt_req | freq_req) & bit:
                self.fail("core request with a cluster request",
                          f"cycle {cycle}: cluster {cluster} has a core request high with a rail "
                          f"or PLL request")
            if volt_req & bit and not self.volt_prev & bit:
                code = (volt_target >> (8 * cluster)) & 0xFF
                self.checked += 1
                required = need(settings, self.rhigh[cluster])
                if code < required:
                    self.fail("voltage request below need",
                              f"cycle {cycle}: cluster {cluster} voltage request {code} below "
                              f"{required} needed by ratio {self.rhigh[cluster]}")
                floor = max(self.core_high[core] for core in cores) + settings["dropout"]
                if code < min(CODE_MAX, floor):
                    self.fail("voltage request below cores plus dropout",
                              f"cycle {cycle}: cluster {cluster} voltage request {code} below the highest "
                              f"core code plus the dropout, {floor}")
                self.volt_open[cluster] = [code, False]
                lower = code < self.vlow[cluster] or code == self.lower_code[cluster]
                self.lower_code[cluster] = code if lower else None
            if volt_req & bit and self.lower_code[cluster] is not None:
                code = (volt_target >> (8 * cluster)) & 0xFF
                required = need(table_now, self.rhigh[cluster])
                if code < required:
                    self.fail("lower below need in flight",
                              f"cycle {cycle}: cluster {cluster} lower to {code} in flight while ratio "
                              f"{self.rhigh[cluster]} needs {required} in the active table")
            if freq_req & bit and not self.freq_prev & bit:
                ratio = (freq_ratio >> (8 * cluster)) & 0xFF
                self.checked += 1
                required = need(settings, ratio)
                if ratio > self.rhigh[cluster] and required > self.vlow[cluster]:
                    self.fail("frequency raised before voltage",
                              f"cycle {cycle}: cluster {cluster} frequency request {ratio} needs "
                              f"{required}, rail may be at {self.vlow[cluster]}")
                if ratio > self.rhigh[cluster]:
                    for core in cores:
                        core_required = required + settings["core_trim"][core]
                        if core_required > self.core_low[core]:
                            self.fail("frequency raised before core voltage",
                                      f"cycle {cycle}: core {core} needs {core_required} for frequency "
                                      f"raise {ratio}, it may be at {self.core_low[core]}")
                self.freq_open[cluster] = [ratio, False]
                raised = ratio > self.rhigh[cluster] or ratio == self.raise_ratio[cluster]
                self.raise_ratio[cluster] = ratio if raised else None
            if freq_req & bit and self.raise_ratio[cluster] is not None:
                ratio = (freq_ratio >> (8 * cluster)) & 0xFF
                required = need(table_now, ratio)
                if required > self.vlow[cluster]:
                    self.fail("frequency raise unsupported in flight",
                              f"cycle {cycle}: cluster {cluster} frequency raise to {ratio} in flight "
                              f"while it needs {required} in the active table, rail may be at "
                              f"{self.vlow[cluster]}")
            if volt_req & bit and volt_done & bit and self.volt_open[cluster]:
                self.volt_open[cluster][1] = True
            if freq_req & bit and freq_lock & bit and self.freq_open[cluster]:
                self.freq_open[cluster][1] = True
            if self.volt_prev & bit and not volt_req & bit and self.volt_open[cluster]:
                code, done = self.volt_open[cluster]
                self.vlow[cluster] = code if done else min(self.vlow[cluster], code)
                if done:
                    self.lower_code[cluster] = None
                self.volt_open[cluster] = None
            if self.freq_prev & bit and not freq_req & bit and self.freq_open[cluster]:
                ratio, locked = self.freq_open[cluster]
                self.rhigh[cluster] = ratio if locked else max(self.rhigh[cluster], ratio)
                if locked:
                    self.raise_ratio[cluster] = None
                self.freq_open[cluster] = None
        self.volt_prev = volt_req
        self.freq_prev = freq_req

    def cores(self, cycle, settings, core_req, core_target, core_done, table_now=None, stale=None):
        """Core requests of one cycle, checked before `cycle` of the same cycle."""
        table_now = table_now or settings
        mask = ((1 << CORES_PER_CLUSTER) - 1) << (CORES_PER_CLUSTER * (stale or 0))
        if stale is not None and core_req & ~self.core_prev & mask:
            self.fail("request raised on the replaced table bank",
                      f"cycle {cycle}: cluster {stale} raised a core step at the visit after a table "
                      f"commit")
        for core in range(NUM_CORES):
            bit = 1 << core
            cluster = core // CORES_PER_CLUSTER
            code = core_target >> (8 * core) & 0xFF
            if core_req & bit and not self.core_prev & bit:
                self.checked += 1
                low = min(CODE_MAX, core_need(settings, self.rhigh[cluster], core))
                high = self.vlow[cluster] - settings["dropout"]
                if not low <= code <= high:
                    self.fail("core request outside need and rail",
                              f"cycle {cycle}: core {core} request to {code} outside {low} to {high}")
                self.core_open[core] = [code, False]
                self.core_low[core] = min(self.core_low[core], code)
                self.core_high[core] = max(self.core_high[core], code)
                self.core_hold[cluster] = True
            if core_req & bit:
                low = min(CODE_MAX, core_need(table_now, self.rhigh[cluster], core))
                high = self.vlow[cluster] - table_now["dropout"]
                if not low <= code <= high:
                    self.fail("core step outside need and rail in flight",
                              f"cycle {cycle}: core {core} step to {code} in flight outside {low} to "
                              f"{high} in the active table bank")
                if core_done & bit and self.core_open[core]:
                    self.core_open[core][1] = True
            if self.core_prev & bit and not core_req & bit and self.core_open[core]:
                code, done = self.core_open[core]
                if done:
                    self.core_low[core] = self.core_high[core] = code
                self.core_open[core] = None
        for cluster in range(NUM_CLUSTERS):
            mask = ((1 << CORES_PER_CLUSTER) - 1) << (CORES_PER_CLUSTER * cluster)
            if not core_req & mask and all(self.core_low[core] == self.core_high[core]
                                           for core in cores_of(cluster)):
                self.core_hold[cluster] = False
        self.core_prev = self.core_req = core_req

    def lower_in_flight(self):
        """A lower or its retry is outstanding on some rail, as the ports show it."""
        return any(code is not None for code in self.lower_code)

    def hold_in_flight(self):
        """A lower or a frequency raise, or the retry of one, is outstanding as the ports show it."""
        return (self.lower_in_flight() or any(ratio is not None for ratio in self.raise_ratio)
                or any(self.core_hold))
