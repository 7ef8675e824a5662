import argparse
import multiprocessing
import sys
from concurrent.futures import ProcessPoolExecutor
from dataclasses import replace

import numpy as np

from . import channels
from . import kbest_float as kf

ML_BER = 0.01
ML_RATIO_LIMIT = 1.5
ML_CASES = {
    "4x qpsk": (4, "qpsk"),
    "4x 16qam": (4, "16qam"),
    "2x 64qam": (2, "64qam"),
}
MODULATIONS = tuple(kf.MODULATION_BITS)
KINDS = channels.TARGET_KINDS + channels.COLOCATED_KINDS
SWEEP_DB = np.arange(-24.0, 40.0, 4.0)

PLAN = kf.PLAN
CHOSEN = "chosen"
VARIANTS = {
    "plan": PLAN,
    "plan K=4": replace(PLAN, survivors=4),
    "plan K=16": replace(PLAN, survivors=16),
    "plan 3x3/4": replace(PLAN, children="box3", first_children="box3"),
    "plan 3x3/9": replace(PLAN, children="box3all", first_children="box3all"),
    "plan diag": replace(PLAN, order="diag"),
    "plan pair": replace(PLAN, order="pair"),
    CHOSEN: kf.DEFAULT,
    "K=4": replace(kf.DEFAULT, survivors=4),
    "K=16": replace(kf.DEFAULT, survivors=16),
    "root 4x4": replace(kf.DEFAULT, root_width=4),
    "root 8x8": replace(kf.DEFAULT, root_width=8),
    "diag order": replace(kf.DEFAULT, order="diag"),
    "around z": replace(kf.DEFAULT, centre="z"),
    "b<=4": replace(kf.DEFAULT, b_max=4.0),
    "b free": replace(kf.DEFAULT, b_max=None),
}


def group_errors(kind, layers, modulations, seed, snr_db, subcarriers, variants, with_ml):
    """Bit errors of ML, MMSE and each variant on one seeded group, and the bit count.

    With ML, the keys ("llr", name) hold the squared LLR error of each variant against the ML
    LLRs clipped alike, and ("llr", "ml") the squared ML LLRs.
    """
    group = channels.make_group(kind, layers, seed, snr_db=snr_db)
    bits, _, y = kf.transmit(group, subcarriers, modulations)
    mask = kf.bit_mask(modulations, subcarriers)
    errors = {"mmse": int(np.sum((kf.mmse_bits(group.h, group.noise_var, y, modulations) != bits)
                                 & mask))}
    if with_ml:
        ml = kf.ml_llr(group.h, group.noise_var, y, modulations, clip=kf.LLR_CLIP)
        errors["ml"] = int(np.sum((kf.hard_bits(ml) != bits) & mask))
        errors[("llr", "ml")] = float(np.sum(ml[mask] ** 2))
    for name in variants:
        llr = kf.kbest_detect(group.h, group.noise_var, y, modulations, VARIANTS[name])
        errors[name] = int(np.sum((kf.hard_bits(llr) != bits) & mask))
        if with_ml:
            errors[("llr", name)] = float(np.sum((llr - ml)[mask] ** 2))
    return errors, int(np.sum(mask))


def _sum(parts):
    total, bits = {}, 0
    for errors, count in parts:
        bits += count
        for name, value in errors.items():
            total[name] = total.get(name, 0) + value
    return total, bits


def case_errors(kind, layers, modulation, snr_db, seeds, subcarriers, variants=(), with_ml=True):
    return _sum(group_errors(kind, layers, [modulation] * layers, seed, snr_db, subcarriers,
                             variants, with_ml) for seed in seeds)


def ml_snr(kind, layers, modulation, groups, subcarriers):
    """SNR (dB) at which exhaustive ML reaches ML_BER, interpolated in log BER, or None."""
    seeds = range(groups)
    points = []
    for snr_db in SWEEP_DB:
        errors, bits = case_errors(kind, layers, modulation, snr_db, seeds, subcarriers)
        points.append((snr_db, errors["ml"] / bits))
        if errors["ml"] / bits < ML_BER:
            break
    if len(points) < 2 or points[-1][1] >= ML_BER:
        return None if points[0][1] >= ML_BER else float(points[0][0])

    # bisect the last step, then interpolate
    (low, ber_low), (high, ber_high) = points[-2], points[-1]
    for _ in range(3):
        middle = 0.5 * (low + high)
        errors, bits = case_errors(kind, layers, modulation, middle, seeds, subcarriers)
        ber = errors["ml"] / bits
        if ber >= ML_BER:
            low, ber_low = middle, ber
        else:
            high, ber_high = middle, ber
    if ber_high == 0:
        return float(high)
    slope = (np.log(ber_high) - np.log(ber_low)) / (high - low)
    return float(low + (np.log(ML_BER) - np.log(ber_low)) / slope)


def ml_task(arguments):
    kind, case, groups, subcarriers, sweep_groups, sweep_subcarriers = arguments
    layers, modulation = ML_CASES[case]
    snr_db = ml_snr(kind, layers, modulation, sweep_groups, sweep_subcarriers)
    if snr_db is None:
        return kind, case, None, {}, 0
    seeds = range(1000, 1000 + groups)
    errors, bits = case_errors(kind, layers, modulation, snr_db, seeds, subcarriers,
                               tuple(VARIANTS))
    return kind, case, snr_db, errors, bits


def mmse_task(arguments):
    kind, modulation, groups, subcarriers = arguments
    parts = []
    for index in range(groups):
        layers = 1 + index % kf.MAX_LAYERS
        parts.append(group_errors(kind, layers, [modulation] * layers, 2000 + index, None,
                                  subcarriers, tuple(VARIANTS), False))
    errors, bits = _sum(parts)
    return kind, modulation, errors, bits


def _pool(processes):
    return ProcessPoolExecutor(max_workers=processes,
                               mp_context=multiprocessing.get_context("fork"))


def main(argv=None):
    parser = argparse.ArgumentParser(description="float64 K-best against max-log ML and MMSE")
    parser.add_argument("--groups", type=int, default=200,
                        help="groups per class and case at the ML operating point")
    parser.add_argument("--subcarriers", type=int, default=32)
    parser.add_argument("--sweep-groups", type=int, default=30)
    parser.add_argument("--mmse-groups", type=int, default=300,
                        help="groups per class and modulation, SNR 0 to 30 dB, 1 to 4 layers")
    parser.add_argument("--kinds", nargs="*", default=list(KINDS))
    parser.add_argument("--processes", type=int, default=4)
    parser.add_argument("--check", action="store_true",
                        help="exit with 1 when the chosen configuration misses a target")
    args = parser.parse_args(argv)
    names = list(VARIANTS)
    failed = []

    # loss against exhaustive ML at its 1% point
    tasks = [(kind, case, args.groups, args.subcarriers, args.sweep_groups, 25)
             for case in ML_CASES for kind in args.kinds]
    print(f"BER / ML BER at the SNR where ML reaches {100 * ML_BER:g}% "
          f"({args.groups} groups x {args.subcarriers} subcarriers)")
    print(f"{'case':9} {'class':17} {'snr':>6} {'ml':>8} {'mmse':>6} "
          + " ".join(f"{name:>11}" for name in names))
    llr_rows = []
    with _pool(args.processes) as pool:
        for kind, case, snr_db, errors, bits in pool.map(ml_task, tasks):
            if snr_db is None:
                print(f"{case:9} {kind:17} ML does not reach {100 * ML_BER:g}%", flush=True)
                continue
            ml = max(errors["ml"], 1)
            ratios = {name: errors[name] / ml for name in ["mmse"] + names}
            print(f"{case:9} {kind:17} {snr_db:6.1f} {errors['ml'] / bits:8.5f} "
                  f"{ratios['mmse']:6.2f} " + " ".join(f"{ratios[name]:11.2f}" for name in names),
                  flush=True)
            if ratios[CHOSEN] > ML_RATIO_LIMIT:
                failed.append(f"{case} {kind} against ML")
            reference = errors[("llr", "ml")]
            llr_rows.append((case, kind, [10.0 * np.log10(errors[("llr", name)] / reference)
                                          for name in names]))

    # soft output, not a target
    print()
    print(f"LLR error against ML LLRs clipped at {kf.LLR_CLIP:g}, dB, at the same points")
    print(f"{'case':9} {'class':17} " + " ".join(f"{name:>11}" for name in names))
    for case, kind, values in llr_rows:
        print(f"{case:9} {kind:17} " + " ".join(f"{value:11.1f}" for value in values))

    # against linear MMSE over the class SNR range
    tasks = [(kind, modulation, args.mmse_groups, args.subcarriers)
             for kind in args.kinds for modulation in MODULATIONS]
    print()
    print(f"BER / MMSE BER, SNR 0 to 30 dB, 1 to 4 layers "
          f"({args.mmse_groups} groups x {args.subcarriers} subcarriers)")
    print(f"{'class':17} {'modulation':10} {'mmse':>9} " + " ".join(f"{name:>11}" for name in names))
    with _pool(args.processes) as pool:
        for kind, modulation, errors, bits in pool.map(mmse_task, tasks):
            mmse = errors["mmse"]
            cells = " ".join(f"{errors[name] / max(mmse, 1):11.2f}" for name in names)
            print(f"{kind:17} {modulation:10} {mmse / bits:9.2e} {cells}", flush=True)
            if errors[CHOSEN] > mmse:
                failed.append(f"{kind} {modulation} against MMSE")
    if failed:
        print("target missed: " + ", ".join(failed))
    return 1 if args.check and failed else 0


if __name__ == "__main__":
    sys.exit(main())
