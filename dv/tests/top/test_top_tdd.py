import pytest

from tdd_run import run_tdd

pytestmark = pytest.mark.build("CFG_DEFAULT")


# CFG_DEFAULT

def test_top_tdd_frame(request):
    run_tdd(request, "tdd_frame", ["tdd_frame", "tdd_gap_switch"])


def test_top_tdd_switch(request):
    run_tdd(request, "tdd_switch", ["tdd_switch_in_slot_4", "tdd_switch_in_slot_11",
                                    "tdd_close_srs_cancel", "tdd_close_srs_cancel_loaded",
                                    "tdd_close_srs_promote", "tdd_close_srs_promote_loaded"])


def test_top_tdd_switch_order(request):
    run_tdd(request, "tdd_switch_order", ["tdd_srs_meets_occurrence", "tdd_promote_without_fetch",
                                          "tdd_pivot_skip_switch", "tdd_same_tag_settled",
                                          "tdd_same_tag_back_to_back"])


def test_top_tdd_streams(request):
    run_tdd(request, "tdd_streams", ["tdd_lead_one_slot", "tdd_three_lookups",
                                     "tdd_first_slot_zero", "tdd_slot_wrap",
                                     "tdd_boundary_both_streams", "tdd_srs_meets_boundary"])


def test_top_tdd_drops_and_resets(request):
    run_tdd(request, "tdd_drops_resets", ["tdd_srs_dropped", "tdd_soft_reset_mid_refresh",
                                          "tdd_rst_n_mid_refresh", "tdd_window_after_swap",
                                          "tdd_soft_reset_mid_copy", "tdd_rst_n_mid_copy"])


def test_top_tdd_random(request):
    run_tdd(request, "tdd_random", ["tdd_random_a", "tdd_random_c"])


@pytest.mark.release
@pytest.mark.slow
def test_top_tdd_full_carrier(request):
    run_tdd(request, "tdd_full", ["tdd_frame_273", "tdd_srs_symbol_273"])


@pytest.mark.slow
def test_top_tdd_commit_sweep(request):
    run_tdd(request, "tdd_commit_sweep", ["tdd_commit_meets_promotion"])


# CFG_REDUCED

@pytest.mark.build("CFG_REDUCED")
def test_top_tdd_frame_reduced(request):
    run_tdd(request, "tdd_frame_reduced", ["tdd_frame", "tdd_gap_switch"])


@pytest.mark.build("CFG_REDUCED")
def test_top_tdd_switch_reduced(request):
    run_tdd(request, "tdd_switch_reduced", ["tdd_close_srs_cancel", "tdd_close_srs_cancel_loaded",
                                            "tdd_close_srs_promote", "tdd_close_srs_promote_loaded",
                                            "tdd_switch_in_slot_4", "tdd_commit_meets_promotion"])


@pytest.mark.build("CFG_REDUCED")
def test_top_tdd_switch_order_reduced(request):
    run_tdd(request, "tdd_switch_order_reduced", ["tdd_srs_meets_occurrence",
                                                  "tdd_promote_without_fetch",
                                                  "tdd_pivot_skip_switch", "tdd_same_tag_settled",
                                                  "tdd_same_tag_back_to_back"])


@pytest.mark.build("CFG_REDUCED")
def test_top_tdd_streams_reduced(request):
    run_tdd(request, "tdd_streams_reduced", ["tdd_first_slot_zero", "tdd_slot_wrap",
                                             "tdd_boundary_both_streams", "tdd_srs_meets_boundary",
                                             "tdd_lead_one_slot",
                                             "tdd_soft_reset_mid_refresh", "tdd_rst_n_mid_refresh",
                                             "tdd_window_after_swap", "tdd_soft_reset_mid_copy",
                                             "tdd_rst_n_mid_copy"])


@pytest.mark.build("CFG_REDUCED")
def test_top_tdd_random_reduced(request):
    run_tdd(request, "tdd_random_reduced", ["tdd_random_a", "tdd_random_b", "tdd_random_c"])


@pytest.mark.build("CFG_REDUCED")
def test_top_tdd_rules_reduced(request):
    run_tdd(request, "tdd_rules_reduced", ["tdd_repeat_group_switch", "tdd_switch_write_pending",
                                           "tdd_switch_write_meets_first_beat"])
