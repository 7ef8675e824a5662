"""Unit tests of olm_wstore against the cycle model in wstore_model."""

import os

import cocotb

from wstore_bench import Bench, Commit
from wstore_types import NO_VER, UL_ROWS, ver

NUM_GROUP = int(os.environ.get("WS_GROUPS", "69"))
NUM_SLOT = int(os.environ.get("WS_SLOTS", "75"))


async def make_bench(dut, seed=1):
    bench = Bench(dut, NUM_GROUP, NUM_SLOT, seed=seed)
    await bench.start()
    return bench


def beat(slot, symbol, group, first=True):
    return {"slot": slot, "symbol": symbol, "group": group, "grp_first": int(first)}


def pub_cycles(bench, group):
    return [c for c, kind, p in bench.outputs if kind == "pub" and p["group"] == group]


@cocotb.test()
async def publish_and_prefetch(dut):
    """Commits of several groups publish at once and every prefetch returns the new rows."""
    bench = await make_bench(dut)
    groups = [0, 1, 7, NUM_GROUP - 1]
    bench.pf_queue.append((0, 3))
    for i, g in enumerate(groups):
        bench.commits.append(Commit(g, ver(100 + i, i & 1), rng=bench.rng))
    await bench.drain()
    for g in groups + [3]:
        bench.pf_queue.append((0, g))
    await bench.drain()
    bench.check()
    assert len([o for o in bench.outputs if o[1] == "pub"]) == len(groups)
    assert bench.model.cover["pf_unpublished"] >= 2


async def publish_base(bench, group, version):
    """Publish a first version of a group; an invalid previous version releases it at once."""
    bench.commits.append(Commit(group, version, rng=bench.rng))
    await bench.drain()


def held(bench):
    return bench.model.state == "hold"


async def run_until(bench, cond, limit=3000):
    for _ in range(limit):
        if cond():
            return
        await bench.tick()
    raise AssertionError("condition not reached")


@cocotb.test()
async def commit_meets_prefetch(dut):
    """A prefetch of the group being committed, from before the header to after the publication."""
    bench = await make_bench(dut, seed=2)
    group = 5
    await publish_base(bench, group, ver(1))
    for off in range(-4, 44):
        start = bench.cycle + 3
        bench.commits.append(Commit(group, ver(2 + off + 4, off & 1), start=start,
                                    rng=bench.rng))
        bench.pf_queue.append((start + off, group))
        await bench.drain()
    bench.check()
    cover = bench.model.cover
    for name in ("pf_during_rows", "pf_in_publication_cycle", "pf_in_pub_valid_cycle",
                 "old_slot_held", "row_waits_for_read"):
        assert cover[name] > 0, f"case {name} not reached"


@cocotb.test()
async def reads_beat_writes(dut):
    """Prefetches every UL_ROWS + 7 cycles while commits stream their rows through the same port."""
    bench = await make_bench(dut, seed=3)
    for g in range(4):
        bench.commits.append(Commit(10 + g, ver(20 + g), rng=bench.rng))
    start = bench.cycle + 2
    for i in range(12):
        bench.pf_queue.append((start + (UL_ROWS + 7) * i, 10 + (i % 4)))
    await bench.drain()
    bench.check()
    assert bench.model.cover["row_waits_for_read"] >= UL_ROWS
    assert len(pub_cycles(bench, 13)) == 1


@cocotb.test()
async def hold_first_beat(dut):
    """A held publication waits for the first beat of its group in the DMRS symbol."""
    bench = await make_bench(dut, seed=4)
    g, n, d = 3, 11, 2
    bench.watch(g, n, d)
    await publish_base(bench, g, ver(10))
    c = bench.cycle
    bench.rd_plan[c + 1] = beat(n, d - 1, 0)
    bench.commits.append(Commit(g, ver(n), prev_ver=ver(10), slot=n, symbol=d, rng=bench.rng))
    await run_until(bench, lambda: held(bench))
    c = bench.cycle
    # lower groups and beats without grp_first do not release it
    for i, grp in enumerate([0, 1, 2]):
        bench.rd_plan[c + 5 + i] = beat(n, d, grp)
    bench.rd_plan[c + 9] = beat(n, d, 3, first=False)
    bench.rd_plan[c + 10] = beat(n, d, 2, first=False)
    await bench.run(60)
    assert held(bench) and not pub_cycles(bench, g)[1:], "released before the first beat"
    c = bench.cycle
    bench.rd_plan[c + 2] = beat(n, d, 3)
    await bench.run(10)
    bench.check()
    pubs = pub_cycles(bench, g)
    assert len(pubs) == 2 and pubs[1] == c + 5
    assert bench.model.cover["release_first"] == 1


@cocotb.test()
async def hold_history(dut):
    """The reader's position before the commit counts: a passed group is released at once."""
    bench = await make_bench(dut, seed=5)
    g, n, d = 8, 40, 3
    await publish_base(bench, g, ver(39, 1))
    bench.rd_plan[bench.cycle + 1] = beat(n, d, 12)
    bench.commits.append(Commit(g, ver(n), prev_ver=ver(39, 1), slot=n, symbol=d, rng=bench.rng))
    await bench.drain()
    assert bench.model.cover["held"] == 0
    # a reader at an earlier group holds the next one
    bench.rd_plan[bench.cycle + 1] = beat(n + 1, d, 2)
    bench.commits.append(Commit(g, ver(n + 1), prev_ver=ver(n), slot=n + 1, symbol=d,
                                rng=bench.rng))
    await run_until(bench, lambda: held(bench))
    await bench.run(40)
    assert held(bench)
    bench.rd_plan[bench.cycle + 1] = beat(n + 1, d, g + 1)
    await bench.drain()
    bench.check()
    assert bench.model.cover["release_first"] == 2


@cocotb.test()
async def hold_moved_past(dut):
    """The reader moving past the DMRS symbol releases the hold, slots compared modulo 2^16."""
    bench = await make_bench(dut, seed=6)
    g, n, d = 4, 0xFFFF, 13
    bench.watch(g, n, d)
    await publish_base(bench, g, ver(0xFFFE))
    bench.rd_plan[bench.cycle + 1] = beat(n, 12, 0)
    bench.commits.append(Commit(g, ver(n), prev_ver=ver(0xFFFE), slot=n, symbol=d, rng=bench.rng))
    await run_until(bench, lambda: held(bench))
    c = bench.cycle
    bench.rd_plan[c + 1] = beat(0x8000, 0, 0, first=False)
    bench.rd_plan[c + 2] = beat(n, d, 0, first=False)
    bench.rd_plan[c + 3] = beat(0x7FFF, 5, 9)
    await bench.run(40)
    assert held(bench), "a slot half the serial range away counted as later"
    c = bench.cycle
    bench.rd_plan[c + 1] = beat(0, 0, 0, first=False)
    await bench.run(8)
    pubs = pub_cycles(bench, g)
    assert len(pubs) == 2 and pubs[1] == c + 4
    # same slot, later symbol
    bench.commits.append(Commit(g, ver(0, 1), prev_ver=ver(n), slot=0, symbol=4, rng=bench.rng))
    bench.rd_plan[bench.cycle + 1] = beat(0, 3, 1)
    await run_until(bench, lambda: held(bench))
    bench.rd_plan[bench.cycle + 1] = beat(0, 5, 0, first=False)
    await bench.drain()
    bench.check()
    assert bench.model.cover["release_past"] == 2
    assert bench.model.cover["release_first"] == 0


@cocotb.test()
async def hold_stale(dut):
    """A commit whose previous version is not the published one is not held."""
    bench = await make_bench(dut, seed=7)
    g = 20
    bench.rd_plan[1] = beat(5, 0, 0)
    await publish_base(bench, g, ver(5, 0))
    bench.commits.append(Commit(g, ver(6, 0), prev_ver=ver(5, 1), slot=6, symbol=2, rng=bench.rng))
    bench.commits.append(Commit(g, ver(6, 1), prev_ver=ver(4, 0), slot=6, symbol=9, rng=bench.rng))
    bench.commits.append(Commit(g, ver(7, 0), prev_ver=NO_VER, slot=7, symbol=2, rng=bench.rng))
    # a group never published since reset, with a valid previous version
    bench.commits.append(Commit(g + 1, ver(7, 0), prev_ver=ver(6, 1), slot=7, symbol=2,
                                rng=bench.rng))
    await bench.drain()
    bench.check()
    assert len(pub_cycles(bench, g)) == 4
    assert len(pub_cycles(bench, g + 1)) == 1
    assert bench.model.cover["held"] == 0
    assert bench.model.cover["release_stale"] == 5


@cocotb.test()
async def hold_timeout(dut):
    """A hold past hold_timeout cycles is discarded; zero holds until released."""
    bench = await make_bench(dut, seed=8)
    g = 30
    await publish_base(bench, g, ver(2))
    bench.rd_plan[bench.cycle + 1] = beat(3, 0, 0)
    for timeout in (40, 1, 2):
        bench.hold_timeout = timeout
        bench.commits.append(Commit(g, ver(3), prev_ver=ver(2), slot=3, symbol=1, rng=bench.rng))
        await bench.drain()
        bench.pf_queue.append((bench.cycle, g))
        await bench.drain()
    assert bench.model.cover["timeout"] == 3
    assert [o[2] for o in bench.outputs if o[1] == "timeout"] == [g, g, g]
    assert len(pub_cycles(bench, g)) == 1
    bench.hold_timeout = 0
    bench.commits.append(Commit(g, ver(3), prev_ver=ver(2), slot=3, symbol=1, rng=bench.rng))
    await run_until(bench, lambda: held(bench))
    await bench.run(1500)
    assert held(bench)
    bench.rd_plan[bench.cycle + 1] = beat(3, 2, 0, first=False)
    await bench.drain()
    bench.check()
    assert bench.model.cover["timeout"] == 3
    assert len(pub_cycles(bench, g)) == 2


@cocotb.test()
async def hold_timeout_in_turn(dut):
    """Two held commits in a row: each is timed from its own hold, so the second can publish."""
    bench = await make_bench(dut, seed=13)
    n, d, timeout = 6, 2, 60
    for g in (0, 1):
        await publish_base(bench, g, ver(5))
    bench.rd_plan[bench.cycle + 1] = beat(n, d - 1, 0)
    bench.hold_timeout = timeout
    first = Commit(0, ver(n), prev_ver=ver(5), slot=n, symbol=d, rng=bench.rng)
    second = Commit(1, ver(n), prev_ver=ver(5), slot=n, symbol=d, rng=bench.rng)
    bench.commits.extend([first, second])
    await run_until(bench, lambda: held(bench))
    first_hold = bench.model.hold_start
    await run_until(bench, lambda: bench.model.hdr["group"] == 1 and held(bench))
    second_hold = bench.model.hold_start
    await bench.run(timeout // 2)
    bench.rd_plan[bench.cycle + 1] = beat(n, d, 1)
    await bench.drain()
    bench.check()

    # the first is discarded in its hold cycle 60, the second header waits for that decision
    done = [c for c, kind, status in bench.outputs if kind == "done"]
    timeouts = [(c, g) for c, kind, g in bench.outputs if kind == "timeout"]
    assert timeouts == [(first_hold + timeout, 0)], timeouts
    assert second.hdr_cycle >= first_hold + timeout
    assert second_hold > first_hold + timeout
    pubs = pub_cycles(bench, 1)
    assert len(pubs) == 2 and second_hold + timeout // 2 < pubs[1] < second_hold + timeout
    assert len(done) == 4 and bench.model.cover["timeout"] == 1


@cocotb.test()
async def free_list_pressure(dut):
    """With every group published, an old slot held by a prefetch makes the next header wait."""
    bench = await make_bench(dut, seed=9)
    for g in range(NUM_GROUP):
        bench.commits.append(Commit(g, ver(1), rng=bench.rng))
    await bench.drain()
    # a prefetch in the last row cycle or in the publication cycle holds the old slot
    for rnd, off in enumerate((17, 18, 18)):
        start = bench.cycle + 2
        bench.commits.append(Commit(2, ver(2 + rnd), start=start, rng=bench.rng))
        bench.commits.append(Commit(4, ver(2 + rnd), start=start, rng=bench.rng))
        bench.pf_queue.append((start + off, 2))
        await bench.drain()
    bench.check()
    cover = bench.model.cover
    assert cover["old_slot_held"] >= 3
    assert cover["hdr_waits_for_slot"] > 0


@cocotb.test()
async def reset_mid_commit(dut):
    """Reset during rows, during a hold and during a prefetch; access in the first cycle after."""
    bench = await make_bench(dut, seed=11)
    g = 1
    await publish_base(bench, g, ver(1))
    bench.commits.append(Commit(g, ver(2), rng=bench.rng))
    await run_until(bench, lambda: bench.commit is not None and bench.commit.rows_sent == UL_ROWS // 2)
    await bench.reset(3)
    bench.pf_queue.append((0, g))
    bench.commits.append(Commit(7, ver(1), rng=bench.rng))
    await bench.drain()
    assert bench.model.pf_log[0][0] == 1 and bench.model.pf_log[0][2] is None
    assert [c for c, kind, *_ in bench.hs if kind == "hdr"][-1] == 1
    # reset while a publication is held
    bench.hold_timeout = 0
    bench.commits.append(Commit(7, ver(2), prev_ver=ver(1), slot=2, symbol=0, rng=bench.rng))
    await run_until(bench, lambda: held(bench))
    await bench.reset(2)
    bench.pf_queue.append((0, 7))
    await bench.drain()
    assert bench.model.pf_log[-1][2] is None
    # reset while prefetch rows are returned
    await publish_base(bench, 12, ver(9))
    bench.pf_queue.append((bench.cycle, 12))
    await bench.run(8)
    await bench.reset(1)
    bench.pf_queue.append((0, 12))
    await bench.drain()
    bench.check()
    assert bench.model.pf_log[-1][2] is None


class Reader:
    """Walks (slot, symbol, group) like the uplink stream, a few beats per group."""

    def __init__(self, rng, num_group, slot=100, beats=3):
        self.rng = rng
        self.num_group = num_group
        self.slot, self.symbol, self.group, self.beat = slot, 0, 0, 0
        self.beats = beats

    def next(self):
        tag = beat(self.slot, self.symbol, self.group, first=self.beat == 0)
        self.beat += 1
        if self.beat == self.beats:
            self.beat = 0
            self.group += 1
            if self.group == self.num_group or self.rng.random() < 0.02:
                self.group = 0
                self.symbol += 1
                if self.symbol == 14:
                    self.symbol = 0
                    self.slot = (self.slot + 1) & 0xFFFF
        return tag


@cocotb.test()
async def random_traffic(dut):
    """Random commits, prefetches and reader beats on a fixed seed, checked against the model."""
    bench = await make_bench(dut, seed=12)
    rng = bench.rng
    bench.hold_timeout = 120
    bench.row_gap = 0.2
    reader = Reader(rng, min(NUM_GROUP, 12))
    version = 0
    for _ in range(8000):
        c = bench.cycle
        if rng.random() < 0.6:
            bench.rd_plan[c + 1] = reader.next()
        if not bench.pf_queue and rng.random() < 0.03:
            bench.pf_queue.append((c + 1, rng.randrange(NUM_GROUP)))
        if not bench.commits and bench.commit is None and rng.random() < 0.05:
            g = rng.randrange(min(NUM_GROUP, 12))
            cur = bench.model.ver[g]
            prev = cur if (cur is not None and rng.random() < 0.7) else NO_VER
            version += 1
            sym = reader.symbol + rng.randrange(3)
            slot = reader.slot + sym // 14
            bench.commits.append(Commit(g, ver(version & 0xFFFF, version & 1), prev_ver=prev,
                                        slot=slot & 0xFFFF, symbol=sym % 14, rng=rng))
        await bench.tick()
        if bench.model.errors:
            break
    await bench.drain()
    bench.check()
    cover = bench.model.cover
    dut._log.info("cases reached: %s", dict(cover))
    assert sum(1 for o in bench.outputs if o[1] == "pub") > 20
    for name in ("release_first", "release_past", "release_stale", "held"):
        assert cover[name] > 0, f"case {name} not reached"
