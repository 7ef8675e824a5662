import pytest

from top_run import run_top


@pytest.mark.mutant
def test_top_basic():
    run_top("basic", ["smoke", "layer_counts", "second_dmrs", "review_r2_late_ce",
                      "slot_wrap", "register_access"])
