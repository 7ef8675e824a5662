"""Release of a held uplink publication by a higher group of its DMRS symbol, on the build that
OLM_CFG names."""

import cocotb

from olm_model.top import COMMIT_CYCLES, PUB_LEAD, WEIGHT_LATENCY

from tb.scenario import Uplink
from tb.traffic import CE_GROUP_CYCLES, SC_PER_GROUP
from top_cocotb import finish, fit, registers, require, require_weights, start
from top_spec_probe_cocotb import expect_ul
from top_tdd_cocotb import first_cycles

SLOT = 6400
GROUP = 1
HOLD_TIMEOUT = 2400


@cocotb.test(timeout_time=100, timeout_unit="ms")
async def hold_released_by_a_jump(dut):
    """N_PRB 12, group 1 with DMRS in symbols 2 and 7, groups 0 and 2 in symbol 2 alone. The CE
    of group 1 in symbol 7 comes while the reader is in symbol 2, so its publication is held.
    Symbol 7 then sends group 0 and jumps to group 2, and the first beat of group 2 releases the
    hold 2,200 cycles after that CE, inside HOLD_TIMEOUT. Symbol 8 follows 2,300 cycles later
    and its group 1 uses the new version. Held on to symbol 8 instead, the publication would have
    been discarded."""
    env = await start(dut)
    await env.configure(n_prb=12, hold_timeout=HOLD_TIMEOUT)
    up = Uplink(env, 12, seed=6401)
    up.plan(SLOT, layers=fit([2, 2, 2]), dmrs=[[2], [2, 7], [2]])
    await up.program(SLOT)
    base = env.cycle + 20
    up.data(SLOT, 2, base)
    up.ce(SLOT, 2, base + 10)
    ce = up.ce(SLOT, 7, base + 10 + 3 * CE_GROUP_CYCLES + 200, groups=[GROUP])
    ce_last = ce[-1].at
    jump_at = ce_last + WEIGHT_LATENCY + 200
    lower = list(range(GROUP * SC_PER_GROUP))
    higher = list(range((GROUP + 1) * SC_PER_GROUP, 3 * SC_PER_GROUP))
    up.data(SLOT, 7, jump_at - 2 * len(lower), subcarriers=lower + higher)
    up.data(SLOT, 8, jump_at + 2300)
    model, report, errors = await finish(env)

    first = first_cycles(env.ul)
    jump = first[(SLOT, 7, GROUP + 1)]
    later = first[(SLOT, 8, GROUP)]
    dut._log.info("CE last beat %d, jump %d, symbol 8 group %d at %d", ce_last, jump, GROUP,
                  later)
    if jump != jump_at or (SLOT, 7, GROUP) in first:
        errors.append(f"symbol 7: group {GROUP + 1} at {jump}, wanted {jump_at} with no beat of "
                      f"group {GROUP}")

    # the model's release, and the rule's loaded outcome one symbol later
    jobs = [job for job in model.jobs if job.group == GROUP and job.version.key() == (SLOT, 1)]
    if len(jobs) != 1 or jobs[0].release != jump or jobs[0].state != "published":
        errors.append(f"model: group {GROUP} version ({SLOT}, 1) jobs "
                      f"{[(job.cycle_last, job.release, job.state) for job in jobs]}, wanted one "
                      f"released and published at the jump")
    elif later < jobs[0].publish_by + PUB_LEAD or jobs[0].publish_by != jump + COMMIT_CYCLES:
        errors.append(f"model: publication bound {jobs[0].publish_by}, symbol 8 at {later}")
    require_weights(model, {(SLOT, 8)}, errors)
    expect_ul(env, {(SLOT, 7, 0): (SLOT, 0), (SLOT, 8, 0): (SLOT, 0),
                    (SLOT, 8, GROUP): (SLOT, 1), (SLOT, 8, 2): (SLOT, 0)}, errors)
    await registers(env, model, report, ["TIMEOUT_CNT", "MISSING_CNT", "UL_FRAMING_CNT",
                                         "UL_LENGTH_CNT", "STATUS"], errors)
    require(errors)
