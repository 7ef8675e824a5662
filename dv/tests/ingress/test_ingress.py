from pathlib import Path

from tb.sim import run

HERE = Path(__file__).resolve().parent


def test_olm_ingress():
    run("ingress", "olm_ingress_tb",
        ["common/olm_common.f", "ingress/olm_ingress.f", "alloc/olm_alloc.f"],
        "ingress_tb", HERE, extra_sources=[HERE / "olm_ingress_tb.sv"])


def test_olm_hbuf():
    run("hbuf", "olm_hbuf", ["common/olm_common.f", "ingress/olm_ingress.f"], "hbuf_tb", HERE)
