import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

from olm_model import channels, structs  # noqa: E402
from olm_model.structs import BEATS_PER_SC, SC_PER_GROUP, SC_PER_PRB  # noqa: E402
from olm_model.top import PUB_LEAD, SUSTAINED_GROUP_CYCLES, TopModel, alloc_words  # noqa: E402
from tb.streams import ce_words  # noqa: E402


class UplinkStream:
    """Register writes, uplink antenna beats and uplink CE groups of one slot, fed to the model
    in cycle order, with one-layer groups."""

    def __init__(self, n_prb, slot, dmrs_symbol, model=None):
        self.model = model or TopModel()
        self.n_prb = n_prb
        self.slot = slot
        self.dmrs_symbol = dmrs_symbol
        self.groups = -(-n_prb // structs.PRB_PER_GROUP)
        self.cycle = 10

    def write(self, name, value, index=0):
        self.cycle += 1
        self.model.apb_write(self.cycle, self.model.map.address(name, index), value)

    def program(self, masks):
        """The entries of the groups of masks, each with its DMRS symbol mask, then the swap."""
        for group, mask in masks.items():
            for word, value in enumerate(alloc_words(ul_layers=1, ul_nvar=0x2800,
                                                     dmrs_mask=mask)):
                self.write("ALLOC_ENTRY", value, (group, word))
        self.write("ALLOC_CTRL", 1)

    def beats(self, symbol, group, count=None, at=None, first=0, slot=None):
        """Count beats of a group at one per cycle from cycle at, from its subcarrier first on,
        the rest of the group by default; returns the cycle of the first beat."""
        start = self.cycle + 1 if at is None else at
        slot = self.slot if slot is None else slot
        subcarriers = SC_PER_PRB * self.n_prb
        low = group * SC_PER_GROUP + first
        high = min(subcarriers, (group + 1) * SC_PER_GROUP)
        count = BEATS_PER_SC * (high - low) if count is None else count
        for index in range(count):
            subc, half = low + index // BEATS_PER_SC, index % BEATS_PER_SC
            user = structs.ul_ant_user_t.pack(slot=slot, symbol=symbol, subc=subc, half=half)
            last = subc == subcarriers - 1 and half == BEATS_PER_SC - 1
            self.model.ul_beat(start + index, user, 0, last)
        self.cycle = start + count - 1
        return start

    def ce(self, group, at=None, symbol=None, slot=None, seed=0):
        """The CE group of a DMRS symbol, the stream's own by default; returns the cycle of its
        last beat."""
        cycle = self.cycle + 1 if at is None else at
        chan = channels.make_group("rayleigh", 1, 11 + group + seed)
        words = ce_words(chan.h_re, chan.h_im)
        user = structs.ce_user_t.pack(group=group,
                                      symbol=self.dmrs_symbol if symbol is None else symbol,
                                      slot=self.slot if slot is None else slot, dir=0)
        for index, word in enumerate(words):
            self.model.ce_beat(cycle + index, user, word, index == len(words) - 1)
        self.cycle = cycle + len(words) - 1
        return self.cycle

    def prepare(self, groups=None):
        """A subcarrier of the last group in symbol 0 opens the slot and leaves group 0 awaited,
        then the CE of the given groups (all by default) at the sustained rate; returns a cycle
        at which every version is surely published PUB_LEAD cycles before."""
        self.beats(0, self.groups - 1, count=BEATS_PER_SC)
        start = self.cycle + 1
        groups = range(self.groups) if groups is None else groups
        for index, group in enumerate(groups):
            self.ce(group, at=start + index * SUSTAINED_GROUP_CYCLES)
        assert not any(group["cause"] for group in self.model.ce_groups)
        self.model._hold_chain()
        return max(job.publish_by for job in self.model.jobs) + PUB_LEAD

    def occurrences(self, symbol, group, slot=None):
        slot = self.slot if slot is None else slot
        return [occ for occ in self.model.occurrences
                if (occ.slot, occ.symbol, occ.group) == (slot, symbol, group)]

    def at(self, symbol, group, slot=None):
        return self.occurrences(symbol, group, slot)[0]
