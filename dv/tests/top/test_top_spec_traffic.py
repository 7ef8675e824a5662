from top_run import run_top


def test_top_spec_traffic():
    run_top("spec_traffic", ["spec_ce_at_slot_boundary", "spec_alloc_at_slot_boundary",
                             "spec_unaccepted_beats_no_boundary", "spec_version_rules",
                             "spec_skipped_dmrs_symbol"])
