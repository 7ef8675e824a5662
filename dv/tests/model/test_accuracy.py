import numpy as np
import pytest

from olm_model import accuracy, channels


def _report(kind, results):
    stats = accuracy.summary(results)
    lines = [f"{kind}: {100 * stats['pass_fraction']:.1f}% of {stats['groups']} groups within "
             f"{accuracy.TARGET_DB:.0f} dB (median {stats['median_db']:.1f} dB, 99th percentile "
             f"{stats['p99_db']:.1f} dB, worst {stats['worst_db']:.1f} dB, "
             f"{stats['saturated_groups']} groups with saturated outputs)"]
    for result in sorted(results, key=lambda r: -r.error_db):
        if result.passed:
            break
        lines.append(f"  seed {result.seed} layers {result.layers} SNR {result.snr_db:.1f} dB: "
                     f"layer {result.worst_layer} at {result.error_db:.1f} dB, "
                     f"{result.saturated} saturated outputs")
    return stats, "\n".join(lines)


def _measure(kind):
    results = accuracy.measure_parallel(kind, accuracy.GROUPS_PER_CLASS)
    assert len(results) == accuracy.GROUPS_PER_CLASS
    assert sorted({r.layers for r in results}) == list(range(1, 17))
    assert all(np.isfinite(r.error_db) for r in results)
    return results


@pytest.mark.parametrize("kind", channels.TARGET_KINDS)
def test_accuracy_target(kind):
    stats, text = _report(kind, _measure(kind))
    print(text)
    assert stats["pass_fraction"] >= accuracy.TARGET_FRACTION, text


@pytest.mark.parametrize("kind", channels.COLOCATED_KINDS)
def test_accuracy_colocated(kind):
    stats, text = _report(kind, _measure(kind))
    print(text)
    assert stats["saturated_groups"] == 0, text
