from pathlib import Path

import pytest

from tb.sim import run

HERE = Path(__file__).resolve().parent
FILELISTS = ["common/olm_common.f", "ulapply/olm_ulapply.f", "dlapply/olm_dlapply.f"]
HARNESS = [HERE / "olm_dlapply_harness.sv"]


def test_dlapply_reduced():
    """Every case on an array of 4 layers by 32 antennas."""
    run("dlapply_l4", "olm_dlapply_harness", FILELISTS, "dlapply_tb", HERE,
        extra_sources=HARNESS, parameters={"LAYERS": 4}, extra_env={"DLAPPLY_LAYERS": "4"})


@pytest.mark.parametrize("testcase", ["precoding_layer_counts", "missing_and_zero_layers"])
def test_dlapply_full(testcase):
    """The full 16-layer array, built once for both cases."""
    run(f"dlapply_l16_{testcase}", "olm_dlapply_harness", FILELISTS, "dlapply_tb", HERE,
        extra_sources=HARNESS, parameters={"LAYERS": 16}, extra_env={"DLAPPLY_LAYERS": "16"},
        testcase=testcase, build_name="dlapply_l16")
