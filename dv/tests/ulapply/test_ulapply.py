from pathlib import Path

from tb.sim import run

HERE = Path(__file__).resolve().parent
FILELISTS = ["common/olm_common.f", "kbest/olm_kbest.f", "apply/olm_apply.f", "ulapply/olm_ulapply.f"]


def test_ulapply():
    run("ulapply_unit", "olm_ulapply", FILELISTS, "ulapply_tb", HERE)


def test_ulapply_reduced():
    """Every case on the reduced configuration, 2 layers by 4 antennas per beat."""
    run("ulapply_reduced", "olm_ulapply_reduced", FILELISTS, "ulapply_tb", HERE,
        extra_sources=[HERE / "olm_ulapply_reduced.sv"], extra_env={"OLM_CFG": "CFG_REDUCED"})
