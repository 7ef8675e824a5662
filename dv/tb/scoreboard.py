from collections import Counter
from dataclasses import dataclass, field

import numpy as np

from olm_model import formats
from olm_model.structs import FLAG_LLR, LAYER_BEAT_W, LLR_PER_LAYER, KBEST_LAYERS
from olm_model.top import DL_MISSING_EVENT_WINDOW

from .streams import ANT_PER_BEAT, NUM_LAYER, unpack_samples

LLR_WORDS = LLR_PER_LAYER * KBEST_LAYERS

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
    missing_open: int = 0
    saturated_layers: int = 0
    dropped_saturated: int = 0
    dropped_open: int = 0
    kbest_beats: int = 0
    resolved: dict = field(default_factory=dict)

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
        resolved = report.resolved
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

        for outcome in resolved.values():
            report.outcomes[outcome] += 1
        for occ in self.model.occurrences:
            if occ not in resolved and occ.outputs:
                report.outcomes["not seen"] += 1
        low, high = self.model.missing_range(resolved)
        report.missing_occurrences = low
        report.missing_open = high - low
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

        data = int(beat.data)
        re_out, im_out = unpack_samples(data & ((1 << LAYER_BEAT_W) - 1), NUM_LAYER)
        gains = [side["gain"] for side in user["side"]]
        nvars = [side["nvar"] for side in user["side"]]
        ver = user["ver"]
        if outcome in ("zero", "missing"):
            wanted_flags = 1 if outcome == "missing" else 0
            if flags != wanted_flags or data or any(gains) or any(nvars) \
                    or ver["valid"] or ver["slot"] or ver["idx"]:
                report.error(f"{where}: {outcome} output not all zero (flags {flags:#x}, "
                             f"ver {ver}, data {'non-zero' if data else 'zero'})")
            return

        x = exp.x
        version = occ.version
        if not ver["valid"] or ver["slot"] != version.slot or ver["idx"] != version.idx:
            report.error(f"{where}: version {ver}, required {version}")
        sat = bool(np.any(x["sat"]))
        if exp.cycle >= self.model.counters_since:
            report.saturated_layers += int(np.count_nonzero(x["sat"]))
        wanted_flags = (x["pivot"] << 1) | (int(sat) << 2) | (int(x["kbest"]) << FLAG_LLR)
        if flags != wanted_flags:
            report.error(f"{where}: flags {flags:#x}, expected {wanted_flags:#x}")
        if gains != list(x["gain"]) or nvars != list(x["nvar"]):
            report.error(f"{where}: sideband gain {gains[:4]}.. nvar {nvars[:4]}.., expected "
                         f"{list(x['gain'][:4])}.. {list(x['nvar'][:4])}..")
        if x["kbest"]:
            self._check_llrs(exp, data, report, where)
            return
        if data >> LAYER_BEAT_W:
            report.error(f"{where}: bits above the {NUM_LAYER} layers of a linear beat are not zero")
        if not (np.array_equal(re_out, x["re"]) and np.array_equal(im_out, x["im"])):
            bad = [k for k in range(NUM_LAYER) if re_out[k] != x["re"][k] or im_out[k] != x["im"][k]]
            k = bad[0]
            report.error(f"{where}: layers {bad} differ, layer {k} is "
                         f"({re_out[k]}, {im_out[k]}), expected ({x['re'][k]}, {x['im'][k]})")

    @staticmethod
    def _check_llrs(exp, data, report, where):
        """The LLR words against the model, for any LLR_CLIP value written while the
        subcarrier was in flight."""
        x = exp.x
        report.kbest_beats += 1
        if any(x["llr"][clip] == data for clip in x["clips"]):
            return
        wanted = x["llr"][x["clips"][0]]
        bad = [w for w in range(LLR_WORDS) if (data >> (16 * w)) & 0xFFFF != (wanted >> (16 * w)) & 0xFFFF]
        seen = [formats.to_signed((data >> (16 * w)) & 0xFFFF, 16) for w in bad[:4]]
        model = [formats.to_signed((wanted >> (16 * w)) & 0xFFFF, 16) for w in bad[:4]]
        report.error(f"{where}: LLR words {bad} differ, first {seen}, expected {model}"
                     f" (LLR_CLIP {x['clips']})")


@dataclass
class DlReport(Report):
    latencies: dict = field(default_factory=lambda: {0: Counter(), 1: Counter()})
    versions: Counter = field(default_factory=Counter)
    accepted: set = field(default_factory=set)


class DlScoreboard:
    """Compares the m_dl_ant beats with the model's expected downlink outputs.

    Every accepted layer beat gives two expected beats, half 0 then half 1. Gaps are allowed as in
    the uplink scoreboard, and a gap at a full FIFO must hold whole subcarriers. An open
    occurrence may use the weights of any of its candidate versions, whose SRS slot and symbol
    the output's ver must carry, or be missing where the model allows it, but all its beats must
    agree.
    """

    def __init__(self, model, fifo_gaps=0):
        self.model = model
        self.fifo_gaps = fifo_gaps

    def compare(self, beats):
        report = DlReport()
        expected = self.model.dl_expected
        resolved = report.resolved
        position = 0
        for beat in beats:
            stop = position
            while stop < len(expected) and expected[stop].key != beat.key:
                stop += 1
            if stop == len(expected):
                following = expected[position].key if position < len(expected) else None
                report.error(f"unexpected m_dl_ant beat {beat.key} at cycle {beat.cycle} "
                             f"(next expected {following})")
                continue
            if stop > position:
                report.gaps.append(Gap(position, stop, {e.epoch for e in expected[position:stop]},
                                       False))
            exp = expected[stop]
            self._check(exp, beat, report, resolved)
            report.latencies[exp.half][beat.cycle - exp.cycle] += 1
            report.matched += 1
            position = stop + 1
        if position < len(expected):
            report.gaps.append(Gap(position, len(expected),
                                   {e.epoch for e in expected[position:]}, True))
        self._check_gaps(report, expected)
        self._count(report, expected, resolved)
        return report

    def _check_gaps(self, report, expected):
        last_epoch = expected[-1].epoch if expected else None
        fifo_gaps = 0
        for gap in report.gaps:
            first = expected[gap.start]
            epoch_end = gap.stop == len(expected) or expected[gap.stop].epoch != first.epoch
            if first.epoch != last_epoch and epoch_end and len(gap.epochs) == 1:
                continue
            if not gap.tail and fifo_gaps < self.fifo_gaps:
                fifo_gaps += 1
                gap.fifo = True
                if first.half != 0 or gap.size % 2:
                    report.error(f"dropped downlink beats from {first.key} are not whole "
                                 f"subcarriers ({gap.size} beats)")
                continue
            report.error(f"{gap.size} expected m_dl_ant beats lost from {first.key} (input cycle "
                         f"{first.cycle}) to {expected[gap.stop - 1].key}")

    def _count(self, report, expected, resolved):
        """Missing occurrences and saturated antennas, as DL_MISSING_CNT and DL_SAT_CNT count."""
        since = self.model.counters_since
        for occ in self.model.dl_occurrences:
            if occ.first_cycle < since:
                continue
            outcome = resolved.get(occ, (None,))[0]
            # a soft reset soon after the first beat can drop the missing event
            dropped = any(0 <= reset - occ.first_cycle < DL_MISSING_EVENT_WINDOW
                          for reset in self.model.soft_resets)
            if outcome == "missing" or (outcome is None and occ.outcome == "missing"):
                if dropped:
                    report.outcomes["open and not seen"] += 1
                else:
                    report.missing_occurrences += 1
            elif outcome is None and occ.outcome == "either":
                report.outcomes["open and not seen"] += 1
        for exp, counted in self._sat_sources(report, expected, resolved):
            if exp.cycle < since:
                continue
            if counted is None:
                report.dropped_open += 1
            else:
                report.saturated_layers += counted

    def _sat_sources(self, report, expected, resolved):
        seen = set()
        for gap in report.gaps:
            if gap.fifo:
                seen.update(range(gap.start, gap.stop))
        for index, exp in enumerate(expected):
            occ = exp.occurrence
            if index in seen or exp in report.accepted:
                outcome, job = resolved.get(occ, (occ.outcome, None))
                if outcome in ("zero", "missing"):
                    yield exp, 0
                elif job is None and len(occ.candidates) == 1 and outcome == "weights":
                    yield exp, self._sat(exp, occ.candidates[0])
                elif job is None:
                    yield exp, None
                else:
                    yield exp, self._sat(exp, job)

    def _sat(self, exp, job):
        _, _, sat = self.model.dl_values(exp.occurrence, job)
        pair = exp.occurrence.outputs.index(exp) // 2
        antennas = slice(ANT_PER_BEAT * exp.half, ANT_PER_BEAT * (exp.half + 1))
        return int(np.count_nonzero(sat[pair, antennas]))

    def _check(self, exp, beat, report, resolved):
        report.accepted.add(exp)
        user = beat.user
        occ = exp.occurrence
        flags = user["flags"]
        ver = user["ver"]
        where = f"m_dl_ant {exp.key} (cycle {beat.cycle}, occurrence of group {occ.group})"
        if bool(beat.last) != exp.last:
            report.error(f"{where}: tlast {int(beat.last)}, expected {int(exp.last)}")
        re_out, im_out = unpack_samples(beat.data, ANT_PER_BEAT)

        if occ.outcome == "zero" or flags & 1:
            outcome = "zero" if occ.outcome == "zero" else "missing"
            previous = resolved.setdefault(occ, (outcome, None))
            if previous[0] != outcome:
                report.error(f"{where}: {outcome}, while earlier beats of the occurrence were "
                             f"{previous[0]}")
            if outcome == "missing" and occ.outcome != "missing" and not occ.allow_missing:
                report.error(f"{where}: flagged missing, the model says weights must be loaded "
                             f"({occ.reason or 'published in time'})")
            wanted_flags = 1 if outcome == "missing" else 0
            if flags != wanted_flags or ver or np.any(re_out) or np.any(im_out):
                report.error(f"{where}: {outcome} beat not all zero (flags {flags:#x}, ver {ver})")
            return

        if occ.outcome == "missing":
            report.error(f"{where}: weights of version {ver} used, the model says missing "
                         f"({occ.reason})")
            return
        previous = resolved.get(occ)
        if previous is not None and previous[0] != "weights":
            report.error(f"{where}: weights used, while earlier beats were {previous[0]}")
            return
        pair = occ.outputs.index(exp) // 2
        antennas = slice(ANT_PER_BEAT * exp.half, ANT_PER_BEAT * (exp.half + 1))
        if previous is not None:
            jobs = [previous[1]]
        else:
            jobs = [job for job in occ.candidates if job.ver == ver]
        if not jobs:
            tags = [job.tag for job in occ.candidates]
            report.error(f"{where}: version (slot {ver >> 4}, symbol {ver & 0xF}), candidate "
                         f"versions {tags}")
            return
        mismatch = None
        for job in jobs:
            x_re, x_im, sat = self.model.dl_values(occ, job)
            wanted_flags = (int(job.result["pivot_flag"]) << 1) | (int(np.any(sat[pair, antennas])) << 2)
            same = (np.array_equal(re_out, x_re[pair, antennas])
                    and np.array_equal(im_out, x_im[pair, antennas]))
            if same and flags == wanted_flags and job.ver == ver:
                resolved.setdefault(occ, ("weights", job))
                report.versions[ver] += 1
                return
            if mismatch is None:
                bad = [a for a in range(ANT_PER_BEAT) if re_out[a] != x_re[pair, antennas][a]
                       or im_out[a] != x_im[pair, antennas][a]]
                mismatch = (f"{where}: ver {job.tag}, flags {flags:#x} (expected {wanted_flags:#x}), "
                            f"antennas {[ANT_PER_BEAT * exp.half + a for a in bad[:8]]} differ")
                if bad:
                    a = bad[0]
                    mismatch += (f", antenna {ANT_PER_BEAT * exp.half + a} is ({re_out[a]}, {im_out[a]}), "
                                 f"expected ({x_re[pair, antennas][a]}, {x_im[pair, antennas][a]})")
        report.error(mismatch)
