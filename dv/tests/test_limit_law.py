# ============================================================================
# test_limit_law.py : limit law at its gain ends and aborted limit runs
# ============================================================================

import json
from copy import deepcopy
from dataclasses import replace
from pathlib import Path

import cocotb
from cocotb.handle import Force, Release

from model.limit import LimitModel, LimitSettings
from model.power import NUM_CLUSTERS
from power_bench import (LIMIT_POST_CYCLE, LimitChecker, cluster_activity, commit, loop_settings,
                         program, read_limit, start_plant)
from test_spec_power import (STATUS_READ_CYCLE, ExactLimit, change, enable, limit_settings,
                             ratio_of, read_powers, start_limit, voltage_word)
from tb import ChbTest, test

CASES = json.loads((Path(__file__).parent / "cases" / "limit_law.json").read_text())

SEED_LARGE_GAIN = 0x5EED_7401

LNS_OVERFLOW      = 1
LNS_UNDERFLOW     = 2
IRQ_LIMIT_OVERRUN = 1 << 6
POWER_READ_CYCLE  = 8
SETTLE_BAND       = 0.02

# The published flags change in the posting cycle, so no flag read may span it
POSTING_CYCLE     = LIMIT_POST_CYCLE + 1

LAW_NAMES = ["LIMIT_SHORT", "LIMIT_LONG", "LIMIT_GAIN"]


def flag_bits(flags) -> int:
    return sum(int(bit) << c for c, bit in enumerate(flags))


def run_flags(result) -> tuple:
    """(clamped, current_limited) of a model run as register fields."""
    return flag_bits(result.clamped), flag_bits(result.current_limited)


def state_flags(state) -> tuple:
    return state >> 8 & 0xFF, state >> 16 & 0xFF


# ============================================================================
# Frequency law at the ends of LIMIT_GAIN
# ============================================================================
def gain_settings(case, phase, die) -> LimitSettings:
    limit = ratio_of(die.log + phase["limit_log"])
    return limit_settings({**case, **phase}, limit=(limit, limit))


def step_kind(result) -> set:
    """Kinds of step the law took in a run, over every cluster."""
    kinds = set()
    for c in range(NUM_CLUSTERS):
        if result.step_over[c]:
            kinds.add("over")
        elif result.step_under[c]:
            kinds.add("under")
        else:
            kinds.add("in range")
    return kinds


@test()
class LawStepsAtGainEnds(ChbTest):
    """GAIN_COEF 127 and -128 at GAIN_SHIFT 0 and 15 and two small gains, both directions."""

    WATCHDOG_CYCLES = 40 * 320

    async def body(self, tb):
        case = CASES["gain_ends"]
        phases = case["phases"]
        die, _ = await start_limit(tb, case["counts"])
        settings = [gain_settings(case, phase, die) for phase in phases]
        first = await enable(tb, settings[0])
        checker = ExactLimit(tb, self.logger)
        await tb.write("LNS_STATUS", LNS_OVERFLOW | LNS_UNDERFLOW)

        epoch = first
        errors = []
        for index, phase in enumerate(phases):
            flags = 0
            for run in range(phase["runs"]):
                staged = None
                if run == phase["runs"] - 1 and index + 1 < len(phases):
                    staged = settings[index + 1]

                async def stage(staged=staged):
                    if staged is not None:
                        await change(tb, staged, LAW_NAMES)

                result, readout = await checker.run(epoch, settings[index], before_status=stage)
                flags |= LNS_OVERFLOW * result.overflow | LNS_UNDERFLOW * result.underflow
                epoch += 1

                # The case must take the step it is named for
                if step_kind(result) != {phase["step"]}:
                    errors.append(f"{phase['name']}: model steps {sorted(step_kind(result))}, "
                                  f"the case wants {phase['step']}")
                if phase["step"] == "under" and readout.log_f != [case["log_f_min"]] * NUM_CLUSTERS:
                    errors.append(f"{phase['name']}: log f {readout.log_f} after an underflowed "
                                  f"step, LOG_F_MIN {case['log_f_min']}")
                if phase["step"] == "over" and readout.log_f != [case["log_f_max"]] * NUM_CLUSTERS:
                    errors.append(f"{phase['name']}: log f {readout.log_f} after an overflowed "
                                  f"step, LOG_F_MAX {case['log_f_max']}")
                self.logger.info(f"{phase['name']}: log f {readout.log_f[0]}, model steps "
                                 f"{sorted(step_kind(result))}")

            # The LNS flags of the phase, which the interrupt scoreboard also compares
            status = await tb.read("LNS_STATUS")
            if status != flags:
                errors.append(f"{phase['name']}: LNS_STATUS 0x{status:x}, model 0x{flags:x}")
            await tb.write("LNS_STATUS", LNS_OVERFLOW | LNS_UNDERFLOW)

        for line in errors:
            self.logger.error(line)
        checker.report(sum(phase["runs"] for phase in phases))
        assert not errors, f"{len(errors)} law checks failed"


# ============================================================================
# Closed loop at the largest gain
# ============================================================================
@test()
class LawLargestGainLoop(ChbTest):
    """At GAIN_COEF 127 and GAIN_SHIFT 0 a lowered limit brings the long average down to it.

    The die first runs at the largest ratio under open limits, and the limits
    then drop about 30% under its power. The first runs see errors beyond the
    Q5.10 step range. The long-window average must come within 2% above the
    long limit within `down_epochs` runs and stay there.
    """

    WATCHDOG_CYCLES = (CASES["loop"]["open_epochs"] + CASES["loop"]["capped_epochs"] + 30) * 320

    async def body(self, tb):
        case = CASES["loop"]
        opened = loop_settings(limit=tuple(case["open_limit"]), gain_coef=127, gain_shift=0)
        capped = replace(opened, limit=tuple(case["limit"]))
        activity = cluster_activity([case["activity"]] * NUM_CLUSTERS)
        _, driver, start = await start_plant(tb, activity, SEED_LARGE_GAIN, opened)
        checker = LimitChecker(tb, opened, self.logger)
        while tb.epoch() < start + case["open_epochs"]:
            await checker.epoch()

        # Limits lowered under the present die power
        await program(tb, {"LIMIT_SHORT": capped.limit_word(0).pack(),
                           "LIMIT_LONG": capped.limit_word(1).pack()})
        capped_from = await commit(tb)
        checker.settings.set(capped_from, capped)

        longs, underflowed = [], 0
        while tb.epoch() < capped_from + case["capped_epochs"]:
            readout, checked = await checker.epoch()
            if readout.epoch < capped_from:
                continue
            longs.append(readout.average[1].value())
            if checked is not None:
                underflowed += any(checked.model.step_under)
            if len(longs) % 10 == 1:
                plant = driver.results[readout.epoch - 1]["die"]
                self.logger.info(f"epoch {readout.epoch}: plant {plant:.1f} W, short "
                                 f"{readout.average[0].value():.2f} W, long {longs[-1]:.2f} W, "
                                 f"log f {readout.log_f[0]}")

        limit = capped.limit[1]
        over = [value > limit * (1.0 + SETTLE_BAND) for value in longs]
        down = over.index(False) if False in over else None
        stays = down is not None and not any(over[down:])
        tail = longs[case["down_epochs"]:]
        self.logger.info(f"long average first within 2% above {limit} W after {down} runs "
                         f"(at most {case['down_epochs']}), from {longs[0]:.1f} W; afterwards "
                         f"{min(tail):.1f} to {max(tail):.1f} W, {underflowed} runs with an "
                         f"underflowed step")
        await checker.report()
        assert underflowed, "no run took an underflowed step, so the case checks nothing"
        assert longs[0] > limit * (1.0 + SETTLE_BAND), "the die was not over its lowered limit"
        assert down is not None and down <= case["down_epochs"], (
            f"long average still more than 2% over {limit} W after {case['down_epochs']} runs: "
            f"{[round(value, 1) for value in longs[:case['down_epochs'] + 1]]}")
        assert stays, f"long average went back over {limit} W by more than 2%"


# ============================================================================
# Published flags across an aborted run
# ============================================================================
def limit_instance(dut):
    """The limit controller, found by its module name."""
    for child in dut:
        if getattr(child, "_def_name", None) == "chb_limit_ctrl":
            return child
    raise AssertionError("no chb_limit_ctrl instance under the top")


async def starve_limit(tb, ctrl, epoch, epoch_cycle):
    """Hold the low-priority LNS port off from `epoch_cycle` of `epoch` to the boundary.

    The request is hidden from the arbiter and ready from the controller, so
    no item is accepted and none reaches the LNS unit.
    """
    await tb.until(tb.clock.cycle_of(epoch, epoch_cycle))
    ctrl.lns_req_valid_o.value = Force(0)
    ctrl.lns_req_ready_i.value = Force(0)
    await tb.cycles(1)
    held = int(ctrl.lns_req_ready_i.value) == 0 and int(ctrl.lns_req_valid_o.value) == 0
    await tb.until(tb.clock.cycle_of(epoch + 1, 0))
    ctrl.lns_req_valid_o.value = Release()
    ctrl.lns_req_ready_i.value = Release()
    return held


class PublishedFlags:
    """Reads clamped and current_limited and compares them with the last completed run."""

    def __init__(self, tb, log):
        self.tb = tb
        self.log = log
        self.completed = [(None, (0, 0))]
        self.errors = []
        self.reads = 0

    def completes(self, epoch, flags):
        self.completed.append((epoch, flags))

    def expected(self, epoch, epoch_cycle):
        latest = self.completed[0][1]
        for done, flags in self.completed[1:]:
            if done < epoch or (done == epoch and epoch_cycle >= POSTING_CYCLE):
                latest = flags
        return latest

    async def check(self, epoch, epoch_cycle):
        tb = self.tb
        await tb.until(tb.clock.cycle_of(epoch, epoch_cycle))
        state = await tb.read("LIMIT_STATE")
        self.compare(epoch, epoch_cycle, state)

    def compare(self, epoch, epoch_cycle, state):
        tb = self.tb

        # The flags hold from one posting cycle to the cycle before the next
        change = tb.clock.cycle_of(epoch + (epoch_cycle >= POSTING_CYCLE), POSTING_CYCLE)
        assert tb.cycle < change - 4, (
            f"LIMIT_STATE read from epoch cycle {epoch_cycle} of epoch {epoch} ended in cycle "
            f"{tb.epoch_cycle()} of epoch {tb.epoch()}, past the posting in cycle {POSTING_CYCLE}")
        seen, want = state_flags(state), self.expected(epoch, epoch_cycle)
        self.reads += 1
        self.log.info(f"epoch {epoch} cycle {epoch_cycle}: clamped 0x{seen[0]:02x}, "
                      f"current_limited 0x{seen[1]:02x}")
        if seen != want:
            self.errors.append(f"epoch {epoch} cycle {epoch_cycle}: clamped 0x{seen[0]:02x}, "
                               f"current_limited 0x{seen[1]:02x}, last completed run "
                               f"0x{want[0]:02x} and 0x{want[1]:02x}")


@test()
class LawFlagsAcrossAbort(ChbTest):
    """An overrun aborts a run whose flags differ, and firmware reads the last complete run."""

    WATCHDOG_CYCLES = 30 * 320

    async def body(self, tb):
        case = CASES["abort"]
        errors = []
        ctrl = limit_instance(tb.dut)
        die, _ = await start_limit(tb, case["counts"])
        under = limit_settings(case, limit=(ratio_of(die.log + case["limit_log"]),) * 2,
                               current_max=case["open_current"])
        capped = replace(under, current_max=case["over_current"])
        over = replace(under, limit=(ratio_of(die.log - case["limit_log"]),) * 2)
        first = await enable(tb, under)
        checker = ExactLimit(tb, self.logger)
        published = PublishedFlags(tb, self.logger)
        early, middle = case["read_cycles"]

        async def middle_read(epoch, staged=None):
            if staged is not None:
                await change(tb, staged, ["LIMIT_SHORT", "LIMIT_LONG", "CURRENT_MAX"])
            await published.check(epoch, middle)

        async def complete(epoch, settings, staged=None):
            await published.check(epoch, early)
            result, readout = await checker.run(
                epoch, settings, before_status=lambda: middle_read(epoch, staged))
            published.completes(epoch, run_flags(result))
            published.compare(epoch, STATUS_READ_CYCLE,
                              readout.clamped << 8 | readout.current_limited << 16)
            return result, readout

        # The status read of the last complete run ends after the boundary, so the
        # interrupt model learns of the starved run before the runs start
        aborted = first + case["runs_before"]
        tb.irq.stages.starve(aborted, case["starve_cycle"])

        # Complete runs, the last one staging a current cap under every cluster
        epoch = first
        for run in range(case["runs_before"]):
            last = run == case["runs_before"] - 1
            _, held = await complete(epoch, under, capped if last else None)
            epoch += 1

        # The starved run and the skipped start after it
        assert epoch == aborted
        starving = cocotb.start_soon(starve_limit(tb, ctrl, aborted, case["starve_cycle"]))
        await published.check(aborted, early)
        await tb.until(tb.clock.cycle_of(aborted, POWER_READ_CYCLE))
        powers = await read_powers(tb)
        vcodes = checker.vcodes.get(aborted - 1, tb.regulators.vcode)
        volts = [voltage_word(vcodes[c]) for c in range(NUM_CLUSTERS)]
        state = deepcopy(checker.state)
        result = LimitModel(capped, state).step(powers[0], powers[1], volts)
        self.logger.info(f"the aborted run would publish clamped 0x{run_flags(result)[0]:02x} and "
                         f"current_limited 0x{run_flags(result)[1]:02x}")
        if run_flags(result) == published.expected(aborted, 0):
            errors.append(f"the aborted run has the flags {run_flags(result)} of the run before "
                          f"it, so the case checks nothing")
        await middle_read(aborted, over)
        await tb.until(tb.clock.cycle_of(aborted, STATUS_READ_CYCLE))
        readout = await read_limit(tb)
        published.compare(aborted, STATUS_READ_CYCLE,
                          readout.clamped << 8 | readout.current_limited << 16)

        # Results up to the starved item keep their effect, the steps and the posting do not
        kept = (readout.average, readout.headroom, readout.log_f, readout.finish_cycle)
        want = (result.average, result.headroom, held.log_f, LIMIT_POST_CYCLE)
        if kept != want:
            errors.append(f"aborted run: averages, headroom, log f and finish cycle {kept}, "
                          f"expected {want}")
        checker.state.average = list(result.average)
        held_flags = await starving
        if not held_flags:
            errors.append("the LNS handshake of the limit controller could not be forced")

        skipped = aborted + 1
        await published.check(skipped, early)
        overruns = await tb.read("LIMIT_OVERRUN_COUNT")
        irq = await tb.read("IRQ_STATUS")
        await published.check(skipped, middle)
        await tb.until(tb.clock.cycle_of(skipped, STATUS_READ_CYCLE))
        readout = await read_limit(tb)
        published.compare(skipped, STATUS_READ_CYCLE,
                          readout.clamped << 8 | readout.current_limited << 16)
        if overruns != 1 or not irq & IRQ_LIMIT_OVERRUN:
            errors.append(f"LIMIT_OVERRUN_COUNT {overruns} and IRQ_STATUS 0x{irq:04x} after the "
                          f"abort, expected 1 and LIMIT_OVERRUN")
        if (readout.average, readout.log_f, readout.finish_cycle) != (want[0], want[2], want[3]):
            errors.append(f"skipped run moved the limit state: {readout}")

        # Complete runs over the limit after the abort
        epoch = skipped + 1
        for _ in range(case["runs_after"]):
            await complete(epoch, over)
            epoch += 1

        errors.extend(published.errors)
        for line in errors:
            self.logger.error(line)
        self.logger.info(f"{published.reads} reads of the published flags")
        checker.report(case["runs_before"] + case["runs_after"])
        assert tb.irq.stages.aborted_runs == 1, "the interrupt model saw no aborted run"
        assert not errors, f"{len(errors)} checks of the aborted run and the published flags failed"
