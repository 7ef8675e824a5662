import cocotb

from olm_model.structs import NUM_LAYER

from tb.traffic import CE_GROUP_CYCLES
from top_cocotb import (SYMBOL_GAP, ce_drop_counts, finish, registers, require, require_weights,
                        start)
from top_dl_cocotb import plan_slot, require_dl, wlat_dl

# one group of 4 PRBs, so that a gate-level simulation finishes in minutes
N_PRB = 4


@cocotb.test(timeout_time=30, timeout_unit="ms")
async def gate_mixed(dut):
    env = await start(dut)
    await env.configure(n_prb=N_PRB, dl_switch=1)
    slot = 5000
    up, down = await plan_slot(env, N_PRB, slot, NUM_LAYER, [1], seed=5001, ul_layers=NUM_LAYER,
                               dmrs=[1])

    # symbol 0 of both directions before any estimate, then the DMRS and SRS estimates
    base = env.cycle + 20
    up.data(slot, 0, base)
    down.data(slot, 0, base + 3)
    up.ce(slot, 1, base + 300)
    down.ce(slot, 1, base + 300 + CE_GROUP_CYCLES)

    # two symbols of each direction with weights
    t = base + 300 + 2 * CE_GROUP_CYCLES + SYMBOL_GAP
    up.data(slot, 2, t)
    down.data(slot, 2, t + 3)
    up.data(slot, 3, t + 300)
    down.data(slot, 3, t + 303)

    model, report, errors = await finish(env)
    require_weights(model, {(slot, 2), (slot, 3)}, errors)
    require_dl(model, {(slot, 0)}, errors, "missing")
    require_dl(model, {(slot, 2), (slot, 3)}, errors, "weights", version=(slot, 1))
    if not report.matched:
        errors.append("no m_ul_layer beat")
    await registers(env, model, report, ["MISSING_CNT", "DL_MISSING_CNT", "UL_SAT_CNT",
                                         "DL_SAT_CNT", "RETIRE_UL_CNT", "RETIRE_DL_CNT",
                                         "STATUS"], errors)
    await ce_drop_counts(env, errors, {})
    await wlat_dl(env, errors, "gate_mixed_wlat_dl_max")
    require(errors)
