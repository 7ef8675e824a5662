import pytest

from tdd_run import run_tdd

CASES = ["prefetch_partial_back_to_back", "prefetch_273_back_to_back",
         "prefetch_after_short_symbol", "prefetch_after_lone_half1",
         "prefetch_after_two_lone_beats", "prefetch_worst_backlog_inside",
         "prefetch_worst_backlog_outside"]
PUBLICATION = ["prefetch_publication_backlog_72", "prefetch_publication_clear_40",
               "prefetch_publication_lead"]


@pytest.mark.build("CFG_DEFAULT")
def test_top_prefetch(request):
    run_tdd(request, "prefetch", CASES, module="top_prefetch_cocotb")


@pytest.mark.build("CFG_REDUCED")
def test_top_prefetch_reduced(request):
    run_tdd(request, "prefetch_reduced", CASES, module="top_prefetch_cocotb")


@pytest.mark.build("CFG_DEFAULT")
@pytest.mark.parametrize("case", PUBLICATION)
def test_top_prefetch_publication(request, case):
    run_tdd(request, case, [case], module="top_prefetch_cocotb")


@pytest.mark.build("CFG_REDUCED")
@pytest.mark.parametrize("case", PUBLICATION)
def test_top_prefetch_publication_reduced(request, case):
    run_tdd(request, f"{case}_reduced", [case], module="top_prefetch_cocotb")
