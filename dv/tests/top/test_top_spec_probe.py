import pytest

from tdd_run import run_tdd

pytestmark = pytest.mark.build("CFG_REDUCED")

PROBES = ["probe_ul_back_to_back_partial", "probe_ul_273_back_to_back", "probe_full_rate_ready",
          "probe_ul_version_expiry", "probe_publish_mid_occurrence",
          "probe_soft_reset_held_publication", "probe_soft_reset_jobs_in_flight",
          "probe_accuracy_spread", "probe_ul_tlast_on_half0",
          "probe_register_writes_in_traffic", "probe_alloc_fields_per_slot",
          "probe_ul_ce_out_of_order", "probe_missing_count_soft_reset",
          "probe_pivot_timeout_capture"]


@pytest.mark.parametrize("name", PROBES)
def test_top_spec_probe(request, name):
    run_tdd(request, name, [name], module="top_spec_probe_cocotb")
