import pytest

from tdd_run import run_tdd

TESTS = ["partial_back_to_back", "partial_273_one_beat", "partial_273_carrier_rate"]
# the 273-PRB runs take about 40 s each at CFG_DEFAULT, so they start among the first
FULL_SIZE = [pytest.param(name, marks=pytest.mark.slow) if "273" in name else name
             for name in TESTS]


@pytest.mark.build("CFG_DEFAULT")
@pytest.mark.parametrize("name", FULL_SIZE)
def test_top_partial(request, name):
    run_tdd(request, name, [name], module="top_partial_cocotb")


@pytest.mark.build("CFG_REDUCED")
@pytest.mark.parametrize("name", TESTS)
def test_top_partial_reduced(request, name):
    run_tdd(request, f"{name}_reduced", [name], module="top_partial_cocotb")
