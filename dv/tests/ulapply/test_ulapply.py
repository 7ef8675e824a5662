from pathlib import Path

from tb.sim import run

HERE = Path(__file__).resolve().parent
FILELISTS = ["common/olm_common.f", "kbest/olm_kbest.f", "apply/olm_apply.f", "ulapply/olm_ulapply.f"]
REDUCED = {"extra_sources": [HERE / "olm_ulapply_reduced.sv"],
           "extra_env": {"OLM_CFG": "CFG_REDUCED"}}
KBEST = ["kbest_groups", "kbest_resets_in_traffic"]
LINEAR = r"\.(?!kbest_|prefetch_)\w+$"


def test_ulapply():
    run("ulapply_linear", "olm_ulapply", FILELISTS, "ulapply_tb", HERE, test_filter=LINEAR,
        build_name="ulapply_unit")


def test_ulapply_reduced():
    """Every linear case on the reduced configuration, 2 layers by 4 antennas per beat."""
    run("ulapply_reduced_linear", "olm_ulapply_reduced", FILELISTS, "ulapply_tb", HERE,
        test_filter=LINEAR, build_name="ulapply_reduced", **REDUCED)


def test_ulapply_kbest():
    run("ulapply_kbest", "olm_ulapply", FILELISTS, "ulapply_tb", HERE, testcase=KBEST,
        build_name="ulapply_unit")


def test_ulapply_kbest_reduced():
    run("ulapply_reduced_kbest", "olm_ulapply_reduced", FILELISTS, "ulapply_tb", HERE,
        testcase=KBEST, build_name="ulapply_reduced", **REDUCED)


PREFETCH = ["prefetch_backlog_chain", "prefetch_publication_window", "prefetch_least_spacing",
            "prefetch_publication_during_previous"]


def test_ulapply_prefetch():
    run("ulapply_prefetch", "olm_ulapply", FILELISTS, "ulapply_tb", HERE, testcase=PREFETCH,
        build_name="ulapply_unit")


def test_ulapply_prefetch_reduced():
    run("ulapply_reduced_prefetch", "olm_ulapply_reduced", FILELISTS, "ulapply_tb", HERE,
        testcase=PREFETCH, build_name="ulapply_reduced", **REDUCED)
