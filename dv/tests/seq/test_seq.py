from pathlib import Path

from tb.sim import run

HERE = Path(__file__).resolve().parent

HELD_BEHIND = ["downlink_beside_two_formed_uplink_jobs", "downlink_beside_held_commit",
               "downlink_beside_six_held_uplink_buffers"]
MAIN_FILTER = rf"\.(?!({'|'.join(HELD_BEHIND)})$)\w+$"


def test_olm_seq():
    run("seq", "olm_seq", ["common/olm_common.f", "seq/olm_seq.f"], "olm_seq_tb", HERE,
        test_filter=MAIN_FILTER, build_name="seq")


def test_olm_seq_reduced():
    run("seq_reduced", "olm_seq_reduced_tb", ["common/olm_common.f", "seq/olm_seq.f"], "olm_seq_tb",
        HERE, extra_sources=[HERE / "olm_seq_reduced_tb.sv"], extra_env={"OLM_CFG": "CFG_REDUCED"},
        test_filter=MAIN_FILTER, build_name="seq_reduced")


def test_olm_seq_behind_formed():
    run("seq_behind_formed", "olm_seq", ["common/olm_common.f", "seq/olm_seq.f"], "olm_seq_tb",
        HERE, testcase=HELD_BEHIND, build_name="seq")


def test_olm_seq_reduced_behind_formed():
    run("seq_reduced_behind_formed", "olm_seq_reduced_tb",
        ["common/olm_common.f", "seq/olm_seq.f"], "olm_seq_tb", HERE,
        extra_sources=[HERE / "olm_seq_reduced_tb.sv"], extra_env={"OLM_CFG": "CFG_REDUCED"},
        testcase=HELD_BEHIND, build_name="seq_reduced")
