from pathlib import Path

from tb.sim import run

HERE = Path(__file__).resolve().parent


def test_olm_wform():
    run("wform", "olm_wform", ["common/olm_common.f", "gram/olm_gram.f", "wform/olm_wform.f"],
        "wform_tb", HERE)


def test_olm_rsqrt_normalized():
    run("wform_rsqrt_normalized", "olm_rsqrt", ["common/olm_common.f"], "rsqrt_tb", HERE,
        parameters={"NORMALIZED": 1})
