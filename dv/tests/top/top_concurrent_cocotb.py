import itertools

import cocotb

from olm_model import structs
from olm_model.structs import NUM_LAYER, OUT_FIFO_DEPTH, PRB_PER_GROUP, SC_PER_GROUP
from olm_model.top import (CE_CAUSES, DL_H_SLOTS, DL_LATENCY, H_SLOTS, SOFT_RST_CYCLES,
                           STATUS_BITS, UL_LATENCY, WEIGHT_LATENCY, TopModel, replay)

from tb.monitor import ReadyPattern
from tb.probe import SignalLog
from tb.scenario import Downlink, Uplink
from tb.scoreboard import DlReport, DlScoreboard, Report, Scoreboard
from top_cocotb import (SYMBOL_GAP, ce_drop_counts, finish, model_drops, registers, require,
                        require_weights, start)
from top_dl_cocotb import open_slot, plan_slot, require_dl
from top_spec_cocotb import REGISTERS, dl_beats, first_cycle, read_addr_at, transfer_at, write_at

STATUS = REGISTERS["STATUS"][0]
ARM = REGISTERS["ALLOC_CTRL"][0]
CTRL = REGISTERS["CTRL"][0]
SLOT_BIT = 1 << STATUS_BITS.index("SLOT")
CARRY_BIT = 1 << STATUS_BITS.index("CARRY")
# cycles from the half-1 beat at s_ul_ant, or the layer beat at s_dl_layer, to the cycle in
# which its output reaches the FIFO, ahead of the FIFO read and output stages
UL_FIFO_ARRIVAL = UL_LATENCY - 4
DL_FIFO_ARRIVAL = DL_LATENCY - 5


def position(slot, symbol, subc):
    return slot | symbol << 16 | subc << 20


async def boundary_of(env, up, slot, addr=None, offset=None, data=0):
    """One symbol of a new slot, whose first beat is the boundary beat, and a write of addr whose
    completion cycle is the boundary cycle plus offset. Returns the boundary cycle and whether
    both came at their cycles."""
    boundary = env.cycle + 20
    written = None if addr is None else write_at(env, boundary + offset - 3, addr, data)
    beats = up.data(slot, 0, boundary)
    await env.settle()
    transfer = None if written is None else transfer_at(env, written)
    placed = first_cycle(beats) == boundary and (
        written is None or (transfer is not None and transfer["write"]))
    return boundary, placed


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def spec_clears_at_slot_boundary(dut):
    env = await start(dut)
    n_prb = 1
    await env.configure(n_prb=n_prb)
    up = Uplink(env, n_prb, seed=7001)
    swaps = env.regs.address("SWAP_CNT")
    carries = env.regs.address("CARRY_CNT")
    pending = REGISTERS["IRQ_PENDING"][0]
    events = SLOT_BIT | CARRY_BIT
    irq = SignalLog(dut, ["irq"])
    env.components.append(irq)
    errors = []
    await env.write_alloc([{"ul_layers": 0}])
    slot = 7100
    await boundary_of(env, up, slot)
    await env.regs.write("IRQ_EN", events)

    # clears completing in the boundary cycle plus 0 to 4, each after a boundary of its own kind
    # that leaves the bits set and the counter above 0
    # irq is sampled in the boundary cycle and the six cycles after it
    irq_traces = {0: [1, 1, 0, 0, 1, 1, 1], 1: [1, 1, 1, 0, 1, 1, 1], 2: [1] * 7,
                  3: [1, 1, 1, 1, 1, 0, 0], 4: [1, 1, 1, 1, 1, 1, 0]}
    for addr, name, armed in ((STATUS, "STATUS", False), (carries, "CARRY_CNT", False),
                              (swaps, "SWAP_CNT", True)):
        for offset in range(5):
            slot += 1
            if armed:
                await env.regs.write_addr(ARM, 1)
            await boundary_of(env, up, slot)
            before = await env.regs.read_addr(addr)
            ready = (before & events) == events if addr == STATUS else before > 0
            if not ready:
                errors.append(f"test setup: {name} reads {before:#x} before the clear")
            slot += 1
            if armed:
                await env.regs.write_addr(ARM, 1)
            data = events if addr == STATUS else 0
            boundary, placed = await boundary_of(env, up, slot, addr, offset, data)
            if not placed:
                errors.append(f"test setup: the clear of {name} or the boundary beat of slot "
                              f"{slot} is not at its cycle")
                continue
            value = await env.regs.read_addr(addr)
            if addr == STATUS:
                value &= events
                wanted = events if offset <= 2 else 0
                trace = [irq.values[boundary + c]["irq"] for c in range(7)]
                if trace != irq_traces[offset]:
                    errors.append(f"irq in the boundary cycle and the six after it, with STATUS "
                                  f"cleared {offset} cycles after the boundary cycle: {trace}, "
                                  f"expected {irq_traces[offset]}")
            else:
                wanted = int(offset <= 2)
            if value != wanted:
                errors.append(f"{name} reads {value:#x} after a clear completing {offset} cycles "
                              f"after the boundary cycle, expected {wanted:#x}")

    # IRQ_PENDING read with its wait cycle at the boundary cycle plus 0 to 3
    for offset in range(4):
        await env.regs.write_addr(STATUS, 0xFFFFFFFF)
        slot += 1
        boundary = env.cycle + 20
        done = read_addr_at(env, boundary + offset - 2, pending)
        beats = up.data(slot, 0, boundary)
        await env.settle()
        transfer = transfer_at(env, done)
        wanted = 0 if offset < 3 else events
        if first_cycle(beats) != boundary or transfer is None or transfer["write"]:
            errors.append(f"test setup: the IRQ_PENDING read at boundary + {offset} is not at its "
                          "cycle")
        elif transfer["rdata"] != wanted:
            errors.append(f"IRQ_PENDING read with its wait cycle at boundary + {offset} returns "
                          f"{transfer['rdata']:#x}, expected {wanted:#x}")
    model, report, errors2 = await finish(env)
    errors += errors2
    await registers(env, model, report, ["UL_FRAMING_CNT", "UL_LENGTH_CNT", "UL_LONE_CNT",
                                         "ALLOC_CTRL"], errors)
    require(errors)


async def drop_edge(env, send, last_addr, position_of, errors, what):
    """The cycle, counted from the first input beat, whose closing edge loads a drop into
    last_addr: a read with its wait cycle there still returns the previous drop."""
    seen = []
    for wait in range(2, 46):
        start_cycle = env.cycle + 10
        item = send(start_cycle)
        done = read_addr_at(env, start_cycle + wait - 2, last_addr)
        await env.until(start_cycle + 70)
        transfer = transfer_at(env, done)
        if transfer is None:
            errors.append(f"test setup: {what} read {wait} cycles after the input is not at its "
                          "cycle")
            return None
        seen.append(transfer["rdata"] == position_of(item))
    if True not in seen or seen[seen.index(True):].count(False) or not seen.index(True):
        errors.append(f"{what}: reads after the input see the drop as {seen}")
        return None
    return seen.index(True) + 2 - 1


async def capture_clears(env, send, position_of, names, bit, edge, errors, what):
    """Clears of the drop's STATUS bit and of its counter around the drop cycle."""
    first_addr, last_addr, count_addr = (env.regs.address(name) for name in names)
    for offset in (edge - 2, edge - 1, edge, edge + 1, edge + 2):
        if not (await env.regs.read_addr(STATUS)) & bit:
            send(env.cycle + 10)
            await env.cycles(80)
        older = await env.regs.read_addr(first_addr)
        start_cycle = env.cycle + 10
        item = send(start_cycle)
        done = write_at(env, start_cycle + offset - 3, STATUS, bit)
        await env.until(start_cycle + 80)
        if transfer_at(env, done) is None:
            errors.append(f"test setup: the {what} STATUS clear is not at its cycle")
            continue
        status = int(bool((await env.regs.read_addr(STATUS)) & bit))
        first = await env.regs.read_addr(first_addr)
        last = await env.regs.read_addr(last_addr)
        new = position_of(item)
        wanted = (1, new) if offset <= edge else (0, older)
        if (status, first, last) != (*wanted, new):
            errors.append(f"{what} STATUS bit cleared {offset - edge:+d} cycles from the drop "
                          f"cycle: bit {status}, {names[0]} {first:#010x}, {names[1]} "
                          f"{last:#010x}, expected bit {wanted[0]}, {wanted[1]:#010x} and "
                          f"{new:#010x}")
    for offset in (edge - 1, edge, edge + 1):
        if not await env.regs.read_addr(count_addr):
            send(env.cycle + 10)
            await env.cycles(80)
        start_cycle = env.cycle + 10
        send(start_cycle)
        done = write_at(env, start_cycle + offset - 3, count_addr, 0)
        await env.until(start_cycle + 80)
        value = await env.regs.read_addr(count_addr)
        wanted = int(offset <= edge)
        if transfer_at(env, done) is None:
            errors.append(f"test setup: the {names[2]} clear is not at its cycle")
        elif value != wanted:
            errors.append(f"{names[2]} cleared {offset - edge:+d} cycles from the drop cycle "
                          f"reads {value}, expected {wanted}")


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def spec_fifo_drop_clear(dut):
    ul_ready = ReadyPattern()
    dl_ready = ReadyPattern()
    env = await start(dut, ul_ready, dl_pattern=dl_ready)
    n_prb = 4
    await env.configure(n_prb=n_prb, dl_switch=1)
    up = Uplink(env, n_prb, seed=7201)
    down = Downlink(env, n_prb, seed=7202)
    await env.write_alloc([{"ul_layers": 0, "dl_layers": 0}])
    slot = 7200
    errors = []

    # both outputs stalled, both FIFOs filled past their depth
    t = env.cycle + 20
    ul_ready.stall(t, 1 << 40)
    dl_ready.stall(t, 1 << 40)
    subcarriers = 12 * n_prb
    for symbol in range(OUT_FIFO_DEPTH // subcarriers + 1):
        up.data(slot, symbol, t + 120 * symbol)
    for symbol in range(OUT_FIFO_DEPTH // 2 // subcarriers + 1):
        down.data(slot, symbol, t + 120 * symbol + 1)
    await env.drain(budget=10_000)
    await env.cycles(100)

    # single subcarriers of two more symbols, one at a time
    ul_symbol = up.data(slot, 12, 0, send=False) + up.data(slot, 13, 0, send=False)
    dl_symbol = down.data(slot, 12, 0, send=False) + down.data(slot, 13, 0, send=False)
    used = {"ul": 0, "dl": 0}

    def send_ul(at):
        index = used["ul"]
        used["ul"] += 1
        pair = ul_symbol[2 * index:2 * index + 2]
        for offset, beat in enumerate(pair):
            beat.at = at + offset
        env.ul.extend(pair)
        return pair[0].info

    def send_dl(at):
        beat = dl_symbol[used["dl"]]
        used["dl"] += 1
        beat.at = at
        env.dl.send(beat)
        return beat.info

    def position_of(info):
        return position(info["slot"], info["symbol"], info["subc"])

    for send, names, bit, what in (
            (send_ul, ("FIFO_FIRST", "FIFO_LAST", "FIFO_DROP_CNT"),
             1 << STATUS_BITS.index("FIFO_DROP"), "uplink"),
            (send_dl, ("DL_FIFO_FIRST", "DL_FIFO_LAST", "DL_FIFO_DROP_CNT"),
             1 << STATUS_BITS.index("DL_FIFO_DROP"), "downlink")):
        edge = await drop_edge(env, send, env.regs.address(names[1]), position_of, errors, what)
        if edge is None:
            continue
        dut._log.info(f"{what} drop {edge} cycles after the input beat")
        await capture_clears(env, send, position_of, names, bit, edge, errors, what)

    # the rest of both symbols after the stall, so the drops are not the end of the run
    ul_ready.stalls.clear()
    dl_ready.stalls.clear()
    await env.cycles(OUT_FIFO_DEPTH + 50)
    t = env.cycle + 10
    rest = ul_symbol[2 * used["ul"]:]
    for index, beat in enumerate(rest):
        beat.at = t + index
    env.ul.extend(rest)
    rest = dl_symbol[used["dl"]:]
    for index, beat in enumerate(rest):
        beat.at = t + 1 + 2 * index
    env.dl.extend(rest)
    model, report, errors2 = await finish(env, fifo_gaps=1, dl_fifo_gaps=1, latency=False,
                                          dl_latency=False)
    errors += errors2
    require(errors)


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def spec_soft_reset_meets_boundary(dut):
    env = await start(dut)
    n_prb = 1
    env.n_prb = n_prb
    await env.configure(n_prb=n_prb)
    up = Uplink(env, n_prb, seed=7301)
    swaps = env.regs.address("SWAP_CNT")
    overflow = env.regs.address("DL_OVERFLOW_CNT")
    await env.write_alloc([{"ul_layers": 0}])
    slot = 7300
    await boundary_of(env, up, slot)
    errors = []

    # a boundary beat and a pair of layer beats one cycle apart, around the completion cycle of
    # the soft reset write
    # the layer beat in the cycle after the boundary beat is lost to overflow only when both are
    # checked before the reset
    for offset, accepted, lost_beats in ((-2, True, 1), (-1, True, 1), (0, False, 0),
                                         (SOFT_RST_CYCLES, False, 0),
                                         (SOFT_RST_CYCLES + 1, True, 0)):
        slot += 1
        await env.regs.write_addr(ARM, 1)
        count = await env.regs.read_addr(swaps)
        lost = await env.regs.read_addr(overflow)
        done = write_at(env, env.cycle + 10, CTRL, n_prb << 16 | 3)
        beat = up.data(slot, 0, done + offset, subcarriers=[0], send=False)[0]
        env.ul.send(beat)
        # the layer beats carry the slot before, so that only the antenna beat can cause the
        # boundary
        layers = dl_beats(slot - 1, 0, done + offset - 1, 2, spacing=1)
        env.dl.extend(layers)
        await env.until(done + SOFT_RST_CYCLES + 10)
        if beat.cycle != done + offset or transfer_at(env, done) is None:
            errors.append(f"test setup: the beat {offset} cycles from the soft reset write or "
                          "the write is not at its cycle")
        armed = await env.regs.read_addr(ARM)
        after = await env.regs.read_addr(swaps)
        wanted = (int(not accepted), count + int(accepted))
        if (armed, after) != wanted:
            errors.append(f"boundary beat {offset} cycles after the completion cycle of a soft "
                          f"reset write: ALLOC_CTRL {armed} and SWAP_CNT {after}, expected "
                          f"{wanted[0]} and {wanted[1]}")
        after = await env.regs.read_addr(overflow)
        if after != lost + lost_beats:
            errors.append(f"layer beats {offset - 1} and {offset} cycles after the completion "
                          f"cycle of a soft reset write: DL_OVERFLOW_CNT {after}, expected "
                          f"{lost + lost_beats}")

        # the slot streams on after the reset, which is a boundary only if the beat was ignored,
        # and a layer beat follows, so that the outputs lost at the reset end their epoch
        env.dl.extend(dl_beats(slot, 1, env.cycle + 10, 1))
        await boundary_of(env, up, slot)
        armed = await env.regs.read_addr(ARM)
        after = await env.regs.read_addr(swaps)
        if (armed, after) != (0, count + 1):
            errors.append(f"slot {slot} resumed after a soft reset with its beat {offset} cycles "
                          f"after the write: ALLOC_CTRL {armed} and SWAP_CNT {after}, expected 0 "
                          f"and {count + 1}")
    model, report, errors2 = await finish(env)
    errors += errors2
    await registers(env, model, report, ["SWAP_CNT", "CARRY_CNT", "ALLOC_CTRL", "UL_LONE_CNT",
                                         "UL_FRAMING_CNT", "UL_LENGTH_CNT", "DL_OVERFLOW_CNT",
                                         "DL_FRAMING_CNT", "STATUS"], errors)
    require(errors)


async def latency_clears(env, fresh_group, name, errors, what):
    """Clears of a weight latency register around the cycle in which a job's latency loads it.

    A read with its wait cycle in that cycle still returns the value before, which finds the
    cycle, and a clear completing in it must leave the new latency. fresh_group starts every job
    from rst_n with the same steps, because the latency of a job depends on the state that the
    jobs before it left.
    """
    addr = env.regs.address(name)
    beats = await fresh_group()
    await env.until(beats[-1].at + 2500)
    latency = await env.regs.read_addr(addr)
    if not latency:
        errors.append(f"test setup: {name} reads 0 after a {what} job")
        return

    # a job is taken 4 cycles after its last beat and retires latency - 1 cycles later
    retire = latency + 3
    seen = []
    for wait in range(retire - 4, retire + 9):
        beats = await fresh_group()
        last = beats[-1].at
        done = read_addr_at(env, last + wait - 2, addr)
        await env.until(last + latency + 400)
        transfer = transfer_at(env, done)
        value = await env.regs.read_addr(addr)
        if transfer is None or beats[-1].cycle != last or value != latency:
            errors.append(f"test setup: {what} job with {name} {value} after {latency}, read "
                          f"{'not ' if transfer is None else ''}at its cycle, last beat at "
                          f"{beats[-1].cycle} for {last}")
            return
        seen.append(transfer["rdata"] == latency)
    if True not in seen or seen[seen.index(True):].count(False) or not seen.index(True):
        errors.append(f"{name}: reads around the retirement of a {what} job see it as {seen}")
        return
    edge = retire - 4 + seen.index(True) - 1
    env.dut._log.info(f"{name} {latency}, loaded at the edge closing cycle {edge} after the last "
                      f"CE beat, in which the job retires by the specified count {retire}")
    for offset in (edge - 1, edge, edge + 1):
        beats = await fresh_group()
        last = beats[-1].at
        done = write_at(env, last + offset - 3, addr, 0)
        await env.until(last + latency + 400)
        value = await env.regs.read_addr(addr)
        wanted = latency if offset <= edge else 0
        if transfer_at(env, done) is None or beats[-1].cycle != last:
            errors.append(f"test setup: the clear of {name} is not at its cycle")
        elif value != wanted:
            errors.append(f"{name} cleared {offset - edge:+d} cycles from the cycle that loads a "
                          f"latency of {latency} reads {value}, expected {wanted}")


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def spec_latency_clear(dut):
    env = await start(dut)
    n_prb = 4
    slot = 7400
    up, down = await plan_slot(env, n_prb, slot, [NUM_LAYER], [2], seed=7401,
                               ul_layers=[NUM_LAYER], dmrs=(1,), program=False)
    errors = []

    # the reader passes the DMRS symbol first, so no publication is held
    def fresh(source, symbol):
        async def group():
            low = env.cycle + 1
            env.reset.schedule(low, 0)
            env.reset.schedule(low + 8, 1)
            await env.until(low + 10)
            await env.configure(n_prb=n_prb, dl_switch=1)
            await up.program(slot)
            up.data(slot, 3, env.cycle + 20)
            await env.settle()
            return source.ce(slot, symbol, env.cycle + 10)
        return group

    await latency_clears(env, fresh(up, 1), "WLAT_MAX", errors, "uplink")
    await latency_clears(env, fresh(down, 2), "WLAT_DL_MAX", errors, "downlink")

    # weights of both directions after the last reset
    up.ce(slot, 1, env.cycle + 10)
    t = env.cycle + 10 + SYMBOL_GAP
    up.data(slot, 4, t)
    down.data(slot, 4, t + 1)
    model, report, errors2 = await finish(env)
    errors += errors2
    require_weights(model, {(slot, 4)}, errors)
    require_dl(model, {(slot, 4)}, errors, "weights")
    await ce_drop_counts(env, errors, {})
    require(errors)


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def spec_freed_slot_uplink(dut):
    env = await start(dut)
    n_prb = 4
    await env.configure(n_prb=n_prb, dl_inflight=0, dl_switch=1)
    slot = 7500
    up, down = await plan_slot(env, n_prb, slot, [1], [2], seed=7501, ul_layers=[1], dmrs=(1,))
    retire = env.regs.address("RETIRE_UL_CNT")
    errors = []
    up.data(slot, 3, env.cycle + 20)
    await env.settle()

    # eight downlink groups hold their slots while DL_INFLIGHT is 0
    down.ce(slot, 2, env.cycle + 10, groups=[0] * DL_H_SLOTS, period=4)
    await env.cycles(100)

    # seven uplink jobs and a one-beat group take the other eight, and a one-beat group starts
    # 1 to 5 cycles after the last beat of the one that held the sixteenth slot
    uplink = H_SLOTS - DL_H_SLOTS - 1
    for offset, wanted in ((1, "NO_SLOT"), (2, "NO_SLOT"), (3, "NO_SLOT"), (4, "NO_SLOT"),
                           (5, "LENGTH")):
        retired = await env.regs.read_addr(retire)
        at = env.cycle + 10
        jobs = up.ce(slot, 1, at, groups=[0] * uplink, period=2)
        short = up.ce(slot, 1, jobs[-1].at + 1, groups=[0], send=False)[:1]
        probe = up.ce(slot, 1, short[0].at + offset, groups=[0], send=False)[:1]
        short[0].last = probe[0].last = True
        env.ce.extend(short + probe)
        done = read_addr_at(env, probe[0].at - 2, retire)
        await env.until(probe[0].at + 20)
        info = await env.regs.read("CE_DROP_INFO")
        transfer = transfer_at(env, done)
        if probe[0].cycle != short[0].cycle + offset or transfer is None \
                or transfer["rdata"] != retired:
            errors.append(f"test setup: the one-beat group {offset} cycles after the other is not "
                          f"at its cycle, or an uplink job retired before it")
        elif info != CE_CAUSES[wanted]:
            errors.append(f"one-beat uplink group starting {offset} cycles after the last beat of "
                          f"a dropped group that held the sixteenth slot: CE_DROP_INFO {info:#x}, "
                          f"expected {wanted} for group 0")
        await env.cycles(3000)
        count = await env.regs.read_addr(retire)
        if count != retired + uplink:
            errors.append(f"test setup: {count - retired} uplink jobs retired of {uplink}")

    # downlink issue allowed again
    await env.regs.write("DL_INFLIGHT", 8)
    await env.cycles(3000)
    model, report, errors2 = await finish(env)
    errors += errors2
    dl_retired = await env.regs.read("RETIRE_DL_CNT")
    if dl_retired != DL_H_SLOTS:
        errors.append(f"RETIRE_DL_CNT {dl_retired}, expected {DL_H_SLOTS}")
    await ce_drop_counts(env, errors, {"NO_SLOT": 4, "LENGTH": 6})
    require(errors)


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def spec_dl_first_beat_tlast(dut):
    env = await start(dut)
    n_prb = 4
    env.n_prb = n_prb
    await env.configure(n_prb=n_prb, dl_switch=1)
    down = Downlink(env, n_prb, seed=7601)
    await env.write_alloc([{"dl_layers": 0}])
    framing = env.regs.address("DL_FRAMING_CNT")
    last_subc = 12 * n_prb - 1
    errors = []

    # the first beat after ENABLE returns or after a soft reset is not checked against the
    # expected position, but a tlast at another subcarrier than the last is reported
    cases = [("enable", 7, True, 1), ("enable", last_subc, True, 0), ("soft reset", 9, True, 1),
             ("soft reset", 9, False, 0)]
    for symbol, (after, subc, last, wanted) in enumerate(cases):
        before = await env.regs.read_addr(framing)
        if after == "enable":
            await env.regs.write("CTRL", n_prb << 16)
            down.data(7600, symbol, env.cycle + 5, subcarriers=[3], last_on_end=False)
            await env.cycles(10)
            await env.regs.write("CTRL", n_prb << 16 | 1)
        else:
            done = write_at(env, env.cycle + 5, CTRL, n_prb << 16 | 3)
            await env.until(done + SOFT_RST_CYCLES + 1)
        at = env.cycle + 5
        down.data(7600, symbol, at, subcarriers=[subc], last_on_end=last)
        following = [0] if last else [subc + 1]
        down.data(7600, symbol, at + 10, subcarriers=following, last_on_end=False)
        await env.cycles(60)
        value = await env.regs.read_addr(framing) - before
        if value != wanted:
            errors.append(f"first beat after {after} at subcarrier {subc} with tlast {int(last)}, "
                          f"then subcarrier {following[0]}: {value} framing errors, expected "
                          f"{wanted}")
    model, report, errors2 = await finish(env)
    errors += errors2
    await registers(env, model, report, ["DL_FRAMING_CNT", "DL_DROP_CNT", "DL_OVERFLOW_CNT"],
                    errors)
    require(errors)


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def spec_soft_reset_held_half0(dut):
    ul_ready = ReadyPattern()
    dl_ready = ReadyPattern()
    env = await start(dut, ul_ready, dl_pattern=dl_ready)
    n_prb = 4
    env.n_prb = n_prb
    await env.configure(n_prb=n_prb, dl_switch=1)
    up = Uplink(env, n_prb, seed=7701)
    down = Downlink(env, n_prb, seed=7702)
    await env.write_alloc([{"ul_layers": 0, "dl_layers": 0}])
    slot = 7700
    errors = []

    # two subcarriers in each direction behind stalled outputs, so the held downlink beat is the
    # half 0 of the first, then a soft reset
    t = env.cycle + 20
    ul_ready.stall(t, t + 200)
    dl_ready.stall(t, t + 200)
    up.data(slot, 0, t + 5, subcarriers=[0, 1], last_on_end=False)
    down.data(slot, 0, t + 5, subcarriers=[0, 1], last_on_end=False)
    await env.until(t + 80)
    half = int(dut.m_dl_ant_tuser.value) >> 32 & 1
    held = {"m_ul_layer": int(dut.m_ul_layer_tvalid.value),
            "m_dl_ant half 0": int(dut.m_dl_ant_tvalid.value) and not half}
    if not all(held.values()):
        errors.append(f"test setup: outputs offered before the soft reset {held}")
    done = write_at(env, t + 90, CTRL, n_prb << 16 | 3)
    await env.until(t + 260)
    delivered = [(beat.key, beat.cycle) for beat in env.monitor.beats + env.dl_monitor.beats]
    wanted = [(slot, 0, 0), (slot, 0, 0, 0)]
    if [key for key, _ in delivered] != wanted:
        errors.append(f"beats delivered after the stall across a soft reset at cycle {done}: "
                      f"{delivered}, expected only the held {wanted}")

    # new input after the reset
    up.data(slot, 1, env.cycle + 10)
    down.data(slot, 1, env.cycle + 11)
    model, report, errors2 = await finish(env, latency=False, dl_latency=False)
    errors += errors2
    require(errors)


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def spec_dl_publication_meets_first_beat(dut):
    env = await start(dut)
    n_prb = 4
    slot = 7800
    up, down = await plan_slot(env, n_prb, slot, [NUM_LAYER], [0, 2], seed=7801, program=False)
    errors = []

    # every run starts from rst_n with the same steps, so the SRS of symbol 2 is committed in the
    # same cycle after the last beat of its CE group, and the first layer beat moves across it;
    # with DL_SWITCH at 1 symbol 3 requires that version, which is loaded or missing until
    # 2,000 cycles after the last CE beat and loaded from then on
    outcomes = {}
    for offset in list(range(100, 301, 5)) + [1995, 2000, 2040]:
        low = env.cycle + 1
        env.reset.schedule(low, 0)
        env.reset.schedule(low + 8, 1)
        await env.until(low + 10)
        await env.configure(n_prb=n_prb, dl_switch=1)
        await up.program(slot)
        base = env.cycle + 10
        open_slot(up, slot, base)
        down.ce(slot, 0, base + 100)
        ce = down.ce(slot, 2, base + 700)
        first = ce[-1].at + offset
        layers = down.data(slot, 3, first)
        await env.until(layers[-1].at + 60)
        seen = {(beat.user["ver"], beat.user["flags"] & 1) for beat in env.dl_monitor.beats
                if beat.key[:2] == (slot, 3) and beat.cycle > first}
        if layers[0].cycle != first or len(seen) != 1:
            errors.append(f"layer beats {offset} cycles after the last CE beat: first at "
                          f"{layers[0].cycle} for {first}, versions and missing flags {seen}")
            continue
        ver, missing = seen.pop()
        outcomes[offset] = "missing" if missing else ver
    env.dut._log.info(f"version used by the first layer beat at each offset from the last CE "
                      f"beat: {outcomes}")

    newer = slot << 4 | 2
    wrong = {offset: outcome for offset, outcome in outcomes.items()
             if outcome not in ("missing", newer) or (offset >= 2000 and outcome != newer)}
    if wrong:
        errors.append(f"versions used around the commit of the SRS of symbol 2: {wrong}, "
                      f"expected missing or {newer:#x}, and {newer:#x} from 2,000 cycles on")
    if newer not in [outcomes[offset] for offset in range(100, 301, 5)]:
        errors.append(f"cover: the commit did not land within 300 cycles: {outcomes}")
    model, report, errors2 = await finish(env)
    errors += errors2
    require(errors)


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def spec_old_ce_at_slot_boundary(dut):
    env = await start(dut)
    n_prb = 4
    await env.configure(n_prb=n_prb)
    errors = []

    # the CE of slot n in the boundary cycle of slot n + 3 still finds slot n as the third
    # newest table, and one cycle later it is LATE
    slot = 7900
    for direction in (0, 1):
        for offset in (0, 1):
            up, down = await plan_slot(env, n_prb, slot, [NUM_LAYER], [13], seed=slot,
                                       ul_layers=[NUM_LAYER], dmrs=(13,))
            source = down if direction else up
            up.data(slot, 13, env.cycle + 20)
            await env.settle()
            for later in (slot + 1, slot + 2, slot + 3):
                up.slots[later] = up.slots[slot]
                await up.program(later)
            for later in (slot + 1, slot + 2):
                up.data(later, 0, env.cycle + 20)
                await env.settle()
            boundary = env.cycle + 20
            beats = up.data(slot + 3, 0, boundary)
            ce = source.ce(slot, 13, boundary + offset)
            await env.settle()
            if first_cycle(beats) != boundary or first_cycle(ce) != boundary + offset:
                errors.append(f"test setup: the boundary beat or the CE group {offset} cycles "
                              "after it is not at its cycle")
            slot += 4
    model, report, errors2 = await finish(env)
    errors += errors2
    causes = [(ce["tags"]["dir"], ce["cause"]) for ce in model.ce_groups]
    if causes != [(0, None), (0, "LATE"), (1, None), (1, "LATE")]:
        errors.append(f"model: CE groups {causes}")
    await ce_drop_counts(env, errors, {"LATE": 1}, {"LATE": 1})
    for name in ("RETIRE_UL_CNT", "RETIRE_DL_CNT"):
        value = await env.regs.read(name)
        if value != 1:
            errors.append(f"{name} {value}, expected 1")
    await registers(env, model, report, ["CE_DROP_INFO", "SWAP_CNT"], errors)
    require(errors)


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def spec_enable_meets_ce(dut):
    env = await start(dut)
    n_prb = 4
    await env.configure(n_prb=n_prb)
    slot = 8000
    up, down = await plan_slot(env, n_prb, slot, [NUM_LAYER], [1], seed=8001,
                               ul_layers=[NUM_LAYER], dmrs=(1,))
    up.data(slot, 1, env.cycle + 20)
    await env.settle()
    disabled = env.regs.address("CE_DROP_CNT", CE_CAUSES["DISABLED"])
    dl_disabled = env.regs.address("DL_CE_DROP_CNT", CE_CAUSES["DISABLED"])
    errors = []

    # ENABLE written to 0 completing in the cycle of the last beat or the one before, and to 1
    # completing in the cycle of the first beat or the one before; a beat applies the value of
    # the cycle after the completion cycle
    cases = [(0, 0, -1, True), (0, 0, 0, False), (1, 0, -1, True), (1, 0, 0, False),
             (0, 1, -1, False), (0, 1, 0, True), (1, 1, -1, False), (1, 1, 0, True)]
    for direction, value, offset, dropped in cases:
        source = down if direction else up
        before = (await env.regs.read_addr(disabled), await env.regs.read_addr(dl_disabled))
        at = env.cycle + 40
        beats = source.ce(slot, 1, at)
        if value:
            write_at(env, at - 30, CTRL, n_prb << 16)
            edge = beats[0].at
        else:
            edge = beats[-1].at
        done = write_at(env, edge + offset - 3, CTRL, n_prb << 16 | value)
        await env.until(beats[-1].at + 20)
        await env.regs.write("CTRL", n_prb << 16 | 1)
        after = (await env.regs.read_addr(disabled), await env.regs.read_addr(dl_disabled))
        count = after[direction] - before[direction]
        if transfer_at(env, done) is None or beats[-1].cycle != beats[-1].at:
            errors.append("test setup: the ENABLE write or the CE group is not at its cycle")
        elif count != int(dropped):
            errors.append(f"{('uplink', 'downlink')[direction]} CE group with ENABLE written to "
                          f"{value} completing {done - edge:+d} cycles from its "
                          f"{'first' if value else 'last'} beat: {count} DISABLED drops, "
                          f"expected {int(dropped)}")
        await env.cycles(1000)
    model, report, errors2 = await finish(env)
    errors += errors2
    await ce_drop_counts(env, errors, *model_drops(model))
    await registers(env, model, report, ["RETIRE_UL_CNT", "RETIRE_DL_CNT", "CE_DROP_INFO"],
                    errors)
    require(errors)


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def spec_release_meets_timeout(dut):
    env = await start(dut)
    n_prb = 4
    timeout = 200
    slot = 8100
    up = Uplink(env, n_prb, seed=8101)
    up.plan(slot, layers=[NUM_LAYER], dmrs=[1, 3])
    timeouts = env.regs.address("TIMEOUT_CNT")
    errors = []

    async def run(offset):
        """The commit of DMRS symbol 3 is held until symbol 3 starts offset cycles after its last
        CE beat; returns TIMEOUT_CNT and the outcome of symbol 4, which needs that commit."""
        low = env.cycle + 1
        env.reset.schedule(low, 0)
        env.reset.schedule(low + 8, 1)
        await env.until(low + 10)
        await env.configure(n_prb=n_prb, hold_timeout=timeout)
        await up.program(slot)
        base = env.cycle + 20
        up.data(slot, 1, base)
        up.ce(slot, 1, base + 10)
        ce = up.ce(slot, 3, base + 300)
        release = up.data(slot, 3, ce[-1].at + offset)
        up.data(slot, 4, release[-1].at + 200)
        await env.settle()
        if release[0].cycle != ce[-1].at + offset:
            errors.append(f"test setup: symbol 3 is not {offset} cycles after the CE")
        seen = {(beat.user["flags"] & 1, beat.user["ver"]["idx"]) for beat in env.monitor.beats
                if beat.key[:2] == (slot, 4) and beat.cycle > base}
        outcome = {(0, 1): "weights", (1, 0): "missing"}.get(seen.pop()) if len(seen) == 1 \
            else f"mixed {seen}"
        return await env.regs.read_addr(timeouts), outcome

    # a coarse sweep finds the timeout, and a fine one passes through the cycle in which the
    # release meets it; each run either publishes or discards, never both or neither
    results = {}
    for offset in range(250, 451, 20):
        results[offset] = await run(offset)
    switch = [offset for offset, result in sorted(results.items()) if result[0]]
    if not switch or switch[0] == min(results):
        errors.append(f"test setup: the coarse sweep does not find the timeout: {results}")
    else:
        for offset in range(switch[0] - 20, switch[0] + 1):
            if offset not in results:
                results[offset] = await run(offset)
    env.dut._log.info(f"TIMEOUT_CNT and the outcome of symbol 4 by offset: {results}")
    ordered = [result for _, result in sorted(results.items())]
    for offset, result in sorted(results.items()):
        if result not in ((0, "weights"), (1, "missing")):
            errors.append(f"symbol 3 starting {offset} cycles after the CE of its commit: "
                          f"TIMEOUT_CNT {result[0]} and symbol 4 {result[1]}, expected a "
                          "publication or a discard")
    if ordered != sorted(ordered, key=lambda result: result[0]):
        errors.append(f"publication and discard alternate with the release cycle: {results}")
    model, report, errors2 = await finish(env)
    errors += errors2
    require(errors)


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def spec_ul_publication_meets_first_beat(dut):
    env = await start(dut)
    n_prb = 4
    slot = 8200
    up = Uplink(env, n_prb, seed=8201)
    up.plan(slot, layers=[NUM_LAYER], dmrs=[1])
    errors = []

    # every run starts from rst_n with the same steps, and the first beat of the symbol after the
    # DMRS symbol moves across the publication of its weights
    outcomes = {}
    for offset in range(120, 261, 4):
        low = env.cycle + 1
        env.reset.schedule(low, 0)
        env.reset.schedule(low + 8, 1)
        await env.until(low + 10)
        await env.configure(n_prb=n_prb)
        await up.program(slot)
        base = env.cycle + 10
        up.data(slot, 0, base)
        ce = up.ce(slot, 1, base + 300)
        first = ce[-1].at + offset
        beats = up.data(slot, 2, first)
        await env.until(beats[-1].at + 60)
        seen = {beat.user["flags"] & 1 for beat in env.monitor.beats
                if beat.key[:2] == (slot, 2) and beat.cycle > first}
        if beats[0].cycle != first or len(seen) != 1:
            errors.append(f"symbol 2 {offset} cycles after the last CE beat: first beat at "
                          f"{beats[0].cycle} for {first}, missing flags {seen}")
            continue
        outcomes[offset] = "missing" if seen.pop() else "weights"
    env.dut._log.info(f"outcome of the symbol after the DMRS symbol at each offset from the last "
                      f"CE beat: {outcomes}")

    # missing before the publication and weights from some cycle after it on
    ordered = [outcome for _, outcome in sorted(outcomes.items())]
    if ordered != sorted(ordered, key=lambda outcome: outcome == "weights") \
            or len(set(ordered)) != 2:
        errors.append(f"outcomes around the publication of the required version: {outcomes}")
    model, report, errors2 = await finish(env)
    errors += errors2
    require(errors)


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def spec_soft_reset_meets_ce_report(dut):
    env = await start(dut)
    n_prb = 4
    env.n_prb = n_prb
    await env.configure(n_prb=n_prb)
    slot = 8300
    up, down = await plan_slot(env, n_prb, slot, [NUM_LAYER], [1], seed=8301,
                               ul_layers=[NUM_LAYER], dmrs=(1,))
    up.data(slot, 1, env.cycle + 20)
    await env.settle()
    dropped = env.regs.address("CE_DROP_CNT", CE_CAUSES["GROUP"])
    errors = []

    # a one-beat group of a group number out of range, whose drop is reported 4 cycles after it,
    # ends 1 to 6 cycles before the completion cycle of a soft reset write; no event is reported
    # from the completion cycle on
    for offset in range(1, 7):
        before = await env.regs.read_addr(dropped)
        done = write_at(env, env.cycle + 10, CTRL, n_prb << 16 | 3)
        beat = up.ce(slot, 1, done - offset, groups=[0], send=False)[0]
        beat.user = structs.ce_user_t.pack(dir=0, slot=slot, symbol=1, group=5)
        beat.last = True
        env.ce.send(beat)
        await env.until(done + SOFT_RST_CYCLES + 10)
        count = await env.regs.read_addr(dropped) - before
        wanted = int(done - offset + 4 < done)
        if beat.cycle != done - offset or transfer_at(env, done) is None:
            errors.append("test setup: the group or the soft reset write is not at its cycle")
        elif count != wanted:
            errors.append(f"one-beat GROUP drop ending {offset} cycles before the completion "
                          f"cycle of a soft reset write, reported {4 - offset:+d} cycles from "
                          f"it: counted {count}, expected {wanted}")
    model, report, errors2 = await finish(env)
    errors += errors2
    require(errors)


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def spec_soft_reset_meets_fifo_drop(dut):
    ul_ready = ReadyPattern()
    env = await start(dut, ul_ready)
    n_prb = 4
    env.n_prb = n_prb
    await env.configure(n_prb=n_prb)
    up = Uplink(env, n_prb, seed=8401)
    await env.write_alloc([{"ul_layers": 0}])
    slot = 8400
    dropped = env.regs.address("FIFO_DROP_CNT")
    last_addr = env.regs.address("FIFO_LAST")
    errors = []
    # a new slot every 14 symbols
    symbols = ((slot + index // 14, index % 14) for index in itertools.count())

    async def fill():
        """Stalls the output and fills its FIFO; returns a sender of single subcarriers."""
        ul_ready.stalls.clear()
        await env.cycles(OUT_FIFO_DEPTH + 50)
        ul_ready.stall(env.cycle + 1, 1 << 40)
        t = env.cycle + 10
        subcarriers = 12 * n_prb
        for index in range(OUT_FIFO_DEPTH // subcarriers + 1):
            up.data(*next(symbols), t + 120 * index)
        await env.drain()
        await env.cycles(100)
        beats = up.data(*next(symbols), 0, send=False)

        def send(at):
            pair = beats[:2]
            del beats[:2]
            for offset, beat in enumerate(pair):
                beat.at = at + offset
            env.ul.extend(pair)
            return pair[0].info
        return send

    def position_of(info):
        return position(info["slot"], info["symbol"], info["subc"])

    # the drop cycle of a subcarrier at the full FIFO, then subcarriers whose drop falls 2 cycles
    # before to 2 cycles after the completion cycle of a soft reset write, each into a full FIFO
    edge = await drop_edge(env, await fill(), last_addr, position_of, errors, "uplink")
    if edge is not None:
        for offset in range(-2, 3):
            send = await fill()
            before = await env.regs.read_addr(dropped)
            # the write lies more than the drop delay ahead, so that the subcarrier is still to
            # be sent
            done = write_at(env, env.cycle + 40 + edge, CTRL, n_prb << 16 | 3)
            send(done + offset - edge)
            await env.until(done + SOFT_RST_CYCLES + 10)
            count = await env.regs.read_addr(dropped) - before
            wanted = int(offset < 0)
            if count != wanted:
                errors.append(f"uplink output dropped {offset:+d} cycles from the completion "
                              f"cycle of a soft reset write: FIFO_DROP_CNT counted {count}, "
                              f"expected {wanted}")
    ul_ready.stalls.clear()
    await env.cycles(OUT_FIFO_DEPTH + 50)
    up.data(*next(symbols), env.cycle + 10)
    model, report, errors2 = await finish(env, fifo_gaps=8, latency=False)
    errors += errors2
    require(errors)


class ReadyAt:
    """tready high in chosen cycles only, and in every cycle from open_from on."""

    def __init__(self):
        self.cycles = set()
        self.open_from = None

    def __call__(self, cycle):
        return int(cycle in self.cycles or (self.open_from is not None and cycle >= self.open_from))


def fifo_drops(arrivals, accepted, head_half):
    """Indices of the outputs, by their arrival cycles at a full FIFO, that it drops. An output is
    kept when an entry is free in its arrival cycle, and a beat accepted at the output (a half 1
    on the downlink) frees its entry at the end of its cycle."""
    free = 0
    half = head_half
    dropped = []
    for cycle in sorted(set(arrivals) | set(accepted)):
        if cycle in arrivals:
            if free:
                free -= 1
            else:
                dropped.append(arrivals.index(cycle))
        if cycle in accepted:
            free += half != 0
            half = None if half is None else 1 - half
    return dropped


async def drops_at(env, ready, monitor, send, names, bit, arrival, head_half, count, window,
                   errors, what):
    """Outputs sent into a full FIFO with tready high in chosen cycles only.

    count subcarriers are sent two cycles apart, and tready is high in the cycles of window,
    counted from the first input beat, with a beat of half head_half offered first (None on the
    uplink). A filler sent first makes sure that the FIFO is full whatever the case before left.
    Output i reaches the FIFO arrival + 2i cycles after the first input beat. Returns the slot,
    symbol and subcarrier of every output kept.
    """
    first_addr, last_addr, count_addr = (env.regs.address(name) for name in names)
    label = (f"{count} output{'s' * (count > 1)} and tready high "
             f"{[cycle - arrival for cycle in window]} cycles from the first arrival")
    if head_half is not None:
        label += f" with a half {head_half} at the head"

    # a half 1 at the head frees its subcarrier when accepted, a half 0 does not
    head = int(bool(monitor.beats) and monitor.beats[-1].user.get("half") == 0)
    if head_half is not None and head != head_half:
        ready.cycles.add(env.cycle + 5)
        await env.cycles(20)
    send(env.cycle + 10)
    await env.cycles(80)
    await env.regs.write_addr(STATUS, bit)
    older = await env.regs.read_addr(first_addr)
    older_last = await env.regs.read_addr(last_addr)
    before = await env.regs.read_addr(count_addr)
    accepted = len(monitor.beats)
    at = env.cycle + 10
    items = [send(at + 2 * index) for index in range(count)]
    ready.cycles.update(at + cycle for cycle in window)
    await env.until(at + max(window) + 2 * count + 80)

    taken = monitor.beats[accepted:]
    halves = [None if head_half is None else (head_half + index) % 2
              for index in range(len(window))]
    if [beat.cycle - at for beat in taken] != sorted(window) or \
            [beat.user.get("half") for beat in taken] != halves:
        errors.append(f"test setup: {what} beats accepted with {label}: "
                      f"{[(b.key, b.cycle - at) for b in taken]}")
        return []
    dropped = fifo_drops([arrival + 2 * index for index in range(count)], sorted(window),
                         head_half)
    positions = [position(item["slot"], item["symbol"], item["subc"]) for item in items]
    if dropped:
        wanted = (1, len(dropped), positions[dropped[0]], positions[dropped[-1]])
    else:
        wanted = (0, 0, older, older_last)
    status = int(bool((await env.regs.read_addr(STATUS)) & bit))
    counted = await env.regs.read_addr(count_addr) - before
    first = await env.regs.read_addr(first_addr)
    last = await env.regs.read_addr(last_addr)
    if (status, counted, first, last) != wanted:
        errors.append(f"{what}, {label}: STATUS bit {status}, {names[2]} "
                      f"+{counted}, {names[0]} {first:#010x}, {names[1]} {last:#010x}, expected "
                      f"outputs {dropped} dropped: bit {wanted[0]}, +{wanted[1]}, "
                      f"{wanted[2]:#010x} and {wanted[3]:#010x}")
    env.dut._log.info(f"{what}, {label}: dropped {dropped}")
    return [(item["slot"], item["symbol"], item["subc"])
            for index, item in enumerate(items) if index not in dropped]


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def spec_fifo_free_meets_arrival(dut):
    ul_ready = ReadyAt()
    dl_ready = ReadyAt()
    env = await start(dut, ul_ready, dl_pattern=dl_ready)
    n_prb = 4
    env.n_prb = n_prb
    await env.configure(n_prb=n_prb, dl_switch=1)
    up = Uplink(env, n_prb, seed=8501)
    down = Downlink(env, n_prb, seed=8502)
    await env.write_alloc([{"ul_layers": 0, "dl_layers": 0}])
    slot = 8500
    errors = []

    # both outputs stalled from the start and both FIFOs filled past their depth
    t = env.cycle + 20
    subcarriers = 12 * n_prb
    for symbol in range(OUT_FIFO_DEPTH // subcarriers + 1):
        up.data(slot, symbol, t + 120 * symbol)
    for symbol in range(OUT_FIFO_DEPTH // 2 // subcarriers + 1):
        down.data(slot, symbol, t + 120 * symbol + 1)
    await env.drain(budget=10_000)
    await env.cycles(100)

    # subcarriers of later symbols, a few at a time
    ul_pool = [beat for symbol in range(12, 14) for beat in up.data(slot, symbol, 0, send=False)]
    dl_pool = [beat for symbol in range(12, 14) for beat in down.data(slot, symbol, 0, send=False)]

    def send_ul(at):
        pair = ul_pool[:2]
        del ul_pool[:2]
        for offset, beat in enumerate(pair):
            beat.at = at + offset
        env.ul.extend(pair)
        return pair[0].info

    def send_dl(at):
        beat = dl_pool.pop(0)
        beat.at = at
        env.dl.send(beat)
        return beat.info

    # A single output with tready high in its last input cycle and in each cycle from two before
    # its arrival to two after it, on the downlink also with a half 0 offered. Then eight outputs
    # into the full FIFO with tready high from one cycle before and from the arrival of the third.
    kept = {}
    for send, ready, monitor, names, bit, half, last_input, arrival, what in (
            (send_ul, ul_ready, env.monitor, ("FIFO_FIRST", "FIFO_LAST", "FIFO_DROP_CNT"),
             1 << STATUS_BITS.index("FIFO_DROP"), None, 1, 1 + UL_FIFO_ARRIVAL, "uplink"),
            (send_dl, dl_ready, env.dl_monitor,
             ("DL_FIFO_FIRST", "DL_FIFO_LAST", "DL_FIFO_DROP_CNT"),
             1 << STATUS_BITS.index("DL_FIFO_DROP"), 1, 0, DL_FIFO_ARRIVAL, "downlink")):
        cases = [(half, 1, [cycle])
                 for cycle in [last_input, *range(arrival - 2, arrival + 3)]]
        if half is not None:
            cases += [(0, 1, [arrival - 2]), (0, 1, [arrival - 1])]
        burst = 5 if half is None else 10
        cases += [(half, 8, list(range(start, start + burst)))
                  for start in (arrival + 3, arrival + 4)]
        kept[what] = []
        for head_half, count, window in cases:
            kept[what] += await drops_at(env, ready, monitor, send, names, bit, arrival,
                                         head_half, count, window, errors, what)

    # the stall released, every kept output delivered in order and every drop counted once
    ul_ready.open_from = dl_ready.open_from = env.cycle + 10
    await env.cycles(2 * OUT_FIFO_DEPTH + 50)
    up.data(slot, 11, env.cycle + 10)
    down.data(slot, 11, env.cycle + 11)
    model, report, errors2 = await finish(env, fifo_gaps=200, dl_fifo_gaps=200, latency=False,
                                          dl_latency=False)
    errors += errors2
    delivered = {beat.key for beat in env.monitor.beats}
    dl_delivered = {beat.key[:3] for beat in env.dl_monitor.beats}
    for what, keys, seen in (("uplink", kept.get("uplink", []), delivered),
                             ("downlink", kept.get("downlink", []), dl_delivered)):
        lost = [key for key in keys if key not in seen]
        if lost:
            errors.append(f"{what} outputs counted as kept but never delivered: {lost}")
    dropped = sum(gap.size for gap in report.gaps if gap.fifo)
    dl_dropped = sum(gap.size for gap in env.dl_report.gaps if gap.fifo) // 2
    for name, wanted in (("FIFO_DROP_CNT", dropped), ("DL_FIFO_DROP_CNT", dl_dropped)):
        value = await env.regs.read(name)
        if value != wanted:
            errors.append(f"{name} {value}, expected {wanted} from the outputs not delivered")
    require(errors)


def phase_models(env, since, write, addr, moves):
    """Models of the run from since: the write of addr that completed in cycle write as it was
    made, and the same write moved to each cycle in moves (None leaves it out)."""
    events = [event for event in env.events() if event[0] >= since]
    models = {"as written": replay(TopModel(env.regs.map), events)}
    for name, cycle in moves.items():
        moved = []
        for event in events:
            if event[2] == "apb" and event[0] == write and event[3][0] == addr:
                if cycle is None:
                    continue
                event = (cycle, *event[1:])
            moved.append(event)
        models[name] = replay(TopModel(env.regs.map), moved)
    return models


def match_occurrences(models, beats, window, errors, what):
    """Every output beat once, in input order, at the specified latency, and every occurrence
    equal to the model as written, or, inside the window, to any one of the models.

    Returns the occurrences whose outputs are flagged missing and the model each one matched.
    """
    downlink = what == "m_dl_ant"
    board, report_type = (DlScoreboard, DlReport) if downlink else (Scoreboard, Report)
    tables = {name: {exp.key: exp for exp in (model.dl_expected if downlink else model.expected)}
              for name, model in models.items()}
    required = set.intersection(*(set(table) for table in tables.values()))
    occurrences = {}
    seen = set()
    previous = None
    for beat in beats:
        exp = next((table[beat.key] for table in tables.values() if beat.key in table), None)
        if exp is None:
            errors.append(f"{what}: unexpected output {beat.key} at cycle {beat.cycle}")
            continue
        if beat.key in seen or (previous is not None and exp.cycle < previous):
            errors.append(f"{what}: output {beat.key} at cycle {beat.cycle} repeated or out of "
                          "input order")
        seen.add(beat.key)
        previous = exp.cycle
        latency = (DL_LATENCY - 1 + exp.half) if downlink else UL_LATENCY
        if beat.cycle - exp.cycle != latency:
            errors.append(f"{what}: output {beat.key} {beat.cycle - exp.cycle} cycles after its "
                          f"input, specified {latency}")
        occurrences.setdefault((exp.slot, exp.symbol, exp.occurrence.group), []).append(beat)
    lost = sorted(required - seen)
    if lost:
        errors.append(f"{what}: {len(lost)} outputs lost, from {lost[0]} to {lost[-1]}")

    missing = set()
    chosen = {}
    for key, group_beats in occurrences.items():
        names = list(models) if window(downlink, *key) else ["as written"]
        first_errors = None
        for name in names:
            table = tables[name]
            if any(beat.key not in table for beat in group_beats):
                continue
            report = report_type()
            checker = board(models[name])
            resolved = {}
            for beat in group_beats:
                checker._check(table[beat.key], beat, report, resolved)
            if not report.error_count:
                chosen[key] = name
                break
            if first_errors is None:
                first_errors = report.errors[:2]
        else:
            errors.append(f"{what}: occurrence {key} matches none of {names}: {first_errors}")
        if group_beats[0].user["flags"] & 1:
            missing.add(key)
    return missing, chosen


def jobs_started_before(model, write):
    """The occurrences (direction, slot, symbol, group) that use, or may use, the weights of a job
    whose CE group started in or before the cycle of the write."""
    firsts = {(ce["tags"]["dir"], ce["tags"]["group"], ce["cycle_last"]): ce["cycle_first"]
              for ce in model.ce_groups}
    early = set()
    for occ in model.occurrences:
        if occ.job is not None and firsts[(0, occ.job.group, occ.job.cycle_last)] <= write:
            early.add((0, occ.slot, occ.symbol, occ.group))
    for occ in model.dl_occurrences:
        if any(job.cycle_first <= write for job in occ.candidates):
            early.add((1, occ.slot, occ.symbol, occ.group))
    return early


def signature(model, downlink):
    """The outcome and values of every output of a model, by key."""
    result = {}
    if downlink:
        for exp in model.dl_expected:
            occ = exp.occurrence
            values = ()
            if occ.outcome != "missing" and occ.candidates:
                x_re, x_im, _ = model.dl_values(occ, occ.candidates[-1])
                pair = occ.outputs.index(exp) // 2
                values = (tuple(x_re[pair]), tuple(x_im[pair]))
            result[exp.key] = (occ.outcome, values)
    else:
        for exp in model.expected:
            x = exp.x
            values = () if x is None else (tuple(x["re"]), tuple(x["im"]), x["pivot"],
                                           tuple(x["gain"]))
            result[exp.key] = (exp.occurrence.outcome, values)
    return result


def count_range(models, name):
    """The lowest and highest value of a counter over the models."""
    values = []
    for model in models.values():
        if name in ("TIMEOUT_CNT", "RETIRE_UL_CNT", "RETIRE_DL_CNT", "PIVOT_CNT"):
            values += list(model.register_range(name))
        elif name.startswith("CE_DROP_CNT") or name.startswith("DL_CE_DROP_CNT"):
            cause = CE_CAUSES[name.split(":")[1]]
            counts = model.dl_ce_drop_counts if name.startswith("DL") else model.ce_drop_counts
            values.append(counts[cause])
        else:
            values.append(model.register(name))
    return min(values), max(values)


PHASE_COUNTERS = ["RETIRE_UL_CNT", "RETIRE_DL_CNT", "PIVOT_CNT", "TIMEOUT_CNT", "UL_FRAMING_CNT",
                  "UL_LENGTH_CNT", "UL_LONE_CNT", "DL_FRAMING_CNT", "DL_OVERFLOW_CNT",
                  *[f"{prefix}:{cause}" for prefix in ("CE_DROP_CNT", "DL_CE_DROP_CNT")
                    for cause in CE_CAUSES]]


async def score_phase(env, since, write, addr, moves, window, after, visible, errors, what):
    """Scores one phase that started with rst_n in cycle since.

    The outputs of the occurrences in the window may follow the model as written or one with the
    write moved (old value, new value). So may an occurrence that uses the weights of a job whose
    CE group started before the write. Every other output must be the model as written bit for
    bit, and those that after selects must have a certain outcome there. When visible is set, an
    output that after selects must differ from a run in which the write never came, so that the
    new value shows. window and after take the direction (1 downlink), slot, symbol and
    group.
    """
    models = phase_models(env, since, write, addr, {**moves, "never written": None})
    never = models.pop("never written")
    early = jobs_started_before(models["as written"], write)
    in_window = window

    def window(downlink, slot, symbol, group):
        return in_window(downlink, slot, symbol, group) or (downlink, slot, symbol, group) in early

    def after_write(downlink, slot, symbol, group):
        return after(downlink, slot, symbol, group) and \
            (downlink, slot, symbol, group) not in early

    ul_beats = [beat for beat in env.monitor.beats if beat.cycle >= since]
    dl_beats = [beat for beat in env.dl_monitor.beats if beat.cycle >= since]
    missing, chosen = match_occurrences(models, ul_beats, window, errors, "m_ul_layer")
    dl_missing, dl_chosen = match_occurrences(models, dl_beats, window, errors, "m_dl_ant")
    env.dut._log.info(f"{what}: models matched by the uplink {chosen} and the downlink "
                      f"{dl_chosen} occurrences")

    # the occurrences after the write are certain and show the new value
    model = models["as written"]
    changed = False
    for downlink, occurrences in ((False, model.occurrences), (True, model.dl_occurrences)):
        for occ in occurrences:
            if after_write(downlink, occ.slot, occ.symbol, occ.group) and \
                    occ.outcome == "either":
                errors.append(f"{what}: test setup: the model leaves the "
                              f"{'downlink' if downlink else 'uplink'} occurrence "
                              f"{occ.slot, occ.symbol, occ.group} open ({occ.reason})")
        wanted = signature(model, downlink)
        old = signature(never, downlink)
        changed = changed or any(after(downlink, *key[:2], key[2] // SC_PER_GROUP)
                                 and wanted[key] != old.get(key) for key in wanted)
    if visible and not changed:
        errors.append(f"{what}: test setup: no output after the write differs from a run without "
                      "it")

    # counters against the models, missing occurrences against the outputs
    for name in PHASE_COUNTERS:
        if ":" in name:
            register, cause = name.split(":")
            value = await env.regs.read(register, CE_CAUSES[cause])
        else:
            value = await env.regs.read(name)
        low, high = count_range(models, name)
        if not low <= value <= high:
            errors.append(f"{what}: {name} reads {value}, models {low} to {high}")
    for name, wanted in (("MISSING_CNT", len(missing)), ("DL_MISSING_CNT", len(dl_missing))):
        value = await env.regs.read(name)
        if value != wanted:
            errors.append(f"{what}: {name} reads {value}, {wanted} occurrences output as missing")
    errors += env.protocol_errors()
    return models


async def fresh_phase(env, n_prb, hold_timeout=0xFFFFFF):
    """rst_n and the configuration; returns the cycle in which rst_n fell."""
    since = env.cycle + 1
    env.reset.schedule(since, 0)
    env.reset.schedule(since + 8, 1)
    await env.until(since + 10)
    await env.configure(n_prb=n_prb, hold_timeout=hold_timeout, dl_switch=1)
    return since


CE_TO_DATA = 2200
RELEASE_AFTER_CE = 3400


async def job_field_phase(env, name, point, old, new, slot, errors):
    """A write of a job field in mid-traffic, at a point relative to the CE groups and symbols.

    The CE of DMRS and SRS symbol 1 forms the jobs in progress, data symbols 2 and 6 use them,
    the CE of symbol 6 starts after the write and data symbol 7 uses its jobs. Symbol 6 comes
    RELEASE_AFTER_CE cycles after its CE, so its uplink commits are held that long.
    """
    n_prb = 8
    addr = REGISTERS[name][0]
    since = await fresh_phase(env, n_prb)
    await env.regs.write_addr(addr, old)
    up = Uplink(env, n_prb, seed=slot)
    kinds = ["rank_deficient", "rayleigh"]
    entries = up.plan(slot, layers=NUM_LAYER, dmrs=[1, 6], kinds=kinds)
    down = Downlink(env, n_prb, seed=slot + 1)
    down.plan(slot, NUM_LAYER, [1, 6], entries=entries, kinds=kinds)
    await up.program(slot)

    def ce_symbol(symbol, at):
        for group in range(up.groups):
            up.ce(slot, symbol, at + 80 * group, groups=[group])
            down.ce(slot, symbol, at + 80 * group + 40, groups=[group])

    base = env.cycle + 20
    up.data(slot, 0, base)
    c1 = base + 250
    ce_symbol(1, c1)
    t2 = c1 + 120 + CE_TO_DATA
    up.data(slot, 2, t2)
    down.data(slot, 2, t2 + 1)
    c6 = t2 + 400
    ce_symbol(6, c6)
    t6 = c6 + RELEASE_AFTER_CE
    up.data(slot, 6, t6)
    t7 = t6 + 400
    up.data(slot, 7, t7)
    down.data(slot, 7, t7 + 1)
    stopped = name == "DL_INFLIGHT" and new == 0
    if stopped:
        # downlink issue allowed again after symbol 7, so that symbol 7 shows the jobs held back
        # and symbol 8 their weights
        allowed = t7 + 500
        down.data(slot, 8, allowed + CE_TO_DATA)

    # inside the second CE group of symbol 1, after the last CE group of symbol 1 with its jobs
    # in flight, or inside data symbol 2
    write = {"ce": c1 + 82, "jobs": c1 + 150, "symbol": t2 + 100}[point]
    write_at(env, write - 3, addr, new)
    retire = env.regs.address("RETIRE_DL_CNT")
    if stopped:
        # the downlink jobs of groups that start after the write stay posted until issue is
        # allowed again
        held = read_addr_at(env, allowed - 10 - 3, retire)
        write_at(env, allowed - 3, addr, old)
    await env.settle()
    what = f"{name} {old:#x} to {new:#x} at {point}"
    if transfer_at(env, write) is None:
        errors.append(f"{what}: test setup: the write is not at its cycle")

    # old value: the write moved to the cycle before the first CE group after it; new value: moved
    # to the cycle before the first CE group whose job may be in progress at the write
    model = phase_models(env, since, write, addr, {})["as written"]
    in_progress = [ce["cycle_first"] for ce in model.ce_groups
                   if ce["cycle_first"] <= write < ce["cycle_last"] + WEIGHT_LATENCY + 4]
    in_progress += [job.cycle_first for job in model.dl_jobs
                    if job.cycle_first <= write <= job.publish_high]
    moves = {"old value": c6 - 1}
    if in_progress:
        moves["new value"] = min(in_progress) - 1
    models = await score_phase(env, since, write, addr, moves,
                               window=lambda downlink, slot_, symbol, group: symbol < 7,
                               after=lambda downlink, slot_, symbol, group: symbol >= 7,
                               visible=not (name == "DL_INFLIGHT" and new), errors=errors,
                               what=what)
    if stopped:
        transfer = transfer_at(env, held)
        started = [job for job in models["as written"].dl_jobs if job.cycle_first > write]
        certain = [job for job in models["as written"].dl_jobs if job.publish_high < write]
        window = len(models["as written"].dl_jobs) - len(started)
        if transfer is None:
            errors.append(f"{what}: test setup: the RETIRE_DL_CNT read is not at its cycle")
        elif not len(certain) <= transfer["rdata"] <= window:
            errors.append(f"{what}: RETIRE_DL_CNT {transfer['rdata']} before issue is allowed "
                          f"again, expected {len(certain)} to {window}: no job whose CE group "
                          "started after the write may retire")
    return models


async def job_fields(dut, cases):
    env = await start(dut, limit=120_000)
    errors = []
    for index, (name, point, old, new) in enumerate(cases):
        await job_field_phase(env, name, point, old, new, 9000 + 10 * index, errors)
    require(errors)


@cocotb.test(timeout_time=120, timeout_unit="ms")
async def spec_quasi_static_weights(dut):
    # a threshold of 0 flags no pivot above 2^-23 of its diagonal and one of 2^23 every pivot
    # below the diagonal, so a group of two users is flagged at the second
    await job_fields(dut, [("PIVOT", "ce", 0, 0x800000), ("PIVOT", "jobs", 0x800000, 0),
                           ("PIVOT", "symbol", 0x10000, 0x800000),
                           ("PIVOT", "jobs", 0, 0x80800000),
                           ("DL_POWER", "ce", 0x8400, 0x7C00), ("DL_POWER", "jobs", 0x7C00, 0x8400),
                           ("DL_POWER", "symbol", 0x8400, 0x7C00)])


@cocotb.test(timeout_time=120, timeout_unit="ms")
async def spec_quasi_static_flow(dut):
    await job_fields(dut, [("HOLD_TIMEOUT", "ce", 0xFFFFFF, 600),
                           ("HOLD_TIMEOUT", "jobs", 600, 0xFFFFFF),
                           ("HOLD_TIMEOUT", "symbol", 0xFFFFFF, 600),
                           ("DL_INFLIGHT", "ce", 8, 0), ("DL_INFLIGHT", "jobs", 8, 1),
                           ("DL_INFLIGHT", "symbol", 8, 0)])


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def spec_pivot_threshold_range(dut):
    env = await start(dut)
    n_prb = 8
    errors = []

    # thresholds written without traffic, up to almost twice the diagonal, where every pivot of a
    # group is flagged
    for index, threshold in enumerate((0x10000, 0x7FFFFF, 0x800000, 0x800001, 0xC00000,
                                       0xFFFFFF)):
        slot = 9500 + 10 * index
        await fresh_phase(env, n_prb)
        await env.regs.write("PIVOT", threshold)
        up, down = await plan_slot(env, n_prb, slot, NUM_LAYER, [1], seed=slot,
                                   ul_layers=NUM_LAYER, dmrs=(1,))
        base = env.cycle + 20
        up.data(slot, 0, base)
        up.ce(slot, 1, base + 250, period=80)
        down.ce(slot, 1, base + 290, period=80)
        t = base + 250 + 120 + CE_TO_DATA
        up.data(slot, 2, t)
        down.data(slot, 2, t + 1)
        await env.settle()
    model, report, errors2 = await finish(env)
    errors += errors2
    require(errors)


async def n_prb_phase(env, point, old, new, slot, errors):
    """A write of N_PRB in mid-traffic, inside a data symbol or inside a CE group.

    The table holds two groups. Symbols at 4 PRBs are the first 48 subcarriers with tlast on the
    last one, and a symbol that starts after the write is sent at the new size. Inside a symbol
    the new size may apply from any beat after the write, so each output of that symbol may be
    there or not, and the ones that are there must be right.
    """
    addr = CTRL
    since = await fresh_phase(env, old)
    up, down = await plan_slot(env, 8, slot, NUM_LAYER, [1], seed=slot, ul_layers=NUM_LAYER,
                               dmrs=(1,))

    def symbol(number, at, prbs):
        subcarriers = list(range(12 * prbs))
        beats = up.data(slot, number, at, subcarriers=subcarriers)
        down.data(slot, number, at + 1, subcarriers=subcarriers)
        return beats

    def ce_group(group, at):
        up.ce(slot, 1, at, groups=[group])
        down.ce(slot, 1, at + 40, groups=[group])

    base = env.cycle + 20
    up.data(slot, 0, base, subcarriers=list(range(12 * old)))
    c1 = base + 250
    if point == "symbol":
        # the write inside group 0 of symbol 2, then two symbols at the new size
        for group in range(-(-min(old, new) // PRB_PER_GROUP)):
            ce_group(group, c1 + 80 * group)
        later = c1 + 200
        if new > old:
            # the CE of group 1 is accepted only at the new size
            later = c1 + 120 + CE_TO_DATA + 400
            ce_group(1, later)
        t2 = c1 + 120 + CE_TO_DATA
        symbol(2, t2, old)
        write = t2 + 60
        next_start = min(later, t2 + 400) if new > old else t2 + 400
        t3 = max(t2 + 400, later + 120 + CE_TO_DATA)
    else:
        # the write inside the CE group of group 1 (to 4 PRBs) or of group 0 (to 8 PRBs)
        ce_group(0, c1)
        ce_group(1, c1 + 80)
        write = c1 + 82 if new < old else c1 + 2
        next_start = c1 + 120 if new < old else c1 + 40
        t3 = c1 + 120 + CE_TO_DATA
    symbol(3, t3, new)
    symbol(4, t3 + 400, new)
    write_at(env, write - 3, addr, new << 16 | 1)
    await env.settle()
    what = f"N_PRB {old} to {new} at {point}"
    if transfer_at(env, write) is None:
        errors.append(f"{what}: test setup: the write is not at its cycle")

    # old value: the write moved to the cycle before the first symbol or CE group that starts
    # after it
    in_symbol = point == "symbol"
    await score_phase(env, since, write, addr, {"old value": next_start - 1},
                      window=lambda downlink, slot_, number, group: in_symbol and number == 2,
                      after=lambda downlink, slot_, number, group: number >= 3,
                      visible=True, errors=errors, what=what)


@cocotb.test(timeout_time=120, timeout_unit="ms")
async def spec_quasi_static_n_prb(dut):
    env = await start(dut, limit=60_000)
    errors = []
    for index, (point, old, new) in enumerate((("symbol", 8, 4), ("symbol", 4, 8), ("ce", 8, 4),
                                               ("ce", 4, 8))):
        await n_prb_phase(env, point, old, new, 9200 + 10 * index, errors)
    require(errors)
