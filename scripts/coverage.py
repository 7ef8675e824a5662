#!/usr/bin/env python3
"""Merge the Verilator coverage data of the test runs and summarize the coverage of rtl/."""

import argparse
import csv
import fnmatch
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
sys.path.insert(0, str(ROOT / "dv"))
from tb.sim import read_filelist  # noqa: E402

RTL = ROOT / "rtl"
EXCLUSIONS = ROOT / "dv" / "coverage" / "exclusions.tsv"
COVER_MODULE = ROOT / "dv" / "coverage" / "olm_top_cover.sv"
TARGET = 90.0
MIN_COUNT = 1
LARGEST = 10
PROCEDURAL = re.compile(r"^\s*always", re.MULTILINE)

INFO_RECORDS = {
    "TN": re.compile(r".*"),
    "SF": re.compile(r"(?P<path>.+)"),
    "DA": re.compile(r"(?P<line>\d+),(?P<count>\d+)"),
    "BRDA": re.compile(r"(?P<line>\d+),(?P<block>\d+),(?P<arm>[^,]+),(?P<count>\d+|-)"),
    "BRF": re.compile(r"\d+"),
    "BRH": re.compile(r"\d+"),
    "LF": re.compile(r"\d+"),
    "LH": re.compile(r"\d+"),
}


class CoverageError(Exception):
    pass


def merge(data_dir, out_dir):
    dat_files = sorted(data_dir.glob("*.dat"))
    if not dat_files:
        raise CoverageError(f"no coverage data files in {data_dir}")
    for dat in dat_files:
        with open(dat) as handle:
            if not handle.readline().startswith("# SystemC::Coverage"):
                raise CoverageError(f"{dat} is not a Verilator coverage data file")
            if not handle.readline().startswith("C '"):
                raise CoverageError(f"{dat} holds no coverage point")
    merged = out_dir / "merged.dat"
    info = out_dir / "merged.info"
    threshold = ["--annotate-min", str(MIN_COUNT)]
    for args in (["--write", str(merged), *map(str, dat_files)],
                 ["--write-info", str(info), *threshold, str(merged)],
                 ["--annotate", str(out_dir / "annotated"), *threshold, str(merged)]):
        result = subprocess.run(["verilator_coverage", *args], cwd=ROOT, capture_output=True, text=True)
        if result.returncode:
            raise CoverageError(f"verilator_coverage {args[0]} failed:\n{result.stderr}")
    return dat_files, merged, info


def parse_info(info):
    """Returns {path: {line: count}} of every source."""
    files = {}
    current = None
    for number, text in enumerate(info.read_text().splitlines(), 1):
        if text == "end_of_record":
            if current is None:
                raise CoverageError(f"{info}:{number}: end_of_record outside a record")
            path, lines, branches, counts = current
            if "BRF" in counts and (counts["BRF"] != len(branches)
                                    or counts["BRH"] != sum(1 for b in branches if b >= MIN_COUNT)):
                raise CoverageError(f"{info}:{number}: branch totals disagree with BRDA records")
            if "LF" in counts and (counts["LF"] != len(lines)
                                   or counts["LH"] != sum(1 for c in lines.values()
                                                          if c >= MIN_COUNT)):
                raise CoverageError(f"{info}:{number}: line totals disagree with DA records")
            files[path] = lines
            current = None
            continue
        key, _, value = text.partition(":")
        pattern = INFO_RECORDS.get(key)
        match = pattern.fullmatch(value) if pattern else None
        if match is None:
            raise CoverageError(f"{info}:{number}: cannot parse {text!r}")
        if key == "TN":
            continue
        if key == "SF":
            if current is not None:
                raise CoverageError(f"{info}:{number}: SF inside a record")
            path = (ROOT / match["path"]).resolve()
            if path in files:
                raise CoverageError(f"{info}:{number}: {path} appears twice")
            current = (path, {}, [], {})
            continue
        if current is None:
            raise CoverageError(f"{info}:{number}: {key} outside a record")
        _, lines, branches, counts = current
        if key == "DA":
            line = int(match["line"])
            lines[line] = lines.get(line, 0) + int(match["count"])
        elif key == "BRDA":
            branches.append(0 if match["count"] == "-" else int(match["count"]))
        else:
            counts[key] = int(value)
    if current is not None:
        raise CoverageError(f"{info}: last record has no end_of_record")
    return files


def parse_points(merged):
    """Branch points {path: {(line, column, arm): count}} and cover points {name: count}.

    Instances and parameter sets of one module are summed, so an arm is covered when any of them
    takes it.
    """
    branches = defaultdict(lambda: defaultdict(int))
    user = defaultdict(int)
    lines = merged.read_text().splitlines()
    if not lines or not lines[0].startswith("# SystemC::Coverage"):
        raise CoverageError(f"{merged} has no coverage header")
    for number, text in enumerate(lines[1:], 2):
        match = re.fullmatch(r"C '((?:\x01[^\x01\x02]+\x02[^\x01]*)+)' (\d+)", text)
        if match is None:
            raise CoverageError(f"{merged}:{number}: cannot parse the coverage point")
        fields = dict(pair.split("\x02", 1) for pair in match[1].split("\x01")[1:])
        if not {"f", "l", "t"} <= set(fields) or not fields["l"].isdigit():
            raise CoverageError(f"{merged}:{number}: coverage point without file, line or type")
        count = int(match[2])
        if fields["t"] == "branch" and "o" in fields:
            key = (int(fields["l"]), int(fields.get("n", "0")), fields["o"])
            branches[(ROOT / fields["f"]).resolve()][key] += count
        elif fields["t"] == "user" and "o" in fields:
            user[fields["o"]] += count
        elif fields["t"] == "covergroup" and {"h", "bin"} <= set(fields):
            user[fields["h"]] += count
        elif fields["t"] != "line":
            raise CoverageError(f"{merged}:{number}: cannot read a point of type {fields['t']!r}")
    return branches, user


def declared_points(path):
    """Labels of the cover properties in the test plan's cover module."""
    names = re.findall(r"^\s*(c_\w+)\s*:\s*$", path.read_text(), re.MULTILINE)
    if not names:
        raise CoverageError(f"{path} declares no cover point")
    if len(set(names)) != len(names):
        raise CoverageError(f"{path} declares a cover point twice")
    return names


def ifdef_regions(text, macro):
    """Line ranges from each `ifndef/`ifdef <macro> to its matching `endif."""
    opener = re.compile(rf"^\s*`(ifndef|ifdef)\s+{re.escape(macro)}\b")
    regions = []
    stack = []
    for number, line in enumerate(text.splitlines(), 1):
        stripped = line.strip()
        if re.match(r"`(ifdef|ifndef)\b", stripped):
            stack.append((number, bool(opener.match(line))))
        elif stripped.startswith("`endif"):
            if not stack:
                raise CoverageError(f"unbalanced `endif at line {number}")
            start, wanted = stack.pop()
            if wanted:
                regions.append((start, number))
    return regions


def function_lines(text, name):
    """First and last line of one function, None where the source has none."""
    lines = text.splitlines()
    opener = re.compile(rf"^\s*function\b.*\b{re.escape(name)}\s*\(")
    starts = [number for number, line in enumerate(lines, 1) if opener.match(line)]
    if not starts:
        return None
    if len(starts) > 1:
        raise CoverageError(f"function {name} is declared {len(starts)} times")
    for number in range(starts[0], len(lines) + 1):
        if re.match(r"^\s*endfunction\b", lines[number - 1]):
            return starts[0], number
    raise CoverageError(f"function {name} has no endfunction")


def read_exclusions(path):
    rows = []
    with open(path, newline="") as handle:
        reader = csv.DictReader(handle, delimiter="\t")
        if reader.fieldnames != ["file", "scope", "reason"]:
            raise CoverageError(f"{path}: header must be file, scope, reason")
        for number, row in enumerate(reader, 2):
            if any(not (row[key] or "").strip() for key in ("file", "scope", "reason")):
                raise CoverageError(f"{path}:{number}: a row needs a file, a scope and a reason")
            rows.append((number, row["file"].strip(), row["scope"].strip()))
    return rows


def excluded_by_row(rows, path, relative):
    """{row: excluded lines, or None for the whole file} of the rows that name one source."""
    matches = {}
    for number, pattern, scope in rows:
        if not fnmatch.fnmatch(relative, pattern):
            continue
        range_match = re.fullmatch(r"(\d+)(?:-(\d+))?", scope)
        ifdef_match = re.fullmatch(r"`(?:ifndef|ifdef) (\w+)", scope)
        function_match = re.fullmatch(r"function (\w+)", scope)
        if scope == "*":
            matches[number] = None
        elif range_match:
            first = int(range_match[1])
            matches[number] = set(range(first, int(range_match[2] or first) + 1))
        elif ifdef_match:
            regions = ifdef_regions(path.read_text(), ifdef_match[1])
            matches[number] = {line for first, last in regions for line in range(first, last + 1)}
        elif function_match:
            span = function_lines(path.read_text(), function_match[1])
            if span:
                matches[number] = set(range(span[0], span[1] + 1))
        else:
            raise CoverageError(f"exclusion row {number}: scope {scope!r} is not a line range, "
                                f"*, `ifndef or function")
    return matches


def shipped_sources():
    return [path.resolve() for path in read_filelist(RTL / "olm_top.f")]


def uncovered_areas(relative, lines, branches):
    """Runs of lines with an unexecuted statement or an untaken arm, unbroken by a covered line."""
    missed = {line for line, count in lines.items() if count < MIN_COUNT}
    missed |= {line for (line, _, _), count in branches.items() if count < MIN_COUNT}
    areas = []
    run = []
    for line in sorted(set(lines) | {line for line, _, _ in branches}):
        if line in missed:
            run.append(line)
        elif run:
            areas.append((len(run), relative, run[0], run[-1]))
            run = []
    if run:
        areas.append((len(run), relative, run[0], run[-1]))
    return areas


def percent(hit, total):
    return 100.0 * hit / total if total else float("nan")


def cell(hit, total):
    figure = f"{percent(hit, total):.1f}" if total else "-"
    return f"{hit:>6}/{total:<6} {figure:>6}"


def row(name, line_hit, line_total, branch_hit, branch_total):
    return f"{name:<40} {cell(line_hit, line_total)}   {cell(branch_hit, branch_total)}"


def summarize(lines_by_file, branches_by_file, exclusion_rows):
    shipped = shipped_sources()
    sources = {path for path in [*lines_by_file, *branches_by_file] if RTL in path.parents}
    per_row = {number: [0, 0] for number, _, _ in exclusion_rows}
    waived = set()
    per_file = {}
    areas = []
    for path in sorted(sources | set(shipped)):
        relative = str(path.relative_to(ROOT))
        lines = lines_by_file.get(path, {})
        branches = branches_by_file.get(path, {})
        matches = excluded_by_row(exclusion_rows, path, relative)
        every_line = set(lines) | {line for line, _, _ in branches}
        excluded = set()
        for number, chosen in matches.items():
            chosen = every_line if chosen is None else chosen & every_line
            per_row[number][0] += sum(1 for line in lines if line in chosen)
            per_row[number][1] += sum(1 for line, _, _ in branches if line in chosen)
            excluded |= chosen
        if path not in sources and PROCEDURAL.search(path.read_text()):
            waivers = [number for number, chosen in matches.items() if chosen is None]
            if not waivers:
                raise CoverageError(f"no coverage data for {relative}, which holds always blocks")
            waived.update(waivers)
        kept_lines = {line: count for line, count in lines.items() if line not in excluded}
        kept_branches = {key: count for key, count in branches.items() if key[0] not in excluded}
        if not kept_lines and not kept_branches:
            continue
        per_file[relative] = (sum(1 for count in kept_lines.values() if count >= MIN_COUNT),
                              len(kept_lines),
                              sum(1 for count in kept_branches.values() if count >= MIN_COUNT),
                              len(kept_branches))
        areas += uncovered_areas(relative, kept_lines, kept_branches)
    idle = [number for number, counts in per_row.items()
            if not any(counts) and number not in waived]
    if idle:
        raise CoverageError(f"exclusion rows {idle} exclude no coverage point")
    return per_file, areas, per_row


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("data", type=Path, help="folder of the runs' .dat files")
    parser.add_argument("out", type=Path, help="folder for the merged data and summary.txt")
    parser.add_argument("--target", type=float, default=TARGET)
    parser.add_argument("--exclusions", type=Path, default=EXCLUSIONS)
    args = parser.parse_args()

    # the builds name their sources relative to the tree, and verilator_coverage reads them there
    args.data = args.data.resolve()
    args.out = args.out.resolve()
    try:
        args.out.mkdir(parents=True, exist_ok=True)
        dat_files, merged, info = merge(args.data, args.out)
        lines_by_file = parse_info(info)
        branches_by_file, user = parse_points(merged)
        exclusion_rows = read_exclusions(args.exclusions)
        per_file, areas, per_row = summarize(lines_by_file, branches_by_file, exclusion_rows)
        totals = [sum(values) for values in zip(*per_file.values())] if per_file else [0] * 4
        if not totals[1] or not totals[3]:
            raise CoverageError("no line or branch of rtl/ was found in the coverage data")
        if not user:
            raise CoverageError("no cover point was found in the coverage data")

        # a declared point missing from the data counts as not hit
        for name in declared_points(COVER_MODULE):
            user.setdefault(name, 0)
    except (CoverageError, OSError) as error:
        print(f"coverage: {error}", file=sys.stderr)
        return 2

    units = defaultdict(lambda: [0, 0, 0, 0])
    for relative, values in per_file.items():
        unit = units[Path(relative).parts[1]]
        for index, value in enumerate(values):
            unit[index] += value

    line_percent = percent(totals[0], totals[1])
    branch_percent = percent(totals[2], totals[3])
    missed = sorted(name for name, count in user.items() if count < MIN_COUNT)
    met = min(line_percent, branch_percent) >= args.target and not missed
    verdict = "met" if met else "below target"
    header = f"{'':<40} {'lines':>13} {'%':>6}   {'branches':>13} {'%':>6}"
    report = [f"line and branch coverage of rtl/ from {len(dat_files)} runs, "
              f"target {args.target:.1f}% of each", "", header]
    report += [row(relative, *values) for relative, values in sorted(per_file.items())]
    report += ["", header]
    report += [row(unit, *values) for unit, values in sorted(units.items())]
    report += ["", row("total", *totals), ""]
    report.append(f"exclusions of {args.exclusions}")
    for number, pattern, scope in exclusion_rows:
        excluded = f"{per_row[number][0]} lines, {per_row[number][1]} branches"
        if not any(per_row[number]):
            excluded = "no coverage data"
        report.append(f"row {number} {pattern} {scope}: {excluded}")
    report += ["", f"cover points: {len(user) - len(missed)} of {len(user)} hit"]
    report += [f"{name:<40} {count:>8}" for name, count in sorted(user.items())]
    report += ["", "largest uncovered areas (uncovered lines and branch lines)"]
    report += [f"{relative}:{start}-{end} {count}" for count, relative, start, end
               in sorted(areas, key=lambda area: (-area[0], area[1], area[2]))[:LARGEST]]
    report += ["", f"lines {line_percent:.1f}%, branches {branch_percent:.1f}%, "
               f"target {args.target:.1f}%, cover points missed {len(missed)}: {verdict}"]
    (args.out / "summary.txt").write_text("\n".join(report) + "\n")
    print("\n".join(report))
    return 0 if verdict == "met" else 1


if __name__ == "__main__":
    sys.exit(main())
