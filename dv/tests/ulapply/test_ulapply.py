from pathlib import Path

from tb.sim import run

HERE = Path(__file__).resolve().parent


def test_ulapply():
    run("ulapply_unit", "olm_ulapply", ["common/olm_common.f", "ulapply/olm_ulapply.f"],
        "ulapply_tb", HERE)
