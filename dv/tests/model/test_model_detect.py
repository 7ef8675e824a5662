import numpy as np
import pytest

from olm_model import detect, formats, structs


def _random_rows(rng, layers, shifts):
    w_re = np.zeros((16, 64), dtype=np.int64)
    w_im = np.zeros((16, 64), dtype=np.int64)
    w_re[:layers] = rng.integers(-32768, 32768, (layers, 64))
    w_im[:layers] = rng.integers(-32768, 32768, (layers, 64))
    side = {"layer": [{"rsvd": 0, "shift": int(shifts[k]), "scale": int(rng.integers(1 << 16)),
                       "gain": 0, "nvar": 0} for k in range(16)],
            "grp": {"rsvd": 0, "pivot_flag": 0, "layers": 16, "group": 0, "pivot_mask": 0}}
    return detect.pack_rows(w_re, w_im, side)


def _direct(y_re, y_im, rows):
    # element by element with Python integers, straight from the detection formula
    side = structs.ul_side_row_t.unpack(rows[16])
    out = []
    for sc in range(len(y_re)):
        layers = []
        for k in range(16):
            w_re, w_im = formats.unpack_cplx16(rows[k], 64)
            acc_re = sum(w_re[a] * int(y_re[sc][a]) - w_im[a] * int(y_im[sc][a]) for a in range(64))
            acc_im = sum(w_re[a] * int(y_im[sc][a]) + w_im[a] * int(y_re[sc][a]) for a in range(64))
            scale = side["layer"][k]["scale"]
            shift = side["layer"][k]["shift"]
            values = []
            for acc in (acc_re, acc_im):
                value = acc * scale
                if shift:
                    value = (value + 2 ** (shift - 1)) // 2 ** shift
                values.append(value)
            sat = any(v > 32767 or v < -32768 for v in values)
            layers.append((min(32767, max(-32768, values[0])),
                           min(32767, max(-32768, values[1])), sat))
        out.append(layers)
    return out


@pytest.mark.parametrize("seed", range(4))
def test_detect_matches_direct_evaluation(seed):
    rng = np.random.default_rng(100 + seed)
    layers = int(rng.integers(1, 17))
    shifts = rng.integers(0, 64, 16)
    shifts[:4] = [0, 1, 30, 40]
    rows = _random_rows(rng, layers, shifts)
    y_re = rng.integers(-32768, 32768, (6, 64))
    y_im = rng.integers(-32768, 32768, (6, 64))
    y_re[0] = -32768
    y_im[0] = 32767
    x_re, x_im, sat = detect.detect(y_re, y_im, rows)
    expected = _direct(y_re, y_im, rows)
    for sc in range(6):
        for k in range(16):
            assert (x_re[sc, k], x_im[sc, k], bool(sat[sc, k])) == expected[sc][k], (sc, k)
    assert not np.any(x_re[:, layers:]) and not np.any(x_im[:, layers:])


def test_detect_rounding_and_saturation():
    w_re = np.zeros((16, 64), dtype=np.int64)
    w_im = np.zeros((16, 64), dtype=np.int64)
    w_re[0, 0] = 1
    w_im[1, 0] = 1
    w_re[2, 0] = 32767
    layer = [{"rsvd": 0, "shift": 0, "scale": 0, "gain": 0, "nvar": 0} for _ in range(16)]
    layer[0].update(scale=1, shift=2)
    layer[1].update(scale=3, shift=0)
    layer[2].update(scale=65535, shift=16)
    rows = detect.pack_rows(w_re, w_im, {"layer": layer, "grp": {"layers": 16}})
    y_re = np.array([[2] + [0] * 63, [-2] + [0] * 63, [6] + [0] * 63, [-6] + [0] * 63])
    y_im = np.array([[1] + [0] * 63, [0] * 64, [0] * 64, [0] * 64])
    x_re, x_im, sat = detect.detect(y_re, y_im, rows)
    # (2 + 2) >> 2 = 1, (-2 + 2) >> 2 = 0, (6 + 2) >> 2 = 2, (-6 + 2) >> 2 = -1
    assert list(x_re[:, 0]) == [1, 0, 2, -1]
    assert list(x_im[:, 0]) == [0, 0, 0, 0]
    # j * (2 + j) * 3 = -3 + 6j
    assert (x_re[0, 1], x_im[0, 1]) == (-3, 6)
    # 32767 * 6 * 65535 >> 16 saturates
    assert x_re[2, 2] == 32767 and sat[2, 2]
    assert x_re[3, 2] == -32768 and sat[3, 2]
    assert not sat[0, 0]


def test_layers_above_count_are_zero():
    rng = np.random.default_rng(7)
    rows = _random_rows(rng, 16, [10] * 16)
    side = structs.ul_side_row_t.unpack(rows[16])
    side["grp"]["layers"] = 5
    rows[16] = structs.ul_side_row_t.pack(side)
    y_re = rng.integers(-32768, 32768, (3, 64))
    y_im = rng.integers(-32768, 32768, (3, 64))
    x_re, x_im, sat = detect.detect(y_re, y_im, rows)
    assert np.any(x_re[:, :5])
    assert not np.any(x_re[:, 5:]) and not np.any(x_im[:, 5:]) and not np.any(sat[:, 5:])


def test_output_beat_and_user():
    from olm_model import chain, channels
    group = channels.make_group("rayleigh", 3, 4)
    result = chain.weights_for_group(group.h_re, group.h_im, 3, group.nvar, group=2)
    _, y_re, y_im, _ = channels.received(group, 1)
    x_re, x_im, sat = detect.detect(y_re, y_im, result["rows"])
    beat = detect.layer_beat(x_re[0], x_im[0])
    assert formats.unpack_cplx16(beat, 16) == (list(x_re[0]), list(x_im[0]))
    ver = {"valid": 1, "slot": 7, "idx": 1}
    user = structs.ul_layer_user_t.unpack(
        detect.layer_user(result["rows"], 7, 3, 40, ver, saturated=bool(sat[0].any())))
    weights = result["weights"]
    assert user["ver"] == ver and user["subc"] == 40 and user["symbol"] == 3 and user["slot"] == 7
    assert user["flags"] & 1 == 0
    assert [user["side"][k]["gain"] for k in range(3)] == weights.gain[:3]
    assert all(user["side"][k] == {"gain": 0, "nvar": 0} for k in range(3, 16))
    # the tuser layout of the interface: side[k].gain at bits 58+32k+31 : 58+32k+16
    word = detect.layer_user(result["rows"], 7, 3, 40, ver)
    assert (word >> (58 + 32 * 1 + 16)) & 0xFFFF == weights.gain[1]
    assert (word >> 57) & 1 == 1 and (word >> 40) & 1 == 1
