import argparse
import multiprocessing
import os
import sys
from concurrent.futures import ProcessPoolExecutor
from dataclasses import dataclass

import numpy as np

from . import channels, chain, detect, dl, formats, gram, inv, reference, structs

OUT_UNIT = 2.0 ** structs.OUT_FRAC_W
TARGET_DB = -40.0
TARGET_FRACTION = 0.99
SUBCARRIERS = 48
GROUPS_PER_CLASS = 320
MODULATIONS = ("qpsk", "16qam")
DL_POWER_RESET = 0x8400
DL_GROUPS_CI = 160


@dataclass
class GroupResult:
    kind: str
    seed: int
    layers: int
    snr_db: float
    error_db: float
    worst_layer: int
    layer_error_db: np.ndarray
    aggregate_db: float
    clipped_error_db: float
    saturated: int
    reference_saturated: int
    pivot_mask: int

    @property
    def passed(self):
        return self.error_db <= TARGET_DB


def run_group(group, subcarriers=SUBCARRIERS, modulation="qpsk", **options):
    """Error of one group's detected layers against the float64 unbiased MMSE estimate."""
    result = chain.weights_for_group(group.h_re, group.h_im, group.layers, group.nvar, **options)
    _, y_re, y_im, _ = channels.received(group, subcarriers, modulation=modulation)
    x_re, x_im, sat = detect.detect(y_re, y_im, result["rows"])
    layers = group.layers
    model = (x_re[:, :layers] + 1j * x_im[:, :layers]) / OUT_UNIT
    expected = reference.detect(group.h_int, group.nvar_value, y_re + 1j * y_im)
    layer_error = reference.error_db(model, expected, axis=0)
    low, high = -32768 / OUT_UNIT, 32767 / OUT_UNIT
    clipped = np.clip(expected.real, low, high) + 1j * np.clip(expected.imag, low, high)
    ref_sat = int(np.count_nonzero(clipped != expected))
    return GroupResult(
        kind=group.kind, seed=group.seed, layers=layers, snr_db=group.snr_db,
        error_db=float(np.max(layer_error)), worst_layer=int(np.argmax(layer_error)),
        layer_error_db=layer_error, aggregate_db=float(reference.error_db(model, expected)),
        clipped_error_db=float(np.max(reference.error_db(model, clipped, axis=0))),
        saturated=int(np.count_nonzero(sat[:, :layers])), reference_saturated=ref_sat,
        pivot_mask=int(result["pivot_mask"]))


@dataclass
class DlGroupResult:
    kind: str
    seed: int
    layers: int
    snr_db: float
    error_db: float
    worst_antenna: int
    saturated: int
    clipped_weights: int
    pivot_mask: int

    @property
    def passed(self):
        return self.error_db <= TARGET_DB


def layer_symbols(group, count, modulation="qpsk"):
    """count x 16 integer layer symbols, unit power at 2^10, zero above the layer count."""
    rng = channels.generator(group.kind, group.seed, stream=101)
    x = channels.symbols(rng, count, group.layers, modulation) * OUT_UNIT
    s_re = np.zeros((count, structs.NUM_LAYER), dtype=np.int64)
    s_im = np.zeros((count, structs.NUM_LAYER), dtype=np.int64)
    s_re[:, :group.layers] = np.floor(x.real + 0.5)
    s_im[:, :group.layers] = np.floor(x.imag + 0.5)
    return s_re, s_im


def run_dl_group(group, subcarriers=SUBCARRIERS, modulation="qpsk", dl_power=DL_POWER_RESET,
                 **options):
    """Error of one group's precoded antennas against the float64 RZF precoder.

    The channel columns are the rows of the downlink channel, alpha is the group's
    noise variance code and the reference is scaled to DL_POWER at its strongest antenna.
    """
    result = dl.dl_weights_for_group(group.h_re, group.h_im, group.layers, group.nvar,
                                     dl_power, **options)
    s_re, s_im = layer_symbols(group, subcarriers, modulation)
    x_re, x_im, sat = dl.precode(s_re, s_im, result["rows"])
    layers = group.layers
    power = formats.ufloat16_decode(dl_power) / OUT_UNIT ** 2
    expected = reference.precode(group.h_int.T, group.nvar_value, power,
                                 (s_re + 1j * s_im)[:, :layers])
    antenna_error = reference.error_db(x_re + 1j * x_im, expected, axis=0)
    return DlGroupResult(kind=group.kind, seed=group.seed, layers=layers, snr_db=group.snr_db,
                         error_db=float(np.max(antenna_error)),
                         worst_antenna=int(np.argmax(antenna_error)),
                         saturated=int(np.count_nonzero(sat)),
                         clipped_weights=result["weights"].clipped,
                         pivot_mask=int(result["pivot_mask"]))


def _float_error(a_inv, group, y, expected):
    w = a_inv @ group.h_int.conj().T
    mu = 1.0 - group.nvar_value * np.real(np.diag(a_inv))
    return float(np.max(reference.error_db((y @ w.T) / mu, expected, axis=0)))


def stage_errors(group, subcarriers=SUBCARRIERS, modulation="qpsk"):
    """Group error with float64 arithmetic after each bit-accurate stage.

    gram: float64 inverse of the 24-bit Gram matrix; inverse: the model's A^-1;
    both with float64 weights and unbiasing. full: the detected outputs.
    """
    _, y_re, y_im, _ = channels.received(group, subcarriers, modulation=modulation)
    y = y_re + 1j * y_im
    expected = reference.detect(group.h_int, group.nvar_value, y)
    layers = group.layers
    result = chain.weights_for_group(group.h_re, group.h_im, layers, group.nvar)
    a = gram.to_float(result["a_re"], result["a_im"], result["bexp"])[:layers, :layers]
    a_inv = inv.to_float(result["b_re"], result["b_im"], result["rexp"])[:layers, :layers]
    a_inv = a_inv * 2.0 ** (-result["bexp"] - (structs.MANT_W - 1))
    x_re, x_im, _ = detect.detect(y_re, y_im, result["rows"])
    model = (x_re[:, :layers] + 1j * x_im[:, :layers]) / OUT_UNIT
    return {
        "condition": float(np.linalg.cond(a)),
        "gram": _float_error(reference.hermitian_inverse(a), group, y, expected),
        "inverse": _float_error(a_inv, group, y, expected),
        "full": float(np.max(reference.error_db(model, expected, axis=0))),
    }


def measure(kind, count, seed=0, start=0, stop=None, direction="ul", **options):
    """Groups start to stop of a seeded set of count groups, QPSK and 16QAM in turn."""
    groups = channels.make_set(kind, count, seed)
    stop = count if stop is None else stop
    run = run_group if direction == "ul" else run_dl_group
    return [run(groups[index], modulation=MODULATIONS[(index // 16) % 2], **options)
            for index in range(start, stop)]


def _chunk(arguments):
    kind, count, seed, start, stop, direction = arguments
    return measure(kind, count, seed, start, stop, direction)


def measure_parallel(kind, count, seed=0, processes=None, direction="ul"):
    """measure() spread over worker processes, results in group order."""
    processes = processes or os.cpu_count() or 1
    step = max(1, -(-count // (4 * processes)))
    chunks = [(kind, count, seed, start, min(start + step, count), direction)
              for start in range(0, count, step)]
    context = multiprocessing.get_context("fork")
    with ProcessPoolExecutor(max_workers=processes, mp_context=context) as pool:
        return [result for part in pool.map(_chunk, chunks) for result in part]


def summary(results):
    errors = np.array([r.error_db for r in results])
    worst = results[int(np.argmax(errors))]
    return {
        "worst_group": (worst.seed, worst.layers, worst.snr_db),
        "groups": len(results),
        "pass_fraction": float(np.mean(errors <= TARGET_DB)),
        "median_db": float(np.median(errors)),
        "p99_db": float(np.percentile(errors, 99)),
        "worst_db": float(np.max(errors)),
        "saturated_groups": int(sum(r.saturated > 0 for r in results)),
        "pivot_groups": int(sum(r.pivot_mask != 0 for r in results)),
        "clipped_groups": int(sum(getattr(r, "clipped_weights", 0) > 0 for r in results)),
    }


def main(argv=None):
    parser = argparse.ArgumentParser(description="accuracy of the bit-accurate model")
    parser.add_argument("--groups", type=int, default=GROUPS_PER_CLASS)
    parser.add_argument("--seed", type=int, default=0)
    parser.add_argument("--kinds", nargs="*", default=list(channels.KINDS))
    parser.add_argument("--direction", choices=("ul", "dl"), default="ul")
    parser.add_argument("--check", action="store_true",
                        help="exit with 1 when a class misses its target")
    parser.add_argument("--stages", nargs="*", metavar="CLASS:INDEX",
                        help="error after each stage for single groups of the seeded set")
    args = parser.parse_args(argv)
    if args.stages:
        print(f"{'group':20} {'layers':>6} {'cond':>8} {'gram':>7} {'inverse':>8} {'full':>7}")
        for item in args.stages:
            kind, index = item.split(":")
            index = int(index)
            group = channels.make_set(kind, index + 1, args.seed)[index]
            errors = stage_errors(group, modulation=MODULATIONS[(index // 16) % 2])
            print(f"{item:20} {group.layers:6d} {errors['condition']:8.1e} {errors['gram']:7.1f} "
                  f"{errors['inverse']:8.1f} {errors['full']:7.1f}")
        return 0
    clip_head = f" {'clip':>4}" if args.direction == "dl" else ""
    print(f"{'class':16} {'groups':>6} {'pass':>7} {'median':>8} {'p99':>8} {'worst':>8} "
          f"{'seed':>6} {'layers':>6} {'snr':>5} {'sat':>4} {'pivot':>5}{clip_head}")
    failed = []
    for kind in args.kinds:
        stats = summary(measure_parallel(kind, args.groups, args.seed, direction=args.direction))
        seed, layers, snr_db = stats["worst_group"]
        print(f"{kind:16} {stats['groups']:6d} {100 * stats['pass_fraction']:6.1f}% "
              f"{stats['median_db']:8.1f} {stats['p99_db']:8.1f} {stats['worst_db']:8.1f} "
              f"{seed:6d} {layers:6d} {snr_db:5.1f} {stats['saturated_groups']:4d} "
              f"{stats['pivot_groups']:5d}"
              + (f" {stats['clipped_groups']:4d}" if args.direction == "dl" else ""), flush=True)
        if kind in channels.TARGET_KINDS and stats["pass_fraction"] < TARGET_FRACTION:
            failed.append(kind)
        if kind in channels.COLOCATED_KINDS and stats["saturated_groups"]:
            failed.append(kind)
        if stats["clipped_groups"] and kind not in failed:
            failed.append(kind)
    if args.check and failed:
        print(f"target missed: {' '.join(failed)}")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
