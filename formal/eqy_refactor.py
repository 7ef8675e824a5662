#!/usr/bin/env python3
"""Proves a refactored module equivalent to the same module at an earlier revision with eqy."""

import argparse
import os
import shutil
import signal
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
sys.path.insert(0, str(ROOT / "scripts"))

from mutants import EQY_CONFIG  # noqa: E402


def export(revision, target):
    target.mkdir(parents=True)
    archive = subprocess.run(["git", "archive", revision, "rtl"], cwd=ROOT, capture_output=True,
                             check=True).stdout
    subprocess.run(["tar", "-x", "-C", str(target)], input=archive, check=True)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("gold", help="revision before the refactor")
    parser.add_argument("gate", help="revision of the refactor")
    parser.add_argument("top", help="module compared at its ports")
    parser.add_argument("--param", action="append", default=[], help="NAME=VALUE of the top module")
    parser.add_argument("--cut", type=Path, help="yosys commands that both designs run after proc")
    parser.add_argument("--gate-cut", type=Path, help="commands that the gate runs instead of --cut")
    parser.add_argument("--sections", type=Path, help="eqy sections added after the common ones")
    parser.add_argument("--name", help="work folder under build/eqy-refactor")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=1200, help="seconds before eqy is stopped")
    args = parser.parse_args()

    work = ROOT / "build" / "eqy-refactor" / (args.name or f"{args.top}-{args.gate}")
    if work.exists():
        shutil.rmtree(work)
    export(args.gold, work / "gold")
    export(args.gate, work / "gate")
    options = "".join(f" -G {param}" for param in args.param)
    gold_cut = args.cut.read_text() if args.cut else ""
    gate_cut = args.gate_cut.read_text() if args.gate_cut else gold_cut
    if gold_cut or gate_cut:
        options += " --keep-hierarchy"

    # the two designs may cut their hierarchy differently, so each side is filled in on its own
    gold_part, gate_part = EQY_CONFIG.split("[gate]")
    fields = dict(gold=work / "gold", gate=work / "gate", top=args.top, read_options=options)
    config = work / "refactor.eqy"
    config.write_text(gold_part.format(cut=gold_cut, **fields) + "[gate]"
                      + gate_part.format(cut=gate_cut, **fields)
                      + ("\n" + args.sections.read_text() if args.sections else ""))

    # eqy runs in a session of its own, so that a time-out stops its make, sby and solver processes
    started = time.monotonic()
    timed_out = False
    with (work / "eqy.log").open("w") as log:
        process = subprocess.Popen(["eqy", "-f", "-j", str(args.jobs), config.name], cwd=work,
                                   stdout=log, stderr=subprocess.STDOUT, start_new_session=True,
                                   env=dict(os.environ, TMPDIR="/tmp"))
        try:
            process.wait(timeout=args.timeout)
        except subprocess.TimeoutExpired:
            timed_out = True
            os.killpg(process.pid, signal.SIGTERM)
            process.wait()
    elapsed = time.monotonic() - started

    text = (work / "eqy.log").read_text(errors="replace")
    if "DONE (PASS" in text and process.returncode == 0:
        verdict = "proved equivalent"
    elif timed_out:
        verdict = f"stopped after {args.timeout} s"
    elif "DONE (FAIL" in text:
        verdict = "not equivalent"
    else:
        verdict = "no verdict"
    print(f"{work.name}\t{verdict}\t{elapsed:.0f} s")
    return 0 if verdict == "proved equivalent" else 1


if __name__ == "__main__":
    sys.exit(main())
