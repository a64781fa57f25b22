# ============================================================================
# telemetry.py : energy counter, droop record and droop log model
# ============================================================================

from collections import deque
from dataclasses import dataclass
import math

from .lns import LOG_BITS, LOG_MASK, ZERO_BIT

NUM_CLUSTERS      = 8
LOG_DEPTH         = 32
DROPS_MAX         = 0xFFFF
LEVEL_RESET       = 16
LEVEL_MASK        = 0x3F
COUNTER_MASK      = (1 << 64) - 1
COUNTER_MODULUS   = 1 << 64
RESULT_FRACTION   = 16
LOG_FRACTION      = 10
SIGNIFICAND_SHIFT = 4
INCREMENT_MAX     = (1 << 32) - 1
UPDATE_DONE_CYCLE = 48
UPDATE_PERIOD     = 3
UPDATE_DELAY      = 4
UPDATE_LATE_PERIOD = 4
UPDATE_LATE_DELAY  = 6

CLUSTER_SHIFT   = 29
TIMESTAMP_SHIFT = 6
TIMESTAMP_MASK  = (1 << 23) - 1
MIN_CODE_MASK   = 0x3F


def pack_record(cluster, start, minimum):
    return (cluster << CLUSTER_SHIFT) | ((start & TIMESTAMP_MASK) << TIMESTAMP_SHIFT) | (minimum & MIN_CODE_MASK)


def unpack_record(entry):
    return entry >> CLUSTER_SHIFT, (entry >> TIMESTAMP_SHIFT) & TIMESTAMP_MASK, entry & MIN_CODE_MASK


# ============================================================================
# Antilog tolerance
# ============================================================================
def antilog_results(word):
    """Every result the antilog converter may give for an LNS word, in units of 2^-16.

    The result is a multiple of the ulp g within less than g of the ideal
    value, so at most two values qualify, and one when the log is a multiple
    of 1024.
    """
    if word & ZERO_BIT:
        return (0,)
    log = word & LOG_MASK
    if log >> (LOG_BITS - 1):
        log -= 1 << LOG_BITS
    exponent = log >> LOG_FRACTION
    ulp = 1 << max(exponent + SIGNIFICAND_SHIFT, 0)
    if log % (1 << LOG_FRACTION) == 0:
        return (1 << (exponent + RESULT_FRACTION),)
    steps = 2.0 ** (log / (1 << LOG_FRACTION) + RESULT_FRACTION) / ulp
    low = math.floor(steps)
    return (low * ulp, (low + 1) * ulp)


# ============================================================================
# Energy counters
# ============================================================================
@dataclass
class EnergyCheck:
    cluster: int
    epoch: int
    value: int
    through: tuple
    error: str = None


class EnergyModel:
    """Counters known at an anchor, plus the epochs added since.

    The published power of an epoch is known from a read of CLUSTER_POWERn
    in that epoch. The increment of a power word is learned from the first
    two full reads between which every epoch not yet learned has that word.
    It must then repeat exactly, because the converter holds no state.
    """

    def __init__(self):
        self.reset()

    def reset(self):
        self.anchor = [0] * NUM_CLUSTERS
        self.anchor_epoch = [-1] * NUM_CLUSTERS
        self.published = {}
        self.zero_until = None
        self.learned = {}
        self.converter_free = True

    def note_power(self, epoch, cluster, word):
        """Returns an error when two reads in one epoch disagree."""
        known = self.published.setdefault(epoch, [None] * NUM_CLUSTERS)
        if known[cluster] is not None and known[cluster] != word:
            return (f"CLUSTER_POWER{cluster} changed within epoch {epoch}: "
                    f"0x{known[cluster]:05x} then 0x{word:05x}")
        known[cluster] = word
        return None

    def power(self, epoch, cluster):
        known = self.published.get(epoch)
        if known is not None and known[cluster] is not None:
            return known[cluster]
        if self.zero_until is None or epoch <= self.zero_until:
            return ZERO_BIT
        return None

    def increment(self, word):
        """(low, high, exact) bounds of one epoch's increment."""
        if word is None:
            return 0, INCREMENT_MAX, False
        if word in self.learned:
            value = self.learned[word]
            return value, value, True
        results = antilog_results(word)
        return min(results), max(results), len(results) == 1

    def bounds(self, cluster, through):
        low = high = 0
        for epoch in range(self.anchor_epoch[cluster] + 1, through + 1):
            step_low, step_high, _ = self.increment(self.power(epoch, cluster))
            low += step_low
            high += step_high
        return low, high

    def matches(self, cluster, through, value, bits=64):
        """True when some counter value within the bounds has these low bits."""
        low, high = self.bounds(cluster, through)
        start = self.anchor[cluster] + low
        return (value - start) % (1 << bits) <= high - low

    def low_word_matches(self, cluster, setup_epoch, setup_epoch_cycle, low_word):
        return any(self.matches(cluster, epoch, low_word, 32)
                   for epoch in self.candidates(cluster, setup_epoch, setup_epoch_cycle))

    def low_word_bounded(self, cluster, setup_epoch, setup_epoch_cycle):
        """True when some candidate bound excludes a low word.

        One epoch of unknown power spans the whole 32-bit range, and then
        every low word matches.
        """
        for epoch in self.candidates(cluster, setup_epoch, setup_epoch_cycle):
            low, high = self.bounds(cluster, epoch)
            if high - low < INCREMENT_MAX:
                return True
        return False

    def candidates(self, cluster, setup_epoch, setup_epoch_cycle):
        """Epochs whose update a read may include, from its setup cycle.

        Undisturbed, counter n takes its new value in cycle 3 n + 4. Counter
        reads that take the register file port during the updates delay them,
        to cycle 4 n + 6 at most while the converter is free of the limit
        stage. Otherwise only the bound of UPDATE_DONE_CYCLE holds.
        """
        first = UPDATE_PERIOD * cluster + UPDATE_DELAY
        if self.converter_free:
            last = UPDATE_LATE_PERIOD * cluster + UPDATE_LATE_DELAY
        else:
            last = UPDATE_DONE_CYCLE
        if setup_epoch_cycle >= last:
            through = (setup_epoch,)
        elif setup_epoch_cycle < first:
            through = (setup_epoch - 1,)
        else:
            through = (setup_epoch - 1, setup_epoch)
        return tuple(epoch for epoch in through if epoch >= self.anchor_epoch[cluster])

    def observe(self, cluster, setup_epoch, setup_epoch_cycle, value):
        """Check a full 64-bit value read with its setup phase in the given cycle."""
        through = self.candidates(cluster, setup_epoch, setup_epoch_cycle)
        matched = [epoch for epoch in through if self.matches(cluster, epoch, value)]
        check = EnergyCheck(cluster, setup_epoch, value, tuple(matched))
        if not matched:
            ranges = []
            for epoch in through:
                low, high = self.bounds(cluster, epoch)
                ranges.append(f"through epoch {epoch}: 0x{(self.anchor[cluster] + low) & COUNTER_MASK:016x}"
                              f" to 0x{(self.anchor[cluster] + high) & COUNTER_MASK:016x}")
            check.error = (f"ENERGY{cluster} 0x{value:016x} read in epoch {setup_epoch} cycle "
                           f"{setup_epoch_cycle}, model {', '.join(ranges) or 'earlier than its last read'}")
            return check
        if len(matched) == 1:
            check.error = self._anchor(cluster, matched[0], value)
        return check

    def _anchor(self, cluster, through, value):
        """Move the anchor to a checked value, learning an increment where one is open."""
        error = None
        first = self.anchor_epoch[cluster] + 1
        words = [self.power(epoch, cluster) for epoch in range(first, through + 1)]
        unknown = [word for word in words if word is not None and word not in self.learned
                   and len(antilog_results(word)) > 1]
        if words and None not in words and len(set(unknown)) == 1:
            exact = sum(self.increment(word)[0] for word in words if word not in unknown)
            delta = (value - self.anchor[cluster]) % COUNTER_MODULUS - exact
            step = delta // len(unknown)
            if delta % len(unknown) == 0 and step in antilog_results(unknown[0]):
                self.learned[unknown[0]] = step
            else:
                error = (f"ENERGY{cluster}: {len(unknown)} epochs at power 0x{unknown[0]:05x} added "
                         f"{delta}, not one fixed increment")
        self.anchor[cluster] = value
        self.anchor_epoch[cluster] = through
        return error


# ============================================================================
# Droop records of the margin aggregator
# ============================================================================
class DroopRecords:
    """Pending records and the one-entry output register, with rec_ready tied high."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.pending = [False] * NUM_CLUSTERS
        self.valid = False
        self.record = 0

    def step(self, event_end, event_start, last_event):
        """Edge that ends this cycle. Returns the records lost in this cycle."""
        loaded = next((cluster for cluster in range(NUM_CLUSTERS) if self.pending[cluster]), None)

        # A restart replaces last_event before the record is read
        lost = 0
        for cluster in range(NUM_CLUSTERS):
            if self.pending[cluster] and event_start[cluster] and cluster != loaded:
                self.pending[cluster] = False
                lost += 1

        if loaded is None:
            self.valid = False
        else:
            start, minimum = last_event[loaded]
            self.record = pack_record(loaded, start, minimum)
            self.valid = True
            self.pending[loaded] = False

        for cluster in range(NUM_CLUSTERS):
            if event_end[cluster]:
                self.pending[cluster] = True
        return lost


# ============================================================================
# Droop log
# ============================================================================
class DroopLog:
    def __init__(self):
        self.reset()

    def reset(self):
        self.entries = deque()
        self.drops = 0
        self.level = LEVEL_RESET

    @property
    def count(self):
        return len(self.entries)

    @property
    def head(self):
        return self.entries[0] if self.entries else 0

    @property
    def level_source(self):
        return int(self.level != 0 and self.count >= self.level)

    def step(self, record_valid, record, pop, lost, clear_drops=False, level=None):
        """Edge that ends this cycle. Returns (written, lost in this cycle).

        pop is the access phase of a pop whose setup phase saw a non-empty log.
        """
        if pop:
            self.entries.popleft()
        written = dropped = 0
        if record_valid:
            if len(self.entries) < LOG_DEPTH:
                self.entries.append(record)
                written = 1
            else:
                dropped = 1
        total = lost + dropped
        self.drops = min(DROPS_MAX, total) if clear_drops else min(DROPS_MAX, self.drops + total)
        if level is not None:
            self.level = level & LEVEL_MASK
        return written, total


# ============================================================================
# Whole unit
# ============================================================================
@dataclass
class TelemetryState:
    count: int
    head: int
    drops: int
    level: int
    level_source: int


class TelemetryModel:
    def __init__(self):
        self.energy = EnergyModel()
        self.records = DroopRecords()
        self.log = DroopLog()
        self.reset()

    def reset(self):
        self.energy.reset()
        self.records.reset()
        self.log.reset()
        self.hold_source = None
        self.ended = 0
        self.logged = 0
        self.lost = 0

    def state(self):
        return TelemetryState(self.log.count, self.log.head, self.log.drops, self.log.level,
                              self.log.level_source)

    def step(self, event_end, event_start, last_event, pop=False, clear_drops=False, level=None):
        """Edge that ends this cycle. Returns the records lost in this cycle."""
        record_valid, record = self.records.valid, self.records.record
        self.ended += sum(event_end)
        lost = self.records.step(event_end, event_start, last_event)
        written, total = self.log.step(record_valid, record, pop, lost, clear_drops, level)
        self.logged += written
        self.lost += total
        return total
