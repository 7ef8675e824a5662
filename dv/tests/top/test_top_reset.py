from top_run import run_top


def test_top_reset():
    run_top("reset", ["rst_n_mid_traffic", "soft_reset_mid_traffic", "soft_reset_offered_beat",
                      "soft_reset_armed", "review_r6_second_half_first"])
