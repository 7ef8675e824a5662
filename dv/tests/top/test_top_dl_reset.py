from top_run import run_top


def test_top_dl_reset():
    run_top("dl_reset", ["dl_rst_n_mid_traffic", "dl_soft_reset_mid_traffic",
                         "dl_soft_reset_offered_beat"])
