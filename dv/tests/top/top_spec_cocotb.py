import cocotb

from olm_model import structs
from olm_model.top import CE_CAUSES, SOFT_RST_CYCLES

from tb.drivers import Beat
from tb.monitor import ReadyPattern
from tb.probe import ApbTiming, SignalLog
from tb.traffic import CE_GROUP_CYCLES, dl_user, ul_user
from top_cocotb import (SYMBOL_GAP, ce_drop_counts, finish, registers, require, require_weights,
                        retag, start)
from top_dl_cocotb import open_slot, plan_slot, require_dl

# register map of the interface specification: offset, reset value
REGISTERS = {
    "ID": (0x000, 0x4F4C4D49),
    "VERSION": (0x004, 0x00000100),
    "HWCFG": (0x008, 0x10451040),
    "CTRL": (0x010, 0x01110000),
    "PIVOT": (0x014, 0x00010000),
    "HOLD_TIMEOUT": (0x018, 0x00008000),
    "DL_INFLIGHT": (0x01C, 0x00000008),
    "DL_POWER": (0x020, 0x00008400),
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
                   + [0x180 + 4 * index for index in range(5)])
READ_ONLY = ["ID", "VERSION", "HWCFG", "IRQ_PENDING", "CE_DROP_INFO", "PIVOT_INFO",
             "TIMEOUT_INFO", "FIFO_FIRST", "FIFO_LAST", "DL_OV_INFO", "DL_FIFO_FIRST",
             "DL_FIFO_LAST"]
# offsets that no register decodes in either layout of the CE drop counters
UNMAPPED = [0x00C, 0x024, 0x028, 0x02C, 0x03C, 0x044, 0x048, 0x04C, 0x05C, 0x07C, 0x080, 0x0FC,
            0x138, 0x13C, 0x158, 0x15C, 0x178, 0x17C, 0x194, 0x200, 0x3FC, 0x850, 0x854, 0xFFC]
ALLOC_WINDOW = 0x400
ST_UL_DROP = 1 << 0
ST_CE_DROP = 1 << 4
ST_DL_DROP = 1 << 5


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
            errors.append(f"{when}: counter at {offset:#05x} reads {value:#x}, expected {wanted:#x}")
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

    # unmapped offsets answer pslverr, read 0 and change nothing
    for offset in UNMAPPED:
        await master.write(offset, 0xFFFFFFFF, error_expected=True)
        value = await master.read(offset, error_expected=True)
        value = int.from_bytes(value, "little") if isinstance(value, bytes) else int(value)
        if value:
            errors.append(f"unmapped offset {offset:#05x} reads {value:#x}")
    await read_all(env, errors, "after writes to unmapped offsets")

    # read-only registers ignore writes without an error
    for name in READ_ONLY:
        await regs.write_addr(REGISTERS[name][0], 0xFFFFFFFF)
    for name in READ_ONLY:
        offset, reset = REGISTERS[name]
        value = await regs.read_addr(offset)
        if value != reset:
            errors.append(f"{name} reads {value:#010x} after a write, reset value {reset:#010x}")

    # field widths
    for name, wanted in (("PIVOT", 0x80FFFFFF), ("HOLD_TIMEOUT", 0x00FFFFFF),
                         ("IRQ_EN", 0x0003FFFF), ("DL_POWER", 0x0000FFFF),
                         ("DL_INFLIGHT", 16)):
        await regs.write_addr(REGISTERS[name][0], 0xFFFFFFFF)
        value = await regs.read_addr(REGISTERS[name][0])
        if value != wanted:
            errors.append(f"{name} reads {value:#010x} after writing all ones, expected {wanted:#010x}")
    if int(dut.irq.value):
        errors.append("irq high with every interrupt enabled and STATUS at 0")
    await regs.write_addr(REGISTERS["IRQ_EN"][0], 0)
    await regs.write_addr(REGISTERS["CTRL"][0], 0xFE00FFFC | 273 << 16)
    value = await regs.read_addr(REGISTERS["CTRL"][0])
    if value != 0x01110000:
        errors.append(f"CTRL reads {value:#010x} after writing its unused bits, expected 0x01110000")

    # N_PRB through byte strobes, including a result of 0 that leaves the field unchanged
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

    # byte address bits [1:0] and pprot are ignored
    await master.write(REGISTERS["IRQ_EN"][0] | 2, 0x5, prot=7)
    value = await regs.read_addr(REGISTERS["IRQ_EN"][0] | 1)
    if value != 0x5:
        errors.append(f"IRQ_EN written at offset 0x036 with pprot 7 reads {value:#x}, expected 0x5")
    await regs.write_addr(REGISTERS["IRQ_EN"][0], 0)

    # allocation window masks, word 3 and the reset contents
    for word, wanted in ((0, 0x1010), (1, 0xFFFFFFFF), (2, 0x3FFF3FFF), (3, 0)):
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
    neighbour = await regs.read_addr(alloc_address(4, 0)) | await regs.read_addr(alloc_address(6, 0))
    if neighbour:
        errors.append("a window write reached a neighbouring group")

    # ARM: a write of 0 does nothing, a write of 1 arms, and nothing but rst_n disarms
    arm = REGISTERS["ALLOC_CTRL"][0]
    for data, wanted in ((0, 0), (0xFFFFFFFE, 0), (1, 1), (0, 1), (0xFFFFFFFE, 1)):
        await regs.write_addr(arm, data)
        value = await regs.read_addr(arm)
        if value != wanted:
            errors.append(f"ALLOC_CTRL reads {value:#x} after writing {data:#x}, expected {wanted}")

    # events while ENABLE is 0: three s_ul_ant beats and two s_dl_layer beats
    at = env.cycle + 4
    env.ul.extend(ul_beats(7, 0, at, 3))
    env.dl.extend(dl_beats(7, 0, at, 2))
    await env.cycles(20)
    status = await regs.read("STATUS")
    if status != ST_UL_DROP | ST_DL_DROP:
        errors.append(f"STATUS {status:#x} after dropped beats, expected {ST_UL_DROP | ST_DL_DROP:#x}")

    # WC: a write with every strobe low keeps the counter, any strobe clears all of it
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

    # W1C: zeros and unselected bytes keep the bits, each 1 clears its own bit
    status_addr = REGISTERS["STATUS"][0]
    for data, strb, wanted in ((0, 0b1111, ST_UL_DROP | ST_DL_DROP),
                               (ST_DL_DROP, 0b0010, ST_UL_DROP | ST_DL_DROP),
                               (ST_UL_DROP, 0b0001, ST_DL_DROP)):
        await master.write(status_addr, data, strb=strb)
        value = await regs.read_addr(status_addr)
        if value != wanted:
            errors.append(f"STATUS {value:#x} after writing {data:#x} with strobes {strb:04b}, "
                          f"expected {wanted:#x}")

    # irq follows IRQ_PENDING one cycle after the IRQ_EN or STATUS change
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

    # every transfer has exactly one wait state
    waits = {}
    for cycle, addr, count in timing.transfers:
        waits.setdefault(count, []).append(addr)
    if set(waits) != {1}:
        errors.append(f"wait states per transfer: { {k: len(v) for k, v in waits.items()} }")
    dut._log.info(f"{len(timing.transfers)} APB transfers checked")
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
    await env.configure(n_prb=n_prb)
    slot = 5000
    up, down = await plan_slot(env, n_prb, slot, [4], [0], seed=5001, ul_layers=[6], dmrs=(0,))
    base = env.cycle + 20
    up.data(slot, 0, base)
    up.ce(slot, 0, base + 10)
    down.ce(slot, 0, base + 10 + CE_GROUP_CYCLES)
    t = base + 2 * CE_GROUP_CYCLES + SYMBOL_GAP
    up.data(slot, 1, t)
    down.data(slot, 1, t + 1)

    # both outputs stall so that beats are offered when rst_n falls, STATUS.SLOT keeps irq
    # high, and the next slot's table is armed
    stall = t + 40
    ul_ready.stall(stall, stall + 400)
    dl_ready.stall(stall, stall + 400)
    await env.regs.write("IRQ_EN", 1 << 12)
    await env.regs.write("ALLOC_CTRL", 1)
    low = stall + 30
    high = low + 6

    # a CE group cut by rst_n, whose tail arrives with ENABLE at 0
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

    # every register holds its reset value once the streams have stopped, apart from the
    # events that the beats after the reset cause while ENABLE is 0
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

    # the block runs again after reconfiguration
    await env.configure(n_prb=n_prb)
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
    require_dl(model, {(slot, 1)}, errors, "weights", version=1)
    require(errors)


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def spec_soft_reset_window(dut):
    env = await start(dut)
    n_prb = 4
    env.n_prb = n_prb
    await env.configure(n_prb=n_prb, enable=False)
    ctrl = REGISTERS["CTRL"][0]
    errors = []

    # beats on both streams in every cycle while ENABLE is 0, across two soft resets, the
    # second written while the first still runs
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

    # one beat on each stream at the edges of the ignored window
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

    # CTRL.SOFT_RST reads 1 from the cycle after the write for 18 cycles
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
    await env.regs.write("STATUS", 0x3FFFF)

    # a CE group cut by a soft reset is lost without an event, and the next beat starts a group
    await env.configure(n_prb=n_prb)
    slot = 5100
    up, down = await plan_slot(env, n_prb, slot, [0], [0], seed=5101, ul_layers=[4], dmrs=(0,))
    base = env.cycle + 20
    up.data(slot, 0, base)
    cut = up.ce(slot, 0, base + 10, send=False)
    env.ce.extend(cut[:3])
    done = write_at(env, base + 20, ctrl, n_prb << 16 | 3)
    await env.until(done + SOFT_RST_CYCLES + 5)
    up.ce(slot, 0, env.cycle + 5)
    up.data(slot, 1, env.cycle + 5 + CE_GROUP_CYCLES + SYMBOL_GAP)
    model, report, errors2 = await finish(env)
    errors += errors2
    require_weights(model, {(slot, 1)}, errors)
    await registers(env, model, report, ["RETIRE_UL_CNT", "STATUS", "CE_DROP_INFO",
                                         "UL_DROP_CNT", "MISSING_CNT"], errors)
    await ce_drop_counts(env, errors, {})
    require(errors)
