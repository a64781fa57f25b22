# ============================================================================
# lns_float.py : float64 LNS, converter responders and struct packing
# ============================================================================

import math

from cocotb.triggers import FallingEdge

# ============================================================================
# Format
# ============================================================================
LOG_MAX    = (1 << 14) - 1
LOG_MIN    = -(1 << 14)
EXT_SCALE  = 64
ESSENTIAL  = -11806

OP_MUL     = 0
OP_DIV     = 1
OP_ADD     = 2
OP_SUB     = 3
OP_SCALE   = 4

ZERO_WORD  = 1 << 16


def word(zero, sign, log):
    return (int(zero) << 16) | (int(sign) << 15) | (log & 0x7FFF)


def split(value):
    log = value & 0x7FFF
    if log & 0x4000:
        log -= 1 << 15
    return bool(value >> 16 & 1), value >> 15 & 1, log


def from_float(value):
    if value == 0.0:
        return ZERO_WORD
    log = math.floor(math.log2(abs(value)) * 1024 + 0.5)
    return word(False, value < 0, max(LOG_MIN, min(LOG_MAX, log)))


def to_float(value):
    zero, sign, log = split(value)
    if zero:
        return 0.0
    return (-1.0 if sign else 1.0) * 2.0 ** (log / 1024)


# ============================================================================
# Operations
# ============================================================================
def _finish(sign, log16, ext):
    """Saturate a Q5.16 log and return (res, res_ext)."""
    if log16 > LOG_MAX * EXT_SCALE + EXT_SCALE - 1:
        return word(False, sign, LOG_MAX), (EXT_SCALE - 1 if ext else 0)
    if log16 < LOG_MIN * EXT_SCALE:
        return ZERO_WORD, 0
    if ext:
        return word(False, sign, log16 >> 6), log16 & 63
    return word(False, sign, log16 >> 6), 0


def lns_op(op, a, b, ext=0, a_ext=0, coef=0, shift=0):
    """Result (res, res_ext) of one LNS request as the LNS section defines it."""
    a_zero, a_sign, a_log = split(a)
    b_zero, b_sign, b_log = split(b)
    if op in (OP_DIV, OP_SCALE) or not ext:
        a_ext_used = 0
        ext = 0 if op in (OP_DIV, OP_SCALE) else ext
    else:
        a_ext_used = a_ext
    la16 = a_log * EXT_SCALE + a_ext_used
    lb16 = b_log * EXT_SCALE

    if op == OP_MUL:
        if a_zero or b_zero:
            return ZERO_WORD, 0
        total = la16 + lb16
        if not ext:
            total = (total >> 6) << 6
        return _finish(a_sign ^ b_sign, total, ext)

    if op == OP_DIV:
        if a_zero:
            return ZERO_WORD, 0
        if b_zero:
            return word(False, a_sign, LOG_MAX), 0
        return _finish(a_sign ^ b_sign, (a_log - b_log) * EXT_SCALE, 0)

    if op == OP_SCALE:
        if a_zero:
            return ZERO_WORD, 0
        product = a_log * coef
        if shift:
            product = (product + (1 << (shift - 1))) >> shift
        return _finish(0, product * EXT_SCALE, 0)

    if op in (OP_ADD, OP_SUB):
        sb_sign = b_sign ^ (1 if op == OP_SUB else 0)
        if a_zero and b_zero:
            return ZERO_WORD, 0
        if a_zero:
            return word(False, sb_sign, b_log), 0
        if b_zero:
            return a, (a_ext_used if ext else 0)
        subtract = a_sign != sb_sign
        if la16 >= lb16:
            x_sign, x16, r16, x_is_a = a_sign, la16, lb16 - la16, True
        else:
            x_sign, x16, r16, x_is_a = sb_sign, lb16, la16 - lb16, False
        if subtract and r16 == 0:
            return ZERO_WORD, 0
        if r16 <= ESSENTIAL * EXT_SCALE:
            if x_is_a:
                return a, (a_ext_used if ext else 0)
            return word(False, x_sign, x16 >> 6), 0
        r = r16 / 65536.0
        if subtract:
            value = x16 / 65536.0 + math.log2(1.0 - 2.0 ** r)
        else:
            value = x16 / 65536.0 + math.log2(1.0 + 2.0 ** r)
        if ext:
            log16 = math.floor(value * 65536 + 0.5)
        else:
            log16 = math.floor(value * 1024 + 0.5) * EXT_SCALE
        return _finish(x_sign, log16, ext)

    return ZERO_WORD, 0


def log_convert(value, exponent):
    """Ideal log converter: round to nearest, saturating as the converter does."""
    if value == 0:
        return ZERO_WORD
    code = math.floor(1024 * (math.log2(value) + exponent) + 0.5)
    if code > LOG_MAX:
        return word(False, 0, LOG_MAX)
    if code < LOG_MIN:
        return ZERO_WORD
    return word(False, 0, code)


def antilog(value):
    """Antilog result in units of 2^-16, on the ulp grid of the converter."""
    zero, _, log = split(value)
    if zero:
        return 0
    integer = log >> 10
    ulp = 2 ** max(integer + 4, 0)
    exact = 2.0 ** (log / 1024) * 65536
    return int(math.floor(exact / ulp + 0.5)) * ulp


# ============================================================================
# Packed structs
# ============================================================================
def pack(fields, values):
    """Pack named fields, MSB first, into an integer."""
    result = 0
    for name, width in fields:
        result = (result << width) | (int(values.get(name, 0)) & ((1 << width) - 1))
    return result


def unpack(fields, value):
    result = {}
    for name, width in reversed(fields):
        result[name] = value & ((1 << width) - 1)
        value >>= width
    return result


def pack_array(items, width):
    """Packed array [N-1:0][width-1:0] with element 0 in the low bits."""
    result = 0
    for index, item in enumerate(items):
        result |= (int(item) & ((1 << width) - 1)) << (index * width)
    return result


def unpack_array(value, count, width):
    return [(value >> (index * width)) & ((1 << width) - 1) for index in range(count)]


LNS_REQ_FIELDS = [("src", 1), ("tag", 7), ("op", 3), ("ext", 1), ("a", 17), ("a_ext", 6),
                  ("b", 17), ("coef", 8), ("shift", 4)]
LNS_RSP_FIELDS = [("src", 1), ("tag", 7), ("res", 17), ("res_ext", 6), ("overflow", 1),
                  ("underflow", 1)]
LOG_REQ_FIELDS = [("tag", 6), ("value", 24), ("exponent", 6)]
LOG_RSP_FIELDS = [("tag", 6), ("res", 17), ("overflow", 1), ("underflow", 1)]
ALOG_REQ_FIELDS = [("src", 1), ("tag", 6), ("value", 17)]
ALOG_RSP_FIELDS = [("src", 1), ("tag", 6), ("res", 48), ("sign", 1)]


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


# ============================================================================
# Responders
# ============================================================================
class LnsResponder:
    """Answers every accepted request after a fixed latency with float64 results."""

    def __init__(self, dut, src, latency=8, ready=None, drop=None):
        self.dut = dut
        self.src = src
        self.latency = latency
        self.ready = ready or (lambda cycle: True)
        self.drop = drop or (lambda request: False)
        self.pending = {}
        self.accepted = []

    def step(self, cycle):
        """Called at the falling edge of every cycle, after the cycle counter moved."""
        dut = self.dut
        ready = self.ready(cycle)
        if hasattr(dut, "lns_req_ready_i"):
            dut.lns_req_ready_i.value = int(ready)
        if int(dut.lns_req_valid_o.value) and ready:
            request = unpack(LNS_REQ_FIELDS, int(dut.lns_req_o.value))
            request["cycle"] = cycle
            self.accepted.append(request)
            if not self.drop(request):
                res, res_ext = lns_op(request["op"], request["a"], request["b"], request["ext"],
                                      request["a_ext"], signed(request["coef"], 8),
                                      request["shift"])
                self.pending[cycle + self.latency] = pack(
                    LNS_RSP_FIELDS, {"src": self.src, "tag": request["tag"], "res": res,
                                     "res_ext": res_ext})
        response = self.pending.pop(cycle, None)
        dut.lns_rsp_valid_i.value = int(response is not None)
        dut.lns_rsp_i.value = response or 0


class ConverterResponder:
    """Log or antilog converter with a fixed latency."""

    def __init__(self, valid, request, rsp_valid, response, function, latency=3):
        self.valid = valid
        self.request = request
        self.rsp_valid = rsp_valid
        self.response = response
        self.function = function
        self.latency = latency
        self.pending = {}

    def step(self, cycle):
        if int(self.valid.value):
            self.pending[cycle + self.latency] = self.function(int(self.request.value))
        response = self.pending.pop(cycle, None)
        self.rsp_valid.value = int(response is not None)
        self.response.value = response or 0


async def falling(dut):
    await FallingEdge(dut.clk)
