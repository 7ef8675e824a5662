from top_run import run_top


def test_top_stream():
    run_top("stream", ["partial_groups", "short_symbol_and_jump", "ce_drops", "saturation",
                       "enable_mid_symbol", "out_of_range", "repeated_subcarrier"])
