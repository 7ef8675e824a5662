from collections import Counter
from dataclasses import dataclass, field

import numpy as np

from .streams import unpack_samples

MAX_LATENCY = 48


@dataclass
class Gap:
    start: int
    stop: int
    epochs: set
    tail: bool
    fifo: bool = False

    @property
    def size(self):
        return self.stop - self.start


@dataclass
class Report:
    matched: int = 0
    errors: list = field(default_factory=list)
    error_count: int = 0
    gaps: list = field(default_factory=list)
    latencies: Counter = field(default_factory=Counter)
    outcomes: Counter = field(default_factory=Counter)
    missing_occurrences: int = 0
    saturated_layers: int = 0
    dropped_saturated: int = 0
    dropped_open: int = 0

    def error(self, text):
        self.error_count += 1
        if len(self.errors) < 20:
            self.errors.append(text)


class Scoreboard:
    """Compares the m_ul_layer beats with the model's expected outputs.

    Outputs must appear in input order. Expected outputs may be missing only as a tail of the
    outputs that were in flight at a reset, or, when the test allows it, as one contiguous run
    per output stall (FIFO full). An occurrence that the model marks 'either' may come out with
    its weights or as missing, but every subcarrier of it the same way.
    """

    def __init__(self, model, fifo_gaps=0):
        self.model = model
        self.fifo_gaps = fifo_gaps

    def compare(self, beats, latency_window=None):
        report = Report()
        expected = self.model.expected
        resolved = {}
        position = 0
        for beat in beats:
            stop = position
            while stop < len(expected) and expected[stop].key != beat.key:
                stop += 1
            if stop == len(expected):
                report.error(f"unexpected output {beat.key} at cycle {beat.cycle}"
                             f" (next expected {expected[position].key if position < len(expected) else None})")
                continue
            if stop > position:
                report.gaps.append(self._gap(expected, position, stop, False))
            self._check(expected[stop], beat, report, resolved)
            latency = beat.cycle - expected[stop].cycle
            if latency_window is None or latency_window(expected[stop], beat):
                report.latencies[latency] += 1
            report.matched += 1
            position = stop + 1
        if position < len(expected):
            report.gaps.append(self._gap(expected, position, len(expected), True))
        self._check_gaps(report, expected)
        self._count_dropped(report, expected, resolved)

        # counters restart at rst_n
        since = self.model.counters_since
        for occ, outcome in resolved.items():
            report.outcomes[outcome] += 1
            if outcome == "missing" and occ.first_cycle >= since:
                report.missing_occurrences += 1
        for occ in self.model.occurrences:
            if occ not in resolved and occ.outputs:
                report.outcomes["not seen"] += 1
            if occ not in resolved and not occ.outputs and occ.outcome == "missing" \
                    and occ.first_cycle >= since:
                report.missing_occurrences += 1
        return report

    def _gap(self, expected, start, stop, tail):
        return Gap(start, stop, {e.epoch for e in expected[start:stop]}, tail)

    def _check_gaps(self, report, expected):
        last_epoch = expected[-1].epoch if expected else None
        fifo_gaps = 0
        for gap in report.gaps:
            first = expected[gap.start]
            # a reset flushes the tail of its own epoch
            epoch_end = gap.stop == len(expected) or expected[gap.stop].epoch != first.epoch
            if first.epoch != last_epoch and epoch_end and len(gap.epochs) == 1:
                continue
            if not gap.tail and fifo_gaps < self.fifo_gaps:
                fifo_gaps += 1
                gap.fifo = True
                continue
            report.error(f"{gap.size} expected outputs lost from {first.key}"
                         f" (input cycle {first.cycle}) to {expected[gap.stop - 1].key}")

    def _count_dropped(self, report, expected, resolved):
        """Saturated layers of the outputs dropped at a full FIFO, which UL_SAT_CNT includes.

        An output of an open occurrence that no accepted output resolved may or may not have used
        weights, so its saturated layers are only an upper bound (dropped_open).
        """
        since = self.model.counters_since
        for gap in report.gaps:
            if not gap.fifo:
                continue
            for exp in expected[gap.start:gap.stop]:
                if exp.cycle < since or exp.x is None:
                    continue
                count = int(np.count_nonzero(exp.x["sat"]))
                occ = exp.occurrence
                outcome = resolved.get(occ, occ.outcome)
                if outcome == "weights":
                    report.dropped_saturated += count
                elif outcome == "either":
                    report.dropped_open += count

    def _check(self, exp, beat, report, resolved):
        user = beat.user
        occ = exp.occurrence
        flags = user["flags"]
        missing = bool(flags & 1)
        if occ.outcome == "zero":
            outcome = "zero"
        elif missing:
            outcome = "missing"
        else:
            outcome = "weights"
        where = f"output {exp.key} (cycle {beat.cycle}, occurrence of group {occ.group})"

        if occ in resolved and resolved[occ] != outcome:
            report.error(f"{where}: {outcome}, while earlier subcarriers of the group were "
                         f"{resolved[occ]}")
        resolved.setdefault(occ, outcome)
        if occ.outcome == "missing" and outcome != "missing":
            report.error(f"{where}: weights used, the model says missing ({occ.reason})")
            return
        if occ.outcome == "weights" and outcome == "missing":
            report.error(f"{where}: flagged missing, the model says the weights of version "
                         f"{occ.version} must be loaded")
            return
        if bool(beat.last) != exp.last:
            report.error(f"{where}: tlast {int(beat.last)}, expected {int(exp.last)}")

        re_out, im_out = unpack_samples(beat.data, 16)
        gains = [side["gain"] for side in user["side"]]
        nvars = [side["nvar"] for side in user["side"]]
        ver = user["ver"]
        if outcome in ("zero", "missing"):
            wanted_flags = 1 if outcome == "missing" else 0
            if flags != wanted_flags or any(re_out) or any(im_out) or any(gains) or any(nvars) \
                    or ver["valid"] or ver["slot"] or ver["idx"]:
                report.error(f"{where}: {outcome} output not all zero (flags {flags:#x}, "
                             f"ver {ver}, data {'non-zero' if any(re_out) or any(im_out) else 'zero'})")
            return

        x = exp.x
        version = occ.version
        if not ver["valid"] or ver["slot"] != version.slot or ver["idx"] != version.idx:
            report.error(f"{where}: version {ver}, required {version}")
        sat = bool(np.any(x["sat"]))
        if exp.cycle >= self.model.counters_since:
            report.saturated_layers += int(np.count_nonzero(x["sat"]))
        wanted_flags = (x["pivot"] << 1) | (int(sat) << 2)
        if flags != wanted_flags:
            report.error(f"{where}: flags {flags:#x}, expected {wanted_flags:#x}")
        if not (np.array_equal(re_out, x["re"]) and np.array_equal(im_out, x["im"])):
            bad = [k for k in range(16) if re_out[k] != x["re"][k] or im_out[k] != x["im"][k]]
            k = bad[0]
            report.error(f"{where}: layers {bad} differ, layer {k} is "
                         f"({re_out[k]}, {im_out[k]}), expected ({x['re'][k]}, {x['im'][k]})")
        if gains != list(x["gain"]) or nvars != list(x["nvar"]):
            report.error(f"{where}: sideband gain {gains[:4]}.. nvar {nvars[:4]}.., expected "
                         f"{list(x['gain'][:4])}.. {list(x['nvar'][:4])}..")
