from pathlib import Path

from tb.sim import run

HERE = Path(__file__).resolve().parent
FILES = ["common/olm_common.f", "wstore/olm_wstore.f"]
CHECK = [HERE.parents[2] / "formal" / "wstore" / "olm_wstore_hazard_check.sv",
         HERE / "olm_wstore_tb.sv"]


def build(name, groups, slots, tests, reduced=False):
    run(name, "olm_wstore_tb", FILES, "wstore_tests", HERE, extra_sources=CHECK,
        parameters={"NUM_GROUP": groups, "NUM_SLOT": slots, "REDUCED": int(reduced)},
        testcase=tests,
        extra_env={"WS_GROUPS": str(groups), "WS_SLOTS": str(slots),
                   "OLM_CFG": "CFG_REDUCED" if reduced else "CFG_DEFAULT"})


ALL_UL = ["publish_and_prefetch", "commit_meets_prefetch", "reads_beat_writes", "hold_first_beat",
          "hold_history", "hold_moved_past", "hold_stale", "hold_timeout", "hold_timeout_in_turn",
          "reset_mid_commit", "random_traffic"]


def test_wstore_ul():
    build("wstore_ul", 69, 75, ALL_UL)


def test_wstore_small():
    build("wstore_small", 6, 7, ["free_list_pressure", "random_traffic"])


def test_wstore_reduced():
    build("wstore_reduced", 69, 75, ALL_UL, reduced=True)


DL_FILES = [HERE / "olm_wstore_dl_tb.sv"]
ALL_DL_BANK = ["promote_at_activation", "cancel_before_activation", "cancel_after_activation",
               "acc_and_occ_same_cycle", "promote_meets_commit", "commit_routes",
               "symbol_time_wrap", "symbol_time_zero", "long_gap", "fetch_holds_replaced",
               "peak_slots", "reset_mid_commit", "random_traffic"]


def build_dl(name, groups, slots, tests, reduced=False):
    run(name, "olm_wstore_dl_tb", FILES, "wstore_dl_tests", HERE, extra_sources=DL_FILES,
        parameters={"NUM_GROUP": groups, "NUM_SLOT": slots, "REDUCED": int(reduced)},
        testcase=tests,
        extra_env={"WS_GROUPS": str(groups), "WS_SLOTS": str(slots),
                   "OLM_CFG": "CFG_REDUCED" if reduced else "CFG_DEFAULT"})


def test_wstore_dl_bank():
    build_dl("wstore_dl_bank", 69, 144, ALL_DL_BANK)


def test_wstore_dl_bank_small():
    build_dl("wstore_dl_bank_small", 4, 11, ["fetch_holds_replaced", "peak_slots",
                                             "random_traffic"])


def test_wstore_dl_bank_reduced():
    build_dl("wstore_dl_bank_reduced", 69, 144, ALL_DL_BANK, reduced=True)
