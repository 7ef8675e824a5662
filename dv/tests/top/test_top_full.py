import pytest

from top_run import run_top


@pytest.mark.slow
def test_top_full_carrier():
    run_top("full", ["full_carrier"])
