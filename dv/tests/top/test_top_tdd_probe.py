import re

import pytest

from top_run import HERE, REDUCED_BUILD, REDUCED_TOP
from tb.sim import ROOT, run


def run_probe(name, tests, seed=1):
    """Runs tests of top_tdd_probe_cocotb on the shared build of CFG_REDUCED."""
    run_dir = ROOT / "build" / f"top_{name}"
    run_dir.mkdir(parents=True, exist_ok=True)
    measured = run_dir / "measured.json"
    if measured.exists():
        measured.unlink()
    exact = r"\.(" + "|".join(re.escape(test) for test in tests) + r")$"
    run(f"top_{name}", REDUCED_TOP, ["olm_top.f"], ["top_tdd_probe_cocotb"], HERE, seed=seed,
        test_filter=exact, build_name=REDUCED_BUILD, extra_sources=(HERE / f"{REDUCED_TOP}.sv",),
        extra_env={"OLM_MEASURED": str(measured), "OLM_CFG": "CFG_REDUCED"})


PROBES = ["probe_dl_no_srs", "probe_last_uplink_srs_switch_1", "probe_last_uplink_srs_switch_14",
          "probe_switch_per_frame", "probe_consecutive_uplink_srs", "probe_dl_lag",
          "probe_soft_reset_loaded_pending", "probe_first_beat_older_slot",
          "probe_first_beats_apart", "probe_srs_out_of_order", "probe_ul_lag",
          "probe_srs_meets_switch_boundary", "probe_soft_reset_boundary_first_cycle",
          "probe_cancel_churn", "probe_soft_reset_splits_ce_group", "probe_back_to_back_one_prb",
          "probe_back_to_back_partial", "probe_srs_meets_prefetch",
          "probe_layer_count_changes", "probe_soft_reset_after_missing_event"]


@pytest.mark.parametrize("name", PROBES)
def test_top_tdd_probe(name):
    run_probe(name, [name])
