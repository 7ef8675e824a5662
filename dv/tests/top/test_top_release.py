import pytest

from tdd_run import run_tdd

CASES = ["release_own_group_24", "release_own_group_whole"]


@pytest.mark.build("CFG_DEFAULT")
def test_top_release(request):
    run_tdd(request, "release", CASES, module="top_release_cocotb")


@pytest.mark.build("CFG_REDUCED")
def test_top_release_reduced(request):
    run_tdd(request, "release_reduced", CASES, module="top_release_cocotb")
