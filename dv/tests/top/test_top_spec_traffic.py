from top_run import run_top


def test_top_spec_traffic():
    run_top("spec_traffic", ["spec_ce_at_slot_boundary", "spec_alloc_at_slot_boundary",
                             "spec_unaccepted_beats_no_boundary", "spec_version_rules",
                             "spec_skipped_dmrs_symbol", "spec_dl_layers_across_boundary",
                             "spec_fifo_capture_ranges", "spec_ul_enable_after_half0",
                             "spec_dl_enable_pause", "spec_dl_out_of_range",
                             "spec_dl_tlast_framing", "spec_hold_timeout_zero"])
