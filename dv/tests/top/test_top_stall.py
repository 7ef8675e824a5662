from top_run import run_top


def test_top_stall():
    run_top("stall", ["output_stall", "random_traffic", "rank_deficient", "accuracy_spot",
                      "random_traffic_partial", "saturation_fifo_drop"])
