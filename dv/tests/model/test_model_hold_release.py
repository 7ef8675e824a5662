import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

from olm_model import channels, structs  # noqa: E402
from olm_model.structs import SC_PER_GROUP  # noqa: E402
from olm_model.top import (COMMIT_CYCLES, NEVER, OCC_SPACING, PUB_LEAD,  # noqa: E402
                           WEIGHT_LATENCY, TopModel, alloc_words)
from tb.streams import ce_words  # noqa: E402

N_PRB = 24
GROUPS = N_PRB // 4
SLOT = 500
DMRS = (2, 7)
GROUP = 3


class Run:
    """One-layer uplink groups with DMRS in symbols 2 and 7. The CE of symbol 2 comes first, so
    the data of symbols 3 to 7 need version (SLOT, 0) and a commit of symbol 7 is guarded."""

    def __init__(self, hold_timeout=None):
        self.model = TopModel()
        self.cycle = 10
        self.write("CTRL", N_PRB << 16 | 1)
        if hold_timeout is not None:
            self.write("HOLD_TIMEOUT", hold_timeout)
        for group in range(GROUPS):
            words = alloc_words(ul_layers=1, ul_nvar=0x2800, dmrs_mask=sum(1 << s for s in DMRS))
            for word, value in enumerate(words):
                self.write("ALLOC_ENTRY", value, (group, word))
        self.write("ALLOC_CTRL", 1)
        self.ul(2, [0])
        self.ce(2, range(GROUPS))
        self.cycle += WEIGHT_LATENCY

    def write(self, name, value, index=0):
        self.cycle += 3
        self.model.apb_write(self.cycle, self.model.map.address(name, index), value)

    def ul(self, symbol, groups, at=None, spacing=OCC_SPACING + 9):
        """The first subcarrier of each group; returns the first beat's cycle of each."""
        cycle = self.cycle + 1 if at is None else at
        firsts = []
        for group in groups:
            firsts.append(cycle)
            for half in (0, 1):
                user = structs.ul_ant_user_t.pack(slot=SLOT, symbol=symbol,
                                                  subc=group * SC_PER_GROUP, half=half)
                self.model.ul_beat(cycle + half, user, 0, False)
            cycle += spacing
        self.cycle = cycle
        return firsts

    def ce(self, symbol, groups, at=None):
        """CE groups 200 cycles apart; returns the cycle of the last beat."""
        cycle = self.cycle + 1 if at is None else at
        for group in groups:
            chan = channels.make_group("rayleigh", 1, 31 + group + symbol)
            words = ce_words(chan.h_re, chan.h_im)
            user = structs.ce_user_t.pack(group=group, symbol=symbol, slot=SLOT, dir=0)
            for index, word in enumerate(words):
                self.model.ce_beat(cycle + index, user, word, index == len(words) - 1)
            cycle += 200
        self.cycle = cycle
        return cycle - 200 + len(words) - 1

    def held(self):
        """The commit of GROUP from symbol 7, sent while the reader is in symbol 2."""
        last = self.ce(7, [GROUP])
        job = self.model.jobs[-1]
        assert (job.group, job.version.key(), job.cycle_last) == (GROUP, (SLOT, 1), last)
        assert job.guarded
        return job

    def occurrence(self, symbol, group):
        return next(occ for occ in self.model.occurrences
                    if (occ.slot, occ.symbol, occ.group) == (SLOT, symbol, group))


def test_first_version_is_not_guarded():
    run = Run()
    assert [job.guarded for job in run.model.jobs] == [False] * GROUPS
    assert all(job.release == job.cycle_last for job in run.model.jobs)


def test_own_group_releases():
    run = Run()
    job = run.held()
    run.ul(7, range(GROUP))
    assert job.release is None
    first = run.ul(7, [GROUP])[0]
    assert job.release == first


def test_higher_group_releases_when_the_stream_jumps_over_the_group():
    run = Run()
    job = run.held()
    run.ul(7, range(GROUP))
    assert job.release is None
    first = run.ul(7, [GROUP + 2, GROUP + 1])[0]
    assert job.release == first


def test_lower_groups_do_not_release():
    run = Run()
    job = run.held()
    run.ul(7, range(GROUP))
    run.ul(7, reversed(range(GROUP)))
    assert job.release is None


def test_later_symbol_releases_at_any_group():
    run = Run()
    job = run.held()
    run.ul(7, range(GROUP))
    first = run.ul(8, [0])[0]
    assert job.release == first


def test_reader_past_the_group_at_ce_acceptance():
    # at a higher group of the DMRS symbol, the group itself never begun
    run = Run()
    run.ul(7, [0, GROUP + 1])
    assert run.held().release == run.model.jobs[-1].cycle_last

    # at a later symbol
    run = Run()
    run.ul(8, [0])
    assert run.held().release == run.model.jobs[-1].cycle_last


def test_reader_fallen_back_to_a_lower_group_at_ce_acceptance():
    """The last occurrence begun in the DMRS symbol counts, not the highest one."""
    run = Run()
    run.ul(7, [GROUP, GROUP + 1, GROUP - 1])
    job = run.held()
    assert job.release is None
    first = run.ul(7, [GROUP + 2])[0]
    assert job.release == first


@pytest.mark.parametrize("symbol, group", [(7, GROUP - 1), (6, GROUP + 1)])
def test_fall_back_before_the_hold_can_start_opens_the_release(symbol, group):
    run = Run()
    run.ul(7, [0, GROUP + 1])
    job = run.held()
    assert job.release == job.cycle_last and job.release_latest is None

    # the commit may be decided after the reader fell back, so it may stay held
    run.ul(symbol, [group])
    run.model._hold_chain()
    assert run.cycle <= job.hold_high
    assert job.release == job.cycle_last and job.release_latest == NEVER
    assert job.state == "maybe"

    # reaching the group again closes it
    again = run.ul(7, [GROUP])[0]
    run.model._hold_chain()
    assert job.release_latest == again and job.state == "published"
    assert job.publish_by == max(job.hold_high, again + COMMIT_CYCLES)

    # the next symbol finds the version after the latest bound
    run.ul(8, range(GROUP + 1), at=job.publish_by + PUB_LEAD - 2 * (OCC_SPACING + 9))
    assert run.occurrence(8, GROUP).outcome == "weights"


def test_fall_back_after_the_hold_could_start_changes_nothing():
    run = Run()
    run.ul(7, [0, GROUP + 1])
    job = run.held()
    run.model._hold_chain()
    run.ul(7, [GROUP - 1], at=job.hold_high + 1)
    assert job.release_latest is None
    run.model._hold_chain()
    assert job.publish_by == job.hold_high


@pytest.mark.parametrize("fall_back", [False, True])
def test_open_release_leaves_the_next_symbol_open(fall_back):
    """Symbol 8 comes long after the hold could have started. With the reader fallen back, the
    commit may have been held until symbol 8 began, too late for group GROUP right after it."""
    run = Run()
    run.ul(7, [0, GROUP + 1])
    job = run.held()
    if fall_back:
        run.ul(7, [GROUP - 1])
    late = run.ul(8, [GROUP - 1, GROUP], at=job.cycle_last + WEIGHT_LATENCY + 3000)
    assert job.release_latest == (late[0] if fall_back else None)
    occ = run.occurrence(8, GROUP)
    assert occ.job is job and occ.outcome == ("either" if fall_back else "weights")


def test_jump_release_keeps_the_publication_inside_the_timeout():
    """Released by the jump in symbol 7, well inside its hold timeout, the commit publishes and
    the next symbol finds it. Held on to symbol 8 instead, it would have timed out."""
    timeout = 2200
    run = Run(hold_timeout=timeout)
    job = run.held()
    run.ul(7, range(GROUP))
    jump = run.ul(7, [GROUP + 1], at=job.cycle_last + WEIGHT_LATENCY + 100)[0]
    start = run.ul(8, range(GROUP + 1), at=job.cycle_last + WEIGHT_LATENCY + timeout + 400)[0]
    assert start > job.cycle_last + WEIGHT_LATENCY + timeout - 1
    run.model._hold_chain()
    assert job.release == jump and job.state == "published"
    assert job.publish_by == jump + COMMIT_CYCLES
    occ = run.occurrence(8, GROUP)
    assert occ.job is job and occ.outcome == "weights"
    assert run.model.timeouts() == (0, 0)
