# ============================================================================
# test_epoch_path.py : power and limit stages on the real LNS unit and converters
# ============================================================================

import math
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

from limit_reference import LimitInputs, LimitModel, item_cycles
from model.telemetry import antilog_results
from test_limit_ctrl import LIMIT_CFG_FIELDS, POWER_BUSY, STATUS_FIELDS as LIMIT_STATUS_FIELDS
from test_limit_ctrl import SettingsFile, base_config
from unit.power.lns_float import (ZERO_WORD, from_float, log_convert, pack, pack_array,
                                  split, unpack, unpack_array, word)
from unit.power.power_reference import CLUSTERS, CORES, DIE_REQUEST, LANES, model_run

EPOCH = 320
LNS_LATENCY_MAX = 8
ALOG_LATENCY_MAX = 4

# Epoch cycle by which the die result must arrive
POWER_FINISH_TARGET = 200

SEED_EPOCH_PATH = 0x5EED_0901

POWER_CFG_FIELDS = [("act_exponent", 6), ("volt_offset", 8), ("volt_exponent", 6),
                    ("leak_b_coef", 8), ("leak_b_shift", 4), ("leak_c_coef", 8),
                    ("leak_c_shift", 4)]
POWER_STATUS_FIELDS = [("cluster_power", 136), ("die_power", 17), ("finish_cycle", 9),
                       ("overrun", 1)]

# Log error allowed against the ideal model, in ulp. The converter and every ADD may each be
# 1 ulp off, a product adds the errors of its factors, and a sum of positive terms carries the
# largest error of its inputs plus its own rounding.
TOLERANCE_CLUSTER = 8
TOLERANCE_DIE     = 12


def close(seen, expected, tolerance):
    seen_zero, seen_sign, seen_log = split(seen)
    expected_zero, expected_sign, expected_log = split(expected)
    if seen_zero or expected_zero:
        return seen_zero == expected_zero
    return seen_sign == expected_sign and abs(seen_log - expected_log) <= tolerance


@cocotb.test()
async def test_power_and_limit_on_real_arithmetic(dut):
    """Five windows through both stages, against the models within the unit accuracy."""
    rng = random.Random(SEED_EPOCH_PATH)
    power_cfg = {
        "act_exponent": -20,
        "volt_offset": 8,
        "volt_exponent": -7,
        "log_c": from_float(rng.uniform(1.0, 3.0)),
        "leak_a": from_float(rng.uniform(0.2, 1.0)),
        "leak_b_coef": 40,
        "leak_b_shift": 4,
        "leak_c_coef": 24,
        "leak_c_shift": 3,
    }
    limit_cfg = base_config(rng)
    epochs = 7
    sums = {epoch: [rng.randrange(1 << 20, 1 << 22) for _ in range(CORES)]
            for epoch in range(epochs)}
    vcodes = {epoch: [rng.randrange(60, 110) for _ in range(CLUSTERS)] for epoch in range(epochs)}
    # Cores below the rail by a dropout of 6 and a trim of -8 to 7
    core_vcodes = {epoch: [vcodes[epoch][k // LANES] - 6 - rng.randrange(-8, 8)
                           for k in range(CORES)] for epoch in range(epochs)}
    temperatures = {epoch: [rng.randrange(300, 700) for _ in range(CLUSTERS)]
                    for epoch in range(epochs)}

    Clock(dut.clk, 4, unit="ns").start(start_high=False)
    dut.rst_n.value = 0
    dut.power_cfg_i.value = pack(POWER_CFG_FIELDS, {
        **power_cfg,
        "act_exponent": power_cfg["act_exponent"] & 0x3F,
        "volt_exponent": power_cfg["volt_exponent"] & 0x3F,
    })
    dut.power_set_words_i.value = pack_array([power_cfg["log_c"], power_cfg["leak_a"]], 23)
    dut.limit_set_words_i.value = pack_array(SettingsFile.slots(limit_cfg), 23)
    dut.limit_cfg_i.value = pack(LIMIT_CFG_FIELDS, {
        "enable": 1,
        "log_f_min": limit_cfg.log_f_min & 0x7FFF,
        "log_f_max": limit_cfg.log_f_max & 0x7FFF,
        "log_f_hot": limit_cfg.log_f_hot,
        "log_f_ext": limit_cfg.log_f_ext,
        "log_f_safe": limit_cfg.log_f_safe,
    })
    for name in ("manual_i", "epoch_cycle_i", "epoch_last_i", "act_valid_i", "act_core_i",
                 "act_sum_i", "vcode_i", "core_vcode_i", "temperature_i", "hot_i", "critical_i",
                 "ext_active_i", "fault_i"):
        getattr(dut, name).value = 0
    for _ in range(3):
        await FallingEdge(dut.clk)
    dut.rst_n.value = 1

    result_valid = []
    target_valid = []
    first_seen = {}
    published = {}
    limit_status = {}
    ratios = {}
    for cycle in range(epochs * EPOCH):
        epoch, offset = divmod(cycle, EPOCH)
        dut.epoch_cycle_i.value = offset
        dut.epoch_last_i.value = int(offset == EPOCH - 1)
        core, window = None, None
        if offset >= 291:
            core, window = offset - 291, epoch
        elif offset <= 2 and epoch > 0:
            core, window = 29 + offset, epoch - 1
        dut.act_valid_i.value = int(core is not None)
        if core is not None:
            dut.act_core_i.value = core
            dut.act_sum_i.value = sums[window][core]
        # The run of a window reads its codes and temperatures in the epoch after it
        codes_window = max(epoch - 1, 0)
        dut.vcode_i.value = pack_array(vcodes[codes_window], 8)
        dut.core_vcode_i.value = pack_array(core_vcodes[codes_window], 8)
        dut.temperature_i.value = pack_array(temperatures[codes_window], 10)
        if offset == 0:
            published[epoch] = {
                "cluster": unpack_array(int(dut.cluster_power_o.value), CLUSTERS, 17),
                "die": int(dut.die_power_o.value),
                "log_v": unpack_array(int(dut.cluster_log_v_o.value), CLUSTERS, 17),
                "finish": unpack(POWER_STATUS_FIELDS, int(dut.power_status_o.value))["finish_cycle"],
            }
            limit_status[epoch] = unpack(LIMIT_STATUS_FIELDS, int(dut.limit_status_o.value))
            ratios[epoch] = unpack_array(int(dut.target_ratio_o.value), CLUSTERS, 8)
        await ReadOnly()
        for name in ("lns_req_valid_o", "lns_rsp_valid_o", "alog_req_valid_o", "alog_rsp_valid_o"):
            if name not in first_seen and int(getattr(dut, name).value):
                first_seen[name] = cycle
        if int(dut.result_valid_o.value):
            result_valid.append(cycle)
        if int(dut.target_valid_o.value):
            target_valid.append(cycle)
        await FallingEdge(dut.clk)

    # The units answer in order with a fixed latency, so the first response belongs to the
    # first request. The schedules are checked against the latency measured here.
    lns_latency = first_seen["lns_rsp_valid_o"] - first_seen["lns_req_valid_o"]
    alog_latency = first_seen["alog_rsp_valid_o"] - first_seen["alog_req_valid_o"]
    assert 1 <= lns_latency <= LNS_LATENCY_MAX
    assert 1 <= alog_latency <= ALOG_LATENCY_MAX

    # Power stage: one run per window, published at the end of the epoch after it
    assert result_valid == [epoch * EPOCH + EPOCH - 1 for epoch in range(1, epochs)]
    for window in range(epochs - 2):
        act_logs = [log_convert(value, power_cfg["act_exponent"]) for value in sums[window]]
        _, expected = model_run(power_cfg, act_logs, vcodes[window], core_vcodes[window],
                                temperatures[window])
        seen = published[window + 2]
        assert seen["finish"] == DIE_REQUEST + lns_latency
        for c in range(CLUSTERS):
            assert close(seen["log_v"][c], expected["log_v"][c], 1)
            assert close(seen["cluster"][c], expected["cluster"][c], TOLERANCE_CLUSTER), \
                f"window {window} cluster {c}: {seen['cluster'][c]:#x} {expected['cluster'][c]:#x}"
        assert close(seen["die"], expected["die"], TOLERANCE_DIE)

    # Limit stage: runs from epoch 2 on, its items wait for the power requests of the epoch
    _, last_alog = item_cycles(lambda cycle: cycle % EPOCH not in POWER_BUSY, 0, lns_latency,
                               alog_latency)
    post = last_alog + 1
    assert target_valid == [epoch * EPOCH + post for epoch in range(2, epochs)]

    # The limit items wait for the power requests, and both stages still meet their targets
    _, alone = item_cycles(lambda cycle: True, 0, lns_latency, alog_latency)
    assert last_alog > alone
    assert published[2]["finish"] <= POWER_FINISH_TARGET
    assert last_alog < EPOCH - 1
    dut._log.info("finish cycles: power %d, limit %d (LNS latency %d, antilog latency %d)",
                  published[2]["finish"], last_alog, lns_latency, alog_latency)

    # A 16-unit error in the log error of a cluster moves its step by the gain
    log_f_tolerance = 2 + math.ceil(16 * abs(limit_cfg.gain_coef) / 2 ** limit_cfg.gain_shift)
    model = LimitModel()
    for epoch in range(2, epochs - 1):
        seen = published[epoch]
        inputs = LimitInputs(seen["die"], seen["cluster"], seen["log_v"])
        model.run(limit_cfg, inputs)
        status = limit_status[epoch + 1]
        assert status["finish_cycle"] == post - 1
        log_f = [value - (1 << 15) if value >> 14 else value
                 for value in unpack_array(status["log_f"], CLUSTERS, 15)]
        for c in range(CLUSTERS):
            assert abs(log_f[c] - model.log_f[c]) <= log_f_tolerance, \
                f"epoch {epoch} cluster {c}: log f {log_f[c]}, model {model.log_f[c]}"

            # Either converter result next to the ideal, rounded as the post rounds it
            allowed = {min(255, (result + (1 << 15)) >> 16)
                       for result in antilog_results(word(0, 0, log_f[c]))}
            assert ratios[epoch + 1][c] in allowed, \
                f"epoch {epoch} cluster {c}: ratio {ratios[epoch + 1][c]}, allowed {sorted(allowed)}"
        model.log_f = log_f
    assert ZERO_WORD not in published[epochs - 1]["cluster"]
