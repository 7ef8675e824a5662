from pathlib import Path

from tb.sim import run

HERE = Path(__file__).resolve().parent
FILES = ["common/olm_common.f", "alloc/olm_alloc.f"]


def test_olm_alloc():
    run("alloc", "olm_alloc_tb", FILES, "alloc_tests", HERE, extra_sources=[HERE / "olm_alloc_tb.sv"])


def test_olm_alloc_reduced():
    run("alloc_reduced", "olm_alloc_tb", FILES, "alloc_tests", HERE,
        extra_sources=[HERE / "olm_alloc_tb.sv"], parameters={"REDUCED": 1},
        extra_env={"OLM_CFG": "CFG_REDUCED"})
