import re

import pytest

from top_run import BUILD, HERE, REDUCED_BUILD, REDUCED_TOP
from tb.sim import ROOT, run


def run_tdd(name, tests, cfg="CFG_DEFAULT", seed=1):
    """Runs tests of top_tdd_cocotb on the shared top-level build of one configuration."""
    run_dir = ROOT / "build" / f"top_{name}"
    run_dir.mkdir(parents=True, exist_ok=True)
    measured = run_dir / "measured.json"
    if measured.exists():
        measured.unlink()
    if cfg == "CFG_DEFAULT":
        toplevel, build, sources = "olm_top", BUILD, ()
    else:
        toplevel, build, sources = REDUCED_TOP, REDUCED_BUILD, (HERE / f"{REDUCED_TOP}.sv",)
    exact = r"\.(" + "|".join(re.escape(test) for test in tests) + r")$"
    run(f"top_{name}", toplevel, ["olm_top.f"], ["top_tdd_cocotb"], HERE, seed=seed,
        test_filter=exact, build_name=build, extra_sources=sources,
        extra_env={"OLM_MEASURED": str(measured), "OLM_CFG": cfg})


# CFG_DEFAULT

def test_top_tdd_frame():
    run_tdd("tdd_frame", ["tdd_frame", "tdd_gap_switch"])


def test_top_tdd_switch():
    run_tdd("tdd_switch", ["tdd_switch_in_slot_4", "tdd_switch_in_slot_11",
                           "tdd_close_srs_cancel", "tdd_close_srs_cancel_loaded",
                           "tdd_close_srs_promote", "tdd_close_srs_promote_loaded"])


def test_top_tdd_switch_order():
    run_tdd("tdd_switch_order", ["tdd_srs_meets_occurrence", "tdd_promote_without_fetch",
                                 "tdd_pivot_skip_switch", "tdd_same_tag_settled",
                                 "tdd_same_tag_back_to_back"])


def test_top_tdd_streams():
    run_tdd("tdd_streams", ["tdd_lead_one_slot", "tdd_three_lookups", "tdd_first_slot_zero",
                            "tdd_slot_wrap", "tdd_boundary_both_streams",
                            "tdd_srs_meets_boundary"])


def test_top_tdd_drops_and_resets():
    run_tdd("tdd_drops_resets", ["tdd_srs_dropped", "tdd_soft_reset_mid_refresh",
                                 "tdd_rst_n_mid_refresh", "tdd_window_after_swap",
                                 "tdd_soft_reset_mid_copy", "tdd_rst_n_mid_copy"])


def test_top_tdd_random():
    run_tdd("tdd_random", ["tdd_random_a", "tdd_random_c"])


@pytest.mark.slow
def test_top_tdd_full_carrier():
    run_tdd("tdd_full", ["tdd_frame_273", "tdd_srs_symbol_273"])


@pytest.mark.slow
def test_top_tdd_commit_sweep():
    run_tdd("tdd_commit_sweep", ["tdd_commit_meets_promotion"])


# CFG_REDUCED

def test_top_tdd_frame_reduced():
    run_tdd("tdd_frame_reduced", ["tdd_frame", "tdd_gap_switch"], cfg="CFG_REDUCED")


def test_top_tdd_switch_reduced():
    run_tdd("tdd_switch_reduced", ["tdd_close_srs_cancel", "tdd_close_srs_cancel_loaded",
                                   "tdd_close_srs_promote", "tdd_close_srs_promote_loaded",
                                   "tdd_switch_in_slot_4", "tdd_commit_meets_promotion"],
            cfg="CFG_REDUCED")


def test_top_tdd_switch_order_reduced():
    run_tdd("tdd_switch_order_reduced", ["tdd_srs_meets_occurrence", "tdd_promote_without_fetch",
                                         "tdd_pivot_skip_switch", "tdd_same_tag_settled",
                                         "tdd_same_tag_back_to_back"], cfg="CFG_REDUCED")


def test_top_tdd_streams_reduced():
    run_tdd("tdd_streams_reduced", ["tdd_first_slot_zero", "tdd_slot_wrap",
                                    "tdd_boundary_both_streams", "tdd_srs_meets_boundary",
                                    "tdd_lead_one_slot",
                                    "tdd_soft_reset_mid_refresh", "tdd_rst_n_mid_refresh",
                                    "tdd_window_after_swap", "tdd_soft_reset_mid_copy",
                                    "tdd_rst_n_mid_copy"], cfg="CFG_REDUCED")


def test_top_tdd_random_reduced():
    run_tdd("tdd_random_reduced", ["tdd_random_a", "tdd_random_b", "tdd_random_c"],
            cfg="CFG_REDUCED")
