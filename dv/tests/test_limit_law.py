# ============================================================================
# test_limit_law.py : limit law edge cases and aborted limit runs
# ============================================================================

import json
from copy import deepcopy
from dataclasses import replace
from pathlib import Path

import cocotb
from cocotb.handle import Force, Release

from model import lns
from model.limit import LimitModel, LimitSettings, log_code, positive
from model.power import NUM_CLUSTERS
from power_bench import (LIMIT_POST_CYCLE, RATIO_MIN, SETTLE_BAND, TARGET_SETTLE_EPOCHS,
                         TARGET_SHORT_OVER_EPOCHS, LimitChecker, cluster_activity, commit,
                         longest_over, loop_settings, program, read_limit, settle_epochs,
                         start_plant)
from test_spec_power import (STATUS_READ_CYCLE, ExactLimit, change, enable, limit_settings,
                             ratio_of, read_powers, staging, start_limit, voltage_word)
from tb import ChbTest, test

CASES = json.loads((Path(__file__).parent / "cases" / "limit_law.json").read_text())

SEED_LARGE_GAIN = 0x5EED_7401
SEED_FAR_BELOW  = 0x5EED_7402

LNS_OVERFLOW      = 1
LNS_UNDERFLOW     = 2
IRQ_LIMIT_OVERRUN = 1 << 6
POWER_READ_CYCLE  = 8
ALL_CLUSTERS      = (1 << NUM_CLUSTERS) - 1

# Settings for the next run are staged after the run of the epoch has started
# and before LimitChecker reads its powers
STAGE_CYCLE       = 48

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

                result, readout = await checker.run(epoch, settings[index],
                                                    before_status=staging(tb, staged, LAW_NAMES))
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


# ============================================================================
# Shared checks of the directed law cases
# ============================================================================
def power_errors(label, die, cluster, cluster_logs, die_log) -> list:
    """The published powers a case is built on, as words."""
    errors = []
    logs = [None if word.zero or word.sign else word.log for word in cluster]
    if logs != list(cluster_logs):
        errors.append(f"{label}: cluster power logs {logs}, the case needs {list(cluster_logs)}")
    if die_log is not None and (die.zero or die.sign or die.log != die_log):
        errors.append(f"{label}: die power 0x{die.pack():05x}, the case needs log {die_log}")
    return errors


def run_errors(label, readout, log_f, clamped, current_limited) -> list:
    """LOG_Fn and the published flags of one run against the specified values."""
    seen = (readout.log_f, readout.clamped, readout.current_limited)
    want = (list(log_f), clamped, current_limited)
    if seen == want:
        return []
    return [f"{label}: LOG_F {readout.log_f}, CLAMPED 0x{readout.clamped:02x}, CURRENT_LIMITED "
            f"0x{readout.current_limited:02x}; specified LOG_F {list(log_f)}, CLAMPED "
            f"0x{clamped:02x}, CURRENT_LIMITED 0x{current_limited:02x}"]


def finish(test, checker, runs, errors):
    for line in errors:
        test.logger.error(line)
    checker.report(runs)
    assert not errors, f"{len(errors)} checks of the specified law failed: {errors[0]}"


# ============================================================================
# Budgets that the current cap leaves at zero or below
# ============================================================================
class ResetCapSettings(LimitSettings):
    """Limit settings that leave CURRENT_MAX at its reset value, the zero word."""

    def registers(self) -> dict:
        words = super().registers()
        del words["CURRENT_MAX"]
        return words


def cap_settings(case, **changes) -> LimitSettings:
    """Settings of the cap cases, with both limits above the die power and equal weights."""
    limit = ratio_of(case["limit_log"])
    base = dict(limit=(limit, limit), current_max=0.0,
                weight=(ratio_of(case["weight_log"]),) * NUM_CLUSTERS)
    return limit_settings(case, **{**base, **changes})


async def start_cap_case(tb, case):
    die, cluster = await start_limit(tb, case["counts"])
    return power_errors("powers", die, cluster, [case["cluster_log"]] * NUM_CLUSTERS,
                        case["die_log"])


@test()
class ZeroCurrentCap(ChbTest):
    """CURRENT_MAX left at the zero word caps every budget at zero, so every cluster goes to
    LOG_F_MIN in the first run and stays there. A cap of 2^-16 A, which is positive, is then
    taken as a budget and gives a step, not the lower clamp."""

    WATCHDOG_CYCLES = 30 * 320

    async def body(self, tb):
        case = CASES["current_cap"]
        errors = await start_cap_case(tb, case)
        base = cap_settings(case)
        zero = ResetCapSettings(**base.__dict__)
        tiny_case = case["tiny"]
        tiny = replace(base, current_max=ratio_of(tiny_case["current_max_log"]),
                       gain_shift=tiny_case["gain_shift"],
                       ratio_min=ratio_of(tiny_case["log_f_min"]))
        first = await enable(tb, zero)
        checker = ExactLimit(tb, self.logger)
        word = await tb.read("CURRENT_MAX")
        if word != lns.ZERO.pack():
            errors.append(f"CURRENT_MAX reads 0x{word:05x}, its reset value is the zero word")

        epoch = first
        for run in range(case["zero_runs"]):
            staged = tiny if run == case["zero_runs"] - 1 else None
            result, readout = await checker.run(
                epoch, zero,
                before_status=staging(tb, staged, ["CURRENT_MAX", "LIMIT_GAIN", "LOG_F_MIN"]))
            if not all(word.zero for word in result.budget):
                errors.append(f"run of epoch {epoch}: model budgets {result.budget} did not all "
                              f"take the zero cap, so the case checks nothing")
            errors += run_errors(f"zero cap, run {run + 1} (epoch {epoch})", readout,
                                 [case["zero_log_f"]] * NUM_CLUSTERS, ALL_CLUSTERS, ALL_CLUSTERS)
            epoch += 1

        # A positive cap is a budget, and the law steps from it
        result, readout = await checker.run(epoch, tiny)
        capped = all(positive(word) and word.log == tiny_case["current_max_log"]
                     for word in result.budget)
        if not capped or any(result.ratio_under) or any(result.ratio_over):
            errors.append(f"run of epoch {epoch}: model budgets {result.budget} are not the "
                          f"2^-16 cap with a ratio in range, so the contrast checks nothing")
        errors += run_errors(f"cap of 2^-16 A (epoch {epoch})", readout,
                             [tiny_case["log_f"]] * NUM_CLUSTERS, ALL_CLUSTERS, ALL_CLUSTERS)
        finish(self, checker, case["zero_runs"] + 1, errors)


@test()
class NegativeCurrentCap(ChbTest):
    """CURRENT_MAX of -1 A caps every budget at a negative value, so every cluster goes from
    the boot state to LOG_F_MIN (2500) in the first run."""

    WATCHDOG_CYCLES = 30 * 320

    async def body(self, tb):
        case = CASES["current_cap"]
        negative_case = case["negative"]
        errors = await start_cap_case(tb, case)
        negative = cap_settings(case, current_max=negative_case["current_max"])
        negative = replace(negative, ratio_min=ratio_of(negative_case["log_f_min"]))
        first = await enable(tb, negative)
        checker = ExactLimit(tb, self.logger)
        word = await tb.read("CURRENT_MAX")
        if word != negative_case["word"]:
            errors.append(f"CURRENT_MAX reads 0x{word:05x}, written 0x{negative_case['word']:05x}")

        result, readout = await checker.run(first, negative)
        if not all(word.sign and not word.zero for word in result.budget):
            errors.append(f"model budgets {result.budget} did not all take the negative cap, "
                          f"so the case checks nothing")
        errors += run_errors(f"cap of -1 A (epoch {first})", readout,
                             [negative_case["log_f"]] * NUM_CLUSTERS, ALL_CLUSTERS, ALL_CLUSTERS)
        finish(self, checker, 1, errors)


# ============================================================================
# Budget ratios beyond the Q5.10 range
# ============================================================================
def ratio_settings(common, case, gain_coef) -> LimitSettings:
    limit = ratio_of(case["limit_log"])
    return limit_settings({**common, "gain_coef": gain_coef}, limit=(limit, limit),
                          current_max=ratio_of(common["current_max_log"]),
                          weight=tuple(ratio_of(log) for log in case["weight_logs"]))


class RatioRangeCase(ChbTest):
    """One run per gain of a plan, on a setup whose ratio underflows or overflows its DIV.

    `SETUP` and `PLAN` name the setup and the plan of gains with the specified
    LOG_Fn and CLAMPED of each run. Every run is also compared with the model.
    """

    SETUP = None
    PLAN = None
    WATCHDOG_CYCLES = 30 * 320

    async def body(self, tb):
        common = CASES["ratio_range"]
        case = common[self.SETUP]
        plan = case[self.PLAN]
        die, cluster = await start_limit(tb, case["counts"])
        errors = power_errors("powers", die, cluster, case["cluster_logs"], case["die_log"])
        settings = [ratio_settings(common, case, gain) for gain in plan["gains"]]
        first = await enable(tb, settings[0])
        checker = ExactLimit(tb, self.logger, split_bounds=True)

        beyond = case["cluster"]
        for run, want in enumerate(plan["log_f"]):
            staged = settings[run + 1] if run + 1 < len(settings) else None
            epoch = first + run
            result, readout = await checker.run(epoch, settings[run],
                                                before_status=staging(tb, staged, ["LIMIT_GAIN"]))

            # The case must take the ratio it is named for, in its own cluster only
            flags = result.ratio_under if case["kind"] == "under" else result.ratio_over
            named = [c for c in range(NUM_CLUSTERS) if flags[c]]
            if named != [beyond] or any(result.ratio_under[c] and result.ratio_over[c]
                                        for c in range(NUM_CLUSTERS)):
                errors.append(f"run of epoch {epoch}: model ratios beyond the range "
                              f"under {result.ratio_under}, over {result.ratio_over}; the case "
                              f"wants cluster {beyond} {case['kind']}")
            errors += run_errors(f"GAIN_COEF {plan['gains'][run]}, run {run + 1} (epoch {epoch})",
                                 readout, want, plan["clamped"][run], 0)
            self.logger.info(f"GAIN_COEF {plan['gains'][run]}: log f {readout.log_f}, model "
                             f"budgets {[round(word.value(), 6) for word in result.budget]}")
        finish(self, checker, len(plan["log_f"]), errors)


@test()
class RatioBeyondRange(RatioRangeCase):
    """g_1 / P_1 = 2^-20 underflows its DIV and sends cluster 1 to LOG_F_MIN in the first run
    at a positive gain, while cluster 0 at 2^-12 steps by -768. In the second run cluster 1 is
    clamped at LOG_F_MIN over its share, and its term leaves B' negative, so every other budget
    is negative and every cluster goes to LOG_F_MIN."""

    SETUP = "underflow"
    PLAN = "positive"


@test()
class RatioBeyondRangeIgnoresGain(RatioRangeCase):
    """The underflowed ratio of cluster 1 sends it to LOG_F_MIN at GAIN_COEF 0 in the first
    run, while the other clusters stay at 4096. It keeps cluster 1 there at GAIN_COEF -16 in the
    second run, where the negative B' sends every other cluster to LOG_F_MIN as well."""

    SETUP = "underflow"
    PLAN = "zero_and_negative"


@test()
class RatioBeyondRangeOverflow(RatioRangeCase):
    """g_7 / P_7 = 2^16 overflows its DIV and sends cluster 7 to LOG_F_MAX at a positive
    gain, while the other clusters step within the range."""

    SETUP = "overflow"
    PLAN = "positive"


@test()
class RatioBeyondRangeOverflowIgnoresGain(RatioRangeCase):
    """The overflowed ratio of cluster 7 sends it to LOG_F_MAX at GAIN_COEF 0 in the first run,
    while the other clusters stay at 4096. It keeps cluster 7 there at GAIN_COEF -16 in the
    second run, where cluster 7 is clamped and the other clusters take their reversed steps."""

    SETUP = "overflow"
    PLAN = "zero_and_negative"


# ============================================================================
# Closed loop with a budget far below a cluster's power
# ============================================================================
@test()
class BudgetFarBelowPowerLoop(ChbTest):
    """A cluster with WEIGHT 2^-16 runs at the largest ratio, held there by a pinned clamp, and
    the limits then drop below its power. Its budget lies more than 2^16 below its power, so it
    goes to LOG_F_MIN in the first run, and the loop brings the long average within 2% of its
    limit and keeps the short window from running more than 5% over its limit for long."""

    WATCHDOG_CYCLES = (CASES["far_below_loop"]["pinned_epochs"]
                       + CASES["far_below_loop"]["capped_epochs"] + 30) * 320

    async def body(self, tb):
        case = CASES["far_below_loop"]
        far = case["cluster"]
        small = ratio_of(case["weight_log"])
        weights = tuple(small if c == far else (1.0 - small) / (NUM_CLUSTERS - 1)
                        for c in range(NUM_CLUSTERS))
        pinned = loop_settings(limit=tuple(case["open_limit"]), weight=weights,
                               ratio_min=case["pinned_ratio"], ratio_max=case["pinned_ratio"])
        capped = replace(pinned, limit=tuple(case["limit"]), ratio_min=RATIO_MIN)
        activity = cluster_activity(case["activity"])
        _, driver, start = await start_plant(tb, activity, SEED_FAR_BELOW, pinned)
        checker = LimitChecker(tb, pinned, self.logger)
        before = None
        while tb.epoch() < start + case["pinned_epochs"]:
            before, _ = await checker.epoch()

        # The lower limits and LOG_F_MIN are committed before the checker reads the powers of
        # the epoch, so the first run with them is predicted as well
        await tb.until_epoch_cycle(STAGE_CYCLE)
        await program(tb, {"LIMIT_SHORT": capped.limit_word(0).pack(),
                           "LIMIT_LONG": capped.limit_word(1).pack(),
                           "LOG_F_MIN": capped.low() & lns.LOG_MASK})
        await tb.commit()
        capped_from = tb.epoch() + 1
        assert tb.epoch_cycle() < LimitChecker.POWER_READ_CYCLE, "the commit came too late"
        checker.settings.set(capped_from, capped)

        shorts, longs, first = [], [], None
        while tb.epoch() < capped_from + case["capped_epochs"]:
            readout, checked = await checker.epoch()
            if readout.epoch < capped_from:
                before = readout
                continue
            if first is None:
                first = (before, readout, checked)
            shorts.append(readout.average[0].value())
            longs.append(readout.average[1].value())
            if len(longs) % 20 == 1:
                plant = driver.results[readout.epoch - 1]["die"]
                self.logger.info(f"epoch {readout.epoch}: plant {plant:.2f} W, short "
                                 f"{shorts[-1]:.3f} W, long {longs[-1]:.3f} W, "
                                 f"log f {readout.log_f}")

        # The first run after the drop
        previous, readout, checked = first
        top = log_code(case["pinned_ratio"])
        assert previous is not None and previous.log_f[far] == top, (
            f"cluster {far} was not at the pinned ratio before the drop: {previous}")
        assert checked is not None, "the first run after the drop was not predicted"
        power, budget = checked.cluster[far], checked.model.budget[far]
        self.logger.info(f"first run after the drop (epoch {readout.epoch}): cluster {far} power "
                         f"{power.value():.3f} W, model budget {budget.value():.3g} W, log f "
                         f"{readout.log_f[far]}")
        assert checked.model.ratio_under[far], (
            f"the budget of cluster {far} ({budget.value():.3g} W) is not more than 2^16 below "
            f"its power ({power.value():.3f} W), so the case checks nothing")

        settle = settle_epochs(longs, capped.limit[1])
        over = longest_over(shorts, capped.limit[0])
        self.logger.info(f"long window within 2% of {capped.limit[1]} W after {settle} epochs "
                         f"(target at most {TARGET_SETTLE_EPOCHS}); short window more than 5% "
                         f"over {capped.limit[0]} W for at most {over} epochs (target at most "
                         f"{TARGET_SHORT_OVER_EPOCHS})")
        assert readout.log_f[far] == capped.low(), (
            f"run of epoch {readout.epoch}: cluster {far} at log f {readout.log_f[far]} with a "
            f"budget more than 2^16 below its power, LOG_F_MIN {capped.low()}")
        await checker.report()
        assert settle is not None and settle <= TARGET_SETTLE_EPOCHS, (
            f"long-window average did not settle within 2% of {capped.limit[1]} W in "
            f"{TARGET_SETTLE_EPOCHS} epochs")
        assert over <= TARGET_SHORT_OVER_EPOCHS, (
            f"short window ran over by more than 5% for {over} epochs")
