import random

import cocotb

from olm_model import structs
from olm_model.structs import MAX_GROUP, NUM_LAYER, OUT_FIFO_DEPTH, PRB_PER_GROUP
from olm_model.top import CE_CAUSES, H_SLOTS, SOFT_RST_CYCLES, STATUS_BITS, TopModel, hwcfg

from tb.drivers import Beat
from tb.monitor import ReadyPattern
from tb.probe import ApbTiming, SignalLog
from tb.scenario import Downlink, Uplink
from tb.traffic import CE_GROUP_CYCLES, dl_user, ul_user
from top_cocotb import (SYMBOL_GAP, ce_drop_counts, finish, model_drops, record, registers,
                        require, require_weights, retag, start)
from top_dl_cocotb import open_slot, plan_slot, require_dl, slot_with_weights

# offset and reset value of every register
REGISTERS = {
    "ID": (0x000, 0x4F4C4D49),
    "VERSION": (0x004, 0x00010100),
    "HWCFG": (0x008, hwcfg()),
    "CTRL": (0x010, 0x01110000),
    "PIVOT": (0x014, 0x00010000),
    "HOLD_TIMEOUT": (0x018, 0x00008000),
    "DL_INFLIGHT": (0x01C, 0x00000008),
    "DL_POWER": (0x020, 0x00008400),
    "DL_SWITCH": (0x024, 0x00000004),
    "LLR_CLIP": (0x028, 0x00007FFF),
    "STATUS": (0x030, 0),
    "IRQ_EN": (0x034, 0),
    "IRQ_PENDING": (0x038, 0),
    "ALLOC_CTRL": (0x040, 0),
    "CE_DROP_INFO": (0x050, 0),
    "PIVOT_INFO": (0x054, 0),
    "TIMEOUT_INFO": (0x058, 0),
    "FIFO_FIRST": (0x060, 0),
    "FIFO_LAST": (0x064, 0),
    "WLAT_MAX": (0x068, 0),
    "WLAT_DL_MAX": (0x06C, 0),
    "DL_OV_INFO": (0x070, 0),
    "DL_FIFO_FIRST": (0x074, 0),
    "DL_FIFO_LAST": (0x078, 0),
}
COUNTER_OFFSETS = ([0x100 + 4 * index for index in range(14)]
                   + [0x140 + 4 * code for code in range(6)]
                   + [0x160 + 4 * code for code in range(6)]
                   + [0x180 + 4 * index for index in range(9)])
READ_ONLY = ["ID", "VERSION", "HWCFG", "IRQ_PENDING", "CE_DROP_INFO", "PIVOT_INFO",
             "TIMEOUT_INFO", "FIFO_FIRST", "FIFO_LAST", "DL_OV_INFO", "DL_FIFO_FIRST",
             "DL_FIFO_LAST"]
# offsets that no register decodes
UNMAPPED = [0x00C, 0x02C, 0x03C, 0x044, 0x048, 0x04C, 0x05C, 0x07C, 0x080, 0x0FC, 0x138, 0x13C,
            0x158, 0x15C, 0x178, 0x17C, 0x1A4, 0x1FC, 0x200, 0x3FC, 0x850, 0x854, 0xFFC]
ALLOC_WINDOW = 0x400
ST_UL_DROP = 1 << 0
ST_CE_DROP = 1 << 4
ST_DL_DROP = 1 << 5
STATUS_WIDTH = 19
ST_ALL = (1 << STATUS_WIDTH) - 1


def alloc_address(group, word):
    return ALLOC_WINDOW + 16 * group + 4 * word


def write_at(env, tick, addr, value, strb=-1):
    """Queues a write in the given tick, so that it completes at tick + 3."""
    env.schedule(tick, lambda: env.regs.master.write_nowait(addr, value & 0xFFFFFFFF, strb))
    return tick + 3


def read_addr_at(env, tick, addr):
    """Queues a read in the given tick; its wait cycle is tick + 2 and it completes at tick + 3."""
    env.schedule(tick, lambda: env.regs.master.read_nowait(addr))
    return tick + 3


def transfer_at(env, cycle):
    return next((t for t in env.apb_monitor.transfers if t["cycle"] == cycle), None)


def transfer_from(env, cycle, addr, write):
    """The transfer planned to complete at cycle, or later when the shadow copy held it."""
    return next((t for t in env.apb_monitor.transfers if t["cycle"] >= cycle
                 and t["addr"] & 0xFFC == addr and t["write"] == write), None)


async def read_all(env, errors, when, overrides=None):
    """Every register and counter against its reset value, or the value given for its offset."""
    overrides = overrides or {}
    for name, (offset, reset) in REGISTERS.items():
        wanted = overrides.get(offset, reset)
        value = await env.regs.read_addr(offset)
        if value != wanted:
            errors.append(f"{when}: {name} reads {value:#010x}, expected {wanted:#010x}")
    for offset in COUNTER_OFFSETS:
        wanted = overrides.get(offset, 0)
        value = await env.regs.read_addr(offset)
        if value != wanted:
            errors.append(f"{when}: counter at {offset:#05x} reads {value:#x}, "
                          f"expected {wanted:#x}")
    for group in (0, 1, 34, 68):
        for word in range(4):
            value = await env.regs.read_addr(alloc_address(group, word))
            if value:
                errors.append(f"{when}: allocation group {group} word {word} reads {value:#x}")


def ul_beats(slot, symbol, at, count, spacing=1):
    """Beats of subcarriers 0, 1, ... in order, zero data."""
    beats = []
    for index in range(count):
        subc, half = divmod(index, 2)
        beats.append(Beat(0, ul_user(slot, symbol, subc, half), False, at + index * spacing))
    return beats


def dl_beats(slot, symbol, at, count, spacing=2):
    return [Beat(0, dl_user(slot, symbol, index), False, at + index * spacing)
            for index in range(count)]


# registers

@cocotb.test(timeout_time=20, timeout_unit="ms")
async def spec_register_map(dut):
    env = await start(dut)
    timing = ApbTiming(dut)
    env.components.append(timing)
    regs = env.regs
    master = regs.master
    errors = []

    # unmapped offsets
    for offset in UNMAPPED:
        await master.write(offset, 0xFFFFFFFF, error_expected=True)
        value = await master.read(offset, error_expected=True)
        value = int.from_bytes(value, "little") if isinstance(value, bytes) else int(value)
        if value:
            errors.append(f"unmapped offset {offset:#05x} reads {value:#x}")
    await read_all(env, errors, "after writes to unmapped offsets")

    # writes to read-only registers
    for name in READ_ONLY:
        await regs.write_addr(REGISTERS[name][0], 0xFFFFFFFF)
    for name in READ_ONLY:
        offset, reset = REGISTERS[name]
        value = await regs.read_addr(offset)
        if value != reset:
            errors.append(f"{name} reads {value:#010x} after a write, reset value {reset:#010x}")

    # field widths
    for name, wanted in (("PIVOT", 0x80FFFFFF), ("HOLD_TIMEOUT", 0x00FFFFFF),
                         ("IRQ_EN", ST_ALL), ("DL_POWER", 0x0000FFFF),
                         ("DL_INFLIGHT", H_SLOTS), ("DL_SWITCH", 0x4), ("LLR_CLIP", 0x00007FFF)):
        await regs.write_addr(REGISTERS[name][0], 0xFFFFFFFF)
        value = await regs.read_addr(REGISTERS[name][0])
        if value != wanted:
            errors.append(f"{name} reads {value:#010x} after writing all ones, "
                          f"expected {wanted:#010x}")
    if int(dut.irq.value):
        errors.append("irq high with every interrupt enabled and STATUS at 0")
    await regs.write_addr(REGISTERS["IRQ_EN"][0], 0)

    # LLR_CLIP through byte strobes
    clip = REGISTERS["LLR_CLIP"][0]
    for data, strb, wanted in ((0xFFFF8000, 0b1111, 0), (0x12345555, 0b0011, 0x5555),
                               (0xFFFFAAAA, 0b0001, 0x55AA), (0x0000FF01, 0b0010, 0x7FAA),
                               (0x00007FFF, 0b1111, 0x7FFF)):
        await master.write(clip, data, strb=strb)
        value = await regs.read_addr(clip)
        if value != wanted:
            errors.append(f"LLR_CLIP write {data:#010x} with strobes {strb:04b} reads {value:#x}, "
                          f"expected {wanted:#x}")

    await regs.write_addr(REGISTERS["CTRL"][0], 0xFE00FFFC | 273 << 16)
    value = await regs.read_addr(REGISTERS["CTRL"][0])
    if value != 0x01110000:
        errors.append(f"CTRL reads {value:#010x} after writing its unused bits, "
                      "expected 0x01110000")

    # N_PRB through byte strobes
    ctrl = REGISTERS["CTRL"][0]
    for data, strb, wanted in ((0x00080000, 0b0100, 264), (0x00000000, 0b1000, 8),
                               (0x01000000, 0b1000, 264), (0x01000000, 0b1111, 256),
                               (0x00000000, 0b1000, 256), (0x01120000, 0b1111, 256),
                               (0x01110000, 0b1111, 273)):
        await master.write(ctrl, data, strb=strb)
        value = (await regs.read_addr(ctrl)) >> 16
        if value != wanted:
            errors.append(f"CTRL write {data:#010x} with strobes {strb:04b}: N_PRB {value}, "
                          f"expected {wanted}")

    # DL_SWITCH keeps its field for a write of 0 or of more than 14
    switch = REGISTERS["DL_SWITCH"][0]
    for data, strb, wanted in ((0, 0b1111, 4), (1, 0b1111, 1), (14, 0b1111, 14), (15, 0b1111, 14),
                               (0xFFFFFFF7, 0b1111, 7), (0x3, 0b1110, 7), (0xFFFFFF00, 0b0001, 7),
                               (0x5, 0b0001, 5), (4, 0b1111, 4)):
        await master.write(switch, data, strb=strb)
        value = await regs.read_addr(switch)
        if value != wanted:
            errors.append(f"DL_SWITCH write {data:#010x} with strobes {strb:04b} reads {value:#x}, "
                          f"expected {wanted}")

    # address bits [1:0] and pprot
    await master.write(REGISTERS["IRQ_EN"][0] | 2, 0x5, prot=7)
    value = await regs.read_addr(REGISTERS["IRQ_EN"][0] | 1)
    if value != 0x5:
        errors.append(f"IRQ_EN written at offset 0x036 with pprot 7 reads {value:#x}, expected 0x5")
    await regs.write_addr(REGISTERS["IRQ_EN"][0], 0)

    # allocation window fields
    for word, wanted in ((0, 0x1010), (1, 0xFFFFFFFF), (2, 0x3FFF3FFF), (3, 0xFF01)):
        for group in (0, 68):
            await regs.write_addr(alloc_address(group, word), 0xFFFFFFFF)
            value = await regs.read_addr(alloc_address(group, word))
            if value != wanted:
                errors.append(f"allocation group {group} word {word} reads {value:#x} after "
                              f"writing all ones, expected {wanted:#x}")
    await regs.write_addr(alloc_address(5, 0), 0x0FEF)
    value = await regs.read_addr(alloc_address(5, 0))
    if value != 0x0F0F:
        errors.append(f"allocation word 0 reads {value:#x} after writing 0x0fef, expected 0x0f0f")
    below = await regs.read_addr(alloc_address(4, 0))
    above = await regs.read_addr(alloc_address(6, 0))
    if below or above:
        errors.append("a window write reached a neighbouring group")

    # arming the shadow
    arm = REGISTERS["ALLOC_CTRL"][0]
    for data, wanted in ((0, 0), (0xFFFFFFFE, 0), (1, 1), (0, 1), (0xFFFFFFFE, 1)):
        await regs.write_addr(arm, data)
        value = await regs.read_addr(arm)
        if value != wanted:
            errors.append(f"ALLOC_CTRL reads {value:#x} after writing {data:#x}, expected {wanted}")

    # drops while disabled
    at = env.cycle + 4
    env.ul.extend(ul_beats(7, 0, at, 3))
    env.dl.extend(dl_beats(7, 0, at, 2))
    await env.cycles(20)
    status = await regs.read("STATUS")
    if status != ST_UL_DROP | ST_DL_DROP:
        errors.append(f"STATUS {status:#x} after dropped beats, "
                      f"expected {ST_UL_DROP | ST_DL_DROP:#x}")

    # clearing counters
    ul_drop = regs.map.counter("UL_DROP")
    dl_drop = regs.map.counter("DL_DROP")
    await master.write(ul_drop, 0, strb=0)
    value = await regs.read_addr(ul_drop)
    if value != 3:
        errors.append(f"UL_DROP_CNT {value} after a write without strobes, expected 3")
    await master.write(ul_drop, 0xFFFFFFFF, strb=0b1000)
    await master.write(dl_drop, 0x12345678, strb=0b0001)
    for name, offset in (("UL_DROP_CNT", ul_drop), ("DL_DROP_CNT", dl_drop)):
        value = await regs.read_addr(offset)
        if value:
            errors.append(f"{name} {value} after a write with one strobe, expected 0")

    # clearing status bits
    status_addr = REGISTERS["STATUS"][0]
    for data, strb, wanted in ((0, 0b1111, ST_UL_DROP | ST_DL_DROP),
                               (ST_DL_DROP, 0b0010, ST_UL_DROP | ST_DL_DROP),
                               (ST_UL_DROP, 0b0001, ST_DL_DROP)):
        await master.write(status_addr, data, strb=strb)
        value = await regs.read_addr(status_addr)
        if value != wanted:
            errors.append(f"STATUS {value:#x} after writing {data:#x} with strobes {strb:04b}, "
                          f"expected {wanted:#x}")

    # irq timing
    irq = SignalLog(dut, ["irq"], start=env.cycle)
    env.components.append(irq)
    tick = env.cycle + 2
    enabled = write_at(env, tick, REGISTERS["IRQ_EN"][0], ST_DL_DROP | ST_UL_DROP)
    cleared = write_at(env, tick + 10, status_addr, ST_DL_DROP)
    await env.until(tick + 20)
    trace = [irq.values[c]["irq"] for c in range(enabled, enabled + 3)]
    if trace != [0, 0, 1]:
        errors.append(f"irq in cycles {enabled} to {enabled + 2} after IRQ_EN written in cycle "
                      f"{enabled}: {trace}, expected [0, 0, 1]")
    trace = [irq.values[c]["irq"] for c in range(cleared, cleared + 3)]
    if trace != [1, 1, 0]:
        errors.append(f"irq in cycles {cleared} to {cleared + 2} after STATUS cleared in cycle "
                      f"{cleared}: {trace}, expected [1, 1, 0]")
    pending = await regs.read("IRQ_PENDING")
    if pending:
        errors.append(f"IRQ_PENDING {pending:#x} with STATUS clear")

    # wait states
    waits = {}
    for cycle, addr, count in timing.transfers:
        waits.setdefault(count, []).append(addr)
    if set(waits) != {1}:
        errors.append(f"wait states per transfer: { {k: len(v) for k, v in waits.items()} }")
    dut._log.info(f"{len(timing.transfers)} APB transfers checked")
    require(errors + env.protocol_errors())


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def spec_register_random(dut):
    env = await start(dut)
    master = env.regs.master
    model = TopModel(env.regs.map)
    rng = random.Random(6001)
    names = {offset: name for name, (offset, _) in REGISTERS.items()}
    counters = set(COUNTER_OFFSETS)
    reads = 0
    errors = []

    # SOFT_RST is never written, so only these writes change the registers
    for _ in range(600):
        kind = rng.random()
        if kind < 0.35:
            offset = rng.choice(list(names))
        elif kind < 0.45:
            offset = rng.choice(sorted(counters))
        elif kind < 0.85:
            offset = alloc_address(rng.randrange(MAX_GROUP), rng.randrange(4))
        else:
            offset = rng.choice(UNMAPPED)
        mapped = offset not in UNMAPPED
        if rng.random() < 0.5:
            data = rng.getrandbits(32)
            if offset == REGISTERS["CTRL"][0]:
                data &= ~0x2
                if rng.random() < 0.3:
                    data = (data & 0xFFFF) | rng.choice([0, 1, 272, 273, 274, 511]) << 16
            strb = rng.getrandbits(4)
            await master.write(offset | rng.randrange(4), data, strb=strb,
                               error_expected=not mapped)
            if mapped:
                model.apb_write(env.cycle, offset, data, strb)
            continue
        value = await master.read(offset, error_expected=not mapped)
        value = int.from_bytes(value, "little") if isinstance(value, bytes) else int(value)
        reads += 1
        if not mapped:
            wanted = 0
        elif offset >= ALLOC_WINDOW:
            group, word = divmod(offset - ALLOC_WINDOW, 16)
            wanted = model.alloc.read(group, word // 4)
        elif offset in counters:
            wanted = 0
        else:
            wanted = model.register(names[offset])
            if wanted is None:
                wanted = REGISTERS[names[offset]][1]
        if value != wanted:
            errors.append(f"read of {names.get(offset, hex(offset))} at {offset:#05x} returns "
                          f"{value:#010x}, model {wanted:#010x}")
            if len(errors) > 10:
                break
    dut._log.info(f"{reads} reads compared with the model")
    require(errors + env.protocol_errors())


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def spec_irq_per_bit(dut):
    env = await start(dut)
    n_prb = 4
    await env.configure(n_prb=n_prb, enable=False)
    slot = 990
    up, down = await plan_slot(env, n_prb, slot, [3], [0], seed=6101, ul_layers=[2], dmrs=(0,))
    ctrl = REGISTERS["CTRL"][0]

    # events of twelve kinds
    t = env.cycle + 10
    env.ul.extend(ul_beats(slot, 0, t, 1))
    env.dl.extend(dl_beats(slot, 0, t, 1))
    write_at(env, t + 10, ctrl, n_prb << 16 | 1)
    t += 30
    # half 0 of subcarrier 25 meets half 1 of 26, two lone beats at once
    beats = up.data(slot, 0, t, send=False)
    beats[59].last = True
    env.ul.extend(beats[:41] + beats[42:51] + beats[53:60])
    down.data(slot, 0, t + 100, subcarriers=[0, 1, 2, 5, 6], early=(2,))
    up.ce(slot, 0, t + 200, layers=1)
    up.data(slot + 1, 1, t + 400)
    await env.settle()
    model = env.model()
    wanted = model.status
    wanted |= int(any(occ.outcome == "missing" for occ in model.occurrences)) << 6
    wanted |= int(any(occ.outcome == "missing" for occ in model.dl_occurrences)) << 15
    status = await env.regs.read("STATUS")
    errors = []
    if status != wanted:
        errors.append(f"STATUS {status:#x}, model {wanted:#x}")
    kinds = bin(wanted).count("1")
    if kinds < 12:
        errors.append(f"test setup: {kinds} STATUS bits set")
    if model.counters["UL_LONE"] != 2:
        errors.append(f"model: UL_LONE_CNT {model.counters['UL_LONE']}")
    for name in ("UL_LONE_CNT", "UL_FRAMING_CNT", "UL_LENGTH_CNT", "UL_DROP_CNT", "DL_DROP_CNT",
                 "DL_FRAMING_CNT", "DL_OVERFLOW_CNT", "CARRY_CNT", "SWAP_CNT"):
        value = await env.regs.read(name)
        if value != model.register(name):
            errors.append(f"{name} {value}, model {model.register(name)}")

    # enable patterns
    irq_en = REGISTERS["IRQ_EN"][0]
    for bit in range(STATUS_WIDTH):
        for enable in (1 << bit, ST_ALL & ~(1 << bit)):
            await env.regs.write_addr(irq_en, enable)
            await env.cycles(3)
            pending = await env.regs.read("IRQ_PENDING")
            irq = int(dut.irq.value)
            if pending != status & enable or irq != int(bool(status & enable)):
                errors.append(f"IRQ_EN {enable:#07x}: IRQ_PENDING {pending:#x}, irq {irq}, STATUS "
                              f"{status:#x}")

    # clearing one bit at a time
    await env.regs.write_addr(irq_en, ST_ALL)
    for bit in range(STATUS_WIDTH):
        if not status >> bit & 1:
            continue
        await env.regs.write("STATUS", 1 << bit)
        status &= ~(1 << bit)
        value = await env.regs.read("STATUS")
        await env.cycles(2)
        if value != status or int(dut.irq.value) != int(bool(status)):
            errors.append(f"STATUS {value:#x} and irq {int(dut.irq.value)} after clearing bit "
                          f"{bit}, expected {status:#x}")
    require(errors + env.protocol_errors())


# resets

OUTPUTS = ["m_ul_layer_tvalid", "m_ul_layer_tdata", "m_ul_layer_tuser", "m_ul_layer_tlast",
           "m_dl_ant_tvalid", "m_dl_ant_tdata", "m_dl_ant_tuser", "m_dl_ant_tlast",
           "s_apb_pready", "irq"]


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def spec_rst_n_quiet(dut):
    ul_ready = ReadyPattern()
    dl_ready = ReadyPattern()
    env = await start(dut, ul_ready, dl_pattern=dl_ready)
    n_prb = 4
    await env.configure(n_prb=n_prb, dl_switch=1)
    slot = 5000
    up, down = await plan_slot(env, n_prb, slot, [4], [0], seed=5001, ul_layers=[6], dmrs=(0,))
    base = env.cycle + 20
    up.data(slot, 0, base)
    up.ce(slot, 0, base + 10)
    down.ce(slot, 0, base + 10 + CE_GROUP_CYCLES)
    t = base + 2 * CE_GROUP_CYCLES + SYMBOL_GAP
    up.data(slot, 1, t)
    down.data(slot, 1, t + 1)

    # offered beats, irq and an armed shadow before the reset
    stall = t + 40
    ul_ready.stall(stall, stall + 400)
    dl_ready.stall(stall, stall + 400)
    await env.regs.write("IRQ_EN", 1 << 12)
    await env.regs.write("ALLOC_CTRL", 1)
    low = stall + 30
    high = low + 6

    # CE group cut by rst_n
    cut = up.ce(slot, 0, low - 4, spacing=2, send=False)
    env.ce.extend(cut)
    probe = SignalLog(dut, OUTPUTS, start=low - 1, stop=high + 4)
    env.components.append(probe)
    env.reset.schedule(low, 0)
    env.reset.schedule(high, 1)
    await env.until(high + 10)
    errors = []
    before = probe.values[low - 1]
    if not before["m_ul_layer_tvalid"] or not before["m_dl_ant_tvalid"] or not before["irq"]:
        errors.append(f"test setup: outputs or irq not high before rst_n: {before}")
    for cycle in range(low + 1, high + 2):
        busy = {name: value for name, value in probe.values[cycle].items() if value}
        if busy:
            errors.append(f"cycle {cycle} (rst_n low at {low}, released at the edge after cycle "
                          f"{high + 1}): {sorted(busy)} not 0")
            break

    # reset values, apart from the drops after the reset
    await env.settle()
    model = env.model()
    tail = [beat for beat in cut if beat.cycle >= high + 2]
    if model.ce_drop_counts[CE_CAUSES["DISABLED"]] != 1 or not tail:
        errors.append(f"test setup: the model gives {model.ce_drop_counts} CE drops after rst_n")
    overrides = {REGISTERS["STATUS"][0]: model.register("STATUS"),
                 REGISTERS["CE_DROP_INFO"][0]: model.register("CE_DROP_INFO"),
                 env.regs.map.counter("UL_DROP"): model.register("UL_DROP_CNT"),
                 env.regs.map.counter("DL_DROP"): model.register("DL_DROP_CNT"),
                 0x140 + 4 * CE_CAUSES["DISABLED"]: 1}
    await read_all(env, errors, "after rst_n", overrides)

    # traffic after reconfiguration
    await env.configure(n_prb=n_prb, dl_switch=1)
    slot = 5002
    up, down = await plan_slot(env, n_prb, slot, [8], [0], seed=5003, ul_layers=[5], dmrs=(0,))
    base = env.cycle + 20
    up.data(slot, 0, base)
    up.ce(slot, 0, base + 10)
    down.ce(slot, 0, base + 10 + CE_GROUP_CYCLES)
    t = base + 2 * CE_GROUP_CYCLES + SYMBOL_GAP
    up.data(slot, 1, t)
    down.data(slot, 1, t + 1)
    model, report, errors2 = await finish(env, latency=False, dl_latency=False)
    errors += errors2
    require_weights(model, {(slot, 1)}, errors)
    require_dl(model, {(slot, 1)}, errors, "weights", version=(slot, 0))
    require(errors)


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def spec_soft_reset_window(dut):
    env = await start(dut)
    n_prb = 4
    env.n_prb = n_prb
    await env.configure(n_prb=n_prb, enable=False)
    ctrl = REGISTERS["CTRL"][0]
    errors = []

    # two overlapping soft resets under beats in every cycle
    t = env.cycle + 10
    env.ul.extend(ul_beats(9, 0, t, 100))
    env.dl.extend(dl_beats(9, 0, t, 100, spacing=1))
    first = write_at(env, t + 20, ctrl, n_prb << 16 | 2)
    second = write_at(env, t + 30, ctrl, n_prb << 16 | 2)
    await env.until(t + 110)
    done = [w["cycle"] for w in env.apb_monitor.writes if w["addr"] == ctrl][-2:]
    if done != [first, second]:
        errors.append(f"test setup: soft resets completed at {done}, planned {[first, second]}")
    ignored = range(first, second + SOFT_RST_CYCLES + 1)
    for name, driver in (("UL_DROP_CNT", env.ul), ("DL_DROP_CNT", env.dl)):
        wanted = sum(1 for beat in driver.sent if beat.cycle not in ignored)
        value = await env.regs.read(name)
        if value != wanted:
            errors.append(f"{name} {value}, expected {wanted}: beats of cycles {first} to "
                          f"{second + SOFT_RST_CYCLES} are ignored")
    status = await env.regs.read("STATUS")
    if status != ST_UL_DROP | ST_DL_DROP:
        errors.append(f"STATUS {status:#x} after the soft resets")

    # single beats at the window edges
    for offset, counted in ((-2, 1), (-1, 1), (0, 0), (SOFT_RST_CYCLES, 0),
                            (SOFT_RST_CYCLES + 1, 1)):
        await env.regs.write("UL_DROP_CNT", 0)
        await env.regs.write("DL_DROP_CNT", 0)
        tick = env.cycle + 5
        done = write_at(env, tick, ctrl, n_prb << 16 | 2)
        env.ul.extend(ul_beats(9, 1, done + offset, 1))
        env.dl.extend(dl_beats(9, 1, done + offset, 1))
        await env.until(done + SOFT_RST_CYCLES + 10)
        for name in ("UL_DROP_CNT", "DL_DROP_CNT"):
            value = await env.regs.read(name)
            if value != counted:
                errors.append(f"{name} {value} for a beat {offset} cycles after the completion "
                              f"cycle of a soft reset write, expected {counted}")

    # one-beat CE groups at the window edges
    # a group whose drop report would fall inside the reset is left out, because the reset
    # loses that report
    disabled = env.regs.address("CE_DROP_CNT", CE_CAUSES["DISABLED"])
    for offset, counted in ((-6, 1), (0, 0), (SOFT_RST_CYCLES, 0), (SOFT_RST_CYCLES + 1, 1)):
        await env.regs.write_addr(disabled, 0)
        tick = env.cycle + 10
        done = write_at(env, tick, ctrl, n_prb << 16 | 2)
        env.ce.send(Beat(0, structs.ce_user_t.pack(dir=0, slot=9, symbol=0, group=0), True,
                         done + offset))
        await env.until(done + SOFT_RST_CYCLES + 12)
        value = await env.regs.read_addr(disabled)
        if value != counted:
            errors.append(f"CE_DROP_CNT[DISABLED] {value} for a one-beat group {offset} cycles "
                          f"after the completion cycle of a soft reset write, expected {counted}")

    # window write during the reset
    done = write_at(env, env.cycle + 5, ctrl, n_prb << 16 | 2)
    written = write_at(env, done + 2, alloc_address(9, 1), 0x13572468)
    await env.until(written + 2)
    value = await env.regs.read_addr(alloc_address(9, 1))
    if written > done + SOFT_RST_CYCLES or value != 0x13572468:
        errors.append(f"allocation word written {written - done} cycles into the soft reset reads "
                      f"{value:#x}")
    await env.regs.write_addr(alloc_address(9, 1), 0)

    # CTRL.SOFT_RST readback
    for offset, wanted in ((2, 1), (SOFT_RST_CYCLES, 1), (SOFT_RST_CYCLES + 1, 0)):
        tick = env.cycle + 5
        done = write_at(env, tick, ctrl, n_prb << 16 | 2)
        read = read_addr_at(env, done + offset - 2, ctrl)
        await env.until(read + 2)
        transfer = transfer_at(env, read)
        value = None if transfer is None else transfer["rdata"] >> 1 & 1
        if value != wanted:
            errors.append(f"CTRL.SOFT_RST sampled {offset} cycles after the soft reset write: "
                          f"{value}, expected {wanted}")
    await env.regs.write("UL_DROP_CNT", 0)
    await env.regs.write("DL_DROP_CNT", 0)
    await env.regs.write_addr(disabled, 0)
    await env.regs.write("STATUS", ST_ALL)

    # CE group cut by a soft reset
    await env.configure(n_prb=n_prb)
    slot = 5100
    up, down = await plan_slot(env, n_prb, slot, [0], [0], seed=5101, ul_layers=[4], dmrs=(0,))
    base = env.cycle + 20
    up.data(slot, 0, base)
    cut = up.ce(slot, 0, base + 10, send=False)
    env.ce.extend(cut[:3])
    done = write_at(env, base + 20, ctrl, n_prb << 16 | 3)
    await env.until(done + 2)
    whole = up.ce(slot, 0, done + SOFT_RST_CYCLES + 1)
    up.data(slot, 1, env.cycle + 5 + CE_GROUP_CYCLES + SYMBOL_GAP)
    model, report, errors2 = await finish(env)
    errors += errors2
    if whole[0].cycle != done + SOFT_RST_CYCLES + 1:
        errors.append("test setup: the CE group does not start in the first cycle after the reset")
    require_weights(model, {(slot, 1)}, errors)
    await registers(env, model, report, ["RETIRE_UL_CNT", "STATUS", "CE_DROP_INFO",
                                         "UL_DROP_CNT", "MISSING_CNT"], errors)
    await ce_drop_counts(env, errors, {})
    require(errors)


# requests that meet at a slot boundary

def first_cycle(beats):
    return beats[0].cycle if beats and beats[0].cycle is not None else None


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def spec_ce_at_slot_boundary(dut):
    env = await start(dut)
    n_prb = 8
    await env.configure(n_prb=n_prb, dl_switch=1)
    up = Uplink(env, n_prb, seed=5201)
    up.plan(500, layers=[4, 6], dmrs=[0])
    await up.program(500)
    base = env.cycle + 20
    up.data(500, 0, base)
    up.ce(500, 0, base + 10)
    up.data(500, 1, base + 2 * CE_GROUP_CYCLES + SYMBOL_GAP)
    await env.settle()

    # next slot with downlink layers and no SRS
    entries = up.plan(501, layers=[4, 6], dmrs=[0])
    down = Downlink(env, n_prb, seed=5202)
    down.plan(501, [3, 0], [5], entries=entries)
    await up.program(501)

    # boundary, CE and layer beat in one cycle
    boundary = env.cycle + 20
    data = up.data(501, 0, boundary)
    late = up.ce(501, 0, boundary, groups=[0])
    kept = up.ce(501, 0, boundary + 8, groups=[1])
    layer = down.data(501, 0, boundary, subcarriers=list(range(48)), last_on_end=False)
    up.data(501, 1, boundary + 2 * CE_GROUP_CYCLES + SYMBOL_GAP)
    await env.settle()
    starts = [first_cycle(beats) for beats in (data, late, layer)] + [first_cycle(kept)]
    wanted_starts = [boundary] * 3 + [boundary + 8]

    # CE groups just after the boundary
    for slot, offset in ((502, 1), (503, 2)):
        up.plan(slot, layers=[4, 6], dmrs=[0])
        await up.program(slot)
        boundary = env.cycle + 20
        data = up.data(slot, 0, boundary)
        ce = up.ce(slot, 0, boundary + offset, groups=[0, 1])
        up.data(slot, 1, boundary + 2 * CE_GROUP_CYCLES + SYMBOL_GAP)
        await env.settle()
        starts += [first_cycle(data), first_cycle(ce)]
        wanted_starts += [boundary, boundary + offset]
    model, report, errors = await finish(env)
    if starts != wanted_starts:
        errors.append(f"test setup: first beats at {starts}, planned {wanted_starts}")
    causes = [(ce["tags"]["slot"], ce["tags"]["group"], ce["cause"]) for ce in model.ce_groups
              if ce["tags"]["slot"] > 500]
    if causes != [(501, 0, "LATE"), (501, 1, None), (502, 0, None), (502, 1, None),
                  (503, 0, None), (503, 1, None)]:
        errors.append(f"model: CE groups {causes}")
    for occ in model.occurrences:
        if (occ.slot, occ.symbol) == (501, 1):
            wanted = "missing" if occ.group == 0 else "weights"
            if occ.outcome != wanted:
                errors.append(f"model: symbol 1 group {occ.group} is {occ.outcome}")
    require_weights(model, {(501, 0), (502, 1), (503, 1)}, errors)
    require_dl(model, {(501, 0)}, errors, "missing")
    await ce_drop_counts(env, errors, {"LATE": 1})
    await registers(env, model, report, ["CE_DROP_INFO", "RETIRE_UL_CNT", "MISSING_CNT",
                                         "DL_MISSING_CNT", "SWAP_CNT", "CARRY_CNT"], errors)
    require(errors)


async def dmrs_slot(env, up, slot, dmrs, first_write=None, at_boundary=None):
    """Data of symbols 0 to dmrs, the CE of symbol dmrs and data one symbol later; returns
    whether the first beat and first_write (tick offset, address, value) came at their cycles.
    at_boundary(cycle) can queue more beats around the boundary beat."""
    boundary = env.cycle + 20
    if at_boundary is not None:
        at_boundary(boundary)
    written = None
    if first_write is not None:
        offset, addr, value = first_write
        written = write_at(env, boundary + offset - 3, addr, value)
    first = up.data(slot, 0, boundary)
    for symbol in range(1, dmrs + 1):
        up.data(slot, symbol, boundary + 300 * symbol)
    up.ce(slot, dmrs, boundary + 300 * dmrs + 10)
    up.data(slot, dmrs + 1, boundary + 300 * dmrs + 10 + CE_GROUP_CYCLES + SYMBOL_GAP)
    await env.settle()
    placed = first_cycle(first) == boundary and (
        written is None or transfer_from(env, written, addr, True) is not None)
    return placed


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def spec_alloc_at_slot_boundary(dut):
    env = await start(dut)
    n_prb = 4
    await env.configure(n_prb=n_prb)
    up = Uplink(env, n_prb, seed=5301)
    arm = REGISTERS["ALLOC_CTRL"][0]
    length = env.regs.address("CE_DROP_CNT", CE_CAUSES["LENGTH"])
    symbol = env.regs.address("CE_DROP_CNT", CE_CAUSES["SYMBOL"])
    errors = []
    up.plan(600, layers=[4], dmrs=[0])
    await up.program(600)
    await dmrs_slot(env, up, 600, 0)

    # arm at and after the boundary
    up.plan(601, layers=[4], dmrs=[2])
    await up.program(601, arm=False)
    placed = await dmrs_slot(env, up, 601, 2, (0, arm, 1))
    armed_after = await env.regs.read_addr(arm)
    up.plan(602, layers=[5], dmrs=[1])
    await up.program(602, arm=False)
    up.slots[602] = dict(up.slots[601])
    placed &= await dmrs_slot(env, up, 602, 2, (1, arm, 1))
    armed_late = await env.regs.read_addr(arm)
    up.plan(603, layers=[5], dmrs=[1])
    placed &= await dmrs_slot(env, up, 603, 1)
    if not placed:
        errors.append("test setup: an arm did not complete at its planned cycle")
    if (armed_after, armed_late) != (0, 1):
        errors.append(f"ALLOC_CTRL reads {armed_after} after a boundary that met the arm and "
                      f"{armed_late} after an arm one cycle after the boundary, expected 0 and 1")

    # window writes at and after the boundary
    for slot, offset in ((604, 0), (605, 1), (606, 2), (607, 3), (608, 5)):
        await env.regs.write_addr(length, 0)
        await env.regs.write_addr(symbol, 0)
        up.plan(slot, layers=[5], dmrs=[1])
        await up.program(slot)
        planned = env.cycle + 20 + offset
        placed = await dmrs_slot(env, up, slot, 1, (offset, alloc_address(0, 0), 0))
        shadow = await env.regs.read_addr(alloc_address(0, 0))
        drops = await env.regs.read_addr(length), await env.regs.read_addr(symbol)
        if not placed:
            errors.append(f"test setup: the window write of slot {slot} is not at its cycle")
        # the swap's copy starts at the edge that ends the second cycle after the boundary
        # cycle, so a write whose access phase reaches past it is held
        write = transfer_from(env, planned, alloc_address(0, 0), True)
        if write is not None and (write["waits"] > 1) != (offset >= 3):
            errors.append(f"window write {offset} cycles after the boundary beat of slot {slot} "
                          f"had {write['waits']} wait states")
        if shadow or drops != (0, 0):
            errors.append(f"window write {offset} cycles after the boundary beat of slot {slot}: "
                          f"shadow word 0 reads {shadow:#x}, CE drops for LENGTH and SYMBOL "
                          f"{drops}, expected 0 and no drop")

    # carried table
    up.slots[609] = dict(up.slots[608])
    await dmrs_slot(env, up, 609, 1)
    model, report, errors2 = await finish(env)
    errors += errors2
    require_weights(model, {(601, 1), (601, 3), (602, 3), (603, 2), (609, 0), (609, 1),
                            (609, 2)}, errors)
    await registers(env, model, report, ["SWAP_CNT", "CARRY_CNT", "MISSING_CNT", "ALLOC_CTRL"],
                    errors)
    require(errors)


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def spec_reads_at_slot_boundary(dut):
    env = await start(dut)
    n_prb = 1
    await env.configure(n_prb=n_prb)
    up = Uplink(env, n_prb, seed=5311)
    entry = alloc_address(0, 1)
    status = REGISTERS["STATUS"][0]
    arm = REGISTERS["ALLOC_CTRL"][0]
    swaps = env.regs.address("SWAP_CNT")
    carries = env.regs.address("CARRY_CNT")
    slot_bit = 1 << STATUS_BITS.index("SLOT")
    carry_bit = 1 << STATUS_BITS.index("CARRY")
    errors = []

    # one boundary per read, whose wait cycle is the boundary cycle plus offset
    slot = 700
    await env.write_alloc([{"ul_layers": 0}])
    up.data(slot, 0, env.cycle + 20)
    await env.settle()
    for addr, armed_offsets in ((entry, (0, 2)), (status, (0, 2)), (swaps, (0, 1, 2, 3)),
                                (carries, ()), (arm, (0, 1, 2, 3))):
        for offset in range(4):
            slot += 1
            armed = offset in armed_offsets
            shadow = slot << 16 | 0x0400 | offset
            await env.regs.write_addr(entry, shadow)
            if armed:
                await env.regs.write_addr(arm, 1)
            await env.regs.write_addr(status, 0xFFFFFFFF)
            await env.regs.write_addr(swaps, 0)
            await env.regs.write_addr(carries, 0)
            before = {entry: shadow, status: 0, swaps: 0, carries: 0, arm: int(armed)}
            after = {entry: shadow, status: slot_bit | (0 if armed else carry_bit),
                     swaps: int(armed), carries: int(not armed), arm: 0}
            boundary = env.cycle + 20
            done = read_addr_at(env, boundary + offset - 2, addr)
            beats = up.data(slot, 0, boundary)
            await env.settle()
            transfer = transfer_at(env, done)
            if addr == entry and armed and offset >= 2:
                # the swap's copy holds a window read whose access phase reaches past the edge
                # that ends the second cycle after the boundary cycle
                transfer = transfer_from(env, done, addr, False)
                if transfer is None or transfer["waits"] < 2:
                    errors.append(f"window read with its wait cycle at boundary + {offset} of a "
                                  f"swap was not held by the shadow copy")
            wanted = (before if offset < 3 else after)[addr]
            if first_cycle(beats) != boundary or transfer is None or transfer["write"]:
                errors.append(f"test setup: the read of {addr:#x} at boundary + {offset} or the "
                              f"boundary beat of slot {slot} is not at its cycle")
            elif transfer["rdata"] != wanted:
                errors.append(f"read of {addr:#x} with its wait cycle at boundary + {offset} "
                              f"({'swap' if armed else 'carry'}) returns "
                              f"{transfer['rdata']:#x}, expected {wanted:#x}")
    model, report, errors2 = await finish(env)
    errors += errors2
    await registers(env, model, report, ["SWAP_CNT", "CARRY_CNT", "ALLOC_CTRL", "UL_LENGTH_CNT",
                                         "UL_FRAMING_CNT"], errors)
    require(errors)


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def spec_unaccepted_beats_no_boundary(dut):
    env = await start(dut)
    n_prb = 4
    await env.configure(n_prb=n_prb)
    slot = 650
    up, down = await plan_slot(env, n_prb, slot, [6], [0], seed=5351, ul_layers=[3], dmrs=(0,))
    await dmrs_slot(env, up, slot, 0)
    up2, down2 = await plan_slot(env, n_prb, slot + 1, [6], [0], seed=5352, ul_layers=[5],
                                 dmrs=(1,))
    swaps = await env.regs.read("SWAP_CNT")
    ctrl = REGISTERS["CTRL"][0]
    errors = []

    # beats of the next slot that are not accepted
    t = env.cycle + 10
    env.ul.extend([Beat(0, ul_user(slot + 1, 0, 12 * n_prb + 5, 0), False, t)])
    write_at(env, t + 2, ctrl, n_prb << 16)
    env.ul.extend(ul_beats(slot + 1, 0, t + 8, 2))
    write_at(env, t + 8, ctrl, n_prb << 16 | 1)
    # layer beats cause boundaries too, so these two are not accepted either
    env.dl.extend([Beat(0, dl_user(slot + 1, 0, 0), False, t + 9),
                   Beat(0, dl_user(slot + 1, 0, 12 * n_prb + 1), False, t + 20)])
    await env.until(t + 100)
    armed = await env.regs.read("ALLOC_CTRL")
    after = await env.regs.read("SWAP_CNT")
    if (armed, after) != (1, swaps):
        errors.append(f"ALLOC_CTRL {armed} and SWAP_CNT {after} (was {swaps}) after beats that "
                      "were not accepted, expected the shadow still armed and no swap")

    # real boundary, caused by a layer beat one cycle before the antenna beat
    early = []
    placed = await dmrs_slot(env, up2, slot + 1, 1, at_boundary=lambda cycle: early.extend(
        down2.data(slot + 1, 2, cycle - 1, subcarriers=[0, 1, 2], last_on_end=False)))
    model, report, errors2 = await finish(env)
    errors += errors2
    if not placed or first_cycle(early) is None:
        errors.append("test setup: the boundary beat or the layer beat before it is not at its "
                      "cycle")
    for occ in model.dl_occurrences:
        if (occ.slot, occ.symbol) == (slot + 1, 2) and (occ.outcome, occ.layers) != ("missing", 6):
            errors.append(f"model: the layer beat that causes the boundary is {occ.outcome} "
                          f"with {occ.layers} layers")
    if [boundary[3] for boundary in model.boundaries[-1:]] != ["dl"]:
        errors.append(f"model: last boundary {model.boundaries[-1:]}, expected one caused by "
                      "the layer beat")
    require_weights(model, {(slot + 1, 0), (slot + 1, 1), (slot + 1, 2)}, errors)
    await ce_drop_counts(env, errors, {})
    await registers(env, model, report, ["SWAP_CNT", "CARRY_CNT", "UL_FRAMING_CNT",
                                         "UL_DROP_CNT", "DL_MISSING_CNT", "MISSING_CNT", "DL_DROP_CNT",
                                         "DL_FRAMING_CNT"], errors)
    require(errors)


# weight versions

@cocotb.test(timeout_time=60, timeout_unit="ms")
async def spec_version_rules(dut):
    env = await start(dut)
    n_prb = 8
    await env.configure(n_prb=n_prb)
    up = Uplink(env, n_prb, seed=5401)

    # three DMRS bits
    up.plan(700, layers=[4, 7], dmrs=[1, 4, 9])
    await up.program(700)
    at = env.cycle + 20
    for symbol in (0, 1, 2, 4, 5, 9, 10):
        up.data(700, symbol, at)
        if symbol in (1, 4, 9):
            up.ce(700, symbol, at + 10)
            at += 2 * CE_GROUP_CYCLES + SYMBOL_GAP
        else:
            at += 300
    await env.settle()

    # slot number gap
    up.plan(702, layers=[4, 7], dmrs=[6])
    await up.program(702)
    at = env.cycle + 20
    up.data(702, 0, at)
    up.data(702, 3, at + 300)
    up.data(702, 6, at + 600)
    up.ce(702, 6, at + 610)
    up.data(702, 7, at + 610 + 2 * CE_GROUP_CYCLES + SYMBOL_GAP)
    await env.settle()
    up.plan(703, layers=[4, 7], dmrs=[5])
    await up.program(703)
    up.data(703, 0, env.cycle + 20)
    model, report, errors = await finish(env)

    wanted = {(700, 2): (700, 0), (700, 4): (700, 0), (700, 5): (700, 1), (700, 9): (700, 1),
              (700, 10): (700, 1), (702, 7): (702, 0), (703, 0): (702, 0)}
    require_weights(model, set(wanted), errors)
    for occ in model.occurrences:
        position = (occ.slot, occ.symbol)
        if position in wanted and occ.version.key() != wanted[position]:
            errors.append(f"model: {position} requires {occ.version}, expected {wanted[position]}")
        if position in ((700, 0), (700, 1), (702, 0), (702, 3), (702, 6)) \
                and occ.outcome != "missing":
            errors.append(f"model: {position} group {occ.group} is {occ.outcome}, not missing")
    await ce_drop_counts(env, errors, {"SYMBOL": 2})
    await registers(env, model, report, ["MISSING_CNT", "RETIRE_UL_CNT", "CE_DROP_INFO"], errors)
    require(errors)


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def spec_skipped_dmrs_symbol(dut):
    env = await start(dut)
    n_prb = 8
    await env.configure(n_prb=n_prb)
    up = Uplink(env, n_prb, seed=5451)
    slot = 1000
    up.plan(slot, layers=[6, 3], dmrs=[1, 3])
    await up.program(slot)

    # second DMRS symbol not sent
    t = env.cycle + 20
    up.data(slot, 0, t)
    up.data(slot, 1, t + 300)
    up.ce(slot, 1, t + 310)
    t += 310 + 2 * CE_GROUP_CYCLES + SYMBOL_GAP
    up.data(slot, 2, t)
    up.ce(slot, 3, t + 300)
    t += 300 + 2 * CE_GROUP_CYCLES + SYMBOL_GAP
    up.data(slot, 4, t)
    up.data(slot, 5, t + SYMBOL_GAP)
    model, report, errors = await finish(env)
    require_weights(model, {(slot, 2), (slot, 5)}, errors)
    for occ in model.occurrences:
        wanted = {2: (slot, 0), 4: (slot, 1), 5: (slot, 1)}.get(occ.symbol)
        if wanted and occ.version.key() != wanted:
            errors.append(f"model: symbol {occ.symbol} requires {occ.version}, expected {wanted}")
    await registers(env, model, report, ["MISSING_CNT", "TIMEOUT_CNT", "RETIRE_UL_CNT"], errors)
    await ce_drop_counts(env, errors, {})
    require(errors)


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def spec_dl_layers_across_boundary(dut):
    env = await start(dut)
    n_prb = 8
    await env.configure(n_prb=n_prb, dl_switch=1)
    slot = 1100
    up, down = await plan_slot(env, n_prb, slot, [6, 6], [0], seed=5461)
    base = env.cycle + 20
    open_slot(up, slot, base)
    down.ce(slot, 0, base + 60)
    await env.until(base + 60 + 2 * CE_GROUP_CYCLES + SYMBOL_GAP)

    # boundary inside a downlink occurrence
    up2, down2 = await plan_slot(env, n_prb, slot + 1, [0, 6], [0], seed=5462)
    t = env.cycle + 20
    layers = down.data(slot, 13, t)
    open_slot(up2, slot + 1, t + 41)
    down2.data(slot + 1, 0, t + 400)
    model, report, errors = await finish(env)
    if layers[20].cycle >= t + 41 or layers[21].cycle <= t + 41:
        errors.append("test setup: the boundary beat is not inside group 0")
    require_dl(model, {(slot, 13)}, errors, "weights", version=(slot, 0))
    for occ in model.dl_occurrences:
        if occ.slot == slot + 1:
            wanted = "zero" if occ.group == 0 else "weights"
            if occ.outcome != wanted:
                errors.append(f"model: slot {slot + 1} group {occ.group} is {occ.outcome}")
    await registers(env, model, report, ["DL_MISSING_CNT", "DL_FRAMING_CNT", "SWAP_CNT"], errors)
    require(errors)


# H slots

@cocotb.test(timeout_time=40, timeout_unit="ms")
async def spec_inflight_zero_slots(dut):
    env = await start(dut)
    n_prb = H_SLOTS * PRB_PER_GROUP
    await env.configure(n_prb=n_prb, dl_inflight=0, dl_switch=1)
    slot = 710
    up, down = await plan_slot(env, n_prb, slot, [2] * 10 + [0] * 6, [1], seed=5501,
                               ul_layers=[0] * 10 + [3] + [0] * 5, dmrs=(1,))
    base = env.cycle + 20
    open_slot(up, slot, base)
    up.data(slot, 1, base + 300)

    # freed slot against a new downlink group
    at = base + 400
    down.ce(slot, 1, at, groups=range(7), period=4)
    await env.until(at + 40)
    errors = []
    for offset, wanted in ((1, "NO_SLOT"), (2, "NO_SLOT"), (3, "NO_SLOT"), (4, "NO_SLOT"),
                           (5, "LENGTH")):
        start_cycle = env.cycle + 10
        short = down.ce(slot, 1, start_cycle, groups=[7], layers=1)
        single = down.ce(slot, 1, short[-1].at + offset, groups=[8], send=False)[:1]
        single[0].last = True
        env.ce.extend(single)
        await env.until(single[0].at + 20)
        if single[0].cycle != short[-1].cycle + offset:
            errors.append(f"test setup: one-beat group at {single[0].cycle}")
        info = await env.regs.read("CE_DROP_INFO")
        if info != CE_CAUSES[wanted] | 8 << 8 | 1 << 15:
            errors.append(f"one-beat downlink group starting {offset} cycles after the last beat "
                          f"of a dropped group that held the eighth slot: CE_DROP_INFO {info:#x}, "
                          f"expected {wanted} for group 8")

    # eighth slot, ninth group and an uplink group
    at = env.cycle + 10
    taken = down.ce(slot, 1, at, groups=[8])
    refused = down.ce(slot, 1, at + 4, groups=[9])
    uplink = up.ce(slot, 1, at + 8, groups=[10])
    await env.until(at + 3000)
    cycles = [first_cycle(beats) for beats in (taken, refused, uplink)]
    if cycles != [at, at + 4, at + 8]:
        errors.append(f"test setup: CE groups start at {cycles}")
    retired = await env.regs.read("RETIRE_DL_CNT")
    if retired:
        errors.append(f"RETIRE_DL_CNT {retired} while DL_INFLIGHT is 0")

    # issue allowed again
    await env.regs.write("DL_INFLIGHT", 8)
    t = env.cycle + 3000
    up.data(slot, 2, t)
    down.data(slot, 2, t + 1)
    model, report, errors2 = await finish(env)
    errors += errors2
    for occ in model.dl_occurrences:
        if occ.symbol != 2 or occ.outcome == "zero":
            continue
        wanted = "missing" if occ.group in (7, 9) else "weights"
        if occ.outcome != wanted:
            errors.append(f"model: downlink group {occ.group} is {occ.outcome}, expected {wanted}")
    for occ in model.occurrences:
        if (occ.slot, occ.symbol) != (slot, 2):
            continue
        wanted = "weights" if occ.group == 10 else "zero"
        if occ.outcome != wanted:
            errors.append(f"model: uplink group {occ.group} is {occ.outcome}, expected {wanted}")
    await ce_drop_counts(env, errors, {}, {"NO_SLOT": 5, "LENGTH": 6})
    await registers(env, model, report, ["RETIRE_DL_CNT", "RETIRE_UL_CNT", "DL_MISSING_CNT",
                                         "MISSING_CNT", "CE_DROP_INFO"], errors)
    require(errors)


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def spec_soft_reset_frees_slots(dut):
    env = await start(dut)
    n_prb = 8
    env.n_prb = n_prb
    await env.configure(n_prb=n_prb, dl_inflight=0, dl_switch=1)
    slot = 720
    up, down = await plan_slot(env, n_prb, slot, [2, 3], [1, 5], seed=5521, ul_layers=[4, 0],
                               dmrs=(1,))
    base = env.cycle + 20
    open_slot(up, slot, base)

    # posted jobs lost at a soft reset
    down.ce(slot, 1, base + 100, groups=[0, 1] * 4, period=8)
    await env.until(base + 300)
    ctrl = REGISTERS["CTRL"][0]
    done = write_at(env, env.cycle + 5, ctrl, n_prb << 16 | 3)
    await env.until(done + SOFT_RST_CYCLES + 5)

    # slots after the reset
    at = env.cycle + 10
    down.ce(slot, 5, at, groups=[0, 1] * 4, period=8)
    down.ce(slot, 5, at + 64, groups=[1])
    up.ce(slot, 1, at + 80, groups=[0])
    await env.until(at + 300)
    errors = []
    retired = await env.regs.read("RETIRE_DL_CNT")
    if retired:
        errors.append(f"RETIRE_DL_CNT {retired} while DL_INFLIGHT is 0")
    await env.regs.write("DL_INFLIGHT", 8)
    t = env.cycle + 3000
    up.data(slot, 2, t)
    down.data(slot, 6, t + 1)
    model, report, errors2 = await finish(env)
    errors += errors2
    # each group's four SRS groups of symbol 5 carry one version, the last one pending
    require_dl(model, {(slot, 6)}, errors, "weights", version=(slot, 5))
    for occ in model.occurrences:
        if occ.symbol == 2 and occ.outcome != ("weights" if occ.group == 0 else "zero"):
            errors.append(f"model: uplink group {occ.group} of symbol 2 is {occ.outcome}")
    retired = await env.regs.read("RETIRE_DL_CNT")
    if retired != 8:
        errors.append(f"RETIRE_DL_CNT {retired}, expected 8: the jobs posted before the soft "
                      "reset are lost")
    await ce_drop_counts(env, errors, {}, {"NO_SLOT": 1})
    await registers(env, model, report, ["CE_DROP_INFO", "DL_MISSING_CNT", "MISSING_CNT",
                                         "DL_CANCEL_CNT", "DL_PROMOTE_CNT"], errors)
    require(errors)


# CE drops

@cocotb.test(timeout_time=40, timeout_unit="ms")
async def spec_ce_drop_priority(dut):
    env = await start(dut)
    n_prb = 8
    await env.configure(n_prb=n_prb)
    up = Uplink(env, n_prb, seed=5601)
    slot = 800
    up.plan(slot, layers=[4, 6], dmrs=[3])
    await up.program(slot)
    base = env.cycle + 20
    up.data(slot, 2, base)
    ctrl = REGISTERS["CTRL"][0]
    errors = []

    # groups with several causes
    cases = [
        ("GROUP", 5, dict(group=5, slot=790, symbol=2), 1, None),
        ("LATE", 1, dict(slot=790, symbol=2), 1, 2),
        ("SYMBOL", 1, dict(symbol=2), 1, 4),
        ("GROUP", 6, dict(group=6), 0, None),
        ("DISABLED", 7, dict(group=7, slot=790), 1, None),
    ]
    at = base + 400
    for cause, group, tags, source, layers in cases:
        beats = up.ce(slot, 3, at, groups=[source], layers=layers, send=False, spacing=2)
        retag(beats, **tags)
        env.ce.extend(beats)
        if cause == "DISABLED":
            write_at(env, at - 3, ctrl, n_prb << 16)
            write_at(env, at + 3, ctrl, n_prb << 16 | 1)
        await env.until(beats[-1].at + 20)
        info = await env.regs.read("CE_DROP_INFO")
        wanted = CE_CAUSES[cause] | group << 8
        if info != wanted:
            errors.append(f"CE_DROP_INFO {info:#x} after a group of {sorted(tags.items())}, "
                          f"expected {cause} for group {group} ({wanted:#x})")
        at = env.cycle + 20

    # tags from the first beat
    beats = up.ce(slot, 3, at, groups=[0], send=False)
    retag(beats[1:], group=1, symbol=2, slot=790)
    wrong_first = up.ce(slot, 3, at + 20, groups=[1], send=False)
    retag(wrong_first[:1], group=6)
    env.ce.extend(beats + wrong_first)
    up.data(slot, 3, at + 100)
    up.data(slot, 4, at + 100 + 2 * CE_GROUP_CYCLES + SYMBOL_GAP)
    model, report, errors2 = await finish(env)
    errors += errors2
    for occ in model.occurrences:
        if occ.symbol == 4:
            wanted = "weights" if occ.group == 0 else "missing"
            if occ.outcome != wanted:
                errors.append(f"model: symbol 4 group {occ.group} is {occ.outcome}")
    await ce_drop_counts(env, errors, {"GROUP": 3, "LATE": 1, "SYMBOL": 1, "DISABLED": 1})
    await registers(env, model, report, ["CE_DROP_INFO", "RETIRE_UL_CNT", "MISSING_CNT",
                                         "STATUS"], errors)
    require(errors)


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def spec_ce_drop_direction(dut):
    env = await start(dut)
    n_prb = 8
    await env.configure(n_prb=n_prb, dl_inflight=0, dl_switch=1)
    slot = 900
    up, down = await plan_slot(env, n_prb, slot, [2, 3], [5], seed=5801, ul_layers=[4, 6],
                               dmrs=(3,))
    up.data(slot, 2, env.cycle + 20)
    await env.settle()
    ctrl = REGISTERS["CTRL"][0]
    errors = []

    # every cause in both directions
    cases = [
        (0, "LENGTH", 0, up, 3, dict(groups=[0], layers=3), {}),
        (1, "LENGTH", 1, down, 5, dict(groups=[1], layers=2), {}),
        (0, "SYMBOL", 1, up, 3, dict(groups=[1]), dict(symbol=2)),
        (1, "SYMBOL", 0, down, 5, dict(groups=[0]), dict(symbol=3)),
        (0, "GROUP", 5, up, 3, dict(groups=[0]), dict(group=5)),
        (1, "GROUP", 6, down, 5, dict(groups=[1]), dict(group=6)),
        (0, "LATE", 0, up, 3, dict(groups=[0]), dict(slot=890)),
        (1, "LATE", 1, down, 5, dict(groups=[1]), dict(slot=890)),
        (0, "DISABLED", 1, up, 3, dict(groups=[1]), {}),
        (1, "DISABLED", 0, down, 5, dict(groups=[0]), {}),
    ]
    for direction, cause, group, source, symbol, options, tags in cases:
        at = env.cycle + 20
        beats = source.ce(slot, symbol, at, send=False, spacing=2, **options)
        if tags:
            retag(beats, **tags)
        env.ce.extend(beats)
        if cause == "DISABLED":
            write_at(env, at - 3, ctrl, n_prb << 16)
            write_at(env, at + 3, ctrl, n_prb << 16 | 1)
        await env.until(beats[-1].at + 20)
        info = await env.regs.read("CE_DROP_INFO")
        wanted = CE_CAUSES[cause] | group << 8 | direction << 15
        if info != wanted:
            errors.append(f"CE_DROP_INFO {info:#x} after a {('uplink', 'downlink')[direction]} "
                          f"{cause} drop of group {group}, expected {wanted:#x}")

    # downlink NO_SLOT
    at = env.cycle + 20
    down.ce(slot, 5, at, groups=[0, 1] * 4, period=8)
    refused = down.ce(slot, 5, at + 64, groups=[1])
    up.ce(slot, 3, at + 80)
    await env.until(at + 300)
    info = await env.regs.read("CE_DROP_INFO")
    if first_cycle(refused) != at + 64 or info != 1 << 8 | 1 << 15:
        errors.append(f"CE_DROP_INFO {info:#x} after the ninth downlink group, expected NO_SLOT "
                      "for downlink group 1 (0x8100)")

    # DISABLED before NO_SLOT
    at = env.cycle + 20
    disabled = down.ce(slot, 5, at, groups=[0], spacing=2)
    write_at(env, at - 3, ctrl, n_prb << 16)
    write_at(env, at + 3, ctrl, n_prb << 16 | 1)
    await env.until(disabled[-1].at + 20)
    info = await env.regs.read("CE_DROP_INFO")
    if info != CE_CAUSES["DISABLED"] | 1 << 15:
        errors.append(f"CE_DROP_INFO {info:#x} after a disabled downlink group that also found "
                      f"eight slots held, expected DISABLED for group 0 "
                      f"({CE_CAUSES['DISABLED'] | 1 << 15:#x})")
    await env.regs.write("DL_INFLIGHT", 8)
    t = env.cycle + 3000
    up.data(slot, 4, t)
    down.data(slot, 6, t + 1)
    model, report, errors2 = await finish(env)
    errors += errors2
    require_weights(model, {(slot, 4)}, errors)
    require_dl(model, {(slot, 6)}, errors, "weights", version=(slot, 5))
    wanted = {"LENGTH": 1, "SYMBOL": 1, "GROUP": 1, "LATE": 1, "DISABLED": 1}
    dl_wanted = dict(wanted, NO_SLOT=1, DISABLED=2)
    if model_drops(model) != ({c: wanted.get(c, 0) for c in CE_CAUSES},
                              {c: dl_wanted.get(c, 0) for c in CE_CAUSES}):
        errors.append(f"model: drops {model_drops(model)}")
    await ce_drop_counts(env, errors, wanted, dl_wanted)
    await registers(env, model, report, ["CE_DROP_INFO", "STATUS", "RETIRE_UL_CNT",
                                         "RETIRE_DL_CNT", "MISSING_CNT", "DL_MISSING_CNT"], errors)
    require(errors)


# events that meet register accesses

@cocotb.test(timeout_time=40, timeout_unit="ms")
async def spec_drop_report_collisions(dut):
    env = await start(dut)
    n_prb = 8
    await env.configure(n_prb=n_prb)
    up = Uplink(env, n_prb, seed=5701)
    slot = 720
    up.plan(slot, layers=[4, 6], dmrs=[3])
    await up.program(slot)
    up.data(slot, 2, env.cycle + 20)
    await env.settle()
    counter = env.regs.address("CE_DROP_CNT", CE_CAUSES["GROUP"])
    info = REGISTERS["CE_DROP_INFO"][0]
    status = REGISTERS["STATUS"][0]
    errors = []

    def dropped_group(at, group):
        beats = up.ce(slot, 3, at, groups=[0], layers=1, send=False)
        retag(beats, group=group)
        env.ce.extend(beats)
        return beats[-1].at

    # each case leaves a drop of group 5 in the registers, then meets the report of a drop of
    # group 6, 4 cycles after its last beat, with an access
    cases = [("clear counter", 3, 1), ("clear counter", 4, 1), ("clear counter", 5, 0),
             ("read counter", 4, 1), ("read counter", 5, 2),
             ("read info", 4, 5), ("read info", 5, 6),
             ("clear status", 3, 1), ("clear status", 4, 1), ("clear status", 5, 0)]
    for action, offset, wanted in cases:
        await env.regs.write_addr(counter, 0)
        last = dropped_group(env.cycle + 5, 5)
        await env.until(last + 20)
        last = dropped_group(env.cycle + 10, 6)
        if action == "clear counter":
            write_at(env, last + offset - 3, counter, 0)
        elif action == "clear status":
            write_at(env, last + offset - 3, status, ST_CE_DROP)
        else:
            read_addr_at(env, last + offset - 2, counter if action == "read counter" else info)
        await env.until(last + 20)
        transfer = transfer_at(env, last + offset) if action.startswith("clear") else \
            transfer_at(env, last + offset + 1)
        if transfer is None or env.ce.sent[-1].cycle != last:
            errors.append(f"test setup: {action} not at {offset} cycles after the last beat")
            continue
        if action == "clear counter":
            seen = await env.regs.read_addr(counter)
        elif action == "clear status":
            seen = (await env.regs.read_addr(status)) >> 4 & 1
        elif action == "read counter":
            seen = transfer["rdata"]
        else:
            seen = transfer["rdata"] >> 8 & 0x7F
        if seen != wanted:
            errors.append(f"{action} in cycle {offset} after the last beat of a dropped group: "
                          f"{seen}, expected {wanted}")
    require(errors + env.protocol_errors())


# random traffic with rst_n

@cocotb.test(timeout_time=90, timeout_unit="ms")
async def spec_random_rst_n(dut):
    seed = 6200
    rng = random.Random(seed)
    env = await start(dut, ReadyPattern("random", seed=seed + 1, high=0.7),
                      dl_pattern=ReadyPattern("random", seed=seed + 2, high=0.8))
    n_prb = 9
    await env.configure(n_prb=n_prb, dl_switch=1)
    groups = -(-n_prb // 4)
    symbol_cycles = groups * CE_GROUP_CYCLES * 2 + SYMBOL_GAP
    base = env.cycle
    reset_at = None

    # three slots, rst_n in the second
    for slot in range(6300, 6303):
        ul_layers = [rng.choice([0, 1, 3, 8, NUM_LAYER]) for _ in range(groups)]
        dl_layers = [rng.choice([0, 2, 5, NUM_LAYER]) for _ in range(groups)]
        up = Uplink(env, n_prb, seed=seed + slot)
        dmrs = [sorted(rng.sample([0, 1, 2], rng.choice([1, 2]))) for _ in range(groups)]
        entries = up.plan(slot, layers=ul_layers, dmrs=dmrs)
        down = Downlink(env, n_prb, seed=seed + slot + 7)
        srs = [[rng.choice([0, 1, 2])] for _ in range(groups)]
        down.plan(slot, dl_layers, srs, entries=entries)
        if slot == 6302:
            await env.configure(n_prb=n_prb, dl_switch=1)
        await up.program(slot)
        base = max(base, env.cycle + 20)
        for symbol in range(4):
            at = base + symbol * symbol_cycles
            up.data(slot, symbol, at, spacing=rng.choice([1, 2]))
            down.data(slot, symbol, at + 3, spacing=rng.choice([2, 3]))
            order = [(0, g) for g in range(groups) if symbol in dmrs[g] and ul_layers[g]]
            order += [(1, g) for g in range(groups) if symbol in srs[g] and dl_layers[g]]
            rng.shuffle(order)
            for index, (direction, group) in enumerate(order):
                source = down if direction else up
                source.ce(slot, symbol, at + 5 + index * CE_GROUP_CYCLES, groups=[group])
        if slot == 6301:
            reset_at = base + rng.randrange(4 * symbol_cycles)
            env.reset.schedule(reset_at, 0)
            env.reset.schedule(reset_at + rng.randrange(1, 12), 1)
        base += 4 * symbol_cycles
        await env.until(base - 300)
    model, report, errors = await finish(env, latency=False, dl_latency=False)
    dut._log.info(f"rst_n at cycle {reset_at}")
    if not [occ for occ in model.occurrences if occ.slot == 6302 and occ.outcome == "weights"]:
        errors.append("no uplink occurrence with weights after rst_n")
    if not [occ for occ in model.dl_occurrences if occ.slot == 6302 and occ.outcome == "weights"]:
        errors.append("no downlink occurrence with weights after rst_n")
    await registers(env, model, report, ["MISSING_CNT", "DL_MISSING_CNT", "DL_OVERFLOW_CNT",
                                         "DL_FRAMING_CNT", "UL_DROP_CNT", "DL_DROP_CNT",
                                         "SWAP_CNT", "CARRY_CNT", "RETIRE_UL_CNT",
                                         "RETIRE_DL_CNT", "CE_DROP_INFO"], errors)
    await ce_drop_counts(env, errors, *model_drops(model))
    require(errors)


# output overflow capture

def position(expected):
    return expected.slot | expected.symbol << 16 | expected.subc << 20


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def spec_fifo_capture_ranges(dut):
    ul_ready = ReadyPattern()
    dl_ready = ReadyPattern()
    env = await start(dut, ul_ready, dl_pattern=dl_ready)
    n_prb = 4
    await env.configure(n_prb=n_prb)
    slot = 960
    up, down = await plan_slot(env, n_prb, slot, [5], [13], seed=5901, ul_layers=[4],
                               dmrs=(13,))
    errors = []

    # first overflow
    t = env.cycle + 20
    ul_ready.stall(t, t + 20_000)
    dl_ready.stall(t, t + 20_000)
    for symbol in range(12):
        up.data(slot, symbol, t + 200 * symbol)
        down.data(slot, symbol, t + 200 * symbol + 1, subcarriers=list(range(24)))
    await env.until(t + 2600)
    first = {name: await env.regs.read(name) for name in
             ("FIFO_FIRST", "FIFO_LAST", "DL_FIFO_FIRST", "DL_FIFO_LAST")}

    # second range after the clear
    await env.regs.write("STATUS", 1 << 9 | 1 << 16)
    kept = {name: await env.regs.read(name) for name in first}
    if kept != first:
        errors.append(f"capture registers changed when the status bits were cleared: {first} "
                      f"then {kept}")
    t = env.cycle + 20
    up.data(slot, 12, t)
    down.data(slot, 12, t + 1, subcarriers=list(range(24)))
    await env.until(t + 600)
    second = {name: await env.regs.read(name) for name in first}
    ul_ready.stalls.clear()
    dl_ready.stalls.clear()
    t = env.cycle + 20
    up.data(slot, 13, t)
    down.data(slot, 13, t + 1, subcarriers=list(range(24)))
    model, report, errors2 = await finish(env, fifo_gaps=1, dl_fifo_gaps=1, latency=False,
                                          dl_latency=False)
    errors += errors2

    # expected positions
    kept_ul, kept_dl = OUT_FIFO_DEPTH, OUT_FIFO_DEPTH // 2
    ul_first = [e for e in model.expected if e.symbol < 12][kept_ul:]
    ul_second = [e for e in model.expected if e.symbol == 12]
    dl_first = [e for e in model.dl_expected if e.symbol < 12 and e.half][kept_dl:]
    dl_second = [e for e in model.dl_expected if e.symbol == 12 and e.half]
    wanted = {"FIFO_FIRST": (ul_first[0], ul_second[0]), "FIFO_LAST": (ul_first[-1], ul_second[-1]),
              "DL_FIFO_FIRST": (dl_first[0], dl_second[0]),
              "DL_FIFO_LAST": (dl_first[-1], dl_second[-1])}
    for name, (before, after) in wanted.items():
        if first[name] != position(before) or second[name] != position(after):
            errors.append(f"{name} {first[name]:#010x} then {second[name]:#010x}, expected "
                          f"{position(before):#010x} {before.key[:3]} then "
                          f"{position(after):#010x} {after.key[:3]}")
    dropped = await env.regs.read("FIFO_DROP_CNT"), await env.regs.read("DL_FIFO_DROP_CNT")
    if dropped != (len(ul_first) + len(ul_second), len(dl_first) + len(dl_second)):
        errors.append(f"FIFO_DROP_CNT and DL_FIFO_DROP_CNT {dropped}, expected "
                      f"{len(ul_first) + len(ul_second)} and {len(dl_first) + len(dl_second)}")
    require(errors)


# downlink pauses and the hold timeout switched off

@cocotb.test(timeout_time=40, timeout_unit="ms")
async def spec_ul_enable_after_half0(dut):
    env = await start(dut)
    n_prb = 8
    await env.configure(n_prb=n_prb)
    up = Uplink(env, n_prb, seed=5941)
    slot = 965
    up.plan(slot, layers=[9, 14], dmrs=[0])
    await up.program(slot)
    base = env.cycle + 20
    up.data(slot, 0, base)
    up.ce(slot, 0, base + 10)
    t = base + 2 * CE_GROUP_CYCLES + SYMBOL_GAP

    # ENABLE falls after the half 0 of subcarrier 20 and returns at the half 0 of 26
    ctrl = REGISTERS["CTRL"][0]
    up.data(slot, 1, t)
    write_at(env, t + 37, ctrl, n_prb << 16)
    write_at(env, t + 48, ctrl, n_prb << 16 | 1)
    up.data(slot, 2, t + 400)
    model, report, errors = await finish(env)
    writes = [w["cycle"] for w in env.apb_monitor.writes if w["addr"] == ctrl][-2:]
    if writes != [t + 40, t + 51]:
        errors.append(f"test setup: ENABLE writes completed at {writes}")
    subcarriers = [e.subc for e in model.expected if e.symbol == 1]
    if 20 in subcarriers or 26 not in subcarriers or model.counters["UL_LONE"]:
        errors.append(f"model: {len(subcarriers)} outputs, UL_LONE {model.counters['UL_LONE']}")
    require_weights(model, {(slot, 1), (slot, 2)}, errors)
    await registers(env, model, report, ["UL_DROP_CNT", "UL_LONE_CNT", "UL_FRAMING_CNT",
                                         "UL_LENGTH_CNT", "MISSING_CNT"], errors)
    require(errors)


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def spec_dl_enable_pause(dut):
    env = await start(dut)
    n_prb = 8
    await env.configure(n_prb=n_prb, dl_switch=1)
    slot = 970
    up, down, t = await slot_with_weights(env, n_prb, slot, [7, 12], [0], 5951)

    # ten beats disabled inside group 0
    ctrl = REGISTERS["CTRL"][0]
    down.data(slot, 1, t)
    write_at(env, t + 37, ctrl, n_prb << 16)
    write_at(env, t + 57, ctrl, n_prb << 16 | 1)
    down.data(slot, 2, t + 600)
    model, report, errors = await finish(env)
    writes = [w["cycle"] for w in env.apb_monitor.writes if w["addr"] == ctrl][-2:]
    if writes != [t + 40, t + 60]:
        errors.append(f"test setup: ENABLE writes completed at {writes}")
    dropped = sum(1 for beat in env.dl.sent if t + 41 <= beat.cycle <= t + 60)
    if model.counters["DL_DROP"] != dropped or dropped != 10:
        errors.append(f"model: {model.counters['DL_DROP']} layer beats dropped, {dropped} sent")
    require_dl(model, {(slot, 1), (slot, 2)}, errors, "weights", version=(slot, 0))
    await registers(env, model, report, ["DL_DROP_CNT", "DL_FRAMING_CNT", "DL_MISSING_CNT",
                                         "DL_OVERFLOW_CNT"], errors)
    require(errors)


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def spec_dl_out_of_range(dut):
    env = await start(dut)
    n_prb = 8
    await env.configure(n_prb=n_prb, dl_switch=1)
    slot = 972
    up, down, t = await slot_with_weights(env, n_prb, slot, [5, 11], [0], 5955)

    # beats of subcarrier 200 one cycle after accepted beats, inside group 0 and between the
    # groups, which change neither the expected position nor the spacing
    beats = down.data(slot, 1, t, send=False)
    extra = down.data(slot, 1, t, subcarriers=[200, 200], send=False)
    extra[0].at = beats[10].at + 1
    extra[1].at = beats[47].at + 1
    env.dl.extend(beats + extra)
    down.data(slot, 2, t + 400)
    model, report, errors = await finish(env)
    if [beat.cycle for beat in extra] != [beats[10].cycle + 1, beats[47].cycle + 1]:
        errors.append("test setup: the out-of-range beats are not one cycle after their neighbours")
    framing = await env.regs.read("DL_FRAMING_CNT")
    overflow = await env.regs.read("DL_OVERFLOW_CNT")
    if (framing, overflow) != (2, 0):
        errors.append(f"DL_FRAMING_CNT {framing} and DL_OVERFLOW_CNT {overflow}, expected 2 and 0")
    require_dl(model, {(slot, 1), (slot, 2)}, errors, "weights", version=(slot, 0))
    await registers(env, model, report, ["DL_FRAMING_CNT", "DL_OVERFLOW_CNT", "DL_MISSING_CNT",
                                         "STATUS"], errors)
    require(errors)


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def spec_dl_tlast_framing(dut):
    env = await start(dut)
    n_prb = 8
    await env.configure(n_prb=n_prb, dl_switch=1)
    slot = 975
    up, down, t = await slot_with_weights(env, n_prb, slot, [9, 4], [0], 5961)

    # early tlast, then none
    beats = down.data(slot, 1, t, send=False)
    beats[50].last = True
    env.dl.extend(beats)
    down.data(slot, 2, t + 400, last_on_end=False)
    down.data(slot, 3, t + 800)
    model, report, errors = await finish(env)
    last = [beat.key for beat in env.dl_monitor.beats if beat.last]
    wanted = [(slot, 1, 50, 1), (slot, 1, 95, 1), (slot, 3, 95, 1)]
    if last != wanted:
        errors.append(f"m_dl_ant tlast on {last}, expected {wanted}")
    framing = await env.regs.read("DL_FRAMING_CNT")
    if framing != 3:
        errors.append(f"DL_FRAMING_CNT {framing}, expected 3 (tlast at 50, subcarrier 51 after "
                      "it, the first beat after a symbol without tlast)")
    require_dl(model, {(slot, 1), (slot, 2), (slot, 3)}, errors, "weights", version=(slot, 0))
    await registers(env, model, report, ["DL_FRAMING_CNT", "DL_MISSING_CNT", "DL_OVERFLOW_CNT"],
                    errors)
    require(errors)


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def spec_hold_timeout_zero(dut):
    env = await start(dut)
    n_prb = 8
    await env.configure(n_prb=n_prb, hold_timeout=0)
    up = Uplink(env, n_prb, seed=5971)
    slot = 980
    up.plan(slot, layers=[8, 5], dmrs=[0, 3])
    await up.program(slot)
    base = env.cycle + 20
    up.data(slot, 0, base)
    up.ce(slot, 0, base + 10)
    t = base + 2 * CE_GROUP_CYCLES + SYMBOL_GAP
    up.data(slot, 1, t)

    # commit held for 6,000 cycles
    up.ce(slot, 3, t + 400)
    quiet = t + 400 + 6000
    up.data(slot, 3, quiet)
    up.data(slot, 4, quiet + 2 * CE_GROUP_CYCLES + SYMBOL_GAP)
    model, report, errors = await finish(env)
    require_weights(model, {(slot, 1), (slot, 3), (slot, 4)}, errors)
    await registers(env, model, report, ["TIMEOUT_CNT", "STATUS", "MISSING_CNT",
                                         "RETIRE_UL_CNT"], errors)
    require(errors)


# weight latency in the mixed full-carrier slot

async def poll_retirements(env, names, running):
    """Reads the retire counters back to back while running() holds."""
    while running():
        for name in names:
            await env.regs.read(name)


def retirements(env, name):
    """Upper bound of the retire cycle of every job counted by one retire counter.

    A read returns the counter of its wait cycle, one cycle before completion, so a job counted
    first by a read retired between the wait cycle of the read before it and its own.
    """
    address = env.regs.address(name)
    cycles = []
    previous = 0
    for transfer in env.apb_monitor.transfers:
        if transfer["write"] or transfer["addr"] != address:
            continue
        value = transfer["rdata"]
        cycles += [transfer["cycle"] - 2] * (value - previous)
        previous = value
    return cycles


async def mixed_latency_run(dut, spacing, name):
    """A DMRS and an SRS symbol at 273 PRBs with their CE groups alternating, one group every
    spacing cycles, and the next symbol of both directions after them.

    Jobs of one direction retire in the order of their accepted CE groups, so the retirements
    seen by polling the retire counters give the latency of every job, to within the polling
    period. A downlink group is taken as accepted when its next occurrence used weights.
    """
    env = await start(dut, limit=160_000)
    n_prb = 273
    await env.configure(n_prb=n_prb, dl_inflight=7, dl_switch=1)
    slot = 4200
    rng = random.Random(4201)
    ul_layers = [rng.randint(1, NUM_LAYER) for _ in range(MAX_GROUP)]
    dl_layers = [rng.randint(1, NUM_LAYER) for _ in range(MAX_GROUP)]
    up, down = await plan_slot(env, n_prb, slot, dl_layers, [2],
                               seed=4202, ul_layers=ul_layers, dmrs=(2,))
    symbol_cycles = 13_166
    base = env.cycle + 20
    up.data(slot, 2, base, spacing=2)
    ul_ce = up.ce(slot, 2, base + 40, period=2 * spacing)
    dl_ce = down.ce(slot, 2, base + 40 + spacing, period=2 * spacing)
    next_symbol = base + symbol_cycles * (1 if spacing < CE_GROUP_CYCLES else 2)
    up.data(slot, 3, next_symbol, spacing=2)
    down.data(slot, 3, next_symbol + 1)

    # retire counter polling
    names = ["RETIRE_UL_CNT", "RETIRE_DL_CNT"]
    stop = next_symbol + symbol_cycles
    poller = cocotb.start_soon(poll_retirements(env, names, lambda: env.cycle < stop))
    await env.until(stop)
    await poller
    model, report, errors = await finish(env, wait=200)

    accepted = {"uplink": set(range(MAX_GROUP)),
                "downlink": {occ.group for occ in model.dl_occurrences if occ.symbol == 3
                             and env.dl_report.resolved.get(occ, (None,))[0] == "weights"}}
    measured = {}
    for direction, beats, counter in (("uplink", ul_ce, "RETIRE_UL_CNT"),
                                      ("downlink", dl_ce, "RETIRE_DL_CNT")):
        lasts = [beat.cycle for beat in beats if beat.last
                 and beat.info["group"] in accepted[direction]]
        retired = retirements(env, counter)
        if len(retired) != len(lasts):
            errors.append(f"{direction}: {len(retired)} retirements seen for {len(lasts)} "
                          "accepted CE groups")
            continue
        measured[direction] = [retire - last for retire, last in zip(retired, lasts)]
    period = {}
    for counter in names:
        address = env.regs.address(counter)
        reads = [t["cycle"] for t in env.apb_monitor.transfers if t["addr"] == address]
        period[counter] = max(b - a for a, b in zip(reads, reads[1:]))
    wlat = await env.regs.read("WLAT_MAX")
    wlat_dl = await env.regs.read("WLAT_DL_MAX")
    drops = [await env.regs.read("CE_DROP_CNT", code) for code in range(6)]
    for direction, values in measured.items():
        ordered = sorted(values)
        dut._log.info(f"{direction}: {len(values)} jobs, last CE beat to retirement at most "
                      f"{ordered[-1]} cycles, median {ordered[len(ordered) // 2]}")
        record(f"{name}_{direction}_retire_cycles", values)
    dut._log.info(f"WLAT_MAX {wlat}, WLAT_DL_MAX {wlat_dl}, CE drops per cause {drops}, "
                  f"downlink groups accepted {len(accepted['downlink'])}, retire counters read "
                  f"every {period} cycles at most")
    record(f"{name}_wlat_max", wlat)
    record(f"{name}_wlat_dl_max", wlat_dl)
    record(f"{name}_dl_accepted", len(accepted["downlink"]))
    if not 0 < wlat <= 2000:
        errors.append(f"WLAT_MAX {wlat} cycles with downlink jobs pending")

    # the sequencer counts from the posting, 4 cycles after the last beat, to the retirement
    for direction, value, counter in (("uplink", wlat, "RETIRE_UL_CNT"),
                                      ("downlink", wlat_dl, "RETIRE_DL_CNT")):
        if direction in measured and not 0 <= max(measured[direction]) - (value + 3) \
                <= period[counter]:
            errors.append(f"{direction}: worst retirement {max(measured[direction])} cycles after "
                          f"the last CE beat, the latency register gives {value + 3}")
    missing = [occ.group for occ in model.occurrences if occ.symbol == 3
               and report.resolved.get(occ) != "weights"]
    if missing:
        errors.append(f"uplink groups of symbol 3 without weights: {missing}")
    return env, model, report, errors, accepted, measured


@cocotb.test(timeout_time=600, timeout_unit="ms")
async def spec_mixed_weight_latency(dut):
    env, model, report, errors, accepted, measured = await mixed_latency_run(dut, 95, "mixed_95")
    require(errors)


@cocotb.test(timeout_time=600, timeout_unit="ms")
async def spec_mixed_weight_latency_190(dut):
    env, model, report, errors, accepted, measured = await mixed_latency_run(
        dut, CE_GROUP_CYCLES, "mixed_190")
    await ce_drop_counts(env, errors, {})
    wlat_dl = await env.regs.read("WLAT_DL_MAX")
    if not 0 < wlat_dl <= 2000:
        errors.append(f"WLAT_DL_MAX {wlat_dl} cycles at one CE group per 190 cycles")
    worst = max(measured.get("downlink", []), default=None)
    if worst is None or worst > 2000:
        errors.append(f"downlink retirement {worst} cycles after the last CE beat, at most 2,000 "
                      "allowed")
    if len(accepted["downlink"]) != MAX_GROUP:
        errors.append(f"{MAX_GROUP - len(accepted['downlink'])} downlink groups of the next symbol "
                      "without weights at one CE group per 190 cycles")
    require(errors)
