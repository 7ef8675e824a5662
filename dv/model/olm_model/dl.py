from dataclasses import dataclass

import numpy as np

from . import formats, gram, inv, structs, wform

NUM_ANT = structs.NUM_ANT
NUM_LAYER = structs.NUM_LAYER
ROWS = NUM_LAYER + 1
WEIGHT_W = 16
SHIFT_MAX = 63
GUARD_W = 8
MARGIN_W = 7


@dataclass
class DlWeights:
    p_re: np.ndarray
    p_im: np.ndarray
    exponent: int
    clipped: int
    pmax: int
    scale: int
    shift: int
    side: dict
    rows: list


def round_rows(ainv_re, ainv_im):
    """The A^-1 rows rounded half up to 24-bit mantissas of 2^(rexp - 23)."""
    top = (1 << (structs.MANT_W - 1)) - 1
    guard = inv.ROW_GUARD

    def cut(values):
        return np.array([[min(formats.round_shift(int(v), guard), top) for v in row]
                         for row in np.asarray(values)], dtype=np.int64)
    return cut(ainv_re), cut(ainv_im)


def conjugate_rows(ainv_re, ainv_im):
    """m' of every A^-1 row: the imaginary part negated, -2^23 kept at 2^23 - 1."""
    top = (1 << (structs.MANT_W - 1)) - 1
    return (np.asarray(ainv_re, dtype=np.int64),
            np.minimum(-np.asarray(ainv_im, dtype=np.int64), top))


def column_bound(m_re, m_im, k, rexp, layers, reg_val, bexp):
    """Y_k, the column power bound of row k in units of 2^(rexp - 54 - bexp)."""
    exp, mant = formats.ufloat16_fields(reg_val)
    d = max(int(m_re[k]), 1) << GUARD_W
    n = sum(int(m_re[c]) ** 2 + int(m_im[c]) ** 2 for c in range(layers))
    shift = exp + rexp - 38 - bexp
    r = mant * n << shift if shift >= 0 else mant * n >> -shift
    r = min(r, d)
    return min(d, 2 * (d - r)) + (d >> MARGIN_W)


def group_exponent(ainv_re, ainv_im, rexp, layers, reg_val, bexp):
    """T of the group: every component of P lies below 2^T."""
    top = max(column_bound(ainv_re[k], ainv_im[k], k, rexp[k], layers, reg_val, bexp).bit_length()
              + rexp[k] for k in range(layers))
    return (top - 53 - bexp) >> 1


def power_scale(pmax, dl_power):
    """scale and shift that bring an antenna of power pmax (in 2^(2E)) to DL_POWER."""
    exp_d, mant_d = formats.ufloat16_fields(dl_power)
    if pmax == 0 or mant_d == 0:
        return 0, 0
    q = pmax * mant_d << (exp_d & 1)
    v = max(0, -(-(q.bit_length() - 24) // 2))
    g, u = inv.rsqrt(q >> (2 * v))
    y = mant_d * g
    n = y.bit_length()
    scale = (y + (1 << (n - 16))) >> (n - 15)
    shift = 60 + v - u - n - (-(-exp_d // 2))
    return scale, min(max(shift, 0), SHIFT_MAX)


def dl_wform(ainv_re, ainv_im, rexp, h_re, h_im, layers, dl_reg, bexp, dl_power, group=0,
             pivot_flag=0, pivot_mask=0):
    """Downlink precoder rows of one group from olm_inv's A^-1 (Weight formation, Downlink)."""
    if not 0 <= layers <= NUM_LAYER:
        raise ValueError(f"layer count {layers} out of range")
    bexp = wform._signed(bexp)
    rexp = [wform._signed(e) for e in rexp]
    ainv_re, ainv_im = round_rows(ainv_re, ainv_im)
    p_re = np.zeros((NUM_LAYER, NUM_ANT), dtype=np.int64)
    p_im = np.zeros((NUM_LAYER, NUM_ANT), dtype=np.int64)
    exponent = 0
    clipped = 0
    if layers:
        m_re, m_im = conjugate_rows(ainv_re, ainv_im)
        sum_re, sum_im = wform.weight_sums(m_re, m_im, h_re, h_im, layers)
        t = group_exponent(ainv_re, ainv_im, rexp, layers, dl_reg, bexp)
        exponent = t - 15
        for k in range(layers):
            shift = t + 31 + bexp - rexp[k]
            for sums, weights in ((sum_re, p_re), (sum_im, p_im)):
                rounded = [formats.round_shift(int(x), shift) for x in sums[k]]
                clipped += sum(not -32768 <= x <= 32767 for x in rounded)
                weights[k] = [formats.sat_signed(x, WEIGHT_W) for x in rounded]

    power = np.sum(p_re * p_re + p_im * p_im, axis=0)
    pmax = int(np.max(power))
    scale, shift = power_scale(pmax, dl_power)
    side = {"rsvd": 0, "grp": {"rsvd": 0, "pivot_flag": int(pivot_flag), "layers": layers,
                               "group": int(group), "pivot_mask": int(pivot_mask),
                               "shift": shift, "scale": scale}}
    rows = pack_rows(p_re, p_im, side)
    return DlWeights(p_re=p_re, p_im=p_im, exponent=exponent, clipped=clipped, pmax=pmax,
                     scale=scale, shift=shift, side=side, rows=rows)


def dl_weights_for_group(h_re, h_im, layers, dl_reg, dl_power, pivot_thr=inv.PIVOT_THR_RESET,
                         pivot_skip=0, group=0):
    """Gram, inversion and downlink weight formation of one SRS group.

    h_re, h_im: 64 x L (or wider) 16-bit channel, column k is row k of the
    L x 64 downlink channel S; dl_reg: ufloat16_t code of alpha; dl_power: the
    DL_POWER code. Returns every intermediate result and the 17 stored rows.
    """
    a_re, a_im, bexp = gram.gram(h_re, h_im, layers, dl_reg, direction="dl")
    b_re, b_im, rexp, pivot_mask = inv.invert(a_re, a_im, layers, pivot_thr)
    pivot_flag = int(pivot_mask != 0)
    weights = dl_wform(b_re, b_im, rexp, h_re, h_im, layers, dl_reg, bexp, dl_power, group=group,
                       pivot_flag=pivot_flag, pivot_mask=pivot_mask)
    return {
        "a_re": a_re, "a_im": a_im, "bexp": bexp,
        "b_re": b_re, "b_im": b_im, "rexp": rexp,
        "pivot_mask": pivot_mask, "pivot_flag": pivot_flag,
        "weights": weights, "rows": weights.rows,
        "published": not (pivot_skip and pivot_flag),
    }


def pack_rows(p_re, p_im, side):
    rows = [formats.pack_cplx16(p_re[k], p_im[k]) for k in range(NUM_LAYER)]
    rows.append(side if isinstance(side, int) else structs.dl_side_row_t.pack(side))
    return rows


def unpack_rows(rows):
    if len(rows) != ROWS:
        raise ValueError(f"expected {ROWS} rows, got {len(rows)}")
    p_re = np.zeros((NUM_LAYER, NUM_ANT), dtype=np.int64)
    p_im = np.zeros((NUM_LAYER, NUM_ANT), dtype=np.int64)
    for k in range(NUM_LAYER):
        re, im = formats.unpack_cplx16(rows[k], NUM_ANT)
        p_re[k] = re
        p_im[k] = im
    return p_re, p_im, structs.dl_side_row_t.unpack(rows[NUM_LAYER])


def precode(s_re, s_im, rows):
    """Antenna samples for layer symbols s (n x 16 16-bit I and Q) with one group's rows.

    acc_a = sum_k P[a][k] s_k, x_a = sat16((acc_a * scale + 2^(shift-1)) >> shift).
    Returns x_re, x_im (n x 64) and sat (n x 64 booleans, I or Q saturated).
    """
    p_re, p_im, side = unpack_rows(rows)
    s_re = np.atleast_2d(np.asarray(s_re, dtype=np.int64))
    s_im = np.atleast_2d(np.asarray(s_im, dtype=np.int64))
    if s_re.shape[1] != NUM_LAYER or s_im.shape != s_re.shape:
        raise ValueError(f"s must be n x {NUM_LAYER}")

    # |acc| < 2^36 and |acc * scale| < 2^52, exact in int64
    acc_re = s_re @ p_re - s_im @ p_im
    acc_im = s_re @ p_im + s_im @ p_re
    scale = side["grp"]["scale"]
    shift = side["grp"]["shift"]
    bias = (1 << (shift - 1)) if shift > 0 else 0
    x_re = (acc_re * scale + bias) >> shift
    x_im = (acc_im * scale + bias) >> shift
    sat = (x_re > 32767) | (x_re < -32768) | (x_im > 32767) | (x_im < -32768)
    return np.clip(x_re, -32768, 32767), np.clip(x_im, -32768, 32767), sat
