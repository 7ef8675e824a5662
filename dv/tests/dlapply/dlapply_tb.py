"""olm_dlapply unit tests at the configuration named by OLM_CFG, with DLAPPLY_LAYERS layers where
it is set. Expected antenna beats come from the reference model's precode on the test's own weight
rows, checked against a direct NumPy evaluation of the formula. The downlink bank is a stand-in
that keeps the version rule of the interface specification and answers with its fixed timing."""

import os
import random

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge
from cocotb.utils import get_sim_time
from olm_model import accuracy, channels, dl, structs
from olm_model.pkgparse import Package

# the ports and the model keep the configuration's layer count, the array may have fewer
BEAT_LAYERS = structs.NUM_LAYER
NUM_LAYER = int(os.environ.get("DLAPPLY_LAYERS", str(BEAT_LAYERS)))
NUM_ANT = structs.NUM_ANT
ANT_PER_BEAT = structs.ANT_PER_BEAT
SC_PER_GROUP = 48
ROWS = NUM_LAYER + 1
FULL_ROWS = BEAT_LAYERS + 1
ROW_W = structs.WS_ROW_W
FIFO_SUBC = structs.CFG["out_fifo_depth"] // 2
PERIOD_NS = 10

# the bank's answer and the ingress latencies are fixed in the package
PARAMS = Package().params
OCC_RSP_LAT = PARAMS["DL_OCC_RSP_LAT"]
FETCH_LAT = PARAMS["DL_FETCH_LAT"]
SRS_ACC_LAT = PARAMS["SRS_ACC_LAT"]
DL_BEAT_LAT = PARAMS["DL_BEAT_LAT"]

# Downlink output and Downlink versions of the interface specification
IN_DELAY = 24
OCC_SPACING = 24
SWITCH = 4
SYM_MOD = 14 * 65536
TREE_LAT = (max(NUM_LAYER - 1, 1).bit_length() + 1) // 2
# counted from the port cycle, with the ingress latency in front of the unit
HALF1_LATENCY = 44 + TREE_LAT
LATENCY_LIMIT = 48

FLAG_MISSING = 1 << 0
FLAG_PIVOT = 1 << 1
FLAG_SAT = 1 << 2


def pack(fields, values):
    """Pack (name, width) fields, the first one most significant."""
    word = 0
    for name, width in fields:
        value = values.get(name, 0)
        assert 0 <= value < (1 << width), (name, value)
        word = (word << width) | value
    return word


def unpack(fields, word):
    out = {}
    for name, width in reversed(fields):
        out[name] = word & ((1 << width) - 1)
        word >>= width
    return out


TAG = [("layers", 5), ("sym_last", 1), ("grp_first", 1), ("group", 7), ("subc", 12),
       ("symbol", 4), ("slot", 16)]
SRS = [("group", 7), ("slot", 16), ("symbol", 4)]
OCC = [("fetch", 1), ("group", 7), ("slot", 16), ("symbol", 4)]
OCC_RSP = [("hit", 1), ("valid", 1), ("slot", 16), ("symbol", 4)]
PF_ROW = [("group", 7), ("ver", 18), ("row", structs.WS_ROW_IDX_W), ("last", 1), ("data", ROW_W)]
USER = [("ver_slot", 16), ("ver_symbol", 4), ("flags", 8), ("half", 1), ("subc", 12),
        ("symbol", 4), ("slot", 16)]
# group word of the sideband row in the layout of the array's layer count
SIDE = [("rsvd", 41 - NUM_LAYER), ("pivot_flag", 1), ("layers", 5), ("group", 7),
        ("pivot_mask", NUM_LAYER), ("shift", 6), ("scale", 16)]
SIDE_W = sum(width for _, width in SIDE)
EVT = [("missing", 1), ("sat_count", ANT_PER_BEAT.bit_length()), ("fifo_drop", 1),
       ("drop_slot", 16), ("drop_symbol", 4), ("drop_subc", 12)]


def now_cycle():
    """The cycle that a signal driven now is sampled in, counted in clock periods."""
    return round(get_sim_time(unit="ns") / PERIOD_NS)


def sym_time(slot, symbol):
    return (14 * slot + symbol) % SYM_MOD


def at_or_after(t, u):
    return (t - u) % SYM_MOD < SYM_MOD // 2


def pack_cplx(re, im):
    word = 0
    for e, (r, i) in enumerate(zip(re, im)):
        word |= ((int(r) & 0xFFFF) | ((int(i) & 0xFFFF) << 16)) << (32 * e)
    return word


def unpack_cplx(word, count):
    re = np.zeros(count, dtype=np.int64)
    im = np.zeros(count, dtype=np.int64)
    for e in range(count):
        r = (word >> (32 * e)) & 0xFFFF
        i = (word >> (32 * e + 16)) & 0xFFFF
        re[e] = r - 0x10000 if r & 0x8000 else r
        im[e] = i - 0x10000 if i & 0x8000 else i
    return re, im


def sample(rng, shape):
    return rng.integers(-32768, 32768, size=shape, dtype=np.int64)


class Weights:
    """One group's precoder P[a][k] with its power scale and shift."""

    def __init__(self, rng, group, layers, scale=None, shift=None, pivot=0):
        self.group = group
        self.layers = layers
        self.pivot = pivot
        self.p_re = np.zeros((NUM_ANT, NUM_LAYER), dtype=np.int64)
        self.p_im = np.zeros((NUM_ANT, NUM_LAYER), dtype=np.int64)
        self.p_re[:, :layers] = sample(rng, (NUM_ANT, layers))
        self.p_im[:, :layers] = sample(rng, (NUM_ANT, layers))
        self.scale = int(rng.integers(0, 1 << 16)) if scale is None else scale
        self.shift = int(rng.integers(33, 41)) if shift is None else shift

    def rows(self):
        rows = [pack_cplx(self.p_re[:, k], self.p_im[:, k]) for k in range(NUM_LAYER)]
        side = pack(SIDE, {"rsvd": (1 << (41 - NUM_LAYER)) - 1, "pivot_flag": self.pivot,
                           "layers": self.layers, "group": self.group,
                           "pivot_mask": (0x5A5A if self.pivot else 0) & ((1 << NUM_LAYER) - 1),
                           "shift": self.shift, "scale": self.scale})
        # bits above the group word are not part of the sideband
        side |= ((1 << (ROW_W - SIDE_W)) - 1) << SIDE_W
        rows.append(side)
        return rows

    @classmethod
    def from_model(cls, group, rows):
        """Weights from the rows of the model's downlink weight formation."""
        self = cls.__new__(cls)
        p_re, p_im, side = dl.unpack_rows(rows)
        assert not p_re[NUM_LAYER:].any() and not p_im[NUM_LAYER:].any(), "too many layers"
        self.group = group
        self.layers = side["grp"]["layers"]
        self.pivot = side["grp"]["pivot_flag"]
        self.p_re = p_re[:NUM_LAYER].T.copy()
        self.p_im = p_im[:NUM_LAYER].T.copy()
        self.scale = side["grp"]["scale"]
        self.shift = side["grp"]["shift"]
        return self

    def model_rows(self):
        """The rows of the model's configuration, with zero rows above NUM_LAYER."""
        rows = self.rows()
        side = structs.dl_side_row_t.pack(grp={"pivot_flag": self.pivot, "layers": self.layers,
                                               "group": self.group, "shift": self.shift,
                                               "scale": self.scale})
        return rows[:NUM_LAYER] + [0] * (FULL_ROWS - ROWS) + [side]

    def precode(self, s_re, s_im):
        """Antennas for the layers s_k, k below NUM_LAYER, from the model's precode."""
        lanes_re = np.zeros(BEAT_LAYERS, dtype=np.int64)
        lanes_im = np.zeros(BEAT_LAYERS, dtype=np.int64)
        lanes_re[:NUM_LAYER] = s_re[:NUM_LAYER]
        lanes_im[:NUM_LAYER] = s_im[:NUM_LAYER]
        x_re, x_im, sat = dl.precode(lanes_re, lanes_im, self.model_rows())

        # direct evaluation of x_a = sat16((acc_a * scale + 2^(shift-1)) >> shift)
        acc_re = self.p_re @ lanes_re[:NUM_LAYER] - self.p_im @ lanes_im[:NUM_LAYER]
        acc_im = self.p_re @ lanes_im[:NUM_LAYER] + self.p_im @ lanes_re[:NUM_LAYER]
        direct = []
        for acc in (acc_re, acc_im):
            value = acc * self.scale
            if self.shift:
                value = (value + (1 << (self.shift - 1))) >> self.shift
            direct.append(value)
        direct_sat = ((direct[0] > 32767) | (direct[0] < -32768) | (direct[1] > 32767)
                      | (direct[1] < -32768))
        assert (np.array_equal(x_re[0], np.clip(direct[0], -32768, 32767))
                and np.array_equal(x_im[0], np.clip(direct[1], -32768, 32767))
                and np.array_equal(sat[0], direct_sat)), "model precode differs from the formula"
        return x_re[0], x_im[0], sat[0]


class Versions:
    """Current and pending downlink version of every group, with the loaded weights of each, as
    the section Downlink versions gives them. A version is the (slot, symbol) of its SRS."""

    def __init__(self):
        self.reset()
        self.promotions = 0
        self.cancels = 0

    def reset(self):
        self.current = {}
        self.pending = {}

    def acc(self, group, slot, symbol):
        if group in self.pending:
            self.cancels += 1
        self.pending[group] = {"ver": (slot, symbol), "weights": None}

    def occ(self, group, slot, symbol):
        """Promotion at an occurrence's first beat; returns the required version or None."""
        pending = self.pending.get(group)
        if pending:
            activation = (sym_time(*pending["ver"]) + SWITCH) % SYM_MOD
            if at_or_after(sym_time(slot, symbol), activation):
                self.current[group] = self.pending.pop(group)
                self.promotions += 1
        return self.current.get(group)

    def commit(self, group, ver, weights):
        for table in (self.pending, self.current):
            entry = table.get(group)
            if entry and entry["ver"] == ver:
                entry["weights"] = weights
                return True
        return False


class Occurrence:
    def __init__(self, slot, symbol, group, layers, port):
        self.slot = slot
        self.symbol = symbol
        self.group = group
        self.layers = layers
        self.port = port
        self.kind = None
        self.required = None
        self.loaded = False
        self.rsp = None

    @property
    def key(self):
        return (self.slot, self.symbol, self.group)


class Bank:
    """Stand-in of the downlink bank: switch events are applied in the order the unit sends them
    (acc before occ in one cycle), commits are applied ahead of the events of the next cycle, the
    answer comes OCC_RSP_LAT cycles after occ and the rows of a fetch that hit follow from
    FETCH_LAT cycles on, row 0 first and the sideband row last."""

    def __init__(self, dut):
        self.dut = dut
        self.versions = Versions()
        self.events = []
        self.drive = {}
        self.commits = []
        self.in_reset = False

    def commit(self, group, ver, weights):
        self.commits.append((group, ver, weights))

    async def run(self):
        dut = self.dut
        dut.occ_rsp_valid.value = 0
        dut.pf_row_valid.value = 0
        while True:
            await RisingEdge(dut.clk)
            cycle = now_cycle()
            drive = self.drive.pop(cycle, {})
            dut.occ_rsp_valid.value = int("rsp" in drive)
            dut.occ_rsp.value = drive.get("rsp", 0)
            dut.pf_row_valid.value = int("row" in drive)
            dut.pf_row.value = drive.get("row", 0)
            await ReadOnly()
            if not int(dut.rst_n.value):
                # the bank shares the datapath reset, which clears every version
                if not self.in_reset:
                    self.events.append(("reset", cycle))
                self.in_reset = True
                self.versions.reset()
                self.drive.clear()
                self.commits.clear()
                continue
            self.in_reset = False
            for group, ver, weights in self.commits:
                self.versions.commit(group, ver, weights)
            self.commits.clear()
            if int(dut.acc_valid.value):
                acc = unpack(SRS, int(dut.acc.value))
                self.versions.acc(acc["group"], acc["slot"], acc["symbol"])
                self.events.append(("acc", acc["group"], acc["slot"], acc["symbol"], cycle))
            if int(dut.occ_valid.value):
                occ = unpack(OCC, int(dut.occ.value))
                entry = self.versions.occ(occ["group"], occ["slot"], occ["symbol"])
                hit = bool(entry and entry["weights"])
                ver = entry["ver"] if entry else None
                rsp = {"hit": int(hit), "valid": int(entry is not None)}
                if ver:
                    rsp["slot"], rsp["symbol"] = ver
                self.drive.setdefault(cycle + OCC_RSP_LAT, {})["rsp"] = pack(OCC_RSP, rsp)
                if occ["fetch"] and hit:
                    weights = entry["weights"]
                    for r, data in enumerate(weights.rows()):
                        row = pack(PF_ROW, {"group": occ["group"], "row": r,
                                            "last": int(r == ROWS - 1), "data": data})
                        self.drive.setdefault(cycle + FETCH_LAT + r, {})["row"] = row
                self.events.append(("occ", occ["fetch"], occ["group"], occ["slot"],
                                    occ["symbol"], cycle, (hit, ver, entry and entry["weights"])))


class Bench:
    def __init__(self, dut, n_prb, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.np_rng = np.random.default_rng(seed)
        self.n_prb = n_prb
        self.groups = (n_prb + 3) // 4
        self.bank = Bank(dut)
        self.ref = Versions()
        self.expected = []
        self.received = []
        self.ready_prob = 1.0
        self.missing_events = 0
        self.sat_events = []
        self.drop_events = []
        self.sent_at = {}
        self.latencies = []
        self.half0_latencies = []
        self.layer_source = None
        # port side: beats and SRS groups as presented, in port order, from the start-up reset
        self.port_events = [("reset", 0)]
        self.port_pending = {}
        self.dl_sched = {}
        self.srs_sched = {}
        self.occurrence = None
        self.last_fetch = None
        self.occurrences = []

    def weights(self, group, layers, **kwargs):
        return Weights(self.np_rng, group, layers, **kwargs)

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, PERIOD_NS, unit="ns").start())
        dut.dl_valid.value = 0
        dut.dl_beat.value = 0
        dut.srs_valid.value = 0
        dut.srs.value = 0
        dut.m_dl_ant_tready.value = 0
        dut.rst_n.value = 0
        dut.out_rst_n.value = 0
        cocotb.start_soon(self.bank.run())
        cocotb.start_soon(self.driver())
        for _ in range(3):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        dut.out_rst_n.value = 1
        cocotb.start_soon(self.monitor())

    async def driver(self):
        """Presents every beat DL_BEAT_LAT and every SRS group SRS_ACC_LAT cycles after its port
        cycle, as ingress does, and settles each port cycle in port order."""
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            cycle = now_cycle()
            self.settle(cycle - 1)
            beat = self.dl_sched.pop(cycle, None)
            srs = self.srs_sched.pop(cycle, None)
            dut.dl_valid.value = int(beat is not None)
            dut.dl_beat.value = beat if beat is not None else 0
            dut.srs_valid.value = int(srs is not None)
            dut.srs.value = srs if srs is not None else 0

    def settle(self, port):
        """An SRS group whose last beat was presented in the same cycle as a first beat counts
        before it."""
        events = self.port_pending.pop(port, [])
        for kind, item in sorted(events, key=lambda e: e[0] != "srs"):
            if kind == "srs":
                group, slot, symbol = item
                self.ref.acc(group, slot, symbol)
                self.port_events.append(("acc", group, slot, symbol, port))
            elif item is not None:
                occ = item
                required = self.ref.occ(occ.group, occ.slot, occ.symbol)
                occ.required = required["ver"] if required else None
                occ.loaded = bool(required and required["weights"])
                if occ.layers == 0:
                    occ.kind = "zero"
                elif self.last_fetch is not None and port - self.last_fetch < OCC_SPACING:
                    occ.kind = "spaced"
                else:
                    occ.kind = "fetch"
                    self.last_fetch = port
                self.port_events.append(("occ", int(occ.kind == "fetch"), occ.group, occ.slot,
                                         occ.symbol, occ))

    def send_srs(self, group, slot, symbol):
        """An SRS group whose last channel-estimate beat is presented in this cycle."""
        port = now_cycle()
        self.port_pending.setdefault(port, []).append(("srs", (group, slot, symbol)))
        self.srs_sched[port + SRS_ACC_LAT] = pack(SRS, {"group": group, "slot": slot,
                                                        "symbol": symbol})

    def commit(self, weights, ver):
        """Loads a version's weights into the bank, and into the reference when it applies."""
        weights.ver = ver
        self.ref.commit(weights.group, ver, weights)
        self.bank.commit(weights.group, ver, weights)

    async def monitor(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            ready = int(self.rng.random() < self.ready_prob)
            dut.m_dl_ant_tready.value = ready
            await ReadOnly()
            now = get_sim_time(unit="ns")
            if int(dut.m_dl_ant_tvalid.value) and ready:
                user = unpack(USER, int(dut.m_dl_ant_tuser.value))
                key = (user["slot"], user["symbol"], user["subc"])
                if key in self.sent_at:
                    latency = round((now - self.sent_at[key]) / PERIOD_NS)
                    if user["half"]:
                        self.latencies.append(latency)
                        del self.sent_at[key]
                    else:
                        self.half0_latencies.append(latency)
                self.received.append((int(dut.m_dl_ant_tdata.value), user,
                                      int(dut.m_dl_ant_tlast.value)))
            evt = unpack(EVT, int(dut.evt.value))
            self.missing_events += evt["missing"]
            if evt["sat_count"]:
                self.sat_events.append(evt["sat_count"])
            if evt["fifo_drop"]:
                self.drop_events.append((evt["drop_slot"], evt["drop_symbol"], evt["drop_subc"]))

    def present(self, port, slot, symbol, subc, layers, last):
        """Records a layer beat presented at the port in cycle port and schedules it at the unit
        DL_BEAT_LAT cycles later."""
        if self.layer_source:
            s_re, s_im = self.layer_source(subc)
        else:
            s_re = sample(self.np_rng, BEAT_LAYERS)
            s_im = sample(self.np_rng, BEAT_LAYERS)
        group = subc // SC_PER_GROUP
        first = self.occurrence is None or self.occurrence.key != (slot, symbol, group)
        if first:
            self.occurrence = Occurrence(slot, symbol, group, layers, port)
            self.occurrences.append(self.occurrence)
        self.port_pending.setdefault(port, []).append(("beat",
                                                       self.occurrence if first else None))
        tag = {"layers": self.occurrence.layers, "sym_last": int(last), "grp_first": int(first),
               "group": group, "subc": subc, "symbol": symbol, "slot": slot}
        self.dl_sched[port + DL_BEAT_LAT] = ((pack(TAG, tag) << (32 * BEAT_LAYERS))
                                             | pack_cplx(s_re, s_im))
        self.sent_at[(slot, symbol, subc)] = port * PERIOD_NS
        self.expected.append({"slot": slot, "symbol": symbol, "subc": subc, "last": int(last),
                              "s_re": s_re, "s_im": s_im, "occ": self.occurrence})

    async def beat(self, slot, symbol, subc, layers, last, gap):
        """Presents one layer beat at the port in this cycle and waits gap cycles."""
        self.present(now_cycle(), slot, symbol, subc, layers, last)
        for _ in range(gap):
            await RisingEdge(self.dut.clk)

    async def symbol(self, slot, symbol, layers, gap=2, start=0, length=None):
        """Streams one symbol; layers[g] is the layer count of group g, and gap the number of
        cycles from one beat to the next (an int, or a (low, high) range)."""
        n_sc = 12 * self.n_prb
        end = n_sc if length is None else start + length
        for sc in range(start, end):
            group = sc // SC_PER_GROUP
            spacing = gap if isinstance(gap, int) else self.rng.randint(*gap)
            await self.beat(slot, symbol, sc, layers[group], sc == n_sc - 1, spacing)

    async def run_beats(self, slot, symbol, subcs, layers, gap=2):
        """Presents the given subcarriers in order, gap cycles apart; layers maps group to count."""
        n_sc = 12 * self.n_prb
        for sc in subcs:
            await self.beat(slot, symbol, sc, layers[sc // SC_PER_GROUP], sc == n_sc - 1, gap)

    async def drain(self, cycles=60):
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)

    def reset_begin(self, system=False):
        """Asserts the datapath reset (and the system reset) after a clock edge. Beats and SRS
        groups not yet at the unit are lost, and the port side starts again as after a reset: the
        next beat starts an occurrence without a spacing constraint and every version is
        cleared."""
        dut = self.dut
        dut.rst_n.value = 0
        if system:
            dut.out_rst_n.value = 0
        self.settle(now_cycle() - 1)
        self.port_events.append(("reset", now_cycle()))
        self.ref.reset()
        self.occurrence = None
        self.last_fetch = None
        self.dl_sched.clear()
        self.srs_sched.clear()
        self.port_pending.clear()
        self.sent_at.clear()

    async def reset_end(self, first=None):
        """Releases the resets at the next clock edge. A beat given in first is presented at the
        unit in the first cycle after the reset, so its port cycle lies inside the reset."""
        if first:
            port = now_cycle() + 1 - DL_BEAT_LAT
            self.present(port, last=False, **first)
            self.settle(port)
        await RisingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        self.dut.out_rst_n.value = 1

    async def reset(self, cycles=3, system=False, first=None):
        self.reset_begin(system)
        for _ in range(cycles - 1):
            await RisingEdge(self.dut.clk)
        await self.reset_end(first)

    def keep_outputs(self, kept):
        """After a reset only the first kept output beats are expected, the last one possibly a
        half 0 alone."""
        full, odd = divmod(kept, 2)
        self.expected = self.expected[:full + odd]
        if odd:
            self.expected[-1] = dict(self.expected[-1], halves=(0,))

    def outcome(self, occ):
        """(mode, weights, ver) of an occurrence: the bank's answer decides a fetching one."""
        if occ.kind == "zero":
            return "zero", None, None
        if occ.kind == "spaced" or occ.rsp is None:
            return "missing", None, None
        hit, ver, weights = occ.rsp
        return ("use", weights, ver) if hit else ("missing", None, None)

    def expected_beats(self, info):
        mode, weights, ver = self.outcome(info["occ"])
        if mode == "use":
            x_re, x_im, sat = weights.precode(info["s_re"][:NUM_LAYER], info["s_im"][:NUM_LAYER])
        beats = []
        for half in info.get("halves", (0, 1)):
            lo, hi = half * ANT_PER_BEAT, (half + 1) * ANT_PER_BEAT
            user = {"ver_slot": 0, "ver_symbol": 0, "flags": 0, "half": half,
                    "subc": info["subc"], "symbol": info["symbol"], "slot": info["slot"]}
            data, half_sat = 0, 0
            if mode == "use":
                data = pack_cplx(x_re[lo:hi], x_im[lo:hi])
                half_sat = int(np.count_nonzero(sat[lo:hi]))
                user["flags"] = (FLAG_PIVOT if weights.pivot else 0) | (FLAG_SAT if half_sat else 0)
                user["ver_slot"], user["ver_symbol"] = ver
            elif mode == "missing":
                user["flags"] = FLAG_MISSING
            beats.append((data, user, int(info["last"] and half == 1), half_sat))
        return beats

    def check_events(self):
        """The bank saw the SRS groups and occurrences in port order, with the fetch flags of the
        spacing rule, and answered each occurrence with the version the reference requires."""
        segments = [[]]
        resets = []
        for event in self.port_events:
            if event[0] == "reset":
                segments.append([])
                resets.append(event[1])
            else:
                segments[-1].append(event)
        bank_segments = [[]]
        for event in self.bank.events:
            if event[0] == "reset":
                bank_segments.append([])
            else:
                bank_segments[-1].append(event)
        assert len(bank_segments) == len(segments), \
            f"{len(bank_segments) - 1} resets at the bank, {len(segments) - 1} at the ports"
        # events presented just before a reset may not reach the bank, every other one does
        for port_seg, bank_seg, end in zip(segments, bank_segments, resets + [None]):
            assert len(bank_seg) <= len(port_seg), \
                f"{len(bank_seg)} events at the bank, {len(port_seg)} at the ports"
            for event in port_seg[len(bank_seg):]:
                port = event[5].port if event[0] == "occ" else event[4]
                assert end is not None and port >= end - DL_BEAT_LAT - 2, \
                    f"{event[:5]} presented in cycle {port} never reached the bank"
            for i, (want, got) in enumerate(zip(port_seg, bank_seg)):
                assert want[:5] == got[:5] if want[0] == "occ" else want[:4] == got[:4], \
                    f"event {i}: bank saw {got[:5]}, the ports give {want[:5]}"
                if want[0] == "occ":
                    occ = want[5]
                    occ.rsp = got[6]
                    assert got[6][1] == occ.required, \
                        f"event {i}: the bank answered version {got[6][1]}, " \
                        f"required {occ.required}"

    def check(self, exact_hits=True):
        self.check_events()
        if exact_hits:
            for occ in self.occurrences:
                if occ.kind == "fetch" and occ.rsp is not None:
                    assert occ.rsp[0] == occ.loaded, \
                        f"occurrence {occ.key}: hit {occ.rsp[0]}, the reference has {occ.loaded}"
        expected = [b for info in self.expected for b in self.expected_beats(info)]
        assert len(self.received) == len(expected), \
            f"{len(self.received)} beats received, {len(expected)} expected"
        for i, (got, exp) in enumerate(zip(self.received, expected)):
            g_data, g_user, g_last = got
            e_data, e_user, e_last, _ = exp
            assert g_user == e_user, f"beat {i}: tuser {g_user} expected {e_user}"
            assert g_last == e_last, f"beat {i}: tlast {g_last} expected {e_last}"
            if g_data != e_data:
                g_re, g_im = unpack_cplx(g_data, ANT_PER_BEAT)
                e_re, e_im = unpack_cplx(e_data, ANT_PER_BEAT)
                raise AssertionError(f"beat {i} (subcarrier {e_user['subc']} half "
                                     f"{e_user['half']}): I {list(g_re)} Q {list(g_im)} "
                                     f"expected I {list(e_re)} Q {list(e_im)}")
        return expected

    def check_latency(self):
        assert self.latencies, "no latency was measured"
        assert set(self.latencies) == {HALF1_LATENCY}, \
            f"half-1 latencies {sorted(set(self.latencies))}, expected {HALF1_LATENCY}"
        assert set(self.half0_latencies) == {HALF1_LATENCY - 1}, \
            f"half-0 latencies {sorted(set(self.half0_latencies))}"
        assert HALF1_LATENCY <= LATENCY_LIMIT

    def kinds(self):
        """Outcome per occurrence in port order: zero, missing or the version used."""
        self.check_events()
        out = []
        for occ in self.occurrences:
            mode, _, ver = self.outcome(occ)
            out.append(ver if mode == "use" else mode)
        return out


async def load_versions(tb, weights, slot, symbol=0):
    """Counts an SRS group of every group in weights, commits their weights and waits; the
    versions activate at symbol + SWITCH of slot."""
    for w in weights.values():
        tb.send_srs(w.group, slot, symbol)
        await RisingEdge(tb.dut.clk)
    await tb.drain(SRS_ACC_LAT + 10)
    for w in weights.values():
        tb.commit(w, (slot, symbol))
    await tb.drain(10)


@cocotb.test()
async def precoding_layer_counts(dut):
    """Bit-exact antenna beats at several layer counts, saturation counts, constant latency."""
    tb = Bench(dut, n_prb=16, seed=11)
    await tb.start()
    counts = sorted({NUM_LAYER, max(NUM_LAYER // 2, 1), 1, min(3, NUM_LAYER)}, reverse=True)
    layers = [counts[g % len(counts)] for g in range(tb.groups)]
    weights = {g: tb.weights(g, layers[g], pivot=g % 2) for g in range(tb.groups)}
    # one group saturates often, one never shifts
    weights[1].shift = 30
    weights[2].shift = 0
    weights[2].scale = 1
    await load_versions(tb, weights, slot=5)

    tb.ready_prob = 1.0
    await tb.symbol(5, SWITCH, layers, gap=2)
    await tb.symbol(5, SWITCH + 1, layers, gap=(2, 5))
    await tb.drain(80)
    expected = tb.check()
    tb.check_latency()
    assert tb.missing_events == 0
    sat_expected = [b[3] for b in expected]
    assert tb.sat_events == [s for s in sat_expected if s], "saturation counts differ"
    assert sum(sat_expected) > 0, "no saturation was exercised"
    assert set(tb.kinds()) == {(5, 0)}, tb.kinds()
    assert not tb.drop_events
    dut._log.info("layer counts %s, half-1 latency %d cycles on %d beats, %d saturated antennas",
                  counts, HALF1_LATENCY, len(tb.latencies), sum(sat_expected))


@cocotb.test()
async def missing_and_zero_layers(dut):
    """A group without a version gives zeros with the missing flag and one event per occurrence,
    zero layers give zeros without a flag or event, and an occurrence with zero layers still
    promotes its group's pending version."""
    tb = Bench(dut, n_prb=12, seed=5)
    await tb.start()
    # the groups after a saturating one must not report its saturation
    weights = {0: tb.weights(0, NUM_LAYER, shift=28), 2: tb.weights(2, NUM_LAYER, shift=28)}
    await load_versions(tb, weights, slot=2)
    layers = [NUM_LAYER, NUM_LAYER, 0]
    await tb.symbol(2, 4, layers)
    assert tb.bank.versions.promotions == 2, "the zero-layer occurrence did not promote"
    await tb.symbol(2, 5, [NUM_LAYER, NUM_LAYER, NUM_LAYER], gap=3)
    await tb.drain(80)
    expected = tb.check()
    tb.check_latency()
    assert tb.kinds() == [(2, 0), "missing", "zero", (2, 0), "missing", (2, 0)], tb.kinds()
    assert tb.missing_events == 2, f"{tb.missing_events} missing events"
    sat_expected = [b[3] for b in expected]
    assert tb.sat_events == [s for s in sat_expected if s], "saturation counts differ"
    assert sum(sat_expected) > 0, "no saturation was exercised"


@cocotb.test()
async def fetch_any_group(dut):
    """With no awaited group, any group is fetched at its own first beat: group 2 first after
    reset, group 0 after a gap, jumps backwards and forwards, and a symbol cut short."""
    tb = Bench(dut, n_prb=16, seed=7)
    await tb.start()
    weights = {g: tb.weights(g, max(NUM_LAYER - g, 1), pivot=g % 2) for g in range(tb.groups)}
    await load_versions(tb, weights, slot=1)
    layers = [w.layers for w in weights.values()]
    await tb.symbol(1, 6, layers, start=2 * SC_PER_GROUP, length=SC_PER_GROUP)
    await tb.drain(200)
    await tb.symbol(1, 6, layers, start=0, length=20)
    await tb.symbol(1, 6, layers, start=3 * SC_PER_GROUP + 10, length=30)
    await tb.symbol(1, 6, layers, start=SC_PER_GROUP, length=15)
    await tb.symbol(1, 7, layers, length=SC_PER_GROUP + 13)
    await tb.symbol(1, 8, layers)
    await tb.drain(80)
    tb.check()
    tb.check_latency()
    assert tb.missing_events == 0
    assert set(tb.kinds()) == {(1, 0)} and len(tb.kinds()) == 10, tb.kinds()


@cocotb.test()
async def spacing_rule(dut):
    """First beats 22, 24 and 26 cycles after the last fetching one: only the one at 22 is
    missing, fetches nothing and leaves the reference point where it was. Zero-layer and spaced
    occurrences never fetch, and a fetching occurrence counts whether or not it hit."""
    tb = Bench(dut, n_prb=40, seed=3)
    await tb.start()
    weights = {g: tb.weights(g, NUM_LAYER) for g in range(5)}
    await load_versions(tb, weights, slot=3)
    layers = [NUM_LAYER] * 5 + [0] + [NUM_LAYER] * (tb.groups - 6)

    async def run(pattern):
        """pattern: (group, beats, gap) per occurrence, so the next first beat comes beats * gap
        cycles later."""
        for group, beats, gap in pattern:
            subcs = [group * SC_PER_GROUP + i for i in range(beats)]
            await tb.run_beats(3, 6, subcs, layers, gap=gap)
        await tb.drain(60)

    # first beats at 0, 22 (spaced), 24, 48 and 74
    await run([(0, 11, 2), (1, 1, 2), (2, 12, 2), (3, 13, 2), (4, 1, 2)])
    # a spaced occurrence does not move the reference: 0, 22 (spaced), 24, 26 (spaced)
    await run([(0, 11, 2), (1, 1, 2), (2, 1, 2), (3, 1, 2)])
    # zero layers do not fetch: 0, 2 (zero), 22 (spaced), 24
    await run([(0, 1, 2), (5, 10, 2), (1, 1, 2), (2, 1, 2)])
    # 0, 2 (zero), 23 (spaced), 25
    await run([(0, 1, 2), (5, 7, 3), (1, 1, 2), (2, 1, 2)])
    # a fetch that finds no version still counts: 0 (missing), 22 (spaced), 24
    await run([(6, 11, 2), (7, 1, 2), (0, 1, 2)])
    await tb.drain(40)
    tb.check()
    tb.check_latency()
    fetch_flags = [e[1] for e in tb.bank.events if e[0] == "occ"]
    kinds = tb.kinds()
    assert fetch_flags == [1, 0, 1, 1, 1,
                           1, 0, 1, 0,
                           1, 0, 0, 1,
                           1, 0, 0, 1,
                           1, 0, 1], fetch_flags
    used = (3, 0)
    assert kinds == [used, "missing", used, used, used,
                     used, "missing", used, "missing",
                     used, "zero", "missing", used,
                     used, "zero", "missing", used,
                     "missing", "missing", used], kinds
    assert tb.missing_events == kinds.count("missing")


@cocotb.test()
async def bank_hit_and_miss(dut):
    """A promoted version that is not loaded yet is missing with its version in the answer, the
    same version committed as current is used from the next occurrence, and a commit of a version
    that is neither current nor pending is discarded."""
    tb = Bench(dut, n_prb=8, seed=9)
    await tb.start()
    w = {0: tb.weights(0, NUM_LAYER), 1: tb.weights(1, NUM_LAYER, pivot=1)}
    tb.send_srs(0, 20, 0)
    await RisingEdge(dut.clk)
    tb.send_srs(1, 20, 1)
    await tb.drain(20)
    tb.commit(w[1], (20, 1))
    await tb.drain(20)
    layers = [NUM_LAYER, NUM_LAYER]
    # symbol 4: group 0 promoted but not loaded, group 1 still pending
    await tb.symbol(20, 4, layers)
    await tb.drain(40)
    tb.commit(w[0], (20, 0))
    stale = tb.weights(1, NUM_LAYER)
    tb.commit(stale, (19, 9))
    await tb.drain(40)
    await tb.symbol(20, 5, layers)
    await tb.drain(80)
    tb.check()
    tb.check_latency()
    kinds = tb.kinds()
    assert kinds == ["missing", "missing", (20, 0), (20, 1)], kinds
    answers = [(e[6][0], e[6][1]) for e in tb.bank.events if e[0] == "occ"]
    assert answers == [(False, (20, 0)), (False, None), (True, (20, 0)), (True, (20, 1))], answers
    assert tb.missing_events == 2


@cocotb.test()
async def acc_occ_order(dut):
    """An SRS group whose last beat is presented in the same cycle as an occurrence's first
    beat, or one cycle before it, counts first; one presented a cycle later counts after it. Group
    1 has version (30, 0) current and (30, 1) pending and active; a newer SRS group (30, 5)
    cancels the pending one when it counts first, so the occurrence keeps (30, 0), and otherwise
    the occurrence promotes (30, 1)."""
    tb = Bench(dut, n_prb=8, seed=21)
    await tb.start()
    layers = [NUM_LAYER, NUM_LAYER]
    outcomes = []
    for symbol, offset in zip((6, 7, 8, 9), (0, -1, 1, 2)):
        await tb.drain(5)
        await tb.reset()
        await tb.drain(5)
        old = tb.weights(1, NUM_LAYER)
        pending = tb.weights(1, NUM_LAYER, pivot=1)
        tb.send_srs(1, 30, 0)
        await tb.drain(10)
        tb.commit(old, (30, 0))
        await tb.run_beats(30, 4, [SC_PER_GROUP], layers)
        await tb.drain(30)
        tb.send_srs(1, 30, 1)
        await tb.drain(10)
        tb.commit(pending, (30, 1))
        await tb.drain(30)
        first = now_cycle() + 10
        srs_at = first + offset
        for cycle in range(now_cycle(), first + 3):
            if cycle == srs_at:
                tb.send_srs(1, 30, 5)
            if cycle == first:
                task = cocotb.start_soon(tb.run_beats(30, symbol, range(SC_PER_GROUP,
                                                                        SC_PER_GROUP + 6),
                                                      layers))
            await RisingEdge(dut.clk)
        await task
        await tb.drain(80)
        outcomes.append(tb.kinds()[-1])
    tb.check()
    tb.check_latency()
    assert outcomes == [(30, 0), (30, 0), (30, 1), (30, 1)], outcomes
    assert tb.bank.versions.cancels == 2 and tb.ref.cancels == 2


@cocotb.test()
async def version_on_output(dut):
    """ver carries the SRS slot and symbol of the weights used: a version of slot 65,535 symbol
    13 is used in slot 0 after the symbol count wraps, and a version of slot 0 symbol 0 gives ver
    0 without the missing flag."""
    tb = Bench(dut, n_prb=8, seed=47)
    await tb.start()
    w0 = tb.weights(0, NUM_LAYER)
    await load_versions(tb, {0: w0}, slot=65535, symbol=13)
    layers = [NUM_LAYER, 0]
    await tb.symbol(65535, 13, layers, length=SC_PER_GROUP)
    await tb.symbol(0, SWITCH - 2, layers, length=SC_PER_GROUP)
    await tb.symbol(0, SWITCH - 1, layers, length=SC_PER_GROUP)
    w1 = tb.weights(0, NUM_LAYER, pivot=1)
    await load_versions(tb, {0: w1}, slot=0, symbol=0)
    await tb.symbol(0, SWITCH, layers, length=SC_PER_GROUP)
    await tb.drain(80)
    tb.check()
    tb.check_latency()
    assert tb.kinds() == ["missing", "missing", (65535, 13), (0, 0)], tb.kinds()
    vers = [(u["symbol"], u["ver_slot"], u["ver_symbol"], u["flags"] & FLAG_MISSING)
            for _, u, _ in tb.received if u["subc"] == 0 and u["half"] == 0]
    assert vers == [(13, 0, 0, 1), (2, 0, 0, 1), (3, 65535, 13, 0), (4, 0, 0, 0)], vers


@cocotb.test()
async def buffers_at_full_rate(dut):
    """Occurrences of 12 beats two cycles apart fetch every 24 cycles, the closest the spacing
    rule allows, so each fetch refills the buffer of the occurrence two before it while the last
    beats of the one before are still in the pipeline. Pivot flags and versions stay with their
    own beats."""
    tb = Bench(dut, n_prb=24, seed=43)
    await tb.start()
    weights = {g: tb.weights(g, NUM_LAYER, pivot=int(g % 3 == 2)) for g in range(tb.groups)}
    await load_versions(tb, weights, slot=11)
    layers = [NUM_LAYER] * tb.groups
    subcs = [g * SC_PER_GROUP + 36 + i for g in range(tb.groups) for i in range(12)]
    await tb.run_beats(11, 4, subcs, layers)
    await tb.drain(80)
    tb.check()
    tb.check_latency()
    assert tb.missing_events == 0
    assert tb.kinds() == [(11, 0)] * tb.groups


@cocotb.test()
async def stall_while_streaming(dut):
    """Random tready while layer beats stream at full rate keeps every beat and its order."""
    tb = Bench(dut, n_prb=12, seed=17)
    await tb.start()
    weights = {g: tb.weights(g, NUM_LAYER) for g in range(tb.groups)}
    await load_versions(tb, weights, slot=4)
    tb.ready_prob = 0.7
    layers = [NUM_LAYER] * tb.groups
    for symbol in range(3):
        await tb.symbol(4, SWITCH + symbol, layers)
    tb.ready_prob = 1.0
    await tb.drain(400)
    tb.check()
    assert tb.missing_events == 0
    assert not tb.drop_events


@cocotb.test()
async def fifo_full_drops(dut):
    """With tready low the FIFO keeps 256 subcarriers and drops the rest, reporting each one."""
    tb = Bench(dut, n_prb=24, seed=19)
    await tb.start()
    weights = {g: tb.weights(g, NUM_LAYER) for g in range(tb.groups)}
    await load_versions(tb, weights, slot=7)
    tb.ready_prob = 0.0
    layers = [NUM_LAYER] * tb.groups
    await tb.symbol(7, SWITCH, layers)
    await tb.drain(60)
    total = len(tb.expected)
    dropped = tb.expected[FIFO_SUBC:]
    assert len(tb.drop_events) == total - FIFO_SUBC, \
        f"{len(tb.drop_events)} drops for {total} subcarriers"
    assert tb.drop_events == [(e["slot"], e["symbol"], e["subc"]) for e in dropped]
    dut._log.info("first dropped %s, last dropped %s", tb.drop_events[0], tb.drop_events[-1])
    tb.expected = tb.expected[:FIFO_SUBC]
    tb.sent_at.clear()
    tb.ready_prob = 1.0
    await tb.drain(2 * FIFO_SUBC + 60)
    tb.check()

    # the FIFO is empty again and the latency is back to its constant
    tb.received, tb.expected = [], []
    tb.latencies, tb.half0_latencies = [], []
    await tb.symbol(7, SWITCH + 1, layers, length=2 * SC_PER_GROUP)
    await tb.drain(80)
    tb.check()
    tb.check_latency()


@cocotb.test()
async def drain_through_gaps(dut):
    """Layer beats two cycles apart with one more idle cycle after every 50th, and tready low for
    the first 200 cycles of the stream. Once tready is high the output never idles while a
    subcarrier is due, so every gap in the stream takes a cycle off the backlog."""
    tb = Bench(dut, n_prb=20, seed=53)
    await tb.start()
    weights = {g: tb.weights(g, NUM_LAYER) for g in range(tb.groups)}
    await load_versions(tb, weights, slot=6)
    n_sc = 12 * tb.n_prb
    trace = []
    done = {}

    async def sample():
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            valid = int(dut.m_dl_ant_tvalid.value)
            ready = int(dut.m_dl_ant_tready.value)
            trace.append((now_cycle(), valid, ready))
            if valid and ready:
                user = unpack(USER, int(dut.m_dl_ant_tuser.value))
                if user["half"]:
                    done[(user["symbol"], user["subc"])] = now_cycle()

    async def release():
        await tb.drain(200)
        tb.ready_prob = 1.0

    cocotb.start_soon(sample())
    tb.ready_prob = 0.0
    cocotb.start_soon(release())
    ports = []
    for n in range(2 * n_sc):
        symbol, subc = divmod(n, n_sc)
        ports.append((now_cycle(), (SWITCH + symbol, subc)))
        gap = 3 if n % 50 == 49 else 2
        await tb.beat(6, SWITCH + symbol, subc, NUM_LAYER, subc == n_sc - 1, gap)
    await tb.drain(400)
    tb.check()
    assert not tb.drop_events

    # a subcarrier is due from the cycle its half 0 leaves an empty unit
    start = ports[0][0]
    release_at = next(cycle for cycle, _, ready in trace if cycle >= start and ready)
    finish = [done[key] for _, key in ports]
    idle = []
    waiting = 0
    for cycle, valid, ready in trace:
        while waiting < len(ports) and finish[waiting] < cycle:
            waiting += 1
        due = waiting < len(ports) and ports[waiting][0] + HALF1_LATENCY - 1 <= cycle
        if ready and not valid and due:
            idle.append(cycle - start)
    assert not idle, f"m_dl_ant_tvalid low with tready high and a subcarrier due in " \
        f"{len(idle)} cycles, the first at stream cycles {idle[:4]}"

    # one beat per cycle from the release on, never earlier than through an empty unit
    ideal = []
    free = release_at
    for port, _ in ports:
        half0 = max(port + HALF1_LATENCY - 1, free)
        ideal.append(half0 + 1 - port)
        free = half0 + 2
    latencies = [end - port for end, (port, _) in zip(finish, ports)]
    assert ideal[-1] < ideal[0], "no gap comes while the backlog lasts"
    assert latencies[-1] < latencies[0], \
        f"the backlog did not shrink, half-1 latency {latencies[0]} first, {latencies[-1]} last"
    assert latencies == ideal, \
        next(f"subcarrier {n}: half-1 latency {got}, expected {want}"
             for n, (got, want) in enumerate(zip(latencies, ideal)) if got != want)
    dut._log.info("half-1 latency %d cycles after the release, %d at the end of the stream",
                  latencies[0], latencies[-1])


@cocotb.test()
async def soft_reset_holds_offered_beat(dut):
    """A datapath reset keeps the offered beat until it is accepted and offers no other; a beat in
    the first cycle after the reset is taken and is missing, because the reset cleared every
    version."""
    tb = Bench(dut, n_prb=4, seed=23)
    await tb.start()
    weights = {0: tb.weights(0, NUM_LAYER)}
    await load_versions(tb, weights, slot=8)
    tb.ready_prob = 0.0
    await tb.symbol(8, SWITCH, [NUM_LAYER], length=6)
    await tb.drain(60)
    tb.check_events()
    assert int(dut.m_dl_ant_tvalid.value) == 1
    first = tb.expected_beats(tb.expected[0])[0]
    held = (int(dut.m_dl_ant_tdata.value), int(dut.m_dl_ant_tuser.value),
            int(dut.m_dl_ant_tlast.value))
    assert held == (first[0], pack(USER, first[1]), first[2])

    tb.reset_begin()
    for _ in range(4):
        await RisingEdge(dut.clk)
        await ReadOnly()
        assert int(dut.m_dl_ant_tvalid.value) == 1
        assert (int(dut.m_dl_ant_tdata.value), int(dut.m_dl_ant_tuser.value),
                int(dut.m_dl_ant_tlast.value)) == held
    # accepted during the reset, then nothing else is offered
    tb.ready_prob = 1.0
    await tb.drain(6)
    assert len(tb.received) == 1
    assert int(dut.m_dl_ant_tvalid.value) == 0
    tb.keep_outputs(1)
    await tb.reset_end(first={"slot": 8, "symbol": SWITCH + 1, "subc": 0, "layers": NUM_LAYER})

    await tb.symbol(8, SWITCH + 1, [NUM_LAYER], start=1, length=3)
    await load_versions(tb, weights, slot=8, symbol=SWITCH + 1)
    await tb.symbol(8, 2 * SWITCH + 1, [NUM_LAYER])
    await tb.drain(80)
    tb.check()
    tb.check_latency()
    assert tb.missing_events == 1
    assert tb.kinds() == [(8, 0), "missing", (8, SWITCH + 1)], tb.kinds()


@cocotb.test()
async def resets_in_traffic(dut):
    """A system reset with an occurrence in the input delay clears the output and loses the
    occurrence; a datapath reset in mid-occurrence, with beats in the pipeline and in the input
    delay and a half 0 offered, keeps only that beat. A beat in the first cycle after each reset
    starts a new occurrence, which is missing."""
    tb = Bench(dut, n_prb=4, seed=29)
    await tb.start()
    weights = {0: tb.weights(0, NUM_LAYER)}
    await load_versions(tb, weights, slot=9)
    tb.ready_prob = 0.5
    await tb.symbol(9, SWITCH, [NUM_LAYER], length=10)
    await tb.drain(DL_BEAT_LAT + 8)
    tb.reset_begin(system=True)
    await ReadOnly()
    assert int(dut.m_dl_ant_tvalid.value) == 0
    assert int(dut.m_dl_ant_tdata.value) == 0 and int(dut.m_dl_ant_tuser.value) == 0
    assert not tb.received, "a beat left the input delay early"
    await RisingEdge(dut.clk)
    tb.keep_outputs(0)
    await tb.reset_end(first={"slot": 9, "symbol": SWITCH + 1, "subc": 0, "layers": NUM_LAYER})
    tb.ready_prob = 1.0
    await tb.symbol(9, SWITCH + 1, [NUM_LAYER], start=1, length=2)
    await load_versions(tb, weights, slot=9, symbol=SWITCH + 1)
    await tb.symbol(9, 2 * SWITCH + 1, [NUM_LAYER], length=20)
    await tb.drain(80)
    tb.check()
    tb.check_latency()
    assert tb.kinds()[-2:] == ["missing", (9, SWITCH + 1)], tb.kinds()
    assert tb.missing_events == 1

    # beats 0 to 7 reach the FIFO, the later ones are in the input delay
    tb.ready_prob = 0.0
    await tb.symbol(9, 2 * SWITCH + 2, [NUM_LAYER], length=30)
    await tb.drain(DL_BEAT_LAT + 4)
    tb.reset_begin()
    await ReadOnly()
    assert int(dut.m_dl_ant_tvalid.value) == 1
    assert unpack(USER, int(dut.m_dl_ant_tuser.value))["half"] == 0
    kept = len(tb.received) + 1
    await RisingEdge(dut.clk)
    tb.ready_prob = 1.0
    await RisingEdge(dut.clk)
    tb.keep_outputs(kept)
    await tb.reset_end(first={"slot": 9, "symbol": 2 * SWITCH + 2, "subc": 40,
                              "layers": NUM_LAYER})
    await tb.drain(80)
    tb.check()
    tb.check_latency()
    assert tb.received[-3][1]["half"] == 0 and tb.received[-3][1]["subc"] == 0
    assert tb.received[-1][1]["subc"] == 40 and tb.received[-1][1]["flags"] == FLAG_MISSING
    assert tb.kinds()[-2:] == [(9, SWITCH + 1), "missing"], tb.kinds()
    assert tb.missing_events == 2


@cocotb.test()
async def random_traffic(dut):
    """Random SRS groups, commits, layer counts, jumps, gaps and tready over a carrier with a
    partial last group: the bank sees every event in port order, every fetching occurrence gets
    the version the reference requires, and every beat is precoded with the weights the bank
    returned or flagged missing."""
    tb = Bench(dut, n_prb=10, seed=37)
    await tb.start()
    n_sc = 12 * tb.n_prb
    position = {"time": 14 * 12}

    async def commit_later(weights, ver):
        await tb.drain(tb.rng.randint(1, 300))
        tb.commit(weights, ver)

    async def srs_source():
        """SRS groups of symbols around the stream's position, most of them committed later."""
        while True:
            await tb.drain(tb.rng.randint(20, 500))
            group = tb.rng.randrange(tb.groups)
            ver = divmod(position["time"] + tb.rng.randint(-SWITCH, 1), 14)
            tb.send_srs(group, *ver)
            if tb.rng.random() < 0.85:
                weights = tb.weights(group, tb.rng.randint(1, NUM_LAYER),
                                     pivot=tb.rng.randint(0, 1))
                cocotb.start_soon(commit_later(weights, ver))

    def short_runs():
        """Runs of 1 to 8 subcarriers of random groups, each subcarrier once."""
        left = list(range(n_sc))
        subcs = []
        while len(subcs) < 40:
            start = tb.rng.choice(left)
            run = [sc for sc in range(start, start + tb.rng.randint(1, 8))
                   if sc in left and sc // SC_PER_GROUP == start // SC_PER_GROUP]
            for sc in run:
                left.remove(sc)
            subcs += run
        return subcs

    for group in range(tb.groups - 1):
        w = tb.weights(group, NUM_LAYER)
        tb.send_srs(group, 11, 0)
        await RisingEdge(dut.clk)
        await tb.drain(SRS_ACC_LAT + 8)
        tb.commit(w, (11, 0))
    await tb.drain(40)
    task = cocotb.start_soon(srs_source())
    tb.ready_prob = 0.8
    for time in range(14 * 12, 14 * 12 + 28):
        position["time"] = time
        slot, symbol = divmod(time, 14)
        layers = [tb.rng.choice([0, 1, NUM_LAYER // 2, NUM_LAYER, NUM_LAYER])
                  for _ in range(tb.groups)]
        subcs = short_runs() if tb.rng.random() < 0.4 else range(n_sc)
        for sc in subcs:
            await tb.beat(slot, symbol, sc, layers[sc // SC_PER_GROUP], sc == n_sc - 1,
                          tb.rng.randint(2, 4))
    task.cancel()
    tb.ready_prob = 1.0
    await tb.drain(300)
    tb.check(exact_hits=False)
    kinds = tb.kinds()
    missing = kinds.count("missing")
    used = len(kinds) - missing - kinds.count("zero")
    assert tb.missing_events == missing, f"{tb.missing_events} events, {missing} occurrences"
    assert used and missing and kinds.count("zero"), kinds
    spaced = sum(1 for occ in tb.occurrences if occ.kind == "spaced")
    assert spaced, "the spacing rule was not met"
    assert tb.bank.versions.promotions and tb.bank.versions.cancels, "no switch was exercised"
    dut._log.info("%d occurrences used weights, %d missing (%d spaced), %d zero layers, "
                  "%d promotions, %d cancels", used, missing, spaced, kinds.count("zero"),
                  tb.bank.versions.promotions, tb.bank.versions.cancels)


@cocotb.test()
async def model_weights(dut):
    """Weights of the model's downlink chain for Rayleigh and line-of-sight channels, with QPSK and
    16QAM layer symbols, give the model's antennas bit for bit."""
    tb = Bench(dut, n_prb=12, seed=41)
    await tb.start()
    counts = [NUM_LAYER, max(NUM_LAYER // 3, 1), 1]
    kinds = ["rayleigh", "los", "rayleigh"]
    groups = [channels.make_group(kind, layers, 100 + g)
              for g, (kind, layers) in enumerate(zip(kinds, counts))]
    weights = {}
    for g, group in enumerate(groups):
        result = dl.dl_weights_for_group(group.h_re, group.h_im, group.layers, group.nvar,
                                         accuracy.DL_POWER_RESET, group=g)
        weights[g] = Weights.from_model(g, result["rows"])
    await load_versions(tb, weights, slot=10)

    for symbol, modulation in enumerate(["qpsk", "16qam"]):
        symbols = [accuracy.layer_symbols(group, SC_PER_GROUP, modulation) for group in groups]

        def source(subc, symbols=symbols):
            s_re, s_im = symbols[subc // SC_PER_GROUP]
            return s_re[subc % SC_PER_GROUP], s_im[subc % SC_PER_GROUP]

        tb.layer_source = source
        await tb.symbol(10, SWITCH + symbol, counts)
    tb.layer_source = None
    await tb.drain(80)
    expected = tb.check()
    tb.check_latency()
    assert any(b[0] for b in expected), "every antenna is zero"
    dut._log.info("scale and shift per group %s", [(w.scale, w.shift) for w in weights.values()])
