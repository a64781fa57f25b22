# ============================================================================
# dvfs_model.py : cycle model of the DVFS sequencer
# ============================================================================

import copy
from dataclasses import dataclass, field, replace

NUM_OP_POINTS = 16
NUM_CORES = 32
TICK_SHIFT = 5
TIMER_W = 12
CODE_MAX = 255
IDLE, VOLT_REQ, FREQ_REQ, VOLT_DRAIN, FREQ_DRAIN, CORE_REQ, CORE_DRAIN = range(7)


@dataclass
class DvfsConfig:
    op_ratio: list = field(default_factory=lambda: [8 * (i + 1) for i in range(NUM_OP_POINTS)])
    op_vcode: list = field(default_factory=lambda: [40 + 8 * i for i in range(NUM_OP_POINTS)])
    volt_slew: int = 1
    volt_timeout: int = 4
    pll_timeout: int = 4
    drain_time: int = 4
    safe_ratio: int = 8
    hot_ratio: int = 48
    ext_ratio: int = 32
    manual_enable: int = 0
    manual_ratio: list = field(default_factory=lambda: [16] * 8)
    core_trim: list = field(default_factory=lambda: [0] * NUM_CORES)
    dropout: int = 0
    core_slew: int = 0
    core_timeout: int = 4

    def need(self, ratio):
        for index in range(NUM_OP_POINTS):
            if self.op_ratio[index] >= ratio:
                return self.op_vcode[index]
        return self.op_vcode[NUM_OP_POINTS - 1]


@dataclass
class DvfsInputs:
    target_ratio: list = field(default_factory=lambda: [16] * 8)
    commit_pending: int = 0
    epoch_last: int = 0
    hot: int = 0
    critical: int = 0
    ext_active: int = 0
    fault_clear: int = 0
    freq_lock: int = 0
    volt_done: int = 0
    core_vdone: int = 0


@dataclass
class Core:
    payload: int
    old: int
    req: int = 0
    uncertain: int = 0
    cause: int = 0

    @property
    def low(self):
        return min(self.old, self.payload)

    @property
    def high(self):
        return max(self.old, self.payload)


@dataclass
class Cluster:
    state: int
    elapsed: int
    retry: int
    fault: int
    stuck: int
    ratio: int
    vcode_low: int
    uncertain: int
    freq_req: int
    freq_ratio: int
    volt_req: int
    volt_target: int
    volt_slew: int
    holding: int = 0
    cores: list = field(default_factory=list)


def bit(word, index):
    return (word >> index) & 1


class DvfsModel:
    def __init__(self, clusters=8, boot_ratio=16, boot_vcode=64, cores=NUM_CORES,
                 boot_core_vcode=64):
        self.clusters = clusters
        self.cores_per_cluster = cores // clusters
        self.boot_ratio = boot_ratio
        self.boot_vcode = boot_vcode
        self.boot_core_vcode = boot_core_vcode
        self.reset()

    def reset(self):
        self.bank = [Cluster(IDLE, 0, 0, 0, 0, self.boot_ratio, self.boot_vcode,
                             0, 0, self.boot_ratio, 0, self.boot_vcode, 0,
                             cores=[Core(self.boot_core_vcode, self.boot_core_vcode)
                                    for _ in range(self.cores_per_cluster)])
                     for _ in range(self.clusters)]
        self.clear_pending = [0] * self.clusters
        self.ahead = None
        self.code_cluster = 0
        self.code_payload = [0] * self.cores_per_cluster
        self.sync_first = (0, 0, 0)
        self.sync_second = (0, 0, 0)
        self.cycle_after_reset = 0
        self.timeout_pulse = 0
        self.fault_rise = 0
        self.events = []

    # ------------------------------------------------------------------------
    # One cycle
    # ------------------------------------------------------------------------
    def step(self, cfg: DvfsConfig, inputs: DvfsInputs, cycle=0):
        """A visit in cycle t takes the acknowledges, commit_pending and epoch_last of cycle t
        and every other input of cycle t - 1, which the previous step kept."""
        lock_sync, done_sync, core_sync = self.sync_second
        self.sync_second = self.sync_first
        self.sync_first = (inputs.freq_lock, inputs.volt_done, inputs.core_vdone)
        hold = int(any(b.holding for b in self.bank))

        timeout_event = 0
        fault_rise = 0
        visiting = self.cycle_after_reset % self.clusters
        if self.cycle_after_reset >= 2:
            tick = (self.cycle_after_reset // self.clusters) % (1 << TICK_SHIFT) == 0
            first = visiting * self.cores_per_cluster
            core_done = [bit(core_sync, first + n) for n in range(self.cores_per_cluster)]
            early_cfg, early, clear, stale = self.ahead
            timeout_event, fault_rise = self._visit(early_cfg, early, inputs, visiting, clear,
                                                    stale, bit(lock_sync, visiting),
                                                    bit(done_sync, visiting), core_done,
                                                    cycle, tick)
        self.code_cluster = visiting
        self.code_payload = [core.payload for core in self.bank[visiting].cores]
        self.cycle_after_reset += 1

        # Look-ahead for the visit of the next cycle
        coming = self.cycle_after_reset % self.clusters
        real = self.cycle_after_reset >= 2
        clear = int(self.clear_pending[coming] or bit(inputs.fault_clear, coming))
        for cluster in range(self.clusters):
            pending = self.clear_pending[cluster] or bit(inputs.fault_clear, cluster)
            self.clear_pending[cluster] = int(pending and not (real and cluster == coming))
        stale = int(inputs.epoch_last and inputs.commit_pending and not hold)
        self.ahead = (copy.deepcopy(cfg), copy.deepcopy(inputs), clear, stale)
        self.timeout_pulse = timeout_event
        self.fault_rise = fault_rise

    def target(self, cfg, inputs, cluster, fault):
        source = cfg.manual_ratio[cluster] if cfg.manual_enable else inputs.target_ratio[cluster]
        caps = [source, cfg.op_ratio[NUM_OP_POINTS - 1]]
        if fault or bit(inputs.critical, cluster):
            caps.append(cfg.safe_ratio)
        if inputs.ext_active:
            caps.append(cfg.ext_ratio)
        if bit(inputs.hot, cluster):
            caps.append(cfg.hot_ratio)
        return min(caps)

    def _visit(self, cfg, inputs, late, c, clear, stale, ack_freq, ack_volt, core_done, cycle,
               tick):
        """cfg and inputs are of the cycle before the visit, late of the visit cycle."""
        now = self.bank[c]
        nxt = replace(now, cores=[replace(core) for core in now.cores])
        cores = nxt.cores
        first = c * self.cores_per_cluster
        trims = cfg.core_trim[first:first + self.cores_per_cluster]
        ack_core = any(core_done)
        fault = int(now.fault and not clear)
        nxt.fault = fault
        nxt.stuck = int(now.stuck and not clear)
        if clear:
            for core in cores:
                core.cause = 0
        target = self.target(cfg, inputs, c, fault)
        timeout_event = 0
        ready = False

        def supported(ratio):
            """need(ratio) + t_n is at most lo_n, and need(ratio) + t_n + D at most VL."""
            need = cfg.need(ratio)
            return all(need + trim <= core.low and need + trim + cfg.dropout <= now.vcode_low
                       for core, trim in zip(now.cores, trims))

        def covers(code):
            """A rail code keeps the dropout above the higher bound of every core."""
            return all(code >= min(CODE_MAX, core.high + cfg.dropout) for core in now.cores)

        def wait_bound():
            if now.state == VOLT_REQ:
                distance = 255 if now.uncertain else abs(now.volt_target - now.vcode_low)
                return cfg.volt_timeout + (distance << now.volt_slew)
            if now.state == FREQ_REQ:
                return cfg.pll_timeout
            if now.state == CORE_REQ:
                spread = max(abs(core.payload - core.old) for core in now.cores if core.req)
                return cfg.core_timeout + (spread << cfg.core_slew)
            return cfg.drain_time

        full = now.elapsed == (1 << TIMER_W) - 1
        expired = tick and ((now.elapsed << TICK_SHIFT) >= wait_bound() or full)
        counted = now.elapsed + int(tick)

        if now.state == IDLE:
            ready = True
        elif now.state in (VOLT_REQ, FREQ_REQ):
            volt = now.state == VOLT_REQ
            ack = ack_volt if volt else ack_freq
            if ack:
                if volt:
                    nxt.vcode_low = now.volt_target
                    nxt.uncertain = 0
                    nxt.volt_req = 0
                    nxt.state = VOLT_DRAIN
                else:
                    nxt.ratio = now.freq_ratio
                    nxt.freq_req = 0
                    nxt.state = FREQ_DRAIN
                nxt.retry = 0
                nxt.elapsed = 0
                self.events.append((cycle, c, "done" if volt else "lock"))
            elif expired:
                timeout_event = 1
                if volt:
                    nxt.vcode_low = min(now.vcode_low, now.volt_target)
                    nxt.uncertain = 1
                    nxt.volt_req = 0
                    nxt.state = VOLT_DRAIN
                else:
                    nxt.ratio = max(now.ratio, now.freq_ratio)
                    nxt.freq_req = 0
                    nxt.state = FREQ_DRAIN
                nxt.fault = int(fault or now.retry)
                nxt.retry = int(not now.retry)
                nxt.elapsed = 0
                for core in cores:
                    core.cause = 0
                self.events.append((cycle, c, "volt_timeout" if volt else "freq_timeout"))
            else:
                nxt.elapsed = counted
        elif now.state == CORE_REQ:
            for n, core in enumerate(cores):
                if core.req and core_done[n]:
                    core.req = 0
                    core.old = core.payload
                    core.uncertain = 0
                    self.events.append((cycle, c, f"core_done{n}"))
            if not any(core.req for core in cores):
                nxt.retry = 0
                nxt.state = CORE_DRAIN
                nxt.elapsed = 0
                self.events.append((cycle, c, "core_end"))
            elif expired:
                timeout_event = 1
                for core in cores:
                    core.cause = core.req
                    if core.req:
                        core.req = 0
                        core.uncertain = 1
                nxt.fault = int(fault or now.retry)
                nxt.retry = int(not now.retry)
                nxt.state = CORE_DRAIN
                nxt.elapsed = 0
                self.events.append((cycle, c, "core_timeout"))
            else:
                nxt.elapsed = counted
        else:
            ack = {VOLT_DRAIN: ack_volt, FREQ_DRAIN: ack_freq, CORE_DRAIN: ack_core}[now.state]
            if not ack:
                if not now.retry:
                    ready = True
                elif stale:
                    # The lookups are of the old bank, so the retry waits in a new drain wait
                    nxt.elapsed = 0
                    self.events.append((cycle, c, "restart"))
                else:
                    nxt.retry = 0
                    nxt.state = IDLE
                    if (now.state == VOLT_DRAIN and not fault
                            and now.volt_target >= cfg.need(now.ratio)
                            and covers(now.volt_target)):
                        nxt.retry = 1
                        nxt.volt_req = 1
                        nxt.state = VOLT_REQ
                        nxt.elapsed = 0
                        self.events.append((cycle, c, "volt_retry"))
                    elif now.state == FREQ_DRAIN and (
                            now.freq_ratio < now.ratio
                            or (cfg.need(now.freq_ratio) <= now.vcode_low
                                and supported(now.freq_ratio))):
                        nxt.retry = 1
                        nxt.freq_req = 1
                        nxt.state = FREQ_REQ
                        nxt.elapsed = 0
                        self.events.append((cycle, c, "freq_retry"))
                    elif now.state == CORE_DRAIN:
                        for core in cores:
                            core.req = core.uncertain
                        nxt.retry = 1
                        nxt.state = CORE_REQ
                        nxt.elapsed = 0
                        self.events.append((cycle, c, "core_retry"))
            elif expired:
                nxt.fault = 1
                nxt.stuck = 1
                nxt.retry = 0
                nxt.state = IDLE
                for n, core in enumerate(cores):
                    core.cause = int(now.state == CORE_DRAIN and core_done[n])
                self.events.append((cycle, c, "stuck"))
            else:
                nxt.elapsed = counted

        if ready:
            nxt.state = IDLE
            ratio = target if fault else max(target, now.ratio)
            need = cfg.need(ratio)
            wants = [min(CODE_MAX, max(0, need + trim)) for trim in trims]
            settled = [not core.uncertain and core.payload == want
                       for core, want in zip(now.cores, wants)]
            payloads = [max(want, core.high) if core.uncertain else want
                        for core, want in zip(now.cores, wants)]
            rail = min(CODE_MAX, max([need] + [max(want, core.high) + cfg.dropout
                                               for core, want in zip(now.cores, wants)]))
            fit = all(done or payload <= now.vcode_low - cfg.dropout
                      for done, payload in zip(settled, payloads))
            # A restoring step may start under a pending commit, except on the commit edge
            restore = (target == now.ratio and not late.epoch_last
                       and any(want > core.low for core, want in zip(now.cores, wants)))
            # A stuck cluster lowers its PLL past a regulator or core done stuck high, by rule 3
            lower_past_done = nxt.stuck and not ack_freq and target < now.ratio
            if ack_volt and not lower_past_done:
                nxt.state = VOLT_DRAIN
                nxt.elapsed = 0
            elif ack_core and not lower_past_done:
                nxt.state = CORE_DRAIN
                nxt.elapsed = 0
            elif ack_freq:
                nxt.state = FREQ_DRAIN
                nxt.elapsed = 0
            elif stale:
                pass
            elif not fault and now.vcode_low < rail:
                self._volt_request(cfg, nxt, rail)
                self.events.append((cycle, c, "volt_raise"))
            elif (not fault and (not late.commit_pending or restore) and target >= now.ratio
                  and not all(settled) and fit):
                for core, done, payload in zip(cores, settled, payloads):
                    if not done:
                        core.old = core.low
                        core.payload = payload
                        core.req = 1
                nxt.holding = 1
                nxt.state = CORE_REQ
                nxt.elapsed = 0
                self.events.append((cycle, c, "core_step"))
            elif target < now.ratio or (target > now.ratio and need <= now.vcode_low
                                        and supported(target)
                                        and not late.commit_pending):
                nxt.freq_req = 1
                nxt.freq_ratio = target
                nxt.holding = int(target > now.ratio)
                nxt.state = FREQ_REQ
                nxt.elapsed = 0
                self.events.append((cycle, c, "freq"))
            elif (not fault and not late.commit_pending and target == now.ratio
                  and all(settled) and (now.vcode_low > rail or now.uncertain)):
                self._volt_request(cfg, nxt, rail)
                nxt.holding = 1
                self.events.append((cycle, c, "volt_lower"))

        # The first timeout keeps the hold, because the retry belongs to the same request
        in_flight = nxt.state in (VOLT_REQ, FREQ_REQ, CORE_REQ) or (nxt.state != IDLE
                                                                   and nxt.retry)
        nxt.holding = int(nxt.holding and in_flight)
        self.bank[c] = nxt
        return timeout_event, int(nxt.fault and not now.fault)

    @staticmethod
    def _volt_request(cfg, nxt, code):
        nxt.volt_req = 1
        nxt.volt_target = code
        nxt.volt_slew = cfg.volt_slew
        nxt.state = VOLT_REQ
        nxt.elapsed = 0

    # ------------------------------------------------------------------------
    # Outputs of the present cycle
    # ------------------------------------------------------------------------
    def outputs(self):
        return {
            "freq_req": [b.freq_req for b in self.bank],
            "freq_ratio": [b.freq_ratio for b in self.bank],
            "volt_req": [b.volt_req for b in self.bank],
            "volt_target": [b.volt_target for b in self.bank],
            "volt_slew_out": [b.volt_slew for b in self.bank],
            "vcode": [b.vcode_low for b in self.bank],
            "fault": [b.fault for b in self.bank],
            "stuck": [b.stuck for b in self.bank],
            "commit_hold": int(any(b.holding for b in self.bank)),
            "status_ratio": [b.ratio for b in self.bank],
            "status_vcode": [b.vcode_low for b in self.bank],
            "status_busy": [int(b.state != IDLE) for b in self.bank],
            "status_fault": [b.fault for b in self.bank],
            "status_stuck": [b.stuck for b in self.bank],
            "status_timeout": self.timeout_pulse,
            "status_fault_rise": self.fault_rise,
            "core_vtarget": [core.payload for core in self.all_cores()],
            "core_vreq": [core.req for core in self.all_cores()],
            "status_core_vcode": [core.payload for core in self.all_cores()],
            "status_core_req": [core.req for core in self.all_cores()],
            "status_core_uncertain": [core.uncertain for core in self.all_cores()],
            "status_core_cause": [core.cause for core in self.all_cores()],
            "code_cluster": self.code_cluster,
            "code_payload": list(self.code_payload),
        }

    def all_cores(self):
        return [core for cluster in self.bank for core in cluster.cores]
