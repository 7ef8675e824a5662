import re
from dataclasses import dataclass, field
from pathlib import Path

import numpy as np

from . import chain, detect, dl, formats, kbest, structs

HEADER = Path(__file__).resolve().parents[3] / "sw" / "olm_regs.h"

NUM_GROUPS = structs.MAX_GROUP
SC_PER_GROUP = structs.SC_PER_GROUP
SC_PER_PRB = structs.SC_PER_PRB
PRB_PER_GROUP = structs.PRB_PER_GROUP
SYM_PER_SLOT = structs.SYM_PER_SLOT
SOFT_RST_CYCLES = 18
RST_SYNC_CYCLES = 2
WEIGHT_LATENCY = 2000
# The adder trees have one stage for every two levels, over the antennas of a beat (uplink) or the
# layers (downlink), and the downlink latency includes the 24-cycle input delay.
INGRESS_LATENCY = 5
UL_LATENCY = (INGRESS_LATENCY + 14 + -(-(structs.ANT_PER_BEAT - 1).bit_length() // 2)
              + structs.KBEST_DEPTH)
DL_IN_DELAY = 24
DL_LATENCY = 44 + -(-(structs.NUM_LAYER - 1).bit_length() // 2)
H_SLOTS = structs.NUM_JOB
# an uplink occurrence finds its version when it was published this long before its first beat
PUB_LEAD = 31
# At CFG_REDUCED the occurrence before it must also be of the preceding group and have begun
# OCC_SPACING cycles before it. At CFG_DEFAULT OCC_SPACING is the spacing after which an occurrence
# starts clear when nothing was published while the one before ran, and the occurrence must start
# clear instead. It starts clear when the one before it (P) began CLEAR_QUIET_SPACING cycles
# earlier, or CLEAR_SPACING cycles earlier and started clear itself, with no publication of the
# group after P's group from P's first beat on. With one such publication, CLEAR_PUB_LEAD cycles or
# more before its own first beat, it starts clear when P started clear, or when P began
# CLEAR_PUBLISHED_SPACING cycles earlier. P does not count as clear when its own group is published
# in the CLEAR_OWN_PUB_CYCLES cycles after its first beat, before that beat reaches olm_ulapply and
# moves the prefetch on. The first occurrence after a reset starts clear when it begins
# CLEAR_RESET_SPACING cycles after the first cycle out of reset and group 0, the first one
# prefetched, was not published from CLEAR_PUB_LEAD cycles before its first beat to
# CLEAR_OWN_PUB_CYCLES cycles after it.
OCC_SPACING = 24 if structs.CFG_NAME == "CFG_REDUCED" else 51
CLEAR_SPACING = 24 if structs.CFG_NAME == "CFG_DEFAULT" else OCC_SPACING
CLEAR_QUIET_SPACING = 51
CLEAR_PUBLISHED_SPACING = 72
CLEAR_PUB_LEAD = 31
CLEAR_OWN_PUB_CYCLES = INGRESS_LATENCY - 1
CLEAR_RESET_SPACING = 24
# Uplink commits publish one after another in issue order, so an uplink commit released from its
# hold takes this long, and the next one behind it as long again. Downlink commits never wait for
# them. The figure is the model's own bound: the 19 cycles of a commit without interference, two
# prefetches of 17 cycles that take the RAM port from it, and the sequencer's hand-over to the
# next job. It holds for a job whose weights are formed, which every issued uplink job's are
# by the end of its weight latency, because each has a result buffer of its own.
COMMIT_CYCLES = 64
# an uplink job is issued only while fewer than this many uplink jobs are in flight
UL_CREDIT = structs.WF_UL_BUFFERS
CE_CAUSES = {"NO_SLOT": 0, "LENGTH": 1, "SYMBOL": 2, "LATE": 3, "DISABLED": 4, "GROUP": 5}
DL_CE_DROP_CNT = 0x160
COUNTERS = ["UL_DROP", "UL_FRAMING", "UL_LENGTH", "UL_LONE", "DL_DROP", "MISSING", "UL_SAT",
            "FIFO_DROP", "PIVOT", "TIMEOUT", "SWAP", "CARRY", "RETIRE_UL", "RETIRE_DL"]
DL_COUNTERS = ["DL_FRAMING", "DL_OVERFLOW", "DL_MISSING", "DL_SAT", "DL_FIFO_DROP",
               "DL_PROMOTE", "DL_CANCEL", "KBEST", "KBEST_LINEAR"]
# switch counters that the model may only bound, because an SRS group can count or not
SWITCH_COUNTERS = ("DL_PROMOTE", "DL_CANCEL")
# registers that the model bounds from the retirements and discards of jobs
RANGED = ("RETIRE_UL_CNT", "RETIRE_DL_CNT", "PIVOT_CNT", "TIMEOUT_CNT", "WLAT_MAX", "WLAT_DL_MAX")
STATUS_BITS = ["UL_DROP", "UL_FRAMING", "UL_LENGTH", "UL_LONE", "CE_DROP", "DL_DROP", "MISSING",
               "PIVOT", "TIMEOUT", "FIFO_DROP", "UL_SAT", "CARRY", "SLOT", "DL_FRAMING",
               "DL_OVERFLOW", "DL_MISSING", "DL_FIFO_DROP", "DL_SAT", "KBEST_LINEAR"]
MASK32 = 0xFFFFFFFF

# registers of release 1.1.0, taken from the register map of the interface specification so
# that the model does not follow the header
SPEC_ADDRESSES = {"VERSION": 0x004, "DL_SWITCH": 0x024, "DL_PROMOTE_CNT": 0x194,
                  "DL_CANCEL_CNT": 0x198}
SPEC_RESETS = {"ID": 0x4F4C4D49, "VERSION": 0x00010100, "DL_SWITCH": 0x00000004}

# slot and symbol time
SLOT_MOD = 1 << 16
SYM_TIME_MOD = SYM_PER_SLOT * SLOT_MOD
DL_SWITCH_MAX = SYM_PER_SLOT
# a DL_SWITCH write completing this many cycles or more after the first beat of an occurrence is
# not used by it, and one completing in the first beat's cycle or before it is
DL_SWITCH_WINDOW = 8

# H slots that the groups of one direction may hold at most
UL_H_SLOTS = DL_H_SLOTS = H_SLOTS // 2

# downlink
DL_OCC_SPACING = 24
# the missing event of an occurrence is raised when its first beat leaves the input delay, so a
# soft reset completing fewer than this many cycles after the first beat can drop it
DL_MISSING_EVENT_WINDOW = 32
# the uplink missing event reaches MISSING_CNT fewer than this many cycles after the first beat
MISSING_EVENT_WINDOW = 8
# the weight latency target holds at one CE group per 190 cycles over both directions with
# DL_INFLIGHT at 7 or more
SUSTAINED_GROUP_CYCLES = 190
SUSTAINED_INFLIGHT = 7
# A job frees its H slot no sooner than 13 + G + F + C cycles after it can first issue (sequencer
# document, section Retire time), with G the Gram latency and F the FORM latency that the Gram
# engine and weight formation documents give for the build's antennas and layers, and C at least
# one cycle for a DISCARD. The inversion is left out, so a real job takes longer. The upper bound
# is the model's own: a job publishes no later than DL_WEIGHT_LATENCY cycles after the later of
# its last CE beat and the last uplink CE group posted before it is published, and tests keep
# clear of it.
UNIT_LATENCY = {(64, 16): (185, 196), (8, 2): (25, 60)}
DL_MIN_JOB = 13 + sum(UNIT_LATENCY[(structs.NUM_ANT, structs.NUM_LAYER)]) + 1
DL_WEIGHT_LATENCY = 2000
# A job retires after the COMMIT or DISCARD response that follows its publication or discard.
# The model allows this many cycles for it on top of its own publication bound.
RETIRE_CYCLES = 8
# ingress posts a job, and reports a CE drop, this many cycles after the group's last beat
POST_CYCLES = 4
NEVER = 1 << 60
# counters and status bits that count retirements or discards, each with the cycle of its last
# clear
RETIRE_COUNTS = ("RETIRE_UL", "RETIRE_DL", "PIVOT", "TIMEOUT", "WLAT_MAX", "WLAT_DL_MAX",
                 "STATUS.PIVOT", "STATUS.TIMEOUT")
# capture registers loaded by retirements and discards
JOB_CAPTURES = ("PIVOT_INFO", "TIMEOUT_INFO")



def dl_weights(h_re, h_im, layers, dl_reg, dl_power, pivot_thr=0, pivot_skip=0, group=0):
    """Rows and flags of one downlink job from the bit-accurate model."""
    return dl.dl_weights_for_group(h_re, h_im, layers, dl_reg, dl_power, pivot_thr=pivot_thr,
                                   pivot_skip=pivot_skip, group=group)


def dl_precode(s_re, s_im, rows):
    """Precoded antennas (I and Q, one row per beat) and their saturation for n layer beats."""
    return dl.precode(s_re, s_im, rows)


class RegisterMap:
    """Offsets, fields and reset values read from the register header."""

    def __init__(self, path=HEADER):
        text = Path(path).read_text()
        self.defines = {}
        for name, value in re.findall(r"#define\s+OLM_(\w+)\s+\(?(0x[0-9A-Fa-f]+|\d+)u\)?\s", text):
            self.defines[name] = int(value, 0)
        self.ce_drop_cnt = int(re.search(r"OLM_CE_DROP_CNT\(cause\)\s+\((0x[0-9A-Fa-f]+)u", text)
                               .group(1), 16)
        self.header = dict(self.defines)
        self.defines.update(SPEC_ADDRESSES)
        self.defines.update({f"{name}_RESET": value for name, value in SPEC_RESETS.items()})

    def address(self, name, index=0):
        if name == "CE_DROP_CNT":
            return self.ce_drop_cnt + 4 * index
        if name == "DL_CE_DROP_CNT":
            return DL_CE_DROP_CNT + 4 * index
        if name == "ALLOC_ENTRY":
            group, word = index
            return self.defines["ALLOC_WINDOW"] + 16 * group + 4 * word
        return self.defines[name]

    def counter(self, name):
        return self.address(f"{name}_CNT")

    def status_bit(self, name):
        return STATUS_BITS.index(name)

    def reset(self, name):
        return self.defines.get(f"{name}_RESET", 0)

    def _field(self, name, field_name):
        return self.defines[f"{name}_{field_name}_SHIFT"], self.defines[f"{name}_{field_name}_MASK"]

    def get_field(self, name, field_name, value):
        shift, mask = self._field(name, field_name)
        return (value & mask) >> shift

    def make(self, name, **fields):
        value = 0
        for field_name, field_value in fields.items():
            shift, mask = self._field(name, field_name)
            value |= (int(field_value) << shift) & mask
        return value


def hwcfg():
    """HWCFG of this build: antennas, layers, groups and H slots."""
    return structs.NUM_ANT | structs.NUM_LAYER << 8 | NUM_GROUPS << 16 | H_SLOTS << 24


# window word 3: det in bit 0, mods[k] in bits 9 + 2k to 8 + 2k
ALLOC_WORDS = 4
WORD3_MASK = 0xFF01


def alloc_words(ul_layers=0, dl_layers=0, ul_nvar=0, dl_reg=0, dmrs_mask=0, srs_mask=0,
                det=None, mods=None):
    """Window words of one entry. Word 3 is left out unless det or mods is given, so that
    linear plans keep the allocation writes of release 1.1."""
    words = [ul_layers | dl_layers << 8, ul_nvar | dl_reg << 16, dmrs_mask | srs_mask << 16]
    if det is not None or mods is not None:
        words.append(word3(det or 0, mods or [0] * structs.KBEST_MAX_LAYERS))
    return words


def word3(det, mods):
    word = int(det) & 1
    for k, mod in enumerate(mods):
        word |= (int(mod) & 3) << (8 + 2 * k)
    return word


def _entry(words):
    word3_value = words[3] if len(words) > 3 else 0
    return {
        "ul_layers": min(words[0] & 0x1F, structs.NUM_LAYER),
        "dl_layers": min((words[0] >> 8) & 0x1F, structs.NUM_LAYER),
        "ul_nvar": words[1] & 0xFFFF,
        "dl_reg": words[1] >> 16,
        "dmrs_mask": words[2] & 0x3FFF,
        "srs_mask": (words[2] >> 16) & 0x3FFF,
        "det": word3_value & 1,
        "mods": [(word3_value >> (8 + 2 * k)) & 3 for k in range(structs.KBEST_MAX_LAYERS)],
    }


def dmrs_symbols(mask):
    """The DMRS symbols that count: the two lowest set bits."""
    return [s for s in range(SYM_PER_SLOT) if mask >> s & 1][:2]


@dataclass
class Table:
    valid: bool = False
    slot: int = 0
    entries: list = field(default_factory=lambda: [_entry([0] * ALLOC_WORDS)
                                                   for _ in range(NUM_GROUPS)])


def newer(slot, than):
    """Slot is newer than the other when it is 1 to 32,767 ahead modulo 65,536."""
    return 0 < (slot - than) % SLOT_MOD < SLOT_MOD // 2


def symbol_time(slot, symbol):
    return (SYM_PER_SLOT * slot + symbol) % SYM_TIME_MOD


def at_or_after(t, u):
    """Symbol time t is at or after u within half the symbol range."""
    return (t - u) % SYM_TIME_MOD < SYM_TIME_MOD // 2


class Allocation:
    """The shadow and the tables of the three newest slots, newest first."""

    TABLES = 3

    def __init__(self):
        self.shadow = [[0] * ALLOC_WORDS for _ in range(NUM_GROUPS)]
        self.armed = False
        self.tables = [Table() for _ in range(self.TABLES)]

    @property
    def active(self):
        """The newest valid table, or an invalid one when none is valid."""
        for table in self.tables:
            if table.valid:
                return table
        return self.tables[0]

    def causes_boundary(self, slot):
        active = self.active
        return not active.valid or newer(slot, active.slot)

    def write(self, group, word, data):
        if group < NUM_GROUPS and word < ALLOC_WORDS:
            if word == 0:
                ul_layers = min(data & 0x1F, structs.NUM_LAYER)
                dl_layers = min((data >> 8) & 0x1F, structs.NUM_LAYER)
                data = ul_layers | dl_layers << 8
            elif word == 2:
                data &= 0x3FFF3FFF
            elif word == 3:
                data &= WORD3_MASK
            self.shadow[group][word] = data & MASK32

    def read(self, group, word):
        if group < NUM_GROUPS and word < ALLOC_WORDS:
            return self.shadow[group][word]
        return 0

    def boundary(self, slot):
        """Returns 'swap' or 'carry'."""
        if self.armed:
            entries = [_entry(words) for words in self.shadow]
            self.armed = False
            kind = "swap"
        else:
            entries = self.active.entries
            kind = "carry"
        self.tables = [Table(True, slot, entries)] + self.tables[:self.TABLES - 1]
        return kind

    def table(self, slot):
        for table in self.tables:
            if table.valid and table.slot == slot:
                return table
        return None


@dataclass
class Version:
    slot: int
    idx: int

    def key(self):
        return (self.slot, self.idx)


@dataclass
class Job:
    group: int
    version: Version
    symbol: int
    cycle_last: int
    result: dict
    layers: int
    release: int | None = None
    # the latest release, when the reader fell back before the hold could have started: NEVER
    # until it reaches the group again, None while it is the release above
    release_latest: int | None = None
    guarded: bool = False
    # the version that the data of its DMRS symbol need, which a hold keeps for them
    kept: Version | None = None
    state: str = "published"
    publish_by: int = 0
    uncertain: bool = False
    cycle_first: int = 0
    hold_high: int = 0
    epoch: int = 0
    timeout: int = 0
    issue_low: int = 0
    issue_high: int = 0
    retire_low: int = 0
    retire_high: int = 0
    unheld_end: int = 0
    unheld_retire: int = 0
    paced: bool = True

    @property
    def kbest(self):
        return self.result["kbest"]


@dataclass(eq=False)
class Occurrence:
    slot: int
    symbol: int
    group: int
    first_cycle: int
    layers: int
    version: Version | None
    request_cycle: int | None
    outcome: str = "missing"
    job: Job | None = None
    reason: str = ""
    outputs: list = field(default_factory=list)
    mods: list = field(default_factory=lambda: [0] * structs.KBEST_MAX_LAYERS)
    clear: bool = False
    next_group: int = 0


@dataclass(eq=False)
class Expected:
    slot: int
    symbol: int
    subc: int
    last: bool
    cycle: int
    occurrence: Occurrence
    y_re: np.ndarray
    y_im: np.ndarray
    epoch: int
    x: dict | None = None

    @property
    def key(self):
        return (self.slot, self.symbol, self.subc)


@dataclass(eq=False)
class DlJob:
    group: int
    slot: int
    symbol: int
    cycle_first: int
    cycle_last: int
    layers: int
    result: dict
    uncertain: bool = False
    publish_low: int = 0
    publish_high: int = 0
    issue_from: int = 0
    epoch: int = 0

    @property
    def published(self):
        """False when PIVOT.SKIP discards the weights, so the version never loads."""
        return self.result["published"]

    @property
    def tag(self):
        """The version: slot and symbol of the SRS."""
        return (self.slot, self.symbol)

    @property
    def ver(self):
        """m_dl_ant_tuser.ver of outputs that use this job's weights."""
        return self.slot << structs.SYM_W | self.symbol


def ce_drop_info(code, group, direction):
    return code | (group & 0x7F) << 8 | direction << 15


def pivot_info(group, direction):
    return (group & 0x7F) | direction << 15


def strobe_mask(strb):
    return sum(0xFF << (8 * b) for b in range(4) if strb >> b & 1)


def switch_written(old, data, mask):
    """DL_SWITCH after a write: a field of 0 or above 14 leaves it unchanged."""
    value = ((old & ~mask) | (data & mask)) & 0xF
    return value if 1 <= value <= DL_SWITCH_MAX else old


@dataclass
class Retirement:
    """A job's retirement or a publication's discard, somewhere in cycles low to high. It counts
    in a register when it comes at or after the register's last clear, and before the datapath
    reset at end (None while the datapath has not been reset since)."""
    direction: int
    low: int
    high: int
    certain: bool
    end: int | None
    post: int = 0
    pivot: bool = False
    group: int = 0

    def counts(self, since):
        """(certainly, possibly) in a register last cleared in cycle since."""
        end = NEVER if self.end is None else self.end
        possible = self.low < NEVER and max(self.low, since) <= min(self.high, end)
        certain = (possible and self.certain and self.low >= since and self.high < NEVER
                   and self.high <= end)
        return certain, possible

    def latency(self):
        """Lowest and highest WLAT value: from the post handshake to the retirement, both
        included, at most 0xFFFF."""
        return DL_MIN_JOB + 1, min(self.high - self.post + 1, 0xFFFF)


@dataclass(eq=False)
class DlVersion:
    """One counted SRS group: the version of its job, compared by identity."""
    job: DlJob
    counted: int

    @property
    def time(self):
        return symbol_time(self.job.slot, self.job.symbol)

    def __repr__(self):
        return f"DlVersion(slot {self.job.slot}, symbol {self.job.symbol}, counted {self.counted})"


@dataclass(eq=False)
class DlOccurrence:
    slot: int
    symbol: int
    group: int
    first_cycle: int
    layers: int
    outcome: str = "missing"
    candidates: list = field(default_factory=list)
    allow_missing: bool = False
    reason: str = ""
    outputs: list = field(default_factory=list)
    fetch: bool = False
    required: list = field(default_factory=list)
    promoted: bool = False


@dataclass(eq=False)
class DlExpected:
    slot: int
    symbol: int
    subc: int
    half: int
    last: bool
    cycle: int
    occurrence: DlOccurrence
    s_re: np.ndarray
    s_im: np.ndarray
    epoch: int

    @property
    def key(self):
        return (self.slot, self.symbol, self.subc, self.half)


class TopModel:
    """Transaction-level model of olm_top at its ports.

    Events are fed in cycle order (the cycle is the testbench tick in which a beat is presented
    or an APB transfer completes). Timing inside the block is not modelled: an occurrence whose
    weights may or may not be loaded in time is marked 'either', and the scoreboard accepts both
    outcomes for it.
    """

    def __init__(self, regmap=None, merge_states=True):
        self.map = regmap or RegisterMap()
        self.merge_states = merge_states
        self.alloc = Allocation()
        self.regs = {}
        self.counters = {name: 0 for name in COUNTERS}
        self.ce_drop_counts = [0] * len(CE_CAUSES)
        self.dl_ce_drop_counts = [0] * len(CE_CAUSES)
        self.status = 0
        self.ce_drop_info = 0
        self.expected = []
        self.occurrences = []
        self.ce_groups = []
        self.jobs = []
        self.uncertain_jobs = 0
        self.dl_expected = []
        self.dl_occurrences = []
        self.dl_jobs = []
        self.dl_holders = []
        self.dl_ov_info = None
        self.dl_cause_open = 0
        self.no_slot_open = [0, 0]
        self.uncertain_dl_jobs = 0
        self.boundaries = []
        self.switch_events = []
        self.soft_resets = []
        self.switch_writes = []
        self.switch_applied = 0
        self.epoch = 0
        self.log = []
        self.retirements = []
        self.discards = []
        self.reports = []
        self.cleared = {}
        self._system_reset(0)

    # registers

    def _system_reset(self, cycle):
        self.reports = []
        self.regs = {
            "CTRL": self.map.reset("CTRL") & ~0x3,
            "PIVOT": self.map.reset("PIVOT"),
            "HOLD_TIMEOUT": self.map.reset("HOLD_TIMEOUT"),
            "DL_INFLIGHT": self.map.reset("DL_INFLIGHT"),
            "DL_POWER": self.map.reset("DL_POWER"),
            "DL_SWITCH": SPEC_RESETS["DL_SWITCH"],
            "LLR_CLIP": structs.LLR_CLIP_RESET,
            "IRQ_EN": 0,
        }
        # the log runs on through rst_n, for the outputs of beats that came before it
        self.llr_clip_log = getattr(self, "llr_clip_log", []) + [(cycle, self.regs["LLR_CLIP"])]
        self.counters = {name: 0 for name in COUNTERS + DL_COUNTERS}
        self.switch_open = {name: 0 for name in SWITCH_COUNTERS}
        self.ce_drop_counts = [0] * len(CE_CAUSES)
        self.dl_ce_drop_counts = [0] * len(CE_CAUSES)
        self.uncertain_jobs = 0
        self.uncertain_dl_jobs = 0
        self.dl_ov_info = 0
        self.dl_cause_open = 0
        self.no_slot_open = [0, 0]
        self.dl_inflight_log = [(cycle, self.regs["DL_INFLIGHT"])]
        self.status = 0
        self.ce_drop_info = 0
        self.alloc = Allocation()
        self.counters_since = cycle
        self.rst_low = False
        self.datapath_reset_until = cycle
        self._datapath_reset(cycle)
        self.retirements = []
        self.discards = []
        self.reports = []
        self.cleared = {name: cycle for name in RETIRE_COUNTS + ("MISSING",)}

    def _datapath_reset(self, cycle):
        """Jobs in flight are forgotten, so those that cannot have retired by this cycle never
        do, and a CE drop not yet reported is lost."""
        self._report(cycle)
        self.reports = []
        if self.epoch:
            retirements, discards = self._epoch_events(cycle)
            self.retirements += retirements
            self.discards += discards
        self.epoch += 1
        self.store = {}
        self.jobs_live = []
        self.epoch_jobs = []
        self.ul_holders = []
        self.ce_current = None
        self.ce_after_last = True
        self.wait_half0 = True
        self.unchecked_next = True
        self.previous_beat = None
        self.pending_half0 = None
        self.length_count = None
        self.awaited = 0
        self.awaited_cycle = cycle + 2
        self.occurrence = None
        self.reader_position = None
        self.dp_reset_cycle = cycle

        # downlink ingress, precoder and bank; every group's versions are cleared
        self.dl_live = []
        self.dl_holders = []
        self.dl_unchecked = True
        self.dl_previous = None
        self.dl_accepted_cycle = None
        self.dl_occurrence = None
        self.dl_last_fetch = None
        self.dl_states = {}

    @property
    def enable(self):
        return bool(self.regs["CTRL"] & 1)

    @property
    def n_prb(self):
        return (self.regs["CTRL"] >> 16) & 0x1FF

    @property
    def n_groups(self):
        return -(-self.n_prb // PRB_PER_GROUP)

    @property
    def last_group(self):
        return (max(self.n_prb, 1) - 1) // PRB_PER_GROUP

    def _event(self, name, count=1):
        if name in self.counters:
            self.counters[name] = min(MASK32, self.counters[name] + count)
        if name in STATUS_BITS:
            self.status |= 1 << STATUS_BITS.index(name)

    def apb_write(self, cycle, addr, data, strb=0xF):
        """A write whose completion cycle is cycle."""
        addr &= 0xFFC
        mask = strobe_mask(strb)
        m = self.map
        self._report(cycle - 1)
        if addr == m.address("CTRL"):
            old = self.regs["CTRL"]
            new = (old & ~mask) | (data & mask)
            n_prb = (new >> 16) & 0x1FF
            if n_prb == 0 or n_prb > structs.MAX_PRB:
                new = (new & ~0x01FF0000) | (old & 0x01FF0000)
            soft = bool(data & mask & 0x2)
            self.regs["CTRL"] = new & 0x01FF0001
            if soft:
                self._datapath_reset(cycle)
                self.datapath_reset_until = cycle + SOFT_RST_CYCLES + 1
                self.soft_resets.append(cycle)
                self.log.append((cycle, "soft reset"))
        elif addr == m.address("PIVOT"):
            self.regs["PIVOT"] = ((self.regs["PIVOT"] & ~mask) | (data & mask)) & 0x80FFFFFF
        elif addr == m.address("HOLD_TIMEOUT"):
            self.regs["HOLD_TIMEOUT"] = ((self.regs["HOLD_TIMEOUT"] & ~mask) | (data & mask)) & 0xFFFFFF
        elif addr == m.address("STATUS"):
            self.status &= ~(data & mask)
            for name in ("PIVOT", "TIMEOUT"):
                if (data & mask) >> STATUS_BITS.index(name) & 1:
                    self.cleared[f"STATUS.{name}"] = cycle
        elif addr == m.address("IRQ_EN"):
            self.regs["IRQ_EN"] = ((self.regs["IRQ_EN"] & ~mask) | (data & mask)) & \
                ((1 << len(STATUS_BITS)) - 1)
        elif addr == m.address("DL_INFLIGHT"):
            value = ((self.regs["DL_INFLIGHT"] & ~mask) | (data & mask)) & 0x1F
            self.regs["DL_INFLIGHT"] = min(value, H_SLOTS)
            self.dl_inflight_log.append((cycle, self.regs["DL_INFLIGHT"]))
        elif addr == m.address("DL_POWER"):
            self.regs["DL_POWER"] = ((self.regs["DL_POWER"] & ~mask) | (data & mask)) & 0xFFFF
        elif addr == m.address("DL_SWITCH"):
            self.regs["DL_SWITCH"] = switch_written(self.regs["DL_SWITCH"], data, mask)
            self.switch_applied += 1
        elif addr == m.address("LLR_CLIP"):
            value = ((self.regs["LLR_CLIP"] & ~mask) | (data & mask)) & structs.LLR_CLIP_RESET
            self.regs["LLR_CLIP"] = value
            self.llr_clip_log.append((cycle, value))
        elif addr == m.address("ALLOC_CTRL"):
            if data & mask & 1:
                self.alloc.armed = True
        elif m.address("ALLOC_WINDOW") <= addr < m.address("ALLOC_WINDOW") + 16 * NUM_GROUPS:
            offset = addr - m.address("ALLOC_WINDOW")
            group, word = offset // 16, (offset % 16) // 4
            old = self.alloc.read(group, word)
            self.alloc.write(group, word, (old & ~mask) | (data & mask))
        elif m.counter("UL_DROP") <= addr <= m.counter("RETIRE_DL"):
            if strb:
                name = COUNTERS[(addr - m.counter("UL_DROP")) // 4]
                self.counters[name] = 0
                if name in self.cleared:
                    self.cleared[name] = cycle
        elif addr in (m.address("WLAT_MAX"), m.address("WLAT_DL_MAX")):
            if strb:
                self.cleared["WLAT_MAX" if addr == m.address("WLAT_MAX") else "WLAT_DL_MAX"] = cycle
        elif m.address("CE_DROP_CNT", 0) <= addr < m.address("CE_DROP_CNT", len(CE_CAUSES)):
            if strb:
                self.ce_drop_counts[(addr - m.address("CE_DROP_CNT", 0)) // 4] = 0
                if addr == m.address("CE_DROP_CNT", CE_CAUSES["NO_SLOT"]):
                    self.no_slot_open[0] = 0
        elif m.address("DL_CE_DROP_CNT", 0) <= addr < m.address("DL_CE_DROP_CNT", len(CE_CAUSES)):
            if strb:
                self.dl_ce_drop_counts[(addr - m.address("DL_CE_DROP_CNT", 0)) // 4] = 0
                if addr == m.address("DL_CE_DROP_CNT", CE_CAUSES["NO_SLOT"]):
                    self.no_slot_open[1] = 0
        elif addr in [m.counter(name) for name in DL_COUNTERS]:
            if strb:
                name = DL_COUNTERS[[m.counter(n) for n in DL_COUNTERS].index(addr)]
                self.counters[name] = 0
                if name in self.switch_open:
                    self.switch_open[name] = 0

    def register(self, name):
        """Expected value of a register that the model tracks, None where it depends on timing."""
        if name in ("CTRL", "PIVOT", "HOLD_TIMEOUT", "IRQ_EN", "DL_INFLIGHT", "DL_POWER",
                    "DL_SWITCH", "LLR_CLIP"):
            return self.regs[name]
        if name[:-4] in self.switch_open and self.switch_open[name[:-4]]:
            return None
        if name in RANGED:
            low, high = self.register_range(name)
            return low if low == high else None
        if name == "DL_OV_INFO":
            return self.dl_ov_info
        if name == "STATUS":
            return self.status_bits()[0]
        if name == "IRQ_PENDING":
            return self.status_bits()[0] & self.regs["IRQ_EN"]
        if name == "ALLOC_CTRL":
            return int(self.alloc.armed)
        if name == "CE_DROP_INFO":
            return self._reported()[1]
        if name == "MISSING_CNT":
            low, high = self.missing_range()
            return low if low == high else None
        if name in JOB_CAPTURES:
            choices = self.register_choices(name)
            return next(iter(choices)) if len(choices) == 1 else None
        if name.endswith("_CNT") and name[:-4] in self.counters:
            return self.counters[name[:-4]]
        if name == "HWCFG":
            return hwcfg()
        if name in ("ID", "VERSION"):
            return SPEC_RESETS[name]
        return None

    def register_range(self, name):
        """Lowest and highest value of a counter that the model can only bound."""
        if name[:-4] in self.switch_open:
            low = self.counters[name[:-4]]
            return low, min(MASK32, low + self.switch_open[name[:-4]])
        if name in RANGED:
            return self._retire_range(name)
        if name == "MISSING_CNT":
            return self.missing_range()
        value = self.register(name)
        return value, value

    def ce_drop_range(self, direction, cause):
        """Lowest and highest CE_DROP_CNT (direction 0) or DL_CE_DROP_CNT (direction 1) of a
        cause, with the drops reported so far. A group that may have found no H slot can add
        one to NO_SLOT."""
        counts = self.dl_ce_drop_counts if direction else self.ce_drop_counts
        low = counts[CE_CAUSES[cause]]
        high = low + (self.no_slot_open[direction] if cause == "NO_SLOT" else 0)
        return low, min(MASK32, high)

    def status_bits(self):
        """STATUS as far as the model knows it, and the mask of the bits it cannot tell."""
        retirements, discards = self._retire_events()
        status, unknown = self._reported()[0], 0
        for name, events in (("PIVOT", [event for event in retirements if event.pivot]),
                             ("TIMEOUT", discards)):
            low, high = self._count(events, self.cleared[f"STATUS.{name}"])
            bit = 1 << STATUS_BITS.index(name)
            if low:
                status |= bit
            elif high:
                unknown |= bit
        return status, unknown

    def register_choices(self, name):
        """The values that PIVOT_INFO or TIMEOUT_INFO can hold: the capture of whichever event
        may have come last, and the reset value while no event has certainly come."""
        retirements, discards = self._retire_events()
        if name == "PIVOT_INFO":
            events = [(event, pivot_info(event.group, event.direction))
                      for event in retirements if event.pivot]
        elif name == "TIMEOUT_INFO":
            events = [(event, event.group & 0x7F) for event in discards]
        else:
            raise KeyError(name)
        since = self.counters_since
        marks = [event.counts(since) for event, _ in events]
        choices = set()
        for index, (event, value) in enumerate(events):
            if not marks[index][1]:
                continue
            # an event that certainly comes later rules this one out; uplink jobs retire in
            # their post order, which is the order of the list
            later = any(marks[other][0] and (
                        other_event.low > event.high
                        or (other > index and other_event.direction == event.direction == 0))
                        for other, (other_event, _) in enumerate(events) if other != index)
            if not later:
                choices.add(value)
        if not any(certain for certain, _ in marks):
            choices.add(0)
        return choices

    def missing_range(self, resolved=None):
        """Lowest and highest MISSING_CNT: one count per missing uplink occurrence since rst_n
        and the last clear. An occurrence that may be missing, a soft reset completing 1 to 7
        cycles after the first beat, and a clear in the same window leave the count open."""
        resolved = resolved or {}
        clear = self.cleared["MISSING"]
        low = high = 0
        for occ in self.occurrences:
            if occ.first_cycle < self.counters_since:
                continue
            outcome = resolved.get(occ, occ.outcome)
            if outcome in ("zero", "weights"):
                continue
            if occ.first_cycle + MISSING_EVENT_WINDOW <= clear:
                continue
            certain = outcome == "missing" and occ.first_cycle >= clear
            if any(0 < reset - occ.first_cycle < MISSING_EVENT_WINDOW
                   for reset in self.soft_resets):
                certain = False
            low += certain
            high += 1
        return min(MASK32, low), min(MASK32, high)

    # retirements and discards

    def _epoch_events(self, end=None):
        """Retirements and discards of the jobs since the last datapath reset, which comes at
        end, or has not come when end is None.

        The bounds of the uplink jobs come from the hold chain.
        """
        self._hold_chain()
        self._dl_chain()
        retirements, discards = [], []
        for job in self.epoch_jobs:
            timeout = job.timeout
            if job.result["published"] and job.state != "published":
                discards.append(Retirement(0, job.cycle_last + timeout - 1,
                                           job.hold_high + timeout,
                                           job.state == "timeout" and not job.uncertain, end,
                                           group=job.group))
            retirements.append(Retirement(0, job.retire_low, job.retire_high, not job.uncertain,
                                          end, job.cycle_last + POST_CYCLES,
                                          bool(job.result["pivot_flag"]), job.group))
        for job in self.dl_live:
            if job.issue_from >= NEVER:
                low = high = NEVER
            else:
                low, high = job.issue_from + DL_MIN_JOB, job.publish_high + RETIRE_CYCLES
            retirements.append(Retirement(1, low, high, not job.uncertain, end,
                                          job.cycle_last + POST_CYCLES,
                                          bool(job.result["pivot_flag"]), job.group))
        return retirements, discards

    def _retire_events(self):
        retirements, discards = self._epoch_events()
        return self.retirements + retirements, self.discards + discards

    @staticmethod
    def _count(events, since):
        low = high = 0
        for event in events:
            certain, possible = event.counts(since)
            low += certain
            high += possible
        return min(MASK32, low), min(MASK32, high)

    def _retire_range(self, name):
        retirements, discards = self._retire_events()
        if name == "TIMEOUT_CNT":
            return self._count(discards, self.cleared["TIMEOUT"])
        if name == "PIVOT_CNT":
            return self._count([event for event in retirements if event.pivot],
                               self.cleared["PIVOT"])
        direction = int("DL" in name)
        events = [event for event in retirements if event.direction == direction]
        if name.startswith("RETIRE"):
            return self._count(events, self.cleared[name[:-4]])
        low = high = 0
        for event in events:
            certain, possible = event.counts(self.cleared[name])
            latency_low, latency_high = event.latency()
            if certain:
                low = max(low, latency_low)
            if possible:
                high = max(high, latency_high)
        return low, high

    # CE drop reports

    def _reported(self):
        """STATUS and CE_DROP_INFO with the drops still to be reported."""
        status, info = self.status, self.ce_drop_info
        for _, code, group, direction, _ in self.reports:
            if code in ("KBEST", "OPEN"):
                continue
            if code == "KBEST_LINEAR":
                status |= 1 << STATUS_BITS.index("KBEST_LINEAR")
                continue
            status |= 1 << STATUS_BITS.index("CE_DROP")
            info = ce_drop_info(code, group, direction)
        return status, info

    def _report(self, cycle):
        """Counts the CE drops reported up to the end of the cycle."""
        due = [report for report in self.reports if report[0] <= cycle]
        if not due:
            return
        self.reports = [report for report in self.reports if report[0] > cycle]
        for _, code, group, direction, open_cause in due:
            if code in ("KBEST", "KBEST_LINEAR"):
                self._event(code)
                continue
            if code == "OPEN":
                self.no_slot_open[direction] += 1
                continue
            counts = self.dl_ce_drop_counts if direction else self.ce_drop_counts
            counts[code] = min(MASK32, counts[code] + 1)
            self.ce_drop_info = ce_drop_info(code, group, direction)
            self._event("CE_DROP")
            self.dl_cause_open += open_cause

    def rst(self, cycle, level):
        if not level:
            self._system_reset(cycle)
            self.rst_low = True
            self.log.append((cycle, "rst_n low"))
        else:
            self.rst_low = False
            self.datapath_reset_until = cycle + RST_SYNC_CYCLES
            self.awaited_cycle = cycle + RST_SYNC_CYCLES + 2
            self.log.append((cycle, "rst_n high"))

    def in_reset(self, cycle):
        return self.rst_low or cycle < self.datapath_reset_until

    # required weight version

    def required_version(self, slot, symbol, group):
        table = self.alloc.table(slot)
        if table is not None:
            before = [s for s in dmrs_symbols(table.entries[group]["dmrs_mask"]) if s < symbol]
            if before:
                return Version(slot, len(before) - 1)
        prev = self.alloc.table((slot - 1) % SLOT_MOD)
        if prev is not None:
            symbols = dmrs_symbols(prev.entries[group]["dmrs_mask"])
            if symbols:
                return Version(prev.slot, len(symbols) - 1)
        return None

    # channel-estimate stream

    def ce_beat(self, cycle, user, data, last):
        if self.in_reset(cycle):
            return
        tags = structs.ce_user_t.unpack(user)
        if self.ce_after_last or self.ce_current is None:
            self.ce_current = {"cycle_first": cycle, "tags": tags, "beats": [], "disabled": False,
                               "table": None}
            self._ce_first(self.ce_current)
        group = self.ce_current
        group["beats"].append(data)
        if not self.enable:
            group["disabled"] = True
        self.ce_after_last = bool(last)
        if last:
            group["cycle_last"] = cycle
            self._ce_end(group)
            self.ce_current = None

    def _ce_first(self, group):
        # the table and the hold timeout are taken when the group starts
        group["table"] = self.alloc.table(group["tags"]["slot"])
        group["hold_timeout"] = self.regs["HOLD_TIMEOUT"]

        # eight groups of the group's direction holding H slots drop it for NO_SLOT, and
        # eight that may still hold one leave the outcome open
        now = group["cycle_first"]
        holders = self.dl_holders if group["tags"]["dir"] else self.ul_holders
        certain, possible = self._holding(holders, now)
        limit = DL_H_SLOTS if group["tags"]["dir"] else UL_H_SLOTS
        group["no_slot"] = certain >= limit
        group["slot_uncertain"] = not group["no_slot"] and possible >= limit
        if group["slot_uncertain"] and not group["tags"]["dir"] and self._steady_uplink(now):
            group["slot_uncertain"] = False
        if not group["no_slot"]:
            group["holder"] = {"first": now, "free_low": None, "free_high": None, "job": None,
                               "certain": not group["slot_uncertain"]}
            holders.append(group["holder"])

    def _holding(self, holders, cycle):
        """Groups of one direction that certainly and that possibly hold an H slot in this cycle.
        A slot comes free when its job retires or its group's drop is reported."""
        self._hold_chain()
        self._dl_chain()
        certain = possible = 0
        for holder in holders:
            if holder["first"] > cycle:
                continue
            job = holder["job"]
            if job is None:
                low, high = holder["free_low"], holder["free_high"]
            elif isinstance(job, DlJob):
                low, high = job.issue_from + DL_MIN_JOB, job.publish_high + RETIRE_CYCLES
            else:
                low, high = job.retire_low, job.retire_high
            if holder["certain"] and (low is None or low >= cycle):
                certain += 1
            if high is None or high >= cycle:
                possible += 1
        return certain, possible

    def _ce_end(self, ce):
        tags = ce["tags"]
        table = ce["table"]
        cause = None
        if ce["disabled"]:
            cause = "DISABLED"
        elif tags["group"] >= self.n_groups:
            cause = "GROUP"
        elif table is None:
            cause = "LATE"
        else:
            entry = table.entries[tags["group"]]
            if tags["dir"]:
                symbols = [s for s in range(SYM_PER_SLOT) if entry["srs_mask"] >> s & 1]
                layers = entry["dl_layers"]
            else:
                symbols = dmrs_symbols(entry["dmrs_mask"])
                layers = entry["ul_layers"]
            if tags["symbol"] not in symbols:
                cause = "SYMBOL"
            elif layers == 0 or len(ce["beats"]) != 2 * layers:
                cause = "LENGTH"
        if ce["no_slot"] and cause != "DISABLED":
            cause = "NO_SLOT"
        record = dict(ce, cause=cause)
        self.ce_groups.append(record)
        holder = ce.get("holder")
        if ce["slot_uncertain"] and cause != "DISABLED":
            self.reports.append((ce["cycle_last"] + POST_CYCLES, "OPEN", tags["group"],
                                 tags["dir"], 0))
        if cause is not None:
            self.reports.append((ce["cycle_last"] + POST_CYCLES, CE_CAUSES[cause], tags["group"],
                                 tags["dir"], int(ce["slot_uncertain"] and tags["dir"])))
            self.log.append((ce["cycle_last"], f"CE dropped {cause} {tags}"))
            if holder is not None:
                holder["free_low"] = holder["free_high"] = ce["cycle_last"] + POST_CYCLES
            return
        if tags["dir"]:
            self._dl_job(ce, table.entries[tags["group"]], holder)
            return

        # an accepted uplink group becomes a job
        entry = table.entries[tags["group"]]
        layers = entry["ul_layers"]
        h_re, h_im = self._ce_matrix(ce["beats"], layers)
        pivot = self.regs["PIVOT"]
        det = entry["det"] and layers <= structs.KBEST_MAX_LAYERS
        result = chain.weights_for_group(h_re, h_im, layers, entry["ul_nvar"],
                                         pivot_thr=pivot & 0xFFFFFF, pivot_skip=pivot >> 31,
                                         group=tags["group"], det=det)
        if entry["det"]:
            kind = "KBEST" if det else "KBEST_LINEAR"
            self.reports.append((ce["cycle_last"] + POST_CYCLES, kind, tags["group"], 0, 0))
        idx = dmrs_symbols(entry["dmrs_mask"]).index(tags["symbol"])
        job = Job(tags["group"], Version(tags["slot"], idx), tags["symbol"], ce["cycle_last"],
                  result, layers, cycle_first=ce["cycle_first"], timeout=ce["hold_timeout"])
        # a reader at the group or a higher one in the DMRS symbol, or past that symbol, releases
        # the hold at once, and so does a group whose data before the DMRS have no stored version
        # to protect
        before = self.required_version(tags["slot"], tags["symbol"], tags["group"])
        job.kept = before
        job.guarded = before is not None and self._latest_job(tags["group"], before) is not None
        if not job.guarded or self._reached(self.reader_position, job):
            job.release = ce["cycle_last"]
        job.uncertain = ce["slot_uncertain"]
        job.epoch = self.epoch
        job.paced = self._uplink_paced(ce["cycle_first"])
        self.jobs.append(job)
        self.epoch_jobs.append(job)
        if holder is not None:
            holder["job"] = job
        if job.uncertain:
            self.uncertain_jobs += 1
        if result["published"]:
            self.store.setdefault(tags["group"], []).append(job)
            self.jobs_live.append(job)

    # downlink jobs

    def _dl_job(self, ce, entry, holder):
        tags = ce["tags"]
        layers = entry["dl_layers"]
        h_re, h_im = self._ce_matrix(ce["beats"], layers)
        pivot = self.regs["PIVOT"]
        result = dl_weights(h_re, h_im, layers, entry["dl_reg"], self.regs["DL_POWER"],
                            pivot_thr=pivot & 0xFFFFFF, pivot_skip=pivot >> 31,
                            group=tags["group"])
        job = DlJob(tags["group"], tags["slot"], tags["symbol"], ce["cycle_first"],
                    ce["cycle_last"], layers, result, uncertain=ce["slot_uncertain"],
                    epoch=self.epoch)
        if holder is not None:
            holder["job"] = job
        self.dl_jobs.append(job)
        self.dl_live.append(job)
        if job.uncertain:
            self.uncertain_dl_jobs += 1
        self.log.append((ce["cycle_last"], f"downlink job {tags}"))
        self._count_srs(ce["cycle_last"], job, certain=not job.uncertain)

    # downlink versions

    def dl_version_states(self, group):
        """The (current, pending) pairs that the group can be in, one unless an SRS group may
        have been dropped for NO_SLOT."""
        return self.dl_states.get(group, [(None, None)])

    def _switch_count(self, name, flags, cycle, group):
        if not any(flags):
            return
        if all(flags):
            self.counters[name] = min(MASK32, self.counters[name] + 1)
        else:
            self.switch_open[name] += 1
        self.switch_events.append((cycle, name, group, all(flags)))

    def _count_srs(self, cycle, job, certain):
        """The last CE beat of a counted SRS group makes its version pending."""
        version = DlVersion(job, cycle)
        states = self.dl_version_states(job.group)
        cancels = [pending is not None for _, pending in states]
        counted = [(current, version) for current, _ in states]
        if certain:
            self._switch_count("DL_CANCEL", cancels, cycle, job.group)
        else:
            # the group may have been dropped for NO_SLOT, so both branches stay
            counted = states + counted
            if any(cancels):
                self.switch_open["DL_CANCEL"] += 1
                self.switch_events.append((cycle, "DL_CANCEL", job.group, False))
        self.dl_states[job.group] = self._merged(counted)

    def _merged(self, states):
        """The states with every repeated (current, pending) pair left out, first ones kept.

        A state is read only through its two versions, so equal pairs lead to equal outcomes.
        Without the merge a run of SRS groups that may be dropped for NO_SLOT doubles the list
        with every group.
        """
        if not self.merge_states:
            return list(states)
        return list({(id(current), id(pending)): (current, pending)
                     for current, pending in states}.values())

    def _promote(self, cycle, slot, symbol, group):
        """A pending version whose activation is at or before the occurrence's symbol becomes
        current."""
        t = symbol_time(slot, symbol)
        switches = self._switch_values(cycle)
        states = self.dl_version_states(group)
        flags = []
        promoted = []
        for current, pending in states:
            dues = {pending is not None and at_or_after(t, (pending.time + switch) % SYM_TIME_MOD)
                    for switch in switches}
            for due in sorted(dues):
                flags.append(due)
                promoted.append((pending, None) if due else (current, pending))
        self._switch_count("DL_PROMOTE", flags, cycle, group)
        self.dl_states[group] = self._merged(promoted)
        return any(flags)

    def plan_switch_writes(self, writes):
        """The DL_SWITCH writes of the run, (completion cycle, data, strobes) in order, so that an
        occurrence can see a write that completes up to 7 cycles after its first beat."""
        self.switch_writes = sorted(writes, key=lambda write: write[0])
        self.switch_applied = 0

    def _switch_values(self, cycle):
        """DL_SWITCH values that an occurrence whose first beat is presented in cycle can use."""
        value = self.regs["DL_SWITCH"]
        values = [value]
        for write_cycle, data, strb in self.switch_writes[self.switch_applied:]:
            if write_cycle - cycle >= DL_SWITCH_WINDOW:
                break
            value = switch_written(value, data, strobe_mask(strb))
            if write_cycle <= cycle:
                values = [value]
            else:
                values.append(value)
        return set(values)

    def _steady_uplink(self, cycle):
        """True when an uplink group starting in this cycle finds an H slot by the weight latency
        rule alone: the uplink CE groups of the weight latency before it started at least 190
        cycles apart, whatever downlink groups came between them, and every uplink job that may
        still hold a slot publishes within the weight latency of its own last CE beat, so none
        was held. The specification gives the slot only at one CE group per 190 cycles over both
        directions, so with downlink groups between the uplink ones this is the testbench's
        assumption."""
        self._hold_chain()
        if not self._uplink_paced(cycle):
            return False
        return all(job.publish_by <= job.cycle_last + WEIGHT_LATENCY
                   for job in self.epoch_jobs if job.retire_high >= cycle)

    def _uplink_paced(self, cycle):
        """True when the uplink CE groups that started in the weight latency before this cycle,
        and one starting in it, are at least 190 cycles apart."""
        since = cycle - WEIGHT_LATENCY - COMMIT_CYCLES
        starts = sorted(group["cycle_first"] for group in self.ce_groups
                        if since <= group["cycle_first"] < cycle and not group["tags"]["dir"])
        starts.append(cycle)
        return all(b - a >= SUSTAINED_GROUP_CYCLES for a, b in zip(starts, starts[1:]))

    def _sustained(self, job):
        """True when the CE groups around the job keep to the sustained rate, so that its weights
        are committed within the weight latency of its last CE beat."""
        if self._inflight_at(job.cycle_last) < SUSTAINED_INFLIGHT:
            return False
        low, high = job.cycle_last - WEIGHT_LATENCY, job.cycle_last + WEIGHT_LATENCY
        starts = sorted(other.cycle_first for other in self.jobs + self.dl_jobs
                        if low <= other.cycle_last <= high)
        return all(b - a >= SUSTAINED_GROUP_CYCLES for a, b in zip(starts, starts[1:]))

    def _inflight_at(self, cycle):
        value = 0
        for changed, new_value in self.dl_inflight_log:
            if changed <= cycle:
                value = new_value
        return value

    def _loaded(self, job, cycle):
        """'weights', 'missing' or 'either' for the fetch of a job's version at a first beat."""
        if not job.published:
            return "missing"
        self._dl_chain()
        if job.issue_from > max(cycle, job.cycle_last):
            return "missing"
        if self._sustained(job):
            bound = job.issue_from + WEIGHT_LATENCY
        else:
            bound = job.publish_high
        return "weights" if cycle >= bound else "either"

    @staticmethod
    def _ce_matrix(beats, layers):
        h_re = np.zeros((structs.NUM_ANT, layers), dtype=np.int64)
        h_im = np.zeros((structs.NUM_ANT, layers), dtype=np.int64)
        beat = structs.ANT_PER_BEAT
        for index, word in enumerate(beats):
            re_part, im_part = formats.unpack_cplx16(word, beat)
            rows = slice(beat * (index % 2), beat * (index % 2) + beat)
            h_re[rows, index // 2] = re_part
            h_im[rows, index // 2] = im_part
        return h_re, h_im

    def _dl_chain(self):
        """Commit bounds of the downlink jobs since the datapath reset.

        Downlink jobs retire in issue order among themselves. Uplink jobs take issue first, so
        each uplink job that can be issued after the downlink job could first issue pushes the
        upper bound out, but an uplink publication held under the hazard rule delays no downlink
        commit. An uplink job that waits for the uplink credit counts from its issue window
        instead of its last CE beat.
        """
        self._hold_chain()
        uplink = sorted((job.cycle_last, job.cycle_last) if job.issue_high == job.issue_low
                        else (job.issue_low, job.issue_high) for job in self.epoch_jobs)
        previous_high = 0
        for job in self.dl_live:
            job.issue_from = self._dl_issue_from(job.cycle_last)
            job.publish_low = max(job.cycle_last + 4, job.issue_from)
            high = job.issue_from + DL_WEIGHT_LATENCY
            for first, last in uplink:
                if first < high and last >= job.issue_from:
                    high = max(high, min(last, high - 1) + DL_WEIGHT_LATENCY)
            job.publish_high = max(high, previous_high)
            previous_high = job.publish_high

    def _dl_issue_from(self, cycle):
        """First cycle from the given one on in which DL_INFLIGHT lets a downlink job issue.

        A job posted while DL_INFLIGHT is 0 stays posted and keeps its H slot until a non-zero
        value is written, and never issues when none is.
        """
        value = 0
        for changed, new_value in self.dl_inflight_log:
            if changed > cycle:
                if value:
                    return cycle
                if new_value:
                    return changed
            value = new_value
        return cycle if value else 1 << 60

    # data beats and slot boundaries

    def ul_beat(self, cycle, user, data, last):
        self.data_cycle(cycle, ul=(user, data, last))

    def dl_beat(self, cycle, user, data, last):
        self.data_cycle(cycle, dl=(user, data, last))

    def data_cycle(self, cycle, ul=None, dl=None):
        """The beats of both data streams presented in one cycle: a slot boundary first, then each
        beat with the tables after it."""
        slots = []
        if ul is not None and self._ul_accepts(cycle, ul[0]):
            slots.append(("ul", structs.ul_ant_user_t.unpack(ul[0])["slot"]))
        if dl is not None and self._dl_accepts(cycle, dl[0]):
            slots.append(("dl", structs.dl_layer_user_t.unpack(dl[0])["slot"]))
        self._boundary(cycle, slots)
        if ul is not None:
            self._ul_beat(cycle, *ul)
        if dl is not None:
            self._dl_beat(cycle, *dl)

    def _ul_accepts(self, cycle, user):
        tags = structs.ul_ant_user_t.unpack(user)
        return (not self.in_reset(cycle) and self.enable
                and tags["subc"] < SC_PER_PRB * self.n_prb)

    def _dl_accepts(self, cycle, user):
        tags = structs.dl_layer_user_t.unpack(user)
        return (not self.in_reset(cycle) and self.enable
                and tags["subc"] < SC_PER_PRB * self.n_prb
                and self.dl_accepted_cycle != cycle - 1)

    def _boundary(self, cycle, slots):
        """One boundary per cycle, to the newest slot among the beats that would cause one."""
        causing = [(stream, slot) for stream, slot in slots if self.alloc.causes_boundary(slot)]
        if not causing:
            return
        target = causing[0][1]
        for _, slot in causing[1:]:
            if newer(slot, target):
                target = slot
        kind = self.alloc.boundary(target)
        self._event("SWAP" if kind == "swap" else "CARRY")
        self._event("SLOT")
        streams = "+".join(stream for stream, _ in causing)
        self.boundaries.append((cycle, target, kind, streams))
        self.log.append((cycle, f"slot boundary to {target} ({kind}, {streams})"))

    # downlink layer stream

    def _dl_beat(self, cycle, user, data, last):
        if self.in_reset(cycle):
            return
        tags = structs.dl_layer_user_t.unpack(user)
        slot, symbol, subc = tags["slot"], tags["symbol"], tags["subc"]
        subcarriers = SC_PER_PRB * self.n_prb
        if not self.enable:
            self._event("DL_DROP")
            self.dl_unchecked = True
            return
        if subc >= subcarriers:
            self._event("DL_FRAMING")
            return

        # framing
        bad_last = bool(last) and subc != subcarriers - 1
        if self.dl_unchecked or self.dl_previous is None:
            bad = bad_last
        else:
            p_slot, p_symbol, p_subc, p_last = self.dl_previous
            if p_last:
                bad = subc != 0
            else:
                bad = (slot, symbol, subc) != (p_slot, p_symbol, p_subc + 1)
            bad = bad or bad_last
        self.dl_unchecked = False
        self.dl_previous = (slot, symbol, subc, bool(last))
        if bad:
            self._event("DL_FRAMING")

        # spacing
        if self.dl_accepted_cycle is not None and self.dl_accepted_cycle == cycle - 1:
            self._event("DL_OVERFLOW")
            self.dl_ov_info = slot | symbol << 16 | subc << 20
            self.log.append((cycle, f"downlink overflow {tags}"))
            return
        self.dl_accepted_cycle = cycle

        # group occurrence
        group = subc // SC_PER_GROUP
        occ = self.dl_occurrence
        if occ is None or (occ.slot, occ.symbol, occ.group) != (slot, symbol, group):
            occ = self._dl_start(cycle, slot, symbol, group)

        s_re, s_im = formats.unpack_cplx16(data, structs.NUM_LAYER)
        for half in (0, 1):
            exp = DlExpected(slot, symbol, subc, half, bool(last) and half == 1, cycle, occ,
                             np.array(s_re, dtype=np.int64), np.array(s_im, dtype=np.int64),
                             self.epoch)
            occ.outputs.append(exp)
            self.dl_expected.append(exp)

    def _dl_start(self, cycle, slot, symbol, group):
        """Promotes, applies the spacing rule and checks the required version at the first beat of
        a downlink group occurrence."""
        table = self.alloc.table(slot)
        layers = table.entries[group]["dl_layers"] if table is not None and group < NUM_GROUPS else 0
        occ = DlOccurrence(slot, symbol, group, cycle, layers)
        occ.promoted = self._promote(cycle, slot, symbol, group)
        self.dl_occurrences.append(occ)
        self.dl_occurrence = occ
        if layers == 0:
            occ.outcome = "zero"
            return occ
        if self.dl_last_fetch is not None and cycle - self.dl_last_fetch < DL_OCC_SPACING:
            occ.outcome = "missing"
            occ.reason = (f"first beat {cycle - self.dl_last_fetch} cycles after the last "
                          f"fetching occurrence")
            return occ
        occ.fetch = True
        self.dl_last_fetch = cycle

        # one outcome per possible current version
        outcomes = []
        loaded = {}
        for current, _ in self.dl_version_states(group):
            if current is None:
                outcomes.append(("missing", None))
                continue
            if current not in occ.required:
                occ.required.append(current)
                loaded[id(current)] = self._loaded(current.job, cycle)
            outcomes.append((loaded[id(current)], current.job))
        occ.candidates = [job for outcome, job in outcomes if outcome != "missing"]
        # the bank knows a version by its tag, so a commit of an earlier job of the same SRS that
        # comes after the count can load it while the latest one is still open
        counted = {id(current.job): current.counted for current, _ in self.dl_version_states(group)
                   if current is not None}
        for outcome, job in list(outcomes):
            if outcome == "either":
                occ.candidates += [other for other in self.dl_live
                                   if other.group == group and other.tag == job.tag
                                   and other.published and other.cycle_last < job.cycle_last
                                   and other.publish_high >= counted[id(job)]]
        occ.candidates = [job for index, job in enumerate(occ.candidates)
                          if job not in occ.candidates[:index]]
        occ.allow_missing = any(outcome != "weights" for outcome, _ in outcomes)
        if not occ.candidates:
            occ.outcome = "missing"
            if not occ.required:
                occ.reason = "no current version"
            elif not any(version.job.published for version in occ.required):
                occ.reason = "the version's weights were discarded"
            else:
                occ.reason = "the version cannot have been committed"
        elif len(occ.candidates) == 1 and not occ.allow_missing:
            occ.outcome = "weights"
        else:
            occ.outcome = "either"
            occ.reason = "the version may not be committed yet"
        return occ

    def dl_values(self, occ, job):
        """Precoded output beats of an occurrence with the weights of one job, cached."""
        cache = occ.__dict__.setdefault("values", {})
        if id(job) not in cache:
            pairs = occ.outputs[0::2]
            s_re = np.stack([e.s_re for e in pairs])
            s_im = np.stack([e.s_im for e in pairs])
            x_re, x_im, sat = dl_precode(s_re, s_im, job.result["rows"])
            cache[id(job)] = (x_re, x_im, sat)
        return cache[id(job)]

    # uplink antenna stream

    def _move_reader(self, cycle, position):
        """The first beat of an occurrence moves the reader to its slot, symbol and group.

        A held commit is released when the reader reaches it. A commit that was released and
        whose hold may still start sees the reader fall back before it, so its latest release
        becomes the next time the reader reaches it.
        """
        self.reader_position = position
        fallen = {id(job) for job in self.jobs_live if job.guarded and job.release is not None
                  and job.release_latest != NEVER and not self._reached(position, job)}
        if fallen:
            self._hold_chain()
        for job in self.jobs_live:
            if job.release is None:
                if self._reached(position, job):
                    job.release = cycle
            elif id(job) in fallen:
                if cycle <= job.hold_high:
                    job.release_latest = NEVER
            elif job.release_latest == NEVER and self._reached(position, job):
                job.release_latest = cycle

    def _reached(self, position, job):
        """True when the reader position releases the hold of the job's commit: a later symbol
        or slot, or the job's DMRS symbol with an occurrence of its group or a higher one begun
        last."""
        if position is None:
            return False
        slot, symbol, group = position
        if (slot, symbol) == (job.version.slot, job.symbol):
            return group >= job.group
        return self._after(slot, symbol, job.version.slot, job.symbol)

    @staticmethod
    def _after(slot, symbol, ref_slot, ref_symbol):
        delta = (slot - ref_slot) & 0xFFFF
        if delta == 0:
            return symbol > ref_symbol
        return delta < 0x8000

    def _ul_beat(self, cycle, user, data, last):
        if self.in_reset(cycle):
            return
        tags = structs.ul_ant_user_t.unpack(user)
        slot, symbol, subc, half = tags["slot"], tags["symbol"], tags["subc"], tags["half"]
        if not self.enable:
            self._event("UL_DROP")
            self.length_count = None
            self.wait_half0 = True
            self.unchecked_next = True
            self.pending_half0 = None
            return
        if subc >= SC_PER_PRB * self.n_prb:
            self._event("UL_FRAMING")
            self._count_length(last, dropped=True, subc=subc, half=half)
            return

        # framing, skipped for the first beat after entering the wait state
        if self.unchecked_next:
            self.unchecked_next = False
        elif self.previous_beat is not None:
            p_slot, p_symbol, p_subc, p_half, p_last = self.previous_beat
            if p_last:
                ok = subc == 0 and half == 0
            elif p_half == 0:
                ok = (slot, symbol, subc, half) == (p_slot, p_symbol, p_subc, 1)
            else:
                ok = (slot, symbol, subc, half) == (p_slot, p_symbol, p_subc + 1, 0)
            if not ok:
                self._event("UL_FRAMING")
        self.previous_beat = (slot, symbol, subc, half, bool(last))
        self._count_length(last, dropped=False, subc=subc, half=half)

        # group occurrence and hold release; a repeated or jumping subcarrier inside the running
        # group and symbol carries on the occurrence
        group = subc // SC_PER_GROUP
        occ = self.occurrence
        if occ is None or (occ.slot, occ.symbol, occ.group) != (slot, symbol, group):
            self._move_reader(cycle, (slot, symbol, group))
            self._start_occurrence(cycle, slot, symbol, group)

        # pairing
        lone = False
        output = None
        if half == 0:
            if self.pending_half0 is not None:
                lone = True
            self.pending_half0 = (slot, symbol, subc, data, cycle)
            self.wait_half0 = False
        else:
            if self.wait_half0:
                lone = True
            elif self.pending_half0 is not None and self.pending_half0[:3] == (slot, symbol, subc):
                output = self.pending_half0
            else:
                lone = True
                self.wait_half0 = True
                self.unchecked_next = True
            self.pending_half0 = None
        if lone:
            self._event("UL_LONE")
        if output is not None:
            self._emit(cycle, slot, symbol, subc, output[3], data, bool(last))

    def _count_length(self, last, dropped, subc, half):
        if subc == 0 and half == 0 and not dropped:
            self.length_count = 0
        if self.length_count is not None:
            self.length_count += 1
        if last:
            beats = structs.BEATS_PER_SC * SC_PER_PRB * self.n_prb
            if self.length_count is not None and self.length_count != beats:
                self._event("UL_LENGTH")
            self.length_count = None

    def _start_occurrence(self, cycle, slot, symbol, group):
        table = self.alloc.table(slot)
        layers = table.entries[group]["ul_layers"] if table is not None and group < NUM_GROUPS else 0
        version = self.required_version(slot, symbol, group) if group < NUM_GROUPS else None
        request = self.awaited_cycle if self.awaited == group else None
        occ = Occurrence(slot, symbol, group, cycle, layers, version, request)
        occ.clear = self._starts_clear(cycle)
        occ.next_group = 0 if group >= self.last_group else group + 1
        if table is not None and group < NUM_GROUPS:
            occ.mods = list(table.entries[group]["mods"])
        if layers == 0:
            occ.outcome = "zero"
        elif version is None:
            occ.reason = "no valid version"
        else:
            job = self._latest_job(group, version)
            if job is None:
                occ.reason = "no accepted CE for the required version"
            else:
                occ.job = job
                self._hold_chain()
                if cycle <= job.cycle_last or (request is not None and cycle <= request):
                    occ.reason = "CE not complete at the first beat"
                elif job.state == "timeout":
                    occ.reason = "publication held past the timeout"
                elif request is None:
                    # the group's weights can still be in the next buffer from an earlier
                    # prefetch, for example after a zero-layer beat of the group just before
                    occ.outcome = "either"
                    occ.reason = f"group {self.awaited} was prefetched, not {group}"
                elif job.uncertain:
                    occ.outcome = "either"
                elif job.state == "published" and job.publish_by + PUB_LEAD <= cycle and \
                        self._spaced(occ, request, cycle):
                    occ.outcome = "weights"
                else:
                    occ.outcome = "either"
                if occ.outcome == "weights" and self._replaced(job, cycle):
                    occ.outcome = "either"
                    occ.reason = "another version may have been published since"
        self.occurrences.append(occ)
        self.occurrence = occ
        self.awaited = occ.next_group
        self.awaited_cycle = cycle

    @staticmethod
    def _spaced(occ, request, cycle):
        """True when the request for the group came early enough for its prefetch."""
        if structs.CFG_NAME == "CFG_REDUCED":
            return request + OCC_SPACING <= cycle
        return occ.clear and request + CLEAR_SPACING <= cycle

    def _starts_clear(self, cycle):
        """True when an occurrence whose first beat is in this cycle starts clear."""
        previous = self.occurrence
        if previous is None:
            return cycle >= self.datapath_reset_until + CLEAR_RESET_SPACING and \
                not self._publications(0, cycle - CLEAR_PUB_LEAD, cycle + CLEAR_OWN_PUB_CYCLES)
        spacing = cycle - previous.first_cycle
        previous_clear = previous.clear and not self._publications(
            previous.group, previous.first_cycle + 1, previous.first_cycle + CLEAR_OWN_PUB_CYCLES)
        windows = self._publications(previous.next_group, previous.first_cycle, cycle)
        if not windows:
            return spacing >= CLEAR_QUIET_SPACING or (previous_clear and spacing >= CLEAR_SPACING)
        if len(windows) > 1 or windows[0][1] + CLEAR_PUB_LEAD > cycle:
            return False
        return previous_clear or spacing >= CLEAR_PUBLISHED_SPACING

    def _publications(self, group, first, last):
        """Windows (earliest, latest cycle) of the publications of the group that may fall
        within cycles first to last. A held commit publishes after the beat that releases it,
        and one whose release has not been seen has not published yet."""
        jobs = [job for job in self.store.get(group, []) if job.cycle_last < last]
        if not jobs:
            return []
        self._hold_chain()
        windows = []
        for job in jobs:
            if job.state == "timeout" or job.release is None:
                continue
            low = job.release + 1 if job.release > job.cycle_last else job.cycle_last
            if low <= last and job.publish_by >= first:
                windows.append((low, job.publish_by))
        return windows

    def _replaced(self, job, cycle):
        """True when a later commit of the group with another version (a CE group sent out of
        symbol order, for example) may have been published by 3 cycles after the first beat.
        A commit still held at the first beat has not been, and neither has one that this
        first beat releases from a hold that kept the job's version. Commits publish in issue
        order, so every later one waits behind it.

        The loaded rule leaves such an occurrence open however early the publication came. The
        job's weights can stay in the next buffer while the prefetches queued after it are of
        groups that are no longer awaited when their rows arrive."""
        stored = self.store.get(job.group, [])
        for other in stored[stored.index(job) + 1:]:
            if other.version.key() == job.version.key() or other.cycle_last >= cycle:
                continue
            if other.state == "timeout" or other.release is None:
                continue
            if self._released_keeping(other, job, cycle):
                return False
            if max(other.cycle_last, other.release) <= cycle:
                return True
        return False

    def _released_keeping(self, other, job, cycle):
        """True when the first beat in this cycle released the commit from a hold that kept the
        job's version for the data of the commit's DMRS symbol. Such a release publishes after
        that beat has been checked. A commit whose hold would keep another version may not have
        been held at all, because the store holds a commit only while the group's published
        version is the one that those data need."""
        if other.release != cycle or other.release_latest is not None or not other.guarded:
            return False
        return other.kept.key() == job.version.key()

    def _hold_chain(self):
        """Bounds the publication and the retirement of every uplink job since the datapath reset.

        Uplink commits publish in issue order and only the oldest can be held, so a held commit
        delays every later uplink one. A job's hold starts between its last CE beat and the later
        of that beat plus the weight latency and the end of the previous job's hold with its own
        commit on the way. A release not yet seen counts as never, and a job whose reader fell
        back before its hold could start is released between its release and its latest one.

        A job is issued only while fewer than UL_CREDIT uplink jobs are in flight. The weight
        latency covers the wait for the credit at one uplink group per 190 cycles. When the job
        came faster than that, or the job UL_CREDIT places ahead may have retired later than it
        would have without the holds, the job may have waited posted for that retirement, and its
        weights are bounded as if it had been posted then. It cannot be issued before the
        earliest retirement of the job UL_CREDIT places ahead among those that certainly took a
        slot. The unheld bounds are those of the same jobs with every hold released at once.
        """
        previous_end = previous_unheld = 0
        low = high = unheld_high = 0
        certain = []
        for index, job in enumerate(self.epoch_jobs):
            post = job.cycle_last + POST_CYCLES
            timeout = job.timeout
            start_low = job.cycle_last
            start_high = unheld = job.cycle_last + WEIGHT_LATENCY
            job.issue_low = job.issue_high = post
            if index >= UL_CREDIT:
                ahead = self.epoch_jobs[index - UL_CREDIT]
                held = ahead.publish_by > ahead.unheld_end
                if (held or not job.paced) and ahead.retire_high > post:
                    job.issue_high = ahead.retire_high
                    start_high = max(start_high, ahead.retire_high + WEIGHT_LATENCY)
                    if len(certain) >= UL_CREDIT:
                        job.issue_low = max(post, certain[-UL_CREDIT].retire_low)
                if not job.paced and ahead.unheld_retire > post:
                    unheld = max(unheld, ahead.unheld_retire + WEIGHT_LATENCY)
            if previous_end:
                start_high = max(start_high, previous_end + COMMIT_CYCLES)
                unheld = max(unheld, previous_unheld + COMMIT_CYCLES)
            job.hold_high = start_high
            release = job.release if job.release is not None else NEVER
            latest = release if job.release_latest is None else job.release_latest
            if not job.result["published"]:
                # a DISCARD is never held
                job.state = "published"
                end = start_high
            else:
                # a commit released by the reader still takes its own time to publish
                committed = latest + COMMIT_CYCLES if job.cycle_last < latest < NEVER else latest
                if timeout and release > start_high + timeout - 1:
                    job.state = "timeout"
                    end = start_high + timeout
                elif not timeout or latest <= start_low + timeout - 1:
                    job.state = "published"
                    end = max(start_high, committed)
                else:
                    job.state = "maybe"
                    end = min(max(start_high, committed), start_high + timeout)
            job.publish_by = end
            job.unheld_end = unheld
            previous_end, previous_unheld = end, unheld

            # retirement, in post order, not before a held publication ends
            low = max(low + 1, post + DL_MIN_JOB)
            if job.result["published"]:
                low = max(low, min(release, job.cycle_last + timeout - 1 if timeout else NEVER))
            high = max(high + 1, end + RETIRE_CYCLES)
            unheld_high = max(unheld_high + 1, unheld + RETIRE_CYCLES)
            job.retire_low, job.retire_high = low, high
            job.unheld_retire = unheld_high
            if not job.uncertain:
                certain.append(job)

    def timeouts(self):
        """Discarded publications: (certain, possible)."""
        return self.register_range("TIMEOUT_CNT")

    def _latest_job(self, group, version):
        for job in reversed(self.store.get(group, [])):
            if job.version.key() == version.key():
                return job
        return None

    def _emit(self, cycle, slot, symbol, subc, word0, word1, last):
        re0, im0 = formats.unpack_cplx16(word0, structs.ANT_PER_BEAT)
        re1, im1 = formats.unpack_cplx16(word1, structs.ANT_PER_BEAT)
        exp = Expected(slot, symbol, subc, last, cycle, self.occurrence,
                       np.array(re0 + re1, dtype=np.int64), np.array(im0 + im1, dtype=np.int64),
                       self.epoch)
        self.occurrence.outputs.append(exp)
        self.expected.append(exp)

    # expected outputs

    def finish(self):
        """Computes the detected values of every expected output that may use weights."""
        self._report(NEVER)
        for name in ("RETIRE_UL", "RETIRE_DL", "PIVOT", "TIMEOUT"):
            self.counters[name] = self.register_range(f"{name}_CNT")[0]
        for occ in self.occurrences:
            if occ.job is None or not occ.outputs:
                continue
            y_re = np.stack([e.y_re for e in occ.outputs])
            y_im = np.stack([e.y_im for e in occ.outputs])
            rows = occ.job.result["rows"]
            x_re, x_im, sat = detect.detect(y_re, y_im, rows)
            _, _, side = detect.unpack_rows(rows)
            layers = side["grp"]["layers"]
            gain = [side["layer"][k]["gain"] if k < layers else 0 for k in range(structs.NUM_LAYER)]
            nvar = [side["layer"][k]["nvar"] if k < layers else 0 for k in range(structs.NUM_LAYER)]
            pivot = side["grp"]["pivot_flag"]
            llrs = self._llrs(occ, x_re, x_im, layers) if side["grp"]["det"] else None
            for index, exp in enumerate(occ.outputs):
                exp.x = {"re": x_re[index], "im": x_im[index], "sat": sat[index],
                         "gain": gain, "nvar": nvar, "pivot": pivot, "kbest": llrs is not None}
                if llrs is not None:
                    exp.x["llr"] = {clip: words[index] for clip, words in llrs.items()}
                    exp.x["clips"] = self.llr_clips(exp.cycle)
        return self.expected

    def llr_clips(self, cycle):
        """LLR_CLIP values that the beat of a half-1 input in this cycle can be limited by: the
        value at its input and every value written before its output."""
        values = [value for changed, value in self.llr_clip_log if changed <= cycle][-1:]
        values += [value for changed, value in self.llr_clip_log
                   if cycle < changed <= cycle + UL_LATENCY]
        return values

    def _llrs(self, occ, x_re, x_im, layers):
        """The tdata words of a K-best occurrence, one list per LLR_CLIP value in question."""
        record = kbest.Record.unpack(occ.job.result["record"])
        block = structs.KBEST_LAYERS
        clips = sorted({clip for exp in occ.outputs for clip in self.llr_clips(exp.cycle)})
        scaled = kbest.ScaledRecord(record, occ.mods, layers)
        found = kbest.search(x_re[:, :block], x_im[:, :block], scaled)
        words = {}
        for clip in clips:
            llr = kbest.llrs(found, scaled, clip)
            words[clip] = [kbest.pack_llrs(llr[index]) for index in range(len(occ.outputs))]
        return words


def replay(model, events):
    """Feeds (cycle, order, kind, payload) events to the model in cycle order.

    The data beats of one cycle go in together, because they share one slot boundary.
    """
    switch = model.map.address("DL_SWITCH")
    model.plan_switch_writes([(cycle, payload[1], payload[2] if len(payload) > 2 else 0xF)
                              for cycle, _, kind, payload in events
                              if kind == "apb" and payload[0] & 0xFFC == switch])
    data = {}

    def flush():
        if data:
            model.data_cycle(data.pop("cycle"), ul=data.pop("ul", None), dl=data.pop("dl", None))

    for cycle, _, kind, payload in sorted(events, key=lambda e: (e[0], e[1])):
        if kind in ("ul", "dl"):
            if data and data["cycle"] != cycle:
                flush()
            data["cycle"] = cycle
            data[kind] = payload
            continue
        flush()
        if kind == "rst":
            model.rst(cycle, payload)
        elif kind == "apb":
            model.apb_write(cycle, *payload)
        elif kind == "ce":
            model.ce_beat(cycle, *payload)
    flush()
    model.finish()
    return model
