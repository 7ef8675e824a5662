from top_run import BUILD, HERE, REDUCED_BUILD, REDUCED_TOP
from tb.sim import ROOT, run

TOPLEVELS = {
    "CFG_DEFAULT": ("olm_top", BUILD, ()),
    "CFG_REDUCED": (REDUCED_TOP, REDUCED_BUILD, (HERE / f"{REDUCED_TOP}.sv",)),
}


def run_tdd(request, name, tests, module="top_tdd_cocotb", seed=1):
    """Runs tests of a TDD cocotb module on the shared top-level build of the configuration that
    the pytest test's build marker names."""
    cfg = request.node.get_closest_marker("build").args[0]
    toplevel, build, sources = TOPLEVELS[cfg]
    run_dir = ROOT / "build" / f"top_{name}"
    run_dir.mkdir(parents=True, exist_ok=True)
    measured = run_dir / "measured.json"
    if measured.exists():
        measured.unlink()
    run(f"top_{name}", toplevel, ["olm_top.f"], [module], HERE, seed=seed, testcase=tests,
        build_name=build, extra_sources=sources,
        extra_env={"OLM_MEASURED": str(measured), "OLM_CFG": cfg})
