from dataclasses import dataclass

import numpy as np

from . import channels

MODULATION_BITS = {"qpsk": 2, "16qam": 4, "64qam": 6, "256qam": 8}
MAX_BITS = 8
MAX_LAYERS = 4
LLR_CLIP = 32.0
ML_OUTER_LIMIT = 1 << 18


class Constellation:
    """Unit-power QAM of 3GPP TS 38.211, NR; Physical channels and modulation, Section 5.1.

    Points are held in grid units (odd integers per dimension) and divided by norm for unit
    power. Bit b of a symbol is bit b of the standard's b(i..i+Q-1): even bits set the real
    part and odd bits the imaginary part.
    """

    def __init__(self, modulation):
        self.name = modulation
        self.bits = MODULATION_BITS[modulation]
        self.dim_bits = self.bits // 2
        self.side = 1 << self.dim_bits
        self.size = self.side * self.side
        self.norm = np.sqrt(2.0 * (self.size - 1) / 3.0)
        self.top = self.side - 1

        # one dimension of the standard's formula, bits e0 (most significant) to e(p-1)
        levels = np.zeros(self.side, dtype=np.int64)
        for label in range(self.side):
            e = [(label >> (self.dim_bits - 1 - k)) & 1 for k in range(self.dim_bits)]
            value = 1 - 2 * e[-1]
            for k in range(self.dim_bits - 2, -1, -1):
                value = (1 - 2 * e[k]) * ((1 << (self.dim_bits - 1 - k)) - value)
            levels[label] = value

        # bits of each grid level, indexed by (level + top) / 2
        self.level_bits = np.zeros((self.side, self.dim_bits), dtype=np.int64)
        for label, value in enumerate(levels):
            for k in range(self.dim_bits):
                self.level_bits[(value + self.top) // 2, k] = (label >> (self.dim_bits - 1 - k)) & 1
        self.grid = np.arange(-self.top, self.top + 1, 2)

    def map(self, bits):
        """Unit-power symbols of bits (..., bits)."""
        bits = np.asarray(bits, dtype=np.int64)
        weight = 1 << np.arange(self.dim_bits - 1, -1, -1)
        levels_of = np.zeros(self.side, dtype=np.int64)
        for index in range(self.side):
            label = int(np.dot(self.level_bits[index], weight))
            levels_of[label] = self.grid[index]
        re = levels_of[bits[..., 0::2] @ weight]
        im = levels_of[bits[..., 1::2] @ weight]
        return (re + 1j * im) / self.norm

    def bits_of(self, re_grid, im_grid):
        """Bits (..., bits) of grid points given as odd integers."""
        re_bits = self.level_bits[(np.asarray(re_grid) + self.top) // 2]
        im_bits = self.level_bits[(np.asarray(im_grid) + self.top) // 2]
        out = np.empty(re_bits.shape[:-1] + (self.bits,), dtype=np.int64)
        out[..., 0::2] = re_bits
        out[..., 1::2] = im_bits
        return out

    def points(self):
        """Every point in grid units as (re, im), real part major."""
        re, im = np.meshgrid(self.grid, self.grid, indexing="ij")
        return re.ravel(), im.ravel()

    def slice(self, x):
        """Nearest grid levels of unit-power values x, per dimension."""
        return self.nearest(np.real(x) * self.norm), self.nearest(np.imag(x) * self.norm)

    def nearest(self, value):
        level = 2.0 * np.floor(np.asarray(value) / 2.0) + 1.0
        return np.clip(level, -self.top, self.top).astype(np.int64)

    def box(self, centre, width):
        """The width grid levels around centre (grid units), shifted inside the grid.

        An even width takes the levels just below and above centre and width / 2 - 1 more on
        each side. An odd width is centred on the nearest level.
        """
        centre = np.clip(np.asarray(centre, dtype=np.float64), -self.top, self.top)
        width = min(width, self.side)
        if width % 2 == 0:
            below = 2.0 * np.floor((centre - 1.0) / 2.0) + 1.0
            low = below - (width - 2)
        else:
            low = self.nearest(centre) - (width - 1)
        low = np.clip(low, -self.top, self.top - 2 * (width - 1)).astype(np.int64)
        return low[..., None] + 2 * np.arange(width)


CONSTELLATIONS = {name: Constellation(name) for name in MODULATION_BITS}


@dataclass(frozen=True)
class KbestConfig:
    """Search options. root_keep 0 keeps the whole root box. first_children applies to the
    level below the root, except that a root box of at most root_width^2 / 4 points gives
    each root point the 2 x 2 box (QPSK at the root)."""

    survivors: int = 8
    root_width: int = 6
    root_keep: int = 0
    first_children: str = "nearest"
    children: str = "box2"
    order: str = "pair"
    centre: str = "c"
    b_max: float = 8.0
    clip: float = LLR_CLIP


DEFAULT = KbestConfig()
PLAN = KbestConfig(root_width=4, root_keep=8, first_children="box2", order="index")


def ldl(a):
    """A = L D L^H with L unit lower triangular and D real."""
    size = len(a)
    lower = np.eye(size, dtype=np.complex128)
    d = np.zeros(size)
    for j in range(size):
        d[j] = np.real(a[j, j] - np.sum(np.abs(lower[j, :j]) ** 2 * d[:j]))
        for i in range(j + 1, size):
            lower[i, j] = (a[i, j] - np.sum(lower[i, :j] * d[:j] * np.conj(lower[j, :j]))) / d[j]
    return lower, d


def layer_order(a, order):
    """Permutation p of the layers: searched layer i is layer p[i] of the group.

    diag places the largest diagonal of A at the root and diag_weak the smallest. pair
    places the pair with the largest |A_ij|^2 / (A_ii A_jj) at the root and the level below
    it, the larger diagonal at the root, and the other layers below in diag order. Equal
    keys keep the lower layer further from the root.
    """
    size = len(a)
    diagonal = np.real(np.diag(a))
    by_diagonal = list(np.argsort(diagonal, kind="stable"))
    if order == "index":
        return np.arange(size)
    if order == "diag":
        return np.array(by_diagonal)
    if order == "diag_weak":
        return np.argsort(-diagonal, kind="stable")
    if order == "pair":
        if size <= 2:
            return np.array(by_diagonal)
        best, pair = -1.0, None
        for i in range(size):
            for j in range(i + 1, size):
                rho = np.abs(a[i, j]) ** 2 / (diagonal[i] * diagonal[j])
                if rho > best:
                    best, pair = rho, (i, j)
        rest = [k for k in by_diagonal if k not in pair]
        return np.array(rest + [k for k in by_diagonal if k in pair])
    raise ValueError(f"unknown order {order}")


def bias_factor(gain, b_max):
    """b = g / (g - 1) for g = d / nvar, saturated at b_max."""
    excess = gain - 1.0
    if b_max is None:
        return gain / excess if excess > 0 else np.inf
    if excess <= 0 or gain >= b_max * excess:
        return b_max
    return gain / excess


def _grid_product(re, im):
    """Every (re, im) pair of two per-dimension level lists, slot = width * q + i."""
    return np.tile(re, im.shape[-1]), np.repeat(im, re.shape[-1], axis=-1)


def _enumerate(const, c_grid, z, gain, kind, width=2):
    """Points (..., C) in grid units around the centres c_grid (...), in slot order."""
    if kind == "nearest":
        return const.nearest(c_grid.real)[..., None], const.nearest(c_grid.imag)[..., None]
    if kind == "box":
        return _grid_product(const.box(c_grid.real, width), const.box(c_grid.imag, width))
    if kind == "box2":
        return _grid_product(const.box(c_grid.real, 2), const.box(c_grid.imag, 2))
    if kind in ("box3", "box3all"):
        re, im = _grid_product(const.box(c_grid.real, 3), const.box(c_grid.imag, 3))
        if kind == "box3all" or re.shape[-1] <= 4:
            return re, im
        s = (re + 1j * im) / const.norm
        increment = gain * np.abs(s - z[..., None]) ** 2 - np.abs(s) ** 2
        best = np.argsort(increment, axis=-1, kind="stable")[..., :4]
        return np.take_along_axis(re, best, -1), np.take_along_axis(im, best, -1)
    if kind == "all":
        re, im = const.points()
        shape = c_grid.shape + (len(re),)
        return np.broadcast_to(re, shape), np.broadcast_to(im, shape)
    raise ValueError(f"unknown enumeration {kind}")


def _select(metric, keep):
    """Indices of the keep smallest metrics per row, ties to the lower candidate index."""
    order = np.argsort(metric, axis=-1, kind="stable")
    return order[..., :keep]


def kbest_search(shat, lower, d, nvar, modulations, config=DEFAULT):
    """K-best search over layers L-1 down to 0 of the searched order.

    shat is the biased MMSE estimate (n, L) in unit power, lower and d the LDL^H factors of
    A = H^H H + nvar I in the same order. Returns the survivors' metrics (n, K), their
    points in grid units (n, K, L) as real and imaginary parts, and the root centres (n,).
    """
    count, layers = shat.shape
    consts = [CONSTELLATIONS[m] for m in modulations]
    norms = np.array([c.norm for c in consts])
    metric = np.zeros((count, 1))
    path_re = np.zeros((count, 1, layers), dtype=np.int64)
    path_im = np.zeros((count, 1, layers), dtype=np.int64)
    rows = np.arange(count)[:, None]
    root_centre = None

    for i in range(layers - 1, -1, -1):
        const = consts[i]
        gain = d[i] / nvar
        b = bias_factor(gain, config.b_max)

        # z_i and c_i of every survivor from the decided layers above
        decided = (path_re[..., i + 1:] + 1j * path_im[..., i + 1:]) / norms[i + 1:]
        z = shat[:, None, i] - np.sum(np.conj(lower[i + 1:, i]) * (decided - shat[:, None, i + 1:]),
                                      axis=-1)
        c_grid = (z if config.centre == "z" else b * z) * const.norm
        c_grid = (np.clip(c_grid.real, -const.top, const.top)
                  + 1j * np.clip(c_grid.imag, -const.top, const.top))

        # candidates ranked by the exact increment
        keep = config.survivors
        if i == layers - 1:
            root_centre = c_grid[:, 0] / const.norm
            if config.children == "all":
                re, im = _enumerate(const, c_grid, z, gain, "all")
            else:
                re, im = _enumerate(const, c_grid, z, gain, "box", config.root_width)
            root_points = re.shape[-1]
            if layers > 1:
                keep = config.root_keep or root_points
        elif i == layers - 2 and config.children != "all":
            first = config.first_children
            if 4 * root_points <= config.root_width ** 2:
                first = "box2"
            re, im = _enumerate(const, c_grid, z, gain, first)
        else:
            re, im = _enumerate(const, c_grid, z, gain, config.children)
        s = (re + 1j * im) / const.norm
        increment = gain * np.abs(s - z[..., None]) ** 2 - np.abs(s) ** 2
        candidates = (metric[..., None] + increment).reshape(count, -1)

        # survivors
        width = re.shape[-1]
        chosen = _select(candidates, min(keep, candidates.shape[-1]))
        parent = chosen // width
        slot = chosen % width
        metric = np.take_along_axis(candidates, chosen, -1)
        path_re = path_re[rows, parent]
        path_im = path_im[rows, parent]
        path_re[..., i] = re[rows, parent, slot]
        path_im[..., i] = im[rows, parent, slot]
    return metric, path_re, path_im, root_centre


def survivor_llr(metric, path_re, path_im, modulations, clip):
    """Max-log LLRs (n, L, 8) from survivors: min metric with the bit 1 minus min with it 0.

    A bit with no survivor on one side gets clip with the sign of the side that exists.
    Unused bit positions are zero.
    """
    count, _, layers = path_re.shape
    llr = np.zeros((count, layers, MAX_BITS))
    finite = np.isfinite(metric)
    for i, modulation in enumerate(modulations):
        const = CONSTELLATIONS[modulation]
        bits = const.bits_of(path_re[..., i], path_im[..., i])
        for bit in range(const.bits):
            ones = (bits[..., bit] == 1) & finite
            zeros = (bits[..., bit] == 0) & finite
            best_one = np.min(np.where(ones, metric, np.inf), axis=-1)
            best_zero = np.min(np.where(zeros, metric, np.inf), axis=-1)
            with np.errstate(invalid="ignore"):
                value = best_one - best_zero
            value = np.where(np.isinf(best_one), clip, value)
            value = np.where(np.isinf(best_zero), -clip, value)
            llr[:, i, bit] = np.clip(value, -clip, clip)
    return llr


def mmse_estimate(h, nvar, y):
    """A, the biased estimate A^-1 H^H y (n, L) and the bias mu = 1 - nvar [A^-1]_kk."""
    h = np.asarray(h, dtype=np.complex128)
    a = h.conj().T @ h + nvar * np.eye(h.shape[1])
    a_inv = np.linalg.inv(a)
    shat = np.asarray(y) @ (a_inv @ h.conj().T).T
    mu = 1.0 - nvar * np.real(np.diag(a_inv))
    return a, shat, mu


def kbest_detect(h, nvar, y, modulations, config=DEFAULT):
    """Float64 K-best max-log LLRs (n, L, 8) of received vectors y (n, antennas)."""
    a, shat, _ = mmse_estimate(h, nvar, y)
    perm = layer_order(a, config.order)
    lower, d = ldl(a[np.ix_(perm, perm)])
    mods = [modulations[p] for p in perm]
    metric, path_re, path_im, _ = kbest_search(shat[:, perm], lower, d, nvar, mods, config)
    llr = survivor_llr(metric, path_re, path_im, mods, config.clip)
    out = np.zeros_like(llr)
    out[:, perm] = llr
    return out


def ml_llr(h, nvar, y, modulations, clip=None):
    """Exhaustive max-log ML LLRs (n, L, 8) from the metric ||y - Hs||^2 / nvar.

    Layers 1 to L-1 are enumerated and layer 0 is solved per dimension in closed form, which
    gives the same minima as a search over every point.
    """
    h = np.asarray(h, dtype=np.complex128)
    y = np.asarray(y, dtype=np.complex128)
    layers = h.shape[1]
    gram = h.conj().T @ h
    matched = y @ h.conj()
    consts = [CONSTELLATIONS[m] for m in modulations]

    # every point of layers 1 to L-1
    grids = [np.arange(c.size) for c in consts[1:]]
    if grids:
        mesh = np.meshgrid(*grids, indexing="ij")
        index = [m.ravel() for m in mesh]
    else:
        index = []
    outer = len(index[0]) if index else 1
    if outer > ML_OUTER_LIMIT:
        raise ValueError(f"{outer} outer points exceed the exhaustive search limit")
    outer_re, outer_im, outer_s = [], [], []
    for c, idx in zip(consts[1:], index):
        re, im = c.points()
        outer_re.append(re[idx])
        outer_im.append(im[idx])
        outer_s.append((re[idx] + 1j * im[idx]) / c.norm)
    s_rest = np.stack(outer_s, axis=1) if outer_s else np.zeros((1, 0), dtype=np.complex128)

    # quadratic form of layers 1 to L-1 and the layer 0 target per outer point
    g_rest = gram[1:, 1:]
    quad = np.real(np.einsum("pi,ij,pj->p", np.conj(s_rest), g_rest, s_rest))
    cross = s_rest @ gram[0, 1:]
    g00 = np.real(gram[0, 0])
    const0 = consts[0]
    levels = const0.grid / const0.norm

    llr = np.zeros((len(y), layers, MAX_BITS))
    chunk = max(1, (1 << 21) // max(outer, 1))
    for start in range(0, len(y), chunk):
        v = matched[start:start + chunk]
        rest = quad[None, :] - 2.0 * np.real(v[:, 1:] @ np.conj(s_rest).T)
        w = v[:, :1] - cross[None, :]
        target = w / g00
        dist_re = g00 * (levels[None, None, :] - target.real[..., None]) ** 2
        dist_im = g00 * (levels[None, None, :] - target.imag[..., None]) ** 2
        base = (rest - np.abs(w) ** 2 / g00) / nvar
        best_re = np.min(dist_re, axis=-1) / nvar
        best_im = np.min(dist_im, axis=-1) / nvar
        total = base + best_re + best_im
        for bit in range(const0.bits):
            dist, other = (dist_re, best_im) if bit % 2 == 0 else (dist_im, best_re)
            column = const0.level_bits[:, bit // 2]
            sides = []
            for value in (0, 1):
                part = np.min(dist[..., column == value], axis=-1) / nvar
                sides.append(np.min(base + other + part, axis=-1))
            llr[start:start + chunk, 0, bit] = sides[1] - sides[0]
        for j, c in enumerate(consts[1:]):
            bits = c.bits_of(outer_re[j], outer_im[j])
            for bit in range(c.bits):
                ones = bits[:, bit] == 1
                llr[start:start + chunk, j + 1, bit] = (np.min(total[:, ones], axis=-1)
                                                        - np.min(total[:, ~ones], axis=-1))
    if clip is not None:
        llr = np.clip(llr, -clip, clip)
    return llr


def mmse_bits(h, nvar, y, modulations):
    """Hard bits (n, L, 8) of the sliced unbiased MMSE estimate, unused positions zero."""
    _, shat, mu = mmse_estimate(h, nvar, y)
    x = shat / mu
    bits = np.zeros((len(y), len(modulations), MAX_BITS), dtype=np.int64)
    for i, modulation in enumerate(modulations):
        const = CONSTELLATIONS[modulation]
        re, im = const.slice(x[:, i])
        bits[:, i, :const.bits] = const.bits_of(re, im)
    return bits


def hard_bits(llr):
    return (np.asarray(llr) < 0).astype(np.int64)


def transmit(group, count, modulations, stream=0):
    """Sent bits (n, L, 8), symbols and y = H x + n in float64, from the group's own seed."""
    rng = channels.generator(group.kind, group.seed, stream=1000 + int(stream))
    bits = np.zeros((count, group.layers, MAX_BITS), dtype=np.int64)
    x = np.zeros((count, group.layers), dtype=np.complex128)
    for i, modulation in enumerate(modulations):
        const = CONSTELLATIONS[modulation]
        bits[:, i, :const.bits] = rng.integers(0, 2, (count, const.bits))
        x[:, i] = const.map(bits[:, i, :const.bits])
    noise = (rng.standard_normal((count, len(group.h)))
             + 1j * rng.standard_normal((count, len(group.h)))) * np.sqrt(group.noise_var / 2.0)
    return bits, x, x @ group.h.T + noise


def bit_mask(modulations, count):
    mask = np.zeros((count, len(modulations), MAX_BITS), dtype=bool)
    for i, modulation in enumerate(modulations):
        mask[:, i, :MODULATION_BITS[modulation]] = True
    return mask

