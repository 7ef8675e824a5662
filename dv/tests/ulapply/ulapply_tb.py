"""olm_ulapply unit tests at the configuration named by OLM_CFG. Expected layers come from the
reference model's detect on the test's own weight rows, checked against a direct evaluation of the
detection formula here."""

import random

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge
from cocotb.utils import get_sim_time
from olm_model import detect, kbest, structs

NUM_ANT = structs.NUM_ANT
ANT_PER_BEAT = structs.ANT_PER_BEAT
NUM_LAYER = structs.NUM_LAYER
SC_PER_GROUP = 48
KBEST_LAYERS = kbest.LAYERS
TREE_LAT = ((ANT_PER_BEAT - 1).bit_length() + 1) // 2
OUT_LATENCY = 14 + TREE_LAT + kbest.KBEST_DEPTH
FIFO_DEPTH = structs.CFG["out_fifo_depth"]
PERIOD_NS = 10

# layer counts of the cases, below the full count
FEW = min(5, NUM_LAYER - 1)
FEWER = min(3, NUM_LAYER - 1)

FLAG_MISSING = 1 << 0
FLAG_PIVOT = 1 << 1
FLAG_SAT = 1 << 2
FLAG_LLR = 1 << 3

# the sideband row holds the per-layer words and the group word, and the factor record above
# them where it fits, or else in a row of its own after the sideband row
SIDE_USED_W = NUM_LAYER * structs.ul_side_layer_t.width + 64
if SIDE_USED_W + kbest.Record.WIDTH <= structs.WS_ROW_W:
    ROWS, REC_ROW, REC_LSB = NUM_LAYER + 1, NUM_LAYER, SIDE_USED_W
else:
    ROWS, REC_ROW, REC_LSB = NUM_LAYER + 2, NUM_LAYER + 1, 0
GROUP_WORD = [("rsvd", 62 - 5 - 7 - NUM_LAYER), ("det", 1), ("pivot_flag", 1), ("layers", 5),
              ("group", 7), ("pivot_mask", NUM_LAYER)]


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


VER = [("valid", 1), ("slot", 16), ("idx", 1)]
TAG = [("mods", 8), ("req_ver", 18), ("layers", 5), ("pair_ok", 1), ("sym_last", 1), ("grp_first", 1),
       ("group", 7), ("half", 1), ("subc", 12), ("symbol", 4), ("slot", 16)]
CTRL = [("enable", 1), ("n_prb", 9), ("pivot_thr", 24), ("pivot_skip", 1), ("hold_timeout", 24),
        ("dl_inflight", 5), ("dl_power", 16), ("dl_switch", 4), ("llr_clip", 15)]
PF_ROW = [("group", 7), ("ver", 18), ("row", structs.WS_ROW_IDX_W), ("last", 1),
          ("data", structs.WS_ROW_W)]
PUB = [("group", 7), ("ver", 18)]
USER = [("side", 32 * NUM_LAYER), ("ver", 18), ("flags", 8), ("subc", 12), ("symbol", 4),
        ("slot", 16)]
EVT = [("missing", 1), ("sat_count", 5), ("fifo_drop", 1), ("drop_slot", 16), ("drop_symbol", 4),
       ("drop_subc", 12)]


def ones(width):
    return (1 << width) - 1


def ver_word(slot, idx):
    return pack(VER, {"valid": 1, "slot": slot, "idx": idx})


def to_u16(v):
    return v & 0xFFFF


def to_s16(v):
    return v - 0x10000 if v & 0x8000 else v


def pack_cplx(values):
    word = 0
    for e, (re, im) in enumerate(values):
        word |= (to_u16(re) | (to_u16(im) << 16)) << (32 * e)
    return word


def unpack_cplx(word, count):
    return [(to_s16((word >> (32 * e)) & 0xFFFF), to_s16((word >> (32 * e + 16)) & 0xFFFF))
            for e in range(count)]


def random_record(rng):
    """A record over the whole range of its codes; its rules are checked in the olm_kbest
    testbench, and here only its path through the weight buffer and the queue."""
    top = (1 << kbest.KBEST_REC_W) - 1
    half = 1 << (kbest.KBEST_REC_W - 1)
    return kbest.Record([rng.randint(1 << 19, 1 << 22) for _ in range(KBEST_LAYERS)],
                        [rng.randint(0, top) for _ in range(KBEST_LAYERS)],
                        [rng.randint(0, 1 << 16) for _ in range(KBEST_LAYERS)],
                        [rng.randint(-half, half - 1) >> 6 for _ in range(kbest.PAIR_SLOTS)],
                        [rng.randint(-half, half - 1) >> 6 for _ in range(kbest.PAIR_SLOTS)])


class Weights:
    """One group's weights: W[k][a], per-layer scale, shift, gain, noise, layer count, pivot,
    and for the K-best detector its factor record."""

    def __init__(self, rng, group, layers, pivot=0, big=False, det=0):
        self.group = group
        self.layers = layers
        self.pivot = pivot
        self.det = det
        self.w = [[(rng.randint(-32768, 32767), rng.randint(-32768, 32767)) if k < layers
                   else (0, 0) for _ in range(NUM_ANT)] for k in range(NUM_LAYER)]
        # a few layers are scaled so that they saturate, one has no shift
        self.scale = [rng.randint(0, 65535) for _ in range(NUM_LAYER)]
        self.shift = [rng.randint(40, 46) if not big else rng.randint(30, 36)
                      for _ in range(NUM_LAYER)]
        self.shift[1] = 0
        self.scale[1] = rng.randint(0, 3)
        if NUM_LAYER > 2:
            self.shift[2] = 63
        self.gain = [rng.randint(1, 65535) for _ in range(NUM_LAYER)]
        self.nvar = [rng.randint(1, 65535) for _ in range(NUM_LAYER)]
        self.record = random_record(rng)

    @property
    def kbest(self):
        return bool(self.det) and 1 <= self.layers <= KBEST_LAYERS

    def rows(self):
        """Weight rows, the sideband row and the record, with every reserved bit set."""
        rows = [pack_cplx(self.w[k]) for k in range(NUM_LAYER)]
        group_word = pack(GROUP_WORD, {
            "rsvd": ones(GROUP_WORD[0][1]), "det": self.det, "pivot_flag": self.pivot,
            "layers": self.layers, "group": self.group, "pivot_mask": 0xABCD & ones(NUM_LAYER)})
        side = 0
        for k in range(NUM_LAYER):
            side |= structs.ul_side_layer_t.pack(
                rsvd=0x3FF, shift=self.shift[k], scale=self.scale[k], gain=self.gain[k],
                nvar=self.nvar[k]) << (structs.ul_side_layer_t.width * k)
        side |= group_word << (SIDE_USED_W - 64)
        side |= ones(structs.WS_ROW_W - SIDE_USED_W) << SIDE_USED_W
        rows.append(side)
        if ROWS > NUM_LAYER + 1:
            rows.append(ones(structs.WS_ROW_W))
        # the record replaces reserved bits only in rows of the K-best detector
        if self.det:
            field = ones(kbest.Record.WIDTH) << REC_LSB
            rows[REC_ROW] = (rows[REC_ROW] & ~field) | (self.record.pack() << REC_LSB)
        return rows

    def llrs(self, values, mods, clip):
        est_re = [[values[k][0] for k in range(KBEST_LAYERS)]]
        est_im = [[values[k][1] for k in range(KBEST_LAYERS)]]
        llr = kbest.detect(est_re, est_im, self.record, mods, self.layers, clip)
        return kbest.pack_llrs(llr[0])

    def detect(self, y):
        """The model's detect, checked against the formula evaluated directly."""
        out, sat = self.direct(y)
        y_re = np.array([[re for re, _ in y]], dtype=np.int64)
        y_im = np.array([[im for _, im in y]], dtype=np.int64)
        x_re, x_im, x_sat = detect.detect(y_re, y_im, self.rows()[:NUM_LAYER + 1])
        model = [(int(x_re[0][k]), int(x_im[0][k])) for k in range(NUM_LAYER)]
        assert model == out and [bool(v) for v in x_sat[0]] == sat, \
            "model detect differs from the formula"
        return out, sat

    def direct(self, y):
        """Direct evaluation of x_k = sat16((acc_k * scale_k + 2^(shift_k-1)) >> shift_k)."""
        out = []
        sat = []
        for k in range(NUM_LAYER):
            acc_re = sum(self.w[k][a][0] * y[a][0] - self.w[k][a][1] * y[a][1]
                         for a in range(NUM_ANT))
            acc_im = sum(self.w[k][a][0] * y[a][1] + self.w[k][a][1] * y[a][0]
                         for a in range(NUM_ANT))
            vals = []
            for acc in (acc_re, acc_im):
                v = acc * self.scale[k]
                if self.shift[k]:
                    v = (v + (1 << (self.shift[k] - 1))) >> self.shift[k]
                vals.append(v)
            s = any(v > 32767 or v < -32768 for v in vals)
            if k >= self.layers:
                out.append((0, 0))
                sat.append(False)
            else:
                out.append(tuple(max(-32768, min(32767, v)) for v in vals))
                sat.append(s)
        return out, sat


class Store:
    """Weight store model: a request is accepted when idle, rows follow after a short delay."""

    def __init__(self, dut, delay=(2, 2), stall=0.0, seed=0):
        self.dut = dut
        self.delay = delay
        self.stall = stall
        self.rng = random.Random(seed)
        self.published = {}
        self.requests = []
        self.pub_queue = []

    def publish(self, group, ver, weights):
        self.pub_queue.append((group, ver, weights))

    async def run(self):
        dut = self.dut
        dut.pf_req_ready.value = 1
        dut.pf_row_valid.value = 0
        dut.pub_valid.value = 0
        pending = []
        req = None
        while True:
            await RisingEdge(dut.clk)
            if not int(dut.rst_n.value):
                # the store shares the datapath reset
                pending = []
                req = None
            if req is not None:
                ver, weights = self.published.get(req, (0, None))
                rows = weights.rows() if weights else [0] * ROWS
                self.requests.append(req)
                delay = self.rng.randint(*self.delay)
                pending = [None] * delay + [(req, ver, r, rows[r]) for r in range(ROWS)]
            dut.pub_valid.value = 0
            if self.pub_queue:
                group, ver, weights = self.pub_queue.pop(0)
                self.published[group] = (ver, weights)
                dut.pub_valid.value = 1
                dut.pub.value = pack(PUB, {"group": group, "ver": ver})
            dut.pf_row_valid.value = 0
            if pending:
                item = pending.pop(0)
                if item is not None:
                    group, ver, row, data = item
                    dut.pf_row_valid.value = 1
                    dut.pf_row.value = pack(PF_ROW, {"group": group, "ver": ver, "row": row,
                                                     "last": int(row == ROWS - 1), "data": data})
            ready = int(not pending and self.rng.random() >= self.stall)
            dut.pf_req_ready.value = ready
            await ReadOnly()
            req = None
            if ready and int(dut.pf_req_valid.value):
                req = int(dut.pf_req.value)


class Bench:
    def __init__(self, dut, n_prb, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.n_prb = n_prb
        self.groups = (n_prb + 3) // 4
        self.store = Store(dut)
        self.expected = []
        self.received = []
        self.ready_prob = 1.0
        self.missing_events = 0
        self.drop_events = []
        self.sat_total = 0
        self.sent_at = {}
        self.latencies = []
        self.idle_cycles = []

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, PERIOD_NS, unit="ns").start())
        dut.ul_valid.value = 0
        dut.ul_beat.value = 0
        self.set_clip(kbest.LLR_CLIP_RESET)
        dut.rst_n.value = 0
        dut.out_rst_n.value = 0
        cocotb.start_soon(self.store.run())
        for _ in range(3):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        dut.out_rst_n.value = 1
        cocotb.start_soon(self.monitor())

    async def monitor(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            ready = int(self.rng.random() < self.ready_prob)
            dut.m_ul_layer_tready.value = ready
            await ReadOnly()
            now = get_sim_time(unit="ns")
            if int(dut.m_ul_layer_tvalid.value) and ready:
                user = unpack(USER, int(dut.m_ul_layer_tuser.value))
                key = (user["slot"], user["symbol"], user["subc"])
                if key in self.sent_at:
                    self.latencies.append(round((now - self.sent_at.pop(key)) / PERIOD_NS))
                self.received.append((int(dut.m_ul_layer_tdata.value), user,
                                      int(dut.m_ul_layer_tlast.value)))
            elif ready and self.sent_at:
                # the oldest beat sent and not yet out is due once its nominal latency has passed
                if now - next(iter(self.sent_at.values())) >= OUT_LATENCY * PERIOD_NS:
                    self.idle_cycles.append(round(now / PERIOD_NS))
            evt = unpack(EVT, int(dut.evt.value))
            self.missing_events += evt["missing"]
            self.sat_total += evt["sat_count"]
            if evt["fifo_drop"]:
                key = (evt["drop_slot"], evt["drop_symbol"], evt["drop_subc"])
                self.drop_events.append(key)
                self.sent_at.pop(key, None)

    def set_clip(self, clip):
        self.llr_clip = clip
        self.dut.ctrl.value = pack(CTRL, {"enable": 1, "n_prb": self.n_prb, "llr_clip": clip})

    def expect(self, slot, symbol, subc, last, mode, weights=None, ver=0, y=None, mods=None):
        if mode == "use":
            values, sat = weights.detect(y)
            side = 0
            flags = (FLAG_PIVOT if weights.pivot else 0) | (FLAG_SAT if any(sat) else 0)
            if weights.kbest:
                data = weights.llrs(values, mods, self.llr_clip)
                flags |= FLAG_LLR
            else:
                for k in range(min(weights.layers, NUM_LAYER)):
                    side |= (weights.nvar[k] | (weights.gain[k] << 16)) << (32 * k)
                data = pack_cplx(values)
            exp_ver = ver
        else:
            data, side, exp_ver = 0, 0, 0
            flags = FLAG_MISSING if mode == "missing" else 0
        user = {"side": side, "ver": exp_ver, "flags": flags, "subc": subc, "symbol": symbol,
                "slot": slot}
        self.expected.append((data, user, int(last)))

    async def symbol(self, slot, symbol, req_ver, layers, modes, weights, gaps=0, length=None,
                     mods=None):
        """Stream one symbol; modes[g] is the expected occurrence of group g and mods[g] its
        modulation orders, which only the tags of its first subcarrier carry."""
        dut = self.dut
        n_sc = 12 * self.n_prb
        for sc in range(n_sc if length is None else length):
            group = sc // SC_PER_GROUP
            first = sc % SC_PER_GROUP == 0
            group_mods = (mods or {}).get(group, [0] * 4)
            tag_mods = group_mods if first else [self.rng.randint(0, 3) for _ in range(4)]
            y = [(self.rng.randint(-32768, 32767), self.rng.randint(-32768, 32767))
                 for _ in range(NUM_ANT)]
            for half in (0, 1):
                tag = {"req_ver": req_ver, "layers": layers[group], "pair_ok": half,
                       "sym_last": int(sc == n_sc - 1), "grp_first": int(sc % SC_PER_GROUP == 0
                                                                         and half == 0),
                       "group": group, "half": half, "subc": sc, "symbol": symbol, "slot": slot,
                       "mods": sum(m << (2 * k) for k, m in enumerate(tag_mods))}
                data = pack_cplx(y[half * ANT_PER_BEAT:(half + 1) * ANT_PER_BEAT])
                dut.ul_valid.value = 1
                dut.ul_beat.value = (pack(TAG, tag) << structs.ANT_BEAT_W) | data
                if half:
                    self.sent_at[(slot, symbol, sc)] = get_sim_time(unit="ns")
                await RisingEdge(dut.clk)
                dut.ul_valid.value = 0
                for _ in range(gaps):
                    await RisingEdge(dut.clk)
            self.expect(slot, symbol, sc, sc == n_sc - 1, modes[group], weights.get(group),
                        req_ver, y, group_mods)

    async def drain(self, cycles=60):
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)

    def check(self, count=None):
        assert len(self.received) == len(self.expected), \
            f"{len(self.received)} beats received, {len(self.expected)} expected"
        for i, (got, exp) in enumerate(zip(self.received, self.expected)):
            g_data, g_user, g_last = got
            e_data, e_user, e_last = exp
            assert g_user == e_user, f"beat {i}: tuser {g_user} expected {e_user}"
            assert g_last == e_last, f"beat {i}: tlast {g_last} expected {e_last}"
            if g_data != e_data and e_user["flags"] & FLAG_LLR:
                raise AssertionError(f"beat {i} ({e_user['subc']}): LLRs "
                                     f"{kbest.unpack_llrs(g_data).tolist()} expected "
                                     f"{kbest.unpack_llrs(e_data).tolist()}")
            if g_data != e_data:
                got_v = unpack_cplx(g_data, NUM_LAYER)
                exp_v = unpack_cplx(e_data, NUM_LAYER)
                raise AssertionError(f"beat {i} ({e_user['subc']}): layers {got_v} "
                                     f"expected {exp_v}")


@cocotb.test()
async def detection_and_prefetch(dut):
    """Weights used, missing, zero layers, layer mask, redo on publication, fixed latency."""
    tb = Bench(dut, n_prb=6, seed=11)
    v1 = ver_word(3, 0)
    v2 = ver_word(3, 1)
    w1 = {0: Weights(tb.rng, 0, NUM_LAYER, pivot=1), 1: Weights(tb.rng, 1, FEW)}
    w2 = {0: Weights(tb.rng, 0, FEWER), 1: Weights(tb.rng, 1, NUM_LAYER, big=True)}
    for g, w in w1.items():
        tb.store.publish(g, v1, w)
    await tb.start()
    await tb.drain(30)

    # every group used, with the fixed latency
    await tb.symbol(3, 0, v1, [NUM_LAYER, FEW], ["use", "use"], w1)
    await tb.drain(40)
    assert tb.latencies and all(t == OUT_LATENCY for t in tb.latencies), \
        f"latencies {sorted(set(tb.latencies))}"

    # a version nobody published: every group missing, one event each
    await tb.symbol(3, 1, v2, [NUM_LAYER, FEW], ["missing", "missing"], {})
    await tb.drain(40)
    assert tb.missing_events == 2, f"{tb.missing_events} missing events"

    # group 1 of version 2 is published now; group 0 while it is awaited, which redoes its
    # prefetch
    tb.store.publish(1, v2, w2[1])
    await tb.drain(40)
    await tb.symbol(3, 2, v1, [NUM_LAYER, 0], ["use", "zero"], {0: w1[0]})
    await tb.drain(10)
    tb.store.publish(0, v2, w2[0])
    await tb.drain(40)
    await tb.symbol(3, 3, v2, [FEWER, NUM_LAYER], ["use", "use"], w2, gaps=1)
    await tb.drain(60)

    # a short symbol leaves group 1 of the same version in the next buffer, so group 0 of the
    # following symbol must not use it
    await tb.symbol(3, 4, v2, [FEWER, NUM_LAYER], ["use", "use"], w2, length=SC_PER_GROUP)
    await tb.symbol(3, 5, v2, [FEWER, NUM_LAYER], ["missing", "use"], w2)
    await tb.drain(60)
    tb.check()
    assert tb.missing_events == 3
    assert all(t == OUT_LATENCY for t in tb.latencies), f"latencies {sorted(set(tb.latencies))}"
    assert tb.sat_total > 0, "no saturation was exercised"
    assert not tb.drop_events


@cocotb.test()
async def backpressure_and_drop(dut):
    """Random tready keeps order, a held tready fills the FIFO and drops the rest."""
    tb = Bench(dut, n_prb=4, seed=5)
    v1 = ver_word(9, 0)
    w1 = {0: Weights(tb.rng, 0, NUM_LAYER)}
    tb.store.publish(0, v1, w1[0])
    await tb.start()
    await tb.drain(30)
    tb.ready_prob = 0.4
    for symbol in range(3):
        await tb.symbol(9, symbol, v1, [NUM_LAYER], ["use"], w1)
    tb.ready_prob = 1.0
    await tb.drain(200)
    tb.check()

    # hold tready low across 11 symbols of 48 subcarriers
    tb.ready_prob = 0.0
    await tb.drain(2)
    first = len(tb.expected)
    for symbol in range(11):
        await tb.symbol(9, symbol + 3, v1, [NUM_LAYER], ["use"], w1)
    await tb.drain(40)
    total = len(tb.expected) - first
    kept = tb.expected[:first + FIFO_DEPTH]
    dropped = tb.expected[first + FIFO_DEPTH:]
    assert len(tb.drop_events) == total - FIFO_DEPTH, \
        f"{len(tb.drop_events)} drops for {total} beats"
    assert tb.drop_events == [(u["slot"], u["symbol"], u["subc"]) for _, u, _ in dropped]
    tb.expected = kept
    tb.ready_prob = 1.0
    await tb.drain(FIFO_DEPTH + 100)
    tb.check()


@cocotb.test()
async def drain_after_stall(dut):
    """Subcarriers back to back without end, one output beat every two cycles: after a long stall
    the backlog leaves at one beat per cycle, the latency returns to its nominal value, and a
    second stall of the same length loses nothing."""
    tb = Bench(dut, n_prb=4, seed=17)
    v1 = ver_word(6, 0)
    w1 = {0: Weights(tb.rng, 0, NUM_LAYER)}
    tb.store.publish(0, v1, w1[0])
    await tb.start()
    await tb.drain(30)
    stall = 600
    settle = stall + 100
    streaming = [True]

    async def stream():
        count = 0
        while streaming[0]:
            slot, symbol = divmod(count, 14)
            await tb.symbol(6 + slot, symbol, v1, [NUM_LAYER], ["use"], w1)
            count += 1

    cocotb.start_soon(stream())
    await tb.drain(OUT_LATENCY + 100)
    assert tb.latencies and all(t == OUT_LATENCY for t in tb.latencies), \
        f"latencies {sorted(set(tb.latencies))}"

    # first stall, then a backlog of stall / 2 beats that shrinks by one beat every two cycles
    tb.ready_prob = 0.0
    await tb.drain(stall)
    tb.ready_prob = 1.0
    await tb.drain(settle)
    settled = len(tb.latencies)
    await tb.drain(200)
    assert not tb.idle_cycles, \
        f"tvalid low with beats waiting in {len(tb.idle_cycles)} cycles from {tb.idle_cycles[0]}"
    assert all(t == OUT_LATENCY for t in tb.latencies[settled:]), \
        f"latencies after the drain {sorted(set(tb.latencies[settled:]))}"

    # second stall
    tb.ready_prob = 0.0
    await tb.drain(stall)
    assert not tb.drop_events, f"{len(tb.drop_events)} beats dropped in the second stall"
    tb.ready_prob = 1.0
    await tb.drain(settle)
    settled = len(tb.latencies)
    await tb.drain(100)
    streaming[0] = False
    await tb.drain(2 * 12 * tb.n_prb + OUT_LATENCY + 20)
    assert not tb.sent_at, f"{len(tb.sent_at)} beats not out"
    tb.check()
    assert not tb.idle_cycles, \
        f"tvalid low with beats waiting in {len(tb.idle_cycles)} cycles from {tb.idle_cycles[0]}"
    assert all(t == OUT_LATENCY for t in tb.latencies[settled:]), \
        f"latencies after the drain {sorted(set(tb.latencies[settled:]))}"
    assert not tb.drop_events


@cocotb.test()
async def soft_reset_holds_offered_beat(dut):
    """A datapath reset keeps the offered beat until it is accepted, then the stream is idle."""
    tb = Bench(dut, n_prb=1, seed=7)
    v1 = ver_word(1, 0)
    w1 = {0: Weights(tb.rng, 0, NUM_LAYER)}
    tb.store.publish(0, v1, w1[0])
    await tb.start()
    await tb.drain(30)
    tb.ready_prob = 0.0
    await tb.symbol(1, 0, v1, [NUM_LAYER], ["use"], w1)
    await tb.drain(30)
    assert int(dut.m_ul_layer_tvalid.value) == 1
    held = (int(dut.m_ul_layer_tdata.value), int(dut.m_ul_layer_tuser.value))

    dut.rst_n.value = 0
    for _ in range(5):
        await RisingEdge(dut.clk)
        assert int(dut.m_ul_layer_tvalid.value) == 1
        assert (int(dut.m_ul_layer_tdata.value), int(dut.m_ul_layer_tuser.value)) == held
    dut.rst_n.value = 1
    await RisingEdge(dut.clk)
    await ReadOnly()
    assert int(dut.m_ul_layer_tvalid.value) == 1
    tb.ready_prob = 1.0
    await tb.drain(5)
    assert len(tb.received) == 1
    assert tb.received[0][:2] == (held[0], unpack(USER, held[1]))
    assert tb.received[0] == tb.expected[0]
    assert int(dut.m_ul_layer_tvalid.value) == 0

    # after the reset, the first occurrence has no weights yet unless they are loaded in time
    tb.expected = tb.expected[:1]
    await tb.drain(30)
    await tb.symbol(1, 1, v1, [NUM_LAYER], ["use"], w1)
    await tb.drain(OUT_LATENCY + 20)
    tb.check()


@cocotb.test()
async def random_prefetch_timing(dut):
    """Random store delays, stalls, publications, gaps and tready: every beat is either detected
    with the weights of the version it asks for, or flagged missing and zero."""
    tb = Bench(dut, n_prb=5, seed=23)
    tb.store.delay = (1, 6)
    tb.store.stall = 0.2
    groups = tb.groups
    weights = {}
    version = 1
    for g in range(groups):
        weights[(g, version)] = Weights(tb.rng, g, tb.rng.randint(1, NUM_LAYER), pivot=g % 2)
        tb.store.publish(g, ver_word(version, 0), weights[(g, version)])
    await tb.start()
    await tb.drain(30)
    tb.ready_prob = 0.7

    sent = []
    for symbol in range(10):
        if symbol % 3 == 2:
            version += 1
            # the new version reaches the store in a random order during the previous symbol
            for g in tb.rng.sample(range(groups), groups):
                weights[(g, version)] = Weights(tb.rng, g, tb.rng.randint(1, NUM_LAYER), pivot=g % 2)
                tb.store.publish(g, ver_word(version, 0), weights[(g, version)])
        req_ver = ver_word(version, 0)
        layers = [tb.rng.choice([0, NUM_LAYER, min(4, NUM_LAYER // 2)]) if symbol == 5 else NUM_LAYER for _ in range(groups)]
        start = len(tb.expected)
        await tb.symbol(2, symbol, req_ver, layers, ["use"] * groups,
                        {g: weights[(g, version)] for g in range(groups)},
                        gaps=tb.rng.choice([0, 0, 1, 3]))
        for i in range(start, len(tb.expected)):
            sent.append((symbol, layers, version, tb.expected[i]))
    tb.ready_prob = 1.0
    await tb.drain(200)

    assert len(tb.received) == len(sent), f"{len(tb.received)} beats for {len(sent)} pairs"
    used = missing = zero = 0
    missing_occurrences = set()
    for (symbol, layers, version, expected), got in zip(sent, tb.received):
        e_data, e_user, e_last = expected
        g_data, g_user, g_last = got
        group = e_user["subc"] // SC_PER_GROUP
        assert (g_user["slot"], g_user["symbol"], g_user["subc"], g_last) == \
            (e_user["slot"], e_user["symbol"], e_user["subc"], e_last)
        if layers[group] == 0:
            zero += 1
            assert (g_data, g_user["flags"], g_user["ver"], g_user["side"]) == (0, 0, 0, 0)
        elif g_user["flags"] & FLAG_MISSING:
            missing += 1
            missing_occurrences.add((symbol, group))
            assert (g_data, g_user["flags"], g_user["ver"], g_user["side"]) == \
                (0, FLAG_MISSING, 0, 0)
        else:
            used += 1
            assert (g_data, g_user, g_last) == expected, \
                f"symbol {symbol} subcarrier {e_user['subc']} differs from version {version}"
    assert tb.missing_events == len(missing_occurrences)
    assert used and missing, f"{used} used, {missing} missing, {zero} zero beats"
    dut._log.info("%d used, %d missing, %d zero-layer beats", used, missing, zero)


class TimedStore:
    """Weight store with the prefetch timing of olm_wstore: a request is accepted when no
    prefetch reads or in the last read cycle, rows follow from 2 cycles after the handshake, and
    a request accepted in a publication's cycle gets the new version."""

    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.clear()

    def clear(self):
        self.published = {}
        self.pubs = {}
        self.beats = {}
        self.rows = {}
        self.ready_from = 0
        self.out = []

    async def run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            now = self.cycle
            dut.pub_valid.value = 0
            if now in self.pubs:
                group, ver, weights = self.pubs.pop(now)
                self.published[group] = (ver, weights)
                dut.pub_valid.value = 1
                dut.pub.value = pack(PUB, {"group": group, "ver": ver})
            dut.pf_row_valid.value = 0
            if now in self.rows:
                dut.pf_row_valid.value = 1
                dut.pf_row.value = self.rows.pop(now)
            dut.ul_valid.value = 0
            if now in self.beats:
                dut.ul_valid.value = 1
                dut.ul_beat.value = self.beats.pop(now)
            ready = int(now >= self.ready_from)
            dut.pf_req_ready.value = ready
            await ReadOnly()
            if int(dut.m_ul_layer_tvalid.value):
                user = unpack(USER, int(dut.m_ul_layer_tuser.value))
                self.out.append((int(dut.m_ul_layer_tdata.value), user,
                                 int(dut.m_ul_layer_tlast.value)))
            if ready and int(dut.pf_req_valid.value) and int(dut.rst_n.value):
                group = int(dut.pf_req.value)
                ver, weights = self.published.get(group, (0, None))
                data = weights.rows() if weights else [0] * ROWS
                for r in range(ROWS):
                    self.rows[now + 2 + r] = pack(PF_ROW, {
                        "group": group, "ver": ver, "row": r, "last": int(r == ROWS - 1),
                        "data": data[r]})
                self.ready_from = now + ROWS

    def subcarrier(self, cycle, slot, symbol, subc, req_ver, layers, rng, first=True):
        """Both beats of a subcarrier from the given cycle, the first of its group occurrence
        unless told; returns its samples."""
        y = [(rng.randint(-32768, 32767), rng.randint(-32768, 32767)) for _ in range(NUM_ANT)]
        for half in (0, 1):
            tag = {"req_ver": req_ver, "layers": layers, "pair_ok": half,
                   "grp_first": int(first and not half),
                   "group": subc // SC_PER_GROUP, "half": half, "subc": subc, "symbol": symbol,
                   "slot": slot}
            data = pack_cplx(y[half * ANT_PER_BEAT:(half + 1) * ANT_PER_BEAT])
            self.beats[cycle + half] = (pack(TAG, tag) << structs.ANT_BEAT_W) | data
        return y


# least spacing of the first beats of two occurrences after the store's largest backlog, the first
# of the preceding group, and least time from the publication of the second one's version to its
# first beat, both at the ports. These are the unit's own figures from the weight store's prefetch
# timing. At CFG_DEFAULT the interface specification asks for 72 cycles after such a publication.
OCC_SPACING = 24 if structs.CFG_NAME == "CFG_REDUCED" else 51
PUB_LEAD = 31
INGRESS_LATENCY = 5


async def spacing_trial(dut, store, spacing, republish=None, late=None, sideband=False):
    """Outcome of group 1 after group 0, both of symbol 1, with the store kept as busy as it can
    be at group 0's first beat: a lone beat of group 1 three cycles before it and a publication of
    group 0 one cycle before it. With sideband, group 1 of symbol 0 is detected up to that beat
    instead, so that its last beats still read the buffer that group 1 of symbol 1 is loaded
    into. republish is the cycle of another publication of group 1 from group 1's first beat, and
    late that of the required version from group 0's first beat."""
    rng = random.Random(spacing * 7 + (republish or 0) * 3 + (late or 0))
    v1 = ver_word(2, 0)
    v2 = ver_word(2, 1)
    weights = {0: Weights(rng, 0, NUM_LAYER), 1: Weights(rng, 1, FEW, pivot=1)}
    other = Weights(rng, 1, FEWER)
    dut.rst_n.value = 0
    for _ in range(3):
        await RisingEdge(dut.clk)
    store.clear()
    dut.rst_n.value = 1
    await RisingEdge(dut.clk)

    start = store.cycle + 120
    if sideband:
        store.pubs[start - 100] = (0, v1, weights[0])
        store.pubs[start - 95] = (1, v1, weights[1])
        store.subcarrier(start - 80, 2, 0, 0, v1, NUM_LAYER, rng)
        for subc in range(12):
            store.subcarrier(start - 24 + 2 * subc, 2, 0, SC_PER_GROUP + subc, v1, FEW, rng,
                             first=subc == 0)
    else:
        store.pubs[start - 30] = (0, v1, weights[0])
        if late is None:
            store.pubs[start - 10] = (1, v1, weights[1])
        else:
            store.pubs[start + late] = (1, v1, weights[1])
        store.subcarrier(start - 3, 2, 0, SC_PER_GROUP, v1, NUM_LAYER, rng)
        store.beats.pop(start - 2)
        store.pubs[start - 1] = (0, v1, weights[0])
    store.subcarrier(start, 2, 1, 0, v1, NUM_LAYER, rng)
    y = store.subcarrier(start + spacing, 2, 1, SC_PER_GROUP, v1, FEW, rng)
    if republish is not None:
        store.pubs[start + spacing + republish] = (1, v2, other)
    while store.cycle < start + spacing + OUT_LATENCY + 20:
        await RisingEdge(dut.clk)

    bench = Bench(dut, n_prb=8, seed=0)
    bench.expect(2, 1, SC_PER_GROUP, False, "use", weights[1], v1, y)
    bench.expect(2, 1, SC_PER_GROUP, False, "missing")
    used, missing = bench.expected
    got = [beat for beat in store.out if beat[1]["symbol"] == 1 and beat[1]["subc"] == SC_PER_GROUP]
    assert len(got) == 1, f"{len(got)} outputs of group 1"
    assert got[0] in (used, missing), f"group 1 output {got[0][1]} is neither outcome"
    return "use" if got[0] == used else "missing"


@cocotb.test()
async def occurrence_spacing(dut):
    """Group 1 after group 0 with the store as busy as it can be: detected at the least spacing,
    at the least time from its publication, and with group 1 published again 3 cycles after its
    first beat at the ports. Just outside each bound either outcome is allowed, and the outcomes
    are logged."""
    store = TimedStore(dut)
    dut.ctrl.value = pack(CTRL, {"enable": 1, "n_prb": 8, "llr_clip": kbest.LLR_CLIP_RESET})
    start_clock(dut, store)

    # the worst publication comes with the handshake of group 1's request, 32 cycles after group
    # 0's first beat, because it makes a second request behind that one, so group 1 is detected
    # 68 cycles after group 0
    late = 32
    republish = 3 - INGRESS_LATENCY
    inside = {
        "least spacing": await spacing_trial(dut, store, OCC_SPACING, republish=republish),
        "least spacing, sideband in use": await spacing_trial(dut, store, OCC_SPACING,
                                                              sideband=True),
        "least publication lead": await spacing_trial(
            dut, store, late + INGRESS_LATENCY + PUB_LEAD, republish=republish, late=late),
    }
    outside = {
        "spacing one less": await spacing_trial(dut, store, OCC_SPACING - 1),
        "spacing one less, sideband in use": await spacing_trial(dut, store, OCC_SPACING - 1,
                                                                 sideband=True),
        "publication lead one less": await spacing_trial(
            dut, store, late + INGRESS_LATENCY + PUB_LEAD - 1, late=late),
        "published again 2 cycles after": await spacing_trial(dut, store, OCC_SPACING,
                                                              republish=republish - 1),
    }
    dut._log.info("inside the bounds: %s, outside: %s", inside, outside)
    assert all(outcome == "use" for outcome in inside.values()), "group 1 missing inside the bounds"


@cocotb.test()
async def resets_in_traffic(dut):
    """System and datapath resets in mid-symbol, and a beat in the first cycle after each."""
    await resets(dut, det=0)


@cocotb.test()
async def kbest_resets_in_traffic(dut):
    """The same resets with a K-best group, whose record queue restarts after each."""
    await resets(dut, det=1)


async def resets(dut, det):
    tb = Bench(dut, n_prb=1, seed=3)
    v1 = ver_word(4, 1)
    w1 = {0: Weights(tb.rng, 0, KBEST_LAYERS if det else NUM_LAYER, det=det)}
    mods = {0: [2, 1, 3, 0]}
    tb.store.publish(0, v1, w1[0])
    await tb.start()
    await tb.drain(30)

    async def first_cycle(valid, held=None):
        await ReadOnly()
        assert int(dut.m_ul_layer_tvalid.value) == valid
        if held is None:
            assert int(dut.m_ul_layer_tdata.value) == 0
            assert int(dut.m_ul_layer_tuser.value) == 0
            assert int(dut.m_ul_layer_tlast.value) == 0
        else:
            assert (int(dut.m_ul_layer_tdata.value), int(dut.m_ul_layer_tuser.value)) == held

    # system reset while beats are in the pipeline and the FIFO
    tb.ready_prob = 0.5
    await tb.symbol(4, 0, v1, [NUM_LAYER], ["use"], w1, length=8, mods=mods)
    dut.rst_n.value = 0
    dut.out_rst_n.value = 0
    for _ in range(3):
        await RisingEdge(dut.clk)
    kept = len(tb.received)
    assert tb.received == tb.expected[:kept]
    tb.expected = tb.expected[:kept]
    dut.rst_n.value = 1
    dut.out_rst_n.value = 1
    cocotb.start_soon(first_cycle(0))
    await tb.symbol(4, 1, v1, [NUM_LAYER], ["missing"], w1, mods=mods)
    await tb.symbol(4, 2, v1, [NUM_LAYER], ["use"], w1, mods=mods)
    await tb.drain(60)
    tb.check()
    assert tb.missing_events == 1

    # datapath reset with a beat offered and more in the FIFO
    tb.ready_prob = 0.0
    await tb.drain(2)
    await tb.symbol(4, 3, v1, [NUM_LAYER], ["use"], w1, mods=mods)
    await tb.drain(30)
    held = (int(dut.m_ul_layer_tdata.value), int(dut.m_ul_layer_tuser.value))
    tb.expected = tb.expected[:len(tb.received) + 1]
    dut.rst_n.value = 0
    for _ in range(3):
        await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    cocotb.start_soon(first_cycle(1, held))
    await tb.symbol(4, 4, v1, [NUM_LAYER], ["missing"], w1, mods=mods)
    tb.ready_prob = 1.0
    await tb.drain(60)
    tb.check()
    assert tb.missing_events == 2


@cocotb.test()
async def kbest_groups(dut):
    """K-best and linear groups side by side and swapping between symbols, mixed orders, a
    K-best group with more layers than the search, missing weights and zero layers on a K-best
    group, and a new LLR_CLIP, all with the latency of a linear beat."""
    tb = Bench(dut, n_prb=8, seed=31)
    v1 = ver_word(5, 0)
    v2 = ver_word(4, 1)
    w1 = {0: Weights(tb.rng, 0, KBEST_LAYERS, det=1, pivot=1),
          1: Weights(tb.rng, 1, NUM_LAYER)}
    w2 = {0: Weights(tb.rng, 0, FEWER),
          1: Weights(tb.rng, 1, 1, det=1, big=True)}
    for g, w in w1.items():
        tb.store.publish(g, v1, w)
    await tb.start()
    await tb.drain(30)
    mixed = {0: [3, 0, 2, 1], 1: [2, 2, 2, 2]}

    # K-best beside linear, then the detectors swap places with the next version, and back
    await tb.symbol(5, 2, v1, [NUM_LAYER, NUM_LAYER], ["use", "use"], w1, mods=mixed)
    for g, w in w2.items():
        tb.store.publish(g, v2, w)
    await tb.drain(40)
    await tb.symbol(5, 3, v2, [NUM_LAYER, NUM_LAYER], ["use", "use"], w2, mods=mixed, gaps=1)
    v1 = ver_word(5, 1)
    for g, w in w1.items():
        tb.store.publish(g, v1, w)
    await tb.drain(40)
    await tb.symbol(5, 4, v1, [NUM_LAYER, NUM_LAYER], ["use", "use"], w1,
                    mods={0: [0, 1, 2, 3], 1: [1, 1, 1, 1]})
    await tb.drain(OUT_LATENCY + 10)
    assert tb.latencies and all(t == OUT_LATENCY for t in tb.latencies), \
        f"latencies {sorted(set(tb.latencies))}"

    # both groups K-best, one of them with every layer at 256-QAM, and a smaller clip
    v3 = ver_word(6, 0)
    w3 = {0: Weights(tb.rng, 0, 1, det=1), 1: Weights(tb.rng, 1, KBEST_LAYERS, det=1)}
    for g, w in w3.items():
        tb.store.publish(g, v3, w)
    await tb.drain(40)
    tb.set_clip(300)
    await tb.symbol(6, 0, v3, [NUM_LAYER, NUM_LAYER], ["use", "use"], w3,
                    mods={0: [1, 3, 3, 3], 1: [3, 3, 3, 3]})
    await tb.drain(OUT_LATENCY + 10)
    tb.set_clip(kbest.LLR_CLIP_RESET)

    # a version nobody published on a K-best group, and zero layers
    await tb.symbol(6, 1, ver_word(6, 1), [NUM_LAYER, 0], ["missing", "zero"], {}, mods=mixed)
    await tb.drain(OUT_LATENCY + 10)

    # more layers than the search takes: linear whatever the detector
    if NUM_LAYER > KBEST_LAYERS:
        v4 = ver_word(7, 0)
        w4 = {0: Weights(tb.rng, 0, KBEST_LAYERS + 1, det=1), 1: Weights(tb.rng, 1, 2, det=1)}
        for g, w in w4.items():
            tb.store.publish(g, v4, w)
        await tb.drain(40)
        await tb.symbol(7, 0, v4, [NUM_LAYER, NUM_LAYER], ["use", "use"], w4, mods=mixed)
        await tb.drain(OUT_LATENCY + 10)

    tb.check()
    llr_beats = sum(1 for _, user, _ in tb.expected if user["flags"] & FLAG_LLR)
    linear_beats = sum(1 for _, user, _ in tb.expected
                       if user["ver"] and not user["flags"] & FLAG_LLR)
    assert llr_beats >= 4 * SC_PER_GROUP and linear_beats >= 2 * SC_PER_GROUP
    assert all(t == OUT_LATENCY for t in tb.latencies), f"latencies {sorted(set(tb.latencies))}"
    assert tb.missing_events == 1


# prefetch backlog: a one-beat occurrence just before a run of 24-beat occurrences, one or two of
# them, and a publication of the awaited group near the first beat of the last group of a symbol

DEFAULT = structs.CFG_NAME == "CFG_DEFAULT"


async def stream_trial(dut, store, n_prb, occurrences, pubs):
    """Runs group occurrences after a reset and returns the outcomes seen at m_ul_layer by
    (slot, symbol, group): a set of 'missing' and used versions. occurrences holds (cycle, slot,
    symbol, group, beats, version) with beats from half 0 of the group's first subcarrier on, and
    pubs holds (cycle, group, version), both counted at ul_valid from a common start. Every
    half-1 beat must give one output, equal bit for bit to the detected beat of its group's
    weights or to the missing beat."""
    rng = random.Random(n_prb * 31 + len(occurrences) * 7 + sum(p[0] for p in pubs))
    dut.ctrl.value = pack(CTRL, {"enable": 1, "n_prb": n_prb, "llr_clip": kbest.LLR_CLIP_RESET})
    dut.rst_n.value = 0
    for _ in range(3):
        await RisingEdge(dut.clk)
    store.clear()
    dut.rst_n.value = 1
    await RisingEdge(dut.clk)

    earliest = min([p[0] for p in pubs] + [o[0] for o in occurrences])
    start = store.cycle + 30 - min(earliest, 0)
    weights = {}
    for cycle, group, ver in pubs:
        weights.setdefault((group, ver), Weights(rng, group, FEW))
        store.pubs[start + cycle] = (group, ver, weights[(group, ver)])
    bench = Bench(dut, n_prb, seed=0)
    outputs = []
    end = start
    for cycle, slot, symbol, group, beats, ver in occurrences:
        y = []
        for k in range(beats):
            half = k % 2
            subc = group * SC_PER_GROUP + k // 2
            tag = {"req_ver": ver, "layers": NUM_LAYER, "pair_ok": half,
                   "grp_first": int(k == 0), "group": group, "half": half, "subc": subc,
                   "symbol": symbol, "slot": slot}
            y += [(rng.randint(-32768, 32767), rng.randint(-32768, 32767))
                  for _ in range(ANT_PER_BEAT)]
            assert start + cycle + k not in store.beats, "two beats in one cycle"
            store.beats[start + cycle + k] = ((pack(TAG, tag) << structs.ANT_BEAT_W)
                                              | pack_cplx(y[-ANT_PER_BEAT:]))
            if half:
                bench.expected = []
                if (group, ver) in weights:
                    bench.expect(slot, symbol, subc, False, "use", weights[(group, ver)], ver, y)
                bench.expect(slot, symbol, subc, False, "missing")
                outputs.append((start + cycle + k, bench.expected))
                y = []
        end = max(end, start + cycle + beats)
    while store.cycle < end + OUT_LATENCY + 20:
        await RisingEdge(dut.clk)

    outputs.sort(key=lambda item: item[0])
    assert len(store.out) == len(outputs), f"{len(store.out)} outputs, {len(outputs)} expected"
    seen = {}
    for got, (_, choices) in zip(store.out, outputs):
        user = got[1]
        assert got in choices, f"output {user} is neither the detected nor the missing beat"
        key = (user["slot"], user["symbol"], user["subc"] // SC_PER_GROUP)
        missing = user["flags"] & FLAG_MISSING
        seen.setdefault(key, set()).add("missing" if missing else user["ver"])
    return seen


def start_clock(dut, store):
    cocotb.start_soon(Clock(dut.clk, PERIOD_NS, unit="ns").start())
    dut.m_ul_layer_tready.value = 1
    dut.ul_valid.value = 0
    dut.ul_beat.value = 0
    dut.pub_valid.value = 0
    dut.pf_row_valid.value = 0
    dut.out_rst_n.value = 1
    cocotb.start_soon(store.run())


@cocotb.test()
async def prefetch_backlog_chain(dut):
    """N_PRB 1, eight symbols of 24 beats back to back. Alone they are all detected. A one-beat
    occurrence one or three cycles before the first of them takes the loaded weights and queues a
    prefetch, and at CFG_DEFAULT every request of the run then waits for the read before it, so
    the next three miss their weights. Two such beats three and one cycles before make five miss.
    At CFG_REDUCED a read takes 4 cycles, so only the first of the run is missing."""
    store = TimedStore(dut)
    start_clock(dut, store)
    v1 = ver_word(2, 0)
    runs = {"none": (), "one 1 before": (1,), "one 3 before": (3,), "two 3 and 1 before": (3, 1)}
    if DEFAULT:
        wanted = {"none": 0, "one 1 before": 3, "one 3 before": 3, "two 3 and 1 before": 5}
    else:
        wanted = {"none": 0, "one 1 before": 1, "one 3 before": 1, "two 3 and 1 before": 1}
    errors = []
    for name, extras in runs.items():
        occurrences = [(-48, 2, 0, 0, 24, v1), (-24, 2, 1, 0, 24 - max(extras, default=0), v1)]
        # the extra occurrences are lone half-0 beats of other symbols
        occurrences += [(-j, 3, 13 - j, 0, 1, v1) for j in extras]
        occurrences += [(24 * k, 2, 2 + k, 0, 24, v1) for k in range(8)]
        seen = await stream_trial(dut, store, 1, occurrences, [(-120, 0, v1)])
        got = [seen.get((2, 2 + k, 0)) for k in range(8)]
        want = [{"missing"}] * wanted[name] + [{v1}] * (8 - wanted[name])
        dut._log.info("%s: %s", name, got)
        if got != want:
            errors.append(f"{name}: {got}, expected {want}")
    assert not errors, "\n".join(errors)


@cocotb.test()
async def prefetch_publication_window(dut):
    """N_PRB 5, group 1 (24 beats) between group 0 of two symbols. At CFG_DEFAULT a publication
    of group 1 from 11 cycles to 1 cycle before group 1's first beat at ul_valid makes a second
    request of group 1, which holds the store until group 0 of the next symbol can no longer be
    loaded in time, so that occurrence misses its weights. A publication in the cycle of that
    first beat is covered by the beat's own request, and the occurrence is detected. At 12 and 13
    cycles before, the outcome depends on the cycle in which the publication's request is
    offered, which the unit document leaves open, so it is only logged. At CFG_REDUCED a read
    takes 4 cycles and group 0 is detected at every offset. The earlier offsets publish group 1's
    own version again, the later ones a newer version that group 1 does not need."""
    store = TimedStore(dut)
    start_clock(dut, store)
    v1 = ver_word(2, 0)
    v2 = ver_word(2, 1)
    errors = []
    logged = {}
    for offset in (-13, -12, -11, -1, 0):
        ver = v1 if offset < -5 else v2
        occurrences = [(-96, 2, 1, 0, 96, v1), (0, 2, 1, 1, 24, v1), (24, 2, 2, 0, 96, v1)]
        pubs = [(-300, 0, v1), (-299, 1, v1), (offset, 1, ver)]
        seen = await stream_trial(dut, store, 5, occurrences, pubs)
        got = seen.get((2, 2, 0))
        if DEFAULT and offset < -11:
            logged[offset] = got
            continue
        want = {"missing"} if DEFAULT and offset < 0 else {v1}
        if got != want:
            errors.append(f"publication at {offset}: group 0 of the next symbol {got}, "
                          f"expected {want}")
    dut._log.info("group 0 of the next symbol where either outcome is allowed: %s", logged)
    assert not errors, "\n".join(errors)


@cocotb.test()
async def prefetch_least_spacing(dut):
    """Spacing at ul_valid from the first beat of group 0 to that of group 1: with the store idle,
    with the detected beats of the occurrence before still in the pipeline, and with a prefetch
    read and a waiting request at group 0's first beat (one-beat occurrences three and one cycles
    before it). At the first spacing group 1's last row arrives in the cycle of its first beat, so
    it is missing, and at the second it is detected. At CFG_REDUCED with beats in flight the
    sideband waits until the last beat before has passed the output stage, which the unit
    document places in cycle 12, so every spacing between is allowed either outcome and the
    least detected one is logged."""
    store = TimedStore(dut)
    start_clock(dut, store)
    v1 = ver_word(2, 0)
    bounds = {"idle": ((19, 20), (6, 7)), "beats in flight": ((19, 20), (6, 13)),
              "read and request": ((50, 51), (11, 12))}
    # group 6 first, so that group 7 is prefetched and detected
    history = {"idle": [],
               "beats in flight": [(-200, 2, 0, 6, 2, v1), (-100, 2, 0, 7, 100, v1)],
               "read and request": [(-200, 2, 0, 6, 2, v1), (-100, 2, 0, 7, 97, v1),
                                    (-3, 2, 1, 2, 1, v1), (-1, 2, 1, 3, 1, v1)]}
    errors = []
    for name, bound in bounds.items():
        missing, detected = bound[0 if DEFAULT else 1]
        outcome = {}
        for spacing in range(missing, detected + 1):
            occurrences = history[name] + [(0, 2, 2, 0, spacing, v1), (spacing, 2, 2, 1, 2, v1)]
            pubs = [(-300, 0, v1), (-299, 1, v1), (-298, 7, v1)]
            seen = await stream_trial(dut, store, 32, occurrences, pubs)
            if history[name] and seen.get((2, 0, 7)) != {v1}:
                errors.append(f"{name}: group 7 before it {seen.get((2, 0, 7))}")
            outcome[spacing] = seen.get((2, 2, 1))
        least = min((s for s, got in outcome.items() if got == {v1}), default=None)
        dut._log.info("%s: group 1 %s, first detected at %s", name, outcome, least)
        if outcome[missing] != {"missing"} or outcome[detected] != {v1}:
            errors.append(f"{name}: group 1 at spacings {missing} and {detected}: "
                          f"{outcome[missing]}, {outcome[detected]}")
    assert not errors, "\n".join(errors)


@cocotb.test()
async def prefetch_publication_during_previous(dut):
    """Group 1 (O) after group 0 (P), with a newer version of group 1 that O needs published
    while P runs, in the cycle after P's own request of group 1 is accepted. That publication
    makes a second request, which waits for the first read. When P starts clear the request is
    accepted 18 cycles after P's first beat, and when P starts behind a read and a waiting
    request (the history of prefetch_least_spacing) 49 cycles after it, so O's last row comes
    36 or 67 cycles after P and O is missing at that spacing. O is detected from the next cycle
    and at the spacings of the interface specification. With P clear the publication's 31 cycles
    of lead at the ports, which lie 5 cycles before ul_valid, place O 38 cycles after P, and
    with P behind a read 72 cycles after it. At CFG_REDUCED the reads take 4 cycles and only the
    certain missing spacing and the specified one are run."""
    store = TimedStore(dut)
    start_clock(dut, store)
    v1 = ver_word(2, 0)
    v2 = ver_word(2, 1)
    cases = {"P clear": (2, [(-200, 2, 0, 6, 2, v1), (-100, 2, 0, 7, 100, v1)],
                         {36: "missing", 37: v2, 38: v2} if DEFAULT else {10: "missing", 38: v2}),
             "P behind a read and a request": (
                 33, [(-200, 2, 0, 6, 2, v1), (-100, 2, 0, 7, 97, v1), (-3, 2, 1, 2, 1, v1),
                      (-1, 2, 1, 3, 1, v1)],
                 {67: "missing", 68: v2, 72: v2} if DEFAULT else {38: "missing", 72: v2})}
    errors = []
    for name, (published, history, wanted) in cases.items():
        outcome = {}
        for spacing in wanted:
            occurrences = history + [(0, 2, 2, 0, spacing, v1), (spacing, 2, 2, 1, 2, v2)]
            pubs = [(-300, 0, v1), (-299, 1, v1), (-298, 7, v1), (published, 1, v2)]
            seen = await stream_trial(dut, store, 32, occurrences, pubs)
            outcome[spacing] = seen.get((2, 2, 1))
        dut._log.info("%s, publication %d cycles after it: O %s", name, published, outcome)
        want = {spacing: {result} for spacing, result in wanted.items()}
        if outcome != want:
            errors.append(f"{name}: O {outcome}, expected {want}")
    assert not errors, "\n".join(errors)
