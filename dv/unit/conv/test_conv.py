# ============================================================================
# test_conv.py : log and antilog converter accuracy and timing
# ============================================================================

import random
from pathlib import Path

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

CLOCK_PERIOD_PS = 3126
LATENCY = 2

MODE_LOG_COUNT = 0
MODE_LOG_FILE = 1
MODE_ALOG = 2

EXHAUSTIVE_EXPONENT = -12
SAMPLES_PER_EXPONENT = 3072
LOG_MAX = 16383
LOG_MIN = -16384

TARGET_MAX_ULP = 1.0
TARGET_CORRECT = 0.85

SEED_EXPONENT_SAMPLES = 0x5EED_C0E1
SEED_TIMING = 0x5EED_C0E2
SEED_RESET_TRAFFIC = 0x5EED_C0E4

# ============================================================================
# Field packing
# ============================================================================


def pack_log_req(tag, value, exponent):
    return (tag << 30) | (value << 6) | (exponent & 0x3F)


def pack_alog_req(src, tag, zero, sign, log):
    return (src << 23) | (tag << 17) | (zero << 16) | (sign << 15) | (log & 0x7FFF)


def unpack_log_rsp(word):
    log = (word >> 2) & 0x7FFF
    return dict(tag=(word >> 19) & 0x3F, zero=(word >> 18) & 1, sign=(word >> 17) & 1,
                log=log - (1 << 15) if log >> 14 else log, overflow=(word >> 1) & 1,
                underflow=word & 1)


def unpack_alog_rsp(word):
    return dict(src=(word >> 55) & 1, tag=(word >> 49) & 0x3F, res=(word >> 1) & ((1 << 48) - 1),
                sign=word & 1)


# ============================================================================
# Reference model (float64)
# ============================================================================


def signed15(field):
    field = np.asarray(field, dtype=np.int64)
    return np.where(field >= 1 << 14, field - (1 << 15), field)


def check_log(values, exponents, words):
    """Check log responses against float64 and return (max ulp, share correct, misses)."""
    values = np.asarray(values, dtype=np.int64)
    exponents = np.asarray(exponents, dtype=np.int64)
    words = np.asarray(words, dtype=np.int64)
    log = signed15(words & 0x7FFF)
    sign = (words >> 15) & 1
    zero = (words >> 16) & 1
    underflow = (words >> 17) & 1
    overflow = (words >> 18) & 1

    errors = []
    is_zero = values == 0
    if np.any(zero[is_zero] != 1) or np.any((log | sign | overflow | underflow)[is_zero] != 0):
        errors.append("zero input does not give the zero word")

    with np.errstate(divide="ignore"):
        ideal = 1024.0 * (np.log2(np.where(is_zero, 1, values).astype(np.float64)) + exponents)
    live = ~is_zero
    must_overflow = live & (ideal >= LOG_MAX + 1)
    may_overflow = live & (ideal > LOG_MAX)
    must_underflow = live & (ideal <= LOG_MIN - 1)
    may_underflow = live & (ideal < LOG_MIN)
    if np.any(overflow[must_overflow] != 1) or np.any(overflow[~may_overflow] != 0):
        errors.append("overflow flag outside its rule")
    if np.any(underflow[must_underflow] != 1) or np.any(underflow[~may_underflow] != 0):
        errors.append("underflow flag outside its rule")
    saturated = live & (overflow == 1)
    if np.any(log[saturated] != LOG_MAX) or np.any(zero[saturated] != 0):
        errors.append("overflow does not give the largest log")
    flushed = live & (underflow == 1)
    if np.any(zero[flushed] != 1) or np.any(log[flushed] != 0):
        errors.append("underflow does not give the zero word")

    normal = live & (overflow == 0) & (underflow == 0)
    if np.any(zero[normal] != 0) or np.any(sign[normal] != 0):
        errors.append("zero or sign set on a normal result")
    ulp_error = np.abs(log[normal] - ideal[normal])
    correct = log[normal] == np.round(ideal[normal])
    miss_index = np.flatnonzero(normal)[~correct]
    misses = [(int(values[i]), int(exponents[i]), int(log[i]), float(ideal[i])) for i in miss_index]
    max_ulp = float(ulp_error.max()) if ulp_error.size else 0.0
    share = float(np.mean(correct)) if correct.size else 1.0
    return max_ulp, share, misses, errors


def check_alog(logs, zero_in, sign_in, res, sign_out):
    logs = np.asarray(logs, dtype=np.int64)
    res = np.asarray(res, dtype=np.int64)
    errors = []
    if np.any(sign_out != sign_in):
        errors.append("sign not copied")
    if np.any(res[zero_in == 1] != 0):
        errors.append("zero input does not give 0")
    live = zero_in == 0
    logs, res = logs[live], res[live]
    ideal = np.exp2(logs / 1024.0) * 65536.0
    grid = np.exp2(np.maximum((logs >> 10) + 4, 0)).astype(np.int64)
    if np.any(res % grid != 0):
        errors.append("result not a multiple of its ulp")
    ulp_error = np.abs(res - ideal) / grid
    correct = res == np.round(ideal / grid).astype(np.int64) * grid
    misses = [(int(logs[i]), int(res[i]), float(ideal[i])) for i in np.flatnonzero(~correct)]
    return float(ulp_error.max()), float(np.mean(correct)), misses, errors


def report(dut, name, max_ulp, share, misses, errors, miss_file, miss_format):
    Path(miss_file).write_text("".join(miss_format(m) + "\n" for m in misses))
    shown = ", ".join(miss_format(m) for m in misses[:6])
    dut._log.info(f"{name}: max error {max_ulp:.3f} ulp (target < {TARGET_MAX_ULP}), "
                  f"correctly rounded {100 * share:.2f}% (target >= {100 * TARGET_CORRECT:.0f}%), "
                  f"{len(misses)} misses in {miss_file}")
    if misses:
        dut._log.info(f"{name}: first misses {shown}")
    assert not errors, f"{name}: " + "; ".join(errors)
    assert max_ulp < TARGET_MAX_ULP, f"{name}: max error {max_ulp:.3f} ulp"
    assert share >= TARGET_CORRECT, f"{name}: only {100 * share:.2f}% correctly rounded"


# ============================================================================
# Bench control
# ============================================================================


async def start(dut):
    dut.rst_n.value = 0
    dut.sweep_start_i.value = 0
    dut.sweep_mode_i.value = 0
    dut.sweep_count_i.value = 0
    dut.sweep_exponent_i.value = 0
    dut.log_valid_i.value = 0
    dut.log_req_i.value = 0
    dut.alog_valid_i.value = 0
    dut.alog_req_i.value = 0
    Clock(dut.clk, CLOCK_PERIOD_PS, unit="ps").start(start_high=False)
    await ClockCycles(dut.clk, 3)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    await ClockCycles(dut.clk, 2)


async def sweep(dut, mode, count, exponent=0):
    await FallingEdge(dut.clk)
    dut.sweep_mode_i.value = mode
    dut.sweep_count_i.value = count
    dut.sweep_exponent_i.value = exponent & 0x3F
    dut.sweep_start_i.value = 1
    await FallingEdge(dut.clk)
    dut.sweep_start_i.value = 0
    await RisingEdge(dut.sweep_done_o)
    await ClockCycles(dut.clk, 2)


# ============================================================================
# Accuracy sweeps
# ============================================================================


@cocotb.test()
async def test_log_exhaustive(dut):
    """Every 24-bit value at one exponent."""
    await start(dut)
    count = 1 << 24
    await sweep(dut, MODE_LOG_COUNT, count, EXHAUSTIVE_EXPONENT)
    words = np.fromfile("log_sweep.bin", dtype="<u4").astype(np.int64)
    assert words.size == count, f"{words.size} responses for {count} requests"
    values = np.arange(count, dtype=np.int64)
    assert np.all(((words >> 19) & 0x3F) == (values & 0x3F)), "tags out of order"
    result = check_log(values, np.full(count, EXHAUSTIVE_EXPONENT), words & 0x7FFFF)
    report(dut, "log exhaustive", *result, "log_misses.txt",
           lambda m: f"value={m[0]} exp={m[1]} got={m[2]} ideal={m[3]:.4f}")


@cocotb.test()
async def test_log_every_exponent(dut):
    """Sampled values, powers of two and range edges at every exponent."""
    await start(dut)
    rng = np.random.default_rng(SEED_EXPONENT_SAMPLES)
    fixed = [0, 1, 2, 3, (1 << 24) - 1, (1 << 23), (1 << 23) + 1, (1 << 12) - 1, 1 << 16]
    fixed += [1 << bit for bit in range(24)]
    values, exponents = [], []
    for exponent in range(-32, 32):
        # Values whose log lies near the overflow and underflow limits
        for limit in (LOG_MAX + 0.5, LOG_MIN - 0.5):
            centre = 2.0 ** (limit / 1024.0 - exponent)
            if 1 <= centre < (1 << 24):
                base = int(centre)
                fixed_edge = [v for v in range(base - 3, base + 4) if 0 < v < (1 << 24)]
            else:
                fixed_edge = []
            values += fixed_edge
            exponents += [exponent] * len(fixed_edge)
        sample = list(rng.integers(1, 1 << 24, SAMPLES_PER_EXPONENT)) + fixed
        values += sample
        exponents += [exponent] * len(sample)
    values = np.array(values, dtype=np.int64)
    exponents = np.array(exponents, dtype=np.int64)
    stimulus = (values | ((exponents & 0x3F) << 24)).astype(np.int64)
    Path("log_stimulus.hex").write_text("".join(f"{int(w):08x}\n" for w in stimulus))
    await sweep(dut, MODE_LOG_FILE, len(values))
    words = np.fromfile("log_sweep.bin", dtype="<u4").astype(np.int64)
    assert words.size == len(values), f"{words.size} responses for {len(values)} requests"
    result = check_log(values, exponents, words & 0x7FFFF)
    report(dut, "log every exponent", *result, "log_exponent_misses.txt",
           lambda m: f"value={m[0]} exp={m[1]} got={m[2]} ideal={m[3]:.4f}")


@cocotb.test()
async def test_alog_exhaustive(dut):
    """Every log of both signs, with and without the zero flag."""
    await start(dut)
    count = 1 << 17
    await sweep(dut, MODE_ALOG, count)
    words = np.fromfile("alog_sweep.bin", dtype="<u4").astype(np.int64).reshape(-1, 2)
    assert words.shape[0] == count, f"{words.shape[0]} responses for {count} requests"
    index = np.arange(count, dtype=np.int64)
    res = words[:, 0] | ((words[:, 1] >> 16) << 32)
    tag = words[:, 1] & 0x3F
    sign = (words[:, 1] >> 6) & 1
    src = (words[:, 1] >> 7) & 1
    assert np.all(tag == (index & 0x3F)), "tags out of order"
    assert np.all(src == ((index >> 6) & 1)), "src not carried"
    assert np.all(res < (1 << 32)), "bits 47 to 32 set"
    result = check_alog(signed15(index & 0x7FFF), (index >> 16) & 1, (index >> 15) & 1, res, sign)
    report(dut, "antilog exhaustive", *result, "alog_misses.txt",
           lambda m: f"log={m[0]} got={m[1]} ideal={m[2]:.4f}")


# ============================================================================
# Timing, order and reset
# ============================================================================


async def drive_and_watch(dut, rng, cycles, reset_at=None, reset_len=0):
    """Random requests on both converters; checks latency, tags and results."""
    requests = []
    seen = []
    release_cycle = None
    for cycle in range(cycles + LATENCY + 2):
        await FallingEdge(dut.clk)
        if reset_at is not None and cycle == reset_at:
            dut.rst_n.value = 0
        if reset_at is not None and cycle == reset_at + reset_len:
            dut.rst_n.value = 1
            release_cycle = cycle
        # Ports are sampled before this cycle's reset change takes effect
        in_reset = reset_at is not None and reset_at <= cycle < reset_at + reset_len
        sampled_in_reset = reset_at is not None and reset_at < cycle <= reset_at + reset_len

        # responses of this cycle
        if int(dut.log_rsp_valid_o.value):
            seen.append(("log", cycle, unpack_log_rsp(int(dut.log_rsp_o.value))))
        if int(dut.alog_rsp_valid_o.value):
            seen.append(("alog", cycle, unpack_alog_rsp(int(dut.alog_rsp_o.value))))
        if sampled_in_reset:
            assert not int(dut.log_rsp_valid_o.value), "log response during reset"
            assert not int(dut.alog_rsp_valid_o.value), "antilog response during reset"

        # requests of this cycle
        first_after_reset = cycle == release_cycle
        log_valid = cycle < cycles and (rng.random() < 0.7 or first_after_reset)
        alog_valid = cycle < cycles and (rng.random() < 0.7 or first_after_reset)
        dut.log_valid_i.value = int(log_valid)
        dut.alog_valid_i.value = int(alog_valid)
        if log_valid:
            req = (rng.randrange(64), rng.randrange(1 << 24) >> rng.randrange(24), rng.randrange(-32, 32))
            dut.log_req_i.value = pack_log_req(*req)
            requests.append(("log", cycle, req, in_reset))
        if alog_valid:
            req = (rng.randrange(2), rng.randrange(64), int(rng.random() < 0.05), rng.randrange(2),
                   rng.randrange(-16384, 16384))
            dut.alog_req_i.value = pack_alog_req(*req)
            requests.append(("alog", cycle, req, in_reset))
    dut.log_valid_i.value = 0
    dut.alog_valid_i.value = 0
    return requests, seen, release_cycle


def match(requests, seen, reset_at=None, release_cycle=None):
    """Pair every response with the request LATENCY cycles before it."""
    expected = {}
    for kind, cycle, req, in_reset in requests:
        lost = reset_at is not None and cycle < release_cycle and cycle + LATENCY > reset_at
        if not in_reset and not lost:
            expected[(kind, cycle + LATENCY)] = req
    got = {(kind, cycle): rsp for kind, cycle, rsp in seen}
    missing = sorted(set(expected) - set(got))
    extra = sorted(set(got) - set(expected))
    assert not missing, f"{len(missing)} responses missing, first {missing[:3]}"
    assert not extra, f"{len(extra)} unexpected responses, first {extra[:3]}"

    log_rows, alog_rows = [], []
    for key, req in expected.items():
        rsp = got[key]
        if key[0] == "log":
            tag, value, exponent = req
            assert rsp["tag"] == tag, f"log tag {rsp['tag']} for {tag} at {key}"
            word = (rsp["overflow"] << 18) | (rsp["underflow"] << 17) | (rsp["zero"] << 16)
            word |= (rsp["sign"] << 15) | (rsp["log"] & 0x7FFF)
            log_rows.append((value, exponent, word))
        else:
            src, tag, zero, sign, log = req
            assert rsp["tag"] == tag and rsp["src"] == src, f"antilog tag or src wrong at {key}"
            alog_rows.append((log, zero, sign, rsp["res"], rsp["sign"]))
    if log_rows:
        values, exponents, words = map(np.array, zip(*log_rows))
        max_ulp, _, _, errors = check_log(values, exponents, words)
        assert not errors and max_ulp < TARGET_MAX_ULP, f"log results: {errors} {max_ulp}"
    if alog_rows:
        logs, zeros, signs, res, signs_out = map(np.array, zip(*alog_rows))
        max_ulp, _, _, errors = check_alog(logs, zeros, signs, res, signs_out)
        assert not errors and max_ulp < TARGET_MAX_ULP, f"antilog results: {errors} {max_ulp}"
    return len(expected)


@cocotb.test()
async def test_latency_and_order(dut):
    """Random gaps and back-to-back requests: each answered exactly 2 cycles later."""
    await start(dut)
    rng = random.Random(SEED_TIMING)
    requests, seen, _ = await drive_and_watch(dut, rng, 3000)
    answered = match(requests, seen)
    dut._log.info(f"{answered} responses matched at latency {LATENCY}")


@cocotb.test()
async def test_reset_in_traffic(dut):
    """Reset while requests flow; nothing in flight survives and the first cycle after works."""
    await start(dut)
    rng = random.Random(SEED_RESET_TRAFFIC)
    reset_at, reset_len = 400, 5
    requests, seen, release = await drive_and_watch(dut, rng, 1000, reset_at, reset_len)
    assert any(cycle == release for _, cycle, _, _ in requests), "no request in the first cycle"
    answered = match(requests, seen, reset_at, release)
    dut._log.info(f"{answered} responses matched around a reset at cycle {reset_at}")
