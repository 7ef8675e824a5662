"""The uplink occurrence whose first beat releases the held publication of its own group, on the
build that OLM_CFG names."""

import cocotb

from olm_model.structs import SC_PER_GROUP

from top_cocotb import SYMBOL_GAP, finish, record, registers, require, start
from top_prefetch_cocotb import Publications, expect_held_release, held_second_dmrs
from top_spec_probe_cocotb import expect_ul
from top_tdd_cocotb import first_cycles

GROUP = 1
RELEASE_LATENCY_MAX = 8


async def released_by_own_group(dut, slot, spacing):
    """N_PRB 8, group 1 with DMRS in symbols 2 and 7 and group 0 in symbol 2 alone. The CE of
    group 1 in symbol 7 comes while the reader is in symbol 2, so its publication is held. Symbol
    7 follows long after, its group 0 (P) cut to spacing cycles, and the first beat of group 1
    (O) releases the hold. O needs the version of symbol 2, which was loaded before the release,
    and group 1 of symbol 8 needs the released one."""
    env = await start(dut)
    watch = Publications(dut)
    env.components.append(watch)
    up, ce = await held_second_dmrs(env, slot, slot)
    p_start = ce[-1].at + SYMBOL_GAP
    pairs = spacing // 2
    up.data(slot, 7, p_start, subcarriers=list(range(pairs)) + list(range(48, 96)))
    up.data(slot, 8, p_start + SYMBOL_GAP)
    model, report, errors = await finish(env)

    first = first_cycles(env.ul)
    p_at, o_at = first[(slot, 7, 0)], first[(slot, 7, GROUP)]
    if o_at - p_at != spacing:
        errors.append(f"P at {p_at}, O at {o_at}, wanted {spacing} cycles apart")

    # the publication that O's first beat releases, seen at pub_valid
    new = watch.of(GROUP, 0, env.cycle, (slot, 1))
    offset = new[0][0] - o_at if len(new) == 1 else None
    dut._log.info("O at %d, publications of group %d version (%d, 1): %s, %s cycles after O",
                  o_at, GROUP, slot, new, offset)
    record(f"release_own_group_{spacing}", {"o_at": o_at, "publications": new,
                                            "offset": offset})
    if offset is None:
        errors.append(f"group {GROUP} version ({slot}, 1) published {new}, wanted once")
    elif not 0 <= offset <= RELEASE_LATENCY_MAX:
        errors.append(f"the release published {offset} cycles after the releasing beat, wanted "
                      f"at most {RELEASE_LATENCY_MAX}")

    # the hold and the outcomes, as the model sees the stimulus
    expect_held_release(model, slot, o_at, "O", errors)
    planned = {(occ.slot, occ.symbol, occ.group): occ for occ in model.occurrences}
    for key in ((slot, 7, GROUP), (slot, 8, GROUP)):
        occ = planned.get(key)
        if occ is None or occ.outcome != "weights":
            errors.append(f"model: {key} {occ and occ.outcome} ({occ and occ.reason}), the rule "
                          f"gives weights")

    expect_ul(env, {(slot, 7, 0): (slot, 0), (slot, 7, GROUP): (slot, 0),
                    (slot, 8, 0): (slot, 0), (slot, 8, GROUP): (slot, 1)}, errors)
    await registers(env, model, report, ["MISSING_CNT", "TIMEOUT_CNT", "UL_FRAMING_CNT",
                                         "UL_LENGTH_CNT"], errors)
    require(errors)


@cocotb.test(timeout_time=100, timeout_unit="ms")
async def release_own_group_24(dut):
    """O begins 24 cycles after P, the shortest spacing at which the rule loads it."""
    await released_by_own_group(dut, 6500, 24)


@cocotb.test(timeout_time=100, timeout_unit="ms")
async def release_own_group_whole(dut):
    """P is the whole group 0, so O begins 96 cycles after it."""
    await released_by_own_group(dut, 6510, 2 * SC_PER_GROUP)
