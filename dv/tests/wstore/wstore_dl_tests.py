"""Unit tests of olm_wstore_dl against the switch rule and cycle model in wstore_dl_model."""

import os

import cocotb

from wstore_dl_bench import DlBench
from wstore_dl_model import HALF, SYM_TIME_MOD, sym_time
from wstore_types import ROWS

NUM_GROUP = int(os.environ.get("WS_GROUPS", "69"))
NUM_SLOT = int(os.environ.get("WS_SLOTS", "144"))
GAP = 30


async def make_bench(dut, seed=1, switch=4):
    bench = DlBench(dut, NUM_GROUP, NUM_SLOT, seed=seed)
    bench.switch = switch
    await bench.start()
    return bench


def at(t):
    """Slot and symbol of symbol time t."""
    t %= SYM_TIME_MOD
    return t // 14, t % 14


def answers(bench, group):
    return [(promoted, tag, hit) for _, g, promoted, tag, hit in bench.rsp_log() if g == group]


async def occ_now(bench, group, slot, symbol, fetch=True):
    c = bench.next_occ_cycle()
    bench.occ(c, group, slot, symbol, fetch)
    await bench.run(c - bench.cycle + GAP)


async def acc_now(bench, group, slot, symbol):
    bench.acc(bench.cycle + 1, group, slot, symbol)
    await bench.run(4)


async def make_current(bench, group, slot, symbol):
    """Count an SRS group, load its commit and promote it at its activation."""
    await acc_now(bench, group, slot, symbol)
    await bench.land(group, slot, symbol)
    await occ_now(bench, group, *at(sym_time(slot, symbol) + bench.switch), fetch=False)


@cocotb.test()
async def promote_at_activation(dut):
    """A pending version is used from its activation symbol on, and not in the symbol before."""
    bench = await make_bench(dut)
    g = 3
    await acc_now(bench, g, 10, 2)
    await occ_now(bench, g, 10, 3)
    await bench.land(g, 10, 2)
    for symbol in (4, 5, 6, 7):
        await occ_now(bench, g, 10, symbol)
    await bench.drain()
    bench.check()
    assert answers(bench, g) == [(False, None, False), (False, None, False),
                                 (False, None, False), (True, (10, 2), True),
                                 (False, (10, 2), True)]
    promotes = [c for c, kind, e in bench.outputs if kind == "evt" and e["promote"]]
    assert len(promotes) == 1
    assert bench.model.cover["fetch"] == 2


@cocotb.test()
async def cancel_before_activation(dut):
    """SRS B counted before the stream reaches A's activation cancels A, whatever the commits."""
    bench = await make_bench(dut, seed=2)
    g = 7
    await make_current(bench, g, 3, 0)
    # A in slot 4 symbol 12, B in symbol 13, DL_SWITCH 4: A would activate at slot 5 symbol 2
    await acc_now(bench, g, 4, 12)
    await bench.land(g, 4, 12)
    await acc_now(bench, g, 4, 13)
    await occ_now(bench, g, 5, 1)
    await bench.land(g, 4, 12)
    await bench.land(g, 4, 13)
    await occ_now(bench, g, 5, 2)
    await occ_now(bench, g, 5, 3)
    await bench.drain()
    bench.check()
    assert answers(bench, g)[-3:] == [(False, (3, 0), True), (False, (3, 0), True),
                                      (True, (4, 13), True)]
    routes = [route for _, grp, tag, route in bench.model.landed if grp == g]
    assert routes == ["pending", "pending", "discard", "pending"]
    cancels = [c for c, kind, e in bench.outputs if kind == "evt" and e["cancel"]]
    assert len(cancels) == 1


@cocotb.test()
async def cancel_after_activation(dut):
    """The stream reaching A's activation first promotes A, and B then becomes pending."""
    bench = await make_bench(dut, seed=3)
    g = 8
    await make_current(bench, g, 3, 0)
    await acc_now(bench, g, 4, 12)
    await bench.land(g, 4, 12)
    await occ_now(bench, g, 5, 2)
    await acc_now(bench, g, 4, 13)
    await occ_now(bench, g, 5, 2)
    await bench.land(g, 4, 13)
    await occ_now(bench, g, 5, 3)
    await bench.drain()
    bench.check()
    assert answers(bench, g)[-3:] == [(True, (4, 12), True), (False, (4, 12), True),
                                      (True, (4, 13), True)]
    assert bench.model.cover["cancel"] == 0


@cocotb.test()
async def acc_and_occ_same_cycle(dut):
    """An acc and an occ of one group in one cycle: the acc counts first."""
    bench = await make_bench(dut, seed=4)
    g, h = 11, 12
    # pending A would activate at this occurrence, B in the same cycle cancels it
    await make_current(bench, g, 20, 0)
    await acc_now(bench, g, 20, 5)
    await bench.land(g, 20, 5)
    c = bench.cycle + 1
    bench.acc(c, g, 20, 6)
    bench.occ(c, g, 20, 9)
    await bench.run(GAP)
    # a new SRS whose activation the occurrence has already reached is promoted at once
    await make_current(bench, h, 20, 0)
    c = bench.cycle + 1
    bench.acc(c, h, 20, 1)
    bench.occ(c, h, 20, 8)
    await bench.run(GAP)
    await bench.drain()
    bench.check()
    assert answers(bench, g)[-1] == (False, (20, 0), True)
    assert answers(bench, h)[-1] == (True, (20, 1), False)
    assert bench.model.cover["acc_and_occ_same_group"] == 2
    assert bench.model.cover["acc_and_promote_same_group"] == 1


@cocotb.test()
async def promote_meets_commit(dut):
    """An occurrence decided in the landing cycle of its pending version's commit."""
    bench = await make_bench(dut, seed=5)
    for i, off in enumerate(range(-3, 4)):
        g = 20 + i
        await make_current(bench, g, 30, 0)
        await acc_now(bench, g, 30, 3)
        await bench.drain()
        start = bench.cycle + 2
        bench.add_commit(g, 30, 3, start=start)
        # header at start, rows in start + 1 to start + ROWS, landing in start + ROWS + 1
        bench.occ(start + ROWS + off, g, 30, 7)
        await bench.drain()
        await occ_now(bench, g, 30, 8)
    bench.check()
    cover = bench.model.cover
    assert cover["promote_meets_commit"] == 1
    for i, off in enumerate(range(-3, 4)):
        got = answers(bench, 20 + i)[-2:]
        assert got[0][:2] == (True, (30, 3)) and got[0][2] == (off >= 1), (off, got)
        assert got[1] == (False, (30, 3), True)


@cocotb.test()
async def commit_routes(dut):
    """Commits of the current, the pending, a cancelled and an unknown version."""
    bench = await make_bench(dut, seed=6)
    g = 33
    # a commit before its SRS group is counted is discarded
    await bench.land(g, 40, 0)
    await acc_now(bench, g, 40, 0)
    await occ_now(bench, g, 40, 4)
    await bench.land(g, 40, 0)
    await occ_now(bench, g, 40, 5)
    # a second commit of the current version replaces its rows
    await bench.land(g, 40, 0)
    await occ_now(bench, g, 40, 6)
    await acc_now(bench, g, 40, 8)
    await acc_now(bench, g, 40, 9)
    await bench.land(g, 40, 8)
    await bench.land(g, 40, 9)
    await bench.land(g, 40, 9)
    await bench.land(g, 41, 0)
    await occ_now(bench, g, 40, 12)
    await occ_now(bench, g, 40, 13)
    await bench.drain()
    bench.check()
    routes = [route for _, grp, tag, route in bench.model.landed if grp == g]
    assert routes == ["discard", "current", "current", "discard", "pending", "pending",
                      "discard"]
    assert answers(bench, g) == [(True, (40, 0), False), (False, (40, 0), True),
                                 (False, (40, 0), True), (False, (40, 0), True),
                                 (True, (40, 9), True)]


@cocotb.test()
async def symbol_time_wrap(dut):
    """Activation across the slot number wrap, and the half-range rule."""
    bench = await make_bench(dut, seed=7)
    g = 2
    await acc_now(bench, g, 0xFFFF, 12)
    await bench.land(g, 0xFFFF, 12)
    await occ_now(bench, g, 0, 1)
    await occ_now(bench, g, 0, 2)
    # an activation half the range away is not at or before the occurrence
    h = 4
    await acc_now(bench, h, 100, 3)
    await bench.land(h, 100, 3)
    act = sym_time(100, 3) + bench.switch
    await occ_now(bench, h, *at(act + HALF))
    await occ_now(bench, h, *at(act - 1))
    await occ_now(bench, h, *at(act + HALF - 1))
    await bench.drain()
    bench.check()
    assert answers(bench, g) == [(False, None, False), (True, (0xFFFF, 12), True)]
    assert answers(bench, h) == [(False, None, False), (False, None, False),
                                 (True, (100, 3), True)]


@cocotb.test()
async def symbol_time_zero(dut):
    """Slot 0 symbol 0 as an occurrence before a wrapped activation, and as an SRS symbol."""
    bench = await make_bench(dut, seed=11)
    g = 7
    await acc_now(bench, g, 0xFFFF, 12)
    await bench.land(g, 0xFFFF, 12)
    await occ_now(bench, g, 0, 0)
    await occ_now(bench, g, 0, 2)
    h = 8
    await acc_now(bench, h, 0, 0)
    await bench.land(h, 0, 0)
    await occ_now(bench, h, 0, 3)
    await occ_now(bench, h, 0, 4)
    await bench.drain()
    bench.check()
    assert answers(bench, g) == [(False, None, False), (True, (0xFFFF, 12), True)]
    assert answers(bench, h) == [(False, None, False), (True, (0, 0), True)]


@cocotb.test()
async def long_gap(dut):
    """A version whose activation passed in a gap of many slots is promoted at the next occurrence."""
    bench = await make_bench(dut, seed=8, switch=14)
    g, h = 5, 6
    await make_current(bench, g, 1000, 0)
    await acc_now(bench, g, 1000, 13)
    await bench.land(g, 1000, 13)
    await occ_now(bench, g, 2000, 0)
    await make_current(bench, h, 1000, 0)
    await acc_now(bench, h, 1000, 13)
    await bench.land(h, 1000, 13)
    # 32,768 slots after the activation is half the range, so the stream looks earlier
    await occ_now(bench, h, *at(sym_time(1000, 13) + 14 + 14 * 32768))
    await occ_now(bench, h, *at(sym_time(1000, 13) + 14 + 14 * 32767))
    await bench.drain()
    bench.check()
    assert answers(bench, g)[-1] == (True, (1000, 13), True)
    assert answers(bench, h)[-2:] == [(False, (1000, 0), True), (True, (1000, 13), True)]


@cocotb.test()
async def fetch_holds_replaced(dut):
    """A slot being fetched is replaced by a promotion or a commit, and new commits take slots."""
    bench = await make_bench(dut, seed=9)
    groups = min(NUM_GROUP, 4)
    for g in range(groups):
        await make_current(bench, g, 50, 0)
        await acc_now(bench, g, 50, 1)
        await bench.land(g, 50, 1)
    # promotion by an occurrence without fetch while group 0 is fetched
    c = bench.cycle + 1
    bench.occ(c, 0, 50, 4)
    bench.occ(c + 3, 0, 50, 5, fetch=False)
    for i in range(3):
        bench.add_commit(3, 60, i, start=c)
    await bench.drain()
    # a commit of the current version while group 1 is fetched
    await occ_now(bench, 1, 50, 5, fetch=False)
    # decided in the landing cycle, so the fetch gets the old slot and the commit replaces it
    c = bench.cycle + ROWS
    bench.add_commit(1, 50, 1)
    bench.occ(c, 1, 50, 6)
    bench.add_commit(2, 61, 0)
    bench.add_commit(2, 61, 1)
    await bench.drain()
    await occ_now(bench, 0, 50, 6)
    await occ_now(bench, 1, 50, 7)
    bench.check()
    assert bench.model.cover["fetched_slot_replaced"] >= 2, dict(bench.model.cover)


@cocotb.test()
async def peak_slots(dut):
    """Every group holds a loaded current and a loaded pending version, and commits go on."""
    bench = await make_bench(dut, seed=10)
    for g in range(NUM_GROUP):
        bench.acc(bench.cycle + 1 + g, g, 70, 0)
    await bench.run(NUM_GROUP + 2)
    for g in range(NUM_GROUP):
        bench.add_commit(g, 70, 0)
    await bench.drain()
    for g in range(NUM_GROUP):
        bench.occ(bench.cycle + 1 + GAP * g, g, 70, 4, fetch=False)
        bench.acc(bench.cycle + 2 + GAP * g, g, 70, 5)
    await bench.drain()
    for g in range(NUM_GROUP):
        bench.add_commit(g, 70, 5)
    await bench.drain()
    # replacements, discards and fetches at the peak
    start = bench.cycle + 1
    for i in range(3 * NUM_GROUP):
        g = bench.rng.randrange(NUM_GROUP)
        tag = bench.rng.choice([(70, 0), (70, 5), (71, 0)])
        bench.add_commit(g, *tag)
    for i in range(40):
        bench.occ(start + GAP * i, bench.rng.randrange(NUM_GROUP), 70, 6)
    await bench.drain()
    bench.check()
    cover = bench.model.cover
    assert cover["commit_pending"] >= 2 * NUM_GROUP - 1
    assert cover["commit_current"] > 0 and cover["commit_discard"] > 0
    assert cover["fetch"] == 40


@cocotb.test()
async def reset_mid_commit(dut):
    """Reset in mid-commit and in mid-fetch, with an acc, an occ and a header in cycle 0 after."""
    bench = await make_bench(dut, seed=11)
    g = 9
    await make_current(bench, g, 80, 0)
    bench.add_commit(g, 80, 0)
    while bench.commit is None or bench.commit.rows_sent < ROWS // 2:
        await bench.tick()
    await bench.reset(3)
    bench.acc(0, g, 81, 0)
    bench.occ(0, g, 81, 3)
    bench.add_commit(g, 81, 0)
    await bench.drain()
    assert [c for c, kind, *_ in bench.hs if kind == "hdr"][-1] == 1
    await occ_now(bench, g, 81, 4)
    # reset while rows are fetched
    bench.occ(bench.cycle + 1, g, 81, 5)
    await bench.run(8)
    await bench.reset(1)
    bench.occ(0, g, 81, 6)
    await bench.drain()
    bench.check()
    assert answers(bench, g)[-1] == (False, None, False)
    assert [a[:2] for a in answers(bench, g)[-4:-1]] == [(False, None), (True, (81, 0)),
                                                         (False, (81, 0))]


def srs_symbols(rng, t, count):
    return sorted({(t + rng.randrange(-20, 4)) % SYM_TIME_MOD for _ in range(count)})


@cocotb.test()
async def random_traffic(dut):
    """A downlink stream, SRS groups and their commits in random order on a fixed seed."""
    bench = await make_bench(dut, seed=12, switch=3)
    rng = bench.rng
    bench.row_gap = 0.1
    groups = min(NUM_GROUP, 8)
    t = sym_time(200, 0)
    counted = []
    last_fetch = -100
    for _ in range(25000):
        c = bench.cycle
        ev = bench.events.get(c + 1, {})
        if rng.random() < 0.08:
            t = (t + (1 if rng.random() < 0.9 else rng.randrange(2, 60))) % SYM_TIME_MOD
        if "occ" not in ev and rng.random() < 0.15:
            fetch = c + 1 - last_fetch >= 24 and rng.random() < 0.8
            if fetch:
                last_fetch = c + 1
            bench.occ(c + 1, rng.randrange(groups), *at(t), fetch=fetch)
        if "acc" not in ev and rng.random() < 0.02:
            g = rng.randrange(groups)
            tag = at((t - rng.randrange(0, 6)) % SYM_TIME_MOD)
            bench.acc(c + 1, g, *tag)
            counted.append((g, tag))
        if not bench.commits and bench.commit is None and counted and rng.random() < 0.08:
            g, tag = counted.pop(rng.randrange(len(counted))) if rng.random() < 0.8 else \
                (rng.randrange(groups), at(t))
            bench.add_commit(g, *tag)
        await bench.tick()
        if bench.model.errors:
            break
    await bench.drain()
    bench.check()
    cover = bench.model.cover
    dut._log.info("cases reached: %s", dict(cover))
    for name in ("promote", "cancel", "fetch", "fetch_missing", "commit_pending",
                 "commit_current", "commit_discard", "row_waits_for_read"):
        assert cover[name] > 0, f"case {name} not reached"
