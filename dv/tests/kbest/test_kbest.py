from pathlib import Path

import pytest

from tb.sim import run

HERE = Path(__file__).resolve().parent
FILELISTS = ["common/olm_common.f", "kbest/olm_kbest.f"]

CASES = [
    "every_modulation_and_layer_count",
    "random_records",
    "ties_by_candidate_index",
    "one_prb_groups",
    "layer_counts_outside_the_search",
    "llr_clip_cycle",
    "reset_in_traffic",
    "shortest_arrival",
    "longest_arrival",
]


@pytest.mark.parametrize("case", CASES)
def test_kbest(case):
    run(f"kbest_{case}", "olm_kbest", FILELISTS, "kbest_tb", HERE, testcase=case,
        build_name="kbest_unit")


@pytest.mark.parametrize("case", CASES)
def test_kbest_reduced(case):
    """The reduced configuration, 2 K-best layers and a 256-bit beat."""
    run(f"kbest_reduced_{case}", "olm_kbest_reduced", FILELISTS, "kbest_tb", HERE,
        testcase=case, build_name="kbest_reduced",
        extra_sources=[HERE / "olm_kbest_reduced.sv"], extra_env={"OLM_CFG": "CFG_REDUCED"})
