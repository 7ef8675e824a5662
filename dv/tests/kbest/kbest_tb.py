import random
from collections import deque

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge
from olm_model import kbest

LAYERS = kbest.LAYERS
DEPTH = kbest.KBEST_DEPTH
QUEUE_DEPTH = 16
CLIP_CYCLE = 22
PERIOD_NS = 10

# a capture is made at the first beat of an occurrence, and each subcarrier reaches the search
# this many cycles after its own beat, as in olm_ulapply
ARRIVAL = 12 if kbest.structs.CFG_NAME == "CFG_DEFAULT" else 10


def pack_mods(mods):
    word = 0
    for k, mod in enumerate(mods):
        word |= int(mod) << (2 * k)
    return word


class Occurrence:
    def __init__(self, record, mods, layers, estimates):
        self.record = record
        self.mods = list(mods)
        self.layers = layers
        self.estimates = estimates
        self.index = None

    @property
    def checked(self):
        return 1 <= self.layers <= LAYERS


def random_record(rng, layers, extreme=False):
    """Codes of a record from a random channel, or raw codes over their whole range."""
    if extreme:
        top = (1 << kbest.KBEST_REC_W) - 1
        half = 1 << (kbest.KBEST_REC_W - 1)

        def unsigned():
            return int(rng.choice([0, 1, top, rng.integers(0, top + 1),
                                   rng.integers(0, 1 << 12)]))

        def signed():
            return int(rng.choice([-half, half - 1, 0, rng.integers(-half, half),
                                   rng.integers(-(1 << 16), 1 << 16)]))
        record = kbest.Record([unsigned() for _ in range(LAYERS)],
                              [unsigned() for _ in range(LAYERS)],
                              [unsigned() for _ in range(LAYERS)],
                              [signed() for _ in range(kbest.PAIR_SLOTS)],
                              [signed() for _ in range(kbest.PAIR_SLOTS)])
        return record, None, None
    count = max(layers, 1)
    h = (rng.standard_normal((8, count)) + 1j * rng.standard_normal((8, count))) / np.sqrt(2)
    h *= 10 ** (-rng.uniform(0, 1, count))
    nvar = 10 ** (-rng.uniform(0, 3))
    gram = h.conj().T @ h + nvar * np.eye(count)
    factor = np.linalg.cholesky(gram)
    d = np.real(np.diag(factor)) ** 2
    record = kbest.Record.from_factors(factor / np.diag(factor), d, nvar)
    # entries of layers above the count are not read, so they hold noise
    for i in range(count, LAYERS):
        record.bias[i] = int(rng.integers(0, 1 << 24))
        record.dist[i] = int(rng.integers(0, 1 << 24))
        record.energy[i] = int(rng.integers(0, 1 << 24))
    for j in range(LAYERS):
        for i in range(j):
            if j >= count:
                p = kbest.Record.pair_index(j, i)
                record.coupling_re[p] = int(rng.integers(-(1 << 23), 1 << 23))
                record.coupling_im[p] = int(rng.integers(-(1 << 23), 1 << 23))
    return record, h, nvar


def random_estimates(rng, count, mods, layers, channel=None, full_scale=False):
    """count subcarriers of ŝ (I row, Q row), with noise in the layers above the count."""
    out = []
    for _ in range(count):
        est = rng.integers(-32768, 32768, (2, LAYERS))
        if channel is not None and not full_scale:
            h, nvar = channel
            x = []
            for k in range(layers):
                const = kbest.CONSTELLATIONS[mods[k]]
                x.append((rng.choice(const.levels) + 1j * rng.choice(const.levels)) / const.norm)
            x = np.array(x)
            y = h @ x + np.sqrt(nvar / 2) * (rng.standard_normal(len(h))
                                             + 1j * rng.standard_normal(len(h)))
            gram = h.conj().T @ h + nvar * np.eye(layers)
            shat = np.linalg.solve(gram, h.conj().T @ y) * 1024
            est[0, :layers] = np.clip(np.round(shat.real), -32768, 32767)
            est[1, :layers] = np.clip(np.round(shat.imag), -32768, 32767)
        out.append(est)
    return out


class Bench:
    def __init__(self, dut, seed, arrival=ARRIVAL):
        self.dut = dut
        self.rng = np.random.default_rng(seed)
        self.spacing = random.Random(seed)
        self.arrival = arrival
        self.cycle = 0
        self.ring = 0
        self.clip_now = kbest.LLR_CLIP_RESET
        self.clips = {}
        self.captures = {}
        self.arrivals = {}
        self.pending = deque()
        self.next_input = 0
        self.reset_cycles = set()
        self.checked = 0
        self.unchecked = 0
        self.errors = []

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, PERIOD_NS, unit="ns").start())
        self.idle()
        dut.llr_clip.value = self.clip_now
        dut.rst_n.value = 0
        for _ in range(3):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        cocotb.start_soon(self.drive())
        cocotb.start_soon(self.monitor())

    def idle(self):
        dut = self.dut
        dut.rec_valid.value = 0
        dut.rec.value = 0
        dut.rec_mods.value = 0
        dut.rec_layers.value = 0
        dut.in_valid.value = 0
        dut.in_index.value = 0
        dut.in_est.value = 0

    def schedule(self, occurrences, gaps=(0,), start=None):
        """Places the occurrences back to back, one subcarrier per two cycles at the input of
        olm_ulapply plus a gap drawn from gaps, and returns the cycle of the last arrival. A
        capture and a subcarrier of another occurrence often fall in one cycle."""
        t = max(self.cycle + 2, self.next_input) if start is None else start
        for occurrence in occurrences:
            self.captures[t] = occurrence
            for n in range(len(occurrence.estimates)):
                self.arrivals[t + self.arrival] = (occurrence, n)
                last = t
                t += 2 + self.spacing.choice(gaps)
        self.next_input = t
        return last + self.arrival

    def reset(self, first, length):
        """rst_n low from cycle first for length cycles, which loses every occurrence and
        subcarrier scheduled from then on."""
        self.reset_cycles = set(range(first, first + length))
        self.captures = {t: o for t, o in self.captures.items() if t < first}
        self.arrivals = {t: a for t, a in self.arrivals.items() if t < first}
        self.next_input = first + length

    async def drive(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            now = self.cycle
            self.idle()
            dut.llr_clip.value = self.clip_now
            self.clips[now] = self.clip_now

            # a reset loses the subcarriers in flight, and inputs in its first cycle are ignored
            if now in self.reset_cycles:
                dut.rst_n.value = 0
                if now - 1 not in self.reset_cycles:
                    self.pending.clear()
                    self.ring = 0
                    stray = self.occurrence(LAYERS, self.random_mods(), 1)
                    dut.rec_valid.value = 1
                    dut.rec.value = stray.record.pack()
                    dut.rec_layers.value = LAYERS
                    dut.in_valid.value = 1
                    dut.in_est.value = kbest.pack_estimates(*stray.estimates[0])
                continue
            dut.rst_n.value = 1

            capture = self.captures.pop(now, None)
            if capture is not None:
                dut.rec_valid.value = 1
                dut.rec.value = capture.record.pack()
                dut.rec_mods.value = pack_mods(capture.mods)
                dut.rec_layers.value = capture.layers
            arrival = self.arrivals.pop(now, None)
            if arrival is not None:
                occurrence, n = arrival
                est = occurrence.estimates[n]
                dut.in_valid.value = 1
                dut.in_index.value = occurrence.index
                dut.in_est.value = kbest.pack_estimates(est[0], est[1])
                self.pending.append((now, occurrence, n))
            if capture is not None:
                await ReadOnly()
                index = int(dut.rec_index.value)
                if index != self.ring:
                    self.errors.append(f"cycle {now}: rec_index {index}, expected {self.ring}")
                capture.index = index
                self.ring = (self.ring + 1) % QUEUE_DEPTH

    async def monitor(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            now = self.cycle
            if not int(dut.out_valid.value):
                continue
            if not self.pending:
                self.errors.append(f"cycle {now}: out_valid without a subcarrier")
                continue
            sent, occurrence, n = self.pending.popleft()
            if now - sent != DEPTH:
                self.errors.append(f"cycle {now}: subcarrier of cycle {sent} after "
                                   f"{now - sent} cycles, expected {DEPTH}")
            if not occurrence.checked:
                self.unchecked += 1
                continue
            clip = self.clips[sent + CLIP_CYCLE]
            self.compare(sent, occurrence, n, clip, int(dut.out_llr.value))

    def compare(self, sent, occurrence, n, clip, got):
        est = np.array([occurrence.estimates[n]], dtype=np.int64)
        scaled = kbest.ScaledRecord(occurrence.record, occurrence.mods, occurrence.layers)
        expected = kbest.llrs(kbest.search(est[:, 0, :], est[:, 1, :], scaled), scaled, clip)[0]
        self.checked += 1
        if kbest.pack_llrs(expected) != got:
            seen = kbest.unpack_llrs(got)
            self.errors.append(
                f"subcarrier of cycle {sent}: layers {occurrence.layers} mods {occurrence.mods} "
                f"est {occurrence.estimates[n].tolist()} clip {clip} record "
                f"{occurrence.record.pack():#x}\n expected {expected.tolist()}\n seen "
                f"{seen.tolist()}")

    async def run_until(self, cycle):
        while self.cycle < cycle + DEPTH + 4:
            await RisingEdge(self.dut.clk)

    def check(self, least=1):
        if self.errors:
            count = len(self.errors)
            raise AssertionError(f"{count} mismatches, the first ones:\n"
                                 + "\n".join(self.errors[:4]))
        assert not self.pending and not self.arrivals and not self.captures, \
            f"{len(self.pending)} subcarriers still expected"
        assert self.checked >= least, f"only {self.checked} subcarriers checked"

    def occurrence(self, layers, mods, count, extreme=False, full_scale=False):
        extreme = extreme or not 1 <= layers <= LAYERS
        record, h, nvar = random_record(self.rng, layers, extreme)
        channel = None if extreme else (h, nvar)
        estimates = random_estimates(self.rng, count, mods, layers, channel, full_scale)
        return Occurrence(record, mods, layers, estimates)

    def random_mods(self):
        return [int(m) for m in self.rng.integers(0, 4, 4)]


@cocotb.test()
async def every_modulation_and_layer_count(dut):
    """Each layer count at each modulation, and mixed modulations, in groups of 12 and 24."""
    tb = Bench(dut, seed=1)
    await tb.start()
    occurrences = []
    for layers in range(1, LAYERS + 1):
        for mod in range(4):
            occurrences.append(tb.occurrence(layers, [mod] * 4, 12))
        for _ in range(3):
            occurrences.append(tb.occurrence(layers, tb.random_mods(), 24))
    end = tb.schedule(occurrences)
    await tb.run_until(end)
    tb.check(least=sum(len(o.estimates) for o in occurrences))


@cocotb.test()
async def random_records(dut):
    """Raw record codes over their whole range, full-scale estimates, random gaps."""
    tb = Bench(dut, seed=2)
    await tb.start()
    occurrences = []
    for _ in range(60):
        layers = int(tb.rng.integers(1, LAYERS + 1))
        occurrences.append(tb.occurrence(layers, tb.random_mods(),
                                         int(tb.rng.choice([1, 3, 12, 24])),
                                         extreme=bool(tb.rng.integers(0, 2)), full_scale=True))
    end = tb.schedule(occurrences, gaps=(0, 0, 1, 2, 5))
    await tb.run_until(end)
    tb.check(least=sum(len(o.estimates) for o in occurrences))


@cocotb.test()
async def ties_by_candidate_index(dut):
    """Estimates on the grid's midpoints and records without couplings give equal partial
    metrics, which the candidate index must order."""
    tb = Bench(dut, seed=8)
    await tb.start()
    occurrences = []
    for layers in range(1, LAYERS + 1):
        for mod in range(4):
            record, _, _ = random_record(tb.rng, layers)
            record.coupling_re = [0] * kbest.PAIR_SLOTS
            record.coupling_im = [0] * kbest.PAIR_SLOTS
            for i in range(layers):
                record.bias[i] = 1 << kbest.KBEST_BIAS_FRAC
            kappa = kbest.KAPPA[mod]
            estimates = []
            for level in (0, 2, -2, 4, 16, 30):
                # ŝ at an even grid level, between two points, in I and Q of every layer
                value = round(level * 1024 * 4096 / kappa)
                est = np.full((2, LAYERS), value, dtype=np.int64)
                est[1] = -value if level % 4 else value
                estimates.append(np.clip(est, -32768, 32767))
            occurrences.append(Occurrence(record, [mod] * 4, layers, estimates))
    end = tb.schedule(occurrences)
    await tb.run_until(end)
    tb.check(least=sum(len(o.estimates) for o in occurrences))


@cocotb.test()
async def one_prb_groups(dut):
    """Occurrences of 12 subcarriers back to back, then one subcarrier each, so that the
    record queue wraps while all its entries are in use."""
    tb = Bench(dut, seed=3)
    await tb.start()
    occurrences = [tb.occurrence(int(tb.rng.integers(1, LAYERS + 1)), tb.random_mods(), 12)
                   for _ in range(20)]
    occurrences += [tb.occurrence(int(tb.rng.integers(1, LAYERS + 1)), tb.random_mods(), 1)
                    for _ in range(40)]
    occurrences += [tb.occurrence(LAYERS, tb.random_mods(), 12) for _ in range(4)]
    end = tb.schedule(occurrences)
    await tb.run_until(end)
    tb.check(least=sum(len(o.estimates) for o in occurrences))


@cocotb.test()
async def layer_counts_outside_the_search(dut):
    """Occurrences with 0 layers or more than the K-best layers keep the latency, and a capture
    is made for them too."""
    tb = Bench(dut, seed=4)
    await tb.start()
    layers = [0, LAYERS + 1, 16, 1, 0, LAYERS]
    occurrences = [tb.occurrence(n, tb.random_mods(), 5) for n in layers]
    end = tb.schedule(occurrences)
    await tb.run_until(end)
    tb.check(least=10)
    assert tb.unchecked == 20


@cocotb.test()
async def llr_clip_cycle(dut):
    """llr_clip is taken in cycle 22 of each subcarrier, and limits every LLR."""
    tb = Bench(dut, seed=5)
    await tb.start()
    occurrence = tb.occurrence(LAYERS, [3] * 4, 24)
    end = tb.schedule([occurrence])
    first = min(tb.arrivals)
    values = [0, 1, 100, 0x7FFF, 37, 5000, 0x1000, 2]
    for cycle in range(first, end):
        await RisingEdge(dut.clk)
        tb.clip_now = values[(cycle - first) % len(values)]
    await tb.run_until(end)
    tb.check(least=24)

    # a clip of 1
    tb.clip_now = 1
    end = tb.schedule([tb.occurrence(LAYERS, tb.random_mods(), 24)])
    await tb.run_until(end)
    tb.check(least=48)


@cocotb.test()
async def reset_in_traffic(dut):
    """A reset with subcarriers in flight loses them and restarts the queue at entry 0, and a
    capture in the first cycle after it is searched correctly."""
    tb = Bench(dut, seed=6)
    await tb.start()
    tb.schedule([tb.occurrence(LAYERS, tb.random_mods(), 12) for _ in range(3)])
    first = min(tb.arrivals) + 30
    done = sum(1 for cycle in tb.arrivals if cycle + DEPTH < first)
    tb.reset(first, 3)
    end = tb.schedule([tb.occurrence(LAYERS, tb.random_mods(), 12) for _ in range(2)])
    await tb.run_until(end)
    tb.check(least=24)
    assert tb.ring == 2
    assert tb.checked == done + 24, f"{tb.checked} subcarriers checked, {done} before the reset"


async def arrival_distance(dut, arrival, seed):
    tb = Bench(dut, seed=seed, arrival=arrival)
    await tb.start()
    occurrences = [tb.occurrence(int(tb.rng.integers(1, LAYERS + 1)), tb.random_mods(), 1)
                   for _ in range(48)]
    occurrences += [tb.occurrence(int(tb.rng.integers(1, LAYERS + 1)), tb.random_mods(), 12)
                    for _ in range(4)]
    end = tb.schedule(occurrences)
    await tb.run_until(end)
    tb.check(least=96)


@cocotb.test()
async def shortest_arrival(dut):
    """Every subcarrier reaches the search 4 cycles after its beat, so that an occurrence of one
    subcarrier reads its entry in the first cycle it can."""
    await arrival_distance(dut, 4, seed=7)


@cocotb.test()
async def longest_arrival(dut):
    """Every subcarrier reaches the search 17 cycles after its beat, the longest distance, at
    which a queue entry is read until the capture 16 occurrences later replaces it."""
    await arrival_distance(dut, 17, seed=9)
