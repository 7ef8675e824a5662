"""Build and run one cocotb testbench on Verilator."""

import fcntl
import os
import re
from collections import Counter
from contextlib import contextmanager, nullcontext
from pathlib import Path
from xml.etree import ElementTree

from cocotb_tools.runner import get_runner

ROOT = Path(__file__).resolve().parents[2]
RTL = ROOT / "rtl"

# testbenches whose tests reach the toplevel's ports and, inside it, only the nets below
PORTS_ONLY = {"olm_top", "olm_top_reduced"}

# Internal nets that those tests may read, by module. The uplink publication has no port, and
# the prefetch tests place occurrences from its cycle.
READ_ONLY = {"olm_top": ("pub_valid", "pub")}

# toplevels that hold olm_top, into which the coverage builds bind the test plan's cover points
COVERED_TOPS = {"olm_top", "olm_top_reduced"}

# optimization of the model's fast code, as a make variable of verilated.mk
FAST_CODE = "OPT_FAST=-O1"


def read_filelist(path):
    path = Path(path)
    files = []
    for line in path.read_text().splitlines():
        line = line.split("//")[0].strip()
        if not line:
            continue
        if line.startswith("-F") or line.startswith("-f"):
            files += read_filelist(path.parent / line[2:].strip())
        else:
            files.append(path.parent / line)
    return files


def read_ports(sources, module):
    """Names of the ports of module, from its ANSI header."""
    header = re.compile(rf"^\s*module\s+{module}\b(.*?)^\s*\);", re.DOTALL | re.MULTILINE)
    for source in sources:
        match = header.search(Path(source).read_text())
        if match:
            ports = []
            for line in match[1].splitlines():
                line = line.split("//")[0].strip().rstrip(",").strip()
                if re.match(r"(input|output|inout)\b", line):
                    ports.append(re.findall(r"\w+", line)[-1])
            if ports:
                return ports
    raise RuntimeError(f"no ports of {module} found in the sources")


def exact_filter(names):
    """A cocotb test filter that matches exactly the named tests, in any of the test modules.

    The runner's own filter for testcase matches every test whose name ends with a given name.
    """
    return r"\.(" + "|".join(re.escape(name) for name in names) + r")$"


def check_results(results, names=()):
    """Raises unless the cocotb results file holds a test that ran, no failure, and each of the
    named tests exactly once."""
    results = Path(results)
    if not results.is_file():
        raise RuntimeError(f"no results file {results}")
    cases = [case for case in ElementTree.parse(results).getroot().iter("testcase")
             if case.find("skipped") is None]
    if not cases:
        raise RuntimeError(f"no cocotb test ran, see {results}")
    failed = [case.get("name") for case in cases
              if case.find("failure") is not None or case.find("error") is not None]
    if failed:
        raise RuntimeError(f"cocotb tests failed: {', '.join(failed)}")
    counts = Counter(case.get("name") for case in cases)
    wrong = [f"{name} ran {counts[name]} times" for name in names if counts[name] != 1]
    if wrong:
        raise RuntimeError(f"named tests not run exactly once: {', '.join(wrong)}")


@contextmanager
def _locked(path):
    path.parent.mkdir(parents=True, exist_ok=True)
    with open(path, "w") as handle:
        fcntl.flock(handle, fcntl.LOCK_EX)
        try:
            yield
        finally:
            fcntl.flock(handle, fcntl.LOCK_UN)


def run(name, toplevel, filelists, test_module, test_dir, extra_sources=(), parameters=None,
        seed=None, testcase=None, extra_env=None, build_args=(), build_name=None, test_filter=None,
        rand_reset=2):
    """Builds and runs in build/<name>.

    With build_name, several runs share one build in build/<build_name>, made under a file lock
    so that parallel pytest workers build it once, and each run keeps its results in build/<name>.
    rand_reset is Verilator's initial-value mode: 0 for zeros, 1 for ones, 2 for values drawn from
    the seed. testcase names the tests to run, each of which must run exactly once, and test_filter
    is a regular expression on the tests' full names, of which at least one must run.
    """
    if testcase is not None and test_filter is not None:
        raise ValueError("give testcase or test_filter, not both")
    names = []
    if testcase is not None:
        names = testcase.split(",") if isinstance(testcase, str) else list(testcase)
        names = [name.strip() for name in names if name.strip()]
        if not names:
            raise ValueError("testcase names no test")
        test_filter = exact_filter(names)
    sources = []
    for f in filelists:
        sources += read_filelist(RTL / f)
    sources += [Path(s).resolve() for s in extra_sources]
    # coverage builds sit apart from the plain ones, and every run writes its own data file
    coverage = os.environ.get("OLM_COVERAGE")
    if coverage:
        build_name = f"{build_name or name}_cov"
        name = f"{name}_cov"
        build_args = ["--coverage-line", "--coverage-user", *build_args]
        if toplevel in COVERED_TOPS:
            sources.append(ROOT / "dv" / "coverage" / "olm_top_cover.sv")
    build_dir = ROOT / "build" / (build_name or name)
    run_dir = ROOT / "build" / name if build_name else test_dir
    runner = get_runner("verilator")
    lock = _locked(ROOT / "build" / f"{build_name}.lock") if build_name else nullcontext()
    # Verilation runs on one thread, because Verilator's worker threads of -j now and then write
    # through a null pointer (internal fault, signal 11), and these models verilate no faster
    # with them.
    # The sources go to Verilator relative to the tree, so that the file names in the generated
    # C++ are the same in every copy of the tree and a mutant's unchanged files hit in ccache.
    # The small .cpp files are compiled in two groups, to parse the headers fewer times.
    with lock:
        build_dir.mkdir(parents=True, exist_ok=True)
        # Only the ports, and the nets that the tests read, are made public there. With the
        # runner's --public-flat-rw every net may be written from outside, so the model evaluates
        # its combinational logic again after each input write, which more than doubles the
        # simulation time.
        if toplevel in PORTS_ONLY:
            control = build_dir / "ports.vlt"
            rules = "".join(f'public_flat_rw -module "{toplevel}" -var "{port}"\n'
                            for port in read_ports(sources, toplevel))
            rules += "".join(f'public_flat_rd -module "{module}" -var "{net}"\n'
                             for module, nets in READ_ONLY.items() for net in nets)
            text = f"`verilator_config\n{rules}"
            if not control.is_file() or control.read_text() != text:
                control.write_text(text)
            sources.append(control)
            build_args = ["--no-public-flat-rw", *build_args]
        file_list = build_dir / "sources.f"
        listed = "".join(f"{os.path.relpath(source, ROOT)}\n" for source in sources)
        # rewritten only on a change, because its time would otherwise verilate the model again
        if not file_list.is_file() or file_list.read_text() != listed:
            file_list.write_text(listed)
        # The model's fast code is compiled at -O1 instead of the -Os that verilated.mk sets,
        # which halves the compile time of the large models and simulates a little faster. The
        # runner's make takes the setting from MAKEFLAGS, as if given on its command line.
        make_flags = os.environ.get("MAKEFLAGS")
        os.environ["MAKEFLAGS"] = f"{make_flags} {FAST_CODE}" if make_flags else FAST_CODE
        try:
            runner.build(
                hdl_toplevel=toplevel,
                build_dir=build_dir,
                cwd=ROOT,
                parameters=parameters or {},
                build_args=["--assert", "--x-assign", "unique", "--x-initial", "unique",
                            "-Wno-fatal", "-Wno-lint", "-Wno-style", "--verilate-jobs", "1",
                            "--output-groups", "2", *build_args, "-f",
                            os.path.relpath(file_list, ROOT)],
                timescale=("1ns", "1ps"),
                waves=False,
            )
        finally:
            if make_flags is None:
                del os.environ["MAKEFLAGS"]
            else:
                os.environ["MAKEFLAGS"] = make_flags
    env = {"PYTHONPATH": os.pathsep.join([str(ROOT / "dv"), str(ROOT / "dv" / "model"), str(test_dir)])}
    env.update(extra_env or {})
    plusargs = [f"+verilator+rand+reset+{rand_reset}", f"+verilator+seed+{seed if seed is not None else 1}"]
    if coverage:
        coverage_file = Path(coverage).resolve() / f"{name}.dat"
        coverage_file.parent.mkdir(parents=True, exist_ok=True)
        coverage_file.unlink(missing_ok=True)
        plusargs.append(f"+verilator+coverage+file+{coverage_file}")
    results = runner.test(
        hdl_toplevel=toplevel,
        hdl_toplevel_lang="verilog",
        test_module=test_module,
        build_dir=build_dir,
        test_dir=run_dir,
        seed=seed if seed is not None else 1,
        test_filter=test_filter,
        extra_env=env,
        plusargs=plusargs,
    )
    check_results(results, names)
    if coverage and not coverage_file.is_file():
        raise RuntimeError(f"no coverage data written to {coverage_file}")
