import sys
from pathlib import Path

if __name__ == "__main__":
    sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

from tb.sim import ROOT, run  # noqa: E402

# the simulator's Python path is taken from this process
if str(ROOT / "dv" / "model") not in sys.path:
    sys.path.insert(0, str(ROOT / "dv" / "model"))

HERE = Path(__file__).resolve().parent
BUILD = "top_build"

# the reduced configuration runs through a harness with the same ports
REDUCED_TOP = "olm_top_reduced"
REDUCED_BUILD = "top_reduced_build"

MODULES = ["top_cocotb", "top_dl_cocotb", "top_spec_cocotb", "top_concurrent_cocotb",
           "top_kbest_cocotb"]


def run_top(name, tests, seed=1, cfg="CFG_DEFAULT"):
    """Runs a subset of the top-level cocotb tests on the shared build of one configuration."""
    run_dir = ROOT / "build" / f"top_{name}"
    run_dir.mkdir(parents=True, exist_ok=True)
    measured = run_dir / "measured.json"
    if measured.exists():
        measured.unlink()
    if cfg == "CFG_DEFAULT":
        toplevel, build, sources = "olm_top", BUILD, ()
    elif cfg == "CFG_REDUCED":
        toplevel, build, sources = REDUCED_TOP, REDUCED_BUILD, (HERE / f"{REDUCED_TOP}.sv",)
    else:
        raise ValueError(f"no top-level build for {cfg}")
    run(f"top_{name}", toplevel, ["olm_top.f"], MODULES, HERE, seed=seed, testcase=tests,
        build_name=build, extra_sources=sources,
        extra_env={"OLM_MEASURED": str(measured), "OLM_CFG": cfg})


if __name__ == "__main__":
    # a chosen subset, for example: python dv/tests/top/top_run.py smoke,output_stall
    run_top("selected", sys.argv[1].split(","))
