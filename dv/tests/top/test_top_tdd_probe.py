import pytest

from tdd_run import run_tdd

pytestmark = pytest.mark.build("CFG_REDUCED")

PROBES = ["probe_dl_no_srs", "probe_last_uplink_srs_switch_1", "probe_last_uplink_srs_switch_14",
          "probe_switch_per_frame", "probe_consecutive_uplink_srs", "probe_dl_lag",
          "probe_soft_reset_loaded_pending", "probe_first_beat_older_slot",
          "probe_first_beats_apart", "probe_srs_out_of_order", "probe_ul_lag",
          "probe_srs_meets_switch_boundary", "probe_soft_reset_boundary_first_cycle",
          "probe_cancel_churn", "probe_soft_reset_splits_ce_group", "probe_back_to_back_one_prb",
          "probe_back_to_back_partial", "probe_srs_meets_prefetch",
          "probe_layer_count_changes", "probe_soft_reset_after_missing_event"]


@pytest.mark.parametrize("name", PROBES)
def test_top_tdd_probe(request, name):
    run_tdd(request, name, [name], module="top_tdd_probe_cocotb")
