from top_run import run_top


def test_top_dl_random():
    run_top("dl_random", ["random_mixed", "random_mixed_soft_reset"])
