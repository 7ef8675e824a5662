import numpy as np

from . import formats, structs

NUM_ANT = structs.NUM_ANT
NUM_LAYER = structs.NUM_LAYER
MANT_W = structs.MANT_W
GRAM_W = structs.GRAM_W
FRAC_W = GRAM_W - MANT_W
MANT_MAX = (1 << (GRAM_W - 1)) - 1
IDENTITY_MANT = 1 << (GRAM_W - 2)


def _columns(h_re, h_im, layers):
    h_re = np.asarray(h_re, dtype=np.int64)
    h_im = np.asarray(h_im, dtype=np.int64)
    if h_re.shape[0] != NUM_ANT or h_re.shape != h_im.shape or h_re.shape[1] < layers:
        raise ValueError(f"h must be {NUM_ANT} x (at least) layers")
    return h_re[:, :layers], h_im[:, :layers]


def gram_sums(h_re, h_im, layers):
    """Exact S = H^H H of the first layers columns (int64, |S| < 2^38)."""
    h_re, h_im = _columns(h_re, h_im, layers)
    s_re = h_re.T @ h_re + h_im.T @ h_im
    s_im = h_re.T @ h_im - h_im.T @ h_re
    return s_re, s_im


def block_exponent(diagonal_max):
    return max(int(diagonal_max).bit_length(), 1) - (MANT_W - 1)


def normalize(value, bexp):
    """One component to a GRAM_W-bit mantissa of 2^(bexp - FRAC_W): round half up, symmetric
    saturation."""
    value = formats.round_shift(value, bexp - FRAC_W)
    return max(-MANT_MAX, min(MANT_MAX, value))


def gram(h_re, h_im, layers, reg_val, direction="ul"):
    """Normalized A = H^H H + r I as 16 x 16 mantissas (int64) and the block exponent.

    h_re, h_im are 64 x L or wider (column c is layer c); columns at or above
    layers are not read. reg_val is the ufloat16_t code of r. The downlink
    direction forms H H^H of an L x 64 channel given in the same column layout
    with the same rounding rules; the specification builds only the uplink.
    """
    if not 0 <= layers <= NUM_LAYER:
        raise ValueError(f"layer count {layers} out of range")
    r = formats.ufloat16_decode(reg_val)
    s_re, s_im = gram_sums(h_re, h_im, layers)
    if direction == "dl":
        s_im = -s_im
    elif direction != "ul":
        raise ValueError(f"unknown direction {direction}")
    diagonal = [int(s_re[k, k]) + r for k in range(layers)]
    bexp = block_exponent(max(diagonal, default=0))

    a_re = np.zeros((NUM_LAYER, NUM_LAYER), dtype=np.int64)
    a_im = np.zeros((NUM_LAYER, NUM_LAYER), dtype=np.int64)
    for i in range(layers):
        for j in range(i, layers):
            re = int(s_re[i, j]) + (r if i == j else 0)
            a_re[i, j] = normalize(re, bexp)
            a_im[i, j] = normalize(int(s_im[i, j]), bexp)
            a_re[j, i] = a_re[i, j]
            a_im[j, i] = -a_im[i, j]
    for k in range(layers, NUM_LAYER):
        a_re[k, k] = IDENTITY_MANT
    return a_re, a_im, bexp


def to_float(a_re, a_im, bexp):
    """A in H LSB squared."""
    return ((np.asarray(a_re, dtype=np.float64) + 1j * np.asarray(a_im, dtype=np.float64))
            * 2.0 ** (bexp - FRAC_W))


def arows(a_re, a_im, rob=0):
    """The 16 arow_t words of one group."""
    return [structs.arow_t.pack(rob=rob, row=k, last=int(k == NUM_LAYER - 1),
                                data=formats.pack_cplx(a_re[k], a_im[k], GRAM_W))
            for k in range(NUM_LAYER)]


def from_arows(words):
    a_re = np.zeros((NUM_LAYER, NUM_LAYER), dtype=np.int64)
    a_im = np.zeros((NUM_LAYER, NUM_LAYER), dtype=np.int64)
    for word in words:
        fields = structs.arow_t.unpack(word)
        re, im = formats.unpack_cplx(fields["data"], NUM_LAYER, GRAM_W)
        a_re[fields["row"]] = re
        a_im[fields["row"]] = im
    return a_re, a_im
