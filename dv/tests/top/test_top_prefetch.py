import pytest

from tdd_run import run_tdd

CASES = ["prefetch_partial_back_to_back", "prefetch_273_back_to_back",
         "prefetch_after_short_symbol", "prefetch_after_lone_half1",
         "prefetch_after_two_lone_beats", "prefetch_worst_backlog_inside",
         "prefetch_worst_backlog_outside"]


@pytest.mark.build("CFG_DEFAULT")
def test_top_prefetch(request):
    run_tdd(request, "prefetch", CASES, module="top_prefetch_cocotb")


@pytest.mark.build("CFG_REDUCED")
def test_top_prefetch_reduced(request):
    run_tdd(request, "prefetch_reduced", CASES, module="top_prefetch_cocotb")
