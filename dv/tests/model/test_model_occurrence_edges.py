import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

from olm_model.structs import BEATS_PER_SC, SC_PER_PRB  # noqa: E402
from olm_model.top import PUB_LEAD, SUSTAINED_GROUP_CYCLES, WEIGHT_LATENCY  # noqa: E402
from uplink_stream import UplinkStream  # noqa: E402

SLOT = 40
DMRS = 2


class Stream(UplinkStream):
    """One-layer uplink groups fed to the model in cycle order, by default with one DMRS in
    symbol 2 of slot 40 and no table for any other slot."""

    def __init__(self, n_prb=8, dmrs=(DMRS,)):
        super().__init__(n_prb, SLOT, DMRS)
        self.write("CTRL", n_prb << 16 | 1)
        self.program_dmrs(dmrs)

    def program_dmrs(self, dmrs):
        self.program({group: sum(1 << symbol for symbol in dmrs) for group in range(self.groups)})

    def symbol(self, symbol, at=None, groups=None):
        start = self.cycle + 1 if at is None else at
        self.cycle = start - 1
        for group in range(self.groups) if groups is None else groups:
            self.beats(symbol, group)
        return start


def zero_layer_beat_before(stream, symbol, group, gap):
    """A half-0 beat of the group in slot 39, which has no table, gap cycles before the group's
    occurrence in the symbol; returns that occurrence."""
    first = stream.cycle + 1
    stream.beats(symbol, group, count=1, at=first, slot=SLOT - 1)
    stream.beats(symbol, group, at=first + gap)
    assert stream.at(symbol, group, slot=SLOT - 1).outcome == "zero"
    return stream.at(symbol, group)


@pytest.mark.parametrize("gap", [1, 2, 3, 40])
def test_occurrence_after_a_zero_layer_beat_of_its_own_group_is_open(gap):
    """Group 1 of symbol 4 comes gap cycles after a zero-layer beat of group 1 from another slot,
    whose occurrence moved the prefetch on to group 0. The weights of group 1 may still be in
    the next buffer, so the occurrence is open, and group 0 of symbol 5 after it is loaded."""
    stream = Stream()
    stream.symbol(3, at=stream.prepare())
    stream.beats(4, 0)
    occ = zero_layer_beat_before(stream, 4, 1, gap)
    assert occ.request_cycle is None
    assert occ.outcome == "either" and "prefetched" in occ.reason
    assert occ.job is not None and occ.job.version.key() == (SLOT, 0)
    stream.symbol(5)
    assert stream.at(5, 0).outcome == "weights"
    assert stream.model.counters["UL_LONE"] == 1


def test_jump_to_a_later_group_is_open():
    """Symbol 4 jumps from group 0 into group 2, which was not prefetched."""
    stream = Stream(n_prb=12)
    stream.symbol(3, at=stream.prepare())
    stream.beats(4, 0)
    stream.beats(4, 2)
    occ = stream.at(4, 2)
    assert occ.request_cycle is None and occ.outcome == "either"


def test_not_prefetched_occurrence_stays_missing_without_its_version():
    """A zero-layer beat of group 1 just before group 1 of symbol 1, which has no valid version
    because slot 40 has no DMRS before symbol 1 and slot 39 no table, and the same before group 1
    of symbol 4 when group 1 never had a CE. Both are missing whatever was prefetched."""
    stream = Stream()
    stream.prepare(groups=[0])
    stream.beats(1, 0)
    occ = zero_layer_beat_before(stream, 1, 1, 1)
    assert occ.version is None and occ.outcome == "missing"
    stream.symbol(3, at=stream.cycle + WEIGHT_LATENCY)
    stream.beats(4, 0)
    occ = zero_layer_beat_before(stream, 4, 1, 1)
    assert occ.outcome == "missing" and occ.reason == "no accepted CE for the required version"


def out_of_order_dmrs(lead):
    """DMRS in symbols 2 and 5. The CE of symbol 5 for group 0 comes first, so symbol 6 needs
    (40, 1), and the CE of symbol 2 comes after the stream has passed symbol 2, so it publishes
    (40, 0) without a hold. Symbol 6 follows lead cycles after the latest bound of that
    publication. Returns the two occurrences of symbol 6."""
    stream = Stream(dmrs=(2, 5))
    stream.beats(0, stream.groups - 1, count=BEATS_PER_SC)
    start = stream.cycle + 1
    stream.ce(0, at=start, symbol=5)
    stream.ce(1, at=start + SUSTAINED_GROUP_CYCLES, symbol=5)
    stream.model._hold_chain()
    ready = max(job.publish_by for job in stream.model.jobs) + PUB_LEAD
    stream.symbol(3, at=ready)
    stream.ce(0, at=stream.cycle + 1, symbol=2, seed=7)
    stream.model._hold_chain()
    later = stream.model.jobs[-1]
    assert later.version.key() == (SLOT, 0) and later.release == later.cycle_last
    first = later.publish_by + lead
    stream.symbol(4, at=first - 2 * stream.n_prb * SC_PER_PRB - 60)
    stream.symbol(6, at=first)
    return stream.at(6, 0), stream.at(6, 1)


@pytest.mark.parametrize("lead", [PUB_LEAD, 200, 3000])
def test_version_replaced_by_another_publication_is_open(lead):
    """Group 0 of symbol 6 starts clear after group 1 of symbol 4, which began 157 cycles
    before it, and its version was published long before. However long before its first beat
    the other version was published, the occurrence stays open, because the group was
    published again after the version it needs. Group 1 keeps its version."""
    replaced, kept = out_of_order_dmrs(lead)
    assert replaced.version.key() == (SLOT, 1) and replaced.clear
    assert replaced.outcome == "either" and "another version" in replaced.reason
    assert replaced.job.version.key() == (SLOT, 1)
    assert kept.outcome == "weights"


def test_publication_released_by_the_first_beat_leaves_the_occurrence_open():
    """Slot 39 gives group 0 the version (39, 0). In slot 40, with DMRS in symbols 2 and 5, the
    CE of symbol 5 comes first and publishes (40, 1) at once. The CE of symbol 2 is guarded,
    because the data before symbol 2 need (39, 0), and the first beat of symbol 6 moves the
    reader past symbol 2 and releases it. That hold keeps (39, 0), not the (40, 1) that symbol 6
    needs, and the store holds no commit while the group's published version is another one than
    the one it keeps, so (40, 0) may have been published long before and the occurrence is
    open."""
    stream = Stream(dmrs=(2,))
    stream.write("HOLD_TIMEOUT", 0)
    stream.beats(0, stream.groups - 1, count=BEATS_PER_SC, slot=SLOT - 1)
    stream.ce(0, slot=SLOT - 1)
    stream.program_dmrs((2, 5))
    stream.model._hold_chain()
    stream.beats(1, stream.groups - 1, count=BEATS_PER_SC,
                 at=stream.model.jobs[-1].publish_by + 1)
    stream.ce(0, symbol=5)
    stream.model._hold_chain()
    ready = stream.model.jobs[-1].publish_by + PUB_LEAD
    stream.ce(0, symbol=2, seed=7)
    held = stream.model.jobs[-1]
    assert held.version.key() == (SLOT, 0) and held.release is None
    first = stream.beats(6, 0, at=ready + 100)
    assert held.release == first
    occ = stream.at(6, 0)
    assert occ.version.key() == (SLOT, 1) and occ.clear
    assert occ.outcome == "either" and "another version" in occ.reason
