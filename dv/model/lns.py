# ============================================================================
# lns.py : LNS word and float64 reference operations
# ============================================================================

from dataclasses import dataclass

import numpy as np

# ============================================================================
# Format
# ============================================================================
FRAC_BITS      = 10
EXT_BITS       = 6
LOG_BITS       = 15
ULP            = 2.0 ** -FRAC_BITS
EXT_ULP        = 2.0 ** -(FRAC_BITS + EXT_BITS)
LOG_MAX        = (1 << (LOG_BITS - 1)) - 1
LOG_MIN        = -(1 << (LOG_BITS - 1))
ESSENTIAL_ZERO = -11806

ZERO_BIT       = 1 << 16
SIGN_BIT       = 1 << 15
LOG_MASK       = (1 << LOG_BITS) - 1


@dataclass(frozen=True)
class Lns:
    zero: bool = True
    sign: int  = 0
    log: int   = 0
    ext: int   = 0

    # ------------------------------------------------------------------------
    # Packing
    # ------------------------------------------------------------------------
    def pack(self) -> int:
        word = self.log & LOG_MASK
        if self.sign:
            word |= SIGN_BIT
        if self.zero:
            word |= ZERO_BIT
        return word

    def pack_ext(self) -> int:
        return (self.pack() << EXT_BITS) | (self.ext & ((1 << EXT_BITS) - 1))

    @classmethod
    def unpack(cls, word: int, ext: int = 0) -> "Lns":
        log = word & LOG_MASK
        if log & (1 << (LOG_BITS - 1)):
            log -= 1 << LOG_BITS
        return cls(bool(word & ZERO_BIT), (word >> 15) & 1, log, ext)

    @classmethod
    def unpack_ext(cls, word: int) -> "Lns":
        return cls.unpack(word >> EXT_BITS, word & ((1 << EXT_BITS) - 1))

    # ------------------------------------------------------------------------
    # Values
    # ------------------------------------------------------------------------
    @property
    def log2(self) -> float:
        return self.log * ULP + self.ext * EXT_ULP

    def value(self) -> float:
        if self.zero:
            return 0.0
        magnitude = 2.0 ** self.log2
        return -magnitude if self.sign else magnitude

    @classmethod
    def from_log2(cls, log2: float, sign: int = 0, extended: bool = False) -> "Lns":
        """Round a log2 magnitude to the word, saturating above and flushing below."""
        if extended:
            fine = int(np.floor(log2 / EXT_ULP + 0.5))
            log, ext = fine >> EXT_BITS, fine & ((1 << EXT_BITS) - 1)
        else:
            log, ext = int(np.floor(log2 / ULP + 0.5)), 0
        if log > LOG_MAX:
            return cls(False, sign, LOG_MAX, (1 << EXT_BITS) - 1 if extended else 0)
        if log < LOG_MIN:
            return ZERO
        return cls(False, sign, log, ext)

    @classmethod
    def from_value(cls, value: float, extended: bool = False) -> "Lns":
        if value == 0.0:
            return ZERO
        return cls.from_log2(float(np.log2(abs(value))), int(value < 0), extended)


ZERO = Lns()
ONE  = Lns(False, 0, 0)


# ============================================================================
# Gaussian logarithms
# ============================================================================
def sb(r):
    return np.log2(1.0 + np.exp2(r))


def db(r):
    return np.log2(1.0 - np.exp2(r))


# ============================================================================
# Operations, correctly rounded
# ============================================================================
def _saturate(fine: int, sign: int, extended: bool):
    """Return (word, overflow, underflow) from a log held in units of EXT_ULP."""
    log = fine >> EXT_BITS
    if log > LOG_MAX:
        return Lns(False, sign, LOG_MAX, (1 << EXT_BITS) - 1 if extended else 0), True, False
    if log < LOG_MIN:
        return ZERO, False, True
    return Lns(False, sign, log, fine & ((1 << EXT_BITS) - 1) if extended else 0), False, False


def _fine(word: Lns, extended: bool) -> int:
    return (word.log << EXT_BITS) + (word.ext if extended else 0)


def mul(a: Lns, b: Lns, extended: bool = False):
    if a.zero or b.zero:
        return ZERO, False, False
    return _saturate(_fine(a, extended) + _fine(b, extended), a.sign ^ b.sign, extended)


def div(a: Lns, b: Lns):
    if a.zero:
        return ZERO, False, False
    if b.zero:
        return Lns(False, a.sign, LOG_MAX), True, False
    return _saturate((a.log - b.log) << EXT_BITS, a.sign ^ b.sign, False)


# Sums whose exact value falls between two words, recorded while a list is set
inexact_sums = None


def add(a: Lns, b: Lns, extended: bool = False, subtract: bool = False):
    """Sum or difference, rounded to nearest (ties up) from the float64 value."""
    sign_b = b.sign ^ int(subtract)
    a_ext = a.ext if extended else 0
    if a.zero and b.zero:
        return ZERO, False, False
    if a.zero:
        return Lns(False, sign_b, b.log), False, False
    if b.zero:
        return Lns(False, a.sign, a.log, a_ext), False, False

    fine_a = (a.log << EXT_BITS) + a_ext
    fine_b = b.log << EXT_BITS
    if fine_a >= fine_b:
        big, fine_big, sign = Lns(False, a.sign, a.log, a_ext), fine_a, a.sign
    else:
        big, fine_big, sign = Lns(False, sign_b, b.log), fine_b, sign_b
    r_fine = -abs(fine_a - fine_b)
    if a.sign != sign_b and r_fine == 0:
        return ZERO, False, False
    if r_fine <= ESSENTIAL_ZERO << EXT_BITS:
        return big, False, False

    r = r_fine * EXT_ULP
    function = sb(r) if a.sign == sign_b else db(r)
    result = fine_big * EXT_ULP + function
    if extended:
        fine = int(np.floor(result / EXT_ULP + 0.5))
        exact = abs(result / EXT_ULP - fine) < 1e-6
    else:
        fine = int(np.floor(result / ULP + 0.5)) << EXT_BITS
        exact = abs(result / ULP - (fine >> EXT_BITS)) < 1e-6
    in_range = LOG_MIN <= fine >> EXT_BITS <= LOG_MAX
    if inexact_sums is not None and in_range and not exact:
        inexact_sums.append((a, b, subtract))
    return _saturate(fine, sign, extended)


def sub(a: Lns, b: Lns, extended: bool = False):
    return add(a, b, extended, subtract=True)


def scale(a: Lns, coef: int, shift: int):
    """x^k with k = coef / 2^shift, taken on the magnitude."""
    if a.zero:
        return ZERO, False, False
    product = a.log * coef
    if shift:
        product += 1 << (shift - 1)
    return _saturate((product >> shift) << EXT_BITS, 0, False)


# ============================================================================
# Flags of a result known only to within a band
# ============================================================================
def shifted(word: Lns, delta: int) -> Lns:
    if word.zero:
        return word
    return Lns(False, word.sign, min(max(word.log + delta, LOG_MIN), LOG_MAX), word.ext)


def flags_settled(function, words, band: int, **options) -> bool:
    """True when the flags of `function` stay the same with every word moved by +-band ulp."""
    global inexact_sums
    recorded, inexact_sums = inexact_sums, None
    try:
        _, overflow, underflow = function(*words, **options)
        for signs in range(1 << len(words)):
            moved = [shifted(word, band if signs >> index & 1 else -band)
                     for index, word in enumerate(words)]
            _, moved_over, moved_under = function(*moved, **options)
            if (moved_over, moved_under) != (overflow, underflow):
                return False
        return True
    finally:
        inexact_sums = recorded
