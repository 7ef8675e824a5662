import pytest

from top_run import run_top


def test_top_kbest_reduced_layers():
    run_top("kbest_reduced_layers", ["kbest_layers_modulations", "kbest_llr_clip"],
            cfg="CFG_REDUCED")


def test_top_kbest_reduced_changes():
    run_top("kbest_reduced_changes", ["kbest_group_changes", "kbest_slot_modulation_change",
                                      "kbest_second_dmrs"], cfg="CFG_REDUCED")


def test_top_kbest_reduced_errors():
    run_top("kbest_reduced_errors", ["kbest_missing_weights", "kbest_rank_deficient",
                                     "kbest_output_stall", "kbest_weak_layer"], cfg="CFG_REDUCED")


def test_top_kbest_reduced_reset():
    run_top("kbest_reduced_reset", ["kbest_rst_n_mid_traffic", "kbest_soft_reset_mid_traffic"],
            cfg="CFG_REDUCED")


def test_top_kbest_layers():
    run_top("kbest_layers", ["kbest_layers_modulations", "kbest_more_than_four"])


def test_top_kbest_weak_layer():
    run_top("kbest_weak_layer", ["kbest_weak_layer", "kbest_group_changes"])


def test_top_kbest_weight_latency():
    run_top("kbest_weight_latency", ["kbest_weight_latency"])


@pytest.mark.slow
@pytest.mark.release
def test_top_kbest_full_carrier():
    run_top("kbest_full_carrier", ["kbest_full_carrier"])
