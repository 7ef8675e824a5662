from math import isqrt

import numpy as np

from . import formats, structs

NUM_LAYER = structs.NUM_LAYER
MANT_W = structs.MANT_W
GRAM_W = structs.GRAM_W
AINV_W = structs.AINV_W
ROW_GUARD = AINV_W - MANT_W
DIAG_SHIFT = MANT_W + GRAM_W - 2
E_MIN = -151
E_MAX = 104
M_LOW = -(1 << (MANT_W - 1))
M_HIGH = (1 << (MANT_W - 1)) - 1
ZERO = (0, 0, E_MIN)
WINDOW = 76
PIVOT_THR_RESET = 1 << 16


# reciprocal and reciprocal square root units

RECIP_SEED = [((1 << 24) + 257 + 2 * i) // (2 * (257 + 2 * i)) for i in range(128)]
RSQRT_SEED = [0] * 32 + [(isqrt((1 << 40) // (2 * i + 1)) + 1) >> 1 for i in range(32, 128)]


def recip_mantissa(f):
    """RECIP(f) for f in 2^23 to 2^24 - 1, about 2^47 / f."""
    f = int(f)
    if not (1 << 23) <= f < (1 << 24):
        raise ValueError(f"recip operand {f} not normalized")
    seed = RECIP_SEED[(f >> 16) - 128]
    e1 = (1 << 39) - f * seed
    r1 = (seed * (e1 >> 14)) >> 13
    e2 = (1 << 50) - f * r1
    r2 = (r1 * (e2 >> 22)) >> 29
    return min(r2, (1 << 24) - 1)


def rsqrt_mantissa(f):
    """RSQRT(f) for f in 2^22 to 2^24 - 1, about 2^35 / sqrt(f)."""
    f = int(f)
    if not (1 << 22) <= f < (1 << 24):
        raise ValueError(f"rsqrt operand {f} not normalized")
    seed = RSQRT_SEED[f >> 17]
    e1 = 3 * (1 << 30) - ((f * seed * seed) >> 24)
    y1 = (seed * e1) >> 21
    q2 = (y1 * y1) >> 26
    e2 = 3 * (1 << 26) - ((f * q2) >> 22)
    y2 = (y1 * e2) >> 29
    return min(y2, (1 << 24) - 1)


def _leading_zeros(x):
    return 24 - int(x).bit_length()


def recip(x):
    """olm_recip: (g, s) with 1/x about g * 2^(s - 47), for x in 1 to 2^24 - 1."""
    if not 1 <= x < (1 << 24):
        raise ValueError(f"recip operand {x} out of range")
    s = _leading_zeros(x)
    return recip_mantissa(int(x) << s), s


def rsqrt(x):
    """olm_rsqrt: (g, s) with x^(-1/2) about g * 2^(s - 35), for x in 1 to 2^24 - 1."""
    if not 1 <= x < (1 << 24):
        raise ValueError(f"rsqrt operand {x} out of range")
    u = _leading_zeros(x) // 2
    return rsqrt_mantissa(int(x) << (2 * u)), u


def recip_mantissa_array(f):
    """RECIP over an int64 array, for exhaustive checks."""
    f = np.asarray(f, dtype=np.int64)
    seed = np.array(RECIP_SEED, dtype=np.int64)[(f >> 16) - 128]
    e1 = (np.int64(1) << 39) - f * seed
    r1 = (seed * (e1 >> 14)) >> 13
    e2 = (np.int64(1) << 50) - f * r1
    r2 = (r1 * (e2 >> 22)) >> 29
    return np.minimum(r2, (1 << 24) - 1)


def rsqrt_mantissa_array(f):
    f = np.asarray(f, dtype=np.int64)
    seed = np.array(RSQRT_SEED, dtype=np.int64)[f >> 17]
    e1 = 3 * (np.int64(1) << 30) - ((f * seed * seed) >> 24)
    y1 = (seed * e1) >> 21
    q2 = (y1 * y1) >> 26
    e2 = 3 * (np.int64(1) << 26) - ((f * q2) >> 22)
    y2 = (y1 * e2) >> 29
    return np.minimum(y2, (1 << 24) - 1)


# complex floating point

def _signed_length(value):
    return (value if value >= 0 else ~value).bit_length()


def normalize(re, im, exp):
    """N((re + j im) * 2^exp) for integers re, im, rounded half up."""
    if re == 0 and im == 0:
        return ZERO
    e = exp + max(_signed_length(re), _signed_length(im)) - (MANT_W - 1)
    e = max(e, E_MIN)
    m_re, m_im = formats.round_shift(re, e - exp), formats.round_shift(im, e - exp)

    # a carry out of the top bit moves the point once, rounding again from the exact value
    if m_re > M_HIGH or m_im > M_HIGH:
        e += 1
        m_re, m_im = formats.round_shift(re, e - exp), formats.round_shift(im, e - exp)

    if e > E_MAX:
        e = E_MAX
        m_re = max(M_LOW, min(M_HIGH, formats.round_shift(re, e - exp)))
        m_im = max(M_LOW, min(M_HIGH, formats.round_shift(im, e - exp)))
    return m_re, m_im, e


def _mul_real(x, mant, exp):
    return x[0] * mant, x[1] * mant, x[2] + exp


def _window(mantissa, shift):
    return mantissa << shift if shift >= 0 else mantissa >> -shift


def multiply_add(acc, c, x):
    """F(acc, c, x): acc + c * x, both operands floored into a 76-bit window, one N."""
    if not (c[0] or c[1]) or not (x[0] or x[1]):
        return acc
    p_re = c[0] * x[0] - c[1] * x[1]
    p_im = c[0] * x[1] + c[1] * x[0]
    p_exp = c[2] + x[2]
    a_re, a_im, a_exp = acc
    w = max(a_exp + 24, p_exp + 49) - WINDOW
    return normalize(_window(a_re, a_exp - w) + _window(p_re, p_exp - w),
                     _window(a_im, a_exp - w) + _window(p_im, p_exp - w), w)


def pivot_reciprocal(d_mant, d_exp):
    """(g, q) of 1 / (d_mant * 2^d_exp) for a positive d_mant."""
    k = d_exp + d_mant.bit_length() - 24
    shift = k - d_exp
    f = d_mant >> shift if shift >= 0 else d_mant << -shift
    return recip_mantissa(f), -47 - k


def invert(a_re, a_im, layers, pivot_thr):
    """Inverse of the normalized Gram matrix as olm_inv computes it.

    a_re, a_im: 16 x 16 mantissas of Ã (as on arow_t); layers masks the pivot
    flags; pivot_thr is the 24-bit threshold. Returns the 16 x 16 output
    mantissas b_re, b_im (int64, AINV_W bits), the 16 row exponents rexp, and
    pivot_mask. Row i of Ã^-1 is (b_re[i] + j b_im[i]) * 2^(rexp[i] - AINV_W + 1).
    """
    return invert_with_factors(a_re, a_im, layers, pivot_thr)[:4]


def invert_with_factors(a_re, a_im, layers, pivot_thr):
    """invert() and the LDL^H factors of the leading block that olm_inv puts on ainv_ldl.

    The factors are a dict: pivots, (mant, exp) of d_j after the clamp for j below the
    K-best layer count, and coefs, (re, im, exp) of N(c) = -L_ji at index j (j - 1) / 2 + i.
    """
    if not 0 <= layers <= NUM_LAYER:
        raise ValueError(f"layer count {layers} out of range")
    a_re = [[int(v) for v in row] for row in a_re]
    a_im = [[int(v) for v in row] for row in a_im]
    s = [[normalize(a_re[i][k], a_im[i][k], -(GRAM_W - 1)) for k in range(NUM_LAYER)]
         for i in range(NUM_LAYER)]
    thr = max(int(pivot_thr), 1)

    flags = 0
    recips = []
    pivots = []
    coefs = {}
    for j in range(NUM_LAYER):
        # flag below thr * c_j * 2^-DIAG_SHIFT, clamp below c_j * 2^-DIAG_SHIFT
        m_re, _, e = s[j][j]
        c_j = max(a_re[j][j], 1)
        cut = max(c_j.bit_length() - MANT_W, 0)
        c_j = c_j >> cut << cut
        low = min(e, -DIAG_SHIFT)
        pivot = m_re << (e - low)
        if pivot < (thr * c_j) << (-DIAG_SHIFT - low):
            flags |= 1 << j
        if pivot < c_j << (-DIAG_SHIFT - low):
            d_mant, d_exp = c_j, -DIAG_SHIFT
        else:
            d_mant, d_exp = m_re, e
        recips.append(pivot_reciprocal(d_mant, d_exp))
        pivots.append(pivot_pair(d_mant, d_exp))
        if j == NUM_LAYER - 1:
            break

        # elimination step j
        g, q = recips[j]
        pivot_row = s[j]
        for i in range(j + 1, NUM_LAYER):
            row = s[i]
            c = normalize(*_mul_real((-row[j][0], -row[j][1], row[j][2]), g, q))
            coefs[(i, j)] = normalize(*c)
            for k in range(NUM_LAYER):
                if k != j:
                    row[k] = multiply_add(row[k], c, pivot_row[k])
            row[j] = c

    # Z = X^H D^-1 X, row by row
    one = (1 << (MANT_W - 2), 0, -(MANT_W - 2))
    z_rows = []
    for i in range(NUM_LAYER):
        z = [ZERO] * NUM_LAYER
        for m in range(i, NUM_LAYER):
            g, q = recips[m]
            if m == i:
                c = normalize(g, 0, q)
            else:
                x_mi = s[m][i]
                c = normalize(*_mul_real((x_mi[0], -x_mi[1], x_mi[2]), g, q))
            for k in range(m + 1):
                x_mk = one if k == m else s[m][k]
                z[k] = multiply_add(z[k], c, x_mk)
        z_rows.append(z)

    # output rows
    b_re = np.zeros((NUM_LAYER, NUM_LAYER), dtype=np.int64)
    b_im = np.zeros((NUM_LAYER, NUM_LAYER), dtype=np.int64)
    rexp = []
    for i, z in enumerate(z_rows):
        live = [element[2] for element in z if element[0] or element[1]]
        top = max(live, default=E_MIN)
        for k, (m_re, m_im, e) in enumerate(z):
            m_re = formats.round_shift(m_re, top - e - ROW_GUARD)
            m_im = formats.round_shift(m_im, top - e - ROW_GUARD)
            b_re[i, k] = m_re
            b_im[i, k] = m_im
        rexp.append(top + MANT_W - 1)

    pivot_mask = flags & ((1 << layers) - 1)
    block = structs.KBEST_LAYERS
    factors = {"pivots": pivots[:block],
               "coefs": [coefs[(j, i)] for j in range(1, block) for i in range(j)]}
    return b_re, b_im, rexp, pivot_mask, factors


def pivot_pair(d_mant, d_exp):
    """(f, k) of a positive pivot d_mant * 2^d_exp, f in 2^23 to 2^24 - 1, exact."""
    k = d_exp + d_mant.bit_length() - 24
    shift = k - d_exp
    if shift > 0 and d_mant & ((1 << shift) - 1):
        raise ValueError(f"pivot {d_mant} has more than 24 significant bits")
    return (d_mant >> shift if shift >= 0 else d_mant << -shift), k


def ldl_word(factors):
    """The ldl_t word of the factors on ainv_ldl."""
    pivots = [{"mant": mant, "exp": formats.to_unsigned(exp, structs.LDL_EXP_W)}
              for mant, exp in factors["pivots"]]
    coefs = [{"re": formats.to_unsigned(re, structs.LDL_MANT_W),
              "im": formats.to_unsigned(im, structs.LDL_MANT_W),
              "exp": formats.to_unsigned(exp, structs.LDL_EXP_W)}
             for re, im, exp in factors["coefs"]]
    return structs.ldl_t.pack(pivot=pivots, coef=coefs)


def to_float(b_re, b_im, rexp):
    """Ã^-1 as complex floats."""
    scale = np.array([2.0 ** (e - (AINV_W - 1)) for e in rexp])
    return (np.asarray(b_re, dtype=np.float64) + 1j * np.asarray(b_im, dtype=np.float64)) * scale[:, None]


def ainv_rows(b_re, b_im, rexp, rob=0):
    """The 16 ainv_row_t words of one group."""
    return [structs.ainv_row_t.pack(rob=rob, row=k, last=int(k == NUM_LAYER - 1),
                                    rexp=formats.to_unsigned(rexp[k], structs.EXP_W),
                                    data=formats.pack_cplx(b_re[k], b_im[k], AINV_W))
            for k in range(NUM_LAYER)]


def from_ainv_rows(words):
    b_re = np.zeros((NUM_LAYER, NUM_LAYER), dtype=np.int64)
    b_im = np.zeros((NUM_LAYER, NUM_LAYER), dtype=np.int64)
    rexp = [0] * NUM_LAYER
    for word in words:
        fields = structs.ainv_row_t.unpack(word)
        re, im = formats.unpack_cplx(fields["data"], NUM_LAYER, AINV_W)
        b_re[fields["row"]] = re
        b_im[fields["row"]] = im
        rexp[fields["row"]] = formats.to_signed(fields["rexp"], structs.EXP_W)
    return b_re, b_im, rexp
