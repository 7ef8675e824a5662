from top_run import run_top


def test_top_dl_basic():
    run_top("dl_basic", ["dl_registers", "dl_smoke", "dl_layer_counts", "dl_rank_deficient",
                         "dl_commit_in_group", "dl_after_reset_and_pause"])
