from top_run import run_top


def test_top_dl_stream():
    run_top("dl_stream", ["dl_early_beats", "dl_jump_and_short_symbol", "dl_repeated_subcarrier",
                          "dl_burst", "dl_output_stall"])
