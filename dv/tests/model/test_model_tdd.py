import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

from olm_model import channels, structs  # noqa: E402
from olm_model.structs import NUM_LAYER, SC_PER_GROUP  # noqa: E402
from olm_model.top import (COUNTERS, DL_COUNTERS, DL_LATENCY, DL_MIN_JOB,  # noqa: E402
                           DL_OCC_SPACING, SOFT_RST_CYCLES, SYM_TIME_MOD, TopModel, alloc_words,
                           at_or_after, newer, replay, symbol_time)
from tb.streams import ce_words  # noqa: E402

LAYERS = min(2, NUM_LAYER)


def user_ul(slot, symbol, subc, half):
    return structs.ul_ant_user_t.pack(slot=slot, symbol=symbol, subc=subc, half=half)


def user_dl(slot, symbol, subc):
    return structs.dl_layer_user_t.pack(slot=slot, symbol=symbol, subc=subc)


def user_ce(slot, symbol, group, direction):
    return structs.ce_user_t.pack(group=group, symbol=symbol, slot=slot, dir=direction)


class Run:
    """Events for the model in cycle order, as the testbench records them."""

    def __init__(self, n_prb=8, dl_layers=LAYERS, ul_layers=0, srs=(0, 3, 12, 13), dmrs=(2,),
                 merge_states=True):
        self.model = TopModel(merge_states=merge_states)
        self.cycle = 10
        self.n_prb = n_prb
        self.write("CTRL", n_prb << 16 | 1)
        self.program(dl_layers, ul_layers, srs, dmrs)

    def write(self, name, value, index=0):
        self.cycle += 3
        self.model.apb_write(self.cycle, self.model.map.address(name, index), value)

    def program(self, dl_layers=LAYERS, ul_layers=0, srs=(0, 3, 12, 13), dmrs=(2,), arm=True):
        groups = -(-self.n_prb // 4)
        srs_mask = sum(1 << s for s in srs)
        dmrs_mask = sum(1 << s for s in dmrs)
        for group in range(groups):
            words = alloc_words(ul_layers=ul_layers, dl_layers=dl_layers, ul_nvar=0x2800,
                                dl_reg=0x2800, dmrs_mask=dmrs_mask, srs_mask=srs_mask)
            for word, value in enumerate(words):
                self.write("ALLOC_ENTRY", value, (group, word))
        if arm:
            self.write("ALLOC_CTRL", 1)

    def dl(self, slot, symbol, subcarriers, at=None, spacing=2):
        cycle = self.cycle + 1 if at is None else at
        last_subc = 12 * self.n_prb - 1
        for subc in subcarriers:
            self.model.dl_beat(cycle, user_dl(slot, symbol, subc), 0x5A5A, subc == last_subc)
            cycle += spacing
        self.cycle = cycle
        return cycle

    def ul(self, slot, symbol, subcarriers, at=None):
        cycle = self.cycle + 1 if at is None else at
        for subc in subcarriers:
            for half in (0, 1):
                self.model.ul_beat(cycle, user_ul(slot, symbol, subc, half), 0, False)
                cycle += 1
        self.cycle = cycle
        return cycle

    def ce(self, slot, symbol, group, direction=1, layers=LAYERS, at=None, kind="rayleigh",
           seed=None):
        chan = channels.make_group(kind, layers, seed if seed is not None else 11 + group)
        cycle = self.cycle + 1 if at is None else at
        words = ce_words(chan.h_re, chan.h_im)
        for index, word in enumerate(words):
            self.model.ce_beat(cycle + index, user_ce(slot, symbol, group, direction), word,
                               index == len(words) - 1)
        self.cycle = cycle + len(words)
        return self.cycle - 1

    def occurrences(self, slot, symbol):
        return [occ for occ in self.model.dl_occurrences if (occ.slot, occ.symbol) == (slot, symbol)]

    def occurrence(self, slot, symbol, group=0):
        return next(occ for occ in self.occurrences(slot, symbol) if occ.group == group)


def later(run, cycles=2100):
    run.cycle += cycles


# time base

def test_newer_slot_rule():
    assert newer(1, 0) and newer(0, 65535) and newer(32767, 0)
    assert not newer(32768, 0) and not newer(0, 0) and not newer(65535, 0)


def test_symbol_time_half_range():
    assert SYM_TIME_MOD == 917504
    assert symbol_time(65535, 13) == SYM_TIME_MOD - 1
    assert symbol_time(0, 0) == 0
    assert at_or_after(symbol_time(0, 1), symbol_time(65535, 13))
    assert at_or_after(5, 5)
    assert at_or_after(458751, 0) and not at_or_after(458752, 0)


# slot boundaries

def test_downlink_beat_causes_boundary_after_rst_n():
    run = Run()
    run.dl(700, 0, range(4))
    assert run.model.boundaries[0][1:] == (700, "swap", "dl")
    assert run.model.alloc.active.slot == 700
    assert run.model.register("SWAP_CNT") == 1 and run.model.register("STATUS") >> 12 & 1


def test_older_and_same_slot_cause_no_boundary():
    run = Run()
    run.dl(700, 0, range(2))
    run.ul(699, 13, range(2))
    run.dl(700, 1, range(2))
    run.ul(700, 2, range(2))
    assert len(run.model.boundaries) == 1
    run.ul(701, 0, range(2))
    assert [b[1] for b in run.model.boundaries] == [700, 701]
    assert run.model.register("CARRY_CNT") == 1


def test_boundary_at_slot_number_wrap():
    run = Run()
    run.dl(65535, 13, range(2))
    run.dl(0, 0, range(2))
    assert [b[1] for b in run.model.boundaries] == [65535, 0]
    # half the range ahead is not newer
    run.dl(32768, 0, range(2))
    assert len(run.model.boundaries) == 2


def test_both_streams_in_one_cycle_give_one_boundary_to_the_newer_slot():
    run = Run()
    run.dl(800, 0, [0])
    cycle = run.cycle + 5
    run.model.data_cycle(cycle, ul=(user_ul(802, 0, 0, 0), 0, False), dl=(user_dl(801, 1, 1), 0, False))
    assert [b[1:] for b in run.model.boundaries] == [(800, "swap", "dl"), (802, "carry", "ul+dl")]
    # the downlink beat is then a beat of an older slot and finds the table of slot 801 absent
    assert run.model.dl_occurrences[-1].layers == 0
    cycle += 5
    run.model.data_cycle(cycle, ul=(user_ul(803, 0, 0, 0), 0, False), dl=(user_dl(803, 0, 0), 0, False))
    assert run.model.boundaries[-1][1:] == (803, "carry", "ul+dl")
    assert run.model.register("SWAP_CNT") == 1 and run.model.register("CARRY_CNT") == 2


def test_unaccepted_beats_cause_no_boundary():
    run = Run()
    cycle = run.cycle + 1
    run.model.dl_beat(cycle, user_dl(900, 0, 0), 0, False)
    # one cycle after an accepted beat, the downlink beat is an overflow
    run.model.dl_beat(cycle + 1, user_dl(901, 0, 1), 0, False)
    # out of range
    run.model.ul_beat(cycle + 3, user_ul(902, 0, 12 * run.n_prb, 0), 0, False)
    assert [b[1] for b in run.model.boundaries] == [900]
    run.write("CTRL", run.n_prb << 16)
    run.dl(903, 0, [0])
    assert [b[1] for b in run.model.boundaries] == [900]


def test_three_slot_tables_and_late_ce():
    run = Run(ul_layers=LAYERS, dl_layers=LAYERS, srs=(13,), dmrs=(12,))
    run.ul(10, 0, [0])
    run.ul(11, 0, [0])
    run.ul(12, 0, [0])
    # slot 10 is two slots behind the newest and still has its table
    run.ce(10, 13, 0, direction=1)
    run.ce(10, 12, 1, direction=0)
    assert [g["cause"] for g in run.model.ce_groups] == [None, None]
    run.ul(13, 0, [0])
    run.ce(10, 13, 0, direction=1)
    assert run.model.ce_groups[-1]["cause"] == "LATE"
    # newer than the active table
    run.ce(14, 13, 0, direction=1)
    assert run.model.ce_groups[-1]["cause"] == "LATE"


def test_uplink_previous_table_and_downlink_layers_from_any_slot_table():
    run = Run(ul_layers=LAYERS, dl_layers=LAYERS, srs=(13,), dmrs=(12,))
    run.dl(20, 0, [0])
    run.program(ul_layers=1, dl_layers=1, srs=(13,), dmrs=(12,))
    run.dl(21, 0, [0])
    run.dl(22, 0, [0])
    # uplink of slot 21 needs slot 20 for its version before the DMRS
    assert run.model.required_version(21, 3, 0).slot == 20
    assert run.model.required_version(21, 13, 0).key() == (21, 0)
    run.dl(23, 0, [0])
    assert run.model.required_version(21, 3, 0) is None
    # a downlink beat of slot 21 still finds its layer count in the third table
    run.dl(21, 5, [0])
    assert run.model.dl_occurrences[-1].layers == 1
    run.dl(20, 5, [0])
    assert run.model.dl_occurrences[-1].layers == 0


def test_rst_n_clears_tables_and_soft_reset_keeps_them():
    run = Run()
    run.dl(40, 0, [0])
    run.write("CTRL", run.n_prb << 16 | 3)
    run.cycle += SOFT_RST_CYCLES + 2
    run.dl(40, 1, [0])
    assert len(run.model.boundaries) == 1
    run.model.rst(run.cycle + 1, 0)
    run.model.rst(run.cycle + 5, 1)
    run.cycle += 10
    assert not any(table.valid for table in run.model.alloc.tables)
    assert run.model.register("SWAP_CNT") == 0


# downlink versions

def prepared(switch=None, n_prb=8):
    run = Run(n_prb=n_prb)
    if switch is not None:
        run.write("DL_SWITCH", switch)
    run.dl(100, 0, [0])
    return run


def test_dl_switch_register_rule():
    run = Run()
    assert run.model.register("DL_SWITCH") == 4
    for value, wanted in ((0, 4), (1, 1), (14, 14), (15, 14), (0x1F7, 7), (0, 7)):
        run.write("DL_SWITCH", value)
        assert run.model.register("DL_SWITCH") == wanted, value
    assert run.model.register("VERSION") == 0x00010100


def test_srs_version_activates_dl_switch_symbols_later():
    run = prepared()
    run.ce(100, 0, 0)
    later(run)
    for symbol in range(1, 6):
        run.dl(100, symbol, range(SC_PER_GROUP))
        later(run, 200)
    outcomes = [run.occurrence(100, symbol).outcome for symbol in range(1, 6)]
    assert outcomes == ["missing", "missing", "missing", "weights", "weights"]
    occ = run.occurrence(100, 4)
    assert occ.promoted and occ.candidates[0].ver == 100 << 4 | 0
    assert run.model.register("DL_PROMOTE_CNT") == 1
    assert run.model.register("DL_CANCEL_CNT") == 0


@pytest.mark.parametrize("switch", [1, 14])
def test_dl_switch_value_sets_activation(switch):
    run = prepared(switch)
    run.ce(100, 0, 0)
    later(run)
    for slot, symbol in ((100, switch - 1), (100 + (switch // 14), switch % 14)):
        run.dl(slot, symbol, range(SC_PER_GROUP))
        later(run, 200)
    assert run.occurrence(100, switch - 1).outcome == "missing"
    assert run.occurrence(100 + switch // 14, switch % 14).outcome == "weights"


def test_old_version_stays_until_activation_and_switch_is_symbol_exact():
    run = prepared()
    run.ce(100, 0, 0)
    later(run)
    run.dl(100, 4, range(SC_PER_GROUP))
    run.ce(100, 3, 0, seed=99)
    later(run)
    for symbol in (5, 6):
        run.dl(100, symbol, range(SC_PER_GROUP))
        later(run, 100)
    # group 0 twice in symbol 7, around a beat of group 1
    run.dl(100, 7, range(0, 10))
    run.dl(100, 7, [SC_PER_GROUP], at=run.cycle + 30)
    run.dl(100, 7, range(10, 20), at=run.cycle + 30)
    tags = {symbol: [occ.candidates[0].tag for occ in run.occurrences(100, symbol) if occ.group == 0]
            for symbol in (4, 5, 6, 7)}
    assert tags == {4: [(100, 0)], 5: [(100, 0)], 6: [(100, 0)], 7: [(100, 3), (100, 3)]}
    assert run.model.register("DL_PROMOTE_CNT") == 2


def test_srs_counted_between_two_occurrences_of_a_group_in_one_symbol():
    run = prepared(switch=1)
    run.ce(100, 0, 0)
    run.ce(100, 0, 1)
    later(run)
    run.dl(100, 4, range(0, 10))
    run.dl(100, 4, range(SC_PER_GROUP, SC_PER_GROUP + 10), at=run.cycle + 30)
    # B (symbol 3) activates at symbol 4 and C (symbol 12) at 13
    run.ce(100, 3, 0, seed=99)
    run.ce(100, 12, 1, seed=98)
    later(run)
    # jump back to group 0, then group 1 again
    run.dl(100, 4, range(0, 10))
    run.dl(100, 4, range(SC_PER_GROUP, SC_PER_GROUP + 10), at=run.cycle + 30)
    occurrences = run.occurrences(100, 4)
    assert [(occ.group, occ.promoted) for occ in occurrences] == [
        (0, True), (1, True), (0, True), (1, False)]
    tags = [(occ.group, occ.candidates[0].tag) for occ in occurrences]
    assert tags == [(0, (100, 0)), (1, (100, 0)), (0, (100, 3)), (1, (100, 0))]
    assert [occ.outcome for occ in occurrences] == ["weights"] * 4
    assert run.model.register("DL_PROMOTE_CNT") == 3
    assert run.model.register("DL_CANCEL_CNT") == 0


def test_dl_switch_write_applies_to_pending_versions():
    run = prepared()
    # A (symbol 0) would activate at symbol 4 under the value at its count
    run.ce(100, 0, 0)
    later(run)
    run.write("DL_SWITCH", 1)
    run.dl(100, 1, range(SC_PER_GROUP))
    occ = run.occurrence(100, 1)
    assert occ.promoted and occ.candidates[0].tag == (100, 0)

    # B (symbol 3) counted at DL_SWITCH 1 moves to symbol 8 with the write of 5
    run.ce(100, 3, 0, seed=99)
    later(run)
    run.write("DL_SWITCH", 5)
    for symbol in range(4, 9):
        run.dl(100, symbol, range(SC_PER_GROUP))
        later(run, 100)
    tags = [run.occurrence(100, symbol).candidates[0].tag for symbol in range(4, 9)]
    assert tags == [(100, 0)] * 4 + [(100, 3)]
    assert run.model.register("DL_PROMOTE_CNT") == 2


@pytest.mark.parametrize("offset, promoted", [(-3, True), (0, True), (1, None), (7, None),
                                              (8, False)])
def test_dl_switch_write_close_to_a_first_beat(offset, promoted):
    run = prepared()
    run.ce(100, 0, 0)
    later(run)
    first = run.cycle + 20
    address = run.model.map.address("DL_SWITCH")
    run.model.plan_switch_writes([(first + offset, 1, 0xF)])
    if offset < 0:
        run.model.apb_write(first + offset, address, 1)
    run.dl(100, 2, [0], at=first)
    if offset >= 0:
        run.model.apb_write(first + offset, address, 1)
    occ = run.occurrence(100, 2)
    low, high = run.model.register_range("DL_PROMOTE_CNT")
    if promoted is None:
        assert occ.outcome == "either" and (low, high) == (0, 1)
    else:
        assert occ.outcome == ("weights" if promoted else "missing")
        assert (low, high) == (int(promoted), int(promoted))
    # every branch promotes at the next symbol with the new value
    run.dl(100, 3, [0], at=first + 200)
    assert run.occurrence(100, 3).outcome == "weights"
    assert run.model.register("DL_PROMOTE_CNT") in (None, 1)


def test_newer_srs_cancels_pending_version():
    run = prepared()
    run.ce(100, 12, 0)
    run.ce(100, 13, 0, seed=98)
    later(run)
    run.dl(101, 2, range(SC_PER_GROUP))
    later(run, 200)
    run.dl(101, 3, range(SC_PER_GROUP))
    assert run.occurrence(101, 2).outcome == "missing"
    assert run.occurrence(101, 2).reason == "no current version"
    assert run.occurrence(101, 3).candidates[0].tag == (100, 13)
    assert run.model.register("DL_CANCEL_CNT") == 1
    assert run.model.register("DL_PROMOTE_CNT") == 1


def test_promotion_after_a_gap_of_slots_and_across_the_wrap():
    run = Run()
    run.dl(65534, 0, [0])
    run.ce(65534, 12, 0)
    later(run)
    # the activation (slot 65535 symbol 2) passes during a gap of two slots
    run.dl(0, 6, range(SC_PER_GROUP))
    occ = run.occurrence(0, 6)
    assert occ.promoted and occ.outcome == "weights" and occ.candidates[0].tag == (65534, 12)


def test_pending_version_not_yet_due_far_ahead_is_kept():
    run = prepared()
    run.ce(100, 0, 0)
    later(run)
    # symbol time half a range or more away counts as before the activation
    run.dl(100 + 32769, 0, range(SC_PER_GROUP))
    assert run.model.dl_occurrences[-1].outcome in ("zero", "missing")
    assert not run.model.dl_occurrences[-1].promoted


def test_promotion_at_zero_layer_and_spacing_missing_occurrences():
    run = prepared()
    run.ce(100, 0, 0)
    later(run)
    run.program(dl_layers=0)
    run.dl(101, 0, range(SC_PER_GROUP))
    occ = run.occurrence(101, 0)
    assert occ.outcome == "zero" and occ.promoted
    assert run.model.register("DL_PROMOTE_CNT") == 1


def test_srs_counted_in_the_cycle_of_a_first_beat_counts_first():
    run = prepared(switch=1)
    run.ce(100, 0, 0)
    later(run)
    run.dl(100, 1, range(SC_PER_GROUP))
    assert run.occurrence(100, 1).outcome == "weights"
    later(run, 100)
    last = run.ce(100, 3, 0, seed=97)
    # an occurrence whose first beat comes in the cycle of the last CE beat promotes it
    run.model.dl_beat(last, user_dl(100, 4, 0), 0, False)
    occ = run.occurrence(100, 4)
    assert occ.promoted and occ.outcome == "either" and occ.candidates[0].tag == (100, 3)


def test_loaded_rule_at_weight_latency():
    for gap, outcome in ((1999, "either"), (2000, "weights"), (0, "either")):
        run = prepared(switch=1)
        later(run, 100)
        last = run.ce(100, 0, 0)
        run.model.dl_beat(last + gap, user_dl(100, 1, 0), 0, False)
        occ = run.occurrence(100, 1)
        assert occ.outcome == outcome, gap
        assert occ.allow_missing == (outcome == "either")


def test_discarded_version_is_missing_until_a_later_one():
    run = prepared(switch=1)
    run.write("PIVOT", 0x80FFFFFF)
    run.ce(100, 0, 0, kind="rank_deficient", layers=LAYERS, seed=833)
    assert not run.model.dl_jobs[-1].published
    later(run)
    run.dl(100, 1, range(SC_PER_GROUP))
    occ = run.occurrence(100, 1)
    assert occ.outcome == "missing" and occ.reason == "the version's weights were discarded"
    run.write("PIVOT", 0)
    run.ce(100, 3, 0)
    later(run)
    run.dl(100, 4, range(SC_PER_GROUP))
    assert run.occurrence(100, 4).outcome == "weights"


def test_dropped_ce_group_is_not_counted():
    run = prepared(switch=1)
    run.ce(100, 0, 0)
    later(run)
    # symbol 5 is not an SRS symbol, so the group is dropped and version (100, 0) stays
    run.ce(100, 5, 0)
    later(run)
    run.dl(100, 6, range(SC_PER_GROUP))
    assert run.model.ce_groups[-1]["cause"] == "SYMBOL"
    assert run.occurrence(100, 6).candidates[0].tag == (100, 0)


def test_spacing_rule():
    run = Run(n_prb=8)
    run.dl(100, 0, [0])
    for group in range(2):
        run.ce(100, 0, group)
    later(run)
    start = run.cycle
    # a jump from group 0 into group 1 after 10 beats, one beat every two cycles
    run.dl(100, 5, list(range(10)) + list(range(SC_PER_GROUP, SC_PER_GROUP + 20)), at=start)
    first, second = run.occurrence(100, 5, 0), run.occurrence(100, 5, 1)
    assert first.fetch and first.outcome == "weights"
    assert not second.fetch and second.outcome == "missing" and 20 < DL_OCC_SPACING
    # at 12 subcarriers the next group is 24 cycles later and fetches
    run.dl(100, 6, list(range(SC_PER_GROUP - 12, SC_PER_GROUP + 2)), at=run.cycle + 100)
    assert run.occurrence(100, 6, 1).fetch


def test_zero_layer_occurrence_does_not_fetch():
    run = Run(n_prb=8)
    run.dl(100, 0, [0])
    run.ce(100, 0, 1)
    later(run)
    run.program(dl_layers=0)
    run.dl(101, 0, [0])
    run.program(dl_layers=LAYERS)
    run.dl(102, 0, [SC_PER_GROUP - 1], at=run.cycle + 100)
    run.dl(102, 0, [SC_PER_GROUP], at=run.cycle + 2)
    assert run.occurrence(102, 0, 0).fetch
    assert not run.occurrence(102, 0, 1).fetch


def test_soft_reset_clears_versions():
    run = prepared(switch=1)
    run.ce(100, 0, 0)
    later(run)
    run.dl(100, 1, range(SC_PER_GROUP))
    run.write("CTRL", run.n_prb << 16 | 3)
    run.cycle += SOFT_RST_CYCLES + 2
    run.dl(100, 2, range(SC_PER_GROUP))
    assert run.occurrence(100, 1).outcome == "weights"
    assert run.occurrence(100, 2).outcome == "missing"
    assert run.model.register("DL_PROMOTE_CNT") == 1


def test_switch_counters_clear_and_rst_n():
    run = prepared(switch=1)
    run.ce(100, 0, 0)
    run.ce(100, 0, 0)
    run.dl(100, 2, [0], at=run.cycle + 10)
    assert run.model.register("DL_CANCEL_CNT") == 1 and run.model.register("DL_PROMOTE_CNT") == 1
    run.write("DL_CANCEL_CNT", 0)
    assert run.model.register("DL_CANCEL_CNT") == 0
    run.model.rst(run.cycle + 1, 0)
    assert run.model.register("DL_PROMOTE_CNT") == 0 and run.model.register("DL_SWITCH") == 4


def test_latency_and_ver_layout():
    assert DL_LATENCY == 44 + -(-(NUM_LAYER - 1).bit_length() // 2)
    assert DL_LATENCY == {16: 46, 2: 45}[NUM_LAYER]
    word = structs.dl_ant_user_t.pack(ver={"slot": 0xABCD, "symbol": 9}, flags=0, half=1, subc=5,
                                      symbol=3, slot=7)
    assert (word >> 41) & 0xF == 9 and (word >> 45) & 0xFFFF == 0xABCD
    assert structs.dl_ant_user_t.width == 61


def test_replay_groups_beats_of_one_cycle():
    model = replay(TopModel(), [
        (5, 5, "apb", (0x010, 8 << 16 | 1, 0xF)),
        (20, 3, "ul", (user_ul(50, 0, 0, 0), 0, False)),
        (20, 4, "dl", (user_dl(51, 0, 0), 0, False)),
    ])
    assert [b[1:] for b in model.boundaries] == [(51, "carry", "ul+dl")]


def test_header_agrees_with_the_register_map():
    header = TopModel().map.header
    assert header.get("VERSION_RESET") == 0x00010100
    assert header.get("DL_SWITCH") == 0x024 and header.get("DL_SWITCH_RESET") == 4
    assert header.get("DL_PROMOTE_CNT") == 0x194 and header.get("DL_CANCEL_CNT") == 0x198


def test_earlier_job_of_the_same_srs_may_be_used_while_open():
    run = prepared(switch=1)
    later(run, 100)
    first = run.ce(100, 0, 0, seed=5)
    run.cycle = first + 500
    second = run.ce(100, 0, 0, seed=6)
    run.model.dl_beat(second + 100, user_dl(100, 1, 0), 0, False)
    occ = run.occurrence(100, 1)
    assert occ.outcome == "either"
    assert [job.cycle_last for job in occ.candidates] == [second, first]
    assert run.model.register("DL_CANCEL_CNT") == 1
    run.model.dl_beat(second + 2100, user_dl(100, 2, 0), 0, False)
    occ = run.occurrence(100, 2)
    assert occ.outcome == "weights" and occ.candidates[0].cycle_last == second


def test_held_uplink_publication_leaves_the_downlink_commit_in_time():
    run = Run(ul_layers=LAYERS, dl_layers=LAYERS, srs=(3,), dmrs=(1, 2))
    run.write("HOLD_TIMEOUT", 0xFFFFFF)
    run.write("DL_SWITCH", 1)
    run.ul(100, 0, [0])
    run.ce(100, 1, 0, direction=0)
    later(run, 3000)
    # the second DMRS of group 0 is held until the antenna stream reaches it, which it never does
    run.ce(100, 2, 0, direction=0)
    last = run.ce(100, 3, 0, direction=1)
    run.model.dl_beat(last + 1900, user_dl(100, 4, 0), 0, False)
    run.model.dl_beat(last + 2100, user_dl(100, 5, 0), 0, False)
    assert run.model.jobs[-1].release is None
    assert run.occurrence(100, 4).outcome == "either"
    assert run.occurrence(100, 5).outcome == "weights"
    assert run.model.dl_jobs[-1].publish_high == last + 2000


def test_uplink_version_replaced_by_an_older_dmrs_published_later():
    run = Run(ul_layers=LAYERS, dl_layers=0, srs=(), dmrs=(10, 11))
    groups = [0, SC_PER_GROUP]
    run.ul(200, 0, groups)
    # the CE of DMRS 11 comes before that of DMRS 10, so (200, 0) is published after (200, 1),
    # and the loaded rule leaves symbol 12 open however long after that publication it comes
    run.ce(200, 11, 0, direction=0)
    run.ce(200, 10, 0, direction=0)
    run.ul(200, 12, groups, at=run.cycle + 3000)
    occ = next(o for o in run.model.occurrences if (o.slot, o.symbol, o.group) == (200, 12, 0))
    assert occ.version.key() == (200, 1)
    assert occ.outcome == "either" and occ.job.version.key() == (200, 1)


def test_released_holds_publish_one_after_another():
    run = Run(ul_layers=LAYERS, dl_layers=0, srs=(), dmrs=(10, 11))
    groups = [0, SC_PER_GROUP]
    run.ul(299, 0, groups)
    run.ce(299, 10, 0, direction=0)
    run.ce(299, 11, 0, direction=0)
    run.ul(299, 12, groups, at=run.cycle + 3000)
    run.ul(300, 0, groups, at=run.cycle + 3000)
    run.ce(300, 10, 0, direction=0)
    run.ce(300, 11, 0, direction=0)
    release = run.cycle + 3000
    run.ul(300, 12, groups, at=release)
    jobs = run.model.jobs[-2:]
    run.model._hold_chain()
    assert jobs[0].release == jobs[1].release == release
    assert jobs[0].publish_by >= release + 64
    assert jobs[1].publish_by >= jobs[0].publish_by + 64


def test_same_tag_commit_before_the_count_does_not_load_the_new_version():
    run = prepared(switch=1)
    later(run, 100)
    first = run.ce(100, 0, 0, seed=5)
    # the first job has committed for certain before the second count
    run.cycle = first + 2500
    second = run.ce(100, 0, 0, seed=6)
    run.model.dl_beat(second + 100, user_dl(100, 1, 0), 0, False)
    occ = run.occurrence(100, 1)
    assert occ.outcome == "either"
    assert [job.cycle_last for job in occ.candidates] == [second]


# version states under possible NO_SLOT drops

# CE groups this far apart leave fewer than eight downlink groups certain to hold an H slot
# and eight that may still hold one, so every group after the eighth may be dropped
SRS_GAP = DL_MIN_JOB // 4


def srs_traffic(run, count, step, every=3, pause_at=None):
    """SRS groups of groups 0 and 1, SRS_GAP cycles apart, with an occurrence of both groups
    after every few of them; step is called after every CE group and every occurrence.

    A pause before group pause_at lets every H slot free, and pauses before the next two
    occurrences let them find their versions loaded.
    """
    srs = (0, 3, 12, 13)
    position = 0
    for index in range(count):
        if pause_at is not None and index == pause_at:
            later(run, 2500)
        slot, symbol = 100 + position // 13, 1 + position % 13
        group = 1 if index % 5 == 4 else 0
        run.ce(slot, srs[index % len(srs)], group, seed=index, at=run.cycle + SRS_GAP)
        step(run)
        if index % every == every - 1:
            if pause_at is not None and pause_at <= index < pause_at + 2 * every:
                later(run, 2500)
            run.dl(slot, symbol, [0, SC_PER_GROUP], at=run.cycle + 1, spacing=DL_OCC_SPACING + 6)
            position += 1
            step(run)


def version_snapshot(model):
    """Everything the model allows, with jobs named by their position in dl_jobs."""
    jobs = {id(job): index for index, job in enumerate(model.dl_jobs)}

    def job(version):
        return None if version is None else jobs[id(version.job)]

    states = {group: [(job(current), job(pending))
                      for current, pending in model.dl_version_states(group)]
              for group in (0, 1)}
    occurrences = [(occ.slot, occ.symbol, occ.group, occ.first_cycle, occ.outcome, occ.reason,
                    occ.allow_missing, occ.fetch, occ.promoted,
                    [jobs[id(candidate)] for candidate in occ.candidates],
                    [job(version) for version in occ.required])
                   for occ in model.dl_occurrences]
    registers = {name: model.register_range(f"{name}_CNT") for name in COUNTERS + DL_COUNTERS}
    drops = [(group["cycle_last"], group["cause"], group["slot_uncertain"])
             for group in model.ce_groups]
    return states, occurrences, registers, list(model.switch_events), drops


def test_merged_version_states_allow_the_same_outcomes_as_every_branch():
    snapshots = {}
    for merge in (True, False):
        run = Run(merge_states=merge)
        run.dl(100, 0, [0])
        snapshots[merge] = []
        srs_traffic(run, 30, lambda run: snapshots[merge].append(version_snapshot(run.model)),
                    pause_at=20)
    merged, unmerged = snapshots[True], snapshots[False]
    assert len(merged) == len(unmerged)
    for index, (kept, every) in enumerate(zip(merged, unmerged)):
        for group in (0, 1):
            assert len(set(kept[0][group])) == len(kept[0][group]), index
            assert set(kept[0][group]) == set(every[0][group]), (index, group)
        assert kept[1:] == every[1:], index

    # the case holds every outcome, possible drops and branches that the merge joins
    drops = merged[-1][4]
    assert sum(uncertain for _, _, uncertain in drops) >= 10
    outcomes = {occ[4] for occ in merged[-1][1]}
    assert {"weights", "either", "missing"} <= outcomes
    assert max(len(states) for snapshot in unmerged for states in snapshot[0].values()) >= 256
    assert max(len(states) for snapshot in merged for states in snapshot[0].values()) <= 32
    assert merged[-1][2]["DL_CANCEL"][0] < merged[-1][2]["DL_CANCEL"][1]
    assert merged[-1][2]["DL_PROMOTE"][0] < merged[-1][2]["DL_PROMOTE"][1]


def test_version_states_stay_few_over_a_long_run_of_possible_drops():
    run = prepared()
    largest = {0: 0, 1: 0}

    def step(run):
        for group in largest:
            states = run.model.dl_version_states(group)
            assert len(set(states)) == len(states)
            largest[group] = max(largest[group], len(states))

    srs_traffic(run, 120, step)
    uncertain = [sum(job.uncertain for job in run.model.dl_jobs if job.group == group)
                 for group in largest]
    assert uncertain[0] >= 80 and uncertain[1] >= 20
    # unmerged, a group's list has 2 ** uncertain states
    for group, count in zip(largest, uncertain):
        assert largest[group] <= (1 + count) ** 2

    # a burst with no occurrence between its groups adds one state per possible current version
    states = run.model.dl_version_states(0)
    currents = len({id(current) for current, _ in states})
    before = len(states)
    for index in range(10):
        run.ce(run.model.alloc.active.slot, 0, 0, seed=200 + index, at=run.cycle + SRS_GAP)
        assert run.model.ce_groups[-1]["slot_uncertain"]
        assert len(run.model.dl_version_states(0)) == before + (index + 1) * currents
