import numpy as np
import pytest

from olm_model import accuracy, channels, dl, formats, gram, inv, reference, structs


def _group(kind, layers, seed):
    group = channels.make_group(kind, layers, seed)
    return group, dl.dl_weights_for_group(group.h_re, group.h_im, layers, group.nvar,
                                          accuracy.DL_POWER_RESET)


@pytest.mark.parametrize("kind,layers,seed", [("rayleigh", 16, 3), ("los_spread", 9, 4),
                                              ("rayleigh_spread", 1, 5)])
def test_precoder_against_float(kind, layers, seed):
    group, result = _group(kind, layers, seed)
    weights = result["weights"]
    p = (weights.p_re + 1j * weights.p_im)[:layers].T * 2.0 ** weights.exponent
    expected, _ = reference.rzf(group.h_int.T, group.nvar_value)
    assert reference.error_db(p, expected) < -50
    assert not np.any(weights.p_re[layers:]) and not np.any(weights.p_im[layers:])
    assert np.max(np.abs(np.concatenate([weights.p_re, weights.p_im]))) < 2 ** 15


def test_power_scale_meets_dl_power():
    for seed in range(6):
        group, result = _group("rayleigh_spread", 4 + seed, 20 + seed)
        weights = result["weights"]
        for code in (accuracy.DL_POWER_RESET, formats.ufloat16_encode(2 ** 20),
                     formats.ufloat16_encode(3 * 2 ** 27)):
            scale, shift = dl.power_scale(weights.pmax, code)
            power = weights.pmax * 2 ** 20 * (scale / 2.0 ** shift) ** 2
            assert abs(power / formats.ufloat16_decode(code) - 1) < 2 ** -12, (seed, code)
    assert dl.power_scale(0, accuracy.DL_POWER_RESET) == (0, 0)
    assert dl.power_scale(1000, 0) == (0, 0)


def test_precode_against_integer_formula():
    group, result = _group("los", 7, 8)
    rows = result["rows"]
    s_re, s_im = accuracy.layer_symbols(group, 5, "16qam")
    x_re, x_im, sat = dl.precode(s_re, s_im, rows)
    p_re, p_im, side = dl.unpack_rows(rows)
    scale, shift = side["grp"]["scale"], side["grp"]["shift"]
    for n in range(5):
        for a in range(64):
            acc_re = sum(int(p_re[k, a]) * int(s_re[n, k]) - int(p_im[k, a]) * int(s_im[n, k])
                         for k in range(16))
            acc_im = sum(int(p_re[k, a]) * int(s_im[n, k]) + int(p_im[k, a]) * int(s_re[n, k])
                         for k in range(16))
            for acc, x in ((acc_re, x_re[n, a]), (acc_im, x_im[n, a])):
                value = (acc * scale + (1 << (shift - 1) if shift else 0)) >> shift
                assert x == max(-32768, min(32767, value))
    assert not np.any(sat)


def test_sideband_and_rows():
    group, result = _group("rayleigh", 5, 9)
    rows = result["rows"]
    assert len(rows) == 17
    side = structs.dl_side_row_t.unpack(rows[16])
    grp = result["weights"].side["grp"]
    assert side["grp"]["layers"] == 5 and side["grp"]["scale"] == grp["scale"]
    assert rows[16] >> 51 == 0
    assert rows[16] & 0xFFFF == grp["scale"] and (rows[16] >> 16) & 0x3F == grp["shift"]
    assert (rows[16] >> 45) & 0x1F == 5


def test_zero_layers():
    h = np.zeros((64, 16), dtype=np.int64)
    result = dl.dl_weights_for_group(h, h, 0, formats.ufloat16_encode(100), 0x8400, group=3)
    assert all(row == 0 for row in result["rows"][:16])
    grp = structs.dl_side_row_t.unpack(result["rows"][16])["grp"]
    assert grp["scale"] == 0 and grp["shift"] == 0 and grp["group"] == 3 and grp["layers"] == 0


def test_conjugate_keeps_range():
    m_re, m_im = dl.conjugate_rows([[5, -7]], [[-(2 ** 23), 2 ** 23 - 1]])
    assert m_im.tolist() == [[2 ** 23 - 1, -(2 ** 23 - 1)]] and m_re.tolist() == [[5, -7]]


def test_dl_gram_is_conjugate_of_ul():
    group = channels.make_group("rayleigh", 6, 11)
    ul = gram.gram(group.h_re, group.h_im, 6, group.nvar)
    down = gram.gram(group.h_re, group.h_im, 6, group.nvar, direction="dl")
    assert np.array_equal(ul[0], down[0]) and ul[2] == down[2]
    assert np.array_equal(ul[1][:6, :6], -down[1][:6, :6])


@pytest.mark.parametrize("kind", channels.TARGET_KINDS)
def test_dl_accuracy_target(kind):
    results = accuracy.measure_parallel(kind, accuracy.DL_GROUPS_CI, direction="dl")
    assert len(results) == accuracy.DL_GROUPS_CI
    assert all(np.isfinite(r.error_db) for r in results)
    stats = accuracy.summary(results)
    misses = [(r.seed, r.layers, round(r.error_db, 1)) for r in results if not r.passed]
    print(f"{kind}: {100 * stats['pass_fraction']:.1f}% of {stats['groups']} groups within "
          f"-40 dB, worst {stats['worst_db']:.1f} dB {misses}")
    assert stats["pass_fraction"] >= accuracy.TARGET_FRACTION, misses


@pytest.mark.parametrize("kind", channels.COLOCATED_KINDS)
def test_dl_accuracy_colocated(kind):
    results = accuracy.measure_parallel(kind, accuracy.DL_GROUPS_CI, direction="dl")
    stats = accuracy.summary(results)
    print(f"{kind}: {100 * stats['pass_fraction']:.1f}% of {stats['groups']} groups within "
          f"-40 dB, worst {stats['worst_db']:.1f} dB")
    assert all(np.isfinite(r.error_db) for r in results)
    assert stats["saturated_groups"] == 0
