import re
from fractions import Fraction
from pathlib import Path

import numpy as np
import pytest

from olm_model import channels, formats, gram, inv
from olm_model.structs import NUM_ANT, NUM_LAYER

GUARD = inv.ROW_GUARD
HALF = 2 ** (inv.GRAM_W - 2)


def test_recip_accuracy_all_operands():
    f = np.arange(1 << 23, 1 << 24, dtype=np.int64)
    g = inv.recip_mantissa_array(f)
    error = np.abs(g - 2.0 ** 47 / f)
    worst = int(np.argmax(error))
    assert error[worst] <= 1.13, f"RECIP({f[worst]}) = {g[worst]}, {error[worst]:.3f} LSB off"
    assert np.all((g >= 1 << 23) & (g <= (1 << 24) - 1))
    for value in (1 << 23, (1 << 23) + 1, 12345678, (1 << 24) - 1):
        assert inv.recip_mantissa(value) == g[value - (1 << 23)]


def test_rsqrt_accuracy_all_operands():
    f = np.arange(1 << 22, 1 << 24, dtype=np.int64)
    g = inv.rsqrt_mantissa_array(f)
    error = np.abs(g - 2.0 ** 35 / np.sqrt(f.astype(np.float64)))
    worst = int(np.argmax(error))
    assert error[worst] <= 1.2, (
        f"RSQRT({f[worst]}) = {g[worst]} is {error[worst]:.3f} LSB from 2^35/sqrt(f), "
        f"{np.count_nonzero(error > 1.2)} operands above 1.2 LSB")
    for value in (1 << 22, (1 << 23) - 1, 1 << 23, 9999999, (1 << 24) - 1):
        assert inv.rsqrt_mantissa(value) == g[value - (1 << 22)]


def test_seed_tables():
    assert inv.RECIP_SEED[0] == round(2 ** 23 / 257)
    assert all(inv.RECIP_SEED[i] == round(2 ** 23 / (257 + 2 * i)) for i in range(128))
    assert inv.RSQRT_SEED[:32] == [0] * 32
    assert all(abs(inv.RSQRT_SEED[i] - 2 ** 19 / np.sqrt(2 * i + 1)) <= 0.5 for i in range(32, 128))
    assert max(inv.RSQRT_SEED) < 1 << 16 and max(inv.RECIP_SEED) < 1 << 15


def test_recip_and_rsqrt_units_normalize():
    for x in (1, 3, 255, 1 << 20, 5000000, (1 << 24) - 1):
        g, s = inv.recip(x)
        assert abs(g * 2.0 ** (s - 47) * x - 1) < 2 ** -22
        g, s = inv.rsqrt(x)
        assert abs(g * 2.0 ** (s - 35) * np.sqrt(x) - 1) < 2 ** -22
    with pytest.raises(ValueError):
        inv.recip(0)


def _normalize_by_search(re, im, exp):
    # the definition: smallest e with both floors in range, round half up, one carry, the limits
    if re == 0 and im == 0:
        return (0, 0, inv.E_MIN)
    value_re = Fraction(re) * Fraction(2) ** exp
    value_im = Fraction(im) * Fraction(2) ** exp

    def floors(e):
        scale = Fraction(2) ** e
        return value_re / scale // 1, value_im / scale // 1

    def rounded(e):
        scale = Fraction(2) ** e
        return (value_re / scale + Fraction(1, 2)) // 1, (value_im / scale + Fraction(1, 2)) // 1

    e = exp + max(abs(re).bit_length(), abs(im).bit_length()) + 2
    while all(-2 ** 23 <= m <= 2 ** 23 - 1 for m in floors(e - 1)):
        e -= 1
    e = max(e, inv.E_MIN)
    if max(rounded(e)) == 2 ** 23:
        e += 1
    if e <= inv.E_MAX:
        m_re, m_im = rounded(e)
        return int(m_re), int(m_im), e
    m_re, m_im = rounded(inv.E_MAX)
    return (int(max(-2 ** 23, min(2 ** 23 - 1, m_re))),
            int(max(-2 ** 23, min(2 ** 23 - 1, m_im))), inv.E_MAX)


def test_normalize_definition():
    rng = np.random.default_rng(8)
    cases = [(0, 0, 5), (-1, 0, 0), (1, 0, 0), (-(2 ** 23), 0, 0), (2 ** 23, 0, 0),
             (2 ** 23 - 1, -(2 ** 23), 3), (-(2 ** 24), 1, -10), (3, -7, -200), (5, 5, 150),
             (-(2 ** 60), 2 ** 59, 60), (2 ** 24 - 1, 0, 0), (2 ** 24 - 1, -(2 ** 24), -1),
             (2 ** 25 - 2, 2 ** 25 - 3, 7), (-(2 ** 24) - 1, 1, 0), (2 ** 24 - 1, 0, 81),
             (5, -3, -153), (2 ** 23 - 1, 1, inv.E_MIN)]
    for _ in range(300):
        bits = int(rng.integers(1, 80))
        cases.append((int(rng.integers(-2 ** 62, 2 ** 62)) >> (62 - min(bits, 62)),
                      int(rng.integers(-2 ** 62, 2 ** 62)) >> int(rng.integers(0, 63)),
                      int(rng.integers(-220, 150))))
    for re, im, exp in cases:
        assert inv.normalize(re, im, exp) == _normalize_by_search(re, im, exp), (re, im, exp)
        once = inv.normalize(re, im, exp)
        twice = inv.normalize(*once)
        if twice != once:
            # a rounded -2^22 moves one exponent down, same value
            assert -2 ** 22 in once[:2] and twice[2] == once[2] - 1
            assert (twice[0], twice[1]) == (2 * once[0], 2 * once[1])


def _normalize_by_shifter(re, im, exp):
    # the hardware form: one shift to e - 1, two adders and the all-ones carry test
    if re == 0 and im == 0:
        return inv.ZERO
    length = max((v if v >= 0 else ~v).bit_length() for v in (re, im))
    e = max(exp + length - 23, inv.E_MIN)
    if e > inv.E_MAX:
        return None
    v = [x >> (e - 1 - exp) if e - 1 >= exp else x << (exp - e + 1) for x in (re, im)]
    if (1 << 24) - 1 in v:
        return (v[0] + 2) >> 2, (v[1] + 2) >> 2, e + 1
    return (v[0] + 1) >> 1, (v[1] + 1) >> 1, e


def test_normalize_shifter_form():
    rng = np.random.default_rng(5)
    cases = [(2 ** 24 - 1, 5, 0), (2 ** 25 - 1, -(2 ** 25), 0), (-(2 ** 24) - 1, 2 ** 24 - 1, 3)]
    for _ in range(3000):
        bits = int(rng.integers(1, 60))
        value = int(rng.integers(0, 2 ** bits))
        if rng.random() < 0.3:
            value |= (1 << bits) - (1 << max(bits - 26, 0))
        other = int(rng.integers(-(2 ** bits), 2 ** bits))
        sign = 1 if rng.random() < 0.5 else -1
        cases.append((sign * value, other, int(rng.integers(-160, 60))))
    for re, im, exp in cases:
        expected = inv.normalize(re, im, exp)
        if expected[2] < inv.E_MAX:
            assert _normalize_by_shifter(re, im, exp) == expected, (re, im, exp)


def _fused_by_definition(a, c, b):
    # F(a, c, b) with Fractions: 76-bit window below the larger magnitude bound, then N
    if (c[0], c[1]) == (0, 0) or (b[0], b[1]) == (0, 0):
        return a
    p_re = c[0] * b[0] - c[1] * b[1]
    p_im = c[0] * b[1] + c[1] * b[0]
    e_p = c[2] + b[2]
    w = max(a[2] + 24, e_p + 49) - 76
    scale_a = Fraction(2) ** (a[2] - w)
    scale_p = Fraction(2) ** (e_p - w)
    x_re = (a[0] * scale_a) // 1 + (p_re * scale_p) // 1
    x_im = (a[1] * scale_a) // 1 + (p_im * scale_p) // 1
    return _normalize_by_search(int(x_re), int(x_im), w)


def _random_value(rng, full):
    if rng.random() < 0.1:
        return inv.ZERO
    low = 2 ** 22 if full else 1
    values = []
    for _ in range(2):
        magnitude = int(rng.integers(low, 2 ** 23))
        values.append(magnitude if rng.random() < 0.5 else -magnitude)
    if not full and rng.random() < 0.5:
        values[int(rng.integers(2))] = 0
    return values[0], values[1], int(rng.integers(-140, 60))


def test_fused_multiply_add_definition():
    rng = np.random.default_rng(21)
    for index in range(400):
        full = index % 2 == 0
        a, c, b = (_random_value(rng, full) for _ in range(3))
        if rng.random() < 0.3:
            a = (a[0], a[1], c[2] + b[2] + int(rng.integers(-30, 30)))
        result = inv.multiply_add(a, c, b)
        assert result == _fused_by_definition(a, c, b), (a, c, b)
        if full and (c[0] or c[1]) and (b[0] or b[1]) and result[2] < inv.E_MAX:
            # operands with full mantissas: the window does not change N of the exact sum
            exact = Fraction(a[0]) * Fraction(2) ** a[2] + Fraction(c[0] * b[0] - c[1] * b[1]) * Fraction(2) ** (c[2] + b[2])
            exact_im = Fraction(a[1]) * Fraction(2) ** a[2] + Fraction(c[0] * b[1] + c[1] * b[0]) * Fraction(2) ** (c[2] + b[2])
            low = min(a[2], c[2] + b[2])
            scaled = [int(v / Fraction(2) ** low) for v in (exact, exact_im)]
            assert result == inv.normalize(scaled[0], scaled[1], low)


def _group_matrix(kind, layers, seed):
    group = channels.make_group(kind, layers, seed)
    a_re, a_im, bexp = gram.gram(group.h_re, group.h_im, layers, group.nvar)
    return a_re, a_im


@pytest.mark.parametrize("kind,layers,seed", [("rayleigh", NUM_LAYER, 1),
                                              ("rayleigh", min(5, NUM_LAYER - 1), 2),
                                              ("los_spread", NUM_LAYER, 3),
                                              ("rayleigh_spread", min(11, NUM_LAYER), 4),
                                              ("colocated", min(8, NUM_LAYER), 5)])
def test_invert_against_float(kind, layers, seed):
    a_re, a_im = _group_matrix(kind, layers, seed)
    b_re, b_im, rexp, mask = inv.invert(a_re, a_im, layers, 0)
    assert mask == 0
    a = (a_re + 1j * a_im) / 2.0 ** (inv.GRAM_W - 1)
    b = inv.to_float(b_re, b_im, rexp)
    expected = np.linalg.inv(a)
    condition = np.linalg.cond(a)
    error = np.max(np.abs(b - expected)) / np.max(np.abs(expected))
    assert error < 2.0 ** -20 * condition, (error, condition)
    # identity block rows hold the reciprocal of 0.5
    half = inv.normalize(inv.recip_mantissa(2 ** 23), 0, -23)
    for k in range(layers, NUM_LAYER):
        assert (b_re[k, k], b_im[k, k], rexp[k]) == (half[0] << GUARD, 0, half[2] + 23)
        assert np.count_nonzero(b_re[k]) == 1 and not np.any(b_im[k])
    for i in range(NUM_LAYER):
        top = max(np.max(np.abs(b_re[i])), np.max(np.abs(b_im[i])))
        assert 2 ** (22 + GUARD) <= top <= 2 ** (23 + GUARD)
        assert -128 <= rexp[i] <= 127


def test_invert_diagonal_is_recip():
    a_re = np.diag([(2 ** 22 + 3 * k * 1000) << GUARD for k in range(NUM_LAYER)]).astype(np.int64)
    a_im = np.zeros((NUM_LAYER, NUM_LAYER), dtype=np.int64)
    b_re, b_im, rexp, mask = inv.invert(a_re, a_im, NUM_LAYER, 0)
    assert mask == 0 and not np.any(b_im)
    for k in range(NUM_LAYER):
        d = int(a_re[k, k]) >> GUARD
        shift = 24 - d.bit_length()
        g = inv.recip_mantissa(d << shift)
        # 1 / (d * 2^-23) = g * 2^(-47 + shift + 23), one 24-bit mantissa after normalization
        expected = inv.normalize(g, 0, -24 + shift)
        assert b_re[k, k] == expected[0] << GUARD and rexp[k] == expected[2] + 23
        assert np.count_nonzero(b_re[k]) == 1


def test_pivot_flags_and_clamp():
    layers = min(6, NUM_LAYER)
    group = channels.make_group("rank_deficient", layers, 7, snr_db=30)
    a_re, a_im, _ = gram.gram(group.h_re, group.h_im, layers, 0)
    b_re, b_im, rexp, mask = inv.invert(a_re, a_im, layers, 0)
    assert mask != 0 and bin(mask).count("1") == 1
    pair = group.extra["pair"]
    assert mask.bit_length() - 1 == max(pair)
    # with a high threshold every real pivot is flagged, the identity block is masked
    _, _, _, mask = inv.invert(a_re, a_im, layers, 2 ** 23 + 5)
    assert mask == (1 << layers) - 1
    _, _, _, mask = inv.invert(a_re, a_im, 0, 2 ** 23 + 5)
    assert mask == 0
    _, _, _, full = inv.invert(a_re, a_im, NUM_LAYER, 2 ** 23 + 5)
    assert full == (1 << NUM_LAYER) - 1


def test_clamped_pivot_value():
    # a 2 x 2 singular block: the second pivot is 0, flagged at thr, clamped to 2^-24
    a_re = np.eye(NUM_LAYER, dtype=np.int64) * HALF
    a_im = np.zeros((NUM_LAYER, NUM_LAYER), dtype=np.int64)
    a_re[:2, :2] = HALF
    for thr in (1000, inv.PIVOT_THR_RESET):
        b_re, b_im, rexp, mask = inv.invert(a_re, a_im, 2, thr)
        assert mask == 2
        d1 = Fraction(2 ** 22, 2 ** 46)
        b = inv.to_float(b_re, b_im, rexp)
        assert np.isclose(b[1, 1], 1 / float(d1), rtol=1e-6)
        assert np.isclose(b[0, 1], -1 / float(d1), rtol=1e-6)


def test_threshold_changes_flags_only():
    # a pivot of 2^-10 of its diagonal: flagged at 2^16, never clamped
    a_re = np.eye(NUM_LAYER, dtype=np.int64) * HALF
    a_im = np.zeros((NUM_LAYER, NUM_LAYER), dtype=np.int64)
    a_re[0, 1] = a_re[1, 0] = HALF - HALF // 2 ** 10
    low = inv.invert(a_re, a_im, 2, 0)
    high = inv.invert(a_re, a_im, 2, inv.PIVOT_THR_RESET)
    assert low[3] == 0 and high[3] == 2
    for x, y in zip(low[:3], high[:3]):
        assert np.array_equal(x, y)


@pytest.mark.config_free
def test_pivot_reset_value_matches_package():
    text = (Path(__file__).resolve().parents[3] / "rtl" / "common" / "olm_pkg.sv").read_text()
    value = re.search(r"PIVOT_THR_RESET\s*=\s*24'h([0-9a-fA-F_]+)\s*;", text).group(1)
    assert int(value.replace("_", ""), 16) == inv.PIVOT_THR_RESET


@pytest.mark.parametrize("layers", sorted({2, min(9, NUM_LAYER), NUM_LAYER}))
def test_reset_threshold_flags_duplicate_user(layers):
    # two users on one channel at an array SNR of 64 antennas at 10 dB and above are flagged,
    # Rayleigh groups are not
    array_gain_db = 10 * np.log10(64 / NUM_ANT)
    for seed in range(12):
        for snr_db in (10.0 + array_gain_db, 20.0 + array_gain_db, 30.0):
            group = channels.make_group("rank_deficient", layers, 900 + seed, snr_db=snr_db)
            a_re, a_im, _ = gram.gram(group.h_re, group.h_im, layers, group.nvar)
            mask = inv.invert(a_re, a_im, layers, inv.PIVOT_THR_RESET)[3]
            assert mask.bit_length() - 1 == max(group.extra["pair"]), (seed, snr_db)
        for kind in ("rayleigh", "rayleigh_spread"):
            group = channels.make_group(kind, layers, 900 + seed)
            a_re, a_im, _ = gram.gram(group.h_re, group.h_im, layers, group.nvar)
            assert inv.invert(a_re, a_im, layers, inv.PIVOT_THR_RESET)[3] == 0


def test_defined_on_bad_input():
    a_re = np.zeros((NUM_LAYER, NUM_LAYER), dtype=np.int64)
    a_im = np.zeros((NUM_LAYER, NUM_LAYER), dtype=np.int64)
    a_re[NUM_LAYER - 1, NUM_LAYER - 1] = -5
    b_re, b_im, rexp, mask = inv.invert(a_re, a_im, NUM_LAYER, 0)
    assert mask == (1 << NUM_LAYER) - 1
    rng = np.random.default_rng(1)
    a_re = rng.integers(-2 * HALF + 1, 2 * HALF, (NUM_LAYER, NUM_LAYER))
    a_im = rng.integers(-2 * HALF + 1, 2 * HALF, (NUM_LAYER, NUM_LAYER))
    b_re, b_im, rexp, mask = inv.invert(a_re, a_im, NUM_LAYER, 12345)
    top = 2 ** (23 + GUARD)
    assert np.all(np.abs(b_re) <= top) and np.all(np.abs(b_im) <= top)


def test_ainv_row_round_trip():
    layers = min(7, NUM_LAYER)
    a_re, a_im = _group_matrix("rayleigh", layers, 9)
    b_re, b_im, rexp, _ = inv.invert(a_re, a_im, layers, 0)
    words = inv.ainv_rows(b_re, b_im, rexp, rob=9)
    back = inv.from_ainv_rows(words)
    assert np.array_equal(back[0], b_re) and np.array_equal(back[1], b_im) and back[2] == rexp
