import cocotb

from olm_model.structs import SC_PER_GROUP
from olm_model.top import CE_CAUSES, SOFT_RST_CYCLES

from top_cocotb import ce_drop_counts, record, registers, require, soft_reset_at

import tdd_traffic as tt
from tdd_traffic import fit, layer_plan
from top_tdd_cocotb import (DL_LATENCY, begin, close, dl_seen, first_version, switch_counters,
                            tdd_plan)


async def read_check(env, name, wanted, errors):
    value = await env.regs.read(name)
    if value != wanted:
        errors.append(f"{name} reads {value:#x}, expected {wanted:#x}")
    return value


def newest_active(history, slot, symbol):
    """The newest of (SRS slot, SRS symbol, DL_SWITCH) whose activation is at or before the
    symbol, for versions counted in the order of their SRS symbols and never cancelled."""
    t = tt.sym_time(slot, symbol)
    active = [(srs_slot, srs_symbol) for srs_slot, srs_symbol, switch in history
              if tt.at_or_after(t, tt.sym_time(*tt.activation(srs_slot, srs_symbol, switch)))]
    return active[-1] if active else "missing"


# no SRS ever

@cocotb.test(timeout_time=200, timeout_unit="ms")
async def probe_dl_no_srs(dut):
    """Downlink alone through slots 3000 and 3001 with no SRS ever. Every occurrence with layers
    is missing and raises one event, one with no layers is zero, and nothing is promoted."""
    env, plan = await tdd_plan(dut, "probe_dl_no_srs", 100_000, 12, 9501)
    plan.plan(3000, 0, fit([2, 0, 1]))
    plan.plan(3001, 0, fit([0, 1, 2]))
    expect = await begin(plan, 3000)
    missing = 0
    for slot, symbols in ((3000, range(3)), (3001, range(2))):
        for symbol in symbols:
            plan.dl(slot, symbol)
            for group in range(plan.groups):
                layers = plan.entries[slot][group]["dl_layers"]
                expect.downlink(slot, symbol, group, "missing" if layers else "zero")
                missing += bool(layers)
    await plan.run()
    model, report, errors = await close(env, plan, expect)
    await read_check(env, "DL_MISSING_CNT", missing, errors)
    status = await env.regs.read("STATUS")
    if status & (1 << 15 | 1 << 11) != 1 << 15:
        errors.append(f"STATUS {status:#x}: DL_MISSING (bit 15) must be set and CARRY (11) clear")
    await switch_counters(env, model, 0, 0, errors)
    await read_check(env, "SWAP_CNT", 2, errors)
    await registers(env, model, report, ["DL_MISSING_CNT", "STATUS", "SWAP_CNT"], errors)
    require(errors)


# SRS in the last uplink symbol before a downlink slot

async def uplink_srs_frames(dut, name, frames, seed, first):
    """One uplink and one downlink slot per frame, frames being (DL_SWITCH, SRS symbol). The
    uplink slot carries data in symbols 12 and 13 and the SRS of every group, whose CE follows
    the data. The downlink slot after it sends all 14 symbols, well after the new version is
    loaded, so that only the switch rule decides where it is used. DL_SWITCH is written before
    each frame's SRS, while no version is pending. Slot numbers are taken modulo 65,536."""
    env, plan = await tdd_plan(dut, name, 200_000, 8, seed, switch=frames[0][0])
    groups = plan.groups
    layers = layer_plan(groups, seed)
    slots = [((first + 2 * index) & 0xFFFF, (first + 2 * index + 1) & 0xFFFF)
             for index in range(len(frames))]
    for (uplink, downlink), (_, srs_symbol) in zip(slots, frames):
        plan.plan(uplink, 0, layers, srs=[srs_symbol])
        plan.plan(downlink, 0, layers)
    history = {group: [] for group in range(groups)}
    expect = await begin(plan, first)
    errors = []
    for index, ((uplink, downlink), (switch, srs_symbol)) in enumerate(zip(slots, frames)):
        if index:
            # every version of the frame before has been promoted at its activation
            tick = plan.t
            env.schedule(tick, lambda value=switch: env.regs.master.write_nowait(tt.DL_SWITCH,
                                                                              value))
            plan.t = tick + 20
        plan.ul(uplink, 12)
        plan.ul(uplink, 13)
        plan.ce(1, uplink, srs_symbol)
        for group in range(groups):
            history[group].append((uplink, srs_symbol, switch))
        plan.ready()
        for symbol in range(14):
            plan.dl(downlink, symbol)
            for group in range(groups):
                expect.downlink(downlink, symbol, group,
                                newest_active(history[group], downlink, symbol))
        plan.wait(100)
    await plan.run()
    model, report, errors2 = await close(env, plan, expect)
    errors += errors2
    await read_check(env, "DL_SWITCH", frames[-1][0], errors)
    # the switch symbol of the downlink slot, or its symbol 0 when the activation falls in the
    # uplink slot
    seen = dl_seen(env)
    for (uplink, downlink), (switch, srs_symbol) in zip(slots, frames):
        at_slot, at = tt.activation(uplink, srs_symbol, switch)
        at = at if at_slot == downlink else 0
        version = (uplink, srs_symbol)
        for group in range(groups):
            got = seen.get((downlink, at, group))
            if got != {version}:
                errors.append(f"slot {downlink} symbol {at} group {group}: "
                              f"{sorted(map(str, got or ()))}, DL_SWITCH {switch} gives "
                              f"{version}")
            if at:
                got = seen.get((downlink, at - 1, group))
                if got is None or version in got:
                    errors.append(f"slot {downlink} symbol {at - 1} group {group}: "
                                  f"{sorted(map(str, got or ()))} before the activation")
    await switch_counters(env, model, groups * len(frames), 0, errors)
    await ce_drop_counts(env, errors, {}, {})
    await registers(env, model, report, ["DL_MISSING_CNT", "SWAP_CNT", "CARRY_CNT"], errors)
    require(errors)


@cocotb.test(timeout_time=300, timeout_unit="ms")
async def probe_last_uplink_srs_switch_1(dut):
    await uplink_srs_frames(dut, "probe_last_uplink_srs_switch_1", [(4, 13), (1, 13)],
                            seed=9601, first=3120)


@cocotb.test(timeout_time=300, timeout_unit="ms")
async def probe_last_uplink_srs_switch_14(dut):
    # the second frame's SRS in slot 65,535 activates at slot 0 symbol 13, across the wrap
    await uplink_srs_frames(dut, "probe_last_uplink_srs_switch_14", [(4, 13), (14, 13)],
                            seed=9602, first=65533)


@cocotb.test(timeout_time=400, timeout_unit="ms")
async def probe_switch_per_frame(dut):
    # activations at symbols 0, 0, 4 and 0 of the downlink slots, the last after the gap
    await uplink_srs_frames(dut, "probe_switch_per_frame", [(14, 0), (1, 13), (13, 5), (3, 2)],
                            seed=9603, first=3160)


# design review D1: SRS of one group in consecutive uplink slots

CANCEL_OFFSETS = list(range(2, 2 + 16 * 20, 20))


@cocotb.test(timeout_time=900, timeout_unit="ms")
async def probe_consecutive_uplink_srs(dut):
    """Per round, uplink slot U carries SRS A of both groups and slot U + 1 SRS B of group 0,
    both in symbol 13, with DL_SWITCH 4, and the downlink stream is silent until slot U + 2.
    B is counted before the stream reaches A's activation (slot U + 1 symbol 3), so A of group 0
    is cancelled and never used, and B is promoted at symbol 3. Group 1 promotes A there, after
    the gap. The first beat of symbol 3 is swept from 2 to 302 cycles after B's last CE beat,
    one offset per round, over the commits of the cancelled A, of A of group 1 and of B. A last
    round sends symbol 2 after B is counted, which must keep the version before B, and one
    more has A committed before B is counted."""
    seed = 9701
    env, plan = await tdd_plan(dut, "probe_consecutive_uplink_srs", 200_000, 8, seed)
    groups = plan.groups
    layers = layer_plan(groups, seed)
    first = 3300
    rounds = CANCEL_OFFSETS + [None, "loaded"]
    for index in range(len(rounds)):
        base = first + 3 * index
        plan.plan(base, 0, layers, srs=[13])
        b_only = plan.plan(base + 1, 0, layers, srs=[[13]] + [[]] * (groups - 1))
        # the downlink slot carries the table of U + 1, so that it needs no programming
        plan.plan(base + 2, 0, layers, arm=False)
        plan.entries[base + 2] = [dict(entry) for entry in b_only]
    expect = await begin(plan, first)
    before = "missing"
    for index, offset in enumerate(rounds):
        base = first + 3 * index
        # A's CE ends just before slot U + 1 opens and B's CE starts right after, so that the
        # commits of both come after B is counted; the downlink stream then overlaps the
        # antenna symbol of U + 1
        plan.ul(base, 13)
        plan.ce(1, base, 13, period=8, at=plan.t - 24)
        if offset == "loaded":
            plan.wait(600)
        opens = plan.t
        plan.ul(base + 1, 13)
        b_last = plan.ce(1, base + 1, 13, groups=[0], at=opens + 2)[-1].at
        symbols = (3, 4, 5)
        if not isinstance(offset, int):
            plan.t = b_last + 20
            plan.dl(base + 2, 2)
            symbols = (2, 3, 4, 5)
        else:
            plan.t = b_last + offset
        plan.dl(base + 2, 3)
        plan.ready()
        for symbol in (4, 5):
            plan.dl(base + 2, symbol)
        for symbol in symbols:
            expect.downlink(base + 2, symbol, 0, before if symbol == 2 else (base + 1, 13))
            for group in range(1, groups):
                expect.downlink(base + 2, symbol, group, (base, 13))
        before = (base + 1, 13)
    await plan.run()
    model, report, errors = await close(env, plan, expect)
    count = len(rounds)
    await switch_counters(env, model, groups * count, count, errors)
    await ce_drop_counts(env, errors, {}, {})
    await registers(env, model, report, ["DL_MISSING_CNT", "RETIRE_DL_CNT", "SWAP_CNT"], errors)
    latency = await env.regs.read("WLAT_DL_MAX")
    record("probe_consecutive_uplink_srs_wlat_dl_max", latency)
    require(errors)


# design review D4: the downlink stream two and three slots behind the uplink stream

@cocotb.test(timeout_time=300, timeout_unit="ms")
async def probe_dl_lag(dut):
    """The uplink stream opens slots 3201 and 3202 while the downlink stream is in slot 3200,
    whose table it still finds, so P (symbol 2) is promoted at symbol 6 and an SRS CE group M
    of symbol 4 is counted. When the uplink stream opens 3203, the table of 3200 is gone: a
    downlink symbol of 3200 then has L = 0 (zeros, no missing event), yet it promotes M, and a
    CE group of 3200 is dropped as LATE. N of slot 3201 symbol 1, counted next, must find M
    current and not cancel it, so symbols 0 to 4 of 3201 use M. Each slot's layer counts
    differ, some zero, so a lookup in the wrong table shows."""
    env, plan = await tdd_plan(dut, "probe_dl_lag", 200_000, 8, 9801)
    tables = {3200: ([2, 1], [2, 4]), 3201: ([2, 0], [1]), 3202: ([0, 1], []),
              3203: ([2, 1], [])}
    for slot, (layers, srs) in tables.items():
        plan.plan(slot, 0, fit(layers), srs=srs)
    expect = await begin(plan, 3200)
    groups = plan.groups
    errors = []

    for symbol in range(3):
        plan.dl(3200, symbol)
    plan.ce(1, 3200, 2)
    plan.ready()
    plan.dl(3200, 3)
    for symbol in range(4):
        for group in range(groups):
            expect.downlink(3200, symbol, group, "missing")

    # the uplink stream runs two slots ahead
    plan.ul(3201, 0)
    plan.ul(3202, 0)
    for symbol in (6, 7):
        plan.dl(3200, symbol)
        for group in range(groups):
            expect.downlink(3200, symbol, group, (3200, 2))
    plan.ce(1, 3200, 4)
    plan.ready()

    # three slots ahead: the table of 3200 is dropped
    plan.ul(3203, 0)
    plan.dl(3200, 8)
    for group in range(groups):
        expect.downlink(3200, 8, group, "zero")
    # the dropped group must not stand for the counted one in the 2,000-cycle allowance
    counted_last = plan.ce_last[(1, 3200, 4, 0)]
    late = plan.ce(1, 3200, 4, groups=[0])
    plan.ce_last[(1, 3200, 4, 0)] = counted_last
    plan.ce(1, 3201, 1, groups=[0])
    plan.ready()
    for symbol in (0, 4, 5):
        plan.dl(3201, symbol)
        expect.downlink(3201, symbol, 0, (3201, 1) if symbol >= 5 else (3200, 4))
        expect.downlink(3201, symbol, 1, "zero")
    plan.dl(3203, 0)
    expect.downlink(3203, 0, 0, (3201, 1))
    expect.downlink(3203, 0, 1, (3200, 4))
    await plan.run()
    model, report, errors2 = await close(env, plan, expect)
    errors += errors2
    if not late:
        errors.append("test setup: no CE group of slot 3200 after the third boundary")
    await ce_drop_counts(env, errors, {}, {"LATE": 1})
    await read_check(env, "CE_DROP_INFO", CE_CAUSES["LATE"] | 1 << 15, errors)
    # P and M of both groups and N of group 0
    await switch_counters(env, model, 2 * groups + 1, 0, errors)
    await read_check(env, "SWAP_CNT", 4, errors)
    # symbols 0 to 3 of 3200, both groups
    await read_check(env, "DL_MISSING_CNT", 4 * groups, errors)
    await registers(env, model, report, ["DL_MISSING_CNT", "SWAP_CNT", "CARRY_CNT",
                                         "CE_DROP_INFO"], errors)
    require(errors)


# soft reset with a loaded pending version

@cocotb.test(timeout_time=300, timeout_unit="ms")
async def probe_soft_reset_loaded_pending(dut):
    """O (symbol 1) is current and N (symbol 5) pending and committed when the soft reset comes.
    The first beat after it, in its first cycle, is subcarrier 10 in the middle of symbol 7 and
    the symbol runs on from there. Every group with layers is then missing, also at N's
    activation (symbol 9), and the group with no layers stays zero, because the tables are kept
    and no boundary occurs. N2 (symbol 9), counted after the reset, is used from symbol 13."""
    env, plan = await tdd_plan(dut, "probe_soft_reset_loaded_pending", 200_000, 12, 9901)
    groups = plan.groups
    slot = 3400
    layers = fit([2, 0, 1])
    plan.plan(slot, 0, layers, srs=[1, 5, 9])
    expect = await begin(plan, slot)

    def want(group, version):
        return "zero" if not layers[group] else version

    first_version(plan, expect, slot)
    plan.ce(1, slot, 5)
    plan.ready()
    plan.dl(slot, 6)
    for group in range(groups):
        expect.downlink(slot, 6, group, want(group, (slot, 1)))
    reset_tick = plan.t + DL_LATENCY + 20
    errors = []
    await env.until(reset_tick - 10)
    promoted = await env.regs.read_addr(tt.DL_PROMOTE_CNT)
    with_layers = sum(1 for count in layers if count)
    if promoted != with_layers:
        errors.append(f"DL_PROMOTE_CNT {promoted} before the reset, expected {with_layers}")
    done = await soft_reset_at(env, reset_tick)
    first = done + SOFT_RST_CYCLES + 1

    # symbol 7 from subcarrier 10, its first beat in the first cycle after the reset
    plan.t = first
    plan.dl(slot, 7, subcarriers=list(range(10, plan.subcarriers)))
    plan.ce(1, slot, 9, at=plan.t + 200)
    plan.dl(slot, 9)
    plan.ready()
    plan.dl(slot, 12)
    plan.dl(slot, 13)
    for group in range(groups):
        for symbol in (7, 9, 12):
            expect.downlink(slot, symbol, group, want(group, "missing"))
        expect.downlink(slot, 13, group, want(group, (slot, 9)))
    model, report, errors2 = await close(env, plan, expect)
    errors += errors2
    seen = dl_seen(env)
    if seen.get((slot, 7, 0)) != {"missing"}:
        errors.append(f"the beat in the first cycle after the soft reset gives "
                      f"{sorted(map(str, seen.get((slot, 7, 0), ())))}, expected missing")
    await read_check(env, "SWAP_CNT", 1, errors)
    await read_check(env, "CARRY_CNT", 0, errors)
    await switch_counters(env, model, 2 * with_layers, 0, errors)
    await registers(env, model, report, ["DL_MISSING_CNT", "DL_FRAMING_CNT", "DL_DROP_CNT"],
                    errors)
    require(errors)


# design review D6: the first beats after rst_n

@cocotb.test(timeout_time=200, timeout_unit="ms")
async def probe_first_beat_older_slot(dut):
    """After rst_n a CE group of slot 40,000 comes first and is dropped as LATE without a
    boundary. The first layer beat, of slot 40,000 (not newer than the zero slot number of the
    cleared tables), then causes the boundary. The SRS of symbol 2, sent again, is counted and
    used from symbol 6, and slot 40,001 causes the next boundary."""
    env, plan = await tdd_plan(dut, "probe_first_beat_older_slot", 150_000, 8, 9951)
    slot = 40000
    layers = layer_plan(plan.groups, 9951)
    plan.plan(slot, 0, layers, srs=[2])
    plan.plan(slot + 1, 0, [layers[0], 0])
    expect = await begin(plan, slot)
    errors = []
    early = plan.ce(1, slot, 2, groups=[0], at=plan.t)
    plan.t = early[-1].at + 40
    for symbol in range(3):
        plan.dl(slot, symbol)
    plan.ce(1, slot, 2)
    plan.ready()
    plan.dl(slot, 6)
    plan.dl(slot + 1, 0)
    for group in range(plan.groups):
        for symbol in range(3):
            expect.downlink(slot, symbol, group, "missing")
        expect.downlink(slot, 6, group, (slot, 2))
    expect.downlink(slot + 1, 0, 0, (slot, 2))
    expect.downlink(slot + 1, 0, 1, "zero")
    await plan.run()
    model, report, errors2 = await close(env, plan, expect)
    errors += errors2
    await ce_drop_counts(env, errors, {}, {"LATE": 1})
    await read_check(env, "SWAP_CNT", 2, errors)
    await read_check(env, "CARRY_CNT", 0, errors)
    await switch_counters(env, model, plan.groups, 0, errors)
    await registers(env, model, report, ["DL_MISSING_CNT", "SWAP_CNT", "CE_DROP_INFO"], errors)
    require(errors)


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def probe_first_beats_apart(dut):
    """After rst_n the first beats of both streams come in one cycle, an antenna beat of slot
    50,000 and a layer beat of slot 17,232, 32,768 apart so that neither is newer. One boundary
    occurs, to the antenna beat's slot, and the layer symbol of 17,232 finds no table (L = 0,
    zeros without a missing event). A layer symbol of 50,000 then finds the table."""
    env, plan = await tdd_plan(dut, "probe_first_beats_apart", 150_000, 8, 9961)
    ul_slot, dl_slot = 50000, 50000 - 32768
    layers = fit([1, 2])
    plan.plan(ul_slot, layers, layers)
    expect = await begin(plan, ul_slot)
    at = plan.t
    plan.ul(ul_slot, 0, at=at)
    plan.dl(dl_slot, 0, at=at)
    plan.t = at + 400
    plan.dl(ul_slot, 1)
    plan.ul(ul_slot, 1)
    for group in range(plan.groups):
        expect.downlink(dl_slot, 0, group, "zero")
        expect.downlink(ul_slot, 1, group, "missing")
    errors = []
    model, report, errors2 = await close(env, plan, expect)
    errors += errors2
    await read_check(env, "SWAP_CNT", 1, errors)
    await read_check(env, "CARRY_CNT", 0, errors)
    await read_check(env, "DL_MISSING_CNT", plan.groups, errors)
    # the uplink symbols have layers and no DMRS, so every occurrence is missing
    await read_check(env, "MISSING_CNT", 2 * plan.groups, errors)
    boundaries = [slot for _, slot, _, _ in model.boundaries]
    if boundaries != [ul_slot]:
        errors.append(f"model: boundaries to {boundaries}, expected [{ul_slot}]")
    await registers(env, model, report, ["DL_MISSING_CNT", "MISSING_CNT", "SWAP_CNT"], errors)
    require(errors)


# SRS groups counted against the order of their symbols

@cocotb.test(timeout_time=200, timeout_unit="ms")
async def probe_srs_out_of_order(dut):
    """O (symbol 1) is current from symbol 5. The CE of SRS B (symbol 9) is counted before that
    of A (symbol 8), both before the stream reaches symbol 12. Port order decides: A replaces and
    cancels the pending B although B has the newer tag, so A is used from its activation at
    symbol 12 and B never."""
    env, plan = await tdd_plan(dut, "probe_srs_out_of_order", 150_000, 8, 9971)
    slot = 3500
    layers = layer_plan(plan.groups, 9971)
    plan.plan(slot, 0, layers, srs=[1, 8, 9])
    plan.plan(slot + 1, 0, layers)
    expect = await begin(plan, slot)
    first_version(plan, expect, slot)
    for symbol in range(6, 10):
        plan.dl(slot, symbol)
    plan.ce(1, slot, 9)
    plan.ce(1, slot, 8)
    plan.ready()
    for symbol in (11, 12, 13):
        plan.dl(slot, symbol)
    plan.dl(slot + 1, 0)
    for group in range(plan.groups):
        for symbol in (6, 7, 8, 9, 11):
            expect.downlink(slot, symbol, group, (slot, 1))
        for symbol in (12, 13):
            expect.downlink(slot, symbol, group, (slot, 8))
        expect.downlink(slot + 1, 0, group, (slot, 8))
    await plan.run()
    model, report, errors = await close(env, plan, expect)
    await switch_counters(env, model, 2 * plan.groups, plan.groups, errors)
    await ce_drop_counts(env, errors, {}, {})
    await registers(env, model, report, ["DL_MISSING_CNT", "RETIRE_DL_CNT"], errors)
    require(errors)


# the uplink stream two slots behind the downlink stream

@cocotb.test(timeout_time=200, timeout_unit="ms")
async def probe_ul_lag(dut):
    """DMRS in symbol 12 of slot 3600 gives the uplink version (3600, 0). The downlink stream
    then opens slots 3601 to 3603 while the uplink stream stays in 3601, which has no DMRS. One
    slot behind, an antenna symbol of 3601 still finds the table of 3600 and uses its DMRS. Two
    slots behind, the table of 3600 is the fourth newest and gone, so the same group is missing,
    although the weights are still loaded."""
    seed = 9981
    env, plan = await tdd_plan(dut, "probe_ul_lag", 150_000, 8, seed)
    groups = plan.groups
    ul_layers = layer_plan(groups, seed)
    dl_layers = fit([1, 0])
    plan.plan(3600, ul_layers, dl_layers, dmrs=[12])
    for slot in (3601, 3602, 3603):
        plan.plan(slot, ul_layers, dl_layers)
    expect = await begin(plan, 3600)
    plan.ul(3600, 12)
    plan.ce(0, 3600, 12)
    plan.ready()
    plan.ul(3600, 13)
    plan.dl(3601, 0)
    plan.ul(3601, 0)
    plan.dl(3602, 0)
    plan.ul(3601, 1)
    plan.dl(3603, 0)
    plan.ul(3601, 2)
    for group in range(groups):
        expect.uplink(3600, 12, group, "missing")
        for slot, symbol in ((3600, 13), (3601, 0), (3601, 1)):
            expect.uplink(slot, symbol, group, (3600, 0), 12)
        expect.uplink(3601, 2, group, "missing")
        for slot in (3601, 3602, 3603):
            expect.downlink(slot, 0, group, "missing" if dl_layers[group] else "zero")
    await plan.run()
    model, report, errors = await close(env, plan, expect)
    await read_check(env, "SWAP_CNT", 4, errors)
    await read_check(env, "MISSING_CNT", 2 * groups, errors)
    await ce_drop_counts(env, errors, {}, {})
    await registers(env, model, report, ["MISSING_CNT", "DL_MISSING_CNT", "SWAP_CNT"], errors)
    require(errors)


# an SRS counted in the cycle of the boundary that opens its activation slot

BOUNDARY_OFFSETS = [-2, -1, 0, 1, 2]


@cocotb.test(timeout_time=300, timeout_unit="ms")
async def probe_srs_meets_switch_boundary(dut):
    """DL_SWITCH 1 and SRS N of both groups in symbol 13 of uplink slot U, so N activates at
    symbol 0 of the downlink slot U + 1. The layer beat that opens U + 1 comes a few cycles
    before, in or after the cycle of the last CE beat of group 0, one offset per round. Counted
    in that cycle or before, N is promoted at group 0's first occurrence in symbol 0, which is
    then missing or N but never the version before; counted after it, symbol 0 keeps the
    version before and symbol 1 promotes N. Group 1 starts later and always promotes at
    symbol 0."""
    seed = 9991
    env, plan = await tdd_plan(dut, "probe_srs_meets_switch_boundary", 200_000, 8, seed,
                               switch=1)
    groups = plan.groups
    layers = layer_plan(groups, seed)
    first = 3700
    rounds = [None] + BOUNDARY_OFFSETS
    for index in range(len(rounds)):
        plan.plan(first + 2 * index, 0, layers, srs=[13])
        plan.plan(first + 2 * index + 1, 0, layers)
    expect = await begin(plan, first)
    current = "missing"
    for index, offset in enumerate(rounds):
        uplink, downlink = first + 2 * index, first + 2 * index + 1
        plan.ul(uplink, 12)
        plan.ul(uplink, 13)
        ce = plan.ce(1, uplink, 13, groups=[1, 0], period=8, at=plan.t + 400)
        new = (uplink, 13)
        if offset is None:
            plan.ready()
        else:
            plan.t = ce[-1].at + offset
        plan.dl(downlink, 0)
        plan.dl(downlink, 1)
        before_count = offset is None or offset >= 0
        expect.downlink(downlink, 0, 0, new if before_count else current)
        expect.downlink(downlink, 1, 0, new)
        for group in range(1, groups):
            for symbol in (0, 1):
                expect.downlink(downlink, symbol, group, new)
        plan.ready()
        plan.dl(downlink, 5)
        for group in range(groups):
            expect.downlink(downlink, 5, group, new)
        current = new
    await plan.run()
    model, report, errors = await close(env, plan, expect)
    await switch_counters(env, model, groups * len(rounds), 0, errors)
    await ce_drop_counts(env, errors, {}, {})
    await registers(env, model, report, ["DL_MISSING_CNT", "SWAP_CNT", "CARRY_CNT"], errors)
    require(errors)


# a slot boundary in the first cycle after the soft reset

@cocotb.test(timeout_time=200, timeout_unit="ms")
async def probe_soft_reset_boundary_first_cycle(dut):
    """O (slot 3800 symbol 1) is in use and the table of 3801 is armed when the soft reset comes.
    The first layer beat after it, in its first cycle, opens slot 3801 and swaps in the armed
    table, whose layer counts differ from those of 3800. Every version is gone, but the tables
    are kept, so an SRS CE group of slot 3800 symbol 9 sent after the reset still finds its
    table and is used from symbol 4 of 3801."""
    env, plan = await tdd_plan(dut, "probe_soft_reset_boundary_first_cycle", 150_000, 12, 9993)
    groups = plan.groups
    slot = 3800
    layers = {slot: fit([2, 1, 0]), slot + 1: fit([0, 1, 2])}
    plan.plan(slot, 0, layers[slot], srs=[1, 9])
    plan.plan(slot + 1, 0, layers[slot + 1])
    expect = await begin(plan, slot)

    def want(at_slot, group, version):
        return "zero" if not layers[at_slot][group] else version

    first_version(plan, expect, slot)
    await env.until(plan.slot_first[slot] + 4)
    await plan.program(slot + 1)
    errors = []
    if not await env.regs.read("ALLOC_CTRL"):
        errors.append("test setup: the shadow is not armed before the reset")
    reset_tick = plan.t + DL_LATENCY + 20
    await env.until(reset_tick - 10)
    done = await soft_reset_at(env, reset_tick)
    first = done + SOFT_RST_CYCLES + 1

    plan.t = first
    plan.dl(slot + 1, 0)
    plan.ce(1, slot, 9)
    plan.ready()
    plan.dl(slot + 1, 4)
    for group in range(groups):
        expect.downlink(slot + 1, 0, group, want(slot + 1, group, "missing"))
        expect.downlink(slot + 1, 4, group, want(slot + 1, group, (slot, 9)
                                                 if layers[slot][group] else "missing"))
    model, report, errors2 = await close(env, plan, expect)
    errors += errors2
    if plan.slot_first[slot + 1] != first:
        errors.append("test setup: slot 3801 does not open in the first cycle after the reset")
    await read_check(env, "SWAP_CNT", 2, errors)
    await read_check(env, "CARRY_CNT", 0, errors)
    await ce_drop_counts(env, errors, {}, {})
    with_layers = sum(1 for count in layers[slot] if count)
    await switch_counters(env, model, 2 * with_layers, 0, errors)
    await registers(env, model, report, ["DL_MISSING_CNT", "SWAP_CNT", "DL_FRAMING_CNT"], errors)
    require(errors)


# cancelled versions outnumber the downlink bank's slots

@cocotb.test(timeout_time=300, timeout_unit="ms")
async def probe_cancel_churn(dut):
    """After one layer symbol opens slot 3900, 80 SRS groups of each of both groups are counted
    one per 300 cycles, in symbols 0 to 9 in turn, with no layer beat between them, so that
    every count but the first cancels the pending version before it. The 158 cancelled commits
    outnumber the 144 slots of the bank, so a slot that a cancelled commit failed to free would
    leave the last version unloaded. Symbol 13, 2,000 cycles after the last count, must use it."""
    env, plan = await tdd_plan(dut, "probe_cancel_churn", 120_000, 8, 9995)
    groups = plan.groups
    slot = 3900
    counts = 80
    plan.plan(slot, 0, layer_plan(groups, 9995), srs=list(range(10)))
    expect = await begin(plan, slot)
    plan.dl(slot, 0)
    for index in range(counts):
        plan.ce(1, slot, index % 10, period=300, at=plan.ce_free + 298)
    last = (slot, (counts - 1) % 10)
    plan.ready()
    plan.dl(slot, 13)
    for group in range(groups):
        expect.downlink(slot, 0, group, "missing")
        expect.downlink(slot, 13, group, last)
    await plan.run()
    model, report, errors = await close(env, plan, expect)
    await switch_counters(env, model, groups, groups * (counts - 1), errors)
    await ce_drop_counts(env, errors, {}, {})
    await read_check(env, "RETIRE_DL_CNT", groups * counts, errors)
    await registers(env, model, report, ["DL_MISSING_CNT", "RETIRE_DL_CNT"], errors)
    require(errors)


# a CE group split by the soft reset

@cocotb.test(timeout_time=200, timeout_unit="ms")
async def probe_soft_reset_splits_ce_group(dut):
    """O (symbol 1) is in use when the soft reset comes in the middle of an SRS CE group of
    symbol 5: two of its four beats come before the completion cycle of the write and the other
    two in the first two cycles after the reset. Those two start a new group, which is dropped
    for its length and reported, so nothing is counted. The whole group sent again is counted
    and used from symbol 9, and every group is missing in between."""
    env, plan = await tdd_plan(dut, "probe_soft_reset_splits_ce_group", 150_000, 8, 9997)
    groups = plan.groups
    slot = 4000
    layers = fit([2, 2])
    plan.plan(slot, 0, layers, srs=[1, 5])
    expect = await begin(plan, slot)
    first_version(plan, expect, slot)

    reset_tick = plan.t + DL_LATENCY + 20
    completion = reset_tick + 3
    first = completion + SOFT_RST_CYCLES + 1
    split = plan.down.ce(slot, 5, 0, groups=[0], send=False)
    if len(split) != 4:
        raise AssertionError(f"test setup: the CE group has {len(split)} beats, not 4")
    for beat, at in zip(split, (completion - 3, completion - 1, first, first + 1)):
        beat.at = at
    env.ce.extend(split)
    await env.until(reset_tick - 10)
    await soft_reset_at(env, reset_tick)

    plan.t = first + 40
    plan.dl(slot, 7)
    plan.ce(1, slot, 5)
    plan.ready()
    plan.dl(slot, 9)
    for group in range(groups):
        expect.downlink(slot, 7, group, "missing")
        expect.downlink(slot, 9, group, (slot, 5))
    model, report, errors = await close(env, plan, expect)
    await ce_drop_counts(env, errors, {}, {"LENGTH": 1})
    await read_check(env, "CE_DROP_INFO", CE_CAUSES["LENGTH"] | 1 << 15, errors)
    await switch_counters(env, model, 2 * groups, 0, errors)
    await registers(env, model, report, ["DL_MISSING_CNT", "RETIRE_DL_CNT", "CE_DROP_INFO"],
                    errors)
    require(errors)


# layer symbols back to back, each group a fetch of its own

async def back_to_back(dut, name, n_prb, seed):
    """O (symbol 0) is used from symbol 4 and N (symbol 5) from symbol 9. Symbols 6 to 11 are
    sent back to back at one beat every two cycles, so that the first beat of a symbol follows
    the last beat of the one before by two cycles, and every group, the partial last one too,
    starts 24 cycles or more after the group before. No occurrence is missing, and each switches
    at its own symbol."""
    env, plan = await tdd_plan(dut, name, 150_000, n_prb, seed)
    groups = plan.groups
    slot = 4100
    layers = layer_plan(groups, seed)
    plan.plan(slot, 0, layers, srs=[0, 5])
    expect = await begin(plan, slot)
    plan.dl(slot, 0)
    plan.ce(1, slot, 0)
    plan.ready()
    plan.dl(slot, 4)
    plan.dl(slot, 5)
    plan.ce(1, slot, 5)
    plan.ready()
    for symbol in range(6, 12):
        plan.dl(slot, symbol, idle=tt.DL_SPACING)
    for group in range(groups):
        expect.downlink(slot, 0, group, "missing")
        for symbol in range(4, 12):
            expect.downlink(slot, symbol, group, (slot, 5) if symbol >= 9 else (slot, 0))
    await plan.run()
    model, report, errors = await close(env, plan, expect)
    sent = [beat.cycle for beat in env.dl.sent]
    if any(b - a != tt.DL_SPACING for a, b in zip(sent[-6 * plan.subcarriers:],
                                                 sent[-6 * plan.subcarriers + 1:])):
        errors.append("test setup: symbols 6 to 11 are not back to back")
    await read_check(env, "DL_MISSING_CNT", groups, errors)
    await switch_counters(env, model, 2 * groups, 0, errors)
    await registers(env, model, report, ["DL_MISSING_CNT", "DL_FRAMING_CNT",
                                         "DL_OVERFLOW_CNT"], errors)
    require(errors)


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def probe_back_to_back_one_prb(dut):
    # one group of 12 subcarriers, so a fetch starts every 24 cycles
    await back_to_back(dut, "probe_back_to_back_one_prb", 1, seed=9998)


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def probe_back_to_back_partial(dut):
    # 9 PRBs: groups of 48, 48 and 12 subcarriers
    await back_to_back(dut, "probe_back_to_back_partial", 9, seed=9999)


# an SRS counted while the next group of a running symbol is being prefetched

PREFETCH_OFFSETS = list(range(-60, 8, 4))


@cocotb.test(timeout_time=300, timeout_unit="ms")
async def probe_srs_meets_prefetch(dut):
    """Per round, in slot 4201 + k after its symbol 0: P (symbol 0) of group 1 is pending and
    loaded, with its activation at symbol 4. The last CE beat of Q (symbol 1) of group 1 comes from 60 cycles
    before to 4 cycles after group 1's first beat in symbol 4, while group 0 runs, one offset per
    round. Counted in that cycle or before, Q cancels P and symbol 4 keeps the version before;
    counted later, symbol 4 uses P. Q is used or missing in symbol 5."""
    seed = 9996
    env, plan = await tdd_plan(dut, "probe_srs_meets_prefetch", 200_000, 8, seed)
    layers = layer_plan(plan.groups, seed)
    first = 4200
    plan.plan(first, 0, layers, srs=[0])
    for index in range(len(PREFETCH_OFFSETS)):
        plan.plan(first + 1 + index, 0, layers, srs=[[], [0, 1]])
    expect = await begin(plan, first)
    plan.dl(first, 0)
    plan.ce(1, first, 0)
    plan.ready()
    plan.dl(first, 4)
    for group in (0, 1):
        expect.downlink(first, 0, group, "missing")
        expect.downlink(first, 4, group, (first, 0))
    current = (first, 0)
    cancelled = 0
    group_start = SC_PER_GROUP * tt.DL_SPACING
    for index, offset in enumerate(PREFETCH_OFFSETS):
        slot = first + 1 + index
        plan.dl(slot, 0)
        expect.downlink(slot, 0, 0, (first, 0))
        expect.downlink(slot, 0, 1, current)
        plan.ce(1, slot, 0, groups=[1])
        plan.ready()
        q_last = plan.t + group_start + offset
        q_beats = plan.ce(1, slot, 1, groups=[1], at=q_last - (2 * layers[1] - 1))
        if q_beats[-1].at != q_last:
            raise AssertionError(f"test setup: Q's last CE beat at {q_beats[-1].at}, not "
                                 f"{q_last}")
        plan.dl(slot, 4)
        plan.dl(slot, 5)
        expect.downlink(slot, 4, 0, (first, 0))
        expect.downlink(slot, 5, 0, (first, 0))
        expect.downlink(slot, 4, 1, current if offset <= 0 else (slot, 0))
        expect.downlink(slot, 5, 1, (slot, 1))
        cancelled += int(offset <= 0)
        current = (slot, 1)
    await plan.run()
    model, report, errors = await close(env, plan, expect)
    rounds = len(PREFETCH_OFFSETS)
    promoted = 2 + rounds + (rounds - cancelled)
    await switch_counters(env, model, promoted, cancelled, errors)
    await ce_drop_counts(env, errors, {}, {})
    await registers(env, model, report, ["DL_MISSING_CNT", "RETIRE_DL_CNT"], errors)
    require(errors)


# a version used in a slot whose layer counts differ from those of its SRS

@cocotb.test(timeout_time=200, timeout_unit="ms")
async def probe_layer_count_changes(dut):
    """SRS of slot 4300 symbol 1 with layer counts 2 and 1, used in slot 4301, whose table gives
    the two groups 1 and 2 layers, and in 4302, which gives group 0 no layers. The precoder
    applies the stored weights of the version to every layer of the beat, whatever the layer
    count of the occurrence, so the outputs must match the model bit for bit, and a group with
    no layers is zero although its version is loaded."""
    env, plan = await tdd_plan(dut, "probe_layer_count_changes", 150_000, 8, 9994)
    tables = {4300: fit([2, 1]), 4301: fit([1, 2]), 4302: fit([0, 1])}
    plan.plan(4300, 0, tables[4300], srs=[1])
    for slot in (4301, 4302):
        plan.plan(slot, 0, tables[slot])
    expect = await begin(plan, 4300)
    first_version(plan, expect, 4300)
    plan.dl(4301, 0)
    plan.dl(4302, 0)
    for group in range(plan.groups):
        for slot, symbol in ((4301, 0), (4302, 0)):
            expect.downlink(slot, symbol, group,
                            (4300, 1) if tables[slot][group] else "zero")
    await plan.run()
    model, report, errors = await close(env, plan, expect)
    await switch_counters(env, model, plan.groups, 0, errors)
    await registers(env, model, report, ["DL_MISSING_CNT", "DL_SAT_CNT"], errors)
    require(errors)


# a missing event raised before the soft reset

MISSING_EVENT_OFFSETS = [33, 40, 60]


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def probe_soft_reset_after_missing_event(dut):
    """At 1 PRB a layer symbol is one occurrence of 12 beats, missing because no SRS was ever
    sent. A soft reset completes 33, 40 and 60 cycles after the first beat of one symbol each,
    while the beats are still in the input delay or the precoder. The missing event, raised when
    the first beat leaves the input delay, is counted every time, and the symbol after each
    reset is output as missing."""
    env, plan = await tdd_plan(dut, "probe_soft_reset_after_missing_event", 100_000, 1, 9992)
    slot = 4400
    plan.plan(slot, 0, fit([2]))
    expect = await begin(plan, slot)
    # each reset is followed by a symbol that is output, so that the beats lost to one reset
    # end within its own epoch
    for index, offset in enumerate(MISSING_EVENT_OFFSETS):
        plan.t = max(plan.t, env.cycle + 20)
        first = plan.t
        plan.dl(slot, 2 * index)
        await env.until(first + offset - 6)
        done = await soft_reset_at(env, first + offset - 3)
        if done != first + offset:
            raise AssertionError(f"test setup: the write completes at {done}, not "
                                 f"{first + offset}")
        plan.t = done + SOFT_RST_CYCLES + 40
        plan.dl(slot, 2 * index + 1)
        expect.downlink(slot, 2 * index + 1, 0, "missing")
        await env.until(plan.t + 100)
    model, report, errors = await close(env, plan, expect)
    await read_check(env, "DL_MISSING_CNT", 2 * len(MISSING_EVENT_OFFSETS), errors)
    await read_check(env, "DL_FRAMING_CNT", 0, errors)
    await read_check(env, "SWAP_CNT", 1, errors)
    await registers(env, model, report, ["DL_MISSING_CNT", "DL_FRAMING_CNT", "STATUS"], errors)
    require(errors)
