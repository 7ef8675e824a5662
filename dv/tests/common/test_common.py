from pathlib import Path

import pytest

from tb.sim import run

HERE = Path(__file__).resolve().parent


@pytest.mark.parametrize("a_width, b_width", [(16, 16), (24, 16), (16, 15)])
def test_cmul3(a_width, b_width):
    run(f"cmul3_{a_width}x{b_width}", "olm_cmul3", ["common/olm_common.f"], "cmul3_tb", HERE,
        parameters={"AW": a_width, "BW": b_width},
        extra_env={"CMUL_AW": str(a_width), "CMUL_BW": str(b_width)},
        build_name=f"cmul3_{a_width}x{b_width}")
