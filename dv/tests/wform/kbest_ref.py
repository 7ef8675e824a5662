"""K-best sideband and factor record of olm_wform, written again from the weight-formation document.

The project's model does not form K-best jobs yet, so the testbench takes the weight rows of a
linear job from the model and the K-best parts from these rules.
"""

import math

import numpy as np

from olm_model import formats, structs
from olm_model.inv import recip_mantissa
from olm_model.pkgparse import configuration

LDL_MANT_W = 24
LDL_EXP_W = 10
REC_W = 24
REC_MAX = (1 << REC_W) - 1
E_MIN = -151


def sizes(cfg_name):
    num_layer = structs.NUM_LAYER
    blocks = min(configuration(cfg_name)["kbest_layers"], num_layer)
    pairs = blocks * (blocks - 1) // 2
    rec_w = blocks * 72 + max(pairs, 1) * 48
    side_used = num_layer * 64 + 64
    own_row = side_used + rec_w > structs.WS_ROW_W
    return dict(blocks=blocks, pairs=pairs, rec_w=rec_w, own_row=own_row,
                rec_lsb=0 if own_row else side_used,
                ul_rows=num_layer + (2 if own_row else 1))


def ldl_struct(blocks):
    pivot_t = structs.Struct("ldl_pivot_t", [("exp", LDL_EXP_W), ("mant", LDL_MANT_W)])
    coef_t = structs.Struct("ldl_coef_t", [("exp", LDL_EXP_W), ("im", LDL_MANT_W),
                                           ("re", LDL_MANT_W)])
    return structs.Struct("ldl_t", [("coef", structs.Array(max(blocks * (blocks - 1) // 2, 1),
                                                           coef_t)),
                                    ("pivot", structs.Array(blocks, pivot_t))])


def coef_index(j, i):
    return j * (j - 1) // 2 + i


def pair_index(j, i, blocks):
    return i * (2 * blocks - i - 1) // 2 + j - i - 1


def encode_pivot(value):
    """(mant, exp) with mant in 2^23 to 2^24 - 1, for a positive value."""
    exp = math.frexp(value)[1] - LDL_MANT_W
    mant = int(round(value / 2.0 ** exp))
    if mant >> LDL_MANT_W:
        mant >>= 1
        exp += 1
    return dict(mant=mant, exp=exp)


def encode_coef(value):
    """A complex value in the internal format of olm_inv."""
    top = max(abs(value.real), abs(value.imag))
    if top == 0:
        return dict(re=0, im=0, exp=E_MIN)
    exp = math.frexp(top)[1] - (LDL_MANT_W - 1)
    limit = (1 << (LDL_MANT_W - 1)) - 1
    re = max(-limit, min(limit, int(round(value.real / 2.0 ** exp))))
    im = max(-limit, min(limit, int(round(value.imag / 2.0 ** exp))))
    return dict(re=re, im=im, exp=exp)


def factors_from_gram(a_re, a_im, blocks):
    """Pivots and coefficients (-L) of the leading block of the normalized Gram matrix."""
    a = (np.asarray(a_re[:blocks, :blocks], dtype=np.float64)
         + 1j * np.asarray(a_im[:blocks, :blocks], dtype=np.float64)) * 2.0 ** -31
    lower = np.eye(blocks, dtype=complex)
    pivots = np.zeros(blocks)
    for j in range(blocks):
        pivots[j] = (a[j, j] - np.sum(np.abs(lower[j, :j]) ** 2 * pivots[:j])).real
        for i in range(j + 1, blocks):
            lower[i, j] = (a[i, j] - np.sum(lower[i, :j] * np.conj(lower[j, :j]) * pivots[:j])) \
                / pivots[j]
    pivot = [encode_pivot(max(p, 2.0 ** -60)) for p in pivots]
    coef = [dict(re=0, im=0, exp=0)] * max(blocks * (blocks - 1) // 2, 1)
    for j in range(1, blocks):
        for i in range(j):
            coef[coef_index(j, i)] = encode_coef(-lower[j, i])
    return dict(pivot=pivot, coef=coef)


def pack_factors(factors, blocks):
    ldl_t = ldl_struct(blocks)
    return ldl_t.pack(pivot=[dict(mant=p["mant"], exp=p["exp"]) for p in factors["pivot"]],
                      coef=[dict(re=c["re"], im=c["im"], exp=c["exp"]) for c in factors["coef"]])


def sat24(value):
    return max(-(1 << 23), min((1 << 23) - 1, value))


def record(factors, reg_val, bexp, layers, blocks, kbest):
    """The record of one group as an integer of its bits."""
    pairs = blocks * (blocks - 1) // 2
    entries = [(0, 0, 0)] * blocks
    couplings = [(0, 0)] * max(pairs, 1)
    if not kbest:
        return pack_record(entries, couplings, blocks)
    exp_r, mant_r = formats.ufloat16_fields(reg_val)
    n_r = mant_r.bit_length()
    y_r = recip_mantissa(mant_r << (24 - n_r)) if mant_r else 0
    bias = []
    for i in range(blocks):
        pm = factors["pivot"][i]["mant"]
        pe = factors["pivot"][i]["exp"]
        product = mant_r * recip_mantissa(pm)
        shift = exp_r - pe - bexp - 38
        v = product << shift if shift >= 0 else (product + (1 << (-shift - 1))) >> -shift
        v = min(v, 1 << 32)
        u = (1 << 32) - v
        energy = min((u + 128) >> 8, REC_MAX)
        if u < 1 << 28:
            b = REC_MAX
        else:
            z = u.bit_length() - 1
            g = recip_mantissa(u >> (z - 23))
            b = g if z == 28 else (g + (1 << (z - 29))) >> (z - 28)
        w = pe + bexp - exp_r - n_r + 8
        if w >= -21:
            ratio = 1 << 25
        else:
            ratio = min((pm * y_r + (1 << (-w - 1))) >> -w, 1 << 25)
        if u == 0:
            distance = 0
        elif mant_r == 0:
            distance = REC_MAX
        else:
            distance = min(max(ratio - 256, 0), REC_MAX)
        bias.append(b)
        if i < layers:
            entries[i] = (b, energy, distance)
    for i in range(blocks):
        for j in range(i + 1, blocks):
            if j >= layers:
                continue
            coef = factors["coef"][coef_index(j, i)]
            shift = 4 - coef["exp"]
            re = sat24(formats.round_shift(-bias[i] * coef["re"], shift))
            im = sat24(formats.round_shift(bias[i] * coef["im"], shift))
            couplings[pair_index(j, i, blocks)] = (re, im)
    return pack_record(entries, couplings, blocks)


def pack_record(entries, couplings, blocks):
    word = 0
    for i, (b, energy, distance) in enumerate(entries):
        word |= ((b << 48) | (energy << 24) | distance) << (72 * i)
    base = 72 * blocks
    for p, (re, im) in enumerate(couplings):
        word |= (((im & REC_MAX) << 24) | (re & REC_MAX)) << (base + 48 * p)
    return word


def record_fields(word, blocks):
    """Layer entries (bias, energy, distance) and couplings (re, im) of a packed record."""
    layers = []
    for i in range(blocks):
        entry = word >> (72 * i)
        layers.append(((entry >> 48) & REC_MAX, (entry >> 24) & REC_MAX, entry & REC_MAX))
    couplings = []
    for p in range(blocks * (blocks - 1) // 2):
        pair = word >> (72 * blocks + 48 * p)
        couplings.append((formats.to_signed(pair & REC_MAX, REC_W),
                          formats.to_signed((pair >> 24) & REC_MAX, REC_W)))
    return dict(layers=layers, couplings=couplings)


def kbest_side(model_side, b_re, b_im, rexp, h_re, h_im, layers, bexp):
    """The sideband row of a K-best job, from the model's row of the same group."""
    num_layer = structs.NUM_LAYER
    word = model_side & ~formats.mask(64 * num_layer)
    for k in range(layers):
        top = 0
        for a in range(structs.NUM_ANT):
            g_re = 0
            g_im = 0
            for c in range(layers):
                m_re, m_im = int(b_re[k][c]), int(b_im[k][c])
                x_re, x_im = int(h_re[a][c]), -int(h_im[a][c])
                g_re += m_re * x_re - m_im * x_im
                g_im += m_re * x_im + m_im * x_re
            top = max(top, abs(g_re), abs(g_im))
        e_k = max(top, 1).bit_length() - 15 + int(rexp[k]) - 54 - bexp
        shift = min(max(5 - e_k, 0), 63)
        word |= ((shift << 48) | (1 << 47)) << (64 * k)
    det_bit = 64 * num_layer + num_layer + structs.GROUP_W + structs.LAYERS_W + 1
    return word | (1 << det_bit)
