import dataclasses
import math

import numpy as np
import pytest

from olm_model import formats, kbest, kbest_float
from olm_model.kbest import LAYERS, LLR_CLIP_RESET, Record

NORM_SQ = (2, 10, 42, 170)


def _axis(bits):
    # one axis of 3GPP TS 38.211 Section 5.1, bits b(0), b(2), ... or b(1), b(3), ...
    if len(bits) == 1:
        return 1 - 2 * bits[0]
    if len(bits) == 2:
        return (1 - 2 * bits[0]) * (2 - (1 - 2 * bits[1]))
    if len(bits) == 3:
        return (1 - 2 * bits[0]) * (4 - (1 - 2 * bits[1]) * (2 - (1 - 2 * bits[2])))
    return (1 - 2 * bits[0]) * (8 - (1 - 2 * bits[1]) * (4 - (1 - 2 * bits[2])
                                                       * (2 - (1 - 2 * bits[3]))))


def _sat(value, width, seen=None):
    top = (1 << (width - 1)) - 1
    if seen is not None and not -top - 1 <= value <= top:
        seen[width] = seen.get(width, 0) + 1
    return max(-top - 1, min(top, value))


def _direct(est, record, mods, layers, clip, seen=None):
    """The search and the LLRs of one subcarrier, rule by rule with Python integers.

    seen counts the saturations by width.
    """
    side = [1 << (m + 1) for m in mods]
    big_b = [(record.bias[i] * kbest.KAPPA[mods[i]]) >> 20 for i in range(layers)]
    alpha = [min((record.dist[i] * kbest.INV_NORM[mods[i]]) >> 12, (1 << 26) - 1)
             for i in range(layers)]
    rho = [(record.energy[i] * kbest.INV_NORM[mods[i]]) >> 26 for i in range(layers)]
    q_pair = {}
    for i in range(layers):
        for j in range(i + 1, layers):
            m_re, m_im = record.coupling(j, i)
            ratio = kbest.RATIO[mods[i]][mods[j]]
            q_pair[(j, i)] = ((m_re * ratio) >> 16, (m_im * ratio) >> 16)

    g = [((est[j][0] * kbest.KAPPA[mods[j]]) >> 10, (est[j][1] * kbest.KAPPA[mods[j]]) >> 10)
         for j in range(layers)]
    q = []
    for i in range(layers):
        acc_re = 4 * big_b[i] * est[i][0]
        acc_im = 4 * big_b[i] * est[i][1]
        for j in range(i + 1, layers):
            qr, qi = q_pair[(j, i)]
            acc_re += qr * g[j][0] - qi * g[j][1]
            acc_im += qr * g[j][1] + qi * g[j][0]
        q.append((_sat(acc_re >> 12, 32), _sat(acc_im >> 12, 32)))

    def low(c):
        return 2 * ((c - 4096) >> 13) + 1

    def term(i, v, c):
        return (alpha[i] * (((4096 * v - c) ** 2) >> 16)) >> 18

    def energy(i, c):
        return (rho[i] * ((c * c) >> 16)) >> 20

    # a survivor is (invalid, metric, index, points by layer)
    top = layers - 1
    size = side[top]
    c_re, c_im = _sat(q[top][0], 18, seen), _sat(q[top][1], 18, seen)
    high = max(size - 7, -(size - 1))
    base_re = min(max(low(c_re) - 2, -(size - 1)), high)
    base_im = min(max(low(c_im) - 2, -(size - 1)), high)
    candidates = []
    for t_im in range(4):
        for t_re in range(4):
            x, y = base_re + 2 * t_re, base_im + 2 * t_im
            valid = x <= size - 1 and y <= size - 1
            metric = _sat(term(top, x, c_re) + term(top, y, c_im), 24, seen)
            candidates.append((not valid, metric, 4 * t_im + t_re, {top: (x, y)}))
    survivors = sorted(candidates, key=lambda c: c[:3])[:8]

    for i in range(layers - 2, -1, -1):
        size = side[i]
        candidates = []
        for p, (invalid, metric, _, points) in enumerate(survivors):
            c_re, c_im = q[i]
            for j in range(i + 1, layers):
                qr, qi = q_pair[(j, i)]
                x, y = points[j]
                c_re -= qr * x - qi * y
                c_im -= qr * y + qi * x
            c_re, c_im = _sat(c_re, 18, seen), _sat(c_im, 18, seen)
            base_re = min(max(low(c_re), -(size - 1)), size - 3)
            base_im = min(max(low(c_im), -(size - 1)), size - 3)
            for t_im in range(2):
                for t_re in range(2):
                    x, y = base_re + 2 * t_re, base_im + 2 * t_im
                    child = (term(i, x, c_re) + term(i, y, c_im) - energy(i, c_re)
                             - energy(i, c_im))
                    candidates.append((invalid, _sat(metric + child, 24, seen), 4 * p + 2 * t_im + t_re,
                                       {**points, i: (x, y)}))
        survivors = sorted(candidates, key=lambda c: c[:3])[:8]

    llr = np.zeros((LAYERS, 8), dtype=np.int64)
    for i in range(layers):
        half = side[i] // 2
        for bit in range(2 * (mods[i] + 1)):
            best = {}
            for invalid, metric, _, points in survivors:
                if invalid:
                    continue
                v = points[i][bit % 2]
                # the bit rule of the document, on |v| against M / 2, M / 4, ...
                if bit < 2:
                    value = int(v < 0)
                else:
                    u, h = abs(v), half
                    for _ in range(bit // 2 - 1):
                        u, h = abs(u - h), h // 2
                    value = int(u > h)
                best[value] = min(best.get(value, metric), metric)
            if 1 not in best:
                llr[i, bit] = clip
            elif 0 not in best:
                llr[i, bit] = -clip
            else:
                llr[i, bit] = max(-clip, min(clip, best[1] - best[0]))
    return llr, survivors


def _channel_record(rng, layers, snr_db=(0, 30), spread_db=0.0):
    h = (rng.standard_normal((8, layers)) + 1j * rng.standard_normal((8, layers))) / np.sqrt(2)
    h *= 10 ** (-rng.uniform(0, spread_db, layers) / 20)
    nvar = 10 ** (-rng.uniform(*snr_db) / 10)
    gram = h.conj().T @ h + nvar * np.eye(layers)
    factor = np.linalg.cholesky(gram)
    d = np.real(np.diag(factor)) ** 2
    return h, nvar, gram, Record.from_factors(factor / np.diag(factor), d, nvar)


def _send(rng, h, nvar, gram, mods, count, noise=True):
    layers = h.shape[1]
    grid = np.zeros((count, layers), dtype=np.complex128)
    for k in range(layers):
        const = kbest.CONSTELLATIONS[mods[k]]
        grid[:, k] = rng.choice(const.levels, count) + 1j * rng.choice(const.levels, count)
    x = grid / np.sqrt([NORM_SQ[m] for m in mods[:layers]])
    y = x @ h.T
    if noise:
        y += np.sqrt(nvar / 2) * (rng.standard_normal(y.shape) + 1j * rng.standard_normal(y.shape))
    shat = np.linalg.solve(gram, (y @ h.conj()).T).T * 1024
    est_re = np.zeros((count, LAYERS), dtype=np.int64)
    est_im = np.zeros((count, LAYERS), dtype=np.int64)
    est_re[:, :layers] = np.clip(np.round(shat.real), -32768, 32767)
    est_im[:, :layers] = np.clip(np.round(shat.imag), -32768, 32767)
    return grid, est_re, est_im


def _raw_record(rng):
    top = (1 << 24) - 1
    half = 1 << 23

    def pick(choices):
        return int(choices[rng.integers(len(choices))])
    unsigned = [0, 1, top, int(rng.integers(0, top + 1)), int(rng.integers(0, 1 << 12))]
    signed = [-half, half - 1, 0, int(rng.integers(-half, half)), int(rng.integers(-65536, 65536))]
    return Record([pick(unsigned) for _ in range(LAYERS)], [pick(unsigned) for _ in range(LAYERS)],
                  [pick(unsigned) for _ in range(LAYERS)],
                  [pick(signed) for _ in range(kbest.PAIR_SLOTS)],
                  [pick(signed) for _ in range(kbest.PAIR_SLOTS)])


# constellations and constants

@pytest.mark.parametrize("mod", range(4))
def test_constellation_follows_the_standard(mod):
    const = kbest.CONSTELLATIONS[mod]
    bits = const.bits
    assert const.norm_sq == NORM_SQ[mod]
    points = []
    for word in range(1 << bits):
        b = [(word >> k) & 1 for k in range(bits)]
        re, im = const.map([b])
        assert (int(re[0]), int(im[0])) == (_axis(b[0::2]), _axis(b[1::2])), b
        assert [int(v) for v in const.bits_of(re[0], im[0])] == b
        points.append(complex(int(re[0]), int(im[0])))
    assert len(set(points)) == 1 << bits
    assert sum(p.real ** 2 + p.imag ** 2 for p in points) == NORM_SQ[mod] * len(points)


def test_search_constants():
    for mod, n in enumerate(NORM_SQ):
        assert kbest.KAPPA[mod] == round(4096 * math.sqrt(n))
        assert kbest.INV_NORM[mod] == round((1 << 20) / n)
        for other, m in enumerate(NORM_SQ):
            assert kbest.RATIO[mod][other] == round(4096 * math.sqrt(n / m))


def test_record_layout():
    assert Record.WIDTH == {4: 576, 2: 192, 1: 120}[LAYERS]
    assert [Record.pair_index(j, i) for i in range(LAYERS) for j in range(i + 1, LAYERS)] == \
        list(range(kbest.PAIRS))
    rng = np.random.default_rng(1)
    record = _raw_record(rng)
    word = record.pack()
    assert word >> Record.WIDTH == 0
    back = Record.unpack(word)
    assert vars(back) == vars(record)
    for i in range(LAYERS):
        assert (word >> (72 * i)) & 0xFFFFFF == record.dist[i]
        assert (word >> (72 * i + 24)) & 0xFFFFFF == record.energy[i]
        assert (word >> (72 * i + 48)) & 0xFFFFFF == record.bias[i]
    for p in range(kbest.PAIRS):
        base = 72 * LAYERS + 48 * p
        assert formats.to_signed(word >> base, 24) == record.coupling_re[p]
        assert formats.to_signed(word >> (base + 24), 24) == record.coupling_im[p]
    if LAYERS == 4:
        assert [Record.pair_index(j, i) for j, i in
                [(1, 0), (2, 0), (3, 0), (2, 1), (3, 1), (3, 2)]] == list(range(6))


def test_record_quantizer_saturates():
    d = np.array([1.0, 1.01, 4.0])[:LAYERS]
    record = Record.from_factors(np.eye(len(d)), d, 1.0)
    assert (record.bias[0], record.dist[0], record.energy[0]) == (0xFFFFFF, 0, 0)
    if LAYERS > 1:
        assert record.bias[1] == 0xFFFFFF
        assert record.dist[1] == round(0.01 * 256)


# the search, bit for bit

@pytest.mark.parametrize("seed", range(6))
def test_search_matches_direct_evaluation(seed):
    rng = np.random.default_rng(200 + seed)
    for case in range(40):
        layers = int(rng.integers(1, LAYERS + 1))
        mods = [int(m) for m in rng.integers(0, 4, 4)]
        if case % 2:
            record = _raw_record(rng)
            est_re = rng.integers(-32768, 32768, (4, LAYERS))
            est_im = rng.integers(-32768, 32768, (4, LAYERS))
            est_re[0] = -32768
            est_im[1] = 32767
        else:
            h, nvar, gram, record = _channel_record(rng, layers)
            _, est_re, est_im = _send(rng, h, nvar, gram, mods, 4)
        clip = int(rng.choice([LLR_CLIP_RESET, 0, 1, int(rng.integers(0, 1 << 15))]))
        got = kbest.detect(est_re, est_im, record, mods, layers, clip)
        scaled = kbest.ScaledRecord(record, mods, layers)
        result = kbest.search(est_re, est_im, scaled)
        for n in range(len(est_re)):
            est = [(int(est_re[n, k]), int(est_im[n, k])) for k in range(LAYERS)]
            expected, survivors = _direct(est, record, mods, layers, clip)
            assert got[n].tolist() == expected.tolist(), (case, n, layers, mods)
            assert result.metric[n].tolist() == [s[1] for s in survivors]
            assert result.valid[n].tolist() == [not s[0] for s in survivors]


def test_saturated_centre_and_metrics():
    rng = np.random.default_rng(7)
    top = (1 << 24) - 1
    half = 1 << 23
    seen = {}
    for _ in range(60):
        mods = [int(m) for m in rng.integers(0, 4, 4)]
        record = Record([top] * LAYERS, [top] * LAYERS, [top] * LAYERS,
                        [int(rng.choice([-half, half - 1])) for _ in range(kbest.PAIR_SLOTS)],
                        [int(rng.choice([-half, half - 1])) for _ in range(kbest.PAIR_SLOTS)])
        est_re = rng.choice([-32768, 32767], (2, LAYERS))
        est_im = rng.choice([-32768, 32767], (2, LAYERS))
        got = kbest.detect(est_re, est_im, record, mods, LAYERS)
        for n in range(2):
            est = [(int(est_re[n, k]), int(est_im[n, k])) for k in range(LAYERS)]
            expected, _ = _direct(est, record, mods, LAYERS, LLR_CLIP_RESET, seen)
            assert got[n].tolist() == expected.tolist()
    assert seen.get(18) and seen.get(24), seen


# against the float64 K-best of the evaluation with the same K, C, boxes and order

# the record saturates b_i just below 16
PLAN = dataclasses.replace(kbest_float.PLAN, b_max=16.0, clip=LLR_CLIP_RESET / 64.0)


@pytest.mark.parametrize("layers", range(1, LAYERS + 1))
def test_against_float64_kbest(layers):
    """The bit-exact LLRs follow kbest_float's search of the plan on channels of 0 to 30 dB and
    users up to 20 dB apart, with the record quantized from the same factors."""
    rng = np.random.default_rng(11 + layers)
    names = list(kbest_float.MODULATION_BITS)
    close = total = 0
    for _ in range(60):
        mods = [int(m) for m in rng.integers(0, 4, 4)]
        h, nvar, gram, _ = _channel_record(rng, layers, spread_db=20.0)
        lower, d = kbest_float.ldl(gram)
        record = Record.from_factors(lower, d, nvar)
        _, est_re, est_im = _send(rng, h, nvar, gram, mods, 8)
        got = kbest.detect(est_re, est_im, record, mods, layers) / 64.0
        shat = (est_re[:, :layers] + 1j * est_im[:, :layers]) / 1024.0
        float_mods = [names[m] for m in mods[:layers]]
        metric, path_re, path_im, _ = kbest_float.kbest_search(shat, lower, d, nvar, float_mods,
                                                               PLAN)
        expected = kbest_float.survivor_llr(metric, path_re, path_im, float_mods, PLAN.clip)
        for k in range(layers):
            bits = kbest.bits_per_symbol(mods[k])
            diff = np.abs(got[:, k, :bits] - expected[:, k, :bits])
            close += int(np.sum(diff <= 0.2 + 0.05 * np.abs(expected[:, k, :bits])))
            total += diff.size
    assert close >= 0.95 * total, f"{close} of {total} LLRs near the float64 K-best"


# rules of the LLRs

@pytest.mark.parametrize("layers", range(1, LAYERS + 1))
@pytest.mark.parametrize("mod", range(4))
def test_sign_convention_every_modulation(layers, mod):
    """Without noise on a strong channel every bit has the sign of the sent bit."""
    rng = np.random.default_rng(30 + 4 * layers + mod)
    mods = [mod] * 4
    h = (rng.standard_normal((8, layers)) + 1j * rng.standard_normal((8, layers))) * 4
    nvar = 1e-3
    gram = h.conj().T @ h + nvar * np.eye(layers)
    factor = np.linalg.cholesky(gram)
    record = Record.from_factors(factor / np.diag(factor), np.real(np.diag(factor)) ** 2, nvar)
    grid, est_re, est_im = _send(rng, h, nvar, gram, mods, 24, noise=False)
    llr = kbest.detect(est_re, est_im, record, mods, layers)
    const = kbest.CONSTELLATIONS[mod]
    for n in range(24):
        for k in range(layers):
            sent = const.bits_of(int(grid[n, k].real), int(grid[n, k].imag))
            for bit in range(const.bits):
                assert llr[n, k, bit] != 0
                assert (llr[n, k, bit] < 0) == bool(sent[bit]), (n, k, bit)
            assert not llr[n, k, const.bits:].any()
        assert not llr[n, layers:].any()


def test_mixed_modulations_and_unused_inputs():
    """Layers of different orders, and noise in the record, estimates and orders of the layers
    at or above the count, which are never read."""
    rng = np.random.default_rng(41)
    for layers in range(1, LAYERS + 1):
        for _ in range(10):
            mods = [int(m) for m in rng.integers(0, 4, 4)]
            h, nvar, gram, record = _channel_record(rng, layers, snr_db=(20, 30))
            _, est_re, est_im = _send(rng, h, nvar, gram, mods, 6)
            base = kbest.detect(est_re, est_im, record, mods, layers)
            noisy = Record.unpack(record.pack())
            for i in range(layers, LAYERS):
                noisy.bias[i], noisy.dist[i], noisy.energy[i] = rng.integers(0, 1 << 24, 3)
            for j in range(LAYERS):
                for i in range(j):
                    if j >= layers:
                        p = Record.pair_index(j, i)
                        noisy.coupling_re[p] = int(rng.integers(-(1 << 23), 1 << 23))
            noisy_mods = mods[:layers] + [int(m) for m in rng.integers(0, 4, 4 - layers)]
            est_re[:, layers:] = rng.integers(-32768, 32768, (6, LAYERS - layers))
            est_im[:, layers:] = rng.integers(-32768, 32768, (6, LAYERS - layers))
            assert (kbest.detect(est_re, est_im, noisy, noisy_mods, layers) == base).all()


def test_clip_and_one_sided_bits():
    """A 256-QAM corner point: the root box holds one value of the outer bits, so they take
    the clip with the sign of that value, and every LLR stays within the clip."""
    record = Record.from_factors(np.eye(1), np.array([11.0]), 1.0)
    const = kbest.CONSTELLATIONS[kbest.QAM256]
    shat = complex(15, -15) / math.sqrt(170) * 10 / 11 * 1024
    est_re = np.zeros((1, LAYERS), dtype=np.int64)
    est_im = np.zeros((1, LAYERS), dtype=np.int64)
    est_re[0, 0], est_im[0, 0] = round(shat.real), round(shat.imag)
    sent = const.bits_of(15, -15)
    for clip in (LLR_CLIP_RESET, 1000, 3, 1, 0):
        llr = kbest.detect(est_re, est_im, record, [kbest.QAM256] * 4, 1, clip)[0, 0]
        assert np.all(np.abs(llr) <= clip)
        # sign bits and the first magnitude bits are the same in the whole 4 x 4 box
        for bit in (0, 1, 2, 3):
            assert llr[bit] == (-clip if sent[bit] else clip)
        if clip >= 1000:
            assert all(abs(llr[bit]) < clip for bit in (4, 5, 6, 7))
            assert all((llr[bit] < 0) == bool(sent[bit]) for bit in (4, 5, 6, 7))


def test_qpsk_root_has_four_valid_survivors():
    record = Record.from_factors(np.eye(1), np.array([3.0]), 1.0)
    scaled = kbest.ScaledRecord(record, [kbest.QPSK] * 4, 1)
    est = np.zeros((1, LAYERS), dtype=np.int64)
    est[0, 0] = 600
    result = kbest.search(est, -est, scaled)
    assert result.valid[0].tolist() == [True] * 4 + [False] * 4
    assert sorted(zip(result.x[0, :4, 0], result.y[0, :4, 0])) == \
        [(-1, -1), (-1, 1), (1, -1), (1, 1)]
    assert list(result.metric[0, :4]) == sorted(result.metric[0, :4])


@pytest.mark.skipif(LAYERS < 2, reason="two layers")
def test_weak_layer_outer_point():
    """Two orthogonal layers, layer 0 at d_0/σ² = 2 with 64-QAM 7+7j and no noise: the search
    centres on b_0 z_0 = 7+7j, finds the sent point and gives its bits the right sign."""
    nvar = 1.0
    d = np.array([2.0, 101.0])
    record = Record.from_factors(np.eye(2), d, nvar)
    mods = [kbest.QAM64, kbest.QPSK, 0, 0]
    s0 = complex(7, 7) / math.sqrt(42)
    s1 = complex(1, -1) / math.sqrt(2)
    shat = np.array([s0 * 1 / 2, s1 * 100 / 101]) * 1024
    est_re = np.zeros((1, LAYERS), dtype=np.int64)
    est_im = np.zeros((1, LAYERS), dtype=np.int64)
    est_re[0, :2] = np.round(shat.real)
    est_im[0, :2] = np.round(shat.imag)
    scaled = kbest.ScaledRecord(record, mods, 2)
    result = kbest.search(est_re, est_im, scaled)
    assert result.valid[0, 0]
    assert (result.x[0, 0, 0], result.y[0, 0, 0]) == (7, 7)
    assert (result.x[0, 0, 1], result.y[0, 0, 1]) == (1, -1)
    llr = kbest.llrs(result, scaled, LLR_CLIP_RESET)[0]
    sent = kbest.CONSTELLATIONS[kbest.QAM64].bits_of(7, 7)
    for bit in range(6):
        assert llr[0, bit] != 0 and (llr[0, bit] < 0) == bool(sent[bit]), bit
    assert llr[1, :2].tolist() == [12800, -12800]


def test_word_layout():
    llr = np.zeros((LAYERS, 8), dtype=np.int64)
    llr[0, 0] = -1
    llr[LAYERS - 1, 7] = 0x1234
    word = kbest.pack_llrs(llr)
    assert word & 0xFFFF == 0xFFFF
    assert word >> (16 * (8 * LAYERS - 1)) == 0x1234
    assert kbest.pack_llrs(llr) < 1 << kbest.UL_OUT_W
    assert (kbest.unpack_llrs(word) == llr).all()
    assert kbest.pack_estimates([1, -1, 3, 4][:LAYERS], [-2, 2, 5, 6][:LAYERS]) & 0xFFFFFFFF == \
        (0xFFFE << 16) | 1
