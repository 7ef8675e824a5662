from pathlib import Path

import pytest

from tb.sim import run

HERE = Path(__file__).resolve().parent
FILELISTS = ["common/olm_common.f", "ulapply/olm_ulapply.f", "dlapply/olm_dlapply.f"]
HARNESS = [HERE / "olm_dlapply_harness.sv"]


@pytest.mark.parametrize("layers", [16, 4])
def test_dlapply(layers):
    """Every case on the full array and on one of 4 layers by 32 antennas."""
    run(f"dlapply_l{layers}", "olm_dlapply_harness", FILELISTS, "dlapply_tb", HERE,
        extra_sources=HARNESS, parameters={"LAYERS": layers},
        extra_env={"DLAPPLY_LAYERS": str(layers)}, build_name=f"dlapply_l{layers}")
