import random
from collections import Counter
from dataclasses import dataclass

import cocotb

from olm_model.structs import KBEST_LAYERS, NUM_LAYER, SC_PER_GROUP
from olm_model.top import CE_CAUSES, DL_H_SLOTS, PUB_LEAD, WEIGHT_LATENCY

from tb.scenario import Downlink, Uplink
from tb.traffic import CE_GROUP_CYCLES
from top_cocotb import finish, record, registers, require, start
from top_kbest_cocotb import KBEST_REGISTERS, kbest_beats, low_snr_channels, require_detector
from top_spec_cocotb import read_addr_at
from top_tdd_cocotb import first_cycles, ul_seen

N_PRB = 273
GROUPS = -(-N_PRB // 4)
SLOT_CYCLES = 184_320
SYMBOLS = 14
# data occurrences that must find their weights start this long after the version's last CE beat
READY = WEIGHT_LATENCY + PUB_LEAD + 8


def symbol_start(symbol):
    return round(symbol * SLOT_CYCLES / SYMBOLS)


def widest(layers, room=0):
    """The widest beat spacing of an uplink group that leaves room cycles of its 190."""
    return max(1, (CE_GROUP_CYCLES - 1 - room) // max(1, 2 * layers - 1))


@dataclass
class Stream:
    """One slot of uplink CE groups at exactly one per 190 cycles, per DMRS symbol.

    spacing and dl_layers give, per group, the beat spacing of its uplink CE group and the layer
    count of the downlink CE group sent in the 190 cycles after it (0 for none). With dl_before
    the downlink group ends in the cycle before the next uplink group's first beat, otherwise it
    starts in the cycle after the uplink group's last beat. A burst of downlink groups back to
    back ends in the cycle before the first uplink group of every DMRS symbol, or with lead that
    many downlink groups precede it at one per 190 cycles. The data symbol after each DMRS symbol
    runs at one beat per cycle from the start of its symbol.
    """
    dmrs: list
    layers: list
    spacing: list
    dl_layers: list
    dl_before: bool = False
    dmrs_beat_cycles: int = 1
    det: list = None
    mods: list = None
    dl_inflight: int = 7
    burst: int = DL_H_SLOTS
    lead: int = 0


async def sustained_run(dut, name, stream, seed):
    env = await start(dut, limit=200_000)
    env.name = name
    await env.configure(n_prb=N_PRB, dl_inflight=stream.dl_inflight)
    slot = 700 + seed % 100
    up = Uplink(env, N_PRB, seed=seed)
    groups = up.groups
    chans = None
    if stream.det is not None:
        chans = low_snr_channels(up, slot, stream.layers, stream.dmrs)
    entries = up.plan(slot, layers=stream.layers, dmrs=list(stream.dmrs), det=stream.det,
                      mods=stream.mods, chans=chans)
    # one SRS symbol for each burst and one for the groups between the uplink groups
    srs = [12, 13] if len(stream.dmrs) == 1 else [10, 11, 12, 13]
    down = Downlink(env, N_PRB, seed=seed + 1)
    # a group without a downlink group of its own is borrowed with one layer, or sent at the
    # most layers in a run before the uplink groups
    spare = 1 if any(stream.dl_layers) else NUM_LAYER
    dl_layers = [count or spare for count in stream.dl_layers]
    down.plan(slot, dl_layers, srs, entries=entries)
    await up.program(slot)
    errors = []

    base = env.cycle + 20
    first = stream.dmrs[0]
    at = {symbol: base + symbol_start(symbol) - symbol_start(first)
          for symbol in range(first, SYMBOLS)}
    burst_groups = sorted(range(groups), key=lambda group: -dl_layers[group])
    burst_groups = burst_groups[:stream.lead or stream.burst]
    ul_lasts = {}
    dl_posts = []
    periods = []
    carrying = set()
    for index, dmrs in enumerate(stream.dmrs):
        up.data(slot, dmrs, at[dmrs], spacing=stream.dmrs_beat_cycles)

        # the latest start of the CE groups that keeps the data of the next symbol, at one beat
        # per cycle, READY cycles after every group's last CE beat
        spans = [(2 * stream.layers[group] - 1) * stream.spacing[group] for group in range(groups)]
        data = at[dmrs + 1]
        start_ce = min(data + 2 * SC_PER_GROUP * group - CE_GROUP_CYCLES * group - spans[group]
                       for group in range(groups)) - READY
        # every CE group comes after the antenna beats of its group in the DMRS symbol, so that
        # no publication is held
        passed = max(at[dmrs] + 2 * SC_PER_GROUP * stream.dmrs_beat_cycles * (group + 1)
                     - CE_GROUP_CYCLES * group for group in range(groups))
        burst = sum(2 * dl_layers[group] for group in burst_groups)
        if stream.lead:
            burst = CE_GROUP_CYCLES * stream.lead - 1
        if start_ce < max(passed, at[dmrs] + 10 + burst + 1):
            raise AssertionError(f"test setup: the CE of symbol {dmrs} cannot start in time")

        # downlink burst, then uplink and downlink groups in turn
        cursor = start_ce - burst - 1
        for position, group in enumerate(burst_groups):
            if stream.lead:
                cursor = start_ce - CE_GROUP_CYCLES * (stream.lead - position)
            cursor = down.ce(slot, srs[2 * index], cursor, groups=[group])[-1].at + 1
            dl_posts.append(cursor + 3)
        for group in range(groups):
            period = start_ce + CE_GROUP_CYCLES * group
            beats = up.ce(slot, dmrs, period, groups=[group], spacing=stream.spacing[group])
            ul_lasts[(dmrs, group)] = beats[-1].at
            periods.append(period)
            if stream.dl_layers[group] and (not group or stream.dl_layers[group - 1]):
                carrying.add(period)
            # a period without room for a downlink group borrows one from the period before,
            # where it fits
            sent = [group] if stream.dl_layers[group] else []
            following = group + 1
            if (following < groups and not stream.dl_layers[following] and sent
                    and 2 * (stream.dl_layers[group] + dl_layers[following])
                    <= room_after(stream, group)):
                sent.append(following)
            sizes = [dl_layers[other] for other in sent]
            begin = (period + CE_GROUP_CYCLES - 2 * sum(sizes) if stream.dl_before
                     else beats[-1].at + 1)
            if sent and (begin <= beats[-1].at
                         or begin + 2 * sum(sizes) > period + CE_GROUP_CYCLES):
                raise AssertionError(f"test setup: no room for downlink groups {sent} after "
                                     f"uplink group {group}")
            for other in sent:
                dl_ce = down.ce(slot, srs[2 * index + 1], begin, groups=[other])
                dl_posts.append(dl_ce[-1].at + 4)
                begin = dl_ce[-1].at + 1
            # a drop of this group would be reported 4 cycles after its last beat, before that
            # of the downlink group after it
            read_addr_at(env, beats[-1].at + 3, env.regs.address("CE_DROP_INFO"))
        up.data(slot, dmrs + 1, data)

    # downlink jobs left, read once in every period away from the postings
    busy = dl_posts + [last + 4 for last in ul_lasts.values()]
    for period in periods:
        wait = next((cycle for cycle in range(period + 20, period + CE_GROUP_CYCLES, 2)
                     if not any(cycle - 12 <= post <= cycle + 8 for post in busy)), None)
        if wait is not None:
            tick = read_addr_at(env, wait - 2, env.regs.address("DL_CE_DROP_CNT",
                                                                CE_CAUSES["NO_SLOT"]))
            read_addr_at(env, tick, env.regs.address("RETIRE_DL_CNT"))

    model, report, errors2 = await finish(env, wait=200)
    errors += errors2
    pending = dl_pending(env, dl_posts, periods)

    # the stream ran as planned
    late = [beat for driver in (env.ce, env.ul) for beat in driver.sent if beat.cycle != beat.at]
    if late:
        errors.append(f"test setup: {len(late)} beats left later than planned, first "
                      f"{late[0].info} at {late[0].cycle} for {late[0].at}")
    starts = []
    previous = None
    for beat in env.ce.sent:
        if (previous is None or previous.last) and beat.info["dir"] == 0:
            starts.append(beat.cycle)
        previous = beat
    apart = {b - a for a, b in zip(starts, starts[1:]) if b - a < 2 * CE_GROUP_CYCLES}
    if apart != {CE_GROUP_CYCLES}:
        errors.append(f"test setup: uplink CE groups {sorted(apart)} cycles apart")

    # no uplink group dropped
    for cause, code in CE_CAUSES.items():
        value = await env.regs.read("CE_DROP_CNT", code)
        if value:
            errors.append(f"CE_DROP_CNT[{cause}] reads {value}")
    infos = [value for _, value in read_series(env, "CE_DROP_INFO")]
    infos.append(await env.regs.read("CE_DROP_INFO"))
    # the reset value 0 reads as an uplink NO_SLOT drop of group 0 once a drop was reported
    named = [value for position, value in enumerate(infos)
             if value >> 15 & 1 == 0 and (value or any(infos[:position]))]
    if named:
        errors.append(f"CE_DROP_INFO names uplink groups: {[hex(value) for value in named]}")
    retired = await env.regs.read("RETIRE_UL_CNT")
    if retired != len(ul_lasts):
        errors.append(f"RETIRE_UL_CNT {retired}, expected {len(ul_lasts)}")

    # the data after each DMRS symbol, and the second DMRS symbol, detected with their versions
    seen = ul_seen(env)
    wanted = {}
    for index, dmrs in enumerate(stream.dmrs):
        for group in range(groups):
            wanted[(slot, dmrs + 1, group)] = (slot, index)
            if index:
                wanted[(slot, dmrs, group)] = (slot, index - 1)
    # The specification publishes every group within the weight latency at this rate. The model
    # bounds a commit also by the one before it, so after a group with wide spacing it can leave
    # the H slot of the next groups, and so their weights, open.
    firsts = first_cycles(env.ul)
    for key, (_, index) in wanted.items():
        last = ul_lasts[(stream.dmrs[index], key[2])]
        if firsts[key] < last + WEIGHT_LATENCY + PUB_LEAD:
            errors.append(f"test setup: {key} begins {firsts[key] - last} cycles after its CE")
    outcomes = Counter(occ.outcome for occ in model.occurrences
                       if (occ.slot, occ.symbol, occ.group) in wanted)
    record(f"{name}_model_outcomes", dict(outcomes))
    if outcomes["missing"] or outcomes["zero"]:
        errors.append(f"the model gives {dict(outcomes)} for the data that need weights")
    wrong = {key: sorted(map(str, seen.get(key, ()))) for key, version in wanted.items()
             if seen.get(key) != {version}}
    if wrong:
        errors.append(f"{len(wrong)} occurrences without the weights of their DMRS, first "
                      f"{dict(list(wrong.items())[:6])}")

    # weight latency and downlink drops
    latency = await env.regs.read("WLAT_MAX")
    dl_latency = await env.regs.read("WLAT_DL_MAX")
    no_slot = await env.regs.read("DL_CE_DROP_CNT", CE_CAUSES["NO_SLOT"])
    record(f"{name}_wlat_max", latency)
    record(f"{name}_wlat_dl_max", dl_latency)
    record(f"{name}_dl_no_slot", [no_slot, len(dl_posts)])
    # A period without room for a downlink group, and the period after it, need not find a
    # downlink job left, because the jobs before it can finish before the next one comes.
    left = sum(1 for count in pending.values() if count > 0)
    short = [period for period in carrying if pending.get(period, 0) < 1]
    record(f"{name}_periods_with_downlink_left", [left, len(periods)])
    dut._log.info(f"WLAT_MAX {latency}, WLAT_DL_MAX {dl_latency}, downlink NO_SLOT drops "
                  f"{no_slot} of {len(dl_posts)} groups, a downlink job left in {left} of "
                  f"{len(periods)} periods")
    if not 0 < latency <= WEIGHT_LATENCY:
        errors.append(f"WLAT_MAX {latency} cycles, bound {WEIGHT_LATENCY}")
    if dl_posts and not dl_latency:
        errors.append("WLAT_DL_MAX is 0 after downlink jobs")
    low, high = model.ce_drop_range(1, "NO_SLOT")
    if not low <= no_slot <= high:
        errors.append(f"DL_CE_DROP_CNT[NO_SLOT] reads {no_slot}, model {low} to {high}")
    for cause, code in CE_CAUSES.items():
        if cause != "NO_SLOT" and await env.regs.read("DL_CE_DROP_CNT", code):
            errors.append(f"DL_CE_DROP_CNT[{cause}] is not 0")
    if short:
        errors.append(f"test setup: no downlink job left in {len(short)} periods that carry a "
                      f"downlink group, first at {min(short)}")

    if stream.det is not None:
        positions = {key[:2] for key in wanted}
        kbest = {group for group in range(groups)
                 if stream.det[group] and stream.layers[group] <= KBEST_LAYERS}
        require_detector(model, positions, kbest, errors)
        kbest_beats(model, report, errors, positions)
    names = ["MISSING_CNT", "RETIRE_UL_CNT", "RETIRE_DL_CNT", "UL_FRAMING_CNT", "UL_LENGTH_CNT",
             "UL_SAT_CNT", "TIMEOUT_CNT", "WLAT_MAX", "WLAT_DL_MAX"]
    if stream.det is not None:
        names += KBEST_REGISTERS
    await registers(env, model, report, names, errors)
    require(errors)


def room_after(stream, group):
    """Cycles of a period left after its uplink group."""
    return CE_GROUP_CYCLES - 1 - (2 * stream.layers[group] - 1) * stream.spacing[group]


def read_series(env, name, index=0):
    """(wait cycle, value) of every read of a register."""
    address = env.regs.address(name, index)
    return [(tr["cycle"] - 1, tr["rdata"]) for tr in env.apb_monitor.transfers
            if not tr["write"] and tr["addr"] == address]


def dl_pending(env, posts, periods):
    """Downlink jobs taken and not yet retired, by period: downlink groups posted before the
    read of DL_CE_DROP_CNT[NO_SLOT], less the drops it shows and the RETIRE_DL_CNT read 3 cycles
    later."""
    drops = read_series(env, "DL_CE_DROP_CNT", CE_CAUSES["NO_SLOT"])
    retired = read_series(env, "RETIRE_DL_CNT")
    counts = {}
    for (cycle, dropped), (_, done) in zip(drops, retired):
        period = max(period for period in periods if period <= cycle)
        counts[period] = sum(1 for post in posts if post < cycle) - dropped - done
    return counts


def layers_cycle(groups, counts):
    return [counts[group % len(counts)] for group in range(groups)]



def full_stream(spacing, dl_before, dl_inflight=7):
    layers = [NUM_LAYER] * GROUPS
    room = [CE_GROUP_CYCLES - 1 - (2 * NUM_LAYER - 1) * s for s in spacing]
    dl = [min(NUM_LAYER, r // 2) for r in room]
    return Stream(dmrs=[3], layers=layers, spacing=spacing, dl_layers=dl, dl_before=dl_before,
                  dl_inflight=dl_inflight)


# every group at the most layers, beats back to back

@cocotb.test(timeout_time=300, timeout_unit="ms")
async def slots_full_rate(dut):
    await sustained_run(dut, "slots_full_rate", full_stream([1] * GROUPS, False), seed=11)


@cocotb.test(timeout_time=300, timeout_unit="ms")
async def slots_full_rate_dl_before(dut):
    """Each downlink group ends just before an uplink group begins, so that its job can be
    issued just before the uplink job is posted."""
    stream = full_stream([1] * GROUPS, True)
    stream.dmrs_beat_cycles = 2
    await sustained_run(dut, "slots_full_rate_dl_before", stream, seed=12)


# beat spacing from 1 to the widest that fits the 190 cycles

@cocotb.test(timeout_time=300, timeout_unit="ms")
async def slots_spacing_sweep(dut):
    # narrow and wide in turn, so that a period without room for a downlink group follows one
    # with room for two
    top = widest(NUM_LAYER)
    order = [step for pair in zip(range(1, top + 1), range(top, 0, -1)) for step in pair]
    spacing = [order[group % top] for group in range(GROUPS)]
    await sustained_run(dut, "slots_spacing_sweep", full_stream(spacing, True), seed=13)


# the widest spacing that leaves room for a one-layer downlink group, over two DMRS symbols

def widest_two_dmrs():
    spacing = [widest(NUM_LAYER, room=2)] * GROUPS
    stream = full_stream(spacing, True, dl_inflight=16)
    stream.dmrs = [3, 5]
    stream.dl_layers = [1] * GROUPS
    return stream


@cocotb.test(timeout_time=600, timeout_unit="ms")
async def slots_widest_two_dmrs(dut):
    await sustained_run(dut, "slots_widest_two_dmrs", widest_two_dmrs(), seed=14)


# mixed layer counts and spacings over two DMRS symbols

@cocotb.test(timeout_time=600, timeout_unit="ms")
async def slots_mixed_two_dmrs(dut):
    rng = random.Random(15)
    layers = [rng.randint(1, NUM_LAYER) for _ in range(GROUPS)]
    spacing = [rng.randint(1, widest(count)) for count in layers]
    dl = []
    for count, step in zip(layers, spacing):
        room = (CE_GROUP_CYCLES - 1 - (2 * count - 1) * step) // 2
        dl.append(rng.randint(1, min(NUM_LAYER, room)) if room else 0)
    stream = Stream(dmrs=[2, 4], layers=layers, spacing=spacing, dl_layers=dl,
                    dl_before=True, dmrs_beat_cycles=2, dl_inflight=16)
    await sustained_run(dut, "slots_mixed_two_dmrs", stream, seed=15)


# K-best groups of every layer count it takes

@cocotb.test(timeout_time=300, timeout_unit="ms")
async def slots_kbest(dut):
    rng = random.Random(16)
    layers = layers_cycle(GROUPS, list(range(1, KBEST_LAYERS + 1)))
    spacing = [rng.randint(1, widest(count, room=2)) for count in layers]
    dl = [min(NUM_LAYER, (CE_GROUP_CYCLES - 1 - (2 * count - 1) * step) // 2)
          for count, step in zip(layers, spacing)]
    mods = [[rng.randrange(4) for _ in range(4)] for _ in range(GROUPS)]
    stream = Stream(dmrs=[3], layers=layers, spacing=spacing, dl_layers=dl, dl_before=True,
                    det=[1] * GROUPS, mods=mods)
    await sustained_run(dut, "slots_kbest", stream, seed=16)


# one spacing for every group, 4 and 5 at CFG_DEFAULT, where 5 is the narrowest that
# keeps an uplink group's slot past the eighth group after it

@cocotb.test(timeout_time=300, timeout_unit="ms")
async def slots_spacing_4(dut):
    await sustained_run(dut, "slots_spacing_4", full_stream([4] * GROUPS, False), seed=20)


@cocotb.test(timeout_time=300, timeout_unit="ms")
async def slots_spacing_5(dut):
    await sustained_run(dut, "slots_spacing_5", full_stream([5] * GROUPS, False), seed=21)


# the widest spacing alone, without downlink groups

@cocotb.test(timeout_time=300, timeout_unit="ms")
async def slots_widest_alone(dut):
    stream = full_stream([widest(NUM_LAYER)] * GROUPS, False)
    stream.dl_layers = [0] * GROUPS
    stream.burst = 0
    await sustained_run(dut, "slots_widest_alone", stream, seed=17)


# the widest spacing with downlink jobs left from a run of downlink groups at one per 190 cycles
# before the uplink ones, so that the stream keeps to one group per 190 cycles in all

@cocotb.test(timeout_time=300, timeout_unit="ms")
async def slots_widest_after_downlink(dut):
    stream = full_stream([widest(NUM_LAYER)] * GROUPS, False)
    stream.dl_layers = [0] * GROUPS
    stream.lead = 20
    await sustained_run(dut, "slots_widest_after_downlink", stream, seed=18)


@cocotb.test(timeout_time=300, timeout_unit="ms")
async def slots_widest_after_downlink_serial(dut):
    """As slots_widest_after_downlink with DL_INFLIGHT 1, so that the downlink jobs run one at a
    time and stay pending far into the uplink stream."""
    stream = full_stream([widest(NUM_LAYER)] * GROUPS, False, dl_inflight=1)
    stream.dl_layers = [0] * GROUPS
    stream.lead = 20
    await sustained_run(dut, "slots_widest_after_downlink_serial", stream, seed=19)
