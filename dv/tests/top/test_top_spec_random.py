from top_run import run_top


def test_top_spec_random():
    run_top("spec_random", ["spec_random_rst_n"])
