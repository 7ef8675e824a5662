import sys
import types
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

from olm_model import structs  # noqa: E402
from olm_model.top import (CLEAR_OWN_PUB_CYCLES, CLEAR_PUB_LEAD,  # noqa: E402
                           CLEAR_PUBLISHED_SPACING,
                           CLEAR_QUIET_SPACING, CLEAR_RESET_SPACING, CLEAR_SPACING, OCC_SPACING,
                           PUB_LEAD, SOFT_RST_CYCLES, WEIGHT_LATENCY, TopModel)
from uplink_stream import UplinkStream  # noqa: E402

SLOT = 40
DMRS = 2
DEFAULT = structs.CFG_NAME == "CFG_DEFAULT"
BEATS_PER_SC = structs.BEATS_PER_SC


class Stream(UplinkStream):
    """One-layer uplink groups with their DMRS in symbol 2, fed to the model in cycle order."""

    def __init__(self, n_prb, groups=None, model=None):
        super().__init__(n_prb, SLOT, DMRS, model)
        self.configure(range(self.groups) if groups is None else groups)

    def configure(self, groups):
        self.write("CTRL", self.n_prb << 16 | 1)
        self.program({group: 1 << DMRS for group in groups})

    def symbol(self, symbol, at=None):
        """A whole symbol at one beat per cycle."""
        start = self.cycle + 1 if at is None else at
        self.cycle = start - 1
        for group in range(self.groups):
            self.beats(symbol, group)
        return start


def chained(outcome):
    """The outcome at CFG_DEFAULT, where the chained spacing rule decides, and 'weights' at
    CFG_REDUCED, where every occurrence 24 cycles or more after the one before finds it."""
    return outcome if DEFAULT else "weights"


@pytest.mark.parametrize("n_prb", [1, 2, 5, 6, 273])
def test_clean_chain_finds_every_version(n_prb):
    stream = Stream(n_prb)
    ready = stream.prepare()
    symbols = range(3, 5) if n_prb == 273 else range(3, 8)
    stream.symbol(symbols[0], at=ready)
    for symbol in symbols[1:]:
        stream.symbol(symbol)
    data = [occ for occ in stream.model.occurrences if occ.symbol in symbols]
    assert len(data) == len(symbols) * stream.groups
    assert [occ for occ in data if occ.outcome != "weights"] == []
    assert all(occ.clear for occ in data)

    # group 0 comes 24 or 48 cycles after the last group
    close = [occ for occ in data if occ.first_cycle - occ.request_cycle < OCC_SPACING]
    assert {occ.group for occ in close} == ({0} if DEFAULT else set())
    if n_prb in (1, 5, 273):
        assert all(occ.first_cycle - occ.request_cycle == CLEAR_SPACING for occ in close)


@pytest.mark.parametrize("n_prb", [1, 5])
def test_chain_broken_by_a_short_occurrence(n_prb):
    """Symbol 4 is cut after the first subcarrier of its last group, so symbol 5 begins 2
    cycles after that group's occurrence."""
    stream = Stream(n_prb)
    last = stream.groups - 1
    stream.symbol(3, at=stream.prepare())
    for group in range(last):
        stream.beats(4, group)
    stream.beats(4, last, count=BEATS_PER_SC)
    for symbol in range(5, 9):
        stream.symbol(symbol)
    assert stream.at(3, 0).outcome == stream.at(4, last).outcome == "weights"
    assert stream.at(5, 0).outcome == "either"
    if n_prb == 1:
        # every later occurrence is 24 cycles after one that did not start clear
        assert [stream.at(symbol, 0).outcome for symbol in range(6, 9)] == [chained("either")] * 3
    else:
        # group 0 is 96 cycles long, so the chain is whole again from group 1
        assert stream.at(5, last).outcome == "weights" and stream.at(5, last).clear
        assert [stream.at(symbol, 0).outcome for symbol in range(6, 9)] == ["weights"] * 3


def test_chain_broken_by_a_lone_beat():
    stream = Stream(1)
    stream.symbol(3, at=stream.prepare())
    stream.symbol(4)
    stream.beats(5, 0, count=1)
    for symbol in range(6, 9):
        stream.symbol(symbol)
    assert stream.model.counters["UL_LONE"] == 1
    assert stream.at(4, 0).outcome == "weights"
    assert stream.at(5, 0).outcome == "weights"
    assert stream.at(6, 0).outcome == "either"
    assert [stream.at(symbol, 0).outcome for symbol in (7, 8)] == [chained("either")] * 2


@pytest.mark.parametrize("length, recovered", [(CLEAR_QUIET_SPACING, True),
                                               (CLEAR_QUIET_SPACING - 1, False)])
def test_chain_recovers_after_a_long_occurrence(length, recovered):
    """Symbol 6 is followed by idle cycles so that symbol 7 begins length cycles after it."""
    stream = Stream(1)
    stream.symbol(3, at=stream.prepare())
    stream.beats(4, 0, count=BEATS_PER_SC)
    stream.symbol(5)
    start = stream.symbol(6)
    stream.symbol(7, at=start + length)
    stream.symbol(8)
    stream.symbol(9)
    assert [stream.at(symbol, 0).outcome for symbol in (5, 6)] == ["either", chained("either")]
    wanted = "weights" if recovered else chained("either")
    assert [stream.at(symbol, 0).outcome for symbol in (7, 8, 9)] == [wanted] * 3


def published_while_running(n_prb, previous_group, spacing, lead):
    """P of previous_group in symbol 4 right after a two-beat occurrence of the same group in
    symbol 3, X of the group after it spacing cycles later and O of
    the group after that CLEAR_SPACING cycles after X, each two beats long. X's group is
    published again so that its latest publication bound falls lead cycles before X. Returns
    P, X and O."""
    stream = Stream(n_prb)
    ready = stream.prepare()
    last = stream.groups - 1
    after = 0 if previous_group == last else previous_group + 1
    following = 0 if after == last else after + 1
    symbols = (4, 4 + (after == 0), 4 + (after == 0) + (following == 0))

    # a clean run up to P, from the last group of symbol 3
    stream.beats(3, last, count=BEATS_PER_SC, at=ready)
    for index in range(previous_group):
        stream.beats(4, index, count=BEATS_PER_SC, at=stream.cycle + CLEAR_QUIET_SPACING - 1)

    # the CE of the group again, then P placed around its publication bound
    end = stream.ce(after, at=stream.cycle + CLEAR_QUIET_SPACING)
    bound = end + WEIGHT_LATENCY
    x_first = bound + lead
    p_first = x_first - spacing
    assert p_first > stream.cycle + CLEAR_QUIET_SPACING

    # a two-beat occurrence just before P, so that P does not start clear
    stream.beats(3, previous_group, count=BEATS_PER_SC, at=p_first - BEATS_PER_SC)
    stream.beats(symbols[0], previous_group, count=BEATS_PER_SC, at=p_first)
    stream.beats(symbols[1], after, count=BEATS_PER_SC, at=x_first)
    stream.beats(symbols[2], following, count=BEATS_PER_SC, at=x_first + CLEAR_SPACING)
    occurrences = stream.at(symbols[0], previous_group), stream.at(symbols[1], after), \
        stream.at(symbols[2], following)
    assert stream.model.jobs[-1].publish_by == bound
    return occurrences


@pytest.mark.parametrize("previous_group", [0, 1], ids=["next", "wrap"])
@pytest.mark.parametrize("spacing, lead, clear", [
    (CLEAR_PUBLISHED_SPACING, CLEAR_PUB_LEAD, True),
    (CLEAR_PUBLISHED_SPACING - 1, CLEAR_PUB_LEAD, False),
    (CLEAR_PUBLISHED_SPACING, CLEAR_PUB_LEAD - 1, False),
    (CLEAR_PUBLISHED_SPACING + 3, CLEAR_PUB_LEAD - 1, False),
    (CLEAR_QUIET_SPACING, CLEAR_PUB_LEAD + 10, False),
    (CLEAR_QUIET_SPACING, CLEAR_QUIET_SPACING, False),
    (CLEAR_QUIET_SPACING, CLEAR_QUIET_SPACING + 1, True),
])
def test_publication_of_the_next_group_while_p_ran(previous_group, spacing, lead, clear):
    """P follows a two-beat occurrence, so P itself does not start clear. At 8 PRBs the group
    after group 1 is group 0. In the last case the publication bound is the cycle before P's
    first beat, and in the one before it that beat's cycle. At CFG_DEFAULT X finds its version
    only when it starts clear, which with a publication while P ran takes
    CLEAR_PUBLISHED_SPACING cycles, more than the 51 of a P without one."""
    p, x, o = published_while_running(8, previous_group, spacing, lead)
    assert not p.clear
    assert x.clear == clear
    if DEFAULT:
        assert x.outcome == ("weights" if clear else "either")
    else:
        assert x.outcome == ("weights" if lead >= PUB_LEAD else "either")
    assert o.outcome == ("weights" if clear else chained("either"))


ONE_PUBLICATION = [(100, 200 - 31)]
LATE_PUBLICATION = [(100, 200 - 30)]


@pytest.mark.parametrize("spacing, windows, if_p_clear, if_p_not_clear", [
    (24, [], True, False),
    (50, [], True, False),
    (51, [], True, True),
    (31, ONE_PUBLICATION, True, False),
    (35, ONE_PUBLICATION, True, False),
    (39, ONE_PUBLICATION, True, False),
    (31, LATE_PUBLICATION, False, False),
    (35, LATE_PUBLICATION, False, False),
    (39, LATE_PUBLICATION, False, False),
    (71, ONE_PUBLICATION, True, False),
    (72, ONE_PUBLICATION, True, True),
    (72, LATE_PUBLICATION, False, False),
    (72, [(100, 120), (130, 140)], False, False),
])
def test_clear_rule_with_publications_while_p_ran(monkeypatch, spacing, windows, if_p_clear,
                                                  if_p_not_clear):
    """The rule of a clear start on its own: an occurrence at cycle 200, spacing cycles after
    P, with the publications of the group after P's group while P ran given as windows
    (earliest, latest cycle). A publication while P ran at least 31 cycles before the
    occurrence needs a spacing of 31 or more, which the shortest rows give."""
    for p_clear, wanted in ((True, if_p_clear), (False, if_p_not_clear)):
        model = TopModel()
        model.occurrence = types.SimpleNamespace(first_cycle=200 - spacing, clear=p_clear,
                                                 group=2, next_group=3)
        seen = []

        def publications(group, first, last):
            seen.append((group, first, last))
            return windows if group == 3 else []

        monkeypatch.setattr(model, "_publications", publications)
        assert model._starts_clear(200) == wanted, (p_clear, spacing, windows)
        assert (3, 200 - spacing, 200) in seen
    assert (CLEAR_SPACING, CLEAR_QUIET_SPACING, CLEAR_PUBLISHED_SPACING,
            CLEAR_PUB_LEAD) == (24, 51, 72, 31)


@pytest.mark.parametrize("spacing", [31, 35, 39])
@pytest.mark.parametrize("lead, clear", [(CLEAR_PUB_LEAD, True), (CLEAR_PUB_LEAD - 1, False)])
def test_publication_of_the_next_group_while_a_clear_p_ran(spacing, lead, clear):
    """A chain of two-beat occurrences of groups 2 and 3, 24 cycles apart from the first
    occurrence after construction, keeps every occurrence clear, because neither group 3 nor
    group 4 is published. P of group 5 follows it, and O of group 6 comes spacing cycles after
    P, lead cycles after the only publication bound of group 6, which falls while P ran."""
    stream = Stream(28, groups=[6])
    first = stream.beats(3, 2, count=BEATS_PER_SC, at=stream.cycle + CLEAR_RESET_SPACING)
    end = stream.ce(6)
    bound = end + WEIGHT_LATENCY
    o_first = bound + lead
    p_first = o_first - spacing
    cycle, group = first, 2
    while cycle + 2 * CLEAR_SPACING <= p_first:
        cycle, group = cycle + CLEAR_SPACING, 5 - group
        stream.beats(3, group, count=BEATS_PER_SC, at=cycle)
    stream.beats(3, 5, count=BEATS_PER_SC, at=p_first)
    stream.beats(3, 6, count=BEATS_PER_SC, at=o_first)

    p, o = stream.at(3, 5), stream.at(3, 6)
    assert stream.model.jobs[-1].publish_by == bound
    assert p.first_cycle <= bound < o.first_cycle
    assert all(occ.clear for occ in stream.model.occurrences[:-1])
    assert o.clear == clear
    # at CFG_REDUCED the 31 cycles of PUB_LEAD decide alone
    assert o.outcome == ("weights" if clear else "either")


@pytest.mark.parametrize("own, clear", [
    ([], True),
    ([(150, 176)], True),
    ([(150, 177)], False),
    ([(180, 180)], False),
    ([(181, 190)], True),
])
def test_clear_rule_with_a_publication_of_p_own_group(monkeypatch, own, clear):
    """P of group 2 starts clear at cycle 176 and the occurrence comes 24 cycles after it. A
    publication of group 2 in the 4 cycles after P's first beat comes before that beat reaches
    olm_ulapply, so it queues a read of group 2 ahead of P's request for group 3, and the
    occurrence does not start clear. One in P's first cycle belongs to the run before P."""
    model = TopModel()
    model.occurrence = types.SimpleNamespace(first_cycle=176, clear=True, group=2, next_group=3)
    monkeypatch.setattr(model, "_publications",
                        lambda group, first, last: [w for w in own if w[1] >= first and
                                                    w[0] <= last] if group == 2 else [])
    assert model._starts_clear(200) == clear
    assert CLEAR_OWN_PUB_CYCLES == 4


@pytest.mark.parametrize("window, clear", [
    (None, True),
    ((160, 168), True),
    ((160, 169), False),
    ((204, 204), False),
    ((205, 210), True),
])
def test_clear_rule_after_a_reset_with_a_publication_of_group_0(monkeypatch, window, clear):
    """The first occurrence after a reset comes at cycle 200, 100 cycles after it. Group 0 is
    the group prefetched after a reset, so a publication of it from 31 cycles before the first
    beat to 4 cycles after it queues a read ahead of the request that the first beat makes."""
    model = TopModel()
    model.occurrence = None
    model.datapath_reset_until = 100
    windows = [] if window is None else [window]
    monkeypatch.setattr(model, "_publications",
                        lambda group, first, last: [w for w in windows if w[1] >= first and
                                                    w[0] <= last] if group == 0 else [])
    assert model._starts_clear(200) == clear


def test_publication_of_p_own_group_while_p_ran():
    """P of group 0 follows group 0 of the symbol before, so that it starts clear, and group 0
    is published again up to 10 cycles into P. That publication may fall in the 4 cycles after
    P's first beat and delay the prefetch of group 1, so X, 24 cycles after P, does not start
    clear, and neither does O 24 cycles after X."""
    stream = Stream(8)
    ready = stream.prepare()
    stream.beats(3, 1, count=BEATS_PER_SC, at=ready)
    stream.beats(4, 0, count=BEATS_PER_SC, at=ready + CLEAR_QUIET_SPACING)
    bound = stream.ce(0, at=stream.cycle + CLEAR_QUIET_SPACING) + WEIGHT_LATENCY
    p_first = stream.beats(5, 0, count=BEATS_PER_SC, at=bound - 10)
    x_first = stream.beats(5, 1, count=BEATS_PER_SC, at=p_first + CLEAR_SPACING)
    stream.beats(6, 0, count=BEATS_PER_SC, at=x_first + CLEAR_SPACING)
    p, x, o = stream.at(5, 0), stream.at(5, 1), stream.at(6, 0)
    assert stream.model.jobs[-1].publish_by == bound
    assert p.outcome == "either" and p.clear
    assert not x.clear and not o.clear and o.job is stream.model.jobs[-1]
    # at CFG_REDUCED 24 cycles suffice whatever was published
    assert x.outcome == o.outcome == ("either" if DEFAULT else "weights")


@pytest.mark.parametrize("reset", ["soft", "rst_n"])
@pytest.mark.parametrize("offset", [CLEAR_RESET_SPACING - 1, CLEAR_RESET_SPACING])
def test_first_occurrence_after_a_reset(reset, offset):
    """The first occurrence X comes offset cycles after the reset. A chain of two-beat
    occurrences of groups 2 and 3, 24 cycles apart, runs until group 6 is published; the
    groups after them are never published, so each starts clear exactly when X did. P of
    group 5 and O of group 6 close the chain."""
    if reset == "soft":
        stream = Stream(28, groups=[6])
        stream.beats(0, 0, count=BEATS_PER_SC)
        stream.write("CTRL", 28 << 16 | 3)
        first = stream.cycle + SOFT_RST_CYCLES + 1
    else:
        stream = Stream(28, groups=[])
        stream.model.rst(stream.cycle + 1, 0)
        stream.model.rst(stream.cycle + 2, 1)
        stream.cycle += 4
        first = stream.cycle
        stream.cycle -= 1
        stream.configure([6])
    assert stream.model.datapath_reset_until == first and stream.cycle < first + offset - 1

    x_first = stream.beats(3, 2, count=BEATS_PER_SC, at=first + offset)
    end = stream.ce(6)
    bound = end + WEIGHT_LATENCY
    cycle, group = x_first, 2
    while cycle + CLEAR_SPACING < bound + PUB_LEAD - CLEAR_SPACING:
        cycle, group = cycle + CLEAR_SPACING, 5 - group
        stream.beats(3, group, count=BEATS_PER_SC, at=cycle)
    p_first = stream.beats(3, 5, count=BEATS_PER_SC, at=cycle + CLEAR_SPACING)
    stream.beats(3, 6, count=BEATS_PER_SC, at=p_first + CLEAR_SPACING)

    x, p, o = stream.at(3, 2), stream.at(3, 5), stream.at(3, 6)
    assert x is stream.model.occurrences[int(reset == "soft")]
    assert x.first_cycle == first + offset
    assert stream.model.jobs[-1].publish_by == bound and bound + PUB_LEAD <= o.first_cycle
    assert x.clear == p.clear == (offset >= CLEAR_RESET_SPACING)
    assert o.outcome == ("weights" if offset >= CLEAR_RESET_SPACING else chained("either"))
