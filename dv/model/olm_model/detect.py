import numpy as np

from . import formats, structs

NUM_ANT = structs.NUM_ANT
NUM_LAYER = structs.NUM_LAYER
ROWS = NUM_LAYER + 1


def unpack_rows(rows):
    """Weights (16 x 64 I and Q) and the decoded sideband of 17 weight rows."""
    if len(rows) != ROWS:
        raise ValueError(f"expected {ROWS} rows, got {len(rows)}")
    w_re = np.zeros((NUM_LAYER, NUM_ANT), dtype=np.int64)
    w_im = np.zeros((NUM_LAYER, NUM_ANT), dtype=np.int64)
    for layer in range(NUM_LAYER):
        re, im = formats.unpack_cplx16(rows[layer], NUM_ANT)
        w_re[layer] = re
        w_im[layer] = im
    side = structs.ul_side_row_t.unpack(rows[NUM_LAYER])
    return w_re, w_im, side


def pack_rows(w_re, w_im, side):
    rows = [formats.pack_cplx16(w_re[layer], w_im[layer]) for layer in range(NUM_LAYER)]
    rows.append(side if isinstance(side, int) else structs.ul_side_row_t.pack(side))
    return rows


def detect(y_re, y_im, rows):
    """Detected layers for subcarriers y (n x 64 16-bit I and Q) with one group's rows.

    acc_k = sum_a W[k][a] y[a], x_k = sat16((acc_k * scale_k + 2^(shift_k-1)) >> shift_k).
    Layers at or above the sideband's layer count are zero and never saturated.
    Returns x_re, x_im (n x 16) and sat (n x 16 booleans, I or Q saturated).
    """
    w_re, w_im, side = unpack_rows(rows)
    y_re = np.atleast_2d(np.asarray(y_re, dtype=np.int64))
    y_im = np.atleast_2d(np.asarray(y_im, dtype=np.int64))
    if y_re.shape[1] != NUM_ANT or y_im.shape != y_re.shape:
        raise ValueError(f"y must be n x {NUM_ANT}")
    if np.any(np.abs(y_re) > 32768) or np.any(np.abs(y_im) > 32768):
        raise ValueError("y must be 16-bit")

    # exact in int64: |acc| < 2^38, |acc * scale| < 2^54
    acc_re = y_re @ w_re.T - y_im @ w_im.T
    acc_im = y_re @ w_im.T + y_im @ w_re.T
    scale = np.array([side["layer"][k]["scale"] for k in range(NUM_LAYER)], dtype=np.int64)
    shift = np.array([side["layer"][k]["shift"] for k in range(NUM_LAYER)], dtype=np.int64)
    x_re, sat_re = _scale_round_sat(acc_re, scale, shift)
    x_im, sat_im = _scale_round_sat(acc_im, scale, shift)
    sat = sat_re | sat_im

    # layers at or above the sideband's layer count are zero whatever the rows hold
    unused = np.arange(NUM_LAYER) >= side["grp"]["layers"]
    x_re[:, unused] = 0
    x_im[:, unused] = 0
    sat[:, unused] = False
    return x_re, x_im, sat


def _scale_round_sat(acc, scale, shift):
    product = acc * scale[None, :]
    bias = np.where(shift > 0, np.left_shift(np.int64(1), np.maximum(shift - 1, 0)), 0)
    rounded = np.right_shift(product + bias[None, :], shift[None, :])
    saturated = (rounded > 32767) | (rounded < -32768)
    return np.clip(rounded, -32768, 32767), saturated



def layer_beat(x_re, x_im):
    """512-bit m_ul_layer tdata of one subcarrier."""
    return formats.pack_cplx16(x_re, x_im)


def layer_user(rows, slot, symbol, subc, ver, saturated=False):
    """m_ul_layer tuser of a subcarrier detected with these weight rows.

    ver is a ver_t dict; gains and noise variances come from the sideband for
    layers below its count, and the pivot flag from its group word.
    """
    side = structs.ul_side_row_t.unpack(rows[NUM_LAYER])
    layers = side["grp"]["layers"]
    flags = (side["grp"]["pivot_flag"] << structs.FLAG_PIVOT) | (int(saturated) << structs.FLAG_SAT)
    entries = [{"gain": side["layer"][k]["gain"], "nvar": side["layer"][k]["nvar"]}
               if k < layers else {"gain": 0, "nvar": 0} for k in range(NUM_LAYER)]
    return structs.ul_layer_user_t.pack(side=entries, ver=ver, flags=flags, subc=subc,
                                        symbol=symbol, slot=slot)
