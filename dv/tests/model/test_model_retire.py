import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

from olm_model import channels, structs  # noqa: E402
from olm_model.top import (CE_CAUSES, DL_MIN_JOB, POST_CYCLES, SOFT_RST_CYCLES,  # noqa: E402
                           STATUS_BITS, TopModel, alloc_words, pivot_info)
from tb.streams import ce_words  # noqa: E402

LAYERS = min(2, structs.NUM_LAYER)
N_PRB = 8
GROUPS = N_PRB // 4
SLOT = 300


class Run:
    """Register writes, CE groups and antenna beats fed to the model in cycle order."""

    def __init__(self, dmrs=(1, 2), srs=(3,), hold_timeout=0xFFFFFF):
        self.model = TopModel()
        self.cycle = 10
        self.write("CTRL", N_PRB << 16 | 1)
        self.write("HOLD_TIMEOUT", hold_timeout)
        for group in range(GROUPS):
            words = alloc_words(ul_layers=LAYERS, dl_layers=LAYERS, ul_nvar=0x2800,
                                dl_reg=0x2800, dmrs_mask=sum(1 << s for s in dmrs),
                                srs_mask=sum(1 << s for s in srs))
            for word, value in enumerate(words):
                self.write("ALLOC_ENTRY", value, (group, word))
        self.write("ALLOC_CTRL", 1)
        self.ul(0)

    def write(self, name, value, index=0, at=None):
        self.cycle = self.cycle + 3 if at is None else at
        self.model.apb_write(self.cycle, self.model.map.address(name, index), value)
        return self.cycle

    def ul(self, symbol, at=None):
        cycle = self.cycle + 1 if at is None else at
        for group in range(GROUPS):
            for half in (0, 1):
                user = structs.ul_ant_user_t.pack(slot=SLOT, symbol=symbol,
                                                  subc=group * structs.SC_PER_GROUP, half=half)
                self.model.ul_beat(cycle, user, 0, False)
                cycle += 1
        self.cycle = cycle

    def ce(self, symbol, direction=0, at=None, beats=None, kinds=None):
        """CE groups of every group back to back; returns the cycle of the last beat."""
        cycle = self.cycle + 1 if at is None else at
        for group in range(GROUPS):
            kind = (kinds or {}).get(group, "rayleigh")
            chan = channels.make_group(kind, LAYERS, 11 + group)
            words = ce_words(chan.h_re, chan.h_im)[:beats]
            user = structs.ce_user_t.pack(group=group, symbol=symbol, slot=SLOT, dir=direction)
            for index, word in enumerate(words):
                self.model.ce_beat(cycle, user, word, index == len(words) - 1)
                cycle += 1
        self.cycle = cycle
        return cycle - 1

    def soft_reset(self, at):
        self.write("CTRL", N_PRB << 16 | 3, at=at)
        self.cycle = at + SOFT_RST_CYCLES + 1

    def range(self, name):
        return self.model.register_range(name)


def test_jobs_retire_once_each_without_a_reset():
    run = Run()
    run.ce(1)
    run.ce(3, direction=1)
    run.ul(2, at=run.cycle + 3000)
    assert run.range("RETIRE_UL_CNT") == (GROUPS, GROUPS)
    assert run.range("RETIRE_DL_CNT") == (GROUPS, GROUPS)
    low, high = run.range("WLAT_MAX")
    assert DL_MIN_JOB < low <= high <= 2100


@pytest.mark.parametrize("direction", [0, 1])
def test_soft_reset_before_the_first_retirement_forgets_the_jobs(direction):
    run = Run()
    last = run.ce(1 + 2 * direction, direction=direction)
    run.soft_reset(last + 1)
    name = ("RETIRE_UL_CNT", "RETIRE_DL_CNT")[direction]
    assert run.range(name) == (0, 0)
    assert run.range(("WLAT_MAX", "WLAT_DL_MAX")[direction]) == (0, 0)

    # jobs after the reset count
    run.ce(1 + 2 * direction, direction=direction)
    run.ul(2, at=run.cycle + 3000)
    assert run.range(name) == (GROUPS, GROUPS)


def test_soft_reset_after_the_retirements_keeps_them():
    run = Run()
    last = run.ce(1)
    run.ul(2, at=last + 2500)
    run.soft_reset(run.cycle + 200)
    assert run.range("RETIRE_UL_CNT") == (GROUPS, GROUPS)


def test_soft_reset_between_the_bounds_leaves_the_count_open():
    run = Run()
    last = run.ce(1)
    run.soft_reset(last + POST_CYCLES + DL_MIN_JOB + 100)
    assert run.range("RETIRE_UL_CNT") == (0, GROUPS)
    assert run.model.register("RETIRE_UL_CNT") is None


def test_clear_before_the_retirements_keeps_them():
    run = Run()
    last = run.ce(1)
    run.write("RETIRE_UL_CNT", 0, at=last + 10)
    run.ul(2, at=last + 3000)
    assert run.range("RETIRE_UL_CNT") == (GROUPS, GROUPS)
    run.write("RETIRE_UL_CNT", 0)
    assert run.range("RETIRE_UL_CNT") == (0, 0)


def test_held_publication_cut_by_a_soft_reset_neither_times_out_nor_retires():
    run = Run(hold_timeout=3000)
    run.ce(1)
    run.ul(1, at=run.cycle + 3000)
    # the reader is in symbol 1, so the commits of DMRS 2 are held
    last = run.ce(2)
    run.soft_reset(last + 400)
    run.ul(3, at=last + 8000)
    assert run.range("RETIRE_UL_CNT") == (GROUPS, GROUPS)
    assert run.range("TIMEOUT_CNT") == (0, 0)
    assert not run.model.register("STATUS") >> STATUS_BITS.index("TIMEOUT") & 1


def test_hold_timeout_before_a_soft_reset_counts_and_the_job_retires():
    run = Run(hold_timeout=500)
    run.ce(1)
    run.ul(1, at=run.cycle + 3000)
    last = run.ce(2)
    # each commit in turn is held for the time-out
    run.soft_reset(last + 2000 + (500 + 64) * GROUPS + 200)
    assert run.range("TIMEOUT_CNT") == (GROUPS, GROUPS)
    assert run.range("RETIRE_UL_CNT") == (2 * GROUPS, 2 * GROUPS)
    assert run.model.register("STATUS") >> STATUS_BITS.index("TIMEOUT") & 1
    run.write("TIMEOUT_CNT", 0)
    assert run.range("TIMEOUT_CNT") == (0, 0)


def test_downlink_job_that_cannot_issue_never_retires():
    run = Run()
    run.write("DL_INFLIGHT", 0)
    run.ce(3, direction=1)
    run.ul(2, at=run.cycle + 3000)
    assert run.range("RETIRE_DL_CNT") == (0, 0)
    run.write("DL_INFLIGHT", 8)
    assert run.range("RETIRE_DL_CNT") == (GROUPS, GROUPS)


@pytest.mark.parametrize("offset, counted", [(1, False), (3, False), (4, True), (6, True)])
def test_ce_drop_reported_four_cycles_after_the_last_beat(offset, counted):
    run = Run()
    # groups one beat short of 2L, and the reset after the last
    last = run.ce(1, beats=2 * LAYERS - 1)
    run.soft_reset(last + offset)
    run.model.finish()
    assert run.model.ce_drop_counts[CE_CAUSES["LENGTH"]] == GROUPS - 1 + counted
    assert run.range("RETIRE_UL_CNT") == (0, 0)


def test_ce_drop_clear_before_the_report_leaves_the_bit_set():
    run = Run()
    last = run.ce(1, beats=2 * LAYERS - 1)
    bit = 1 << STATUS_BITS.index("CE_DROP")
    run.write("STATUS", bit, at=last + POST_CYCLES)
    assert run.model.register("STATUS") & bit
    run.write("STATUS", bit, at=last + POST_CYCLES + 1)
    assert not run.model.register("STATUS") & bit


def test_clear_after_a_soft_reset_removes_the_open_jobs():
    run = Run()
    last = run.ce(1)
    run.soft_reset(last + POST_CYCLES + DL_MIN_JOB + 100)
    assert run.range("RETIRE_UL_CNT") == (0, GROUPS)
    run.write("RETIRE_UL_CNT", 0)
    assert run.range("RETIRE_UL_CNT") == (0, 0)


def test_status_clear_of_pivot_and_timeout_bits():
    run = Run(hold_timeout=500)
    run.ce(1)
    run.ul(1, at=run.cycle + 3000)
    last = run.ce(2)
    bit = 1 << STATUS_BITS.index("TIMEOUT")
    run.write("STATUS", bit, at=last + 2000 + (500 + 64) * GROUPS + 200)
    assert not run.model.register("STATUS") & bit
    assert run.range("TIMEOUT_CNT") == (GROUPS, GROUPS)


# pivot and timeout capture

def test_pivot_info_holds_the_last_flagged_retirement():
    run = Run()
    assert run.model.register_choices("PIVOT_INFO") == {0}
    run.ce(1, kinds={1: "rank_deficient"})
    run.ul(2, at=run.cycle + 3000)
    flagged = [job for job in run.model.jobs if job.result["pivot_flag"]]
    assert [job.group for job in flagged] == [1]
    assert run.model.register("PIVOT_INFO") == pivot_info(1, 0)

    # a flagged downlink job long after it replaces the capture
    run.ce(3, direction=1, kinds={0: "rank_deficient"})
    run.ul(2, at=run.cycle + 3000)
    assert run.model.register("PIVOT_INFO") == pivot_info(0, 1)


def test_pivot_info_open_between_directions_retiring_close_together():
    run = Run()
    run.ce(1, kinds={1: "rank_deficient"})
    run.ce(3, direction=1, kinds={0: "rank_deficient"})
    run.ul(2, at=run.cycle + 3000)
    assert run.model.register_choices("PIVOT_INFO") == {pivot_info(1, 0), pivot_info(0, 1)}
    assert run.model.register("PIVOT_INFO") is None


def test_pivot_info_follows_the_uplink_post_order():
    run = Run()
    run.ce(1, kinds={0: "rank_deficient", 1: "rank_deficient"})
    run.ul(2, at=run.cycle + 3000)
    assert run.model.register_choices("PIVOT_INFO") == {pivot_info(1, 0)}


def test_pivot_info_ignores_jobs_lost_in_a_soft_reset():
    run = Run()
    last = run.ce(1, kinds={1: "rank_deficient"})
    run.soft_reset(last + 1)
    run.ul(2, at=run.cycle + 3000)
    assert run.model.register_choices("PIVOT_INFO") == {0}
    assert run.range("PIVOT_CNT") == (0, 0)


def test_pivot_info_skip_policy_still_captures():
    run = Run()
    run.write("PIVOT", 0x10000 | 1 << 31)
    run.ce(1, kinds={1: "rank_deficient"})
    run.ul(2, at=run.cycle + 3000)
    assert run.model.register("PIVOT_INFO") == pivot_info(1, 0)


def test_timeout_info_holds_the_last_discarded_group():
    run = Run(hold_timeout=500)
    assert run.model.register("TIMEOUT_INFO") == 0
    run.ce(1)
    run.ul(1, at=run.cycle + 3000)
    last = run.ce(2)
    run.soft_reset(last + 2000 + (500 + 64) * GROUPS + 200)
    assert run.range("TIMEOUT_CNT") == (GROUPS, GROUPS)
    assert run.model.register_choices("TIMEOUT_INFO") == {GROUPS - 1}
    # kept through the soft reset, cleared by rst_n
    run.model.rst(run.cycle + 1, 0)
    assert run.model.register("TIMEOUT_INFO") == 0


def test_timeout_info_untouched_by_a_held_publication_cut_by_a_soft_reset():
    run = Run(hold_timeout=3000)
    run.ce(1)
    run.ul(1, at=run.cycle + 3000)
    last = run.ce(2)
    run.soft_reset(last + 400)
    run.ul(3, at=last + 8000)
    assert run.model.register("TIMEOUT_INFO") == 0


# missing count around a soft reset

def test_missing_count_of_occurrences_around_a_soft_reset():
    # no DMRS before symbol 1, so every occurrence is missing
    run = Run(dmrs=(5,))
    assert run.range("MISSING_CNT") == (GROUPS, GROUPS)

    # group 0 starts 8 cycles before the reset write completes and is counted, group 1 starts 6
    # cycles before it and may not be
    first = run.cycle + 10
    run.ul(1, at=first)
    run.soft_reset(first + 8)
    assert run.range("MISSING_CNT") == (GROUPS + 1, 2 * GROUPS)

    # the same groups and symbol after the reset are new occurrences
    run.ul(1)
    assert run.range("MISSING_CNT") == (2 * GROUPS + 1, 3 * GROUPS)

    # beats in the completion cycle of the write are ignored
    run.soft_reset(run.cycle + 20)
    run.ul(2, at=run.cycle - SOFT_RST_CYCLES - 1)
    assert run.range("MISSING_CNT") == (2 * GROUPS + 1, 3 * GROUPS)


def test_missing_count_clear_close_to_a_first_beat():
    run = Run(dmrs=(5,))
    first = run.cycle + 10
    run.ul(1, at=first)
    # group 0 is 8 cycles before the clear and group 1 is 6
    run.write("MISSING_CNT", 0, at=first + 8)
    assert run.range("MISSING_CNT") == (0, 1)
    run.ul(2, at=run.cycle + 1)
    assert run.range("MISSING_CNT") == (GROUPS, GROUPS + 1)


def test_missing_count_skips_zero_layer_groups():
    run = Run(dmrs=(5,))
    for group in range(GROUPS):
        run.write("ALLOC_ENTRY", alloc_words(ul_layers=0)[0], (group, 0))
    run.write("ALLOC_CTRL", 1)
    run.model.ul_beat(run.cycle + 1, structs.ul_ant_user_t.pack(slot=SLOT + 1, symbol=0, subc=0,
                                                               half=0), 0, False)
    assert run.range("MISSING_CNT") == (GROUPS, GROUPS)
