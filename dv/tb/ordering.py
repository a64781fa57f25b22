# ============================================================================
# ordering.py : DVFS ordering monitor on the top-level ports
# ============================================================================

from dataclasses import dataclass, replace

import cocotb
from cocotb.triggers import RisingEdge

from .failures import tally

NUM_CLUSTERS   = 8
NUM_CORES      = 32
CORES          = NUM_CORES // NUM_CLUSTERS
CORE_MASK      = (1 << CORES) - 1
NUM_OP_POINTS  = 16
CODE_MAX       = 255
EPOCH_CYCLES   = 320
VISIT_CYCLES   = 8
TICK_SHIFT     = 5
TICK_CYCLES    = VISIT_CYCLES << TICK_SHIFT
TIMER_MAX      = (1 << 12) - 1
FIRST_VISIT    = 2
BOOT_RATIO     = 16
BOOT_VCODE     = 64
BOOT_CORE      = 64
UNCERTAIN_STEP = 255
FULL_STROBE    = 0xF

CTRL_ADDRESS     = 0x004
COMMIT_BITS      = 0x3
TIMEOUT_ADDRESS  = 0x504
DRAIN_ADDRESS    = 0x508
CORE_ADDRESS     = 0x518
OP_POINT_ADDRESS = 0x540
TRIM_ADDRESS     = 0x580
DROPOUT_ADDRESS  = 0x590
RESET_TIMEOUT    = 1024
RESET_OP_POINT   = (255, BOOT_VCODE)
RESET_TRIMS      = (0,) * NUM_CORES
RESET_TABLE      = (RESET_OP_POINT,) * NUM_OP_POINTS + (RESET_TRIMS, 0)
RESET_TIMEOUTS   = (RESET_TIMEOUT, RESET_TIMEOUT, RESET_TIMEOUT, RESET_TIMEOUT, 0)

# The table bank is the 16 operating points followed by the trims and the dropout
TRIMS   = NUM_OP_POINTS
DROPOUT = NUM_OP_POINTS + 1

VOLT  = "volt"
FREQ  = "freq"
CORE  = "core"
RAILS = (VOLT, FREQ)

# Rules
FREQ_NEED     = "freq-need"
VOLT_NEED     = "volt-need"
ONE_REQUEST   = "one-request"
CORE_NEED     = "core-need"
RAIL_DROPOUT  = "rail-dropout"
CORE_RAISE    = "core-raise"
HANDSHAKE     = "handshake"
PENDING_START = "pending-start"
COMMIT_HOLD   = "commit-hold"
COMMIT_MISSED = "commit-missed"
LIFETIME      = "lifetime"
VISIT         = "visit"
STALE_VISIT   = "stale-visit"

# Failure kind of each rule
RULE_KINDS = {
    FREQ_NEED:     "frequency raised before voltage",
    VOLT_NEED:     "voltage request below need",
    ONE_REQUEST:   "two transactions of a cluster at once",
    CORE_NEED:     "core request outside need and rail",
    RAIL_DROPOUT:  "rail request below cores plus dropout",
    CORE_RAISE:    "frequency raised before core voltage",
    HANDSHAKE:     "handshake broken",
    PENDING_START: "held request started under a pending commit",
    COMMIT_HOLD:   "table commit made under a hold",
    COMMIT_MISSED: "table commit not made",
    LIFETIME:      "request lifetime outside its bounds",
    VISIT:         "request moved outside a visit",
    STALE_VISIT:   "request raised on the replaced table bank",
}

# Commit hold of one cluster
CLEAR = 0
MAYBE = 1
HELD  = 2


def need(table, ratio):
    for op_ratio, vcode in table[:NUM_OP_POINTS - 1]:
        if op_ratio >= ratio:
            return vcode
    return table[NUM_OP_POINTS - 1][1]


def core_need(table, ratio, core):
    return need(table, ratio) + table[TRIMS][core]


def bound_ticks(visits):
    return min((visits + (1 << TICK_SHIFT) - 1) >> TICK_SHIFT, TIMER_MAX)


@dataclass
class PortSample:
    """Top-level pins in one cycle, the acknowledges as taken by the rising edge before it."""
    rst_n: int       = 0
    freq_req: int    = 0
    freq_ratio: int  = 0
    freq_lock: int   = 0
    volt_req: int    = 0
    volt_target: int = 0
    volt_slew: int   = 0
    volt_done: int   = 0
    core_vreq: int    = 0
    core_vtarget: int = 0
    core_vdone: int   = 0
    psel: int        = 0
    penable: int     = 0
    pwrite: int      = 0
    pready: int      = 0
    paddr: int       = 0
    pwdata: int      = 0
    pstrb: int       = 0
    prdata: int      = 0
    pslverr: int     = 0


@dataclass
class Violation:
    cycle: int
    cluster: int
    rule: str
    text: str

    def __str__(self):
        where = "block" if self.cluster is None else f"cluster {self.cluster}"
        return f"cycle {self.cycle}, {where}, {self.rule}: {self.text}"


@dataclass
class Request:
    rail: str
    payload: int
    edge: int
    guarded: bool
    attempt: int  = 1
    step: int     = 0
    slew: int     = 0
    low: int      = None
    high: int     = None
    overdue: bool = False
    cores: dict   = None
    old: dict     = None
    done: set     = None
    missed: set   = None

    @property
    def kind(self):
        if self.rail == CORE:
            return "core step"
        if self.rail == VOLT:
            return "voltage lower" if self.guarded else "voltage raise"
        return "frequency raise" if self.guarded else "frequency lower"

    def core_step(self, cores=None):
        """Largest code step of the cores of a core step (all of them by default)."""
        cores = self.cores if cores is None else cores
        return max((abs(self.cores[core] - self.old[core]) for core in cores), default=0)

    def widen(self, timeouts):
        for volt_timeout, pll_timeout, _, core_timeout, core_slew in timeouts:
            if self.rail == VOLT:
                ticks = bound_ticks(volt_timeout + (self.step << self.slew))
            elif self.rail == CORE:
                ticks = bound_ticks(core_timeout + (self.core_step() << core_slew))
                low = bound_ticks(core_timeout + (self.step << core_slew))
                self.low = low if self.low is None else min(self.low, low)
                self.high = ticks if self.high is None else max(self.high, ticks)
                continue
            else:
                ticks = bound_ticks(pll_timeout)
            self.low = ticks if self.low is None else min(self.low, ticks)
            self.high = ticks if self.high is None else max(self.high, ticks)


@dataclass
class Drain:
    """Drain wait after a first timeout, with the retry still pending."""
    request: Request
    edge: int
    low: int         = None

    def widen(self, timeouts):
        for _, _, drain_time, _, _ in timeouts:
            ticks = bound_ticks(drain_time)
            self.low = ticks if self.low is None else min(self.low, ticks)


@dataclass
class Cluster:
    ratio: int       = BOOT_RATIO
    vcode: int       = BOOT_VCODE
    uncertain: bool  = False
    request: Request = None
    drain: Drain     = None
    core_low: list   = None
    core_high: list  = None

    def __post_init__(self):
        self.core_low = [BOOT_CORE] * CORES
        self.core_high = [BOOT_CORE] * CORES

    def hold(self, cycle):
        if self.request is not None:
            return HELD if self.request.guarded else CLEAR
        if self.drain is not None and self.drain.request.guarded:
            expiry = self.drain.edge + TICK_CYCLES * self.drain.low
            return HELD if cycle <= expiry else MAYBE
        return CLEAR


@dataclass(frozen=True)
class Bank:
    """One possible state of the active table and the pending commits."""
    table: tuple        = RESET_TABLE
    table_pending: bool = False
    table_written: bool = False
    main_pending: bool  = False
    held: tuple         = ()

    @property
    def commit_bit(self):
        return int(self.main_pending or self.table_pending)

    def key(self):
        return (self.table, self.table_pending, self.table_written, self.main_pending)


# ============================================================================
# Monitor
# ============================================================================
class OrderingMonitor:
    """Checks the DVFS ordering rules from the pins alone.

    Feed one PortSample per cycle to `sample`. Requests, acknowledges and
    the APB bus give the completed code and applied ratio of every cluster,
    the active operating-point table and the pending commits. Where the pins
    leave a table commit undecided, both outcomes are kept until a read of
    CTRL or a later boundary settles it, and a rule fails only if it fails
    for every outcome.

    The visit in the cycle after a table commit still reads the old bank.
    It raises nothing, and a drain wait with a retry pending that ends there
    restarts, so that the retry rises at the next visit.
    """

    def __init__(self):
        self.violations = []
        self.requests = 0
        self.table_commits = 0
        self.held_boundaries = 0
        self.commit_reads = 0
        self.timeouts = 0
        self.in_reset = True
        self.release = None
        self.previous = PortSample()
        self.acks_seen = (0, 0, 0)
        self.pending_write = None
        self.last_boundary = None
        self.stale_edge = None
        self.stale_certain = False
        self._reset_state()

    def _reset_state(self):
        self.clusters = [Cluster() for _ in range(NUM_CLUSTERS)]
        self.banks = [Bank()]
        self.program_table = list(RESET_TABLE)
        self.program_timeouts = RESET_TIMEOUTS
        self.timeouts_in_force = {RESET_TIMEOUTS}
        self.pending_write = None
        self.stale_edge = None
        self.stale_certain = False

    def fail(self, cycle, cluster, rule, text):
        self.violations.append(Violation(cycle, cluster, rule, text))

    # ========================================================================
    # Per-cycle entry
    # ========================================================================
    def sample(self, cycle, port):
        if not port.rst_n:
            if not self.in_reset:
                self._reset_state()
            self.in_reset = True
            self.release = None
            self.previous = port
            self.acks_seen = (0, 0, 0)
            return
        if self.in_reset:
            self.in_reset = False
            self.release = cycle + 1
        if cycle <= self.release:
            self.acks_seen = (self.previous.volt_done, self.previous.freq_lock,
                              self.previous.core_vdone)
            self.previous = port
            return

        edge = cycle - 1
        write = self.pending_write
        self.pending_write = None
        self._apb_access(cycle, port)
        hold = self._hold(edge)
        changed = (port.freq_req != self.previous.freq_req or port.volt_req != self.previous.volt_req
                   or port.core_vreq != self.previous.core_vreq)
        local = edge - self.release
        visited = local % VISIT_CYCLES if local >= FIRST_VISIT else None
        for cluster, state in enumerate(self.clusters):
            if changed or (cluster == visited and state.drain is not None):
                self._edge(cluster, state, edge, port, cluster == visited)
        if port.freq_req & port.volt_req:
            both = port.freq_req & port.volt_req & ~(self.previous.freq_req & self.previous.volt_req)
            for cluster in range(NUM_CLUSTERS):
                if both >> cluster & 1:
                    self.fail(cycle, cluster, ONE_REQUEST, "voltage and frequency requests both high")
        self._core_pins(cycle, port)
        if local % EPOCH_CYCLES == EPOCH_CYCLES - 1:
            self._boundary(edge, hold)
        if write is not None:
            self._apply_write(*write)
        self._overdue(cycle)

        self.acks_seen = (self.previous.volt_done, self.previous.freq_lock, self.previous.core_vdone)
        self.previous = port

    def _core_pins(self, cycle, port):
        """Core handshake rules that need no decision of the sequencer."""
        previous = self.previous
        for cluster in range(NUM_CLUSTERS):
            shift = CORES * cluster
            cores = port.core_vreq >> shift & CORE_MASK
            if cores and (port.volt_req | port.freq_req) >> cluster & 1:
                if not (previous.core_vreq >> shift & CORE_MASK
                        and (previous.volt_req | previous.freq_req) >> cluster & 1):
                    self.fail(cycle, cluster, ONE_REQUEST,
                              "a core request is high with the cluster rail or PLL request")
        held = port.core_vreq & previous.core_vreq
        for core in range(NUM_CORES):
            if held >> core & 1:
                before = previous.core_vtarget >> (8 * core) & 0xFF
                after = port.core_vtarget >> (8 * core) & 0xFF
                if before != after:
                    self.fail(cycle, core // CORES, HANDSHAKE,
                              f"core {core} payload changed from {before} to {after} while its "
                              f"request was high")

    # ========================================================================
    # Requests and acknowledges
    # ========================================================================
    def _edge(self, cluster, state, edge, port, visit):
        """Changes made by the visit in cycle `edge`, which saw the acknowledges `acks_seen`."""
        bit = 1 << cluster
        shift = CORES * cluster
        before = {VOLT: self.previous.volt_req & bit, FREQ: self.previous.freq_req & bit}
        after = {VOLT: port.volt_req & bit, FREQ: port.freq_req & bit}
        seen = {VOLT: self.acks_seen[0] & bit, FREQ: self.acks_seen[1] & bit,
                CORE: self.acks_seen[2] >> shift & CORE_MASK}
        cores_before = self.previous.core_vreq >> shift & CORE_MASK
        cores_after = port.core_vreq >> shift & CORE_MASK
        if cores_before & ~cores_after:
            if not visit:
                self.fail(edge + 1, cluster, VISIT, "core request fell outside a visit")
            self._core_fall(cluster, state, edge, cores_before & ~cores_after, seen[CORE])

        for rail in RAILS:
            if before[rail] and not after[rail]:
                if not visit:
                    self.fail(edge + 1, cluster, VISIT, f"{rail} request fell outside a visit")
                self._fall(cluster, state, edge, rail, bool(seen[rail]))

        retry_rail = None
        drain = state.drain
        if visit and drain is not None and drain.edge < edge and not seen[drain.request.rail]:
            rail = drain.request.rail
            rose = (after[rail] and not before[rail]) if rail in RAILS else cores_after & ~cores_before
            if edge == self.stale_edge and not rose:
                drain.edge = edge
            else:
                state.drain = None
                retry_rail = rail

        # The visit after a table commit decides on the old bank
        stale = visit and edge == self.stale_edge and self.stale_certain
        risen = [rail for rail in RAILS if after[rail] and not before[rail]]
        if stale and (risen or cores_after & ~cores_before):
            names = risen + (["core"] if cores_after & ~cores_before else [])
            self.fail(edge + 1, cluster, STALE_VISIT,
                      f"{' and '.join(names)} request raised at the visit in cycle {edge}, which "
                      f"follows the table commit on the edge before it")

        for rail in RAILS:
            if after[rail] and not before[rail]:
                if not visit:
                    self.fail(edge + 1, cluster, VISIT, f"{rail} request rose outside a visit")
                retry = drain.request if rail == retry_rail else None
                self._rise(cluster, state, edge, port, rail, retry)
        rising = cores_after & ~cores_before
        if rising:
            if not visit:
                self.fail(edge + 1, cluster, VISIT, "core request rose outside a visit")
            retry = drain.request if retry_rail == CORE else None
            self._core_rise(cluster, state, edge, port, rising, seen[CORE], retry)

    def _fall(self, cluster, state, edge, rail, acknowledged):
        request = state.request
        if request is None or request.rail != rail:
            return
        state.request = None
        if acknowledged:
            if rail == VOLT:
                state.vcode = request.payload
                state.uncertain = False
            else:
                state.ratio = request.payload
            return

        self.timeouts += 1
        local = edge - self.release
        if (local // VISIT_CYCLES) % (1 << TICK_SHIFT):
            self.fail(edge + 1, cluster, LIFETIME,
                      f"{request.kind} to {request.payload} fell unacknowledged at a visit that is "
                      f"not a tick visit")
        if edge - request.edge <= TICK_CYCLES * request.low:
            self.fail(edge + 1, cluster, LIFETIME,
                      f"{request.kind} to {request.payload} raised in cycle {request.edge + 1} timed "
                      f"out after {edge - request.edge} cycles, the limit is more than "
                      f"{TICK_CYCLES * request.low}")
        if rail == VOLT:
            state.vcode = min(state.vcode, request.payload)
            state.uncertain = True
        else:
            state.ratio = max(state.ratio, request.payload)
        if request.attempt == 1:
            state.drain = Drain(request, edge)
            state.drain.widen(self.timeouts_in_force)

    def _rise(self, cluster, state, edge, port, rail, retry):
        shift = 8 * cluster
        if rail == VOLT:
            payload = port.volt_target >> shift & 0xFF
            guarded = payload <= state.vcode
        else:
            payload = port.freq_ratio >> shift & 0xFF
            guarded = payload > state.ratio
        if retry is not None:
            guarded = retry.guarded
        request = Request(rail, payload, edge, guarded, attempt=1 if retry is None else 2)
        if rail == VOLT:
            request.slew = port.volt_slew >> (3 * cluster) & 0x7
            request.step = UNCERTAIN_STEP if state.uncertain else abs(payload - state.vcode)
        request.widen(self.timeouts_in_force)
        state.request = request
        self.requests += 1
        cycle = edge + 1

        tables = {bank.table for bank in self.banks}
        if rail == FREQ:
            needs = sorted({need(table, payload) for table in tables})
            if guarded and needs[0] > state.vcode:
                self.fail(cycle, cluster, FREQ_NEED,
                          f"frequency raise to ratio {payload} needs code {needs[0]} in the "
                          f"active table, the completed code is {state.vcode}")
            short = [self._raise_short(table, cluster, state, payload) for table in tables]
            if guarded and all(short):
                self.fail(cycle, cluster, CORE_RAISE,
                          f"frequency raise to ratio {payload} with {short[0]}")
        else:
            needs = sorted({need(table, state.ratio) for table in tables})
            if payload < needs[0]:
                self.fail(cycle, cluster, VOLT_NEED,
                          f"voltage request to code {payload} is below {needs[0]}, the need of "
                          f"applied ratio {state.ratio} in the active table")
            floors = sorted(min(CODE_MAX, max(state.core_high) + table[DROPOUT]) for table in tables)
            if payload < floors[0]:
                self.fail(cycle, cluster, RAIL_DROPOUT,
                          f"voltage request to code {payload} is below {floors[0]}, the highest "
                          f"core code {max(state.core_high)} plus the dropout")
        if guarded and retry is None and all(bank.table_pending for bank in self.banks):
            self.fail(cycle, cluster, PENDING_START,
                      f"{request.kind} to {payload} started while a table commit was pending")

    @staticmethod
    def _raise_short(table, cluster, state, ratio):
        for index in range(CORES):
            core = CORES * cluster + index
            required = core_need(table, ratio, core)
            if required > state.core_low[index]:
                return f"core {core} needing {required}, it may be at {state.core_low[index]}"
        return None

    # ========================================================================
    # Core steps
    # ========================================================================
    def _core_rise(self, cluster, state, edge, port, rising, dones, retry):
        cycle = edge + 1
        if rising & dones:
            self.fail(cycle, cluster, HANDSHAKE,
                      f"core request rose while the synchronized done of cores "
                      f"{self._names(cluster, rising & dones)} was high")
        request = state.request
        if request is not None:
            self.fail(cycle, cluster, ONE_REQUEST,
                      f"core request rose while the {request.kind} raised in cycle "
                      f"{request.edge + 1} was in flight")
            if request.rail == CORE:
                for index in self._indices(rising):
                    request.cores[index] = port.core_vtarget >> (8 * (CORES * cluster + index)) & 0xFF
                    request.old[index] = state.core_low[index]
                return
        payloads = {index: port.core_vtarget >> (8 * (CORES * cluster + index)) & 0xFF
                    for index in self._indices(rising)}
        if retry is not None:
            old = {index: retry.old[index] for index in payloads}
        else:
            old = {index: state.core_low[index] for index in payloads}
        request = Request(CORE, payloads, edge, True, attempt=1 if retry is None else 2,
                          cores=payloads, old=old, done=set(), missed=set())
        request.step = request.core_step()
        request.widen(self.timeouts_in_force)
        state.request = request
        self.requests += 1

        tables = {bank.table for bank in self.banks}
        highs = {index: state.core_high[index] for index in payloads}
        for index, code in payloads.items():
            core = CORES * cluster + index
            ranges = [(min(CODE_MAX, core_need(table, state.ratio, core)),
                       state.vcode - table[DROPOUT]) for table in tables]
            if not any(low <= code <= high for low, high in ranges):
                low, high = ranges[0]
                self.fail(cycle, cluster, CORE_NEED,
                          f"core {core} request to {code} outside {low} (need of ratio "
                          f"{state.ratio} plus trim) to {high} (completed rail code less the "
                          f"dropout)")
            state.core_low[index] = min(state.core_low[index], code)
            state.core_high[index] = max(state.core_high[index], code)
        if retry is None and all(bank.table_pending for bank in self.banks) and not any(
                self._restores(bank.table, cluster, state.ratio, payloads, old, highs)
                for bank in self.banks):
            self.fail(cycle, cluster, PENDING_START,
                      "core step started while a table commit was pending, and it restores no need "
                      "at the running ratio")

    @staticmethod
    def _restores(table, cluster, ratio, payloads, lows, highs):
        """A step to the targets at the running ratio that raises some core above its lower
        bound, which may start while a table commit is pending."""
        raising = False
        for index, code in payloads.items():
            target = min(CODE_MAX, core_need(table, ratio, CORES * cluster + index))
            if code not in (target, max(target, highs[index])):
                return False
            raising = raising or target > lows[index]
        return raising

    def _core_fall(self, cluster, state, edge, falling, dones):
        request = state.request
        if request is None or request.rail != CORE:
            return
        for index in self._indices(falling):
            if index not in request.cores:
                continue
            if dones >> index & 1:
                request.done.add(index)
                state.core_low[index] = state.core_high[index] = request.cores[index]
            else:
                request.missed.add(index)
        if len(request.done) + len(request.missed) < len(request.cores):
            return
        state.request = None
        if not request.missed:
            return

        self.timeouts += 1
        local = edge - self.release
        if (local // VISIT_CYCLES) % (1 << TICK_SHIFT):
            self.fail(edge + 1, cluster, LIFETIME,
                      "core step timed out at a visit that is not a tick visit")
        shortest = min(bound_ticks(timeouts[3] + (request.core_step(request.missed) << timeouts[4]))
                       for timeouts in self.timeouts_in_force)
        if edge - request.edge <= TICK_CYCLES * min(shortest, request.low):
            self.fail(edge + 1, cluster, LIFETIME,
                      f"core step raised in cycle {request.edge + 1} timed out after "
                      f"{edge - request.edge} cycles")
        if request.attempt == 1:
            state.drain = Drain(request, edge)
            state.drain.widen(self.timeouts_in_force)

    @staticmethod
    def _indices(bits):
        return [index for index in range(CORES) if bits >> index & 1]

    def _names(self, cluster, bits):
        return ", ".join(str(CORES * cluster + index) for index in self._indices(bits))

    def _overdue(self, cycle):
        for cluster, state in enumerate(self.clusters):
            request = state.request
            if request is None or request.overdue:
                continue
            limit = TICK_CYCLES * (request.high + 1)
            if cycle - request.edge > limit:
                request.overdue = True
                self.fail(cycle, cluster, LIFETIME,
                          f"{request.kind} to {request.payload} raised in cycle {request.edge + 1} "
                          f"still high after {limit} cycles")

    def _hold(self, cycle):
        return max(state.hold(cycle) for state in self.clusters)

    def _holders(self, cycle):
        return tuple((cluster, state.request or state.drain.request)
                     for cluster, state in enumerate(self.clusters)
                     if state.hold(cycle) == HELD)

    # ========================================================================
    # Register bus and commits
    # ========================================================================
    def _apb_access(self, cycle, port):
        if not (port.psel and port.penable and port.pready):
            return
        if port.pwrite:
            if not port.pslverr and port.pstrb == FULL_STROBE:
                self.pending_write = (port.paddr, port.pwdata)
        elif port.paddr == CTRL_ADDRESS and not port.pslverr:
            # Either low bit of CTRL is taken as a pending commit, so a table commit shown in a
            # bit of its own reads the same as one shown in COMMIT.
            self._commit_read(cycle, int(bool(port.prdata & COMMIT_BITS)))

    def _apply_write(self, address, data):
        if address == CTRL_ADDRESS and data & 1:
            self.banks = [replace(bank, main_pending=True,
                                  table_pending=bank.table_pending or bank.table_written)
                          for bank in self.banks]
        elif OP_POINT_ADDRESS <= address < OP_POINT_ADDRESS + 4 * NUM_OP_POINTS:
            self.program_table[(address - OP_POINT_ADDRESS) // 4] = (data & 0xFF, data >> 8 & 0xFF)
            self.banks = [replace(bank, table_written=True) for bank in self.banks]
        elif TRIM_ADDRESS <= address < TRIM_ADDRESS + 4 * (NUM_CORES // 8):
            base = (address - TRIM_ADDRESS) // 4 * 8
            trims = list(self.program_table[TRIMS])
            for index in range(8):
                value = data >> (4 * index) & 0xF
                trims[base + index] = value - 16 if value & 8 else value
            self.program_table[TRIMS] = tuple(trims)
            self.banks = [replace(bank, table_written=True) for bank in self.banks]
        elif address == DROPOUT_ADDRESS:
            self.program_table[DROPOUT] = data & 0x3F
            self.banks = [replace(bank, table_written=True) for bank in self.banks]
        elif address == TIMEOUT_ADDRESS:
            timeouts = self.program_timeouts
            self.program_timeouts = (data & 0xFFFF, data >> 16 & 0xFFFF) + timeouts[2:]
        elif address == DRAIN_ADDRESS:
            timeouts = self.program_timeouts
            self.program_timeouts = timeouts[:2] + (data & 0xFFFF,) + timeouts[3:]
        elif address == CORE_ADDRESS:
            self.program_timeouts = self.program_timeouts[:3] + (data & 0xFFFF, data >> 16 & 0x7)

    def _boundary(self, edge, hold):
        """Boundary edge ending cycle `edge`, with the commit hold of that cycle."""
        self.last_boundary = edge
        pending = [bank.table_pending for bank in self.banks]
        self.stale_edge = edge + 1 if hold != HELD and any(pending) else None
        self.stale_certain = hold == CLEAR and all(pending)
        table = tuple(self.program_table)
        holders = self._holders(edge) if hold == HELD else ()
        banks = []
        main_commit = False
        for bank in self.banks:
            main_commit = main_commit or bank.main_pending
            bank = replace(bank, main_pending=False)
            if not bank.table_pending:
                banks.append(bank)
                continue
            committed = replace(bank, table=table, table_pending=False, table_written=False, held=())
            if hold == CLEAR:
                banks.append(committed)
            elif hold == HELD:
                banks.append(replace(bank, held=bank.held + ((edge, holders),)))
            else:
                banks.extend((committed, bank))
        if any(bank.table_pending for bank in self.banks):
            self.table_commits += hold != HELD
            self.held_boundaries += hold != CLEAR
        self.banks = self._merge(banks)

        # A register block that holds the main commit along with the table keeps the old
        # timeouts in force, so both are allowed until a boundary without a hold.
        if main_commit:
            force = {self.program_timeouts}
            if hold != CLEAR:
                force |= self.timeouts_in_force
            self.timeouts_in_force = force
            for state in self.clusters:
                for wait in (state.request, state.drain):
                    if wait is not None:
                        wait.widen(force)

    @staticmethod
    def _merge(banks):
        merged = {}
        for bank in banks:
            merged.setdefault(bank.key(), bank)
        return list(merged.values())

    def _commit_read(self, cycle, value):
        """CTRL read whose setup phase was the cycle before `cycle`."""
        self.commit_reads += 1
        matching = [bank for bank in self.banks if bank.commit_bit == value]
        if matching:
            self.banks = matching
            return
        if value:
            self.fail(cycle, None, COMMIT_MISSED,
                      f"CTRL shows a commit pending in cycle {cycle - 1}, every commit was due "
                      f"by the boundary ending cycle {self.last_boundary}")
            self.banks = [replace(bank, main_pending=True,
                                  table_pending=bank.table_pending or bank.table_written)
                          for bank in self.banks[:1]]
            return

        held = max((bank.held[-1] for bank in self.banks if bank.held), default=None,
                   key=lambda item: item[0])
        if held is not None:
            boundary, holders = held
            flights = ", ".join(f"the {request.kind} of cluster {cluster} to {request.payload} "
                                f"raised in cycle {request.edge + 1}" for cluster, request in holders)
            self.fail(boundary, holders[0][0], COMMIT_HOLD,
                      f"table commit made by the boundary ending cycle {boundary} while {flights} "
                      f"was in flight (CTRL shows no commit pending in cycle {cycle - 1})")
        else:
            self.fail(cycle, None, COMMIT_HOLD,
                      f"CTRL shows no commit pending in cycle {cycle - 1}, a commit is still due")
        self.banks = [Bank(table=tuple(self.program_table))]


def violation_lines(violations):
    """Failure lines of the ordering monitor, one per rule broken."""
    return tally("ordering", ((RULE_KINDS[violation.rule], str(violation))
                              for violation in violations)).lines()


# ============================================================================
# Pin sources
# ============================================================================
class OrderingProbe:
    """Samples the pins of the design once per cycle for a monitor."""

    PINS = ("rst_n", "freq_req", "freq_ratio", "freq_lock", "volt_req", "volt_target", "volt_slew",
            "volt_done", "core_vreq", "core_vtarget", "core_vdone", "psel", "penable", "pwrite",
            "pready", "paddr", "pwdata", "pstrb", "prdata", "pslverr")

    def __init__(self, dut, monitor=None):
        self.pins = {name: getattr(dut, name) for name in self.PINS}
        self.monitor = monitor or OrderingMonitor()
        self.port = PortSample()
        self.captured = (0, 0, 0)

    def attach(self, clock):
        clock.samplers.append(self.sample)
        cocotb.start_soon(self._capture(clock.dut.clk))

    async def _capture(self, clk):
        # Acknowledges are read on the rising edge, where the synchronizers take them. A
        # responder with phase jitter may move a pin just after that edge, and a sample at
        # the falling edge would then show the change one cycle early.
        while True:
            await RisingEdge(clk)
            self.captured = (self.read("volt_done"), self.read("freq_lock"), self.read("core_vdone"))

    def read(self, name):
        return int(self.pins[name].value)

    def sample(self, cycle):
        read = self.read
        last = self.port
        port = PortSample(
            rst_n=read("rst_n"),
            freq_req=read("freq_req"),
            freq_ratio=last.freq_ratio,
            freq_lock=self.captured[1],
            volt_req=read("volt_req"),
            volt_target=last.volt_target,
            volt_slew=last.volt_slew,
            volt_done=self.captured[0],
            core_vreq=read("core_vreq"),
            core_vdone=self.captured[2],
            psel=read("psel"),
        )
        if port.core_vreq:
            port.core_vtarget = read("core_vtarget")
        else:
            port.core_vtarget = last.core_vtarget
        if port.freq_req != last.freq_req:
            port.freq_ratio = read("freq_ratio")
        if port.volt_req != last.volt_req:
            port.volt_target = read("volt_target")
            port.volt_slew = read("volt_slew")
        if port.psel:
            port.penable = read("penable")
            port.pready = read("pready")
            if port.penable and port.pready:
                for name in ("pwrite", "paddr", "pwdata", "pstrb", "prdata", "pslverr"):
                    setattr(port, name, read(name))
        self.port = port
        self.monitor.sample(cycle, port)


def replay(trace, monitor=None, tail=2):
    """Run a recorded trace, a list of (cycle, {pin: value}) changes, through a monitor."""
    monitor = monitor or OrderingMonitor()
    changes = {}
    for cycle, values in trace:
        changes.setdefault(cycle, {}).update(values)
    port = PortSample()
    for cycle in range(max(changes) + tail + 1):
        if cycle in changes:
            port = replace(port, **changes[cycle])
        monitor.sample(cycle, port)
    return monitor
