import argparse
import multiprocessing
import os
import sys
from concurrent.futures import ProcessPoolExecutor
from dataclasses import dataclass, replace

import numpy as np

from . import chain, channels, detect, kbest, structs
from . import kbest_eval
from . import kbest_float as kf

TARGET_DB = -30.0
TARGET_FRACTION = 0.99
SUBCARRIERS = 48
GROUPS_PER_CLASS = 320
ML_GROUPS = 200
ML_SUBCARRIERS = 32
LLR_UNIT = 2.0 ** -6
MODULATIONS = tuple(kf.MODULATION_BITS)
MOD_CODES = {name: code for code, name in enumerate(MODULATIONS)}
KINDS = kbest_eval.KINDS

# the float64 search with the specified boxes, order, bias limit and clip
SPECIFIED = replace(kf.PLAN, b_max=((1 << structs.KBEST_REC_W) - 1) / 2.0 ** structs.KBEST_BIAS_FRAC,
                    clip=kbest.LLR_CLIP_RESET * LLR_UNIT)


@dataclass
class GroupResult:
    kind: str
    seed: int
    layers: int
    modulation: str
    snr_db: float
    error_db: float
    bits: int
    model_errors: int
    float_errors: int
    mmse_errors: int
    ml_errors: int
    saturated: int

    @property
    def passed(self):
        return self.error_db <= TARGET_DB


def received(group, count, modulations, stream=0):
    """Sent bits and 16-bit antenna samples y = H x + n for count subcarriers."""
    bits, _, y = kf.transmit(group, count, modulations, stream)
    y_re, _ = channels._quantize(y.real)
    y_im, _ = channels._quantize(y.imag)
    return bits, y_re, y_im


def model_llrs(group, y_re, y_im, modulations, llr_clip=kbest.LLR_CLIP_RESET):
    """LLR words (n, L, 8) of the bit-exact chain, and the number of saturated estimates."""
    result = chain.weights_for_group(group.h_re, group.h_im, group.layers, group.nvar,
                                     det=structs.DET_KBEST)
    if not result["kbest"]:
        raise ValueError(f"group {group.seed} with {group.layers} layers is no K-best job")
    est_re, est_im, sat = detect.detect(y_re, y_im, result["rows"])
    record = kbest.Record.unpack(result["record"])
    mods = [MOD_CODES[m] for m in modulations] + [0] * (kbest.LAYERS - group.layers)
    llr = kbest.detect(est_re[:, :kbest.LAYERS], est_im[:, :kbest.LAYERS], record, mods,
                       group.layers, llr_clip)
    return np.asarray(llr)[:, :group.layers], int(np.count_nonzero(sat[:, :group.layers]))


def run_group(group, modulations, subcarriers=SUBCARRIERS, with_ml=False,
              llr_clip=kbest.LLR_CLIP_RESET):
    """LLR error of the bit-exact chain against the float64 search, and the bit errors."""
    bits, y_re, y_im = received(group, subcarriers, modulations)
    y = y_re + 1j * y_im
    mask = kf.bit_mask(modulations, subcarriers)
    words, saturated = model_llrs(group, y_re, y_im, modulations, llr_clip)
    model = words * LLR_UNIT
    config = replace(SPECIFIED, clip=llr_clip * LLR_UNIT)
    expected = kf.kbest_detect(group.h_int, group.nvar_value, y, modulations, config)
    error = np.sum((model - expected)[mask] ** 2)
    power = np.sum(expected[mask] ** 2)
    with np.errstate(divide="ignore"):
        error_db = float(10.0 * np.log10(error / power))
    ml_errors = 0
    if with_ml:
        ml = kf.ml_llr(group.h_int, group.nvar_value, y, modulations)
        ml_errors = int(np.sum((kf.hard_bits(ml) != bits) & mask))
    mmse = kf.mmse_bits(group.h_int, group.nvar_value, y, modulations)
    return GroupResult(
        kind=group.kind, seed=group.seed, layers=group.layers, modulation=modulations[0],
        snr_db=group.snr_db, error_db=error_db, bits=int(np.sum(mask)),
        model_errors=int(np.sum((kf.hard_bits(model) != bits) & mask)),
        float_errors=int(np.sum((kf.hard_bits(expected) != bits) & mask)),
        mmse_errors=int(np.sum((mmse != bits) & mask)), ml_errors=ml_errors,
        saturated=saturated)


def group_plan(index):
    """Layer count and modulation of group index: 1 to 4 layers in turn, then each order."""
    layers = 1 + index % kbest.LAYERS
    return layers, MODULATIONS[(index // kbest.LAYERS) % len(MODULATIONS)]


def measure(kind, start, stop, seed=0, llr_clip=kbest.LLR_CLIP_RESET):
    results = []
    for index in range(start, stop):
        layers, modulation = group_plan(index)
        group = channels.make_group(kind, layers, seed * 100003 + index)
        results.append(run_group(group, [modulation] * layers, llr_clip=llr_clip))
    return results


def _measure_chunk(arguments):
    return measure(*arguments)


def ml_point(arguments):
    """The bit-exact chain and ML on the 16-bit data at the SNR where float64 ML reaches 1%."""
    kind, case, groups, sweep_groups, llr_clip = arguments
    layers, modulation = kbest_eval.ML_CASES[case]
    snr_db = kbest_eval.ml_snr(kind, layers, modulation, sweep_groups, 25)
    if snr_db is None:
        return kind, case, None, []
    results = []
    for seed in range(1000, 1000 + groups):
        group = channels.make_group(kind, layers, seed, snr_db=snr_db)
        results.append(run_group(group, [modulation] * layers, ML_SUBCARRIERS, True, llr_clip))
    return kind, case, snr_db, results


def _pool(processes):
    return ProcessPoolExecutor(max_workers=processes,
                               mp_context=multiprocessing.get_context("fork"))


def summary(results):
    errors = np.array([r.error_db for r in results])
    worst = results[int(np.argmax(errors))]
    return {
        "groups": len(results),
        "pass_fraction": float(np.mean(errors <= TARGET_DB)),
        "median_db": float(np.median(errors)),
        "p99_db": float(np.percentile(errors, 99)),
        "worst_db": float(np.max(errors)),
        "worst": worst,
        "bits": sum(r.bits for r in results),
        "model_errors": sum(r.model_errors for r in results),
        "float_errors": sum(r.float_errors for r in results),
        "mmse_errors": sum(r.mmse_errors for r in results),
        "ml_errors": sum(r.ml_errors for r in results),
        "saturated": sum(r.saturated > 0 for r in results),
    }


def main(argv=None):
    parser = argparse.ArgumentParser(description="accuracy and BER of the bit-exact K-best chain")
    parser.add_argument("--groups", type=int, default=GROUPS_PER_CLASS)
    parser.add_argument("--ml-groups", type=int, default=ML_GROUPS)
    parser.add_argument("--sweep-groups", type=int, default=30)
    parser.add_argument("--seed", type=int, default=0)
    parser.add_argument("--kinds", nargs="*", default=list(KINDS))
    parser.add_argument("--llr-clip", type=lambda text: int(text, 0),
                        default=kbest.LLR_CLIP_RESET, help="LLR_CLIP register value")
    parser.add_argument("--processes", type=int, default=min(4, len(os.sched_getaffinity(0))))
    parser.add_argument("--check", action="store_true",
                        help="exit with 1 when a class misses a target")
    args = parser.parse_args(argv)
    failed = []

    # LLRs against the float64 search, and BER against MMSE
    print(f"LLRs against the float64 search ({args.groups} groups x {SUBCARRIERS} subcarriers, "
          f"SNR 0 to 30 dB, 1 to {kbest.LAYERS} layers, each modulation, "
          f"LLR_CLIP 0x{args.llr_clip:04X})")
    print(f"{'class':17} {'pass':>7} {'median':>7} {'p99':>7} {'worst':>7} {'worst group':>26} "
          f"{'sat':>4} {'mmse ber':>9} {'model':>6} {'float':>6}")
    step = max(1, -(-args.groups // (4 * args.processes)))
    for kind in args.kinds:
        chunks = [(kind, start, min(start + step, args.groups), args.seed, args.llr_clip)
                  for start in range(0, args.groups, step)]
        with _pool(args.processes) as pool:
            results = [r for part in pool.map(_measure_chunk, chunks) for r in part]
        stats = summary(results)
        worst = stats["worst"]
        mmse = stats["mmse_errors"]
        label = f"{worst.seed} {worst.layers}x {worst.modulation} {worst.snr_db:.1f} dB"
        print(f"{kind:17} {100 * stats['pass_fraction']:6.2f}% {stats['median_db']:7.1f} "
              f"{stats['p99_db']:7.1f} {stats['worst_db']:7.1f} {label:>26} "
              f"{stats['saturated']:4d} {mmse / stats['bits']:9.2e} "
              f"{stats['model_errors'] / max(mmse, 1):6.2f} "
              f"{stats['float_errors'] / max(mmse, 1):6.2f}", flush=True)
        if stats["pass_fraction"] < TARGET_FRACTION:
            failed.append(f"{kind} LLRs")
        if stats["model_errors"] > mmse:
            failed.append(f"{kind} against MMSE")

    # BER against exhaustive ML
    print()
    print(f"BER / ML BER at the SNR where float64 ML reaches {100 * kbest_eval.ML_BER:g}% "
          f"({args.ml_groups} groups x {ML_SUBCARRIERS} subcarriers)")
    print(f"{'case':9} {'class':17} {'snr':>6} {'ml ber':>8} {'model':>6} {'float':>6} "
          f"{'mmse':>6} {'llr pass':>8}")
    tasks = [(kind, case, args.ml_groups, args.sweep_groups, args.llr_clip)
             for case in kbest_eval.ML_CASES for kind in args.kinds]
    with _pool(args.processes) as pool:
        for kind, case, snr_db, results in pool.map(ml_point, tasks):
            if snr_db is None:
                print(f"{case:9} {kind:17} ML does not reach {100 * kbest_eval.ML_BER:g}%")
                failed.append(f"{case} {kind} without an ML point")
                continue
            stats = summary(results)
            ml = max(stats["ml_errors"], 1)
            ratio = stats["model_errors"] / ml
            print(f"{case:9} {kind:17} {snr_db:6.1f} {stats['ml_errors'] / stats['bits']:8.5f} "
                  f"{ratio:6.2f} {stats['float_errors'] / ml:6.2f} "
                  f"{stats['mmse_errors'] / ml:6.2f} {100 * stats['pass_fraction']:7.1f}%",
                  flush=True)
            if ratio > kbest_eval.ML_RATIO_LIMIT:
                failed.append(f"{case} {kind} against ML")
    if failed:
        print("target missed: " + ", ".join(failed))
    return 1 if args.check and failed else 0


if __name__ == "__main__":
    sys.exit(main())
