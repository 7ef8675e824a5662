#!/usr/bin/env python3
"""Figures of one layout run, read from its layout report and step logs, and its verdict."""

import math
import re
import sys
from pathlib import Path

CHECKS = [f"{check} {corner}" for corner in ("WC", "BC")
          for check in ("setup", "recovery", "hold", "removal")]
CROSSING = [f"reset crossing {check} {corner}" for corner in ("WC", "BC")
            for check in ("setup", "hold")]
NUMBER = r"(-?[0-9]+(?:\.[0-9]+)?)"
FIGURES = {
    "cells": rf"cells {NUMBER}",
    "macros": rf"macros {NUMBER}",
    "cell area": rf"cell area {NUMBER} um\^2",
    "macro area": rf"macro area {NUMBER} um\^2",
    "utilization": rf"utilization {NUMBER}%",
    "signal nets": rf"signal nets {NUMBER}",
    "unrouted nets": rf"unrouted nets {NUMBER}",
    "DRC": rf"router DRC violations {NUMBER}",
    "unset min delays": rf"ports without a minimum delay {NUMBER}",
    "unset max delays": rf"ports without a maximum delay {NUMBER}",
    "async pins": rf"asynchronous pins {NUMBER}",
    "clear arcs": rf"preset and clear arcs {NUMBER}",
    **{check: rf"{check} {NUMBER}" for check in CHECKS + CROSSING},
}
ELAPSED = re.compile(r"^Elapsed time: (?:([0-9]+):)?([0-9]+):([0-9.]+)\[h:\]min:sec\."
                     r".*Peak memory: ([0-9]+)KB", re.M)
ABORTED = re.compile(r"^Command (exited with non-zero status|terminated by signal) [0-9]+$", re.M)
STEPS = ("2_1_floorplan", "3_3_place_gp", "4_1_cts", "5_1_grt", "5_2_route", "6_report")


def main():
    if len(sys.argv) != 4:
        raise SystemExit(f"usage: {sys.argv[0]} <work folder> <top> <variant>")
    work, top, variant = Path(sys.argv[1]), sys.argv[2], sys.argv[3]
    report = work / "reports" / "asap7" / top / variant / "olm_layout.rpt"
    if not report.is_file():
        raise SystemExit(f"no layout report {report}")
    text = report.read_text()

    figures = {}
    for name, pattern in FIGURES.items():
        match = re.search(rf"^{pattern}$", text, re.M)
        if not match and (name.split()[0] in ("recovery", "removal") or name in CROSSING) \
                and re.search(rf"^{name} none$", text, re.M):
            figures[name] = None
            continue
        if not match:
            raise SystemExit(f"{report}: no {name} line with a number")
        figures[name] = float(match.group(1))

    # only a block without asynchronous pins may have no recovery or removal check
    untimed = [name for name in CHECKS if figures[name] is None]
    if untimed and figures["async pins"] != 0:
        raise SystemExit(f"{report}: {figures['async pins']:g} asynchronous pins, "
                         f"but no path for {', '.join(untimed)}")

    # every step of the flow logs its wall time and peak memory on its last line
    logs = sorted((work / "logs" / "asap7" / top / variant).glob("[0-9]_*.log"))
    missing = [step for step in STEPS if step not in (log.stem for log in logs)]
    if missing:
        raise SystemExit(f"no step log of {', '.join(missing)} for {top} in {work}")
    seconds = 0.0
    memory = 0
    for log in logs:
        # GNU time prints the wall time of a failed or killed step too, and the flow still
        # renames its log, so the exit status is checked as well
        log_text = log.read_text()
        aborted = ABORTED.search(log_text)
        if aborted:
            raise SystemExit(f"{log}: {aborted.group(0)}")
        match = ELAPSED.search(log_text)
        if not match:
            raise SystemExit(f"{log}: no elapsed time")
        hours, minutes, secs, kilobytes = match.groups()
        seconds += int(hours or 0) * 3600 + int(minutes) * 60 + float(secs)
        memory = max(memory, int(kilobytes))

    for name, value in figures.items():
        if value is None:
            text = "none"
        else:
            text = f"{value:.1f}" if name in CHECKS + CROSSING or "area" in name else f"{value:g}"
        print(f"{name:26} {text}")
    print(f"{'wall time':26} {int(seconds // 3600)} h {int(seconds % 3600 // 60)} min "
          f"{int(seconds % 60)} s over {len(logs)} steps")
    print(f"{'peak memory':26} {memory / 1024 / 1024:.2f} GiB")

    # a slack printed as -0.0 is still negative
    failures = [name for name in ("unrouted nets", "DRC", "unset min delays", "unset max delays")
                if figures[name] != 0]
    failures += [check for check in CHECKS + CROSSING
                 if figures[check] is not None and math.copysign(1, figures[check]) < 0]

    # paths through the clear arcs are timed only while the arcs are enabled
    if figures["clear arcs"] != 1:
        failures.append("preset and clear arcs not timed")
    if failures:
        print("FAIL " + ", ".join(failures))
        return 1
    print("PASS every net routed, no DRC violation, no negative slack, "
          "minimum and maximum delays on every port")
    return 0


if __name__ == "__main__":
    sys.exit(main())
