import pytest

from tdd_run import run_tdd

REASONS = {
    "ul_fifo_drain_after_stall": "fails until the mend of the uplink output FIFO read order",
    "dl_fifo_no_idle_at_gaps": "fails until the mend of the downlink output FIFO read stage",
    "dl_commit_beside_held_ul": "fails until the mend of downlink commits behind a held uplink "
                                "commit",
    "dl_srs_symbol_beside_held_ul": "fails until the mend of downlink commits behind a held "
                                    "uplink commit",
    "wlat_max_saturates": "fails until the mend of the WLAT_MAX wrap",
}

CASES = [pytest.param(name, cfg, marks=[pytest.mark.build(cfg),
                                        pytest.mark.xfail(strict=True, reason=reason)],
                      id=f"{name}-{cfg}")
         for cfg in ("CFG_REDUCED", "CFG_DEFAULT") for name, reason in REASONS.items()]


@pytest.mark.parametrize("name, cfg", CASES)
def test_top_drain_commit(request, name, cfg):
    run_tdd(request, f"{name}_{cfg.lower()}", [name], module="top_drain_commit_cocotb")
