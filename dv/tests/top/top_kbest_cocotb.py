import random

import cocotb

from olm_model import channels, structs
from olm_model.structs import (KBEST_LAYERS, LAYER_BEAT_W, MAX_GROUP, NUM_LAYER, OUT_FIFO_DEPTH,
                               UL_OUT_W)
from olm_model.top import OCC_SPACING, SOFT_RST_CYCLES, STATUS_BITS

from tb.monitor import ReadyPattern
from tb.scenario import Downlink, Uplink
from tb.traffic import CE_GROUP_CYCLES
from top_cocotb import (SYMBOL_GAP, ce_drop_counts, finish, read_at, record, registers, require,
                        require_weights, soft_reset_at, start)

KL = KBEST_LAYERS
MODS = range(4)
KBEST_REGISTERS = ["KBEST_CNT", "KBEST_LINEAR_CNT", "LLR_CLIP", "STATUS", "MISSING_CNT",
                   "UL_SAT_CNT"]


def kbest_beats(model, report, errors, symbols=None):
    """Every expected K-best beat was scored, and a test that expects them sees some."""
    wanted = [exp for exp in model.expected if exp.x is not None and exp.x["kbest"]
              and (symbols is None or (exp.slot, exp.symbol) in symbols)]
    if not wanted:
        errors.append("the model expects no K-best beat, so the test checks none")
    if report.kbest_beats == 0:
        errors.append("no K-best beat was scored")
    return wanted


def require_detector(model, symbols, kbest_groups, errors):
    """The occurrences of the given positions use K-best weights exactly for kbest_groups."""
    for occ in model.occurrences:
        if (occ.slot, occ.symbol) not in symbols or occ.job is None:
            continue
        if occ.job.kbest != (occ.group in kbest_groups):
            errors.append(f"slot {occ.slot} symbol {occ.symbol} group {occ.group}: the model "
                          f"detects it {'by K-best' if occ.job.kbest else 'linearly'}")


def low_snr_channels(up, slot, layers, symbols, kinds=None, snr=(-5.0, 8.0)):
    """Channels at -5 to 8 dB by default, where most LLRs of QPSK and 16-QAM stay below
    LLR_CLIP."""
    rng = random.Random(slot)
    if isinstance(layers, int):
        layers = [layers] * up.groups
    return {(symbol, group): channels.make_group(
                kinds[group] if kinds else "rayleigh", max(1, layers[group]),
                rng.randrange(1 << 30), snr_db=rng.uniform(*snr))
            for symbol in symbols for group in range(up.groups)}


async def one_slot(env, up, slot, layers, mods, det=1, dmrs=0, symbols=(1, 2), kinds=None,
                   chans=None, spacing=1):
    """A slot with its CE in symbol dmrs and data in symbols, each symbol after the weights."""
    if chans is None:
        chans = low_snr_channels(up, slot, layers, [dmrs], kinds)
    up.plan(slot, layers=layers, dmrs=[dmrs], det=det, mods=mods, kinds=kinds, chans=chans)
    await up.program(slot)
    base = env.cycle + 20
    up.data(slot, dmrs, base, spacing=spacing)
    up.ce(slot, dmrs, base + 10)
    t = base + up.groups * CE_GROUP_CYCLES + SYMBOL_GAP
    for index, symbol in enumerate(symbols):
        up.data(slot, symbol, t + index * (2 * up.traffic.subcarriers * spacing + 300),
                spacing=spacing)
    return t


# every layer count at every modulation, and mixed orders

@cocotb.test(timeout_time=200, timeout_unit="ms")
async def kbest_layers_modulations(dut):
    env = await start(dut)
    rng = random.Random(3001)
    layers = [count for count in range(1, KL + 1) for _ in MODS]
    mods = [[mod] * 4 for _ in range(1, KL + 1) for mod in MODS]
    for count in (KL, max(KL - 1, 1), KL):
        layers.append(count)
        mods.append([rng.randrange(4) for _ in range(4)])
    n_prb = 4 * len(layers)
    await env.configure(n_prb=n_prb)
    await env.regs.write("LLR_CLIP", 0x2A0)
    up = Uplink(env, n_prb, seed=3002)
    slot = 3000
    await one_slot(env, up, slot, layers, mods)
    model, report, errors = await finish(env)
    symbols = {(slot, 1), (slot, 2)}
    require_weights(model, symbols, errors)
    require_detector(model, symbols, set(range(len(layers))), errors)
    kbest_beats(model, report, errors, symbols)

    # the LLRs of the upper layers of a K-best beat lie above the linear layers
    top_bit = max((int(beat.data).bit_length() for beat in env.monitor.beats), default=0)
    record("kbest_widest_beat_bits", top_bit)
    if UL_OUT_W > LAYER_BEAT_W and top_bit <= LAYER_BEAT_W:
        errors.append(f"no K-best beat uses the bits above {LAYER_BEAT_W} of the {UL_OUT_W}-bit "
                      "m_ul_layer_tdata")
    if len(env.dut.m_ul_layer_tdata.value) != UL_OUT_W:
        errors.append(f"m_ul_layer_tdata is {len(env.dut.m_ul_layer_tdata.value)} bits, "
                      f"specified {UL_OUT_W}")
    await registers(env, model, report, KBEST_REGISTERS + ["RETIRE_UL_CNT"], errors)
    await ce_drop_counts(env, errors, {})
    require(errors)


# detector, orders and layer count changing between adjacent groups, one-PRB groups back to back

@cocotb.test(timeout_time=200, timeout_unit="ms")
async def kbest_group_changes(dut):
    env = await start(dut)
    n_prb = 24
    await env.configure(n_prb=n_prb)
    up = Uplink(env, n_prb, seed=3101)
    slot = 3100
    layers = [1, KL, 2 if KL > 1 else 1, NUM_LAYER, 1, KL]
    det = [1, 0, 1, 1, 0, 1]
    mods = [[3, 0, 0, 0], [1, 2, 3, 0], [0, 3, 0, 0], [2, 2, 2, 2], [1, 0, 0, 0], [3, 3, 1, 2]]
    kbest_groups = {g for g in range(6) if det[g] and layers[g] <= KL}
    await one_slot(env, up, slot, layers, mods, det=det, symbols=(1, 2, 3))
    await env.settle()

    # one PRB: every symbol is one group of 12 subcarriers, sent back to back across a slot
    # boundary, where the orders and the detector of the new table take over
    await env.configure(n_prb=1)
    one = Uplink(env, 1, seed=3102)
    first, second = 3110, 3111
    one.plan(first, layers=[KL], dmrs=[0], det=1, mods=[[2, 1, 3, 0]],
             chans=low_snr_channels(one, first, [KL], [0]))
    await one.program(first)
    base = env.cycle + 20
    one.data(first, 0, base)
    one.ce(first, 0, base + 10)
    # the second table is armed only once the first one is active
    await env.until(base + 30)
    one.plan(second, layers=[KL], dmrs=[3], det=0, mods=[[3, 3, 0, 1]],
             chans=low_snr_channels(one, second, [KL], [3]))
    await one.program(second)
    t = max(env.cycle + 20, base + CE_GROUP_CYCLES + SYMBOL_GAP)
    # symbols back to back, or at CFG_DEFAULT 51 cycles apart so that every occurrence starts clear
    spacing = max(2 * 12, OCC_SPACING)
    position = t
    for symbol in range(1, 14):
        one.data(first, symbol, position)
        position += spacing
    for symbol in range(0, 5):
        one.data(second, symbol, position)
        position += spacing
    one.ce(second, 3, t + 13 * spacing + 3 * spacing + 4)
    one.data(second, 5, position + SYMBOL_GAP)
    one.data(second, 6, position + SYMBOL_GAP + 100)
    model, report, errors = await finish(env)

    symbols = {(slot, s) for s in (1, 2, 3)}
    require_weights(model, symbols, errors)
    require_detector(model, symbols, kbest_groups, errors)
    early = {(first, s) for s in range(1, 14)} | {(second, s) for s in range(0, 4)}
    require_weights(model, early | {(second, 5), (second, 6)}, errors)
    require_detector(model, early, {0}, errors)
    require_detector(model, {(second, 5), (second, 6)}, set(), errors)
    for occ in model.occurrences:
        if occ.slot == second and occ.symbol < 4 and occ.mods != [3, 3, 0, 1]:
            errors.append(f"slot {second} symbol {occ.symbol}: orders {occ.mods} in the model")
    kbest_beats(model, report, errors)
    await registers(env, model, report, KBEST_REGISTERS, errors)
    require(errors)


# new orders at a slot boundary, with data before the new slot's DMRS

@cocotb.test(timeout_time=200, timeout_unit="ms")
async def kbest_slot_modulation_change(dut):
    env = await start(dut)
    n_prb = 8
    await env.configure(n_prb=n_prb)
    up = Uplink(env, n_prb, seed=3201)
    old, new = 3200, 3201
    layers = [KL, min(2, KL)]
    up.plan(old, layers=layers, dmrs=[2], det=1, mods=[[1, 1, 1, 1], [1, 1, 0, 0]],
            chans=low_snr_channels(up, old, layers, [2]))
    await up.program(old)
    base = env.cycle + 20
    up.data(old, 2, base)
    up.ce(old, 2, base + 10)
    t = base + 2 * CE_GROUP_CYCLES + SYMBOL_GAP
    up.data(old, 3, t)
    up.plan(new, layers=layers, dmrs=[2], det=1, mods=[[2, 2, 3, 0], [3, 2, 0, 0]],
            chans=low_snr_channels(up, new, layers, [2]))
    await up.program(new)
    t = max(t + 400, env.cycle + 20)
    up.data(new, 0, t)
    up.data(new, 1, t + 400)
    up.data(new, 2, t + 800)
    up.ce(new, 2, t + 810)
    up.data(new, 3, t + 800 + 2 * CE_GROUP_CYCLES + SYMBOL_GAP)
    model, report, errors = await finish(env)

    symbols = {(old, 3), (new, 0), (new, 1), (new, 2), (new, 3)}
    require_weights(model, symbols, errors)
    require_detector(model, symbols, {0, 1}, errors)
    for occ in model.occurrences:
        if occ.slot == new and occ.symbol <= 2:
            if occ.version is None or occ.version.slot != old:
                errors.append(f"slot {new} symbol {occ.symbol}: version {occ.version} in the model")
            if occ.mods != up.slots[new]["mods"][occ.group]:
                errors.append(f"slot {new} symbol {occ.symbol}: orders {occ.mods} in the model")
    kbest_beats(model, report, errors)
    await registers(env, model, report, KBEST_REGISTERS + ["SWAP_CNT"], errors)
    require(errors)


# a weak layer 20 dB below the strong one at low SNR

@cocotb.test(timeout_time=200, timeout_unit="ms")
async def kbest_weak_layer(dut):
    env = await start(dut)
    n_prb = 16
    await env.configure(n_prb=n_prb)
    up = Uplink(env, n_prb, seed=3301)
    slot = 3300
    layers = [2] * 4
    mods = [[2, 2, 0, 0], [3, 3, 0, 0], [2, 3, 0, 0], [3, 2, 0, 0]]
    chans = {(0, g): channels.make_group("rayleigh_spread", 2, 3300 + g, snr_db=4.0 + 2 * g,
                                         spread_db=20.0) for g in range(4)}
    await one_slot(env, up, slot, layers, mods, chans=chans, symbols=(1, 2))
    model, report, errors = await finish(env)
    symbols = {(slot, 1), (slot, 2)}
    require_weights(model, symbols, errors)
    require_detector(model, symbols, set(range(4)), errors)
    kbest_beats(model, report, errors, symbols)
    await registers(env, model, report, KBEST_REGISTERS, errors)
    require(errors)


# linear detection of a K-best group with more than four layers

@cocotb.test(timeout_time=200, timeout_unit="ms")
async def kbest_more_than_four(dut):
    env = await start(dut)
    errors = []
    if NUM_LAYER <= KL:
        errors.append(f"the configuration has {NUM_LAYER} layers, so no group can exceed {KL}")
        require(errors)
    n_prb = 16
    await env.configure(n_prb=n_prb)
    await env.regs.write("IRQ_EN", 1 << STATUS_BITS.index("KBEST_LINEAR"))
    up = Uplink(env, n_prb, seed=3401)
    slot = 3400
    layers = [KL + 1, KL, NUM_LAYER, 8]
    await one_slot(env, up, slot, layers, [[3, 2, 1, 0]] * 4, det=1)
    model, report, errors = await finish(env)
    symbols = {(slot, 1), (slot, 2)}
    require_weights(model, symbols, errors)
    require_detector(model, symbols, {1}, errors)
    kbest_beats(model, report, errors, symbols)
    if not int(dut.irq.value):
        errors.append("irq low with STATUS.KBEST_LINEAR set and enabled")
    await registers(env, model, report, KBEST_REGISTERS + ["IRQ_PENDING"], errors)
    counts = (await env.regs.read("KBEST_CNT"), await env.regs.read("KBEST_LINEAR_CNT"))
    if counts != (1, 3):
        errors.append(f"KBEST_CNT and KBEST_LINEAR_CNT read {counts}, expected (1, 3)")

    # the status bit clears by writing 1, the counters by any write
    await env.regs.write("STATUS", 1 << STATUS_BITS.index("KBEST_LINEAR"))
    await env.regs.write("KBEST_LINEAR_CNT", 0)
    status = await env.regs.read("STATUS")
    if status >> STATUS_BITS.index("KBEST_LINEAR") & 1:
        errors.append(f"STATUS {status:#x} keeps KBEST_LINEAR after its clear")
    if await env.regs.read("KBEST_LINEAR_CNT"):
        errors.append("KBEST_LINEAR_CNT not cleared by a write")
    require(errors)


# missing weights on a K-best group

@cocotb.test(timeout_time=100, timeout_unit="ms")
async def kbest_missing_weights(dut):
    env = await start(dut)
    n_prb = 8
    await env.configure(n_prb=n_prb)
    up = Uplink(env, n_prb, seed=3501)
    slot = 3500
    up.plan(slot, layers=[KL, 1], dmrs=[1], det=1, mods=[[3, 1, 2, 0], [2, 0, 0, 0]],
            chans=low_snr_channels(up, slot, [KL, 1], [1]))
    await up.program(slot)
    base = env.cycle + 20
    up.data(slot, 0, base)
    up.data(slot, 1, base + 400)
    # group 0 loses a beat of its CE and is dropped, group 1 comes late for symbol 2
    beats = up.ce(slot, 1, base + 410, send=False)
    group0 = [beat for beat in beats if beat.info["group"] == 0]
    group0[-2].last = True
    env.ce.extend(group0[:-1] + [beat for beat in beats if beat.info["group"] == 1])
    up.data(slot, 2, base + 800)
    up.data(slot, 3, base + 800 + SYMBOL_GAP)
    model, report, errors = await finish(env)
    for occ in model.occurrences:
        wanted = "weights" if occ.group == 1 and occ.symbol == 3 else None
        if occ.group == 0 or occ.symbol <= 1:
            wanted = "missing"
        if wanted and occ.outcome != wanted:
            errors.append(f"symbol {occ.symbol} group {occ.group}: '{occ.outcome}' in the model, "
                          f"the test needs '{wanted}'")
    kbest_beats(model, report, errors)
    await registers(env, model, report, KBEST_REGISTERS, errors)
    await ce_drop_counts(env, errors, {"LENGTH": 1})
    require(errors)


# a second DMRS switches a K-best group at the boundary symbol

@cocotb.test(timeout_time=200, timeout_unit="ms")
async def kbest_second_dmrs(dut):
    env = await start(dut)
    n_prb = 12
    await env.configure(n_prb=n_prb)
    up = Uplink(env, n_prb, seed=3601)
    slot = 3600
    layers = [KL, 2 if KL > 1 else 1, 1]
    up.plan(slot, layers=layers, dmrs=[2, 7], det=[1, 1, 0],
            mods=[[3, 2, 1, 0], [1, 3, 0, 0], [0, 0, 0, 0]],
            chans=low_snr_channels(up, slot, layers, [2, 7]))
    await up.program(slot)
    base = env.cycle + 20
    up.data(slot, 2, base)
    up.ce(slot, 2, base + 10)
    t = base + SYMBOL_GAP + 600
    up.data(slot, 3, t)
    up.data(slot, 6, t + 400)
    up.ce(slot, 7, t + 450)
    up.data(slot, 7, t + 450 + SYMBOL_GAP)
    up.data(slot, 8, t + 450 + 2 * SYMBOL_GAP)
    model, report, errors = await finish(env)
    symbols = {(slot, s) for s in (3, 6, 7, 8)}
    require_weights(model, symbols, errors)
    require_detector(model, symbols, {0, 1}, errors)
    for occ in model.occurrences:
        if occ.symbol in (3, 6, 7) and occ.version.idx != 0:
            errors.append(f"model: symbol {occ.symbol} requires {occ.version}")
        if occ.symbol == 8 and occ.version.idx != 1:
            errors.append(f"model: symbol {occ.symbol} requires {occ.version}")
    kbest_beats(model, report, errors)
    await registers(env, model, report, KBEST_REGISTERS + ["RETIRE_UL_CNT"], errors)
    require(errors)


# pivot-flagged and rank-deficient K-best groups

@cocotb.test(timeout_time=200, timeout_unit="ms")
async def kbest_rank_deficient(dut):
    env = await start(dut)
    n_prb = 16
    await env.configure(n_prb=n_prb)
    threshold = await env.regs.read("PIVOT")
    up = Uplink(env, n_prb, seed=3701)
    kinds = ["rank_deficient", "colocated", "rank_deficient", "rayleigh"]
    layers = [min(2, KL), min(2, KL), KL, min(2, KL)]
    mods = [[3, 3, 0, 0], [2, 1, 0, 0], [1, 2, 3, 0], [3, 0, 0, 0]]
    slot = 3700
    # a duplicated user is flagged at the reset threshold only well above the noise
    chans = low_snr_channels(up, slot, layers, [1], kinds, snr=(20.0, 30.0))
    await one_slot(env, up, slot, layers, mods, kinds=kinds, dmrs=1, symbols=(2,), chans=chans)
    await env.settle()

    # with PIVOT.SKIP a flagged K-best job publishes nothing and its group keeps the old weights
    await env.regs.write("PIVOT", threshold | 1 << 31)
    chans = low_snr_channels(up, slot + 1, layers, [1], kinds, snr=(20.0, 30.0))
    await one_slot(env, up, slot + 1, layers, mods, kinds=kinds, dmrs=1, symbols=(2,),
                   chans=chans)
    model, report, errors = await finish(env, wait=200)
    flagged = {(job.version.slot, job.group) for job in model.jobs if job.result["pivot_flag"]}
    dut._log.info(f"K-best jobs with a pivot flag: {sorted(flagged)}")
    if (slot, 0) not in flagged:
        errors.append("the rank-deficient group 0 raised no pivot flag in the model")
    require_weights(model, {(slot, 2)}, errors)
    require_detector(model, {(slot, 2)}, {0, 1, 2, 3}, errors)
    pivot_beats = [exp for exp in model.expected if exp.x is not None and exp.x["kbest"]
                   and exp.x["pivot"]]
    if not pivot_beats:
        errors.append("no K-best beat with the pivot flag in the model")
    kbest_beats(model, report, errors)
    await registers(env, model, report, KBEST_REGISTERS + ["PIVOT_CNT"], errors)
    require(errors)


# output stall while the input streams

@cocotb.test(timeout_time=200, timeout_unit="ms")
async def kbest_output_stall(dut):
    pattern = ReadyPattern()
    env = await start(dut, pattern)
    n_prb = 12
    await env.configure(n_prb=n_prb)
    up = Uplink(env, n_prb, seed=3801)
    slot = 3800
    layers = [KL, 1, min(2, KL)]
    up.plan(slot, layers=layers, dmrs=[0], det=[1, 0, 1],
            mods=[[3, 2, 1, 0], [0, 0, 0, 0], [2, 3, 0, 0]],
            chans=low_snr_channels(up, slot, layers, [0]))
    await up.program(slot)
    base = env.cycle + 20
    up.data(slot, 0, base)
    up.ce(slot, 0, base + 10)
    t = base + 3 * CE_GROUP_CYCLES + SYMBOL_GAP
    await env.until(t - 10)
    before = len(env.monitor.beats)
    stall_start = env.cycle + 1
    pattern.stall(stall_start, stall_start + 8000)
    for index, symbol in enumerate(range(1, 8)):
        up.data(slot, symbol, t + index * 320)
    up.data(slot, 8, stall_start + 8000)
    await env.until(stall_start + 8000)
    model, report, errors = await finish(env, fifo_gaps=1, latency=False)
    gaps = [gap for gap in report.gaps if not gap.tail]
    if len(gaps) != 1:
        errors.append(f"expected one run of dropped outputs, got {[(g.start, g.size) for g in gaps]}")
    else:
        kept = gaps[0].start - before
        if kept != OUT_FIFO_DEPTH:
            errors.append(f"{kept} outputs kept during the stall, expected {OUT_FIFO_DEPTH}")
        count = await env.regs.read("FIFO_DROP_CNT")
        if count != gaps[0].size:
            errors.append(f"FIFO_DROP_CNT {count}, expected {gaps[0].size}")
    require_weights(model, {(slot, s) for s in range(1, 9)}, errors)
    kbest_beats(model, report, errors)
    await registers(env, model, report, KBEST_REGISTERS, errors)
    require(errors)


# each reset alone in mid-traffic, with an access in the first cycle after it

@cocotb.test(timeout_time=200, timeout_unit="ms")
async def kbest_rst_n_mid_traffic(dut):
    env = await start(dut)
    n_prb = 8
    await env.configure(n_prb=n_prb)
    await env.regs.write("LLR_CLIP", 0x123)
    up = Uplink(env, n_prb, seed=3901)
    layers, mods = [KL, 1], [[3, 1, 2, 0], [1, 0, 0, 0]]
    end = await one_slot(env, up, 3900, layers, mods, symbols=(1, 2, 3))
    symbol3 = end + 2 * (2 * up.traffic.subcarriers + 300)

    low = symbol3 + 50
    high = low + 6
    env.reset.schedule(low, 0)
    env.reset.schedule(high, 1)
    read_at(env, high, "LLR_CLIP")
    await env.until(symbol3 + 260)
    errors = []
    transfer = [t for t in env.apb_monitor.transfers if t["cycle"] > high][0]
    if transfer["cycle"] != high + 3 or transfer["rdata"] != structs.LLR_CLIP_RESET:
        errors.append(f"APB read of LLR_CLIP after rst_n: {transfer}, expected completion at "
                      f"{high + 3} with {structs.LLR_CLIP_RESET:#x}")

    await env.configure(n_prb=n_prb)
    await one_slot(env, up, 3902, layers, mods)
    model, report, errors2 = await finish(env)
    errors += errors2
    require_weights(model, {(3902, 1), (3902, 2)}, errors)
    kbest_beats(model, report, errors, {(3902, 1), (3902, 2)})
    await registers(env, model, report, KBEST_REGISTERS + ["SWAP_CNT"], errors)
    require(errors)


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def kbest_soft_reset_mid_traffic(dut):
    env = await start(dut)
    n_prb = 8
    await env.configure(n_prb=n_prb)
    await env.regs.write("LLR_CLIP", 0x321)
    up = Uplink(env, n_prb, seed=4001)
    slot = 4000
    layers, mods = [KL, min(2, KL)], [[2, 3, 1, 0], [3, 3, 0, 0]]
    up.plan(slot, layers=layers, dmrs=[0, 6], det=1, mods=mods,
            chans=low_snr_channels(up, slot, layers, [0, 6]))
    await up.program(slot)
    base = env.cycle + 20
    up.data(slot, 0, base)
    up.ce(slot, 0, base + 10)
    symbol1 = base + 2 * CE_GROUP_CYCLES + SYMBOL_GAP
    up.data(slot, 1, symbol1)
    symbol2 = symbol1 + 500
    up.data(slot, 2, symbol2)
    await env.until(symbol2 - 200)
    kbest_before = await env.regs.read("KBEST_CNT")

    # soft reset while symbol 2 streams; an APB read starts its access phase in the first cycle
    done = await soft_reset_at(env, symbol2 + 60)
    first = done + SOFT_RST_CYCLES + 1
    read_at(env, first - 2, "LLR_CLIP")
    await env.until(first + 60)
    errors = []
    read = [t for t in env.apb_monitor.transfers if t["cycle"] > done and not t["write"]][0]
    if read["cycle"] != first + 1 or read["rdata"] != 0x321:
        errors.append(f"APB read of LLR_CLIP after the soft reset: {read}, expected completion "
                      f"at {first + 1} with 0x321")
    if not any(beat.key == (slot, 2, (first - symbol2) // 2) for beat in env.monitor.beats):
        errors.append(f"no output for subcarrier {(first - symbol2) // 2}, whose half 0 came in "
                      "the first cycle after the soft reset")

    # new K-best weights after the soft reset
    up.ce(slot, 6, env.cycle + 200)
    t = env.cycle + 200 + 2 * CE_GROUP_CYCLES + SYMBOL_GAP
    up.data(slot, 6, t - SYMBOL_GAP + 500)
    up.data(slot, 7, t)
    model, report, errors2 = await finish(env)
    errors += errors2
    require_weights(model, {(slot, 1), (slot, 7)}, errors)
    for occ in model.occurrences:
        if occ.symbol == 2 and occ.first_cycle > done and occ.outcome != "missing":
            errors.append(f"symbol 2 group {occ.group} after the soft reset is not missing")
    kbest_beats(model, report, errors, {(slot, 7)})
    if await env.regs.read("KBEST_CNT") != kbest_before + 2:
        errors.append("KBEST_CNT did not keep its count through the soft reset")
    await registers(env, model, report, KBEST_REGISTERS + ["CTRL"], errors)
    require(errors)


# a changed LLR_CLIP

@cocotb.test(timeout_time=100, timeout_unit="ms")
async def kbest_llr_clip(dut):
    env = await start(dut)
    n_prb = 8
    await env.configure(n_prb=n_prb)
    up = Uplink(env, n_prb, seed=4101)
    slot = 4100
    t = await one_slot(env, up, slot, [KL, 1], [[3, 2, 1, 0], [3, 0, 0, 0]], symbols=(1, 2, 3))
    period = 2 * up.traffic.subcarriers + 300
    # one write between symbols, one while symbol 2 is in flight
    await env.until(t + period - 150)
    await env.regs.write("LLR_CLIP", 5)
    await env.until(t + 2 * period + 40)
    await env.regs.write("LLR_CLIP", 0)
    model, report, errors = await finish(env)
    require_weights(model, {(slot, s) for s in (1, 2, 3)}, errors)
    for exp in kbest_beats(model, report, errors):
        if exp.symbol == 3 and exp.x["llr"][0] != 0:
            errors.append(f"{exp.key}: LLR_CLIP 0 leaves non-zero LLRs in the model")
    await registers(env, model, report, KBEST_REGISTERS, errors)
    require(errors)


# weight latency with every group K-best

@cocotb.test(timeout_time=400, timeout_unit="ms")
async def kbest_weight_latency(dut):
    env = await start(dut, limit=200_000)
    n_prb = 96
    await env.configure(n_prb=n_prb, dl_inflight=7)
    slot = 4200
    up = Uplink(env, n_prb, seed=4201)
    entries = up.plan(slot, layers=KL, dmrs=[0], det=1, mods=[3, 3, 3, 3],
                      chans=low_snr_channels(up, slot, KL, [0]))
    down = Downlink(env, n_prb, seed=4202)
    down.plan(slot, [KL] + [0] * (up.groups - 1), [0], entries=entries)
    await up.program(slot)
    base = env.cycle + 20
    symbol = 2 * 2 * up.traffic.subcarriers + 200

    # the downlink group comes after the first uplink group, so its job waits behind every
    # uplink job of the symbol
    up.data(slot, 0, base, spacing=2)
    up.ce(slot, 0, base + 10)
    down.ce(slot, 0, base + 10 + CE_GROUP_CYCLES // 2, groups=[0])
    up.data(slot, 1, base + symbol, spacing=2)
    model, report, errors = await finish(env, wait=2500)
    require_weights(model, {(slot, 1)}, errors)
    missing = [occ.group for occ in model.occurrences if occ.symbol == 1
               and report.resolved.get(occ) != "weights"]
    if missing:
        errors.append(f"groups of symbol 1 without weights: {missing}")
    kbest_beats(model, report, errors, {(slot, 1)})
    latency = await env.regs.read("WLAT_MAX")
    record("kbest_wlat_max_cycles", latency)
    dut._log.info(f"WLAT_MAX {latency} cycles with every group K-best")
    if not 0 < latency <= 2000:
        errors.append(f"WLAT_MAX {latency} cycles, target 2000")
    await registers(env, model, report, KBEST_REGISTERS + ["RETIRE_UL_CNT"], errors)
    require(errors)


# the full carrier, every group K-best at four layers of 256-QAM

@cocotb.test(timeout_time=600, timeout_unit="ms")
async def kbest_full_carrier(dut):
    env = await start(dut, limit=200_000)
    n_prb = 273
    await env.configure(n_prb=n_prb)
    up = Uplink(env, n_prb, seed=4301)
    slot = 4300
    up.plan(slot, layers=KL, dmrs=[2], det=1, mods=[3, 3, 3, 3],
            chans=low_snr_channels(up, slot, KL, [2]))
    await up.program(slot)
    base = env.cycle + 20
    symbol_cycles = 13_166
    up.data(slot, 2, base, spacing=2)
    up.ce(slot, 2, base + 40)
    up.data(slot, 3, base + symbol_cycles, spacing=2)
    model, report, errors = await finish(env, wait=200)
    require_weights(model, {(slot, 3)}, errors)
    require_detector(model, {(slot, 3)}, set(range(MAX_GROUP)), errors)
    wanted = kbest_beats(model, report, errors, {(slot, 3)})
    if len(wanted) != 12 * n_prb:
        errors.append(f"{len(wanted)} K-best beats in symbol 3, expected {12 * n_prb}")
    latency = await env.regs.read("WLAT_MAX")
    record("kbest_full_carrier_wlat_max_cycles", latency)
    if not 0 < latency <= 2000:
        errors.append(f"WLAT_MAX {latency} cycles at 273 PRBs")
    await ce_drop_counts(env, errors, {})
    await registers(env, model, report, KBEST_REGISTERS + ["RETIRE_UL_CNT", "UL_LENGTH_CNT"],
                    errors)
    require(errors)
