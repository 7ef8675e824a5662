import pytest

from top_run import run_top


# The mixed slot is the full-carrier sequence of CI, because it also shows the uplink weight
# latency with downlink jobs pending. The other full-carrier runs are left to make release-tests.
@pytest.mark.slow
def test_top_mixed_full_carrier():
    run_top("mixed_full", ["mixed_full_carrier"])


@pytest.mark.release
@pytest.mark.slow
def test_top_full_carrier():
    run_top("full", ["full_carrier"])


@pytest.mark.release
def test_top_partial_273():
    run_top("partial_273", ["tagging_273", "dl_partial_273"])
