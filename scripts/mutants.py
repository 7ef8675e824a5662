#!/usr/bin/env python3
"""One-line RTL mutants: draw lines once, apply each fault to a copy, run its test."""

import argparse
import concurrent.futures
import csv
import hashlib
import os
import re
import shutil
import subprocess
import sys
import threading
import time
from pathlib import Path
from xml.etree import ElementTree

ROOT = Path(__file__).resolve().parents[1]
TABLE = ROOT / "dv" / "mutants" / "table.tsv"
FIELDS = ["id", "unit", "file", "line", "kind", "old", "new", "test", "waiver"]
UNITS = ["ingress", "alloc", "seq", "gram", "inv", "wform", "wstore", "ulapply", "kbest", "dlapply", "apply", "regs"]
TOTAL = 30
SEED_TEXT = "olinda-mimo mutant draw"
TIMEOUT_S = 900
PROVED = "proved equivalent by eqy"
LOG_TAIL = 30

# peak memory of one mutant's Verilator build and simulation, with room for the g++ jobs of its build
MEMORY_PER_JOB = 2 << 30

# fixed operator list, tried in this order on a drawn line
OPERATORS = [
    (r" == ", " != "),
    (r" != ", " == "),
    (r" && ", " || "),
    (r" \|\| ", " && "),
    (r" >= ", " > "),
    (r" > ", " >= "),
    (r" < ", " >= "),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"\(!", "(!!"),
    (r" \+ 1'b1", " + 2'd2"),
    (r" \+ ", " - "),
    (r" - ", " + "),
    (r" >>> ", " >> "),
    (r" << ", " >> "),
    (r" \^ ", " & "),
    (r" & ", " | "),
    (r" \| ", " & "),
]

CONTROL_WORDS = re.compile(
    r"valid|ready|state|ptr|count|busy|full|empty|first|last|hold|free|grant|req|credit|head|tail|"
    r"issue|retire|pend|sel|\bif\b|case|enable|drop|swap|arm|miss|timeout|stall|idx|index|addr|row|"
    r"col|step|phase|run|done|rst"
)
ARITHMETIC = re.compile(r" \+ | - |>>>|<<| \^ |\*")
SKIP_LINE = re.compile(
    r"^\s*(//|assert|assume|cover|a_|c_|input|output|logic|localparam|parameter|typedef|`|for \(|\$)|begin : g_"
)


def unit_files(unit):
    return sorted((ROOT / "rtl" / unit).glob("*.sv"))


def added_lines(path, since):
    """Line numbers of path added since the revision, or None for every line."""
    if not since:
        return None
    diff = subprocess.run(["git", "diff", "-U0", since, "--", str(path)], cwd=ROOT,
                          capture_output=True, text=True, check=True).stdout
    if not diff and subprocess.run(["git", "cat-file", "-e", f"{since}:{path.relative_to(ROOT).as_posix()}"],
                                   cwd=ROOT, capture_output=True).returncode != 0:
        return None
    lines = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.M):
        start, length = int(match.group(1)), int(match.group(2) or 1)
        lines.update(range(start, start + length))
    return lines


def candidates(units=UNITS, since=None):
    rows = []
    for unit in units:
        for path in unit_files(unit):
            added = added_lines(path, since)
            in_assert = False
            for number, text in enumerate(path.read_text().splitlines(), start=1):
                if "ifndef SYNTHESIS" in text:
                    in_assert = True
                if in_assert:
                    if text.strip().startswith("`endif"):
                        in_assert = False
                    continue
                if SKIP_LINE.search(text) or "<=" in text and " <= " not in text:
                    continue
                if added is not None and number not in added:
                    continue
                for pattern, replacement in OPERATORS:
                    if re.search(pattern, text):
                        data = ARITHMETIC.search(text) and not CONTROL_WORDS.search(text)
                        kind = "data" if data else "control"
                        rows.append((unit, path.relative_to(ROOT).as_posix(), number, kind, pattern, replacement, text))
                        break
    return rows


def shuf(lines, count):
    """Draw with shuf from a fixed random source, so the draw is repeatable."""
    source = ROOT / "build" / "mutant_random_source"
    source.parent.mkdir(parents=True, exist_ok=True)
    source.write_text((SEED_TEXT + "\n") * 4096)
    result = subprocess.run(
        ["shuf", "-n", str(count), f"--random-source={source}"],
        input="\n".join(lines) + "\n", capture_output=True, text=True, check=True)
    return [line for line in result.stdout.splitlines() if line]


def read_table():
    if not TABLE.exists():
        return []
    with TABLE.open() as handle:
        return list(csv.DictReader(handle, delimiter="\t"))


def write_table(rows):
    TABLE.parent.mkdir(parents=True, exist_ok=True)
    with TABLE.open("w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def default_test(unit):
    own = ROOT / "dv" / "tests" / unit
    if own.is_dir():
        return f"dv/tests/{unit}"
    return "dv/tests/top -m mutant"


def draw(count, units=UNITS, since=None):
    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}
    pool = [c for c in candidates(units, since) if (c[1], str(c[2])) not in taken]
    keyed = {f"{c[1]}:{c[2]}": c for c in pool}
    control = [key for key, c in keyed.items() if c[3] == "control"]
    data = [key for key, c in keyed.items() if c[3] == "data"]
    picks = shuf(control, count // 2) + shuf(data, count - count // 2)
    next_id = max((int(row["id"][1:]) for row in rows), default=0) + 1
    for key in picks:
        unit, file, number, kind, pattern, replacement, text = keyed[key]
        old = text.strip()
        new = re.sub(pattern, replacement, text, count=1).strip()
        rows.append({"id": f"M{next_id:02d}", "unit": unit, "file": file, "line": str(number), "kind": kind,
                     "old": old, "new": new, "test": default_test(unit), "waiver": ""})
        next_id += 1
    write_table(rows)
    print(f"{len(picks)} rows drawn, {len(rows)} in the table")


def enabled_units():
    path = ROOT / "dv" / "mutants" / "units.txt"
    return [line.split("#")[0].strip() for line in path.read_text().splitlines() if line.split("#")[0].strip()]


def locate(lines, row):
    """Index of the drawn line: at its number, else its one exact copy if the file moved it."""
    index = int(row["line"]) - 1
    if index < len(lines) and lines[index].strip() == row["old"]:
        return index
    matches = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
    return matches[0] if len(matches) == 1 else None


def sources_only(directory, names):
    """Names that a copy of the tree leaves out: caches, cocotb results, and the work folders that
    sby makes next to a .sby file (<name> and <name>_<task>), which make formal may be writing."""
    left_out = set(shutil.ignore_patterns("__pycache__", "*.result.xml")(directory, names))
    stems = [name[:-len(".sby")] for name in names if name.endswith(".sby")]
    left_out.update(name for name in names
                    if any(name == stem or name.startswith(stem + "_") for stem in stems)
                    and (Path(directory) / name).is_dir())
    return left_out


def apply(row, work, parts=("rtl", "dv", "scripts", "sw", "formal")):
    """Copies the tree into work and writes the mutant's line; False when the line is gone."""
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    for part in parts:
        shutil.copytree(ROOT / part, work / part, ignore=sources_only)
    target = work / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    index = locate(lines, row)
    if index is None:
        return False
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    target.write_text("".join(lines))
    return True


# Every partition goes to sby. The sat strategy of eqy is not used, because its yosys call finds no
# model at all for the register pair in formal/eqy_check and so passes a pair that differs. The
# check action runs this config, and every strategy that a row's own sections add, on that pair and
# fails unless eqy finds the difference with each.
EQY_CONFIG = """[gold]
read_slang -F {gold}/rtl/olm_top.f --top {top} -D SYNTHESIS{read_options}
hierarchy -top {top}
proc -norom
{cut}prep -top {top}
memory_map
opt_clean

[gate]
read_slang -F {gate}/rtl/olm_top.f --top {top} -D SYNTHESIS{read_options}
hierarchy -top {top}
proc -norom
{cut}prep -top {top}
memory_map
opt_clean

[strategy sby]
use sby
depth 5
engine smtbmc bitwuzla
"""

CHECK_DIR = ROOT / "formal" / "eqy_check"
ROW_CONFIG_DIR = ROOT / "formal" / "eqy"


def proved(row):
    return row["waiver"].startswith(PROVED)


def proof_top(row):
    """The module that eqy compares: the mutated file's own, or the one in formal/eqy/<id>.top.

    A row in a package needs the second, because a package is not a module that eqy can read as
    its top.
    """
    path = ROW_CONFIG_DIR / f"{row['id']}.top"
    return path.read_text().strip() if path.exists() else Path(row["file"]).stem


def row_config(mutant_id, gold, gate, top):
    """EQY_CONFIG for one row, with the row's own files in formal/eqy where it has them.

    <id>.eqy holds sections that eqy reads after the common ones. <id>.cut holds yosys commands
    that both designs run after proc, read with their hierarchy kept, to cut modules that the
    mutant does not touch out of the proof as black boxes, their outputs shared by both sides and
    their inputs compared.
    """
    cut_path = ROW_CONFIG_DIR / f"{mutant_id}.cut"
    sections_path = ROW_CONFIG_DIR / f"{mutant_id}.eqy"
    cut = cut_path.read_text() if cut_path.exists() else ""
    config = EQY_CONFIG.format(gold=gold, gate=gate, top=top, cut=cut,
                               read_options=" --keep-hierarchy" if cut else "")
    return config + ("\n" + sections_path.read_text() if sections_path.exists() else "")


def run_eqy(work, config, jobs):
    """Runs eqy on config in work, keeps its output in eqy.log and returns it."""
    # without -j the partitions' make takes its jobs from the jobserver of the calling make
    jobs_option = [] if jobs is None else ["-j", str(jobs)]
    result = subprocess.run(["eqy", "-f", *jobs_option, config.name], cwd=work,
                            capture_output=True, text=True)
    (work / "eqy.log").write_text(result.stdout + result.stderr)
    return result


class JobServer:
    """Tokens of the calling make's jobserver, for the processes that run beside the first one."""

    def __init__(self):
        self.fds = None
        auth = re.search(r"--jobserver-auth=(\S+)", os.environ.get("MAKEFLAGS", ""))
        if not auth:
            return
        try:
            if auth[1].startswith("fifo:"):
                fd = os.open(auth[1][len("fifo:"):], os.O_RDWR)
                self.fds = (fd, fd)
            else:
                read, write = (int(fd) for fd in auth[1].split(","))
                os.fstat(read)
                os.fstat(write)
                self.fds = (read, write)
        except (OSError, ValueError):
            self.fds = None

    def acquire(self):
        return os.read(self.fds[0], 1)

    def release(self, token):
        os.write(self.fds[1], token)


def beside(tasks, jobs, server):
    """Runs the callables side by side and returns their results in order.

    Under make's jobserver the first one runs on the slot of the calling target and every other
    one holds a token of its own while it runs. Without it, at most jobs run at once.
    """
    if server.fds is None:
        with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, jobs or 1)) as pool:
            return list(pool.map(lambda task: task(), tasks))

    def with_token(task):
        token = server.acquire()
        try:
            return task()
        finally:
            server.release(token)

    with concurrent.futures.ThreadPoolExecutor(max_workers=len(tasks)) as pool:
        futures = [pool.submit(tasks[0])] + [pool.submit(with_token, task) for task in tasks[1:]]
        return [future.result() for future in futures]


def prepare(row):
    """Copies the tree for the row's proof and writes its config; None when the line is gone."""
    work = ROOT / "build" / "eqy" / row["id"]
    if not apply(row, work / "gate", parts=("rtl",)):
        return None
    config = work / f"{row['id']}.eqy"
    config.write_text(row_config(row["id"], ROOT, work / "gate", proof_top(row)))
    return config


def proof_key(row):
    """Rows with the same key compare the same module with the same cut and sections."""
    return proof_top(row), row_config(row["id"], ROOT, "GATE", proof_top(row))


def partition_digests(workdir):
    """The digest of each partition's design and sby files, by the partition's final make target."""
    digests = {}
    for target in (workdir / "summary_targets.list").read_text().split():
        partition = Path(target).parent.parent.name
        digest = hashlib.sha256()
        for path in [workdir / "partitions" / f"{partition}.il", workdir / "partitions" / f"{partition}.sv",
                     *sorted((workdir / "strategies" / partition).glob(f"*/{partition}.sby"))]:
            digest.update(path.name.encode() + b"\0" + path.read_bytes() + b"\0")
        digests[target] = digest.hexdigest()
    return digests


def run_make(workdir, jobs, targets=()):
    jobs_option = [] if jobs is None else [f"-j{jobs}"]
    return subprocess.run(["make", *jobs_option, "-C", str(workdir), "-f", "strategies.mk", *targets],
                          capture_output=True, text=True)


def prove_shared(rows, configs, jobs, server):
    """Proves rows that compare the same module with the same cut and sections, and proves every
    partition that is the same in several of them once.

    The partitions of every row are made first (eqy -m). A partition whose design and sby files
    are the same as one of an earlier row is proved in that row's run only, and its status is
    copied before the row's own summary. The summary of each row then decides as eqy does.
    """
    works = [config.parent for config in configs]
    setups = beside([lambda work=work, config=config: subprocess.run(
        ["eqy", "-f", "-m", config.name], cwd=work, capture_output=True, text=True)
        for work, config in zip(works, configs)], jobs, server)
    logs = [setup.stdout + setup.stderr for setup in setups]
    workdirs = [work / row["id"] for work, row in zip(works, rows)]
    owners = {}
    own_targets = []
    shared = []
    for index, (setup, workdir) in enumerate(zip(setups, workdirs)):
        if setup.returncode != 0:
            own_targets.append(None)
            shared.append({})
            continue
        mine, theirs = [], {}
        for target, digest in partition_digests(workdir).items():
            if digest in owners:
                theirs[target] = owners[digest]
            else:
                owners[digest] = (index, target)
                mine.append(target)
        own_targets.append(mine)
        shared.append(theirs)

    runs = beside([lambda workdir=workdir, targets=targets: run_make(workdir, jobs, targets) if targets
                   else None for workdir, targets in zip(workdirs, own_targets)], jobs, server)
    failures = 0
    for index, row in enumerate(rows):
        log = logs[index]
        if runs[index] is not None:
            log += runs[index].stdout + runs[index].stderr
        verdict = None
        if own_targets[index] is not None:
            for target, (owner, owner_target) in shared[index].items():
                source = workdirs[owner] / owner_target
                if source.is_file():
                    shutil.copy(source, workdirs[index] / target)
                    log += f"{target}: {source.read_text().strip()} in the run of {rows[owner]['id']}\n"
            verdict = run_make(workdirs[index], jobs)
            log += verdict.stdout + verdict.stderr
        (works[index] / "eqy.log").write_text(log)
        ok = (verdict is not None and verdict.returncode == 0
              and "* Successfully proved designs equivalent" in verdict.stdout
              and "* Failed to prove equivalence" not in verdict.stdout)
        failures += not ok
        status = "proved equivalent" if ok else "not proved"
        print(f"{row['id']}\t{proof_top(row)}\t{status}, {len(shared[index])} partitions proved in an "
              f"earlier row's run")
    return failures


def prove(jobs, only=None, units=None):
    """Runs eqy on the module of every row whose equivalence the table says eqy proves."""
    rows = [row for row in read_table() if proved(row) and (not units or row["unit"] in units)
            and (not only or row["id"] in only)]
    missing = sorted(set(only or ()) - {row["id"] for row in rows})
    if missing:
        print(f"not rows that eqy proves: {' '.join(missing)}")
        return 1
    if not rows:
        print("no mutant rows to prove")
        return 0
    failures = 0
    groups = {}
    for row in rows:
        groups.setdefault(proof_key(row), []).append(row)
    server = JobServer()
    for group in groups.values():
        configs = [prepare(row) for row in group]
        for row, config in zip(group, configs):
            if config is None:
                print(f"{row['id']}\tline gone")
                failures += 1
        ready = [(row, config) for row, config in zip(group, configs) if config is not None]
        if len(ready) > 1:
            failures += prove_shared([row for row, _ in ready], [config for _, config in ready], jobs,
                                     server)
            continue
        for row, config in ready:
            result = run_eqy(config.parent, config, jobs)
            status = ("proved equivalent" if result.returncode == 0 and "DONE (PASS" in result.stdout
                      else "not proved")
            failures += status != "proved equivalent"
            print(f"{row['id']}\t{proof_top(row)}\t{status}")
    return 1 if failures else 0


# For every row proved through its own formal/eqy sections, a reset value that a port shows in the
# first cycle after reset, and the names that its check leaves out of the match besides the row's.
# refute runs the row's config on the unchanged design with that value and fails unless eqy finds
# the difference.
OBSERVABLE = {
    "M47": ("rd_entry_held <= '0;", "rd_entry_held <= '1;", ["rd_entry_held", "rd_entry"]),
    "M49": ("copy_capture  <= 1'b0;", "copy_capture  <= 1'b1;", ["copy_capture", "copy_idle"]),
    "M02": ("run      <= 1'b0;", "run      <= 1'b1;", ["run", "run_next", "run_last"]),
}


def refute(jobs, only=None):
    """Runs the eqy config of a row on the design with a reset value that a port shows."""
    rows = [row for row in read_table() if row["id"] in OBSERVABLE and (not only or row["id"] in only)]
    failures = 0
    for row in rows:
        old, new, names = OBSERVABLE[row["id"]]
        work = ROOT / "build" / "eqy" / f"{row['id']}-observable"
        if work.exists():
            shutil.rmtree(work)
        shutil.copytree(ROOT / "rtl", work / "gate" / "rtl")
        target = work / "gate" / row["file"]
        text = target.read_text()
        if text.count(old) != 1:
            print(f"{row['id']}\tobservable line gone")
            failures += 1
            continue
        target.write_text(text.replace(old, new))
        top = Path(row["file"]).stem
        extra = f"\n[match {top}]\n" + "".join(f"gold-nomatch {name}\n" for name in names)
        config = work / f"{row['id']}.eqy"
        config.write_text(row_config(row["id"], ROOT, work / "gate", top) + extra)
        result = run_eqy(work, config, jobs)
        found = "DONE (FAIL" in result.stdout and "partitions not equivalent" in result.stdout
        failures += not found
        print(f"{row['id']}\t{new.strip()}\t{'difference found' if found else 'difference not found'}")
    return 1 if failures else 0


def row_strategies():
    """Strategy sections of the rows' own eqy files, by row and name, without their partition picks."""
    strategies = {}
    for path in sorted(ROW_CONFIG_DIR.glob("*.eqy")):
        name = None
        for line in path.read_text().splitlines():
            header = re.fullmatch(r"\[strategy (\S+)\]", line.strip())
            if header:
                name = f"{path.stem}-{header.group(1)}"
                strategies[name] = [line]
            elif line.startswith("["):
                name = None
            elif name and line.strip() and not line.startswith("#") \
                    and line.split()[0] not in ("pin", "apply", "noapply"):
                strategies[name].append(line)
    return {name: "\n".join(lines) + "\n" for name, lines in strategies.items()}


def check():
    """Runs EQY_CONFIG, and every strategy of a row's own sections, on a pair that differs in one
    register; eqy must report the difference each time."""
    common = EQY_CONFIG[:EQY_CONFIG.index("[strategy sby]")]
    configs = {"EQY_CONFIG": EQY_CONFIG}
    configs.update({name: common + section for name, section in row_strategies().items()})
    failures = 0
    for name, template in configs.items():
        work = ROOT / "build" / "eqy" / "check" / name
        if work.exists():
            shutil.rmtree(work)
        work.mkdir(parents=True)
        for side in ("gold", "gate"):
            listing = work / side / "rtl" / "olm_top.f"
            listing.parent.mkdir(parents=True)
            listing.write_text(f"{CHECK_DIR / side}.sv\n")
        config = work / "check.eqy"
        config.write_text(template.format(gold=work / "gold", gate=work / "gate", top="olm_eqy_check",
                                          cut="", read_options=""))
        result = run_eqy(work, config, 1)
        if "DONE (PASS" in result.stdout:
            print(f"eqy check: {name} proves a pair that is not equivalent")
            failures += 1
        elif "DONE (FAIL" not in result.stdout or "partitions not equivalent" not in result.stdout:
            print(f"eqy check: {name} gave no verdict, see {(work / 'eqy.log').relative_to(ROOT)}")
            failures += 1
        else:
            print(f"eqy check: {name} finds the difference in formal/eqy_check")
    return 1 if failures else 0


def usable_cores():
    return len(os.sched_getaffinity(0))


def available_memory():
    with open("/proc/meminfo") as handle:
        for line in handle:
            if line.startswith("MemAvailable:"):
                return int(line.split()[1]) * 1024
    raise RuntimeError("/proc/meminfo has no MemAvailable line")


def pool_size(limit=None):
    """Mutants run at once: one per usable core, fewer when memory is short."""
    jobs = min(usable_cores(), max(1, available_memory() // MEMORY_PER_JOB))
    return max(1, min(jobs, limit)) if limit else jobs


class MemoryGate:
    """Holds back the start of a mutant while memory is short and another mutant still runs.

    The check at the start of the pool cannot see what other work on the machine takes later, and
    a g++ killed for memory leaves a mutant that did not run.
    """

    def __init__(self):
        self.condition = threading.Condition()
        self.running = 0

    def __enter__(self):
        with self.condition:
            while self.running and available_memory() < MEMORY_PER_JOB:
                self.condition.wait(timeout=5)
            self.running += 1

    def __exit__(self, *exc):
        with self.condition:
            self.running -= 1
            self.condition.notify_all()


def clean(work):
    """Keeps the mutant's logs and deletes its copy of the tree and its build products."""
    for path in work.iterdir():
        if path.name.endswith(".log"):
            continue
        if path.is_dir() and not path.is_symlink():
            shutil.rmtree(path, ignore_errors=True)
        else:
            path.unlink(missing_ok=True)


def classify(log):
    # a failure counts as a kill only when the simulation ran and a check fired
    if any(mark in log for mark in ("TESTS=", "Assertion failed", "AssertionError", "watchdog")):
        return "killed"
    return "did not run"


def run_one(row, gate):
    work = ROOT / "build" / "mutants" / row["id"]
    with gate:
        try:
            return row["id"], test_mutant(row, work)
        finally:
            if work.exists():
                clean(work)


def test_mutant(row, work):
    if not apply(row, work):
        return "line gone"
    shutil.copy(ROOT / "pytest.ini", work / "pytest.ini")

    python = os.environ.get("MUTANT_PYTHON", sys.executable)
    command = [python, "-m", "pytest", "-q", "-x", "-p", "no:cacheprovider"] + row["test"].split()
    log_path = work / "test.log"
    started = time.monotonic()
    with log_path.open("w") as log:
        log.write(f"$ {' '.join(command)}\n")
        log.flush()
        try:
            test = subprocess.run(command, cwd=work, stdout=log, stderr=subprocess.STDOUT,
                                  timeout=TIMEOUT_S)
        except subprocess.TimeoutExpired:
            log.write(f"\nwall-clock time-out after {TIMEOUT_S} s\n")
            return "timed out"
        log.write(f"\nexit {test.returncode} after {time.monotonic() - started:.0f} s\n")
    if test.returncode == 0:
        return "survived"
    status = classify(log_path.read_text(errors="replace"))
    if status == "killed":
        return status

    # a test that fails without a check may be a mutant that does not build at all
    lint = subprocess.run(["verilator", "--lint-only", "-Wno-fatal", "-Wno-lint", "-Wno-style",
                           "-F", str(work / "rtl" / "olm_top.f"), "--top-module", "olm_top"],
                          capture_output=True, text=True)
    (work / "lint.log").write_text(lint.stdout + lint.stderr)
    return "no build" if lint.returncode != 0 else status


def log_tail(mutant_id, name="test.log"):
    path = ROOT / "build" / "mutants" / mutant_id / name
    if not path.is_file():
        return [f"{path.relative_to(ROOT)} was not written"]
    lines = path.read_text(errors="replace").splitlines()
    return [f"last {min(LOG_TAIL, len(lines))} lines of {path.relative_to(ROOT)}:"] + lines[-LOG_TAIL:]


def measured_times(path=ROOT / "build" / "test-results.xml"):
    """Seconds of each test in the JUnit XML of the last test run, by node id, if there is one."""
    if not path.is_file():
        return {}
    times = {}
    for case in ElementTree.parse(path).getroot().iter("testcase"):
        node = case.get("classname", "").replace(".", "/") + ".py::" + case.get("name", "")
        times[node] = float(case.get("time", 0))
    return times


def expected_time(row, times):
    target = row["test"].split()[0]
    return sum(time for node, time in times.items() if node == target or node.startswith(target + "/")
               or node.startswith(target + "::"))


def run(jobs, only=None):
    units = enabled_units()
    rows = [row for row in read_table() if row["unit"] in units and (not only or row["id"] in only)]
    if not rows:
        print("no mutant rows for the enabled units")
        return 1
    # The longest tests of the last test run start first, so that no long mutant is left alone at
    # the end. One mutant of every test goes before the second of any, because a mutant's build
    # finds the unchanged part of its model in ccache only once another mutant of that test has
    # compiled it. The results are listed in table order all the same.
    times = measured_times()
    by_test = {}
    for row in rows:
        by_test.setdefault(row["test"], []).append(row)
    tests = sorted(by_test.values(), key=lambda same: -expected_time(same[0], times))
    queue = [same[rank] for rank in range(max(map(len, tests))) for same in tests if rank < len(same)]
    jobs = min(pool_size(jobs), len(rows))
    print(f"{len(rows)} mutants, {jobs} at a time on {usable_cores()} cores, "
          f"{available_memory() / (1 << 30):.1f} GiB available", flush=True)
    results = {}
    gate = MemoryGate()
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        futures = [pool.submit(run_one, row, gate) for row in queue]
        for future in concurrent.futures.as_completed(futures):
            mutant_id, status = future.result()
            results[mutant_id] = status
            print(f"{mutant_id}\t{status}", flush=True)

    failures = 0
    waived = 0
    print()
    for row in rows:
        status = results[row["id"]]
        if status == "survived" and proved(row):
            status += " (equivalent, proved by eqy in make formal)"
        elif status == "survived" and row["waiver"]:
            status += f" (waived: {row['waiver']})"
            waived += 1
        elif status == "no build":
            status += " (row leaves the table)"
        elif status == "line gone":
            status += f" (the file no longer holds: {row['old']})"
            failures += 1
        elif status != "killed":
            failures += 1
        print(f"{row['id']}\t{row['unit']}\t{row['file']}:{row['line']}\t{status}")
    for row in rows:
        if results[row["id"]] not in ("killed", "survived", "line gone"):
            name = "lint.log" if results[row["id"]] == "no build" else "test.log"
            print()
            print("\n".join(log_tail(row["id"], name)))
    killed = sum(1 for status in results.values() if status == "killed")
    print(f"mutants: {killed} killed, {failures} not killed, {waived} waived, of {len(rows)}")
    if waived > 2:
        print("more than two waivers")
        return 1
    return 1 if failures else 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("action", choices=["draw", "run", "list", "prove", "check", "refute"])
    parser.add_argument("--count", type=int, default=TOTAL)
    parser.add_argument("--jobs", type=int, help="at most this many mutants, or eqy jobs, at a time")
    parser.add_argument("--only", nargs="*", help="mutant ids to run or prove")
    parser.add_argument("--units", nargs="*",
                        help="units a draw takes lines from (all by default), or whose rows are proved")
    parser.add_argument("--since", help="a draw takes only lines added since this revision")
    args = parser.parse_args()
    if args.action == "draw":
        draw(args.count, args.units or UNITS, args.since)
        return 0
    if args.action == "list":
        for c in candidates():
            print(c[0], c[1], c[2], c[3], c[6].strip())
        return 0
    if args.action == "prove":
        # under make the partitions take make's jobs, and one at a time where it runs without -j
        jobs = args.jobs
        if jobs is None and "MAKEFLAGS" in os.environ:
            jobs = None if "--jobserver-auth" in os.environ["MAKEFLAGS"] else 1
        elif jobs is None:
            jobs = usable_cores()
        return prove(jobs, args.only, args.units)
    if args.action == "check":
        return check()
    if args.action == "refute":
        return refute(args.jobs or usable_cores(), args.only)
    return run(args.jobs, args.only)


if __name__ == "__main__":
    sys.exit(main())
