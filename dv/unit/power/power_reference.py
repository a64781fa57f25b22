# ============================================================================
# power_reference.py : power sequencer operation list from its specification
# ============================================================================

from unit.power.lns_float import OP_ADD, OP_MUL, OP_SCALE, ZERO_WORD, lns_op, word

RUN_START   = 24
DIE_REQUEST = 150
CLUSTERS    = 8
CORES       = 32

# Words of the power settings file
SET_LOG_C   = 0
SET_LEAK_A  = 1
SET_SLOT_W  = 23

# A setting is read two cycles ahead of the request that takes it
SET_READ_LEAD = 2

# Sum of core k of a window arrives in cycle SUM_FIRST + k counted from the start of the window
# epoch, so cores 29 to 31 arrive in cycles 0 to 2 of the next epoch
SUM_FIRST   = 291


def raw(code):
    return word(False, 0, code)


def activity_requests(sums, act_exponent):
    """Log requests (cycle, tag, value, exponent) of one window, cycles counted from the start
    of the window epoch. Every sum of the window takes the exponent of that epoch."""
    return [(SUM_FIRST + core + 1, core, value, act_exponent) for core, value in enumerate(sums)]


def settings_reads():
    """Reads (cycle, word) of the settings file in one run, cycles from the run epoch start."""
    reads = []
    for c in range(CLUSTERS):
        reads.append((RUN_START + 16 + 3 * c - SET_READ_LEAD, SET_LEAK_A))
        reads.append((RUN_START + 17 + 3 * c - SET_READ_LEAD, SET_LOG_C))
    return reads


def model_run(cfg, act_logs, volt_logs, vcodes, temperatures):
    """Requests (cycle, op, a, b, coef, shift) and results of one run."""
    requests = []
    values = {}

    def issue(cycle, op, a, b, name, coef=0, shift=0):
        requests.append((cycle, op, a, b, coef, shift))
        values[name] = lns_op(op, a, b, 0, 0, coef, shift)[0]

    s = RUN_START
    for c in range(CLUSTERS):
        issue(s + 2 * c, OP_SCALE, raw(temperatures[c]), ZERO_WORD, ("t", c),
              cfg["leak_b_coef"], cfg["leak_b_shift"])
        issue(s + 2 * c + 1, OP_MUL, volt_logs[c], volt_logs[c], ("q", c))
    for c in range(CLUSTERS):
        issue(s + 16 + 3 * c, OP_MUL, cfg["leak_a"], values[("t", c)], ("u", c))
        issue(s + 17 + 3 * c, OP_MUL, cfg["log_c"], values[("q", c)], ("K", c))
        issue(s + 18 + 3 * c, OP_SCALE, raw(vcodes[c]), ZERO_WORD, ("w", c),
              cfg["leak_c_coef"], cfg["leak_c_shift"])
    for c in range(CLUSTERS):
        issue(s + 40 + 3 * c, OP_MUL, values[("u", c)], values[("w", c)], ("G", c))
        for i in range(2):
            k = 4 * c + i
            issue(s + 41 + 3 * c + i, OP_MUL, act_logs[k], values[("K", c)], ("p", k))
    for c in range(CLUSTERS):
        issue(s + 64 + 3 * c, OP_ADD, values[("p", 4 * c)], values[("p", 4 * c + 1)], ("x", c))
        for i in range(2, 4):
            k = 4 * c + i
            issue(s + 63 + 3 * c + i, OP_MUL, act_logs[k], values[("K", c)], ("p", k))
    for c in range(CLUSTERS):
        issue(s + 90 + c, OP_ADD, values[("p", 4 * c + 2)], values[("p", 4 * c + 3)], ("y", c))
    for c in range(CLUSTERS):
        issue(s + 100 + c, OP_ADD, values[("x", c)], values[("y", c)], ("D", c))
    for c in range(CLUSTERS):
        issue(s + 110 + c, OP_ADD, values[("D", c)], values[("G", c)], ("P", c))
    for j in range(4):
        issue(s + 127 + j, OP_ADD, values[("P", 2 * j)], values[("P", 2 * j + 1)], ("d", j))
    for j in range(2):
        issue(s + 139 + j, OP_ADD, values[("d", 2 * j)], values[("d", 2 * j + 1)], ("e", j))
    issue(s + DIE_REQUEST, OP_ADD, values[("e", 0)], values[("e", 1)], "die")
    requests.sort()

    results = {
        "cluster": [values[("P", c)] for c in range(CLUSTERS)],
        "die": values["die"],
        "log_v": list(volt_logs),
    }
    return requests, results


