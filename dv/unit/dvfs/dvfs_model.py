# ============================================================================
# dvfs_model.py : cycle model of the DVFS sequencer
# ============================================================================

from dataclasses import dataclass, field, replace

NUM_OP_POINTS = 16
TICK_SHIFT = 5
TIMER_W = 12
IDLE, VOLT_REQ, FREQ_REQ, VOLT_DRAIN, FREQ_DRAIN = range(5)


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

    def need(self, ratio):
        for index in range(NUM_OP_POINTS):
            if self.op_ratio[index] >= ratio:
                return self.op_vcode[index]
        return self.op_vcode[NUM_OP_POINTS - 1]


@dataclass
class DvfsInputs:
    target_ratio: list = field(default_factory=lambda: [16] * 8)
    commit_pending: int = 0
    hot: int = 0
    critical: int = 0
    ext_active: int = 0
    fault_clear: int = 0
    freq_lock: int = 0
    volt_done: int = 0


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


def bit(word, index):
    return (word >> index) & 1


class DvfsModel:
    def __init__(self, clusters=8, boot_ratio=16, boot_vcode=64):
        self.clusters = clusters
        self.boot_ratio = boot_ratio
        self.boot_vcode = boot_vcode
        self.reset()

    def reset(self):
        self.bank = [Cluster(IDLE, 0, 0, 0, 0, self.boot_ratio, self.boot_vcode,
                             0, 0, self.boot_ratio, 0, self.boot_vcode, 0)
                     for _ in range(self.clusters)]
        self.clear_pending = [0] * self.clusters
        self.sync_first = (0, 0)
        self.sync_second = (0, 0)
        self.cycle_after_reset = 0
        self.timeout_pulse = 0
        self.fault_rise = 0
        self.events = []

    # ------------------------------------------------------------------------
    # One cycle
    # ------------------------------------------------------------------------
    def step(self, cfg: DvfsConfig, inputs: DvfsInputs, cycle=0):
        lock_sync, done_sync = self.sync_second
        self.sync_second = self.sync_first
        self.sync_first = (inputs.freq_lock, inputs.volt_done)

        timeout_event = 0
        fault_rise = 0
        visiting = None
        if self.cycle_after_reset >= 2:
            visiting = self.cycle_after_reset % self.clusters
            tick = (self.cycle_after_reset // self.clusters) % (1 << TICK_SHIFT) == 0
            timeout_event, fault_rise = self._visit(cfg, inputs, visiting,
                                                    bit(lock_sync, visiting),
                                                    bit(done_sync, visiting), cycle, tick)
        self.cycle_after_reset += 1

        for cluster in range(self.clusters):
            pending = self.clear_pending[cluster] or bit(inputs.fault_clear, cluster)
            self.clear_pending[cluster] = int(pending and cluster != visiting)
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

    def _visit(self, cfg, inputs, c, ack_freq, ack_volt, cycle, tick):
        now = self.bank[c]
        nxt = replace(now)
        clear = self.clear_pending[c] or bit(inputs.fault_clear, c)
        fault = int(now.fault and not clear)
        nxt.fault = fault
        nxt.stuck = int(now.stuck and not clear)
        target = self.target(cfg, inputs, c, fault)
        timeout_event = 0
        ready = False

        def wait_bound():
            if now.state == VOLT_REQ:
                distance = 255 if now.uncertain else abs(now.volt_target - now.vcode_low)
                return cfg.volt_timeout + (distance << now.volt_slew)
            if now.state == FREQ_REQ:
                return cfg.pll_timeout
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
                self.events.append((cycle, c, "volt_timeout" if volt else "freq_timeout"))
            else:
                nxt.elapsed = counted
        else:
            volt = now.state == VOLT_DRAIN
            ack = ack_volt if volt else ack_freq
            if not ack:
                if not now.retry:
                    ready = True
                else:
                    nxt.retry = 0
                    nxt.state = IDLE
                    if volt and not fault and now.volt_target >= cfg.need(now.ratio):
                        nxt.retry = 1
                        nxt.volt_req = 1
                        nxt.state = VOLT_REQ
                        nxt.elapsed = 0
                        self.events.append((cycle, c, "volt_retry"))
                    elif not volt and (now.freq_ratio < now.ratio
                                       or cfg.need(now.freq_ratio) <= now.vcode_low):
                        nxt.retry = 1
                        nxt.freq_req = 1
                        nxt.state = FREQ_REQ
                        nxt.elapsed = 0
                        self.events.append((cycle, c, "freq_retry"))
            elif expired:
                nxt.fault = 1
                nxt.stuck = 1
                nxt.retry = 0
                nxt.state = IDLE
                self.events.append((cycle, c, "stuck"))
            else:
                nxt.elapsed = counted

        if ready:
            nxt.state = IDLE
            need = cfg.need(target if fault else max(target, now.ratio))
            # A stuck cluster lowers its PLL past a regulator done stuck high, by rule 2 only
            lower_past_done = nxt.stuck and not ack_freq and target < now.ratio
            if ack_volt and not lower_past_done:
                nxt.state = VOLT_DRAIN
                nxt.elapsed = 0
            elif ack_freq:
                nxt.state = FREQ_DRAIN
                nxt.elapsed = 0
            elif not fault and not ack_volt and now.vcode_low < need:
                self._volt_request(cfg, nxt, need)
                self.events.append((cycle, c, "volt_raise"))
            elif (not fault and not ack_volt and not inputs.commit_pending
                  and target == now.ratio and (now.vcode_low > need or now.uncertain)):
                self._volt_request(cfg, nxt, need)
                nxt.holding = 1
                self.events.append((cycle, c, "volt_lower"))
            elif target < now.ratio or (target > now.ratio and need <= now.vcode_low
                                        and not inputs.commit_pending):
                nxt.freq_req = 1
                nxt.freq_ratio = target
                nxt.holding = int(target > now.ratio)
                nxt.state = FREQ_REQ
                nxt.elapsed = 0
                self.events.append((cycle, c, "freq"))

        # The first timeout keeps the hold, because the retry belongs to the same request
        in_flight = nxt.state in (VOLT_REQ, FREQ_REQ) or (nxt.state != IDLE and nxt.retry)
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
        }
