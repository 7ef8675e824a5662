from dataclasses import replace

import numpy as np
import pytest

from olm_model import channels
from olm_model import kbest_float as kf

EXACT = replace(kf.DEFAULT, clip=1e9, children="all")

# the channel classes follow the configuration's array, so the SNRs keep the 64-antenna gain
SNR_OFFSET_DB = 10.0 * np.log10(64 / channels.NUM_ANT)


# typed from the modulation formulas, (b0, b1, ...) -> grid point
STANDARD_POINTS = {
    "qpsk": [((0, 0), 1 + 1j), ((1, 0), -1 + 1j), ((0, 1), 1 - 1j), ((1, 1), -1 - 1j)],
    "16qam": [((0, 0, 0, 0), 1 + 1j), ((0, 0, 1, 0), 3 + 1j), ((1, 1, 1, 1), -3 - 3j)],
    "64qam": [((0, 0, 0, 0, 0, 0), 3 + 3j), ((0, 0, 1, 1, 1, 1), 7 + 7j),
              ((1, 0, 0, 0, 1, 0), -1 + 3j)],
    "256qam": [((0,) * 8, 5 + 5j), ((0, 0, 1, 1, 1, 1, 1, 1), 15 + 15j),
               ((1, 1, 1, 1, 0, 0, 1, 1), -9 - 9j)],
}


@pytest.mark.parametrize("modulation", list(kf.MODULATION_BITS))
def test_constellation(modulation):
    const = kf.CONSTELLATIONS[modulation]
    re, im = const.points()
    points = (re + 1j * im) / const.norm
    assert np.isclose(np.mean(np.abs(points) ** 2), 1.0)
    for bits, point in STANDARD_POINTS[modulation]:
        assert np.isclose(const.map(np.array(bits)) * const.norm, point)

    # neighbours differ in one bit
    labels = const.bits_of(re, im)
    for a in range(const.size):
        near = (np.abs(re - re[a]) + np.abs(im - im[a])) == 2
        assert np.all(np.sum(labels[near] != labels[a], axis=-1) == 1)

    bits = np.random.default_rng(1).integers(0, 2, (64, const.bits))
    assert np.array_equal(const.bits_of(*const.slice(const.map(bits))), bits)


def test_box_enumeration():
    const = kf.CONSTELLATIONS["64qam"]
    assert const.box(np.array(2.2), 2).tolist() == [1, 3]
    assert const.box(np.array(7.0), 2).tolist() == [5, 7]
    assert const.box(np.array(-9.0), 2).tolist() == [-7, -5]
    assert const.box(np.array(2.2), 4).tolist() == [-1, 1, 3, 5]
    assert const.box(np.array(6.5), 4).tolist() == [1, 3, 5, 7]
    assert const.box(np.array(2.2), 3).tolist() == [1, 3, 5]
    assert kf.CONSTELLATIONS["qpsk"].box(np.array(0.3), 4).tolist() == [-1, 1]
    assert kf.CONSTELLATIONS["16qam"].box(np.array(-0.3), 4).tolist() == [-3, -1, 1, 3]


def test_bias_factor_saturates():
    assert kf.bias_factor(2.0, 8.0) == 2.0
    assert kf.bias_factor(8.0 / 7.0, 8.0) == pytest.approx(8.0)
    assert kf.bias_factor(1.05, 8.0) == 8.0
    assert kf.bias_factor(1.0, 8.0) == 8.0
    assert np.isinf(kf.bias_factor(1.0, None))


def test_ties_go_to_the_lower_candidate():
    metric = np.array([[3.0, 1.0, 2.0, 1.0, 2.0, 1.0]])
    assert kf._select(metric, 4).tolist() == [[1, 3, 5, 2]]


def _group(kind, layers, seed, snr_db):
    return channels.make_group(kind, layers, seed, snr_db=snr_db + SNR_OFFSET_DB)


CASES = [
    (["qpsk"] * 4, replace(EXACT, survivors=256)),
    (["16qam"] * 2, replace(EXACT, survivors=256)),
    (["qpsk", "16qam", "64qam"], replace(EXACT, survivors=4096)),
]


@pytest.mark.parametrize("order", ["index", "pair"])
@pytest.mark.parametrize("kind", ["rayleigh", "colocated_spread", "rank_deficient"])
@pytest.mark.parametrize("modulations, config", CASES)
def test_full_search_equals_ml(modulations, config, kind, order):
    modulations = modulations[:channels.NUM_LAYER]
    group = _group(kind, len(modulations), 5, 8.0)
    _, _, y = kf.transmit(group, 24, modulations)
    ml = kf.ml_llr(group.h, group.noise_var, y, modulations)
    llr = kf.kbest_detect(group.h, group.noise_var, y, modulations, replace(config, order=order))
    scale = np.max(np.abs(ml))
    assert scale > 1.0
    np.testing.assert_allclose(llr, ml, atol=1e-9 * scale)


@pytest.mark.parametrize("modulation, snr_db",
                         [("qpsk", -14.0), ("16qam", -8.0), ("64qam", -2.0), ("256qam", 4.0)])
def test_one_layer_matches_ml_and_mmse(modulation, snr_db):
    group = _group("rayleigh", 1, 7, snr_db)
    bits, _, y = kf.transmit(group, 256, [modulation])
    llr = kf.kbest_detect(group.h, group.noise_var, y, [modulation])
    ml = kf.ml_llr(group.h, group.noise_var, y, [modulation], clip=kf.LLR_CLIP)
    mask = kf.bit_mask([modulation], len(y))
    hard = kf.hard_bits(llr)
    assert np.array_equal(hard[mask], kf.hard_bits(ml)[mask])
    assert np.array_equal(hard[mask], kf.mmse_bits(group.h, group.noise_var, y, [modulation])[mask])
    assert 0 < np.sum(hard[mask] != bits[mask]) < np.sum(mask) // 4
    assert np.all(np.abs(llr) <= kf.LLR_CLIP)


def test_llr_clip_when_one_side_has_no_survivor():
    group = _group("rayleigh", 1, 3, 20.0)
    _, _, y = kf.transmit(group, 16, ["256qam"])
    llr = kf.kbest_detect(group.h, group.noise_var, y, ["256qam"])
    assert np.all(np.abs(llr) <= kf.LLR_CLIP)
    assert np.all(llr[:, 0, :8] != 0)

    # a bit whose survivors all agree gets the clip with their sign
    bits = np.stack([kf.CONSTELLATIONS["256qam"].bits_of(*kf.CONSTELLATIONS["256qam"].slice(
        kf.mmse_estimate(group.h, group.noise_var, y)[1][:, 0]))], axis=1)
    clipped = np.abs(llr[:, :, :8]) == kf.LLR_CLIP
    assert np.count_nonzero(clipped) >= len(y)
    assert np.array_equal(kf.hard_bits(llr[:, :, :8])[clipped], bits[clipped])


def _orthogonal_pair(weak_gain):
    """Two orthogonal columns, layer 0 with d_0 / nvar = weak_gain and layer 1 strong."""
    nvar = 1.0
    h = np.zeros((8, 2), dtype=np.complex128)
    h[0, 0] = np.sqrt((weak_gain - 1.0) * nvar)
    h[1, 1] = 10.0
    return h, nvar


@pytest.mark.parametrize("order", ["index", "pair"])
def test_weak_outer_point_is_found(order):
    h, nvar = _orthogonal_pair(2.0)
    const = kf.CONSTELLATIONS["64qam"]
    sent = np.array([[7 + 7j, -5 + 3j]]) / const.norm
    y = sent @ h.T
    modulations = ["64qam", "64qam"]
    bits = np.stack([const.bits_of(*const.slice(sent[:, k])) for k in range(2)], axis=1)

    a, shat, _ = kf.mmse_estimate(h, nvar, y)
    assert np.isclose(shat[0, 0] * const.norm, 3.5 + 3.5j)
    llr = kf.kbest_detect(h, nvar, y, modulations, replace(kf.DEFAULT, order=order))
    ml = kf.ml_llr(h, nvar, y, modulations)
    assert np.array_equal(kf.hard_bits(llr)[:, :, :6], bits)
    assert np.array_equal(kf.hard_bits(ml)[:, :, :6], bits)

    # enumerating around z instead of c misses the sent point
    around_z = kf.kbest_detect(h, nvar, y, modulations, replace(kf.DEFAULT, order=order,
                                                                 centre="z"))
    assert not np.array_equal(kf.hard_bits(around_z)[:, 0, :6], bits[:, 0])


def test_pair_order():
    a = np.diag([5.0, 3.0, 4.0, 2.0]).astype(np.complex128)
    a[0, 3], a[3, 0] = 1.9, 1.9
    a[1, 2], a[2, 1] = 0.1j, -0.1j
    assert kf.layer_order(a, "pair").tolist() == [1, 2, 3, 0]
    assert kf.layer_order(a, "diag").tolist() == [3, 1, 2, 0]
    assert kf.layer_order(np.eye(4), "pair").tolist() == [2, 3, 0, 1]
    assert kf.layer_order(np.diag([2.0, 1.0]), "pair").tolist() == [1, 0]


def test_qpsk_root_gives_box_children():
    group = _group("rayleigh", 2, 11, 0.0)
    modulations = ["16qam", "qpsk"]
    _, _, y = kf.transmit(group, 8, modulations)
    a, shat, _ = kf.mmse_estimate(group.h, group.noise_var, y)
    lower, d = kf.ldl(a)
    config = replace(kf.DEFAULT, survivors=64)
    metric, path_re, path_im, _ = kf.kbest_search(shat, lower, d, group.noise_var, modulations,
                                                  config)

    # 4 root points with 4 children each
    assert metric.shape == (8, 16)
    assert np.all(np.diff(metric, axis=-1) >= 0)
    for sc in range(8):
        roots = path_re[sc, :, 1] + 1j * path_im[sc, :, 1]
        assert sorted(np.unique(roots, return_counts=True)[1]) == [4, 4, 4, 4]
