import pytest

from tdd_run import run_tdd

# Uplink CE groups whose beats are spread over most of their 190 cycles, with a downlink CE group
# in every period, hold their H slots from the first beat until the job retires, about 1,650
# cycles at 16 layers. The ninth group after one then finds eight uplink groups holding slots.
SPREAD = ("an uplink CE group spread over its 190 cycles holds its H slot past the eighth "
          "group after it while downlink groups come between them, so uplink groups are "
          "dropped as NO_SLOT")

REDUCED = ["slots_full_rate", "slots_full_rate_dl_before", "slots_spacing_sweep",
           "slots_widest_two_dmrs", "slots_mixed_two_dmrs", "slots_kbest"]
DEFAULT_FAILING = {"slots_widest_two_dmrs", "slots_spacing_sweep", "slots_mixed_two_dmrs",
                   "slots_kbest", "slots_spacing_5"}
DEFAULT_RELEASE = ["slots_full_rate", "slots_full_rate_dl_before", "slots_spacing_sweep",
                   "slots_mixed_two_dmrs", "slots_kbest", "slots_spacing_4", "slots_spacing_5",
                   "slots_widest_alone", "slots_widest_after_downlink",
                   "slots_widest_after_downlink_serial"]


def case(name, cfg, release=False):
    marks = [pytest.mark.build(cfg)]
    if cfg == "CFG_DEFAULT" and name in DEFAULT_FAILING:
        marks.append(pytest.mark.xfail(strict=True, reason=SPREAD))
    if release:
        marks.append(pytest.mark.release)
    return pytest.param(name, cfg, marks=marks, id=f"{name}-{cfg}")


CASES = ([case(name, "CFG_REDUCED") for name in REDUCED]
         + [case("slots_widest_two_dmrs", "CFG_DEFAULT")]
         + [case(name, "CFG_DEFAULT", release=True) for name in DEFAULT_RELEASE])


@pytest.mark.parametrize("name, cfg", CASES)
def test_top_slots(request, name, cfg):
    run = f"{name}_{cfg.lower()}"
    run_tdd(request, run, [name], module="top_slots_cocotb")
