import pytest

from tdd_run import run_tdd

CASES = ["zero_layer_beat_before_own_group"]


@pytest.mark.build("CFG_DEFAULT")
def test_top_edges(request):
    run_tdd(request, "edges", CASES, module="top_edges_cocotb")


@pytest.mark.build("CFG_REDUCED")
def test_top_edges_reduced(request):
    run_tdd(request, "edges_reduced", CASES, module="top_edges_cocotb")
