from dataclasses import dataclass
from fractions import Fraction

import numpy as np

from . import detect, formats, inv, kbest, structs

NUM_ANT = structs.NUM_ANT
NUM_LAYER = structs.NUM_LAYER
WEIGHT_W = 16
SHIFT_MAX = 63
ONE = 1 << 32
ROW_POINT = inv.AINV_W + structs.MANT_W - 2


@dataclass
class Weights:
    w_re: np.ndarray
    w_im: np.ndarray
    row_exp: list
    scale: list
    shift: list
    gain: list
    nvar: list
    side: dict
    rows: list
    record: int = 0
    store_rows: list = None


def _signed(value, width=structs.EXP_W):
    value = int(value)
    return formats.to_signed(value, width) if value >= (1 << (width - 1)) else value


def weight_sums(ainv_re, ainv_im, h_re, h_im, layers):
    """Exact g_k[a] = sum_c m_k[c] conj(h_c[a]) over c < layers (int64, |g| <= 2^51)."""
    m_re = np.asarray(ainv_re, dtype=np.int64)[:, :layers]
    m_im = np.asarray(ainv_im, dtype=np.int64)[:, :layers]
    h_re = np.asarray(h_re, dtype=np.int64)[:, :layers]
    h_im = np.asarray(h_im, dtype=np.int64)[:, :layers]
    g_re = m_re @ h_re.T + m_im @ h_im.T
    g_im = m_im @ h_re.T - m_re @ h_im.T
    return g_re, g_im


def quantize_row(g_re, g_im):
    """16-bit weights of one row and the shift t_k that produced them."""
    largest = max(int(np.max(np.abs(g_re))), int(np.max(np.abs(g_im))), 1)
    t = largest.bit_length() - (WEIGHT_W - 1)
    q_re = [_quantize(int(x), t) for x in g_re]
    q_im = [_quantize(int(x), t) for x in g_im]
    return q_re, q_im, t


def _quantize(value, t):
    if t > 0:
        return formats.sat_signed(formats.round_shift(value, t), WEIGHT_W)
    return value << -t


def bias_terms(diag_mant, rexp, reg_val, bexp):
    """u_k = mu_k and w_k = 1 - mu_k with 32 fraction bits, from the pivot row's diagonal."""
    exp, mant = formats.ufloat16_fields(reg_val)
    product = mant * max(int(diag_mant), 0)
    s = exp + rexp - 14 - inv.ROW_GUARD - bexp
    if s >= 0:
        v = product << s
    else:
        v = (product + (1 << (-s - 1))) >> -s
    v = min(v, ONE)
    u = max(ONE - v, 1 << 16)
    return u, ONE - u


def gain_terms(u, w):
    """gain and nvar (pfloat16 codes), scale, and the reciprocal exponent z_k."""
    z = u.bit_length() - 1
    f = u >> (z - 23) if z >= 23 else u << (23 - z)
    y = inv.recip_mantissa(f)
    gain = formats.pfloat16_encode(Fraction(y) * Fraction(2) ** (8 - z))
    nvar = formats.pfloat16_encode(Fraction(w * y) * Fraction(2) ** (-24 - z))
    scale = (y + (1 << 8)) >> 9
    return gain, nvar, scale, z


def is_kbest(det, layers):
    """A FORM with det set is a K-best job only for 1 to kbest_layers layers."""
    return bool(det) and 1 <= layers <= structs.KBEST_LAYERS


def wform(ainv_re, ainv_im, rexp, h_re, h_im, layers, reg_val, bexp, group=0,
          pivot_flag=0, pivot_mask=0, det=0, factors=None):
    """Uplink weights and sideband of one group.

    ainv_re, ainv_im: 16 x 16 mantissas of A^-1 as from olm_inv, rexp its 16 row
    exponents; h_re, h_im: 64 x L (or wider) channel; reg_val: ufloat16_t code;
    bexp: block exponent from olm_gram. A K-best job (det with 1 to kbest_layers
    layers) also needs the factors of the leading block from olm_inv.
    """
    if not 0 <= layers <= NUM_LAYER:
        raise ValueError(f"layer count {layers} out of range")
    kbest = is_kbest(det, layers)
    bexp = _signed(bexp)
    rexp = [_signed(e) for e in rexp]
    g_re, g_im = weight_sums(ainv_re, ainv_im, h_re, h_im, layers)

    w_re = np.zeros((NUM_LAYER, NUM_ANT), dtype=np.int64)
    w_im = np.zeros((NUM_LAYER, NUM_ANT), dtype=np.int64)
    row_exp = [0] * NUM_LAYER
    scale = [0] * NUM_LAYER
    shift = [0] * NUM_LAYER
    gain = [0] * NUM_LAYER
    nvar = [0] * NUM_LAYER
    for k in range(layers):
        q_re, q_im, t = quantize_row(g_re[k], g_im[k])
        w_re[k] = q_re
        w_im[k] = q_im
        row_exp[k] = t + rexp[k] - ROW_POINT - bexp

        if kbest:
            # the biased estimate, a unit-power symbol at 2^10
            scale[k] = 1 << 15
            shift[k] = min(max(5 - row_exp[k], 0), SHIFT_MAX)
            continue
        u, w = bias_terms(int(ainv_re[k][k]), rexp[k], reg_val, bexp)
        gain[k], nvar[k], scale[k], z = gain_terms(u, w)
        shift[k] = min(max(z - 17 - structs.OUT_FRAC_W - row_exp[k], 0), SHIFT_MAX)

    side = {
        "rsvd": 0,
        "grp": {"rsvd": 0, "det": int(kbest), "pivot_flag": int(pivot_flag), "layers": layers,
                "group": int(group), "pivot_mask": int(pivot_mask)},
        "layer": [{"rsvd": 0, "shift": shift[k], "scale": scale[k], "gain": gain[k],
                   "nvar": nvar[k]} for k in range(NUM_LAYER)],
    }
    rows = detect.pack_rows(w_re, w_im, side)
    record = kbest_record(factors, layers, reg_val, bexp) if kbest else 0
    rows, store_rows = place_record(rows, record)
    return Weights(w_re=w_re, w_im=w_im, row_exp=row_exp, scale=scale, shift=shift,
                   gain=gain, nvar=nvar, side=side, rows=rows, record=record,
                   store_rows=store_rows)


def place_record(rows, record):
    """The rows with the record in the sideband row, and the rows of an uplink store slot.

    Where the sideband row has no room, the record takes a row of its own after it.
    """
    rows = list(rows)
    if structs.WS_REC_ROW == structs.WS_SIDE_ROW:
        rows[structs.WS_SIDE_ROW] |= record << structs.WS_REC_LSB
        return rows, list(rows)
    return rows, rows + [record << structs.WS_REC_LSB]


def _round_shift_right(value, shift):
    """value * 2^-shift, rounded half up when shift is positive."""
    if shift > 0:
        return (value + (1 << (shift - 1))) >> shift
    return value << -shift


def kbest_record(factors, layers, reg_val, bexp):
    """The kbest_rec_t word of a K-best job from the factors on ainv_ldl."""
    top = (1 << structs.KBEST_REC_W) - 1
    one = 1 << 32
    bexp = _signed(bexp)
    exp_r, mant_r = formats.ufloat16_fields(reg_val)
    count = structs.KBEST_LAYERS
    bias = [0] * count
    energy = [0] * count
    dist = [0] * count

    # one reciprocal of the noise mantissa for the group
    if mant_r:
        n_r = mant_r.bit_length()
        y_r = inv.recip_mantissa(mant_r << (24 - n_r))

    for i in range(layers):
        pm, pe = factors["pivots"][i]

        # noise-to-pivot ratio with 32 fraction bits
        product = mant_r * inv.recip_mantissa(pm)
        s = exp_r - pe - bexp - 38
        v = product << s if s >= 0 else (product + (1 << (-s - 1))) >> -s
        u = one - min(v, one)

        energy[i] = min((u + (1 << 7)) >> 8, top)

        if u < (1 << 28):
            bias[i] = top
        else:
            z = u.bit_length() - 1
            g = inv.recip_mantissa(u >> (z - 23))
            bias[i] = g if z == 28 else (g + (1 << (z - 29))) >> (z - 28)

        if u == 0:
            dist[i] = 0
        elif mant_r == 0:
            dist[i] = top
        else:
            w = pe + bexp - exp_r - n_r + 8
            ratio = 1 << 25 if w >= -21 else min((pm * y_r + (1 << (-w - 1))) >> -w, 1 << 25)
            dist[i] = min(max(ratio - (1 << 8), 0), top)

    # couplings m_ji = b_i conj(L_ji), with -L_ji on ainv_ldl
    low, high = -(1 << (structs.KBEST_REC_W - 1)), (1 << (structs.KBEST_REC_W - 1)) - 1
    c_re = [0] * structs.KBEST_PAIR_SLOTS
    c_im = [0] * structs.KBEST_PAIR_SLOTS
    for j in range(1, layers):
        for i in range(j):
            cr, ci, ce = factors["coefs"][j * (j - 1) // 2 + i]
            h = 4 - ce
            p = kbest.Record.pair_index(j, i)
            c_re[p] = max(low, min(high, _round_shift_right(-bias[i] * cr, h)))
            c_im[p] = max(low, min(high, _round_shift_right(bias[i] * ci, h)))
    return kbest.Record(bias, energy, dist, c_re, c_im).pack()


def to_float(weights):
    """W in units of (output unit) per (H LSB), before the unbiasing gain."""
    exps = np.array([2.0 ** e for e in weights.row_exp])
    return (weights.w_re + 1j * weights.w_im) * exps[:, None]
