import cocotb

from olm_model.structs import NUM_LAYER

from tb.traffic import CE_GROUP_CYCLES
from top_cocotb import (SYMBOL_GAP, ce_drop_counts, finish, registers, require, require_weights,
                        start)
from top_dl_cocotb import plan_slot, require_dl, wlat_dl
from top_tdd_cocotb import Expect, close, configure, switch_counters, tdd_start

from tdd_traffic import WEIGHT_LATENCY, Plan

# one group of 4 PRBs, so that a gate-level simulation finishes in minutes
N_PRB = 4

# the S, U and D slots of a DDDSU frame, the refresh falling in symbol 3 of the D slot
S_SLOT, U_SLOT, D_SLOT = 600, 601, 602
DL_SWITCH = 4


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


@cocotb.test(timeout_time=30, timeout_unit="ms")
async def gate_tdd(dut):
    """The SRS of symbol 12 of the S slot is promoted at symbol 0 of the D slot, and the SRS of
    symbol 13 of the U slot, counted after that symbol, takes over at symbol 3."""
    env = await tdd_start(dut, "gate_tdd", 100_000)
    await configure(env, N_PRB, switch=DL_SWITCH)
    plan = Plan(env, N_PRB, seed=5101)
    plan.plan(S_SLOT, NUM_LAYER, NUM_LAYER, dmrs=[12], srs=[12])
    plan.plan(U_SLOT, NUM_LAYER, NUM_LAYER, srs=[13])
    plan.plan(D_SLOT, NUM_LAYER, NUM_LAYER)
    older, newer = (S_SLOT, 12), (U_SLOT, 13)
    expect = Expect(plan)
    await plan.program(S_SLOT)
    plan.start(env.cycle + 20)

    # special slot, before any version
    plan.dl(S_SLOT, 0)
    plan.ul(S_SLOT, 12)
    plan.ce(0, S_SLOT, 12)
    plan.ce(1, S_SLOT, 12)
    expect.downlink(S_SLOT, 0, 0, "missing")
    expect.uplink(S_SLOT, 12, 0, "missing")

    # uplink with the DMRS weights
    plan.ready(WEIGHT_LATENCY)
    plan.ul(S_SLOT, 13)
    plan.ul(U_SLOT, 13)
    expect.uplink(S_SLOT, 13, 0, (S_SLOT, 0), 12)
    expect.uplink(U_SLOT, 13, 0, (S_SLOT, 0), 12)

    # D slot: the older version, then the newer one from symbol 3
    plan.dl(D_SLOT, 0)
    plan.ce(1, U_SLOT, 13)
    plan.dl(D_SLOT, 1)
    plan.dl(D_SLOT, 2)
    plan.ready(WEIGHT_LATENCY)
    plan.dl(D_SLOT, 3)
    plan.dl(D_SLOT, 4)
    for symbol in range(5):
        expect.downlink(D_SLOT, symbol, 0, older if symbol < 3 else newer)
    await plan.run()

    model, report, errors = await close(env, plan, expect, wait=200)
    certain = expect.certain_dl(env)
    if certain != set(expect.dl):
        errors.append(f"test setup: outcomes left open {sorted(set(expect.dl) - certain)}")
    await switch_counters(env, model, 2, 0, errors)
    for name, wanted in (("SWAP_CNT", 3), ("CARRY_CNT", 0)):
        value = await env.regs.read(name)
        if value != wanted:
            errors.append(f"{name} reads {value}, expected {wanted}")
    await registers(env, model, report, ["DL_MISSING_CNT", "MISSING_CNT", "DL_FRAMING_CNT",
                                         "UL_FRAMING_CNT", "RETIRE_UL_CNT", "RETIRE_DL_CNT",
                                         "STATUS"], errors)
    await ce_drop_counts(env, errors, {}, {})
    await wlat_dl(env, errors, "gate_tdd_wlat_dl_max")
    require(errors)
