"""Reference of the allocation tables at the ports of olm_alloc.

The rules are those of the interface specification, sections Allocation, Slot boundary,
Allocation window, Shadow copy and Concurrent requests. Times are the unit's own: a window
write or an arm presented in cycle n takes effect with the boundaries that reach the unit in
cycle n + 2, a lookup presented in cycle n is answered in cycle n + 2 from the tables after any
boundary of cycle n, and a window read in cycle n is answered in cycle n + 1.
"""

SLOT_MOD = 1 << 16
LAG = 2
NUM_TABLES = 3

# (name, width) from bit 0 up, the layout of alloc_entry_t
FIELDS = [("ul_layers", 5), ("dl_layers", 5), ("ul_nvar", 16), ("dl_reg", 16),
          ("dmrs_mask", 14), ("srs_mask", 14), ("det", 1), ("mods", 8)]
ENTRY_W = sum(width for _, width in FIELDS)
# the fields that the narrow replicas keep, and the uplink reader's current table besides
VIEW = ("ul_layers", "dl_layers", "dmrs_mask")
UL_VIEW = VIEW + ("mods",)


def newer(m, n):
    return 1 <= (m - n) % SLOT_MOD <= SLOT_MOD // 2 - 1


def zero_entry():
    return {name: 0 for name, _ in FIELDS}


def pack_entry(entry):
    value, shift = 0, 0
    for name, width in FIELDS:
        value |= (entry[name] & ((1 << width) - 1)) << shift
        shift += width
    return value


def unpack_entry(value):
    entry, shift = {}, 0
    for name, width in FIELDS:
        entry[name] = (value >> shift) & ((1 << width) - 1)
        shift += width
    return entry


def entry_word(entry, word):
    if word == 0:
        return entry["ul_layers"] | (entry["dl_layers"] << 8)
    if word == 1:
        return entry["ul_nvar"] | (entry["dl_reg"] << 16)
    if word == 2:
        return entry["dmrs_mask"] | (entry["srs_mask"] << 16)
    return entry["det"] | (entry["mods"] << 8)


def write_word(entry, word, data, num_layer):
    entry = dict(entry)
    if word == 0:
        entry["ul_layers"] = min(data & 0x1F, num_layer)
        entry["dl_layers"] = min((data >> 8) & 0x1F, num_layer)
    elif word == 1:
        entry["ul_nvar"] = data & 0xFFFF
        entry["dl_reg"] = (data >> 16) & 0xFFFF
    elif word == 2:
        entry["dmrs_mask"] = data & 0x3FFF
        entry["srs_mask"] = (data >> 16) & 0x3FFF
    else:
        entry["det"] = data & 1
        entry["mods"] = (data >> 8) & 0xFF
    return entry


class Table:
    def __init__(self, slot, entries):
        self.slot = slot
        self.entries = entries


class Model:
    def __init__(self, groups, num_layer):
        self.groups = groups
        self.num_layer = num_layer
        self.reset()

    def reset(self):
        self.tables = []
        self.shadow = [zero_entry() for _ in range(self.groups)]
        self.armed = False
        self.writes = {}
        self.arms = set()
        self.boundaries = 0

    def table_of(self, slot):
        for table in self.tables:
            if table.slot == slot:
                return table
        return None

    def lookup(self, slot, group):
        """(cur_hit, cur, prev_hit, prev) of a request against the present tables."""
        result = []
        for want in (slot, (slot - 1) % SLOT_MOD):
            table = self.table_of(want)
            if table is None:
                result += [False, zero_entry()]
            elif group < self.groups:
                result += [True, dict(table.entries[group])]
            else:
                result += [True, zero_entry()]
        return tuple(result)

    def window(self, cycle, group):
        """The shadow entry that a window read in this cycle returns."""
        entry = self.shadow[group] if group < self.groups else zero_entry()
        for issued in sorted(self.writes):
            if cycle - LAG < issued < cycle:
                w_group, word, data = self.writes[issued]
                if w_group == group:
                    entry = write_word(entry, word, data, self.num_layer)
        return entry

    def armed_output(self, cycle):
        return self.armed or any(cycle - i in self.arms for i in range(1, LAG + 1))

    def step(self, cycle, ul_slot=None, dl_slot=None, arm=False, write=None):
        """Applies one cycle's slot beats, arm and window write; returns (swap, carry)."""
        if arm:
            self.arms.add(cycle)
        if write is not None:
            self.writes[cycle] = write
        arm_now = (cycle - LAG) in self.arms
        active = self.tables[0] if self.tables else None
        causes = [slot for slot in (ul_slot, dl_slot)
                  if slot is not None and (active is None or newer(slot, active.slot))]
        swap = carry = False
        if causes:
            slot = causes[0]
            if len(causes) == 2 and newer(causes[1], causes[0]):
                slot = causes[1]
            if self.armed or arm_now:
                entries = [dict(entry) for entry in self.shadow]
                swap = True
            else:
                if active is None:
                    entries = [zero_entry() for _ in range(self.groups)]
                else:
                    entries = [dict(entry) for entry in active.entries]
                carry = True
            self.tables.insert(0, Table(slot, entries))
            del self.tables[NUM_TABLES:]
            self.armed = False
            self.boundaries += 1
        elif arm_now:
            self.armed = True
        # the write lands after the boundary of its cycle has taken the shadow
        landing = self.writes.pop(cycle - LAG, None)
        if landing is not None:
            group, word, data = landing
            if group < self.groups:
                self.shadow[group] = write_word(self.shadow[group], word, data, self.num_layer)
        self.arms.discard(cycle - LAG)
        return swap, carry

    def predict_swap(self, cycle, ul_slot=None, dl_slot=None):
        """Whether the beats of this cycle would cause a swap, without applying them."""
        active = self.tables[0] if self.tables else None
        boundary = any(slot is not None and (active is None or newer(slot, active.slot))
                       for slot in (ul_slot, dl_slot))
        return boundary and (self.armed or (cycle - LAG) in self.arms)
