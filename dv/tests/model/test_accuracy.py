import numpy as np
import pytest

from olm_model import accuracy
from olm_model.structs import NUM_LAYER


def _report(kind, direction, results):
    stats = accuracy.summary(results)
    lines = [f"{kind} ({direction}): {100 * stats['pass_fraction']:.1f}% of {stats['groups']} groups "
             f"within {accuracy.TARGET_DB:.0f} dB (median {stats['median_db']:.1f} dB, 99th "
             f"percentile {stats['p99_db']:.1f} dB, worst {stats['worst_db']:.1f} dB, "
             f"{stats['saturated_groups']} groups with saturated outputs, "
             f"{stats['clipped_groups']} with clamped weights)"]
    for result in sorted(results, key=lambda r: -r.error_db):
        if result.passed:
            break
        lines.append(f"  seed {result.seed} layers {result.layers} SNR {result.snr_db:.1f} dB: "
                     f"{result.error_db:.1f} dB, {result.saturated} saturated outputs")
    return stats, "\n".join(lines)


# The target is the requirement's figure at CFG_DEFAULT. CFG_REDUCED keeps every number format,
# and the requirement's bound does not depend on the array size, so it holds there as well.
@pytest.mark.parametrize("direction", ["ul", "dl"])
@pytest.mark.parametrize("kind", accuracy.TARGET_KINDS)
def test_accuracy_target(kind, direction):
    results = accuracy.measure_parallel(kind, accuracy.GROUPS_PER_CLASS, direction=direction)
    assert len(results) == accuracy.GROUPS_PER_CLASS
    assert sorted({r.layers for r in results}) == list(range(1, NUM_LAYER + 1))
    assert all(np.isfinite(r.error_db) for r in results)
    stats, text = _report(kind, direction, results)
    print(text)
    assert stats["pass_fraction"] >= accuracy.TARGET_FRACTION, text
    assert stats["clipped_groups"] == 0, text
