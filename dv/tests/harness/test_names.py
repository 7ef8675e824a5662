import ast
import functools
import importlib.util
import inspect
import itertools
import re
from pathlib import Path

import pytest

from tb import sim

TESTS = Path(__file__).resolve().parents[1]
WRAPPERS = sorted(path for path in TESTS.glob("*/test_*.py")
                  if path.parent.name not in ("model", "harness"))
PARAMETER_SET = type(pytest.param(None))


@functools.cache
def cocotb_tests(path):
    """Names of the functions in a cocotb test module that carry @cocotb.test."""
    names = []
    for node in ast.parse(path.read_text()).body:
        if isinstance(node, ast.AsyncFunctionDef):
            for decorator in node.decorator_list:
                target = decorator.func if isinstance(decorator, ast.Call) else decorator
                if ast.unparse(target) == "cocotb.test":
                    names.append(node.name)
    return names


def parameter_sets(function):
    """Every combination of the function's parametrize marks, as keyword arguments."""
    groups = []
    for mark in getattr(function, "pytestmark", []):
        if mark.name != "parametrize":
            continue
        argnames = mark.args[0]
        if isinstance(argnames, str):
            argnames = [name.strip() for name in argnames.split(",")]
        values = []
        for value in mark.args[1]:
            if isinstance(value, PARAMETER_SET):
                value = value.values
            elif len(argnames) == 1:
                value = (value,)
            values.append(dict(zip(argnames, value)))
        groups.append(values)
    for combination in itertools.product(*groups):
        arguments = {}
        for part in combination:
            arguments.update(part)
        if "request" in inspect.signature(function).parameters:
            arguments["request"] = None
        yield arguments


def load(path, calls):
    """Imports a wrapper on its own, with its runners replaced by recorders of what they run."""
    spec = importlib.util.spec_from_file_location(f"names_{path.stem}", path)
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)

    def recorder(real, read):
        def record(*args, **kwargs):
            bound = inspect.signature(real).bind(*args, **kwargs)
            bound.apply_defaults()
            calls.append(read(bound.arguments))
        return record

    def from_run(arguments):
        modules = arguments["test_module"]
        modules = [modules] if isinstance(modules, str) else list(modules)
        testcase = arguments["testcase"]
        if isinstance(testcase, str):
            testcase = testcase.split(",")
        return Path(arguments["test_dir"]), modules, testcase, arguments["test_filter"]

    if hasattr(module, "run"):
        module.run = recorder(sim.run, from_run)
    if hasattr(module, "run_top"):
        top_run = importlib.import_module("top_run")
        module.run_top = recorder(top_run.run_top, lambda arguments: (
            Path(top_run.HERE), top_run.MODULES, arguments["tests"], None))
    if hasattr(module, "run_tdd"):
        tdd_run = importlib.import_module("tdd_run")
        module.run_tdd = recorder(tdd_run.run_tdd, lambda arguments: (
            Path(tdd_run.HERE), [arguments["module"]], arguments["tests"], None))
    return module


@pytest.mark.parametrize("path", WRAPPERS, ids=lambda path: path.relative_to(TESTS).as_posix())
def test_named_tests_exist(path, monkeypatch):
    monkeypatch.syspath_prepend(str(path.parent))
    calls = []
    module = load(path, calls)
    functions = [value for name, value in vars(module).items()
                 if name.startswith("test") and inspect.isfunction(value)]
    assert functions, f"{path.name} holds no pytest test"

    problems = []
    for function in functions:
        for arguments in parameter_sets(function):
            calls.clear()
            function(**arguments)
            listed = ", ".join(f"{key}={value}" for key, value in arguments.items())
            label = f"{function.__name__}({listed})"
            if not calls:
                problems.append(f"{label} runs no simulation")
            for test_dir, modules, names, test_filter in calls:
                found = {module_name: cocotb_tests(test_dir / f"{module_name}.py")
                         for module_name in modules}
                if names is not None:
                    for name in names:
                        count = sum(name in tests for tests in found.values())
                        if count != 1:
                            problems.append(f"{label}: {name} is a cocotb test in {count} of "
                                            f"{', '.join(modules)}")
                else:
                    pattern = re.compile(test_filter or ".")
                    if not any(pattern.search(f"{module_name}.{test}")
                               for module_name, tests in found.items() for test in tests):
                        problems.append(f"{label}: no cocotb test of {', '.join(modules)} "
                                        f"matches {test_filter}")
    assert not problems, "\n".join(problems)


def results_file(tmp_path, cases):
    """A results file in the runner's JUnit form, one test case per (name, outcome)."""
    body = "".join(f'<testcase classname="tb" name="{name}" time="0.1">'
                   + (f'<{outcome} message="x" />' if outcome else "") + "</testcase>"
                   for name, outcome in cases)
    path = tmp_path / "results.xml"
    path.write_text("<?xml version='1.0' encoding='utf-8'?>"
                    f'<testsuites name="cocotb tests"><testsuite name="tb">{body}'
                    "</testsuite></testsuites>")
    return path


def test_results_pass(tmp_path):
    sim.check_results(results_file(tmp_path, [("alpha", None), ("beta", None)]), ["alpha", "beta"])


@pytest.mark.parametrize("cases, names", [
    ([], []),
    ([("alpha", "skipped")], []),
    ([("alpha", "failure")], []),
    ([("alpha", "error")], ["alpha"]),
    ([("alpha", None)], ["alpha", "beta"]),
    ([("alpha", None), ("alpha", None)], ["alpha"]),
], ids=["empty", "skipped", "failure", "error", "missing", "twice"])
def test_results_fail(tmp_path, cases, names):
    with pytest.raises(RuntimeError):
        sim.check_results(results_file(tmp_path, cases), names)


def test_results_missing(tmp_path):
    with pytest.raises(RuntimeError):
        sim.check_results(tmp_path / "results.xml")


def test_exact_filter():
    pattern = re.compile(sim.exact_filter(["traffic"]))
    assert pattern.search("tb.traffic")
    assert not pattern.search("tb.random_traffic")
    assert not pattern.search("tb.traffic_long")
