import sys
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

from olm_model import channels, chain, detect, formats, gram, inv, kbest, structs, wform  # noqa: E402
from olm_model.top import (POST_CYCLES, STATUS_BITS, UL_LATENCY, TopModel, alloc_words,  # noqa: E402
                           replay)
from tb.streams import antenna_words, ce_words  # noqa: E402
from tb.traffic import modulated  # noqa: E402

KL = structs.KBEST_LAYERS
TOP = (1 << structs.KBEST_REC_W) - 1


def ldl(a):
    """Float LDL^H of a Hermitian matrix: unit lower L and the pivots."""
    size = a.shape[0]
    lower = np.eye(size, dtype=complex)
    d = np.zeros(size)
    work = np.array(a, dtype=complex)
    for i in range(size):
        d[i] = work[i, i].real
        lower[i + 1:, i] = work[i + 1:, i] / d[i]
        work[i + 1:, i + 1:] -= np.outer(lower[i + 1:, i], np.conj(lower[i + 1:, i])) * d[i]
    return lower, d


def gram_float(chan, layers):
    h = chan.h_re[:, :layers] + 1j * chan.h_im[:, :layers]
    sigma2 = float(formats.ufloat16_decode(chan.nvar))
    return h.conj().T @ h + sigma2 * np.eye(layers), sigma2


def groups(layer_counts=range(1, KL + 1), kinds=("rayleigh", "rayleigh_spread", "los"), seeds=3):
    for kind in kinds:
        for layers in layer_counts:
            for seed in range(seeds):
                yield kind, layers, channels.make_group(kind, layers, 40 + seed, snr_db=8 + 6 * seed)


# factors of the leading block

@pytest.mark.parametrize("kind", ["rayleigh", "rayleigh_spread", "rank_deficient"])
def test_ldl_factors_rebuild_the_leading_block(kind):
    for seed in range(4):
        chan = channels.make_group(kind, structs.NUM_LAYER, 70 + seed, snr_db=15)
        a_re, a_im, bexp = gram.gram(chan.h_re, chan.h_im, structs.NUM_LAYER, chan.nvar)
        *_, factors = inv.invert_with_factors(a_re, a_im, structs.NUM_LAYER, 0)
        d = np.array([mant * 2.0 ** exp for mant, exp in factors["pivots"]])
        lower = np.eye(KL, dtype=complex)
        for j in range(1, KL):
            for i in range(j):
                re, im, exp = factors["coefs"][j * (j - 1) // 2 + i]
                lower[j, i] = -(re + 1j * im) * 2.0 ** exp
        for mant, _ in factors["pivots"]:
            assert (1 << 23) <= mant < (1 << 24)

        # Ã is A * 2^-(bexp + 23); its leading block is L D L^H up to the rounding of olm_inv
        a = (np.asarray(a_re, dtype=float) + 1j * np.asarray(a_im, dtype=float))[:KL, :KL]
        a *= 2.0 ** -(structs.GRAM_W - 1)
        rebuilt = lower @ np.diag(d) @ lower.conj().T
        if kind != "rank_deficient":
            assert np.max(np.abs(rebuilt - a)) <= 1e-5 * np.max(np.abs(a))
        float_lower, float_d = ldl(a)
        assert np.allclose(d, float_d, rtol=1e-4, atol=1e-6 * np.max(np.abs(a)))


def test_ldl_word_layout():
    factors = {"pivots": [((1 << 23) + 5 * j, -30 - j) for j in range(KL)],
               "coefs": [(-(1 << 22) + n, 1000 * n - 7, -3 * n) for n in range(KL * (KL - 1) // 2)]}
    word = inv.ldl_word(factors)
    assert word >> structs.ldl_t.width == 0
    assert structs.ldl_t.width == 34 * KL + 58 * (KL * (KL - 1) // 2)
    for j, (mant, exp) in enumerate(factors["pivots"]):
        assert (word >> (34 * j)) & formats.mask(24) == mant
        assert formats.to_signed((word >> (34 * j + 24)) & formats.mask(10), 10) == exp
    for n, (re, im, exp) in enumerate(factors["coefs"]):
        base = 34 * KL + 58 * n
        assert formats.to_signed((word >> base) & formats.mask(24), 24) == re
        assert formats.to_signed((word >> (base + 24)) & formats.mask(24), 24) == im
        assert formats.to_signed((word >> (base + 48)) & formats.mask(10), 10) == exp


# weight formation of a K-best job

def test_record_against_float_factors():
    for kind, layers, chan in groups():
        result = chain.weights_for_group(chan.h_re, chan.h_im, layers, chan.nvar, det=1)
        assert result["kbest"]
        got = kbest.Record.unpack(result["record"])
        a, sigma2 = gram_float(chan, layers)
        lower, d = ldl(a)
        want = kbest.Record.from_factors(lower, d, sigma2)
        label = f"{kind} L{layers} seed {chan.seed}"
        for i in range(layers):
            assert abs(got.dist[i] - want.dist[i]) <= max(2, want.dist[i] >> 16), label
            assert abs(got.energy[i] - want.energy[i]) <= 4 + (TOP >> 18), label
            assert abs(got.bias[i] - want.bias[i]) <= 2, label
            for j in range(i + 1, layers):
                for part_got, part_want in zip(got.coupling(j, i), want.coupling(j, i)):
                    assert abs(part_got - part_want) <= 2 + (abs(part_want) >> 16), label
        for i in range(layers, KL):
            assert (got.dist[i], got.energy[i], got.bias[i]) == (0, 0, 0), label
        for p in range(structs.KBEST_PAIR_SLOTS):
            j = next((j for j in range(KL) for i in range(j) if kbest.Record.pair_index(j, i) == p),
                     None)
            if j is None or j >= layers:
                assert got.coupling_re[p] == got.coupling_im[p] == 0, label


def test_record_without_noise_and_at_rank_deficiency():
    chan = channels.make_group("rayleigh", KL, 5, snr_db=20)
    result = chain.weights_for_group(chan.h_re, chan.h_im, KL, 0, det=1)
    record = kbest.Record.unpack(result["record"])
    assert record.energy[:KL] == [TOP] * KL
    assert record.bias[:KL] == [1 << 20] * KL
    assert record.dist[:KL] == [TOP] * KL

    if KL >= 2:
        chan = channels.make_group("rank_deficient", 2, 3, snr_db=30)
        result = chain.weights_for_group(chan.h_re, chan.h_im, 2, chan.nvar, det=1)
        record = kbest.Record.unpack(result["record"])
        # the second of two equal strong users has a pivot of about twice the noise
        assert abs(record.bias[1] - (2 << 20)) < 1 << 15
        assert abs(record.dist[1] - (1 << 8)) < 8
        assert result["pivot_flag"]


def test_kbest_rows_and_sideband():
    for kind, layers, chan in groups(seeds=1):
        linear = chain.weights_for_group(chan.h_re, chan.h_im, layers, chan.nvar)
        result = chain.weights_for_group(chan.h_re, chan.h_im, layers, chan.nvar, det=1)
        weights = result["weights"]
        assert np.array_equal(weights.w_re, linear["weights"].w_re)
        assert np.array_equal(weights.w_im, linear["weights"].w_im)
        side = weights.side
        assert side["grp"]["det"] == 1 and linear["weights"].side["grp"]["det"] == 0
        for k in range(structs.NUM_LAYER):
            entry = side["layer"][k]
            if k < layers:
                assert entry["scale"] == 1 << 15
                assert entry["shift"] == min(max(5 - weights.row_exp[k], 0), 63)
            else:
                assert entry["scale"] == entry["shift"] == 0
            assert entry["gain"] == entry["nvar"] == 0

        # the record sits in the sideband row or in a row of its own, every other bit zero
        side_row = structs.ul_side_row_t.pack(weights.side)
        rows = weights.store_rows
        assert len(rows) == structs.UL_WS_ROWS_PER_SLOT
        record_row = rows[structs.WS_REC_ROW]
        assert record_row >> structs.WS_REC_LSB & formats.mask(structs.KBEST_RECORD_W) == \
            result["record"]
        if structs.WS_REC_ROW == structs.WS_SIDE_ROW:
            assert record_row == side_row | result["record"] << structs.WS_REC_LSB
        else:
            assert record_row == result["record"] and rows[structs.WS_SIDE_ROW] == side_row
        assert linear["record"] == 0
        assert all(row == 0 for row in linear["weights"].store_rows[structs.NUM_LAYER + 1:])


def test_kbest_job_needs_one_to_kbest_layers():
    assert not wform.is_kbest(1, 0)
    assert wform.is_kbest(1, KL)
    assert not wform.is_kbest(0, 1)
    if KL < structs.NUM_LAYER:
        chan = channels.make_group("rayleigh", KL + 1, 3, snr_db=20)
        result = chain.weights_for_group(chan.h_re, chan.h_im, KL + 1, chan.nvar, det=1)
        assert not result["kbest"] and result["record"] == 0
        assert result["weights"].side["layer"][0]["gain"] != 0


def test_kbest_estimate_is_the_biased_mmse_estimate():
    for kind, layers, chan in groups(kinds=("rayleigh",), seeds=2):
        result = chain.weights_for_group(chan.h_re, chan.h_im, layers, chan.nvar, det=1)
        _, y_re, y_im = modulated(chan, 24, [0] * layers, seed=1)
        x_re, x_im, sat = detect.detect(y_re, y_im, result["rows"])
        a, _ = gram_float(chan, layers)
        h = chan.h_re[:, :layers] + 1j * chan.h_im[:, :layers]
        biased = (np.linalg.solve(a, h.conj().T @ (y_re + 1j * y_im).T)).T * 2.0 ** 10
        error = (x_re[:, :layers] + 1j * x_im[:, :layers]) - biased
        assert np.max(np.abs(error)) <= 2.0 + 2e-3 * np.max(np.abs(biased))
        assert not sat.any()


# top level

class Run:
    """A slot of K-best groups fed to the top model in cycle order."""

    def __init__(self, n_prb=8, llr_clip=None):
        self.events = []
        self.cycle = 10
        self.n_prb = n_prb
        self.groups = -(-n_prb // 4)
        self.model = TopModel()
        self.write("CTRL", n_prb << 16 | 1)
        self.write("HOLD_TIMEOUT", 0xFFFFFF)
        if llr_clip is not None:
            self.write("LLR_CLIP", llr_clip)
        self.chans = {}

    def write(self, name, value, index=0):
        self.cycle += 3
        self.events.append((self.cycle, 1, "apb", (self.model.map.address(name, index), value, 0xF)))

    def program(self, entries):
        for group, entry in enumerate(entries):
            self.chans.setdefault(group, channels.make_group(
                "rayleigh_spread", entry["ul_layers"], 90 + group, snr_db=12))
            for word, value in enumerate(alloc_words(**entry)):
                self.write("ALLOC_ENTRY", value, (group, word))
        self.write("ALLOC_CTRL", 1)

    def ce(self, slot, symbol, layers):
        self.cycle += 4
        for group in range(self.groups):
            chan = self.chans[group]
            user = structs.ce_user_t.pack(group=group, symbol=symbol, slot=slot, dir=0)
            words = ce_words(chan.h_re, chan.h_im)
            for index, word in enumerate(words):
                self.events.append((self.cycle, 2, "ce", (user, word, index == len(words) - 1)))
                self.cycle += 1
            self.cycle += 190 - len(words)

    def data(self, slot, symbol, mods):
        self.cycle += 2
        for subc in range(12 * self.n_prb):
            group = subc // structs.SC_PER_GROUP
            chan = self.chans[group]
            _, y_re, y_im = modulated(chan, 1, mods[group], seed=(slot, symbol, subc))
            for half, word in enumerate(antenna_words(y_re[0], y_im[0])):
                user = structs.ul_ant_user_t.pack(slot=slot, symbol=symbol, subc=subc, half=half)
                last = half == 1 and subc == 12 * self.n_prb - 1
                self.events.append((self.cycle, 3, "ul", (user, word, last)))
                self.cycle += 1

    def replay(self):
        return replay(self.model, self.events)


def entries_of(layers, det, mods, dmrs=0b1):
    return [{"ul_layers": layers[g], "ul_nvar": 0x2800, "dmrs_mask": dmrs, "det": det[g],
             "mods": mods[g]} for g in range(len(layers))]


def test_top_kbest_outputs_and_counters():
    layers = [min(count, structs.NUM_LAYER) for count in (1, 2, 3, KL)]
    if structs.NUM_LAYER > KL:
        layers[2] = KL + 1
    det = [1, 1, 1, 0]
    mods = [[3, 0, 0, 0], [1, 2, 0, 0], [2, 2, 3, 0], [3, 1, 0, 2]]
    run = Run(n_prb=16, llr_clip=0x1234)
    run.program(entries_of(layers, det, mods))
    run.data(700, 0, mods)
    run.ce(700, 0, layers)
    run.cycle += 2500
    run.data(700, 1, mods)
    model = run.replay()

    assert model.register("LLR_CLIP") == 0x1234
    assert UL_LATENCY == (46 if structs.ANT_PER_BEAT == 32 else 44)
    kbest_groups = [g for g in range(4) if det[g] and layers[g] <= KL]
    assert model.register("KBEST_CNT") == len(kbest_groups)
    linear_kbest = [g for g in range(4) if det[g] and layers[g] > KL]
    assert model.register("KBEST_LINEAR_CNT") == len(linear_kbest)
    assert bool(model.register("STATUS") >> STATUS_BITS.index("KBEST_LINEAR") & 1) == \
        bool(linear_kbest)

    for occ in model.occurrences:
        if occ.symbol == 0:
            assert occ.outcome == "missing"
            continue
        assert occ.outcome == "weights" and occ.mods == mods[occ.group]
        for exp in occ.outputs:
            assert exp.x["kbest"] == (occ.group in kbest_groups)
            if not exp.x["kbest"]:
                continue
            assert exp.x["clips"] == [0x1234]
            assert not any(exp.x["gain"]) and not any(exp.x["nvar"])
            rows = occ.job.result["rows"]
            x_re, x_im, _ = detect.detect(exp.y_re[None, :], exp.y_im[None, :], rows)
            record = kbest.Record.unpack(occ.job.result["record"])
            llr = kbest.detect(x_re[:, :KL], x_im[:, :KL], record, occ.mods, occ.layers, 0x1234)
            assert exp.x["llr"][0x1234] == kbest.pack_llrs(llr[0])
            words = kbest.unpack_llrs(exp.x["llr"][0x1234])
            for k in range(KL):
                used = 2 * (occ.mods[k] + 1) if k < occ.layers else 0
                assert not words[k, used:].any()
                assert np.all(np.abs(words[k]) <= 0x1234)


def test_top_modulation_from_the_data_slot():
    """Data before a slot's DMRS use the previous slot's weights with the new slot's orders."""
    layers = [min(2, KL)] * 2
    run = Run(n_prb=8)
    old = [[1, 1, 0, 0]] * 2
    new = [[2, 3, 0, 0]] * 2
    run.program(entries_of(layers, [1, 1], old, dmrs=0b100))
    run.data(800, 0, old)
    run.ce(800, 2, layers)
    run.cycle += 2500
    run.data(800, 3, old)
    run.program(entries_of(layers, [1, 1], new, dmrs=0b100))
    run.data(801, 0, new)
    model = run.replay()
    occurrences = {(occ.slot, occ.symbol, occ.group): occ for occ in model.occurrences}
    for group in range(2):
        before = occurrences[(801, 0, group)]
        assert before.outcome == "weights"
        assert before.version.slot == 800
        assert before.mods == new[group]
        assert occurrences[(800, 3, group)].mods == old[group]


def test_top_llr_clip_written_in_flight():
    run = Run(n_prb=4)
    run.program(entries_of([1], [1], [[0, 0, 0, 0]]))
    run.data(900, 0, [[0, 0, 0, 0]])
    run.ce(900, 0, [1])
    run.cycle += 2500
    run.data(900, 1, [[0, 0, 0, 0]])
    written = run.cycle - 30
    run.events.append((written, 1, "apb", (run.model.map.address("LLR_CLIP"), 7, 0xF)))
    model = run.replay()
    outputs = [exp for exp in model.expected if exp.x is not None]
    assert outputs[0].x["clips"] == [structs.LLR_CLIP_RESET]
    straddling = [exp for exp in outputs if exp.cycle < written <= exp.cycle + UL_LATENCY]
    assert straddling and all(exp.x["clips"] == [structs.LLR_CLIP_RESET, 7] for exp in straddling)
    assert outputs[-1].x["clips"] == [7]
    assert model.register("LLR_CLIP") == 7


def test_kbest_report_follows_the_ce_drop_reports():
    run = Run(n_prb=4)
    run.program(entries_of([1], [1], [[0, 0, 0, 0]]))
    run.data(901, 0, [[0, 0, 0, 0]])
    run.ce(901, 0, [1])
    last = max(cycle for cycle, _, kind, _ in run.events if kind == "ce")
    model = TopModel()
    for event in sorted(run.events, key=lambda e: (e[0], e[1])):
        cycle, _, kind, payload = event
        if kind == "apb":
            model.apb_write(cycle, *payload)
        elif kind == "ul":
            model.ul_beat(cycle, *payload)
        else:
            model.ce_beat(cycle, *payload)
    model._report(last + POST_CYCLES - 1)
    assert model.counters["KBEST"] == 0
    model._report(last + POST_CYCLES)
    assert model.counters["KBEST"] == 1


def test_alloc_word3():
    model = TopModel()
    address = model.map.address("ALLOC_ENTRY", (3, 3))
    model.apb_write(10, address, 0xFFFF_FFFF)
    assert model.alloc.read(3, 3) == 0xFF01
    assert alloc_words(det=1, mods=[0, 1, 2, 3])[3] == 0b11_10_01_00_0000_0001
    assert len(alloc_words(ul_layers=2)) == 3


# a weak layer of a 20 dB spread at low SNR, against the float64 K-best

@pytest.mark.xfail(strict=True, reason="against the float64 K-best of the specified search (b "
                   "at most 16), two-layer groups 20 dB apart at 4 to 10 dB reach only -18.6 to "
                   "-26.9 dB at CFG_DEFAULT and -13.7 to -26.0 dB at CFG_REDUCED, with up to 2 "
                   "opposite signs where |LLR| > 1, short of -30 dB")
def test_weak_layer_against_float_kbest():
    from olm_model import kbest_accuracy, kbest_float

    names = ["qpsk", "16qam", "64qam", "256qam"]
    config = kbest_accuracy.SPECIFIED
    failures = []
    for group, mods in enumerate([[2, 2], [3, 3], [2, 3], [3, 2]]):
        for snr in (4.0, 6.0, 8.0, 10.0):
            chan = channels.make_group("rayleigh_spread", 2, 3300 + group, snr_db=snr,
                                       spread_db=20.0)
            result = chain.weights_for_group(chan.h_re, chan.h_im, 2, chan.nvar, det=1)
            _, y_re, y_im = modulated(chan, 48, mods, seed=1)
            x_re, x_im, _ = detect.detect(y_re, y_im, result["rows"])
            llr = kbest.detect(x_re[:, :KL], x_im[:, :KL], kbest.Record.unpack(result["record"]),
                               mods + [0, 0], 2).astype(float)

            # float LLRs are in natural-log units, one LLR word LSB is 2^-6 of them
            h = chan.h_re + 1j * chan.h_im
            sigma2 = float(formats.ufloat16_decode(chan.nvar))
            reference = kbest_float.kbest_detect(h, sigma2, y_re + 1j * y_im,
                                                 [names[m] for m in mods], config) * 64
            error = power = 0.0
            flips = 0
            for k in range(2):
                bits = 2 * (mods[k] + 1)
                got, want = llr[:, k, :bits], reference[:, k, :bits]
                error += np.sum((got - want) ** 2)
                power += np.sum(want ** 2)
                flips += int(np.sum((np.abs(want) > 64) & (np.sign(got) != np.sign(want))))
            ratio_db = 10 * np.log10(error / power) if error else -np.inf
            if ratio_db > -30 or flips:
                failures.append(f"orders {mods} at {snr} dB: {ratio_db:.1f} dB, {flips} flips")
    assert not failures, "\n".join(failures)


def test_llr_clip_of_beats_before_rst_n():
    model = TopModel()
    model.apb_write(20, model.map.address("LLR_CLIP"), 9)
    model.rst(500, 0)
    model.rst(510, 1)
    assert model.llr_clips(100) == [9]
    assert model.llr_clips(480) == [9, structs.LLR_CLIP_RESET]
    assert model.llr_clips(600) == [structs.LLR_CLIP_RESET]
