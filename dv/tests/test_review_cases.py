# ============================================================================
# test_review_cases.py : failing cases found in the RTL review
# ============================================================================

from model.dvfs import TICK_SHIFT
from tb import NUM_CLUSTERS, STUCK, ChbTest, test

VISIT_CYCLES = 8
TICK_CYCLES  = VISIT_CYCLES << TICK_SHIFT

# Ratio 8 + 4 i at code 40 + 5 i, so ratio 36 needs 75 and 40 needs 80
TABLE = [(8 + 4 * index, 40 + 5 * index) for index in range(16)]

BOOT_RATIO = 16
FAULT_BIT  = 8
STUCK_BIT  = 16


# ============================================================================
# Helpers
# ============================================================================
async def set_manual_ratios(tb, ratios):
    await tb.write("MANUAL_RATIO_LO", sum(ratio << (8 * n) for n, ratio in enumerate(ratios[:4])))
    await tb.write("MANUAL_RATIO_HI", sum(ratio << (8 * n) for n, ratio in enumerate(ratios[4:])))


async def program_manual(tb, ratios, safe, drain=20, volt_timeout=40, pll_timeout=40):
    for index, (ratio, vcode) in enumerate(TABLE):
        await tb.write(f"OP_POINT{index}", (vcode << 8) | ratio)
    await tb.write("DVFS_TIMEOUT", (pll_timeout << 16) | volt_timeout)
    await tb.write("DVFS_DRAIN", drain)
    await tb.write("DVFS_CAP_RATIO", (BOOT_RATIO << 16) | (BOOT_RATIO << 8) | safe)
    await set_manual_ratios(tb, ratios)
    await tb.write("DVFS_CTRL", 1)
    await tb.commit_and_wait()


async def applied_ratio(tb, cluster):
    name = "DVFS_RATIO_LO" if cluster < 4 else "DVFS_RATIO_HI"
    return (await tb.read(name)) >> (8 * (cluster % 4)) & 0xFF


async def wait_ratio(tb, cluster, ratio, limit):
    """Poll the applied ratio once a visit period. Returns the cycle it was seen, or None."""
    for _ in range(limit // VISIT_CYCLES):
        if await applied_ratio(tb, cluster) == ratio:
            return tb.cycle
        await tb.cycles(VISIT_CYCLES)
    return None


async def wait_state_bits(tb, mask, limit):
    for _ in range(limit // VISIT_CYCLES):
        if (await tb.read("DVFS_STATE")) & mask == mask:
            return tb.cycle
        await tb.cycles(VISIT_CYCLES)
    return None


def report(test, errors):
    for line in errors:
        test.logger.error(line)
    assert not errors, f"{len(errors)} mismatches against the specification"


# ============================================================================
# DVFS: a stuck regulator done and the fall to the safe ratio
# ============================================================================
@test()
class StuckDoneSafeFall(ChbTest):
    """A done stuck high after a voltage lower must not keep the PLL from the safe ratio.

    Cluster 3 runs at ratio 40 and lowers to 36, frequency first. Its regulator
    answers the voltage lower to code 75 and never lowers done. The drain wait
    expires, which faults the cluster and sets stuck. A faulted cluster is
    capped at SAFE_RATIO (12) and still issues frequency requests by rule 2, so
    it falls to the safe ratio whatever its voltage, and the PLL of the cluster
    still answers.
    """

    async def body(self, tb):
        errors = []
        cluster, safe = 3, 12
        ratios = [BOOT_RATIO] * NUM_CLUSTERS
        ratios[cluster] = 40
        await program_manual(tb, ratios, safe)
        if await wait_ratio(tb, cluster, 40, 40 * TICK_CYCLES) is None:
            errors.append(f"cluster {cluster} never reached ratio 40")
            report(self, errors)

        # Lower to 36: PLL first, then the rail, whose done sticks
        tb.regulators.set_mode(cluster, STUCK)
        ratios[cluster] = 36
        await set_manual_ratios(tb, ratios)
        await tb.commit_and_wait()
        mask = (1 << (FAULT_BIT + cluster)) | (1 << (STUCK_BIT + cluster))
        faulted = await wait_state_bits(tb, mask, 40 * TICK_CYCLES)
        if faulted is None:
            errors.append(f"cluster {cluster} not faulted as stuck")
            report(self, errors)
        ratio = await applied_ratio(tb, cluster)
        if ratio != 36:
            errors.append(f"cluster {cluster} at ratio {ratio} when faulted, expected 36")

        # Faulted: capped at the safe ratio, reached through rule 2 on the PLL
        reached = await wait_ratio(tb, cluster, safe, 16 * TICK_CYCLES)
        if reached is None:
            ratio = await applied_ratio(tb, cluster)
            plls = [shake.payload[0] for shake in tb.plls.handshakes(cluster)
                    if shake.req_cycle is not None and shake.req_cycle > faulted]
            errors.append(f"faulted cluster {cluster} still at ratio {ratio} {16 * TICK_CYCLES} "
                          f"cycles after the fault in cycle {faulted}, expected the safe ratio "
                          f"{safe}; PLL requests since the fault: {plls}")

        # Repaired regulator: the drain ends and the cluster reaches the safe ratio
        tb.regulators.release_stuck(cluster)
        if await wait_ratio(tb, cluster, safe, 16 * TICK_CYCLES) is None:
            errors.append(f"cluster {cluster} not at the safe ratio after done fell")
        report(self, errors)
