# ============================================================================
# telemetry.py : energy counter and droop log scoreboard
# ============================================================================

from model.telemetry import NUM_CLUSTERS, TelemetryModel

from .monitors import Scoreboard

ENERGY_BASE     = 0xC00
ENERGY_END      = 0xC3C
POP_ADDR        = 0xC40
COUNT_ADDR      = 0xC44
DROPS_ADDR      = 0xC48
LEVEL_ADDR      = 0xC4C
TELEMETRY_END   = 0xCFF
CLUSTER_POWER   = 0x700
POWER_WORD_MASK = 0x1FFFF
HISTORY_CYCLES  = 64


class TelemetryScoreboard(Scoreboard):
    """Steps the telemetry model beside the design and checks every telemetry read.

    Records come from the fast-path model of the same cycle. A read is
    compared with the model as it stood in its setup phase. A transfer that
    spans reset must return PSLVERR and is given no effect.
    Published powers are taken from reads of CLUSTER_POWERn, so energy is
    checked tightly only in epochs whose powers a test has read.
    """

    def attach(self, tb):
        self.tb = tb
        self.model = TelemetryModel()
        self.enabled = True
        self.history = {}
        self.sources = (0, 0)
        self.energy_checks = []
        self.pops = []
        self.unbounded_reads = 0
        self.apb_seen = 0
        self.commits_seen = 0
        tb.clock.checkers.append(self._check)

    def start(self):
        self.enabled = True

    def state_at(self, cycle):
        return self.history.get(cycle)

    def check(self):
        if self.unbounded_reads:
            self.logger.info(f"{self.unbounded_reads} ENERGY_LO reads fell in epochs of unknown "
                             f"power and were not counted as checks")
        super().check()

    # ========================================================================
    # Per cycle
    # ========================================================================
    def _remember(self, cycle, state):
        self.history[cycle] = state
        self.history.pop(cycle - HISTORY_CYCLES, None)

    def _check(self, cycle):
        tb = self.tb
        if not self.enabled:
            return
        model = self.model
        if tb.clock.in_reset:
            model.reset()
            self._remember(cycle, model.state())
            self.apb_seen = len(tb.apb.transfers)
            self.commits_seen = 0
            self.sources = (0, 0)
            return

        when, fast = tb.fast_path.history[-1] if tb.fast_path.history else (None, None)
        if when != cycle:
            self.fail("no fast-path status", f"cycle {cycle}: no fast-path status for this cycle")
            return
        state = model.state()
        self._remember(cycle, state)

        # Power words stay zero until settings are committed
        if tb.regs.commits != self.commits_seen:
            self.commits_seen = tb.regs.commits
            if model.energy.zero_until is None:
                model.energy.zero_until = tb.clock.epoch(cycle)

        # Transfers completed in this cycle
        pop = clear = False
        level = None
        transfers = tb.apb.transfers
        while self.apb_seen < len(transfers):
            transfer = transfers[self.apb_seen]
            self.apb_seen += 1
            setup = transfer.cycle - 1
            if transfer.write:
                action = self._write(transfer)
                clear = clear or action == "clear"
                if action == "level":
                    level = transfer.wdata
            else:
                pop = self._read(transfer, setup) or pop

        lost = model.step(fast["event_end"], fast["event_start"], fast["last_event"], pop, clear, level)
        self.sources = (state.level_source, int(lost > 0))

    # ========================================================================
    # Register accesses
    # ========================================================================
    def _write(self, transfer):
        address = transfer.addr
        if not ENERGY_BASE <= address <= TELEMETRY_END:
            return None
        expected_error = self.tb.regs.write_error(address, transfer.strb, transfer.spans_reset)
        self.compare(f"PSLVERR of a write to 0x{address:03x} in cycle {transfer.cycle}",
                     transfer.error, expected_error, kind="PSLVERR of a write differs")
        if not transfer.effective:
            return None
        if address == DROPS_ADDR:
            return "clear"
        if address == LEVEL_ADDR:
            return "level"
        return None

    def _read(self, transfer, setup):
        """Check one read. Returns True for a pop that removes an entry."""
        tb = self.tb
        address = transfer.addr
        value = transfer.rdata
        epoch, epoch_cycle = tb.clock.epoch(setup), tb.clock.epoch_cycle(setup)
        energy = self.model.energy
        energy.converter_free = not tb.regs.active_field("LIMIT_CTRL", "ENABLE")

        if CLUSTER_POWER <= address < CLUSTER_POWER + 4 * NUM_CLUSTERS and transfer.effective:
            error = energy.note_power(epoch, (address - CLUSTER_POWER) // 4, value & POWER_WORD_MASK)
            if error:
                self.fail("power word changed within an epoch", error)
            return False
        if not ENERGY_BASE <= address <= TELEMETRY_END:
            return False

        # Refused across reset: no pop, no holding register load, data not defined
        if transfer.spans_reset:
            self.compare(f"PSLVERR of a read of 0x{address:03x} across reset in cycle {transfer.cycle}",
                         transfer.error, True, kind="PSLVERR of a read differs")
            return False

        before = self.state_at(setup)
        if before is None:
            self.fail("no telemetry state", f"cycle {transfer.cycle}: none for setup cycle {setup}")
            return False
        self.compare(f"PSLVERR of a read of 0x{address:03x} in cycle {transfer.cycle}",
                     transfer.error, self.tb.regs.read_error(address), kind="PSLVERR of a read differs")
        if transfer.error:
            return False

        where = f"read of 0x{address:03x} with setup in cycle {setup}"
        if address == POP_ADDR:
            self.compare(f"DROOP_LOG_POP {where}", f"0x{value:08x}", f"0x{before.head:08x}",
                         kind="droop record differs")
            self.pops.append((transfer.cycle, value, before.count))
            return before.count > 0
        if address == COUNT_ADDR:
            self.compare(f"DROOP_LOG_COUNT {where}", value, before.count, kind="droop log count differs")
        elif address == DROPS_ADDR:
            self.compare(f"DROOP_LOG_DROPS {where}", value, before.drops, kind="droop log drops differ")
        elif address == LEVEL_ADDR:
            self.compare(f"DROOP_LOG_LEVEL {where}", value, before.level, kind="droop log level differs")
        elif address <= ENERGY_END and address % 8 == 0:
            cluster = (address - ENERGY_BASE) // 8

            # A read whose bound covers every low word is not counted as a check
            if energy.low_word_bounded(cluster, epoch, epoch_cycle):
                self.compared += 1
            else:
                self.unbounded_reads += 1
            if not energy.low_word_matches(cluster, epoch, epoch_cycle, value):
                self.fail("energy low word outside the model bounds",
                          f"ENERGY_LO{cluster} 0x{value:08x} {where}")
            self.model.hold_source = (cluster, value, epoch, epoch_cycle)
        elif address <= ENERGY_END:
            self._read_high(value, where)
        return False

    def _read_high(self, value, where):
        source = self.model.hold_source
        self.compared += 1
        if source is None:
            if value != 0:
                self.fail("energy high word without a low-word read",
                          f"ENERGY_HI 0x{value:08x} {where}")
            return
        cluster, low_word, epoch, epoch_cycle = source
        check = self.model.energy.observe(cluster, epoch, epoch_cycle, (value << 32) | low_word)
        self.energy_checks.append(check)
        if check.error:
            self.fail("energy counter differs from the model", check.error)
