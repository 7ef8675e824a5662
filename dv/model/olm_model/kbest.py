import re

import numpy as np

from . import formats, structs
from .pkgparse import PKG, configuration


def _package_constants(names):
    text = re.sub(r"//[^\n]*", "", PKG.read_text())
    values = {}
    for name in names:
        match = re.search(r"localparam\s+(?:int\s+unsigned\s+)?" + name + r"\s*=\s*(\d+)\s*;", text)
        if not match:
            raise KeyError(f"olm_pkg has no localparam {name}")
        values[name] = int(match.group(1))
    return values


_CONST = _package_constants([
    "LLR_W", "LLR_PER_LAYER", "LLR_CLIP_W", "KBEST_MAX_LAYERS", "KBEST_DEPTH", "KBEST_REC_W",
    "KBEST_DIST_FRAC", "KBEST_ENERGY_FRAC", "KBEST_BIAS_FRAC", "KBEST_COUPLING_FRAC",
    "FLAG_LLR"])
globals().update(_CONST)

_CFG = configuration(structs.CFG_NAME)
LAYERS = min(_CFG["kbest_layers"], _CFG["num_layer"])
SURVIVORS = _CFG["kbest_survivors"]
CHILDREN = _CFG["kbest_children"]
LLR_WORDS = LLR_PER_LAYER * LAYERS
PAIRS = LAYERS * (LAYERS - 1) // 2
PAIR_SLOTS = max(PAIRS, 1)
LLR_CLIP_RESET = (1 << LLR_CLIP_W) - 1
UL_OUT_W = max(LLR_WORDS * LLR_W, structs.LAYER_BEAT_W)

QPSK, QAM16, QAM64, QAM256 = range(4)

# the child and root boxes are fixed for these values
if (SURVIVORS, CHILDREN) != (8, 4):
    raise ValueError(f"the search is specified for K = 8 and C = 4, not {SURVIVORS} and {CHILDREN}")


def bits_per_symbol(mod):
    return 2 * (int(mod) + 1)


# constellations

class Constellation:
    """Unit-power QAM of 3GPP TS 38.211, Section 5.1, on the grid of odd integers.

    Bits b(0), b(2), ... select the real level and b(1), b(3), ... the imaginary one. The point
    of grid levels (p, q) has unit power when divided by norm.
    """

    def __init__(self, mod):
        self.mod = int(mod)
        self.bits = bits_per_symbol(mod)
        self.axis_bits = self.bits // 2
        self.side = 1 << self.axis_bits
        self.top = self.side - 1
        self.norm_sq = 2 * (self.side * self.side - 1) // 3
        self.norm = float(np.sqrt(self.norm_sq))
        self.levels = np.arange(-self.top, self.top + 1, 2)

        # axis label (e0 the sign bit) to level, from the nested form of the standard
        self.level_of_label = np.zeros(self.side, dtype=np.int64)
        for label in range(self.side):
            e = [(label >> (self.axis_bits - 1 - k)) & 1 for k in range(self.axis_bits)]
            value = 1 - 2 * e[-1]
            for k in range(self.axis_bits - 2, -1, -1):
                value = (1 - 2 * e[k]) * ((1 << (self.axis_bits - 1 - k)) - value)
            self.level_of_label[label] = value

        # axis bits e0.. of each level, by level index (level + top) / 2
        self.axis_label = np.zeros(self.side, dtype=np.int64)
        for label, value in enumerate(self.level_of_label):
            self.axis_label[(value + self.top) // 2] = label

    def axis_bit(self, level, k):
        """Bit e_k of the axis label of grid levels (arrays allowed)."""
        label = self.axis_label[(np.asarray(level) + self.top) // 2]
        return (label >> (self.axis_bits - 1 - k)) & 1

    def symbol_bit(self, re, im, bit):
        """Bit b(bit) of the points with grid levels re and im."""
        return self.axis_bit(re if bit % 2 == 0 else im, bit // 2)

    def bits_of(self, re, im):
        return [self.symbol_bit(re, im, bit) for bit in range(self.bits)]

    def map(self, bits):
        """Grid levels (re, im) of the bits b(0) .. b(Qm - 1) of one symbol per row."""
        bits = np.atleast_2d(np.asarray(bits, dtype=np.int64))
        weight = 1 << np.arange(self.axis_bits - 1, -1, -1)
        re = self.level_of_label[bits[:, 0::2] @ weight]
        im = self.level_of_label[bits[:, 1::2] @ weight]
        return re, im


CONSTELLATIONS = [Constellation(mod) for mod in range(4)]


# factor record

class Record:
    """The factor record of one group, as field codes.

    bias, energy and dist hold LAYERS codes each, coupling_re and coupling_im PAIR_SLOTS codes,
    coupling p(j, i) of layers j > i at index pair_index(j, i).
    """

    LAYER_W = 3 * KBEST_REC_W
    COUPLING_W = 2 * KBEST_REC_W
    WIDTH = PAIR_SLOTS * COUPLING_W + LAYERS * LAYER_W

    def __init__(self, bias, energy, dist, coupling_re, coupling_im):
        self.bias = [int(v) for v in bias]
        self.energy = [int(v) for v in energy]
        self.dist = [int(v) for v in dist]
        self.coupling_re = [int(v) for v in coupling_re]
        self.coupling_im = [int(v) for v in coupling_im]

    @staticmethod
    def pair_index(j, i):
        return i * (2 * LAYERS - i - 1) // 2 + j - i - 1

    def coupling(self, j, i):
        p = self.pair_index(j, i)
        return self.coupling_re[p], self.coupling_im[p]

    def pack(self):
        word = 0
        for i in range(LAYERS):
            entry = ((formats.to_unsigned(self.bias[i], KBEST_REC_W) << (2 * KBEST_REC_W))
                     | (formats.to_unsigned(self.energy[i], KBEST_REC_W) << KBEST_REC_W)
                     | formats.to_unsigned(self.dist[i], KBEST_REC_W))
            word |= entry << (self.LAYER_W * i)
        base = LAYERS * self.LAYER_W
        for p in range(PAIR_SLOTS):
            entry = ((formats.to_unsigned(self.coupling_im[p], KBEST_REC_W) << KBEST_REC_W)
                     | formats.to_unsigned(self.coupling_re[p], KBEST_REC_W))
            word |= entry << (base + self.COUPLING_W * p)
        return word

    @classmethod
    def unpack(cls, word):
        word = int(word)
        field = formats.mask(KBEST_REC_W)
        bias, energy, dist, c_re, c_im = [], [], [], [], []
        for i in range(LAYERS):
            entry = word >> (cls.LAYER_W * i)
            bias.append((entry >> (2 * KBEST_REC_W)) & field)
            energy.append((entry >> KBEST_REC_W) & field)
            dist.append(entry & field)
        base = LAYERS * cls.LAYER_W
        for p in range(PAIR_SLOTS):
            entry = word >> (base + cls.COUPLING_W * p)
            c_re.append(formats.to_signed(entry, KBEST_REC_W))
            c_im.append(formats.to_signed(entry >> KBEST_REC_W, KBEST_REC_W))
        return cls(bias, energy, dist, c_re, c_im)

    @classmethod
    def from_factors(cls, lower, d, nvar):
        """Record of float LDL^H factors of A = H^H H + nvar I, rounded half up and saturated.

        The rounding of olm_wform is its own; this is the testbench's quantizer of float factors.
        """
        top = formats.mask(KBEST_REC_W)
        layers = len(d)
        bias = [top] * LAYERS
        energy = [0] * LAYERS
        dist = [0] * LAYERS
        for i in range(layers):
            excess = float(d[i]) - nvar
            if excess <= 0:
                continue
            dist[i] = min(top, int(np.floor(excess / nvar * 2 ** KBEST_DIST_FRAC + 0.5)))
            energy[i] = min(top, int(np.floor(excess / d[i] * 2 ** KBEST_ENERGY_FRAC + 0.5)))
            bias[i] = min(top, int(np.floor(d[i] / excess * 2 ** KBEST_BIAS_FRAC + 0.5)))
        c_re = [0] * PAIR_SLOTS
        c_im = [0] * PAIR_SLOTS
        low = -(1 << (KBEST_REC_W - 1))
        high = (1 << (KBEST_REC_W - 1)) - 1
        for i in range(layers):
            b = bias[i] / 2 ** KBEST_BIAS_FRAC
            for j in range(i + 1, layers):
                m = b * np.conj(lower[j][i]) * 2 ** KBEST_COUPLING_FRAC
                p = cls.pair_index(j, i)
                c_re[p] = max(low, min(high, int(np.floor(m.real + 0.5))))
                c_im[p] = max(low, min(high, int(np.floor(m.imag + 0.5))))
        return cls(bias, energy, dist, c_re, c_im)


# constants of the search, by modulation order

KAPPA = (5793, 12953, 26545, 53405)
INV_NORM = (524288, 104858, 24966, 6168)
# RATIO[mod_i][mod_j], the grid scale of layer i over that of layer j
RATIO = ((4096, 1832, 894, 444),
         (9159, 4096, 1999, 993),
         (18770, 8394, 4096, 2036),
         (37763, 16888, 8241, 4096))

CENTRE_W = 18
Q_W = 32
PM_W = 24
ALPHA_MAX = (1 << 26) - 1
ONE = 1 << 12


def sat(value, width):
    top = (1 << (width - 1)) - 1
    return np.clip(value, -top - 1, top)


class ScaledRecord:
    """The record of one occurrence scaled to its modulation orders, as the queue holds it."""

    def __init__(self, record, mods, layers):
        self.layers = int(layers)
        self.mods = [int(m) for m in mods]
        count = min(self.layers, LAYERS)
        self.big_b = [(record.bias[i] * KAPPA[self.mods[i]]) >> 20 for i in range(count)]
        self.alpha = [min((record.dist[i] * INV_NORM[self.mods[i]]) >> 12, ALPHA_MAX)
                      for i in range(count)]
        self.rho = [(record.energy[i] * INV_NORM[self.mods[i]]) >> 26 for i in range(count)]
        self.q = {}
        for i in range(count):
            for j in range(i + 1, count):
                m_re, m_im = record.coupling(j, i)
                ratio = RATIO[self.mods[i]][self.mods[j]]
                self.q[(j, i)] = ((m_re * ratio) >> 16, (m_im * ratio) >> 16)


class Search:
    """Survivors of the last level: partial metrics, validity and points, sorted by rank."""

    def __init__(self, metric, valid, x, y):
        self.metric = metric
        self.valid = valid
        self.x = x
        self.y = y


def _increment_terms(alpha, v, c):
    """T(v) for grid coordinates v and centre components c (broadcast)."""
    d = ((ONE * v - c) ** 2) >> 16
    return (alpha * d) >> 18


def _energy_term(rho, c):
    return (rho * ((c * c) >> 16)) >> 20


def _select(metric, valid, index):
    """Ranks of the candidates on the last axis: the SURVIVORS first ones, in rank order."""
    invalid = (~valid).astype(np.int64)
    order = np.lexsort((index, metric, invalid), axis=-1)
    return order[..., :SURVIVORS]


def search(est_re, est_im, scaled):
    """The tree search of n subcarriers of one occurrence.

    est_re and est_im are n x LAYERS 16-bit estimates (a unit-power symbol at 2^10).
    """
    est_re = np.atleast_2d(np.asarray(est_re, dtype=np.int64))
    est_im = np.atleast_2d(np.asarray(est_im, dtype=np.int64))
    count = est_re.shape[0]
    layers = scaled.layers
    mods = scaled.mods
    if not 1 <= layers <= LAYERS:
        raise ValueError(f"a K-best occurrence has 1 to {LAYERS} layers, not {layers}")

    # products of the subcarrier
    kappa = np.array([KAPPA[mods[j]] for j in range(layers)], dtype=np.int64)
    g_re = (est_re[:, :layers] * kappa) >> 10
    g_im = (est_im[:, :layers] * kappa) >> 10
    q_re = np.zeros((count, layers), dtype=np.int64)
    q_im = np.zeros((count, layers), dtype=np.int64)
    for i in range(layers):
        acc_re = 4 * scaled.big_b[i] * est_re[:, i]
        acc_im = 4 * scaled.big_b[i] * est_im[:, i]
        for j in range(i + 1, layers):
            qr, qi = scaled.q[(j, i)]
            acc_re = acc_re + qr * g_re[:, j] - qi * g_im[:, j]
            acc_im = acc_im + qr * g_im[:, j] + qi * g_re[:, j]
        q_re[:, i] = sat(acc_re >> 12, Q_W)
        q_im[:, i] = sat(acc_im >> 12, Q_W)

    # root, a 4 x 4 box around the centre of the top layer
    top = layers - 1
    side = CONSTELLATIONS[mods[top]].side
    c_re = sat(q_re[:, top], CENTRE_W)
    c_im = sat(q_im[:, top], CENTRE_W)
    steps = 2 * np.arange(4)
    high = max(side - 7, -(side - 1))
    base_re = np.clip(2 * ((c_re - ONE) >> 13) + 1 - 2, -(side - 1), high)
    base_im = np.clip(2 * ((c_im - ONE) >> 13) + 1 - 2, -(side - 1), high)
    t_re = np.tile(np.arange(4), 4)
    t_im = np.repeat(np.arange(4), 4)
    x = base_re[:, None] + steps[t_re][None, :]
    y = base_im[:, None] + steps[t_im][None, :]
    alpha = scaled.alpha[top]
    metric = sat(_increment_terms(alpha, x, c_re[:, None])
                 + _increment_terms(alpha, y, c_im[:, None]), PM_W)
    valid = (x <= side - 1) & (y <= side - 1)
    index = np.broadcast_to(4 * t_im + t_re, x.shape)
    chosen = _select(metric, valid, index)
    metric = np.take_along_axis(metric, chosen, -1)
    valid = np.take_along_axis(valid, chosen, -1)
    path_x = np.zeros((count, SURVIVORS, LAYERS), dtype=np.int64)
    path_y = np.zeros((count, SURVIVORS, LAYERS), dtype=np.int64)
    path_x[:, :, top] = np.take_along_axis(x, chosen, -1)
    path_y[:, :, top] = np.take_along_axis(y, chosen, -1)

    # later levels, a 2 x 2 box around the centre of each survivor
    for i in range(layers - 2, -1, -1):
        side = CONSTELLATIONS[mods[i]].side
        acc_re = q_re[:, i][:, None].repeat(SURVIVORS, 1)
        acc_im = q_im[:, i][:, None].repeat(SURVIVORS, 1)
        for j in range(i + 1, layers):
            qr, qi = scaled.q[(j, i)]
            acc_re = acc_re - (qr * path_x[:, :, j] - qi * path_y[:, :, j])
            acc_im = acc_im - (qr * path_y[:, :, j] + qi * path_x[:, :, j])
        c_re = sat(acc_re, CENTRE_W)
        c_im = sat(acc_im, CENTRE_W)
        base_re = np.clip(2 * ((c_re - ONE) >> 13) + 1, -(side - 1), side - 3)
        base_im = np.clip(2 * ((c_im - ONE) >> 13) + 1, -(side - 1), side - 3)
        t_re = np.array([0, 1, 0, 1])
        t_im = np.array([0, 0, 1, 1])
        x = base_re[:, :, None] + 2 * t_re
        y = base_im[:, :, None] + 2 * t_im
        alpha = scaled.alpha[i]
        rho = scaled.rho[i]
        energy = _energy_term(rho, c_re) + _energy_term(rho, c_im)
        child = (_increment_terms(alpha, x, c_re[:, :, None])
                 + _increment_terms(alpha, y, c_im[:, :, None]) - energy[:, :, None])
        candidates = sat(metric[:, :, None] + child, PM_W).reshape(count, -1)
        cand_valid = np.repeat(valid, 4, axis=1)
        index = np.broadcast_to(np.arange(4 * SURVIVORS), candidates.shape)
        chosen = _select(candidates, cand_valid, index)
        parent = chosen // 4
        slot = chosen % 4
        rows = np.arange(count)[:, None]
        metric = np.take_along_axis(candidates, chosen, -1)
        valid = np.take_along_axis(cand_valid, chosen, -1)
        path_x = path_x[rows, parent]
        path_y = path_y[rows, parent]
        path_x[:, :, i] = x[rows, parent, slot]
        path_y[:, :, i] = y[rows, parent, slot]
    return Search(metric, valid, path_x, path_y)


def llrs(result, scaled, llr_clip):
    """LLRs (n x LAYERS x 8) of the survivors of a search, limited by llr_clip."""
    count = result.metric.shape[0]
    out = np.zeros((count, LAYERS, LLR_PER_LAYER), dtype=np.int64)
    clip = int(llr_clip)
    never = np.int64(1) << 40
    for i in range(scaled.layers):
        const = CONSTELLATIONS[scaled.mods[i]]
        for bit in range(const.bits):
            # the outer points of a QPSK root are invalid and are labelled as an edge point
            x = np.clip(result.x[:, :, i], -const.top, const.top)
            y = np.clip(result.y[:, :, i], -const.top, const.top)
            value = const.symbol_bit(x, y, bit)
            ones = result.valid & (value == 1)
            zeros = result.valid & (value == 0)
            best_one = np.min(np.where(ones, result.metric, never), axis=-1)
            best_zero = np.min(np.where(zeros, result.metric, never), axis=-1)
            llr = np.clip(best_one - best_zero, -clip, clip)
            llr = np.where(ones.any(axis=-1), llr, clip)
            llr = np.where(zeros.any(axis=-1), llr, -clip)
            out[:, i, bit] = llr
    return out


def detect(est_re, est_im, record, mods, layers, llr_clip=LLR_CLIP_RESET):
    """LLRs (n x LAYERS x 8) of n subcarriers of one occurrence."""
    scaled = ScaledRecord(record, mods, layers)
    return llrs(search(est_re, est_im, scaled), scaled, llr_clip)


def pack_llrs(llr):
    """out_llr of one subcarrier, word 8 k + b in bits [16 w + 15 : 16 w]."""
    words = np.asarray(llr).reshape(-1)
    return formats.pack_vector([int(v) for v in words], LLR_W)


def unpack_llrs(word):
    return np.array(formats.unpack_vector(word, LLR_WORDS, LLR_W), dtype=np.int64).reshape(
        LAYERS, LLR_PER_LAYER)


def pack_estimates(est_re, est_im):
    """in_est of one subcarrier, layer k with I in bits [32 k + 15 : 32 k] and Q above."""
    return formats.pack_cplx16(list(est_re)[:LAYERS], list(est_im)[:LAYERS])
