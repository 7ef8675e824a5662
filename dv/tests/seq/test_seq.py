from pathlib import Path

import pytest

from tb.sim import run

HERE = Path(__file__).resolve().parent

BEHIND_FORMED = "downlink_beside_two_formed_uplink_jobs"
HELD_REASON = ("the downlink keeps one result buffer while both uplink buffers wait on a held "
               "commit, and one buffer turns over in about 227 cycles, slower than one group per "
               "190 cycles, so a full SRS symbol falls behind the 2,000-cycle bound")
MAIN_FILTER = rf"\.(?!{BEHIND_FORMED}$)\w+$"


def test_olm_seq():
    run("seq", "olm_seq", ["common/olm_common.f", "seq/olm_seq.f"], "olm_seq_tb", HERE,
        test_filter=MAIN_FILTER)


def test_olm_seq_reduced():
    run("seq_reduced", "olm_seq_reduced_tb", ["common/olm_common.f", "seq/olm_seq.f"], "olm_seq_tb",
        HERE, extra_sources=[HERE / "olm_seq_reduced_tb.sv"], extra_env={"OLM_CFG": "CFG_REDUCED"},
        test_filter=MAIN_FILTER)


@pytest.mark.xfail(strict=True, reason=HELD_REASON)
def test_olm_seq_behind_formed():
    run("seq_behind_formed", "olm_seq", ["common/olm_common.f", "seq/olm_seq.f"], "olm_seq_tb",
        HERE, test_filter=rf"\.{BEHIND_FORMED}$")


@pytest.mark.xfail(strict=True, reason=HELD_REASON)
def test_olm_seq_reduced_behind_formed():
    run("seq_reduced_behind_formed", "olm_seq_reduced_tb",
        ["common/olm_common.f", "seq/olm_seq.f"], "olm_seq_tb", HERE,
        extra_sources=[HERE / "olm_seq_reduced_tb.sv"], extra_env={"OLM_CFG": "CFG_REDUCED"},
        test_filter=rf"\.{BEHIND_FORMED}$")
