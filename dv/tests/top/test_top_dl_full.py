import pytest

from top_run import run_top


@pytest.mark.release
@pytest.mark.slow
def test_top_dl_full_carrier():
    run_top("dl_full", ["dl_full_carrier"])
