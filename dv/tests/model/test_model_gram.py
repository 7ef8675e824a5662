import numpy as np
import pytest

from olm_model import channels, formats, gram, structs
from olm_model.structs import NUM_ANT, NUM_LAYER


def _exact_sums(h_re, h_im, layers):
    # Python integers, one entry at a time
    s = {}
    for i in range(layers):
        for j in range(layers):
            re = sum(int(h_re[a, i]) * int(h_re[a, j]) + int(h_im[a, i]) * int(h_im[a, j])
                     for a in range(NUM_ANT))
            im = sum(int(h_re[a, i]) * int(h_im[a, j]) - int(h_im[a, i]) * int(h_re[a, j])
                     for a in range(NUM_ANT))
            s[i, j] = (re, im)
    return s


TOP = 2 ** (gram.GRAM_W - 1) - 1
HALF = 2 ** (gram.GRAM_W - 2)


def _expected_mantissa(x, bexp):
    # 2^(bexp - 8) is the mantissa LSB of a 32-bit Gram word
    shift = bexp - (gram.GRAM_W - 24)
    if shift > 0:
        x = (x + 2 ** (shift - 1)) // 2 ** shift
    else:
        x = x * 2 ** -shift
    return max(-TOP, min(TOP, x))


def _check(h_re, h_im, layers, reg_val):
    a_re, a_im, bexp = gram.gram(h_re, h_im, layers, reg_val)
    r = formats.ufloat16_decode(reg_val)
    s = _exact_sums(h_re, h_im, layers)
    diag = [s[k, k][0] + r for k in range(layers)]
    top = max(diag, default=0)
    n = 0
    while top >= 2 ** n:
        n += 1
    assert bexp == max(n, 1) - 23
    assert -22 <= bexp <= 20
    for i in range(NUM_LAYER):
        for j in range(NUM_LAYER):
            if i < layers and j < layers:
                re, im = s[i, j]
                if i == j:
                    re += r
                if i <= j:
                    assert a_re[i, j] == _expected_mantissa(re, bexp), (i, j)
                    assert a_im[i, j] == _expected_mantissa(im, bexp), (i, j)
                else:
                    assert a_re[i, j] == a_re[j, i] and a_im[i, j] == -a_im[j, i]
            elif i == j:
                assert (a_re[i, j], a_im[i, j]) == (HALF, 0)
            else:
                assert (a_re[i, j], a_im[i, j]) == (0, 0)
    if layers:
        assert HALF <= max(a_re[k, k] for k in range(layers)) <= TOP
    return a_re, a_im, bexp


@pytest.mark.parametrize("kind,layers", [("rayleigh", NUM_LAYER), ("los_spread", min(9, NUM_LAYER)),
                                         ("rank_deficient", min(4, NUM_LAYER)), ("colocated", 2),
                                         ("rayleigh", 1)])
def test_gram_matches_exact_sums(kind, layers):
    group = channels.make_group(kind, layers, 21)
    a_re, a_im, bexp = _check(group.h_re, group.h_im, layers, group.nvar)
    a = gram.to_float(a_re, a_im, bexp)[:layers, :layers]
    h = group.h_int
    expected = h.conj().T @ h + group.nvar_value * np.eye(layers)
    assert np.max(np.abs(a - expected)) <= 2.0 ** (bexp - (gram.GRAM_W - 24))


def test_gram_random_full_scale():
    rng = np.random.default_rng(5)
    for layers in (min(3, NUM_LAYER), NUM_LAYER):
        h_re = rng.integers(-32768, 32768, (NUM_ANT, NUM_LAYER))
        h_im = rng.integers(-32768, 32768, (NUM_ANT, NUM_LAYER))
        h_re[:, 0] = -32768
        h_im[:, 0] = -32768
        _check(h_re, h_im, layers, formats.ufloat16_pack(31, 2047))


def test_gram_small_values_shift_left():
    h_re = np.zeros((NUM_ANT, NUM_LAYER), dtype=np.int64)
    h_im = np.zeros((NUM_ANT, NUM_LAYER), dtype=np.int64)
    h_re[0, 0], h_im[0, 1], h_re[5, 1] = 3, 2, 1
    a_re, a_im, bexp = _check(h_re, h_im, 2, formats.ufloat16_pack(0, 1))
    # D = 10, 4 bits, mantissas are left shifted by 27
    assert bexp == -19
    assert a_re[0, 0] == 10 * 2 ** 27


def test_gram_saturates_rounded_top():
    # D = 2^33 - 1 rounds to 2^31 at bexp = 10, the components fill I first, then Q
    h = np.zeros((2, NUM_ANT), dtype=np.int64)
    h.flat[:12] = [32767] * 8 + [723, 39, 5, 2]
    h_re, h_im = h[0].reshape(NUM_ANT, 1), h[1].reshape(NUM_ANT, 1)
    a_re, _, bexp = _check(h_re, h_im, 1, 0)
    assert bexp == 10 and a_re[0, 0] == TOP


def test_gram_ties_round_up():
    # S[0][1] = -3 rounds to -1 at bexp = 9, one bit below the mantissa
    h_re = np.zeros((NUM_ANT, 2), dtype=np.int64)
    h_im = np.zeros((NUM_ANT, 2), dtype=np.int64)
    h_re[0] = [1, -3]
    h_re[1] = [2048, 0]
    h_re[2] = [0, 2048]
    h_re[3] = [0, 0]
    a_re, a_im, bexp = _check(h_re, h_im, 2, formats.ufloat16_encode(2 ** 31))
    assert bexp == 9
    assert a_re[0, 1] == -1


def test_gram_zero_layers():
    h = np.zeros((NUM_ANT, NUM_LAYER), dtype=np.int64)
    a_re, a_im, bexp = gram.gram(h, h, 0, formats.ufloat16_encode(1000))
    assert bexp == -22
    assert np.array_equal(a_re, np.eye(NUM_LAYER, dtype=np.int64) * HALF) and not np.any(a_im)


def test_arow_round_trip():
    layers = min(6, NUM_LAYER)
    group = channels.make_group("rayleigh", layers, 2)
    a_re, a_im, _ = gram.gram(group.h_re, group.h_im, layers, group.nvar)
    words = gram.arows(a_re, a_im, rob=5)
    data_w = 2 * NUM_LAYER * gram.GRAM_W
    assert len(words) == NUM_LAYER and words[-1] >> (data_w + 5) == 5
    assert (words[-1] >> data_w) & 0x1F == (NUM_LAYER - 1) << 1 | 1
    back_re, back_im = gram.from_arows(words)
    assert np.array_equal(back_re, a_re) and np.array_equal(back_im, a_im)
