"""Unit tests of olm_alloc against the table rules in alloc_model."""

import cocotb

from alloc_bench import GROUPS, PORTS, Bench
from alloc_model import entry_word, newer

MASK16 = 0xFFFF


async def make_bench(dut, seed=1):
    bench = Bench(dut, seed=seed)
    await bench.start()
    return bench


async def settle(bench, limit=200):
    """Runs the planned cycles and then until no copy is running, so that a window transfer can
    start in the next cycle."""
    for _ in range(limit):
        if not bench.plan and not bench.busy_prev and not bench.swap_prev:
            return
        await bench.step()
    raise AssertionError("busy never fell")


def program(bench, start, entries):
    """Window writes of (group, word, data), one transfer every three cycles from start."""
    for i, (group, word, data) in enumerate(entries):
        bench.window_write(start + 1 + 3 * i, group, word, data)
    return start + 1 + 3 * len(entries)


def ask_all(bench, cycle, slot, group):
    for port in PORTS:
        bench.request(cycle, port, slot, group)


def ask_tables(bench, cycle, groups):
    """Requests of every slot around the tables, spread over the ports."""
    slots = [table.slot for table in bench.model.tables]
    wanted = sorted({(s + d) & MASK16 for s in slots for d in (-1, 0, 1)})
    for i, slot in enumerate(wanted):
        for j, port in enumerate(PORTS):
            bench.request(cycle + i, port, slot, groups[(i + j) % len(groups)])
    return cycle + len(wanted)


@cocotb.test()
async def first_beat_and_streams(dut):
    """Boundaries from each stream, older and equal slots, both streams at once, the far edge."""
    bench = await make_bench(dut)
    n = bench.cycle
    # the first beat after rst_n, downlink alone and of any slot, carries a zero table
    bench.beat(n, dl=40000)
    ask_all(bench, n, 40000, 5)
    bench.beat(n + 3, ul=39999)
    ask_all(bench, n + 3, 39999, 3)
    bench.beat(n + 5, ul=40000, dl=40000)
    bench.beat(n + 7, ul=40001)
    ask_all(bench, n + 7, 40001, 3)
    # both newer: one boundary, to the newer slot
    bench.beat(n + 9, ul=40003, dl=40002)
    ask_all(bench, n + 9, 40002, 1)
    ask_all(bench, n + 10, 40003, 1)
    bench.beat(n + 12, ul=40005, dl=40006)
    bench.beat(n + 14, ul=40007, dl=40007)
    ask_all(bench, n + 14, 40007, 68)
    # 32,767 ahead is newer, 32,768 is not
    far = (40007 + 32767) & MASK16
    bench.beat(n + 16, dl=far)
    bench.beat(n + 18, ul=(far + 32768) & MASK16)
    ask_all(bench, n + 18, far, 2)
    bench.beat(n + 20, ul=(far - 1) & MASK16, dl=(far - 2) & MASK16)
    await bench.run(30)
    assert bench.model.boundaries == 6
    bench.finish(carry=6, both=3, rsp_hit=10)


@cocotb.test()
async def first_beat_of_each_stream(dut):
    """After rst_n either stream alone causes the first boundary, and the uplink one a swap."""
    bench = await make_bench(dut)
    n = program(bench, bench.cycle, [(7, 0, 0x0403), (7, 2, 0x2_0005)])
    bench.arm(n + 1)
    bench.beat(n + 3, ul=0)
    ask_all(bench, n + 3, 0, 7)
    bench.request(n + 4, "ul", 1, 7)
    await bench.run(n + 90 - bench.cycle)
    await bench.reset(2)
    n = bench.cycle
    bench.beat(n, ul=5, dl=4)
    ask_all(bench, n, 5, 7)
    ask_all(bench, n + 1, 4, 7)
    await bench.run(10)
    bench.finish(swap=1, carry=1, both=1, rsp_hit=4)


@cocotb.test()
async def slot_wrap(dut):
    """Slots count modulo 65,536: 65,535 then 0, with the previous table across the wrap."""
    bench = await make_bench(dut)
    n = program(bench, bench.cycle, [(3, 2, 0x3)])
    bench.arm(n + 1)
    bench.beat(n + 3, ul=65534)
    await settle(bench, 200)
    n = program(bench, bench.cycle, [(3, 2, 0x30)])
    bench.arm(n + 1)
    bench.beat(n + 3, dl=65535)
    await settle(bench, 200)
    n = bench.cycle
    bench.beat(n + 1, ul=0)
    ask_all(bench, n + 1, 0, 3)
    bench.beat(n + 3, dl=65535)
    bench.beat(n + 4, dl=1)
    ask_all(bench, n + 4, 0, 3)
    ask_all(bench, n + 5, 1, 3)
    ask_all(bench, n + 6, 65535, 3)
    ask_all(bench, n + 7, 65534, 3)
    await bench.run(12)
    bench.finish(swap=2, carry=2, prev_hit=6)


@cocotb.test()
async def detector_and_modulation_word(dut):
    """Word 3 written whole, in part and over another word, read back, and looked up by every
    reader: the uplink reader's current table carries the modulation orders, CE gets det too."""
    bench = await make_bench(dut)
    n = program(bench, bench.cycle, [(5, 3, 0xFFFFFFFF), (6, 0, 0x0203), (6, 3, 0x1234A501),
                                     (6, 2, 0x1 << 4), (5, 3, 0x00005A00), (68, 3, 0xC001)])
    for i, group in enumerate((5, 6, 68)):
        bench.window_read(n + 2 * i, group, 3)
    n += 6
    bench.arm(n + 1)
    bench.beat(n + 3, ul=100)
    await settle(bench)
    assert entry_word(bench.model.window(bench.cycle, 5), 3) == 0x5A00
    assert entry_word(bench.model.window(bench.cycle, 6), 3) == 0xA501
    n = bench.cycle
    for i, group in enumerate((5, 6, 68, 7)):
        ask_all(bench, n + i, 100, group)
        ask_all(bench, n + 4 + i, 101, group)
    bench.beat(n + 9, dl=101)
    for i, group in enumerate((5, 6, 68)):
        ask_all(bench, n + 10 + i, 101, group)
        ask_all(bench, n + 13 + i, 100, group)
    await bench.run(20)
    bench.finish(swap=1, carry=1, rd=3, rsp_hit=20, prev_hit=6, ul_mods=6)


@cocotb.test()
async def swap_and_carry_chains(dut):
    """Swaps and carries in chains, bank sharing, three newest tables found, the fourth dropped."""
    bench = await make_bench(dut)
    kinds = "SCCSSCSCCCSSS"
    slot = 200
    groups = [0, 1, 34, 68, 90]
    for step, kind in enumerate(kinds):
        await settle(bench)
        n = bench.cycle
        if kind == "S":
            writes = [(g, (step + g) % 3, (step << 24) | (g << 8) | step) for g in groups[:4]]
            n = program(bench, n, writes)
            bench.arm(n + 1)
            n += 2
        slot = (slot + 1 + step % 2) & MASK16
        if step % 2:
            bench.beat(n + 2, ul=slot)
        else:
            bench.beat(n + 2, dl=slot)
        end = ask_tables(bench, n + 2, groups)
        await bench.run(end - bench.cycle + 3)
        banks = read_banks(dut)
        if banks is not None and kind == "C" and len(bench.model.tables) > 1:
            assert banks[0] == banks[1], f"step {step}: a carry did not share the bank {banks}"
    await settle(bench)
    bench.finish(swap=kinds.count("S"), carry=kinds.count("C"), prev_hit=20)


def read_banks(dut):
    """Bank of each slot table, or None where the simulator hides the table descriptors."""
    try:
        value = int(dut.u_alloc.u_slots.tables.value)
    except (AttributeError, ValueError):
        return None
    width = 1 + 1 + 16 + 2
    return [(value >> (width * t)) & 3 for t in range(3)]


@cocotb.test()
async def four_readers_one_cycle(dut):
    """CE, uplink, downlink and window readers in one cycle, on one table and on different ones."""
    bench = await make_bench(dut)
    slot = 500
    for step, kind in enumerate("SSC"):
        await settle(bench)
        n = bench.cycle
        if kind == "S":
            n = program(bench, n, [(g, w, bench.rng.getrandbits(32)) for g in (2, 40)
                                   for w in range(3)])
            bench.arm(n + 1)
            n += 2
        bench.beat(n + 2, ul=slot + step)
        await bench.run(n + 3 - bench.cycle)
    await settle(bench)
    n = program(bench, bench.cycle, [(2, 1, 0x5555_AAAA)])
    await bench.run(n - bench.cycle)
    n = bench.cycle
    # one slot's table: cur and prev share a bank after the carry
    ask_all(bench, n, slot + 2, 2)
    bench.window_read(n, 2, 1)
    # different tables and banks
    bench.request(n + 3, "ce", slot + 1, 40)
    bench.request(n + 3, "ul", slot + 2, 40)
    bench.request(n + 3, "dl", slot, 40)
    bench.window_read(n + 3, 40, 0)
    bench.request(n + 6, "ce", slot + 2, 2)
    bench.request(n + 6, "ul", slot + 1, 2)
    bench.request(n + 6, "dl", slot + 1, 2)
    bench.window_read(n + 6, 2, 2)
    # a boundary in the same cycle as the lookups
    bench.beat(n + 9, dl=slot + 3)
    ask_all(bench, n + 9, slot + 3, 40)
    bench.request(n + 10, "ul", slot + 1, 40)
    bench.request(n + 10, "ce", slot, 40)
    await bench.run(16)
    bench.finish(swap=2, carry=2, rsp_hit=12, prev_hit=6, rd=16)


@cocotb.test()
async def window_at_the_boundary(dut):
    """Writes and arms around a swap land in the shadow after the copy, never in the new table."""
    bench = await make_bench(dut)
    slot = 900
    n = program(bench, bench.cycle, [(g, w, 0x0101 * (g + 1) + w) for g in (4, 5, 6) for w in (0, 1)])
    bench.arm(n + 1)
    bench.beat(n + 3, ul=slot)
    await settle(bench)
    # a write completing two, one and zero cycles before the boundary reaches the unit
    for lead in (2, 1, 0, 3):
        slot += 1
        n = bench.cycle + 2
        bench.arm(n)
        boundary = n + 4
        bench.window_write(boundary - lead, 5, 1, 0xA5A5_0000 | (lead << 8) | slot & 0xFF)
        bench.beat(boundary, dl=slot)
        ask_all(bench, boundary, slot, 5)
        ask_all(bench, boundary + 1, slot, 5)
        await bench.run(boundary + 2 - bench.cycle)
        await settle(bench)
        n = bench.cycle
        bench.window_read(n, 5, 1)
        bench.request(n, "ce", slot, 5)
        await bench.run(4)
    # an arm completing one cycle before a swap's boundary applies to the next one, in the copy
    slot += 1
    n = bench.cycle + 2
    bench.arm(n)
    bench.arm(n + 4 - 1)
    bench.beat(n + 4, ul=slot)
    bench.beat(n + 12, ul=slot + 1)
    ask_all(bench, n + 12, slot + 1, 6)
    ask_all(bench, n + 13, slot, 4)
    await bench.run(n + 16 - bench.cycle)
    await settle(bench)
    # a write completing in the boundary cycle of a carry lands at once
    n = bench.cycle + 2
    bench.window_write(n + 4, 6, 0, 0x0202)
    bench.beat(n + 4, ul=slot + 2)
    bench.window_read(n + 6, 6, 0)
    ask_all(bench, n + 7, slot + 2, 6)
    await bench.run(n + 10 - bench.cycle)
    n = program(bench, bench.cycle, [(6, 0, 0x0303)])
    bench.arm(n + 1)
    bench.beat(n + 3, ul=slot + 3)
    await bench.run(n + 4 - bench.cycle)
    await settle(bench)
    n = bench.cycle
    ask_all(bench, n, slot + 3, 6)
    bench.window_read(n, 6, 0)
    await bench.run(4)
    bench.finish(swap=7, carry=1, swap_in_copy=1, held=3, rd=16)


@cocotb.test()
async def reset_in_copy(dut):
    """rst_n in the middle of a copy clears every table and the shadow, seen in the next cycle."""
    bench = await make_bench(dut)
    n = program(bench, bench.cycle, [(g, w, 0xFFFF_FFFF) for g in (0, 30, 68) for w in range(3)])
    bench.arm(n + 1)
    bench.beat(n + 3, ul=77)
    await bench.run(n + 3 - bench.cycle)
    await settle(bench)
    n = program(bench, bench.cycle, [(30, 2, 0x1234_0567)])
    bench.arm(n + 1)
    bench.beat(n + 3, dl=78)
    await bench.run(n + 3 - bench.cycle + 20)
    assert bench.busy_prev, "the copy is not running"
    await bench.reset(1)
    n = bench.cycle
    bench.window_read(n, 30, 2)
    ask_all(bench, n, 78, 30)
    bench.request(n + 1, "ce", 77, 30)
    bench.window_read(n + 2, 0, 0)
    bench.beat(n + 3, ul=78)
    ask_all(bench, n + 3, 78, 30)
    bench.window_write(n + 5, 30, 0, 0x0505)
    bench.window_read(n + 7, 30, 2)
    bench.window_read(n + 9, 30, 0)
    bench.arm(n + 10)
    bench.beat(n + 12, ul=79)
    await bench.run(14)
    await settle(bench)
    n = bench.cycle
    ask_all(bench, n, 79, 30)
    ask_all(bench, n + 1, 78, 30)
    bench.window_read(n, 30, 0)
    await bench.run(5)
    bench.finish(swap=3, carry=1, rd=7)


class RandomTraffic:
    """Beats of two streams around a moving slot, lookups on every port, window transfers."""

    def __init__(self, rng, slot):
        self.rng = rng
        self.ul_slot = slot
        self.dl_slot = slot
        self.completion = None
        self.gap = 0

    def __call__(self, bench, n, plan):
        rng = self.rng
        if rng.random() < 0.005:
            # both streams enter newer slots in one cycle
            lead = self.dl_slot if newer(self.dl_slot, self.ul_slot) else self.ul_slot
            self.ul_slot = (lead + rng.choice((1, 2))) & 0xFFFF
            self.dl_slot = (lead + rng.choice((1, 2))) & 0xFFFF
            plan.setdefault("ul", self.ul_slot)
            plan.setdefault("dl", self.dl_slot)
        if rng.random() < 0.04:
            self.ul_slot = (self.ul_slot + rng.choice((1, 1, 1, 2, 3, -1))) & 0xFFFF
        if rng.random() < 0.04:
            self.dl_slot = (self.dl_slot + rng.choice((1, 1, 1, 2, -2))) & 0xFFFF
        if rng.random() < 0.3:
            plan.setdefault("ul", self.ul_slot)
        if rng.random() < 0.3:
            plan.setdefault("dl", self.dl_slot)
        slots = [t.slot for t in bench.model.tables] + [self.ul_slot, self.dl_slot]
        for port in ("ce", "ul", "dl"):
            if rng.random() < 0.5:
                slot = (rng.choice(slots) + rng.choice((0, 0, 0, 1, -1, -3))) & 0xFFFF
                group = rng.randrange(GROUPS) if rng.random() < 0.95 else rng.randrange(128)
                plan.setdefault("reqs", {}).setdefault(port, (slot, group))
        # window transfers as olm_regs makes them, stalled in a swap cycle and during the copy
        if self.completion == n:
            kind, args = self.pending
            if kind == "write":
                plan["write"] = args
            elif kind == "arm":
                plan["arm"] = True
            self.completion = None
            self.gap = rng.choice((1, 1, 2, 5, 10))
        elif self.completion is None:
            if self.gap:
                self.gap -= 1
            elif rng.random() < 0.5 and bench.transfer_allowed(plan):
                roll = rng.random()
                group = rng.randrange(GROUPS)
                word = rng.randrange(4)
                if roll < 0.15:
                    self.pending = ("arm", None)
                elif roll < 0.6:
                    self.pending = ("write", (group, word, rng.getrandbits(32)))
                    plan["read"] = (group, word)
                else:
                    self.pending = ("read", None)
                    plan["read"] = (group, word)
                self.completion = n + 1


@cocotb.test()
async def random_traffic(dut):
    """Random beats, lookups and window transfers, checked every cycle."""
    bench = await make_bench(dut, seed=7)
    traffic = RandomTraffic(bench.rng, 65500)
    for _ in range(6):
        await bench.run(3000, traffic)
        await bench.reset(bench.rng.randrange(1, 4))
    await bench.run(3000, traffic)
    bench.finish(swap=40, carry=40, both=10, swap_in_copy=1, rsp_hit=5000, prev_hit=1000,
                 rd=500, wr=300, held=3, rd_after_copy=3, ul_mods=200)
