# ============================================================================
# power_reference.py : power sequencer operation list from its specification
# ============================================================================

from unit.power.lns_float import (OP_ADD, OP_DIV, OP_MUL, OP_SCALE, ZERO_WORD, lns_op,
                                  log_convert, split, word)

CLUSTERS = 8
CORES    = 32
LANES    = 4

# Words of the power settings file
SET_LOG_C   = 0
SET_LEAK_A  = 1
SET_SLOT_W  = 23

# A setting is read in the fetch cycle, two cycles ahead of the request that takes it
SET_READ_LEAD = 2

# Sum of core k of a window arrives in cycle SUM_FIRST + k counted from the start of the window
# epoch, so cores 29 to 31 arrive in cycles 0 to 2 of the next epoch
SUM_FIRST = 291

# Voltage conversions of the run epoch: rails, then cores
RAIL_REQUEST = 4
CORE_REQUEST = 12
TAG_VOLT     = 32

# Cycle of the first request of a run
RUN_FIRST = 14

# Cycles of the run epoch in which rail code c, core code k and temperature c are read: the
# cycle before the conversion request of the code and the cycle that forms the SCALE of t_c
RAIL_READ        = RAIL_REQUEST - 1
CORE_READ        = CORE_REQUEST - 1
TEMPERATURE_READ = RUN_FIRST - 1

# Rounds in order: name, gap in front, clusters, slots per cluster
ROUNDS = [
    ("source", 0, 8, ["t"]),
    ("factor", 0, 8, ["w", "f0", "f1", "f2", "f3"]),
    ("leak", 0, 8, ["u"]),
    ("core", 2, 8, ["G", "i0", "i1", "i2", "i3"]),
    ("pair", 0, 8, ["x", "y"]),
    ("divide", 0, 8, ["h"]),
    ("quad", 0, 8, ["z"]),
    ("current", 2, 8, ["I"]),
    ("rail", 2, 8, ["P"]),
    ("die1", 6, 4, ["d"]),
    ("die2", 8, 2, ["e"]),
    ("die3", 9, 1, ["die"]),
]

# Request cycles as the specification lists them, for cross-checking the rule above
SPEC_CYCLES = {
    "t": [14 + c for c in range(CLUSTERS)],
    "w": [22 + 5 * c for c in range(CLUSTERS)],
    "f": [23 + 5 * c + i for c in range(CLUSTERS) for i in range(LANES)],
    "u": [62 + c for c in range(CLUSTERS)],
    "G": [72 + 5 * c for c in range(CLUSTERS)],
    "i": [73 + 5 * c + i for c in range(CLUSTERS) for i in range(LANES)],
    "x": [112 + 2 * c for c in range(CLUSTERS)],
    "y": [113 + 2 * c for c in range(CLUSTERS)],
    "h": [128 + c for c in range(CLUSTERS)],
    "z": [136 + c for c in range(CLUSTERS)],
    "I": [146 + c for c in range(CLUSTERS)],
    "P": [156 + c for c in range(CLUSTERS)],
    "d": [170 + j for j in range(4)],
    "e": [182 + j for j in range(2)],
    "die": [193],
}
DIE_REQUEST = SPEC_CYCLES["die"][0]
REQUESTS = 151


def raw(code):
    return word(False, 0, code)


def request_cycles():
    """(cycle, slot name, index) of every request of a run, from the round order and the gaps."""
    cycles = []
    cycle = RUN_FIRST
    for _, gap, clusters, slots in ROUNDS:
        cycle += gap
        for index in range(clusters):
            for slot in slots:
                cycles.append((cycle, slot, index))
                cycle += 1
    return cycles


def spec_cycles_match():
    """The rule gives exactly the cycles listed in the specification."""
    derived = {}
    for cycle, slot, index in request_cycles():
        kind = slot[0] if slot[0] in "fi" else slot
        derived.setdefault(kind, []).append(cycle)
    # Core requests are listed by core number, which is the issue order
    return derived == SPEC_CYCLES


def activity_requests(sums, act_exponent):
    """Log requests (cycle, tag, value, exponent) of one window, cycles counted from the start
    of the window epoch. Every sum of the window takes the exponent of that epoch."""
    return [(SUM_FIRST + core + 1, core, value, act_exponent) for core, value in enumerate(sums)]


def volt_requests(cfg, rail_codes, core_codes):
    """Voltage log requests (cycle, tag, value, exponent) of a run, cycles in the run epoch."""
    requests = [(RAIL_REQUEST + c, TAG_VOLT + c, code + cfg["volt_offset"], cfg["volt_exponent"])
                for c, code in enumerate(rail_codes)]
    requests += [(CORE_REQUEST + k, TAG_VOLT + k, code + cfg["volt_offset"],
                  cfg["volt_exponent"]) for k, code in enumerate(core_codes)]
    return requests


def settings_reads():
    """Reads (cycle, word) of the settings file in one run, cycles from the run epoch start."""
    reads = []
    for cycle, slot, _ in request_cycles():
        if slot in ("f0", "f1", "f2", "f3"):
            reads.append((cycle - SET_READ_LEAD, SET_LOG_C))
        elif slot == "u":
            reads.append((cycle - SET_READ_LEAD, SET_LEAK_A))
    return reads


def highest_core(codes):
    """Core of the cluster with the highest code, the lowest-numbered one on a tie."""
    return max(range(LANES), key=lambda lane: (codes[lane], -lane))


def model_run(cfg, act_logs, rail_codes, core_codes, temperatures):
    """Requests (cycle, op, a, b, coef, shift) and results of one run."""
    rail_logs = [log_convert(code + cfg["volt_offset"], cfg["volt_exponent"])
                 for code in rail_codes]
    core_logs = [log_convert(code + cfg["volt_offset"], cfg["volt_exponent"])
                 for code in core_codes]
    requests = []
    values = {}

    def issue(cycle, op, a, b, name, coef=0, shift=0):
        requests.append((cycle, op, a, b, coef, shift))
        values[name] = lns_op(op, a, b, 0, 0, coef, shift)[0]

    for cycle, slot, index in request_cycles():
        c = index
        if slot == "t":
            issue(cycle, OP_SCALE, raw(temperatures[c]), ZERO_WORD, ("t", c),
                  cfg["leak_b_coef"], cfg["leak_b_shift"])
        elif slot == "w":
            high = max(core_codes[LANES * c:LANES * c + LANES])
            issue(cycle, OP_SCALE, raw(high), ZERO_WORD, ("w", c),
                  cfg["leak_c_coef"], cfg["leak_c_shift"])
        elif slot[0] == "f":
            k = LANES * c + int(slot[1])
            issue(cycle, OP_MUL, cfg["log_c"], core_logs[k], ("f", k))
        elif slot == "u":
            issue(cycle, OP_MUL, values[("t", c)], cfg["leak_a"], ("u", c))
        elif slot == "G":
            issue(cycle, OP_MUL, values[("w", c)], values[("u", c)], ("G", c))
        elif slot[0] == "i":
            lane = int(slot[1])
            k = LANES * c + lane
            if lane % 2:
                issue(cycle, OP_MUL, act_logs[k], values[("f", k)], ("i", k))
            else:
                issue(cycle, OP_MUL, values[("f", k)], act_logs[k], ("i", k))
        elif slot == "x":
            issue(cycle, OP_ADD, values[("i", 4 * c)], values[("i", 4 * c + 1)], ("x", c))
        elif slot == "y":
            issue(cycle, OP_ADD, values[("i", 4 * c + 2)], values[("i", 4 * c + 3)], ("y", c))
        elif slot == "h":
            top = LANES * c + highest_core(core_codes[LANES * c:LANES * c + LANES])
            # A zero divisor takes a zero dividend, so an unpowered cluster has no leakage
            dividend = ZERO_WORD if split(core_logs[top])[0] else values[("G", c)]
            issue(cycle, OP_DIV, dividend, core_logs[top], ("h", c))
        elif slot == "z":
            issue(cycle, OP_ADD, values[("x", c)], values[("y", c)], ("z", c))
        elif slot == "I":
            issue(cycle, OP_ADD, values[("z", c)], values[("h", c)], ("I", c))
        elif slot == "P":
            issue(cycle, OP_MUL, values[("I", c)], rail_logs[c], ("P", c))
        elif slot == "d":
            issue(cycle, OP_ADD, values[("P", 2 * c)], values[("P", 2 * c + 1)], ("d", c))
        elif slot == "e":
            issue(cycle, OP_ADD, values[("d", 2 * c)], values[("d", 2 * c + 1)], ("e", c))
        else:
            issue(cycle, OP_ADD, values[("e", 0)], values[("e", 1)], "die")
    requests.sort()

    results = {
        "cluster": [values[("P", c)] for c in range(CLUSTERS)],
        "die": values["die"],
        "log_v": rail_logs,
    }
    return requests, results
