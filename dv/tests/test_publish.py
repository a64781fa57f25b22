# ============================================================================
# test_publish.py : published cluster and die powers hold for an epoch
# ============================================================================

import numpy as np

from model import power as power_model
from model.lns import Lns
from model.power import NUM_CLUSTERS, PowerSettings
from power_bench import EventDriver, commit, program
from tb import ChbTest, test

SEED_PUBLISH = 0x5EED_7601

PUBLISHED    = [f"CLUSTER_POWER{c}" for c in range(NUM_CLUSTERS)] + ["DIE_POWER"]
READ_SPACING = 4
EARLY_CYCLE  = 2
LATE_CYCLE   = 320
MIDDLE_FIRST = 40
MIDDLE_LAST  = 250
EPOCHS       = 30
VCODE_BOOT   = 64
TEMPERATURE  = 450


def publish_settings() -> PowerSettings:
    return PowerSettings(
        mantissa=[9, 12, 5, 15, 7, 10, 3, 11], shift=[0, 1, 2, 0, 3, 1, 2, 0], act_exponent=-16,
        volt_exponent=-7, volt_offset=64, leak_b_coef=24, leak_b_shift=6, leak_c_coef=16,
        leak_c_shift=4, log_c=Lns.from_log2(-1.0), leak_a=Lns.from_log2(-5.0))


def epoch_counts(rng) -> np.ndarray:
    """Fresh counts every epoch, so every publication changes the words."""
    level = rng.uniform(0.1, 1.0, (32, 1))
    mix = rng.uniform(0.0, 1.0, (32, 8))
    return (np.rint(level * mix * 1792 / 8) * 8).astype(np.int64)


@test()
class PublishedPowersHoldTest(ChbTest):
    """DR-16: cluster and die powers change only at a boundary and match their window."""

    WATCHDOG_CYCLES = (EPOCHS + 16) * 320

    async def body(self, tb):
        rng = np.random.default_rng(SEED_PUBLISH)
        settings = publish_settings()
        driver = EventDriver(tb, lambda epoch: epoch_counts(rng))
        tb.sensors.set_all(TEMPERATURE)
        await program(tb, settings.registers())
        start = await commit(tb)
        addresses = [tb.regs.lookup(name).address for name in PUBLISHED]

        # Sample every word early, at a random middle point and up to cycle 319
        samples = {}
        first = start + 3
        await tb.until(tb.clock.cycle_of(first, 0) - 4)
        for epoch in range(first, first + EPOCHS):
            middle = int(rng.integers(MIDDLE_FIRST, MIDDLE_LAST))
            order = [(epoch + n) % len(PUBLISHED) for n in range(len(PUBLISHED))]
            groups = [
                [EARLY_CYCLE + READ_SPACING * n for n in range(len(order))],
                [middle + READ_SPACING * n for n in range(len(order))],
                [LATE_CYCLE - READ_SPACING * (len(order) - 1 - n) for n in range(len(order))],
            ]
            for cycles in groups:
                for index, cycle in zip(order, cycles):
                    value, error = await tb.apb.read_accepted_in(tb.clock.cycle_of(epoch, cycle),
                                                                 addresses[index])
                    assert not error, f"PSLVERR reading {PUBLISHED[index]}"
                    samples.setdefault((epoch, index), []).append((cycle - 1, value))

        # Constant through each epoch, changed across the boundaries
        errors, changed, held = [], 0, []
        for epoch in range(first, first + EPOCHS):
            for index, name in enumerate(PUBLISHED):
                seen = samples[(epoch, index)]
                if len({value for _, value in seen}) != 1:
                    errors.append(f"epoch {epoch} {name}: "
                                  + ", ".join(f"cycle {c} 0x{v:05x}" for c, v in seen))
            if epoch > first:
                before = samples[(epoch - 1, len(PUBLISHED) - 1)][-1][1]
                after = samples[(epoch, len(PUBLISHED) - 1)][0][1]
                changed += after != before
                if after == before:
                    held.append(epoch)

        # Each epoch shows the window two epochs back
        temperatures = [TEMPERATURE] * NUM_CLUSTERS
        for epoch in range(first, first + EPOCHS):
            window = epoch - 2
            sums = power_model.activity(driver.counts[window], settings)
            model = power_model.power(sums, [VCODE_BOOT] * NUM_CLUSTERS, temperatures, settings)
            expected = list(model.cluster) + [model.die]
            bounds = list(model.cluster_bound) + [model.die_bound]
            for index, name in enumerate(PUBLISHED):
                word = samples[(epoch, index)][0][1]
                error = power_model.ulp_error(word, expected[index])
                if error > bounds[index]:
                    errors.append(f"epoch {epoch} {name} 0x{word:05x} "
                                  f"({Lns.unpack(word).value():.5g} W), window {window} model "
                                  f"{expected[index]:.5g} W, {error:.2f} ulp")

        reads = sum(len(seen) for seen in samples.values())
        self.logger.info(f"{reads} reads over {EPOCHS} epochs, die power changed at {changed} of "
                         f"{EPOCHS - 1} boundaries, held into epochs {held}")
        for line in errors[:20]:
            self.logger.error(line)
        assert not errors, f"{len(errors)} published power errors"
        assert changed >= EPOCHS - 3, f"die power changed at only {changed} boundaries"
