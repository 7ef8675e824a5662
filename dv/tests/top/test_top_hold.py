import pytest

from tdd_run import run_tdd

CASES = ["hold_released_by_a_jump"]


@pytest.mark.build("CFG_DEFAULT")
def test_top_hold(request):
    run_tdd(request, "hold", CASES, module="top_hold_cocotb")


@pytest.mark.build("CFG_REDUCED")
def test_top_hold_reduced(request):
    run_tdd(request, "hold_reduced", CASES, module="top_hold_cocotb")
