from top_run import run_top


def test_top_spec_stream():
    run_top("spec_stream", ["spec_dl_layers_across_boundary", "spec_fifo_capture_ranges",
                            "spec_ul_enable_after_half0", "spec_dl_enable_pause",
                            "spec_dl_out_of_range", "spec_dl_tlast_framing",
                            "spec_hold_timeout_zero"])
