from pathlib import Path

from tb.sim import run

HERE = Path(__file__).resolve().parent


def test_olm_seq():
    run("seq", "olm_seq", ["common/olm_common.f", "seq/olm_seq.f"], "olm_seq_tb", HERE)
