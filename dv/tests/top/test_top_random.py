from top_run import run_top


def test_top_random():
    run_top("random", ["random_soft_reset", "random_long"])
