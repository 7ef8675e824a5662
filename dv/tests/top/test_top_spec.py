from top_run import run_top


def test_top_spec():
    run_top("spec", ["spec_register_map", "spec_register_random", "spec_irq_per_bit",
                     "spec_rst_n_quiet", "spec_soft_reset_window",
                     "spec_drop_report_collisions", "spec_ce_drop_priority",
                     "spec_ce_drop_direction", "spec_inflight_zero_slots",
                     "spec_soft_reset_frees_slots"])


def test_top_fifo_free_meets_arrival():
    run_top("fifo_free", ["spec_fifo_free_meets_arrival"])
