from pathlib import Path

from tb.sim import run

HERE = Path(__file__).resolve().parent


def test_olm_gram():
    run("gram", "olm_gram", ["common/olm_common.f", "gram/olm_gram.f"], "gram_tb", HERE)
