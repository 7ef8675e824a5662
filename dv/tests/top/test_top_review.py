from top_run import run_top


def test_top_review():
    run_top("review", ["weight_latency", "review_r4_first_slot",
                       "review_r5_type_b", "hold_timeout",
                       "no_slot_burst"])
