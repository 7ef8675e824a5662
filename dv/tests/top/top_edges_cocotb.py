import cocotb

from top_cocotb import finish, registers, require, start
from top_prefetch_cocotb import extra_beat, loaded_slot
from top_spec_probe_cocotb import expect_ul, reads_as
from top_tdd_cocotb import first_cycles, ul_seen

# a slot with no table, so that its beats have a layer count of 0
OLD_SLOT = 5000


@cocotb.test(timeout_time=100, timeout_unit="ms")
async def zero_layer_beat_before_own_group(dut):
    """N_PRB 8. In symbols 4 and 5, group 0 is followed by a lone half-0 beat of group 1 from a
    slot without a table, and group 1 of the symbol comes 1 or 2 cycles after that beat. Group 1
    after the zero-layer occurrence may be detected or missing, the model must leave it open,
    and every group 0 after a whole group 1 must use its weights."""
    env = await start(dut)
    slot = 6400
    gaps = {4: 1, 5: 2}
    up, t = await loaded_slot(env, 8, slot, seed=6401)
    beats = up.data(slot, 3, t)
    at = beats[-1].at + 1
    for symbol, gap in gaps.items():
        beats = up.data(slot, symbol, at, subcarriers=list(range(48)), last_on_end=False)
        lone = beats[-1].at + 1
        env.ul.extend([extra_beat(OLD_SLOT, symbol, 48, 0, lone)])
        beats = up.data(slot, symbol, lone + gap, subcarriers=list(range(48, 96)))
        at = beats[-1].at + 1
    up.data(slot, 6, at)
    model, report, errors = await finish(env)

    # stimulus as placed at the ports
    first = first_cycles(env.ul)
    for symbol, gap in gaps.items():
        if first[(slot, symbol, 1)] - first[(OLD_SLOT, symbol, 1)] != gap:
            errors.append(f"symbol {symbol}: the zero-layer beat is not {gap} cycles before "
                          f"group 1")
    if any(beat.user["slot"] == OLD_SLOT for beat in env.monitor.beats):
        errors.append(f"an output of slot {OLD_SLOT}, whose beats were all lone")

    # the occurrences that the loaded rule decides
    wanted = {(slot, symbol, group): (slot, 0) for symbol in (3, 4, 5, 6) for group in (0, 1)
              if (symbol, group) not in ((4, 1), (5, 1))}
    expect_ul(env, wanted, errors)
    seen = ul_seen(env)
    for occ in model.occurrences:
        key = (occ.slot, occ.symbol, occ.group)
        if key[0] == OLD_SLOT and occ.outcome != "zero":
            errors.append(f"model: the beat of symbol {occ.symbol} in slot {OLD_SLOT} is "
                          f"{occ.outcome}")
        if key[0] == slot and key[1] in gaps and key[2] == 1:
            dut._log.info("group 1 of symbol %d, %d cycles after the zero-layer beat: %s, the "
                          "model gives %s", key[1], gaps[key[1]], seen.get(key), occ.outcome)
            if occ.outcome != "either":
                errors.append(f"model: group 1 of symbol {key[1]} is {occ.outcome} "
                              f"({occ.reason}), the rules leave it open")

    # each lone beat is two framing errors and lengthens its symbol by one beat
    await registers(env, model, report, ["MISSING_CNT", "UL_FRAMING_CNT", "UL_LENGTH_CNT",
                                         "UL_LONE_CNT"], errors)
    await reads_as(env, "UL_LONE_CNT", len(gaps), errors)
    await reads_as(env, "UL_FRAMING_CNT", 2 * len(gaps), errors)
    await reads_as(env, "UL_LENGTH_CNT", len(gaps), errors)
    require(errors)
