import random

import cocotb
import numpy as np

from olm_model import reference
from olm_model.formats import ufloat16_decode
from olm_model.structs import (ANT_PER_BEAT, MAX_GROUP, NUM_LAYER, OUT_FIFO_DEPTH, PRB_PER_GROUP,
                               SC_PER_PRB)
from olm_model.top import CE_CAUSES, DL_H_SLOTS, H_SLOTS, SOFT_RST_CYCLES

from tb.drivers import Beat
from tb.monitor import ReadyPattern
from tb.scenario import Downlink, Uplink
from tb.streams import unpack_samples
from tb.traffic import CE_GROUP_CYCLES, dl_user
from top_cocotb import (OUT_UNIT, SYMBOL_GAP, ce_drop_counts, finish, fit, model_drops, read_at,
                        record, registers, require, soft_reset_at, start)

DL_SPACING = 2
DL_COUNTERS = ["DL_MISSING_CNT", "DL_FRAMING_CNT", "DL_OVERFLOW_CNT", "DL_DROP_CNT", "DL_SAT_CNT",
               "STATUS"]


async def plan_slot(env, n_prb, slot, dl_layers, srs, seed, ul_layers=0, dmrs=(), kinds=None,
                    program=True):
    """One allocation table for both directions; the uplink part may be empty."""
    up = Uplink(env, n_prb, seed=seed)
    entries = up.plan(slot, layers=ul_layers, dmrs=[list(dmrs)] * up.groups)
    down = Downlink(env, n_prb, seed=seed + 1)
    down.plan(slot, dl_layers, srs, entries=entries, kinds=kinds)
    if program:
        await up.program(slot)
    return up, down


def open_slot(up, slot, at, subcarriers=48):
    """A short uplink symbol, whose first beat makes the slot's table active."""
    return up.data(slot, 0, at, subcarriers=list(range(min(subcarriers, up.traffic.subcarriers))))


async def slot_with_weights(env, n_prb, slot, dl_layers, srs, seed):
    """A table for both directions, a short uplink symbol that opens the slot and the downlink CE
    of the first SRS symbol. Returns the cycle from which the downlink symbols that use the
    group's weights may start."""
    up, down = await plan_slot(env, n_prb, slot, dl_layers, srs, seed=seed)
    base = env.cycle + 20
    open_slot(up, slot, base)
    down.ce(slot, srs[0], base + 60)
    return up, down, base + 60 + 2 * CE_GROUP_CYCLES + SYMBOL_GAP


def require_dl(model, positions, errors, outcome="weights", version=None):
    """Every downlink occurrence at the given (slot, symbol) positions must have this outcome,
    and with weights the version of the given SRS (slot, symbol)."""
    found = False
    for occ in model.dl_occurrences:
        if (occ.slot, occ.symbol) not in positions or occ.outcome == "zero":
            continue
        found = True
        if occ.outcome != outcome:
            errors.append(f"downlink slot {occ.slot} symbol {occ.symbol} group {occ.group}: the "
                          f"model gives '{occ.outcome}' ({occ.reason}), the test needs {outcome}")
        elif version is not None and outcome == "weights":
            tag = occ.candidates[0].tag
            if tag != tuple(version):
                errors.append(f"downlink slot {occ.slot} symbol {occ.symbol} group {occ.group}: "
                              f"version {tag}, the test needs {tuple(version)}")
    if not found:
        errors.append(f"no downlink occurrence at {sorted(positions)}")


async def wlat_dl(env, errors, name):
    latency = await env.regs.read("WLAT_DL_MAX")
    record(name, latency)
    if not latency:
        errors.append("WLAT_DL_MAX is 0 after retired downlink jobs")
    return latency


# registers

@cocotb.test(timeout_time=20, timeout_unit="ms")
async def dl_registers(dut):
    env = await start(dut)
    regs = env.regs
    errors = []
    for name in ("WLAT_DL_MAX", "DL_OV_INFO", "DL_FIFO_FIRST", "DL_FIFO_LAST", "DL_FRAMING_CNT",
                 "DL_OVERFLOW_CNT", "DL_MISSING_CNT", "DL_SAT_CNT", "DL_FIFO_DROP_CNT",
                 "DL_INFLIGHT", "DL_POWER", "RETIRE_DL_CNT"):
        value = await regs.read(name)
        if value != regs.map.reset(name):
            errors.append(f"{name} resets to {value:#x}, expected {regs.map.reset(name):#x}")
    for value, wanted in ((0, 0), (7, 7), (H_SLOTS, H_SLOTS), (H_SLOTS + 1, H_SLOTS),
                          (31, H_SLOTS)):
        await regs.write("DL_INFLIGHT", value)
        read = await regs.read("DL_INFLIGHT")
        if read != wanted:
            errors.append(f"DL_INFLIGHT write {value} reads {read}, expected {wanted}")
    await regs.write("DL_POWER", 0xFFFF7C00)
    if await regs.read("DL_POWER") != 0x7C00:
        errors.append("DL_POWER does not keep bits 15 to 0 alone")

    # a layer beat while ENABLE is 0 sets STATUS.DL_DROP and its irq
    await regs.write("IRQ_EN", 1 << 5)
    env.dl.send(Beat(0, dl_user(1, 0, 0), False, env.cycle + 2))
    await env.cycles(6)
    if int(dut.irq.value) != 1 or await regs.read("DL_DROP_CNT") != 1:
        errors.append("DL_DROP not counted or irq low")
    await regs.write("STATUS", 1 << 5)
    await regs.write("DL_DROP_CNT", 0)
    await env.cycles(2)
    if await regs.read("STATUS") or await regs.read("DL_DROP_CNT") or int(dut.irq.value):
        errors.append("STATUS.DL_DROP, DL_DROP_CNT or irq not cleared")
    require(errors + env.protocol_errors())


# normal operation

@cocotb.test(timeout_time=30, timeout_unit="ms")
async def dl_smoke(dut):
    env = await start(dut)
    n_prb = 8
    await env.configure(n_prb=n_prb)
    slot = 3000
    up, down = await plan_slot(env, n_prb, slot, fit([16, 4]), [1], seed=3001)
    base = env.cycle + 20
    open_slot(up, slot, base)
    down.data(slot, 0, base + 60)
    down.ce(slot, 1, base + 300)
    t = base + 300 + 2 * CE_GROUP_CYCLES + SYMBOL_GAP
    # with DL_SWITCH at its reset value of 4 the SRS of symbol 1 is used from symbol 5
    down.data(slot, 2, t)
    down.data(slot, 5, t + 300)
    down.data(slot, 6, t + 600)
    model, report, errors = await finish(env)
    require_dl(model, {(slot, 0), (slot, 2)}, errors, "missing")
    require_dl(model, {(slot, 5), (slot, 6)}, errors, "weights", version=(slot, 1))
    if await env.regs.read("DL_SWITCH") != 4:
        errors.append("DL_SWITCH does not read its reset value of 4")
    await registers(env, model, report, DL_COUNTERS + ["RETIRE_DL_CNT", "DL_PROMOTE_CNT",
                                                      "DL_CANCEL_CNT"], errors)
    await ce_drop_counts(env, errors, {})
    await wlat_dl(env, errors, "dl_smoke_wlat_dl_max")
    require(errors)


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def dl_layer_counts(dut):
    env = await start(dut)
    n_prb = 32
    await env.configure(n_prb=n_prb, dl_switch=1)
    plans = {3100: [1, 9, 0, NUM_LAYER, 2, 11, 4, 12], 3101: [13, 3, 15, 5, 0, 7, 14, 6]}
    base = env.cycle
    for slot, layers in plans.items():
        up, down = await plan_slot(env, n_prb, slot, layers, [0], seed=slot)
        base = max(env.cycle + 20, base)
        open_slot(up, slot, base)
        down.ce(slot, 0, base + 60)
        t = base + 60 + 8 * CE_GROUP_CYCLES + SYMBOL_GAP
        down.data(slot, 1, t)
        down.data(slot, 2, t + 800)
        base = t + 1800
        await env.until(base - 400)
    model, report, errors = await finish(env)
    require_dl(model, {(3100, 1), (3100, 2)}, errors, "weights", version=(3100, 0))
    require_dl(model, {(3101, 1), (3101, 2)}, errors, "weights", version=(3101, 0))
    seen = {occ.layers for occ in model.dl_occurrences if occ.outcome == "weights"}
    zero = [occ for occ in model.dl_occurrences if occ.outcome == "zero"]
    if seen != set(range(1, NUM_LAYER + 1)) - {8, 10} or len(zero) != 4:
        errors.append(f"cover: layer counts with weights {sorted(seen)}, {len(zero)} zero occurrences")
    await registers(env, model, report, DL_COUNTERS + ["RETIRE_DL_CNT"], errors)
    await ce_drop_counts(env, errors, {}, {"LENGTH": 2})
    require(errors)


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def dl_partial_273(dut):
    env = await start(dut)
    n_prb = 273
    await env.configure(n_prb=n_prb, dl_switch=1)
    slot = 3200
    last_group = MAX_GROUP - 1
    subcarriers = SC_PER_PRB * n_prb
    up, down = await plan_slot(env, n_prb, slot, fit([3] * last_group + [5]), [1], seed=3201)
    base = env.cycle + 20
    open_slot(up, slot, base)
    with_weights = [0, last_group - 2, last_group - 1, last_group]
    down.ce(slot, 1, base + 120, groups=with_weights)
    t = base + 120 + 4 * CE_GROUP_CYCLES + SYMBOL_GAP
    # symbol 3 follows symbol 2 without a gap, so group 0 starts 24 cycles after the first beat
    # of the partial group, which is just far enough for it to fetch
    down.data(slot, 2, t)
    down.data(slot, 3, t + subcarriers * DL_SPACING)
    model, report, errors = await finish(env)
    occurrences = [occ for occ in model.dl_occurrences if occ.symbol == 2]
    if len(occurrences) != MAX_GROUP or len(occurrences[-1].outputs) != 2 * SC_PER_PRB:
        errors.append(f"model: {len(occurrences)} occurrences, the last with "
                      f"{len(occurrences[-1].outputs) // 2} subcarriers")
    for occ in occurrences:
        wanted = "weights" if occ.group in with_weights else "missing"
        if occ.outcome != wanted:
            errors.append(f"model: symbol 2 group {occ.group} is {occ.outcome}")
    last = [beat.key for beat in env.dl_monitor.beats if beat.last]
    if last != [(slot, 2, subcarriers - 1, 1), (slot, 3, subcarriers - 1, 1)]:
        errors.append(f"m_dl_ant tlast on {last}")
    first = next(occ for occ in model.dl_occurrences if occ.symbol == 3)
    if not first.fetch or first.outcome != "weights":
        errors.append(f"model: group 0 after the partial group is {first.outcome}")
    await registers(env, model, report, ["DL_FRAMING_CNT", "DL_OVERFLOW_CNT", "DL_MISSING_CNT"],
                    errors)
    require(errors)


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def dl_accuracy_hard_classes(dut):
    env = await start(dut)
    n_prb = 64
    await env.configure(n_prb=n_prb, dl_switch=1)
    slot = 3250
    kinds = ["colocated", "colocated_spread", "rayleigh_spread", "los_spread"] * 4
    up, down = await plan_slot(env, n_prb, slot, fit([16] * 4 + [12] * 4 + [8] * 4 + [2] * 4),
                               [0], seed=3251, kinds=kinds)
    base = env.cycle + 20
    open_slot(up, slot, base)
    # twice the CE group period, so that no group can find the downlink H slots taken
    period = 2 * CE_GROUP_CYCLES
    down.ce(slot, 0, base + 60, period=period)
    down.data(slot, 1, base + 60 + down.groups * period + SYMBOL_GAP)
    model, report, errors = await finish(env)
    require_dl(model, {(slot, 1)}, errors, "weights", version=(slot, 0))
    power = ufloat16_decode(await env.regs.read("DL_POWER")) / OUT_UNIT ** 2
    results = dl_error_vectors(env, model, down, slot, 0, 1, power, errors)
    dut._log.info(f"error vector per group (worst antenna, dB): {results}")
    record("dl_accuracy_hard_classes_db", results)
    require(errors)


def dl_error_vectors(env, model, down, slot, srs, symbol, power, errors, limit=-40.0):
    """Error vector of each group's precoded antennas in one symbol against the float64 RZF
    precoder of its channel estimate, scaled to power at its strongest antenna, as (group,
    class, layers, dB of the worst antenna)."""
    results = []
    by_key = {beat.key: beat for beat in env.dl_monitor.beats}
    for occ in model.dl_occurrences:
        if (occ.slot, occ.symbol) != (slot, symbol) or occ.outcome == "zero":
            continue
        chan = down.slots[slot]["chans"][(srs, occ.group)]
        layers = occ.layers
        precoded, symbols = [], []
        for exp in occ.outputs[1::2]:
            halves = [by_key.get(exp.key[:3] + (half,)) for half in (0, 1)]
            if None in halves:
                continue
            antennas = [unpack_samples(beat.data, ANT_PER_BEAT) for beat in halves]
            precoded.append(np.concatenate([re + 1j * im for re, im in antennas]))
            symbols.append((exp.s_re + 1j * exp.s_im)[:layers])
        if not precoded:
            errors.append(f"no m_dl_ant beats of group {occ.group}")
            continue
        expected = reference.precode(chan.h_int.T, chan.nvar_value, power, np.array(symbols))
        error = float(np.max(reference.error_db(np.array(precoded), expected, axis=0)))
        results.append((occ.group, chan.kind, layers, round(error, 1)))
        if error > limit:
            errors.append(f"group {occ.group} ({chan.kind}, {layers} layers): {error:.1f} dB")
    if not results:
        errors.append(f"no downlink group of slot {slot} symbol {symbol} to measure")
    return results


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def dl_rank_deficient(dut):
    env = await start(dut)
    n_prb = 16
    threshold = (1 << 23) // 100
    # half the default antenna power, so the power scale differs from the other tests
    await env.configure(n_prb=n_prb, pivot=threshold, dl_power=0x7C00, dl_switch=1)
    slot = 3300
    kinds = ["rank_deficient", "rayleigh", "rank_deficient", "colocated"]
    up, down = await plan_slot(env, n_prb, slot, [NUM_LAYER, NUM_LAYER, 4, 8], [1, 5], seed=3301, kinds=kinds)
    base = env.cycle + 20
    open_slot(up, slot, base)
    down.ce(slot, 1, base + 60)
    t = base + 60 + 4 * CE_GROUP_CYCLES + SYMBOL_GAP
    down.data(slot, 2, t)
    await env.until(t + 400)

    # with the skip policy the flagged jobs load nothing, so their groups are missing from the
    # activation of the discarded version
    await env.regs.write("PIVOT", threshold | 1 << 31)
    base = env.cycle + 20
    down.ce(slot, 5, base)
    t = base + 4 * CE_GROUP_CYCLES + SYMBOL_GAP
    down.data(slot, 6, t)
    model, report, errors = await finish(env, wait=200)
    flagged = {(job.symbol, job.group) for job in model.dl_jobs if job.result["pivot_flag"]}
    dut._log.info(f"downlink jobs with a pivot flag: {sorted(flagged)}")
    if (1, 0) not in flagged or (1, 1) in flagged:
        errors.append(f"model: pivot flags {sorted(flagged)}, expected group 0 and not group 1")
    require_dl(model, {(slot, 2)}, errors, "weights", version=(slot, 1))
    for occ in model.dl_occurrences:
        if occ.symbol != 6:
            continue
        wanted = "missing" if (5, occ.group) in flagged else "weights"
        if occ.outcome != wanted or (wanted == "weights"
                                     and occ.candidates[0].tag != (slot, 5)):
            errors.append(f"model: symbol 6 group {occ.group} is {occ.outcome}, expected {wanted}")
    info = await env.regs.read("PIVOT_INFO")
    if not info >> 15 & 1 or (5, info & 0x7F) not in flagged:
        errors.append(f"PIVOT_INFO {info:#x}, expected a flagged downlink group")
    await registers(env, model, report, ["PIVOT_CNT", "DL_MISSING_CNT", "RETIRE_DL_CNT",
                                         "PIVOT_INFO"], errors)
    require(errors)


# backpressure, overflow and framing

@cocotb.test(timeout_time=60, timeout_unit="ms")
async def dl_output_stall(dut):
    pattern = ReadyPattern()
    env = await start(dut, dl_pattern=pattern)
    n_prb = 12
    await env.configure(n_prb=n_prb, dl_switch=1)
    slot = 3400
    up, down = await plan_slot(env, n_prb, slot, fit([16, 12, 16]), [0], seed=3401)
    base = env.cycle + 20
    open_slot(up, slot, base)
    down.ce(slot, 0, base + 60)
    t = base + 60 + 3 * CE_GROUP_CYCLES + SYMBOL_GAP
    await env.until(t - 10)
    before = len(env.dl_monitor.beats)

    # layers keep streaming while m_dl_ant is stalled for 6,000 cycles
    stall_start = env.cycle + 1
    pattern.stall(stall_start, stall_start + 6000)
    for index, symbol in enumerate(range(1, 6)):
        down.data(slot, symbol, t + index * 320)
    down.data(slot, 6, stall_start + 6000)
    down.data(slot, 7, stall_start + 6400)
    await env.until(stall_start + 6000)
    model, report, errors = await finish(env, dl_fifo_gaps=1, dl_latency=False)
    dl = env.dl_report
    gaps = [gap for gap in dl.gaps if gap.fifo]
    if len(gaps) != 1:
        errors.append(f"expected one run of dropped subcarriers, got {[(g.start, g.size) for g in dl.gaps]}")
    else:
        gap = gaps[0]
        kept = gap.start - before
        record("dl_fifo_kept_during_stall", kept)
        if kept != OUT_FIFO_DEPTH:
            errors.append(f"{kept} m_dl_ant beats kept during the stall, expected "
                          f"{OUT_FIFO_DEPTH}")
        position = (lambda e: e.slot | e.symbol << 16 | e.subc << 20)
        for name, exp in (("DL_FIFO_FIRST", model.dl_expected[gap.start]),
                          ("DL_FIFO_LAST", model.dl_expected[gap.stop - 1])):
            value = await env.regs.read(name)
            if value != position(exp):
                errors.append(f"{name} {value:#010x}, expected {position(exp):#010x} {exp.key[:3]}")
    require_dl(model, {(slot, s) for s in range(1, 8)}, errors, "weights", version=(slot, 0))
    await registers(env, model, report, ["DL_FIFO_DROP_CNT", "DL_SAT_CNT", "STATUS",
                                         "DL_OVERFLOW_CNT"], errors)
    require(errors)


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def dl_early_beats(dut):
    env = await start(dut)
    n_prb = 8
    await env.configure(n_prb=n_prb, dl_switch=1)
    slot = 3500
    up, down, t = await slot_with_weights(env, n_prb, slot, [6, 14], [0], 3501)

    # beat 10 and the first beat of group 1 come one cycle after the beat before them
    beats = down.data(slot, 1, t, early=(10, 48))
    # symbol 2 at one beat per cycle loses every second beat
    down.data(slot, 2, beats[-1].at + 100, spacing=1)
    down.data(slot, 3, beats[-1].at + 400)
    model, report, errors = await finish(env)
    lost = await env.regs.read("DL_OVERFLOW_CNT")
    if lost != 2 + 48:
        errors.append(f"DL_OVERFLOW_CNT {lost}, expected 50")
    info = await env.regs.read("DL_OV_INFO")
    wanted = slot | 2 << 16 | 95 << 20
    if info != wanted:
        errors.append(f"DL_OV_INFO {info:#010x}, expected {wanted:#010x} (symbol 2 subcarrier 95)")
    occ = next(o for o in model.dl_occurrences if (o.symbol, o.group) == (1, 1))
    if occ.outputs[0].subc != 49 or occ.outcome != "weights":
        errors.append(f"model: group 1 of symbol 1 starts at {occ.outputs[0].subc}, {occ.outcome}")
    # at one beat per cycle every second beat is lost, so the groups of symbol 2 still start 48
    # cycles apart and fetch
    require_dl(model, {(slot, 1), (slot, 2), (slot, 3)}, errors, "weights", version=(slot, 0))
    await registers(env, model, report, DL_COUNTERS, errors)
    require(errors)


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def dl_jump_and_short_symbol(dut):
    env = await start(dut)
    n_prb = 12
    await env.configure(n_prb=n_prb, dl_switch=1)
    slot = 3600
    up, down = await plan_slot(env, n_prb, slot, [NUM_LAYER, 8, 12], [0], seed=3601)
    base = env.cycle + 20
    open_slot(up, slot, base)
    down.ce(slot, 0, base + 60)
    t = base + 60 + 3 * CE_GROUP_CYCLES + SYMBOL_GAP
    down.data(slot, 1, t)
    # symbol 2 jumps from group 0 into group 2 six beats after the group began, so group 2
    # starts 12 cycles after the last fetching occurrence
    down.data(slot, 2, t + 400, subcarriers=list(range(0, 6)) + list(range(100, 144)))
    # symbol 3 ends three beats into group 1, and symbol 4 follows at once
    down.data(slot, 3, t + 800, subcarriers=list(range(0, 51)))
    down.data(slot, 4, t + 800 + 2 * 51)
    down.data(slot, 5, t + 1500)
    model, report, errors = await finish(env)
    for occ in model.dl_occurrences:
        if (occ.symbol, occ.group) in ((2, 2), (4, 0)) and occ.outcome != "missing":
            errors.append(f"model: symbol {occ.symbol} group {occ.group} is {occ.outcome}")
    require_dl(model, {(slot, 1), (slot, 5)}, errors, "weights", version=(slot, 0))
    framing = await env.regs.read("DL_FRAMING_CNT")
    if framing != 2:
        errors.append(f"DL_FRAMING_CNT {framing}, expected 2 (one jump, one short symbol)")
    await registers(env, model, report, DL_COUNTERS, errors)
    require(errors)


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def dl_repeated_subcarrier(dut):
    env = await start(dut)
    n_prb = 12
    await env.configure(n_prb=n_prb, dl_switch=1)
    slot = 3650
    up, down = await plan_slot(env, n_prb, slot, [3, NUM_LAYER, 7], [0], seed=3651)
    base = env.cycle + 20
    open_slot(up, slot, base)
    down.ce(slot, 0, base + 60)
    t = base + 60 + 3 * CE_GROUP_CYCLES + SYMBOL_GAP

    # symbol 1 goes back to the first subcarrier of group 1 and later jumps inside group 2;
    # neither starts a new occurrence, so both keep the weights checked at their first beat
    order = list(range(0, 60)) + list(range(48, 110)) + list(range(124, 144))
    down.data(slot, 1, t, subcarriers=order)
    down.data(slot, 2, t + 2 * len(order) + 100)
    model, report, errors = await finish(env)
    occurrences = [(occ.group, len(occ.outputs) // 2) for occ in model.dl_occurrences
                   if occ.symbol == 1]
    if occurrences != [(0, 48), (1, 60), (2, 34)]:
        errors.append(f"model: occurrences of symbol 1 {occurrences}")
    require_dl(model, {(slot, 1), (slot, 2)}, errors, "weights", version=(slot, 0))
    framing = await env.regs.read("DL_FRAMING_CNT")
    if framing != 2:
        errors.append(f"DL_FRAMING_CNT {framing}, expected 2")
    await registers(env, model, report, DL_COUNTERS, errors)
    require(errors)


# weight versions

@cocotb.test(timeout_time=40, timeout_unit="ms")
async def dl_commit_in_group(dut):
    env = await start(dut)
    n_prb = 4
    await env.configure(n_prb=n_prb, dl_switch=1)
    slot = 3700
    up, down = await plan_slot(env, n_prb, slot, [10], [0, 2], seed=3701)
    base = env.cycle + 20
    open_slot(up, slot, base)
    down.ce(slot, 0, base + 60)
    t = base + 60 + CE_GROUP_CYCLES + SYMBOL_GAP

    # group 0 of symbol 3 streams slowly over about 2,000 cycles; the SRS of symbol 2 is counted
    # and committed while it streams, and the whole occurrence must keep the version of symbol 0
    slow = 42
    down.data(slot, 3, t, spacing=slow)
    ce = down.ce(slot, 2, t + 40)
    occurrence_end = t + 47 * slow
    down.data(slot, 4, ce[-1].at + 2000 + 400)
    model, report, errors = await finish(env)
    require_dl(model, {(slot, 3)}, errors, "weights", version=(slot, 0))
    require_dl(model, {(slot, 4)}, errors, "weights", version=(slot, 2))
    latency = await wlat_dl(env, errors, "dl_commit_in_group_wlat_dl_max")
    if ce[-1].cycle + 4 + latency >= occurrence_end:
        errors.append(f"cover: the commit retired at cycle {ce[-1].cycle + 4 + latency}, after "
                      f"the occurrence ended at {occurrence_end}")
    await registers(env, model, report, DL_COUNTERS + ["RETIRE_DL_CNT"], errors)
    require(errors)


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def dl_after_reset_and_pause(dut):
    env = await start(dut)
    n_prb = 8
    env.n_prb = n_prb
    await env.configure(n_prb=n_prb, dl_switch=1)
    slot = 3800
    up, down = await plan_slot(env, n_prb, slot, [5, NUM_LAYER], [1, 5, 9], seed=3801)
    base = env.cycle + 20
    open_slot(up, slot, base)

    # weights committed before the first downlink symbol after reset
    down.ce(slot, 1, base + 60)
    t = base + 60 + 2 * CE_GROUP_CYCLES + SYMBOL_GAP
    down.data(slot, 2, t)

    # a pause in which both groups are committed again
    ce = down.ce(slot, 5, t + 1000)
    t = ce[-1].at + SYMBOL_GAP
    down.data(slot, 6, t)
    await env.until(t + 400)

    # a soft reset, then weights committed before the next downlink symbol
    done = await soft_reset_at(env, env.cycle + 10)
    base = done + SOFT_RST_CYCLES + 20
    ce = down.ce(slot, 9, base)
    t = ce[-1].at + SYMBOL_GAP
    down.data(slot, 10, t)
    model, report, errors = await finish(env)
    require_dl(model, {(slot, 2)}, errors, "weights", version=(slot, 1))
    require_dl(model, {(slot, 6)}, errors, "weights", version=(slot, 5))
    require_dl(model, {(slot, 10)}, errors, "weights", version=(slot, 9))
    await registers(env, model, report, DL_COUNTERS, errors)
    require(errors)


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def dl_burst(dut):
    env = await start(dut)
    n_prb = H_SLOTS * PRB_PER_GROUP
    await env.configure(n_prb=n_prb, dl_switch=1)
    slot = 3900
    up, down = await plan_slot(env, n_prb, slot, 2, [1], seed=3901,
                               ul_layers=[4] + [0] * (H_SLOTS - 1), dmrs=(1,))
    base = env.cycle + 20
    open_slot(up, slot, base, subcarriers=96)
    up.data(slot, 1, base + 300)

    # a downlink group for every H slot back to back, then an uplink DMRS group
    at = base + 700
    down.ce(slot, 1, at, period=4)
    up.ce(slot, 1, at + 4 * H_SLOTS, groups=[0])
    t = at + 4 * H_SLOTS + SYMBOL_GAP
    up.data(slot, 2, t)
    down.data(slot, 2, t + 40)
    model, report, errors = await finish(env)
    for occ in model.occurrences:
        if occ.symbol == 2 and occ.group == 0 and occ.outcome != "weights":
            errors.append(f"model: uplink group 0 of symbol 2 is {occ.outcome} ({occ.reason})")
    for occ in model.dl_occurrences:
        wanted = "weights" if occ.group < DL_H_SLOTS else "missing"
        if occ.symbol == 2 and occ.outcome != wanted:
            errors.append(f"model: downlink group {occ.group} is {occ.outcome}, expected {wanted}")
    await ce_drop_counts(env, errors, {}, {"NO_SLOT": H_SLOTS - DL_H_SLOTS})
    await registers(env, model, report, ["RETIRE_DL_CNT", "RETIRE_UL_CNT", "DL_MISSING_CNT",
                                         "MISSING_CNT", "CE_DROP_INFO"], errors)
    require(errors)


# resets

@cocotb.test(timeout_time=60, timeout_unit="ms")
async def dl_rst_n_mid_traffic(dut):
    env = await start(dut)
    n_prb = 8
    await env.configure(n_prb=n_prb, dl_switch=1)
    slot = 4000
    up, down = await plan_slot(env, n_prb, slot, fit([7, 16]), [0], seed=4001)
    base = env.cycle + 20
    open_slot(up, slot, base)
    down.ce(slot, 0, base + 60)
    t = base + 60 + 2 * CE_GROUP_CYCLES + SYMBOL_GAP
    down.data(slot, 1, t)
    down.data(slot, 2, t + 300)

    # rst_n in mid-symbol while layers keep coming, an APB read in the first cycle after it
    low = t + 300 + 61
    high = low + 6
    env.reset.schedule(low, 0)
    env.reset.schedule(high, 1)
    read_at(env, high, "DL_DROP_CNT")
    await env.until(t + 300 + 200)
    errors = []
    transfer = [item for item in env.apb_monitor.transfers if item["cycle"] > high][0]
    if transfer["cycle"] != high + 3 or transfer["rdata"] != 0:
        errors.append(f"APB read after rst_n: {transfer}, expected completion at {high + 3} with 0")

    # beats from the first cycle after the reset are dropped, because ENABLE is 0
    dropped = sum(1 for beat in env.dl.sent if beat.cycle >= high + 2)
    drops = await env.regs.read("DL_DROP_CNT")
    if drops != dropped:
        errors.append(f"DL_DROP_CNT {drops} after rst_n, expected {dropped}")

    await env.configure(n_prb=n_prb, dl_switch=1)
    slot = 4002
    up, down = await plan_slot(env, n_prb, slot, fit([16, 3]), [0], seed=4003)
    base = env.cycle + 20
    open_slot(up, slot, base)
    down.data(slot, 0, base + 100)
    down.ce(slot, 0, base + 400)
    t = base + 400 + 2 * CE_GROUP_CYCLES + SYMBOL_GAP
    down.data(slot, 1, t)
    model, report, errors2 = await finish(env)
    errors += errors2
    require_dl(model, {(slot, 0)}, errors, "missing")
    require_dl(model, {(slot, 1)}, errors, "weights", version=(slot, 0))
    await registers(env, model, report, DL_COUNTERS + ["RETIRE_DL_CNT"], errors)
    require(errors)


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def dl_soft_reset_mid_traffic(dut):
    env = await start(dut)
    n_prb = 8
    env.n_prb = n_prb
    await env.configure(n_prb=n_prb, dl_switch=1)
    slot = 4100
    up, down, t = await slot_with_weights(env, n_prb, slot, fit([12, 16]), [0, 6], 4101)
    down.data(slot, 1, t)
    start_tick = t + 400
    down.data(slot, 2, start_tick)
    await env.until(start_tick - 100)
    retired = await env.regs.read("RETIRE_DL_CNT")

    # the soft reset ends so that a layer beat (subcarrier 41) and the access phase of an APB
    # read both fall in the first cycle after it
    done = await soft_reset_at(env, start_tick + 60)
    first = done + SOFT_RST_CYCLES + 1
    read_at(env, first - 2, "RETIRE_DL_CNT")
    await env.until(first + 100)
    errors = []
    read = [item for item in env.apb_monitor.transfers if item["cycle"] > done
            and not item["write"]][0]
    if read["cycle"] != first + 1 or read["rdata"] != retired:
        errors.append(f"APB read after the soft reset: {read}, expected completion at {first + 1} "
                      f"with {retired}")
    subc = (first - start_tick) // DL_SPACING
    if (first - start_tick) % DL_SPACING:
        errors.append("test setup: no layer beat in the first cycle after the soft reset")
    if not any(beat.key[:3] == (slot, 2, subc) for beat in env.dl_monitor.beats):
        errors.append(f"no m_dl_ant beat for subcarrier {subc}, presented in the first cycle after "
                      "the soft reset")

    # the soft reset cleared the versions, so only the SRS counted after it is used
    ce = down.ce(slot, 6, env.cycle + 100)
    down.data(slot, 7, ce[-1].at + SYMBOL_GAP)
    model, report, errors2 = await finish(env)
    errors += errors2
    for occ in model.dl_occurrences:
        if occ.symbol == 2 and occ.first_cycle > done and occ.outcome != "missing":
            errors.append(f"symbol 2 group {occ.group} after the soft reset is {occ.outcome}")
    require_dl(model, {(slot, 1)}, errors, "weights", version=(slot, 0))
    require_dl(model, {(slot, 7)}, errors, "weights", version=(slot, 6))
    await registers(env, model, report, DL_COUNTERS, errors)
    require(errors)


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def dl_soft_reset_offered_beat(dut):
    pattern = ReadyPattern()
    env = await start(dut, dl_pattern=pattern)
    n_prb = 8
    env.n_prb = n_prb
    await env.configure(n_prb=n_prb, dl_switch=1)
    slot = 4150
    up, down = await plan_slot(env, n_prb, slot, [9, NUM_LAYER], [0], seed=4151)
    base = env.cycle + 20
    open_slot(up, slot, base)
    down.ce(slot, 0, base + 60)
    t = base + 60 + 2 * CE_GROUP_CYCLES + SYMBOL_GAP
    down.data(slot, 1, t)

    # m_dl_ant stalls in mid-symbol and a soft reset follows the symbol's last beat, so the
    # offered beat must stay and everything behind it is lost
    stall_start = t + 101
    pattern.stall(stall_start, stall_start + 400)
    done = await soft_reset_at(env, t + 2 * 96 + 10)
    await env.until(stall_start + 400 + 100)
    after = [beat for beat in env.dl_monitor.beats if beat.cycle >= stall_start]
    errors = []
    if len(after) != 1:
        errors.append(f"{len(after)} m_dl_ant beats after the stall, expected only the offered one")
    t = env.cycle + 20
    down.data(slot, 2, t)
    model, report, errors2 = await finish(env, dl_latency=False)
    errors += errors2
    dut._log.info(f"soft reset completed at {done}, offered beat {after[0].key if after else None}")
    require_dl(model, {(slot, 1)}, errors, "weights", version=(slot, 0))
    require_dl(model, {(slot, 2)}, errors, "missing")
    require(errors)


# full carrier

async def full_carrier_slot(dut, interleave):
    env = await start(dut, limit=120_000)
    n_prb = 273
    # the smallest in-flight limit that the specification allows for a full-rate SRS symbol
    await env.configure(n_prb=n_prb, dl_inflight=7, dl_switch=1)
    slot = 4200
    rng = random.Random(4201)
    ul_layers = [rng.randint(1, NUM_LAYER) for _ in range(MAX_GROUP)] if interleave else 0
    dl_layers = [rng.randint(1, NUM_LAYER) for _ in range(MAX_GROUP)]
    up, down = await plan_slot(env, n_prb, slot, dl_layers, [2],
                               seed=4202, ul_layers=ul_layers, dmrs=(2,) if interleave else ())
    symbol_cycles = 13_166
    base = env.cycle + 20
    if interleave:
        up.data(slot, 2, base, spacing=2)
        up.ce(slot, 2, base + 40)
    else:
        open_slot(up, slot, base)
    # one downlink group per 190 cycles, between the uplink groups when there are any
    down.ce(slot, 2, base + 40 + (95 if interleave else 0))
    if interleave:
        up.data(slot, 3, base + symbol_cycles, spacing=2)
    down.data(slot, 3, base + symbol_cycles + 1)
    model, report, errors = await finish(env, wait=200)
    retired = await env.regs.read("RETIRE_DL_CNT")
    dropped = [await env.regs.read(name, CE_CAUSES["NO_SLOT"])
               for name in ("CE_DROP_CNT", "DL_CE_DROP_CNT")]
    dut._log.info(f"downlink jobs retired {retired}, NO_SLOT drops uplink and downlink {dropped}")
    return env, model, report, errors


def require_seen(occurrences, resolved, errors, what):
    """Every occurrence must have come out with weights, whatever the model left open."""
    for occ in occurrences:
        outcome = resolved.get(occ)
        outcome = outcome[0] if isinstance(outcome, tuple) else outcome
        if outcome != "weights":
            errors.append(f"{what} symbol {occ.symbol} group {occ.group}: {outcome or 'not seen'}, "
                          f"the model allows {occ.outcome} ({occ.reason})")


@cocotb.test(timeout_time=400, timeout_unit="ms")
async def dl_full_carrier(dut):
    env, model, report, errors = await full_carrier_slot(dut, interleave=False)

    # every group of the SRS symbol is accepted, so every group of the next symbol has weights
    await ce_drop_counts(env, errors, {})
    retired = await env.regs.read("RETIRE_DL_CNT")
    if retired != MAX_GROUP:
        errors.append(f"RETIRE_DL_CNT {retired}, expected {MAX_GROUP}")
    require_seen([occ for occ in model.dl_occurrences if occ.symbol == 3],
                 env.dl_report.resolved, errors, "downlink")
    await registers(env, model, report, ["DL_MISSING_CNT", "DL_FRAMING_CNT", "DL_OVERFLOW_CNT"],
                    errors)
    await wlat_dl(env, errors, "dl_full_carrier_wlat_dl_max")
    require(errors)


@cocotb.test(timeout_time=600, timeout_unit="ms")
async def mixed_full_carrier(dut):
    env, model, report, errors = await full_carrier_slot(dut, interleave=True)

    # no uplink group is dropped and none of the next symbol's groups misses its weights
    retired = await env.regs.read("RETIRE_UL_CNT")
    if retired != MAX_GROUP:
        errors.append(f"RETIRE_UL_CNT {retired}, expected {MAX_GROUP}")
    require_seen([occ for occ in model.occurrences if occ.symbol == 3], report.resolved, errors,
                 "uplink")
    latency = await env.regs.read("WLAT_MAX")
    record("mixed_full_carrier_wlat_max_cycles", latency)
    if not 0 < latency <= 2000:
        errors.append(f"WLAT_MAX {latency} cycles with downlink jobs pending")
    await wlat_dl(env, errors, "mixed_full_carrier_wlat_dl_max")
    await registers(env, model, report, ["MISSING_CNT", "DL_MISSING_CNT"], errors)
    require(errors)


# random traffic in both directions

async def random_mixed_run(dut, seed, n_prb, slots=3, soft_reset_slot=None):
    rng = random.Random(seed)
    env = await start(dut, ReadyPattern("random", seed=seed + 1, high=0.7),
                      dl_pattern=ReadyPattern("random", seed=seed + 2, high=0.8))
    await env.configure(n_prb=n_prb)
    groups = -(-n_prb // PRB_PER_GROUP)
    symbol_cycles = groups * CE_GROUP_CYCLES * 2 + SYMBOL_GAP
    base = env.cycle
    for slot in range(4300, 4300 + slots):
        ul_layers = fit([rng.choice([0, 1, 2, 4, 8, 11, NUM_LAYER]) for _ in range(groups)])
        dl_layers = fit([rng.choice([0, 1, 3, 8, 12, NUM_LAYER]) for _ in range(groups)])
        up = Uplink(env, n_prb, seed=seed + slot)
        dmrs = [sorted(rng.sample([0, 1, 2], rng.choice([1, 2]))) for _ in range(groups)]
        entries = up.plan(slot, layers=ul_layers, dmrs=dmrs)
        down = Downlink(env, n_prb, seed=seed + slot + 7)
        srs = [[rng.choice([0, 1, 2])] for _ in range(groups)]
        down.plan(slot, dl_layers, srs, entries=entries)
        await up.program(slot)
        base = max(base, env.cycle + 20)
        for symbol in range(4):
            at = base + symbol * symbol_cycles
            up.data(slot, symbol, at, spacing=rng.choice([1, 2]))
            down.data(slot, symbol, at + 3, spacing=rng.choice([2, 3]),
                      early=[rng.randrange(SC_PER_PRB * n_prb)] if rng.random() < 0.3 else ())
            # uplink and downlink CE groups of the symbol share s_ce, one every 190 cycles
            order = [(0, g) for g in range(groups) if symbol in dmrs[g] and ul_layers[g]]
            order += [(1, g) for g in range(groups) if symbol in srs[g] and dl_layers[g]]
            rng.shuffle(order)
            for index, (direction, group) in enumerate(order):
                source = down if direction else up
                source.ce(slot, symbol, at + 5 + index * CE_GROUP_CYCLES, groups=[group])
        if slot == soft_reset_slot:
            await soft_reset_at(env, base + rng.randrange(4 * symbol_cycles))
        base += 4 * symbol_cycles
        await env.until(base - 300)
    model, report, errors = await finish(env, latency=False, dl_latency=False)
    dl = env.dl_report
    for outcome in ("weights", "missing", "zero"):
        if not [occ for occ in model.dl_occurrences if occ.outcome == outcome]:
            errors.append(f"cover: no downlink occurrence with outcome '{outcome}'")
    if not env.dl_monitor.stall_cycles:
        errors.append("cover: m_dl_ant tready never held an offered beat")
    if not dl.matched:
        errors.append("no m_dl_ant beat")
    names = ["MISSING_CNT", "DL_MISSING_CNT", "DL_OVERFLOW_CNT", "DL_FRAMING_CNT", "DL_SAT_CNT",
             "UL_SAT_CNT"]
    if soft_reset_slot is None:
        names += ["RETIRE_UL_CNT", "RETIRE_DL_CNT"]
    await registers(env, model, report, names, errors)
    await ce_drop_counts(env, errors, *model_drops(model))
    require(errors)


@cocotb.test(timeout_time=90, timeout_unit="ms")
async def random_mixed(dut):
    await random_mixed_run(dut, seed=4400, n_prb=16)


@cocotb.test(timeout_time=90, timeout_unit="ms")
async def random_mixed_soft_reset(dut):
    await random_mixed_run(dut, seed=4500, n_prb=9, slots=3, soft_reset_slot=4301)
