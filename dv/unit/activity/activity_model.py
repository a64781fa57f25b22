# ============================================================================
# activity_model.py : windowed weighted activity per core
# ============================================================================

import numpy as np

NUM_CORES = 32
NUM_EVENTS = 8
EPOCH_CYCLES = 320
ROUND = 32
CLOSE_CYCLE = EPOCH_CYCLES - ROUND
OUTPUT_LATENCY = 3
SUM_MAX = (1 << 24) - 1


def weights_of(mantissa, shift):
    return np.array([m << s for m, s in zip(mantissa, shift)], dtype=np.int64)


def expected_sums(increments, epoch_weights):
    """Sums due after reset, as {cycle: (core, sum)}.

    increments[k, c, e] is the increment core c presented on event e in cycle
    k after reset. epoch_weights[n] holds the eight weights active in epoch n.
    Only windows that close within the recorded cycles are returned.
    """
    cycles = increments.shape[0]
    running = np.concatenate([np.zeros((1, NUM_CORES, NUM_EVENTS), dtype=np.int64),
                              np.cumsum(increments.astype(np.int64), axis=0)])
    due = {}
    for epoch in range(len(epoch_weights)):
        for core in range(NUM_CORES):
            last = epoch * EPOCH_CYCLES + CLOSE_CYCLE + core - 1
            first = max(0, last - EPOCH_CYCLES + 1)
            if last >= cycles:
                continue
            counts = running[last + 1, core] - running[first, core]
            total = int(np.dot(counts, epoch_weights[epoch]))
            due[last + 1 + OUTPUT_LATENCY] = (core, min(total, SUM_MAX))
    return due


# ============================================================================
# Partial sums in the register file
# ============================================================================
READ_AHEAD = 1
WRITE_BEHIND = 3


def expected_partials(increments, epoch_weights):
    """Partial sum after each visit, indexed by the visit's cycle after reset.

    The visit in cycle k belongs to core k mod 32 and to the window of its own
    epoch, which began with that core's visit in epoch cycle k mod 32. The
    partial sum covers the increments from 32 cycles before that first visit
    (never before reset) up to cycle k - 1, at the epoch's weights.
    """
    cycles = increments.shape[0]
    running = np.concatenate([np.zeros((1, NUM_CORES, NUM_EVENTS), dtype=np.int64),
                              np.cumsum(increments.astype(np.int64), axis=0)])
    partials = np.zeros(cycles, dtype=np.int64)
    for visit in range(cycles):
        core = visit % ROUND
        epoch = visit // EPOCH_CYCLES
        weights = epoch_weights[min(epoch, len(epoch_weights) - 1)]
        first_visit = epoch * EPOCH_CYCLES + core
        start = max(0, first_visit - ROUND)
        counts = running[visit, core] - running[start, core]
        partials[visit] = min(int(np.dot(counts, weights)), SUM_MAX)
    return partials


def reads_partial(visit):
    """True when the visit in cycle visit after reset continues a window."""
    return visit % EPOCH_CYCLES >= ROUND
