# ============================================================================
# lns_reference.py : float64 reference of the LNS unit operations
# ============================================================================

from dataclasses import dataclass

import numpy as np

FRAC_BITS      = 10
EXT_BITS       = 6
LOG_MAX        = 16383
LOG_MIN        = -16384
EXT_MAX        = (1 << EXT_BITS) - 1
ESSENTIAL_ZERO = 11806
HALF           = 512

OP_MUL   = 0
OP_DIV   = 1
OP_ADD   = 2
OP_SUB   = 3
OP_SCALE = 4

# ============================================================================
# Words and packing
# ============================================================================


@dataclass(frozen=True)
class Word:
    zero: int = 1
    sign: int = 0
    log: int = 0

    def pack(self):
        return (self.zero << 16) | (self.sign << 15) | (self.log & 0x7FFF)


ZERO = Word()


def word(log, sign=0):
    return Word(0, sign, log)


def unpack_word(field):
    log = field & 0x7FFF
    if log >> 14:
        log -= 1 << 15
    return Word((field >> 16) & 1, (field >> 15) & 1, log)


@dataclass(frozen=True)
class Request:
    op: int
    a: Word
    b: Word = ZERO
    ext: int = 0
    a_ext: int = 0
    coef: int = 0
    shift: int = 0
    tag: int = 0
    src: int = 0

    def pack(self):
        return ((self.src << 63) | (self.tag << 56) | (self.op << 53) | (self.ext << 52)
                | (self.a.pack() << 35) | (self.a_ext << 29) | (self.b.pack() << 12)
                | ((self.coef & 0xFF) << 4) | self.shift)


@dataclass(frozen=True)
class Response:
    src: int
    tag: int
    res: Word
    res_ext: int
    overflow: int
    underflow: int


def unpack_response(field):
    return Response(src=(field >> 32) & 1, tag=(field >> 25) & 0x7F,
                    res=unpack_word((field >> 8) & 0x1FFFF), res_ext=(field >> 2) & EXT_MAX,
                    overflow=(field >> 1) & 1, underflow=field & 1)


# ============================================================================
# Gaussian logarithms
# ============================================================================


def sb(r):
    return np.log2(1.0 + np.exp2(r))


def db(r):
    return np.log2(1.0 - np.exp2(r))


# ============================================================================
# Expected results
# ============================================================================


@dataclass(frozen=True)
class Expected:
    """Either an exact response or a real log to be met within a tolerance.

    For an approximate result, `log` is the exact log2 of the magnitude in
    units of the result ulp (2^-10, or 2^-16 with the extended fraction).
    """
    exact: Response = None
    log: float = 0.0
    sign: int = 0
    extended: bool = False
    cotransform: bool = False
    function: str = ""


def saturate(fine, sign, extended):
    """Response from an exact log held in units of 2^-16."""
    log = fine >> EXT_BITS
    if log > LOG_MAX:
        return Response(0, 0, word(LOG_MAX, sign), EXT_MAX if extended else 0, 1, 0)
    if log < LOG_MIN:
        return Response(0, 0, ZERO, 0, 0, 1)
    return Response(0, 0, word(log, sign), fine & EXT_MAX if extended else 0, 0, 0)


def exact(res, res_ext=0):
    return Expected(exact=Response(0, 0, res, res_ext, 0, 0))


def expected(request):
    op, a, b = request.op, request.a, request.b
    extended = bool(request.ext) and op in (OP_MUL, OP_ADD, OP_SUB)
    a_fine = (a.log << EXT_BITS) + (request.a_ext if extended else 0)
    b_fine = b.log << EXT_BITS

    if op == OP_MUL:
        if a.zero or b.zero:
            return exact(ZERO)
        return Expected(exact=saturate(a_fine + b_fine, a.sign ^ b.sign, extended))

    if op == OP_DIV:
        if a.zero:
            return exact(ZERO)
        if b.zero:
            return Expected(exact=Response(0, 0, word(LOG_MAX, a.sign), 0, 1, 0))
        return Expected(exact=saturate((a.log - b.log) << EXT_BITS, a.sign ^ b.sign, False))

    if op == OP_SCALE:
        if a.zero:
            return exact(ZERO)
        product = a.log * request.coef
        bias = (1 << (request.shift - 1)) if request.shift else 0
        return Expected(exact=saturate(((product + bias) >> request.shift) << EXT_BITS, 0, False))

    if op not in (OP_ADD, OP_SUB):
        return exact(ZERO)

    b_sign = b.sign ^ (op == OP_SUB)
    if a.zero and b.zero:
        return exact(ZERO)
    if a.zero:
        return exact(word(b.log, b_sign))
    if b.zero:
        return exact(word(a.log, a.sign), request.a_ext if extended else 0)

    difference = a_fine - b_fine
    subtract = a.sign != b_sign
    if subtract and difference == 0:
        return exact(ZERO)
    larger_fine, sign = (a_fine, a.sign) if difference >= 0 else (b_fine, b_sign)
    magnitude = abs(difference)
    if magnitude >= ESSENTIAL_ZERO << EXT_BITS:
        return Expected(exact=saturate(larger_fine, sign, extended))

    # Extended co-transformation takes r in 2^-10 steps toward zero, never 0
    cotransform = subtract and magnitude < HALF << EXT_BITS
    if cotransform and extended:
        magnitude = max(magnitude >> EXT_BITS, 1) << EXT_BITS
    r = -magnitude / float(1 << (FRAC_BITS + EXT_BITS))
    value = db(r) if subtract else sb(r)
    scale = float(1 << (FRAC_BITS + (EXT_BITS if extended else 0)))
    log = (larger_fine / float(1 << (FRAC_BITS + EXT_BITS)) + value) * scale
    return Expected(log=log, sign=sign, extended=extended, cotransform=cotransform,
                    function="db" if subtract else "sb")


def result_log(response, extended):
    """The response log in units of its ulp, saturation included."""
    if extended:
        return (response.res.log << EXT_BITS) + response.res_ext
    return response.res.log


def approximate_error(expect, response):
    """Error in result ulps, or None when the response breaks a rule."""
    ulp_scale = 1 << EXT_BITS if expect.extended else 1
    top = (LOG_MAX + 1) * ulp_scale
    bottom = LOG_MIN * ulp_scale
    if response.overflow:
        if response.underflow or response.res != word(LOG_MAX, expect.sign):
            return None
        return max(0.0, top - 1 - expect.log) if expect.log < top else 0.0
    if response.underflow:
        if response.res != ZERO:
            return None
        return max(0.0, expect.log - bottom)
    if response.res.zero or response.res.sign != expect.sign:
        return None
    if not expect.extended and response.res_ext != 0:
        return None
    return abs(result_log(response, expect.extended) - expect.log)

