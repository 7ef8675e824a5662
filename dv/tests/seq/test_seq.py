from pathlib import Path

import pytest

from tb.sim import run

HERE = Path(__file__).resolve().parent

HELD_BEHIND = "(downlink_beside_two_formed_uplink_jobs|downlink_beside_held_commit)"
HELD_REASON = ("olm_wform pairs the A^-1 rows with FORM commands in INV order, so a third uplink "
               "job that finds both uplink result buffers taken behind a held commit holds back "
               "every later FORM, and the downlink jobs behind it wait for the release")
MAIN_FILTER = rf"\.(?!{HELD_BEHIND}$)\w+$"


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
        HERE, test_filter=rf"\.{HELD_BEHIND}$")


@pytest.mark.xfail(strict=True, reason=HELD_REASON)
def test_olm_seq_reduced_behind_formed():
    run("seq_reduced_behind_formed", "olm_seq_reduced_tb",
        ["common/olm_common.f", "seq/olm_seq.f"], "olm_seq_tb", HERE,
        extra_sources=[HERE / "olm_seq_reduced_tb.sv"], extra_env={"OLM_CFG": "CFG_REDUCED"},
        test_filter=rf"\.{HELD_BEHIND}$")
