import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

from olm_model.structs import BEATS_PER_SC, SC_PER_GROUP  # noqa: E402
from olm_model.top import PUB_LEAD, SUSTAINED_GROUP_CYCLES, WEIGHT_LATENCY  # noqa: E402
from uplink_stream import UplinkStream  # noqa: E402

SLOT = 40
N_PRB = 12
GROUP = 1
# group 1 has a second DMRS symbol, groups 0 and 2 one
DMRS = {0: (2,), 1: (2, 7), 2: (2,)}
OLD, NEW = (SLOT, 0), (SLOT, 1)


class Stream(UplinkStream):
    """One-layer uplink groups fed to the model in cycle order. The CE of symbol 2 is sent for
    every group, then symbol 3, and then the CE of group 1 for symbol 7, which the weight store
    holds because the data up to symbol 7 still need the version of symbol 2."""

    def __init__(self):
        super().__init__(N_PRB, SLOT, 2)
        self.write("CTRL", N_PRB << 16 | 1)
        self.program({group: sum(1 << symbol for symbol in symbols)
                      for group, symbols in DMRS.items()})

        groups = len(DMRS)
        self.beats(0, groups - 1, count=BEATS_PER_SC)
        start = self.cycle + 1
        for group in range(groups):
            self.ce(group, at=start + group * SUSTAINED_GROUP_CYCLES)
        self.model._hold_chain()
        self.symbol(3, at=max(job.publish_by for job in self.model.jobs) + PUB_LEAD)
        self.ce(GROUP, symbol=7, seed=5)
        self.held = self.model.jobs[-1]
        assert self.held.version.key() == NEW and self.held.guarded
        assert self.held.release is None

    def symbol(self, symbol, at=None):
        self.cycle = (self.cycle + 1 if at is None else at) - 1
        for group in DMRS:
            self.beats(symbol, group)

    def late(self):
        """A cycle by which the held commit has surely started its hold."""
        self.model._hold_chain()
        return self.held.hold_high + 500

    def at(self, symbol, group):
        found = self.occurrences(symbol, group)
        assert len(found) == 1
        return found[0]

    def after_publication(self):
        self.model._hold_chain()
        assert self.held.state == "published"
        return self.held.publish_by + PUB_LEAD


@pytest.mark.parametrize("spacing", [24, 2 * SC_PER_GROUP])
def test_releasing_occurrence_uses_the_old_version(spacing):
    """Group 1 of symbol 7 (O) begins spacing cycles after group 0 (P), which starts long after
    symbol 3. O's first beat releases the held commit, whose publication comes after that beat
    has been checked, so O uses the version of symbol 2, and group 1 of symbol 8 the new one."""
    stream = Stream()
    p_first = stream.beats(7, 0, count=spacing, at=stream.late())
    o_first = stream.beats(7, GROUP)
    stream.beats(7, 2)
    assert o_first - p_first == spacing
    assert stream.held.release == o_first

    occ = stream.at(7, GROUP)
    assert occ.clear and occ.version.key() == OLD
    assert occ.outcome == "weights" and occ.job.version.key() == OLD
    assert stream.at(7, 0).outcome == "weights" and stream.at(7, 2).outcome == "weights"

    stream.symbol(8, at=stream.after_publication())
    later = stream.at(8, GROUP)
    assert later.outcome == "weights" and later.job is stream.held
    assert stream.at(8, 0).job.version.key() == OLD


def test_release_counts_against_a_later_occurrence_of_the_group():
    """After the release the stream goes back to group 0 and then group 1 of symbol 7 again.
    The second occurrence still needs the version of symbol 2, but the group may have been
    published with the new one before it, so it is open."""
    stream = Stream()
    stream.beats(7, 0, at=stream.late())
    release = stream.beats(7, GROUP)
    stream.beats(7, 0, count=2 * SC_PER_GROUP)
    stream.beats(7, GROUP)
    first, second = stream.occurrences(7, GROUP)
    assert stream.held.release == release == first.first_cycle
    assert first.outcome == "weights"
    assert second.version.key() == OLD and second.outcome == "either"


def test_release_of_a_later_group_leaves_the_occurrence_loaded():
    """Symbol 7 is skipped, and group 0 of symbol 8 (P) releases the commit of group 1 by
    moving the reader past symbol 7. P uses its version. Group 1 of symbol 8 needs the released
    version and follows P by a whole group, after the publication bound."""
    stream = Stream()
    p_first = stream.beats(8, 0, at=stream.late())
    assert stream.held.release == p_first
    occ = stream.at(8, 0)
    assert occ.outcome == "weights" and occ.job.version.key() == OLD

    stream.model._hold_chain()
    o_first = stream.beats(8, GROUP)
    assert o_first >= stream.held.publish_by + PUB_LEAD
    assert stream.at(8, GROUP).outcome == "weights"


def test_own_group_released_in_a_later_symbol_needs_the_new_version():
    """Symbol 7 ends after one subcarrier of group 0, and symbol 8 begins at group 1, whose first
    beat releases the commit of its own group. That occurrence needs the released version, which
    is published after its first beat, so the old version loaded before does not help it."""
    stream = Stream()
    stream.beats(7, 0, count=BEATS_PER_SC, at=stream.late())
    first = stream.beats(8, GROUP)
    assert stream.held.release == first
    occ = stream.at(8, GROUP)
    assert occ.version.key() == NEW and occ.job is stream.held
    assert occ.outcome == "either"


def test_release_before_the_hold_started():
    """Symbol 7 comes while the commit of symbol 7 may still be waiting for its weights. The
    release then comes no earlier, so the releasing occurrence uses the old version as well."""
    stream = Stream()
    stream.beats(7, 0, at=stream.held.cycle_last + 1)
    release = stream.beats(7, GROUP)
    assert stream.held.release == release < stream.held.cycle_last + WEIGHT_LATENCY
    assert stream.at(7, GROUP).outcome == "weights"
