import re

import pytest

from top_run import HERE, REDUCED_BUILD, REDUCED_TOP
from tb.sim import ROOT, run


def run_probe(name, tests, seed=1):
    """Runs tests of top_spec_probe_cocotb on the shared build of CFG_REDUCED."""
    run_dir = ROOT / "build" / f"top_{name}"
    run_dir.mkdir(parents=True, exist_ok=True)
    measured = run_dir / "measured.json"
    if measured.exists():
        measured.unlink()
    exact = r"\.(" + "|".join(re.escape(test) for test in tests) + r")$"
    run(f"top_{name}", REDUCED_TOP, ["olm_top.f"], ["top_spec_probe_cocotb"], HERE, seed=seed,
        test_filter=exact, build_name=REDUCED_BUILD, extra_sources=(HERE / f"{REDUCED_TOP}.sv",),
        extra_env={"OLM_MEASURED": str(measured), "OLM_CFG": "CFG_REDUCED"})


PROBES = ["probe_ul_back_to_back_partial", "probe_ul_273_back_to_back", "probe_full_rate_ready",
          "probe_ul_version_expiry", "probe_publish_mid_occurrence",
          "probe_soft_reset_held_publication", "probe_soft_reset_jobs_in_flight",
          "probe_accuracy_spread", "probe_ul_tlast_on_half0",
          "probe_register_writes_in_traffic", "probe_alloc_fields_per_slot",
          "probe_ul_ce_out_of_order"]


@pytest.mark.parametrize("name", PROBES)
def test_top_spec_probe(name):
    run_probe(name, [name])
