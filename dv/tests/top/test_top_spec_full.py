import pytest

from top_run import run_top


@pytest.mark.release
@pytest.mark.slow
def test_top_spec_full_carrier():
    run_top("spec_full", ["spec_mixed_weight_latency", "spec_mixed_weight_latency_190"])
