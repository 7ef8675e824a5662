from top_run import run_top


def test_top_reduced_uplink():
    run_top("reduced_ul", ["smoke", "tagging_273", "output_stall"], cfg="CFG_REDUCED")


def test_top_reduced_downlink():
    run_top("reduced_dl", ["dl_smoke", "dl_partial_273", "dl_output_stall"], cfg="CFG_REDUCED")


def test_top_reduced_reset():
    run_top("reduced_reset", ["rst_n_mid_traffic", "soft_reset_mid_traffic",
                              "dl_rst_n_mid_traffic", "dl_soft_reset_mid_traffic"],
            cfg="CFG_REDUCED")


def test_top_reduced_random():
    run_top("reduced_random", ["random_traffic_partial", "random_mixed"], cfg="CFG_REDUCED")


def test_top_reduced_boundary_reads():
    run_top("reduced_boundary", ["spec_reads_at_slot_boundary"], cfg="CFG_REDUCED")


def test_top_reduced_concurrent():
    run_top("reduced_concurrent", ["spec_clears_at_slot_boundary", "spec_fifo_drop_clear",
                                   "spec_soft_reset_meets_boundary", "spec_dl_first_beat_tlast",
                                   "spec_soft_reset_held_half0", "spec_old_ce_at_slot_boundary",
                                   "spec_enable_meets_ce",
                                   "spec_ul_publication_meets_first_beat"], cfg="CFG_REDUCED")


def test_top_reduced_concurrent_jobs():
    run_top("reduced_concurrent_jobs", ["spec_latency_clear", "spec_freed_slot_uplink",
                                        "spec_dl_publication_meets_first_beat",
                                        "spec_release_meets_timeout"], cfg="CFG_REDUCED")


def test_top_reduced_soft_reset_report():
    run_top("reduced_soft_reset_report", ["spec_soft_reset_meets_ce_report",
                                          "spec_soft_reset_meets_fifo_drop"], cfg="CFG_REDUCED")


def test_top_reduced_fifo_free_meets_arrival():
    run_top("reduced_fifo_free", ["spec_fifo_free_meets_arrival"], cfg="CFG_REDUCED")


def test_top_reduced_quasi_static_weights():
    run_top("reduced_quasi_static_weights", ["spec_quasi_static_weights"], cfg="CFG_REDUCED")


def test_top_reduced_quasi_static_flow():
    run_top("reduced_quasi_static_flow", ["spec_quasi_static_flow"], cfg="CFG_REDUCED")


def test_top_reduced_quasi_static_n_prb():
    run_top("reduced_quasi_static_n_prb", ["spec_quasi_static_n_prb"], cfg="CFG_REDUCED")


def test_top_reduced_pivot_threshold_range():
    run_top("reduced_pivot_threshold", ["spec_pivot_threshold_range"], cfg="CFG_REDUCED")
