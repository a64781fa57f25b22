# ============================================================================
# test_lns_unit.py : LNS unit accuracy, special cases and throughput
# ============================================================================

import random
from collections import deque
from pathlib import Path

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge

from lns_reference import (ESSENTIAL_ZERO, EXT_MAX, LOG_MAX, LOG_MIN, OP_ADD, OP_DIV, OP_MUL,
                           OP_SCALE, OP_SUB, ZERO, Request, approximate_error, db, expected, sb,
                           unpack_response, word)

CLOCK_PERIOD_PS = 3126
LATENCY         = 5

TARGET_MAX_ULP  = 1.0
TARGET_CORRECT  = 0.85
EXT_BOUND_ULP   = 16
SWEEP_END       = 12800
EXT_STRIDE      = 11

SEED_RANDOM_OPS = 0x5EED_0401
SEED_EXTENDED   = 0x5EED_0402
SEED_DEPENDENT  = 0x5EED_0403
SEED_RESET      = 0x5EED_0404
SEED_SCALE      = 0x5EED_0405

RANDOM_OPS      = 6000
EXTENDED_OPS    = 4000
CHAINS          = 8
CHAIN_STEPS     = 250

# Sweep regions as magnitudes of r in 2^-10 units, for the miss listing
SB_REGIONS = [
    ("sb m 0..2", 0, 2048),
    ("sb m 2..4", 2048, 4096),
    ("sb m 4..8", 4096, 8192),
    ("sb m 8..11.53", 8192, ESSENTIAL_ZERO),
    ("sb essential zero", ESSENTIAL_ZERO, SWEEP_END + 1),
]
DB_REGIONS = [
    ("db co-transformation", 1, 512),
    ("db m 0.5..1", 512, 1024),
    ("db m 1..2", 1024, 2048),
    ("db m 2..4", 2048, 4096),
    ("db m 4..8", 4096, 8192),
    ("db m 8..11.53", 8192, ESSENTIAL_ZERO),
    ("db essential zero", ESSENTIAL_ZERO, SWEEP_END + 1),
]

# ============================================================================
# Driving
# ============================================================================


async def start(dut):
    dut.req_valid_i.value = 0
    dut.req_i.value = 0
    dut.rst_n.value = 0
    Clock(dut.clk, CLOCK_PERIOD_PS, unit="ps").start(start_high=False)
    await ClockCycles(dut.clk, 4)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    await ClockCycles(dut.clk, 2)


def sample(dut):
    if int(dut.rsp_valid_o.value):
        return unpack_response(int(dut.rsp_o.value))
    return None


async def stream(dut, requests):
    """Drive one request (or None for an idle cycle) per cycle; return the responses.

    Every response is checked to arrive exactly LATENCY cycles after its
    request, with src and tag carried, so the list lines up with `requests`.
    """
    issued = {}
    responses = [None] * len(requests)
    total = len(requests) + LATENCY + 2
    for cycle in range(total):
        await FallingEdge(dut.clk)
        response = sample(dut)
        source = cycle - LATENCY
        if source in issued:
            assert response is not None, f"no response in cycle {cycle} for request {source}"
            request = requests[source]
            assert (response.src, response.tag) == (request.src, request.tag), \
                f"request {source}: src/tag {response.src}/{response.tag} returned"
            responses[source] = response
        else:
            assert response is None, f"response in cycle {cycle} without a request"
        if cycle < len(requests) and requests[cycle] is not None:
            dut.req_valid_i.value = 1
            dut.req_i.value = requests[cycle].pack()
            issued[cycle] = True
        else:
            dut.req_valid_i.value = 0
    return responses


def tagged(requests, rng=None):
    result = []
    for index, request in enumerate(requests):
        src = rng.randrange(2) if rng else 0
        result.append(Request(request.op, request.a, request.b, request.ext, request.a_ext,
                              request.coef, request.shift, index & 0x7F, src))
    return result


# ============================================================================
# Checking
# ============================================================================


def check(request, response):
    """Return the error in result ulps (0 for exact results); raise on a fault."""
    expect = expected(request)
    if expect.exact is not None:
        want = expect.exact
        got = (response.res, response.res_ext, response.overflow, response.underflow)
        assert got == (want.res, want.res_ext, want.overflow, want.underflow), \
            f"{request}: expected {want}, got {response}"
        return 0.0
    error = approximate_error(expect, response)
    assert error is not None, f"{request}: malformed response {response} for {expect}"
    bound = EXT_BOUND_ULP if expect.extended else TARGET_MAX_ULP
    assert error <= bound, f"{request}: error {error:.3f} ulp over {bound}, got {response}"
    return error


def compact(values):
    """Runs of consecutive integers as 'a..b' text."""
    runs = []
    for value in values:
        if runs and value == runs[-1][1] + 1:
            runs[-1][1] = value
        else:
            runs.append([value, value])
    return ", ".join(f"{a}" if a == b else f"{a}..{b}" for a, b in runs)


def function_report(dut, name, magnitudes, logs, exact_logs, regions):
    errors = np.abs(logs - exact_logs)
    rounded = np.floor(exact_logs + 0.5)
    hits = logs == rounded
    share = hits.mean()
    dut._log.info(f"{name}: {len(logs)} inputs, max error {errors.max():.3f} ulp, mean "
                  f"{errors.mean():.3f} ulp, correctly rounded {100 * share:.2f}%")
    for label, low, high in regions:
        inside = (magnitudes >= low) & (magnitudes < high)
        missed = compact(magnitudes[inside & ~hits].tolist())
        if len(missed) > 60:
            missed = missed[:missed.rindex(",", 0, 60)] + ", ..."
        count = (inside & ~hits).sum()
        dut._log.info(f"  {label:22} misses {count:4} of {inside.sum():5}   {missed}")
    path = Path.cwd() / f"lns_{name}_misses.txt"
    with path.open("w") as listing:
        listing.write("# -r in 2^-10 units, result log, exact log (both in 2^-10 units)\n")
        for magnitude, log, exact_log in zip(magnitudes[~hits], logs[~hits], exact_logs[~hits]):
            listing.write(f"{magnitude} {int(log)} {exact_log:.6f}\n")
    dut._log.info(f"  full list in {path}")
    assert errors.max() <= TARGET_MAX_ULP, f"{name} max error {errors.max():.3f} ulp"
    assert share >= TARGET_CORRECT, f"{name} correctly rounded {100 * share:.2f}%"


# ============================================================================
# Exhaustive function sweeps
# ============================================================================


async def sweep(dut, name, op, regions, function, first):
    """ADD or SUB of 1.0 and 2^(-M/1024) for every M, checked against float64."""
    await start(dut)
    magnitudes = np.arange(first, SWEEP_END + 1)
    requests = tagged([Request(op, word(0), word(-int(m))) for m in magnitudes])
    responses = await stream(dut, requests)
    logs = []
    for request, response in zip(requests, responses):
        check(request, response)
        assert not response.res.zero and response.res.sign == 0
        logs.append(response.res.log)
    exact_logs = function(-magnitudes / 1024.0) * 1024.0
    function_report(dut, name, magnitudes, np.array(logs), exact_logs, regions)


@cocotb.test()
async def test_sb_exhaustive(dut):
    await sweep(dut, "sb", OP_ADD, SB_REGIONS, sb, 0)


@cocotb.test()
async def test_db_exhaustive(dut):
    await sweep(dut, "db", OP_SUB, DB_REGIONS, db, 1)


@cocotb.test()
async def test_extended_sweep(dut):
    """ADD and SUB on the extended fraction, every 11th r in 2^-16 steps."""
    await start(dut)
    for name, op, first in (("ext sb", OP_ADD, 0), ("ext db", OP_SUB, 1)):
        magnitudes = range(first, SWEEP_END << 6, EXT_STRIDE)
        requests = tagged([Request(op, word(0), word(-(m >> 6)), ext=1, a_ext=m & EXT_MAX)
                           for m in magnitudes])
        responses = await stream(dut, requests)
        errors = np.array([check(q, p) for q, p in zip(requests, responses)])
        dut._log.info(f"{name}: {len(errors)} inputs, max error {errors.max():.2f} ulp of "
                      f"2^-16, mean {errors.mean():.2f}")


# ============================================================================
# Directed cases
# ============================================================================


def directed_requests():
    cases = []

    # Subtraction near the singularity and at the co-transformation edges
    for magnitude in (1, 31, 32, 33, 307, 511, 512, 513):
        cases.append(Request(OP_SUB, word(0), word(-magnitude)))
        cases.append(Request(OP_SUB, word(-magnitude, 1), word(0, 1)))
        cases.append(Request(OP_ADD, word(-magnitude), word(0, 1)))

    # Essential-zero point and one ulp either side
    for magnitude in (ESSENTIAL_ZERO - 1, ESSENTIAL_ZERO, ESSENTIAL_ZERO + 1):
        cases.append(Request(OP_ADD, word(2000), word(2000 - magnitude)))
        cases.append(Request(OP_SUB, word(2000), word(2000 - magnitude)))
        cases.append(Request(OP_ADD, word(-3000 - magnitude, 1), word(-3000, 1)))

    # Exact zero from equal magnitudes
    cases.append(Request(OP_SUB, word(1234), word(1234)))
    cases.append(Request(OP_ADD, word(-77, 0), word(-77, 1)))
    cases.append(Request(OP_SUB, word(5, 1), word(5, 1), ext=1, a_ext=0))
    cases.append(Request(OP_SUB, word(5), word(5), ext=1, a_ext=1))

    # Zero operands
    for op in (OP_ADD, OP_SUB):
        cases.append(Request(op, ZERO, word(300, 1)))
        cases.append(Request(op, word(-300, 1), ZERO, ext=1, a_ext=17))
        cases.append(Request(op, ZERO, ZERO))
    cases.append(Request(OP_MUL, ZERO, word(5)))
    cases.append(Request(OP_MUL, word(5), ZERO))
    cases.append(Request(OP_DIV, ZERO, word(5)))
    cases.append(Request(OP_DIV, word(5, 1), ZERO))
    cases.append(Request(OP_DIV, ZERO, ZERO))
    cases.append(Request(OP_SCALE, ZERO, coef=3, shift=1))

    # Saturation of MUL and DIV
    cases.append(Request(OP_MUL, word(LOG_MAX), word(0)))
    cases.append(Request(OP_MUL, word(LOG_MAX), word(1)))
    cases.append(Request(OP_MUL, word(10000, 1), word(10000)))
    cases.append(Request(OP_MUL, word(LOG_MIN), word(0)))
    cases.append(Request(OP_MUL, word(LOG_MIN), word(-1)))
    cases.append(Request(OP_MUL, word(-10000), word(-10000, 1)))
    cases.append(Request(OP_MUL, word(LOG_MAX), word(0), ext=1, a_ext=EXT_MAX))
    cases.append(Request(OP_MUL, word(LOG_MAX), word(1), ext=1, a_ext=3))
    cases.append(Request(OP_DIV, word(10000), word(-10000)))
    cases.append(Request(OP_DIV, word(-10000), word(10000)))
    cases.append(Request(OP_DIV, word(100), word(40), ext=1, a_ext=9))

    # Saturation of ADD and SUB
    cases.append(Request(OP_ADD, word(LOG_MAX), word(LOG_MAX)))
    cases.append(Request(OP_ADD, word(LOG_MAX), word(LOG_MAX), ext=1, a_ext=5))
    cases.append(Request(OP_SUB, word(-16000), word(-16001)))

    # SCALE rounding, sign and saturation
    cases.append(Request(OP_SCALE, word(-3000, 1), coef=-3, shift=2))
    cases.append(Request(OP_SCALE, word(-3001, 1), coef=1, shift=1))
    cases.append(Request(OP_SCALE, word(-1), coef=1, shift=1))
    cases.append(Request(OP_SCALE, word(1), coef=1, shift=1))
    cases.append(Request(OP_SCALE, word(-3), coef=1, shift=1))
    cases.append(Request(OP_SCALE, word(700), coef=-128, shift=0))
    cases.append(Request(OP_SCALE, word(16000), coef=127, shift=0))
    cases.append(Request(OP_SCALE, word(16000), coef=-127, shift=0))
    cases.append(Request(OP_SCALE, word(16383), coef=127, shift=15))
    cases.append(Request(OP_SCALE, word(12345), coef=64, shift=6, ext=1, a_ext=33))

    # Reserved operation codes
    for op in (5, 6, 7):
        cases.append(Request(op, word(10), word(20)))
    return cases


@cocotb.test()
async def test_directed(dut):
    await start(dut)
    requests = tagged(directed_requests())
    responses = await stream(dut, requests)
    for request, response in zip(requests, responses):
        check(request, response)


@cocotb.test()
async def test_scale_sweep(dut):
    """SCALE of every coefficient on logs at the ends and across the range."""
    await start(dut)
    rng = random.Random(SEED_SCALE)
    logs = [LOG_MIN, LOG_MIN + 1, -1, 0, 1, LOG_MAX - 1, LOG_MAX, 0x2AAA, -0x2AAB, 0x1555]
    logs += [rng.randint(LOG_MIN, LOG_MAX) for _ in range(22)]
    requests = [Request(OP_SCALE, word(log, rng.randrange(2)), coef=coef, shift=rng.randrange(16))
                for log in logs for coef in range(-128, 128)]
    requests = tagged(requests, rng)
    responses = await stream(dut, requests)
    for request, response in zip(requests, responses):
        check(request, response)


# ============================================================================
# Random operations at full rate
# ============================================================================


def random_word(rng, zero_share=0.04):
    if rng.random() < zero_share:
        return ZERO
    return word(rng.randint(LOG_MIN, LOG_MAX), rng.randrange(2))


def near_word(rng, other):
    """A word whose log lies within reach of the function tables of `other`."""
    spread = 600 if rng.random() < 0.3 else 13000
    log = min(LOG_MAX, max(LOG_MIN, other.log + rng.randint(-spread, spread)))
    return word(log, rng.randrange(2))


def random_request(rng, extended_share):
    op = rng.choice((OP_MUL, OP_DIV, OP_ADD, OP_SUB, OP_SCALE, OP_ADD, OP_SUB))
    if rng.random() < 0.01:
        op = rng.choice((5, 6, 7))
    a = random_word(rng)
    b = random_word(rng)
    if op in (OP_ADD, OP_SUB) and not a.zero and rng.random() < 0.8:
        b = near_word(rng, a)
    ext = int(rng.random() < extended_share)
    return Request(op, a, b, ext, rng.randrange(EXT_MAX + 1), rng.randint(-128, 127),
                   rng.randrange(16))


async def run_random(dut, seed, count, extended_share):
    await start(dut)
    rng = random.Random(seed)
    requests = tagged([random_request(rng, extended_share) for _ in range(count)], rng)
    responses = await stream(dut, requests)
    errors = {}
    for request, response in zip(requests, responses):
        error = check(request, response)
        expect = expected(request)
        if expect.exact is None:
            key = ("ext " if expect.extended else "") + expect.function
            key += " co-transformation" if expect.cotransform else ""
            errors.setdefault(key, []).append(error)
    for key, values in sorted(errors.items()):
        dut._log.info(f"{key:24} {len(values):5} results, max error {max(values):.3f} ulp, "
                      f"mean {np.mean(values):.3f} ulp")


@cocotb.test()
async def test_random_ops(dut):
    await run_random(dut, SEED_RANDOM_OPS, RANDOM_OPS, 0.2)


@cocotb.test()
async def test_random_extended(dut):
    await run_random(dut, SEED_EXTENDED, EXTENDED_OPS, 1.0)


# ============================================================================
# Dependent chains interleaved with independent traffic
# ============================================================================


@cocotb.test()
async def test_dependent_chains(dut):
    """Each chain issues its next request in the cycle its last result returns."""
    await start(dut)
    rng = random.Random(SEED_DEPENDENT)
    state = [(word(rng.randint(-2000, 2000)), 0) for _ in range(CHAINS)]
    steps = [0] * CHAINS
    ready = deque(range(CHAINS))
    in_flight = {}
    cycle = 0
    checked = 0
    filler = 0
    while any(step < CHAIN_STEPS for step in steps) or in_flight:
        await FallingEdge(dut.clk)
        response = sample(dut)
        if response is not None:
            chain, request, sent = in_flight.pop(response.tag)
            assert cycle - sent == LATENCY, f"tag {response.tag} took {cycle - sent} cycles"
            check(request, response)
            checked += 1
            if chain is not None:
                value = response.res
                if value.zero or response.overflow:
                    value = word(rng.randint(-2000, 2000))
                state[chain] = (value, response.res_ext if request.ext else 0)
                if steps[chain] < CHAIN_STEPS:
                    ready.append(chain)

        request = None
        chain = None
        if ready:
            chain = ready.popleft()
            value, value_ext = state[chain]
            op = rng.choice((OP_ADD, OP_SUB, OP_MUL, OP_DIV, OP_SCALE))
            operand = near_word(rng, value)
            ext = int(op in (OP_ADD, OP_SUB, OP_MUL) and rng.random() < 0.5)
            coef, shift = rng.choice(((1, 0), (3, 1), (-1, 0), (5, 2)))
            steps[chain] += 1
            request = Request(op, value, operand, ext, value_ext if ext else 0, coef, shift)
        elif rng.random() < 0.7:
            request = random_request(rng, 0.2)
            filler += 1
        if request is not None:
            tag = cycle & 0x7F
            assert tag not in in_flight
            request = Request(request.op, request.a, request.b, request.ext, request.a_ext,
                              request.coef, request.shift, tag, rng.randrange(2))
            in_flight[tag] = (chain, request, cycle)
            dut.req_valid_i.value = 1
            dut.req_i.value = request.pack()
        else:
            dut.req_valid_i.value = 0
        cycle += 1
    dut._log.info(f"{checked} responses checked, {CHAINS * CHAIN_STEPS} dependent and "
                  f"{filler} independent requests in {cycle} cycles")
    assert checked == CHAINS * CHAIN_STEPS + filler


# ============================================================================
# Reset with requests in flight
# ============================================================================


@cocotb.test()
async def test_reset_in_flight(dut):
    await start(dut)
    rng = random.Random(SEED_RESET)
    for cycle in range(LATENCY - 2):
        await FallingEdge(dut.clk)
        dut.req_valid_i.value = 1
        dut.req_i.value = random_request(rng, 0.2).pack()
    await FallingEdge(dut.clk)
    dut.req_valid_i.value = 0
    dut.rst_n.value = 0
    for cycle in range(3):
        await FallingEdge(dut.clk)
        assert not int(dut.rsp_valid_o.value), "response during reset"
    dut.rst_n.value = 1
    for cycle in range(2 * LATENCY):
        await FallingEdge(dut.clk)
        assert not int(dut.rsp_valid_o.value), "request survived reset"
    requests = tagged([random_request(rng, 0.2) for _ in range(64)], rng)
    responses = await stream(dut, requests)
    for request, response in zip(requests, responses):
        check(request, response)
