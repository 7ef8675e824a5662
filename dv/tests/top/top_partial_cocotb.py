import random
from collections import Counter

import cocotb

from olm_model.structs import CFG_NAME, KBEST_LAYERS, NUM_LAYER, SC_PER_GROUP, SC_PER_PRB
from olm_model.top import STATUS_BITS

from tb.scenario import Downlink, Uplink
from tb.traffic import CE_GROUP_CYCLES
from top_cocotb import ce_drop_counts, finish, record, registers, require, start
from top_kbest_cocotb import low_snr_channels
from top_spec_cocotb import write_at
from top_tdd_cocotb import dl_seen, ul_seen

KL = KBEST_LAYERS
NL = NUM_LAYER

# an uplink version is loaded when it was published at least 31 cycles before the first beat, and
# an uplink job publishes within 2,000 cycles of its last CE beat at one group per 190 cycles
PUBLISH_BOUND = 2000
PUBLISH_LEAD = 31
# a downlink occurrence 2,000 cycles or more after the last CE beat of its version finds it loaded
DL_LOAD_BOUND = 2000
SYMBOL_CYCLES = 13_166
# the missing event reaches MISSING_CNT 1 to 7 cycles after the first beat
MISSING_EVENT_MAX = 7

UL_COUNTERS = ["UL_FRAMING_CNT", "UL_LENGTH_CNT", "UL_LONE_CNT", "UL_DROP_CNT"]
DL_COUNTERS = ["DL_FRAMING_CNT", "DL_OVERFLOW_CNT", "DL_DROP_CNT"]
UL_STATUS = ["UL_DROP", "UL_FRAMING", "UL_LENGTH", "UL_LONE", "MISSING"]
DL_STATUS = ["DL_DROP", "DL_FRAMING", "DL_OVERFLOW"]
MISSING_BIT = 1 << STATUS_BITS.index("MISSING")


def stream_occurrences(beats):
    """Occurrences of the sent beats of one stream in order: [key, first cycle, beat count]."""
    found = []
    for beat in beats:
        info = beat.info
        key = (info["slot"], info["symbol"], info["subc"] // SC_PER_GROUP)
        if not found or found[-1][0] != key:
            found.append([key, beat.cycle, 0])
        found[-1][2] += 1
    return found


def ce_last_beats(env):
    """Cycle of the last beat of every sent CE group, by (direction, slot, symbol, group)."""
    last = {}
    for beat in env.ce.sent:
        if beat.last:
            info = beat.info
            last[(info["dir"], info["slot"], info["symbol"], info["group"])] = beat.cycle
    return last


def back_to_back(env, symbols, errors, spacing=1):
    """The antenna beats of the given (slot, symbol) positions went out spacing cycles apart, each
    symbol's first beat in the cycle after the tlast of the symbol before."""
    run = [beat for beat in env.ul.sent if (beat.info["slot"], beat.info["symbol"]) in symbols]
    late = [(a.info, b.info) for a, b in zip(run, run[1:]) if b.cycle - a.cycle != spacing]
    if not run or late:
        errors.append(f"test setup: {len(late)} antenna beats of {sorted(symbols)} not "
                      f"{spacing} cycle(s) after the beat before, first {late[:1]}")


def require_detected(env, plans, symbols, dmrs, errors):
    """Decides the outcome of every occurrence of the given (slot, symbol) positions from the
    stream: the symbols are accepted whole and in order and each version was published long
    enough before its occurrence, so every group with layers must be output with the version of
    its slot's DMRS, flag bit 0 clear, on every subcarrier. Returns the spacing of each checked
    occurrence from the first beat of the occurrence before it."""
    ce_last = ce_last_beats(env)
    seen = ul_seen(env)
    outputs = Counter((beat.key[0], beat.key[1], beat.key[2] // SC_PER_GROUP)
                      for beat in env.monitor.beats)
    spacings = {}
    previous = None
    checked = 0
    for key, first, beats in stream_occurrences(env.ul.sent):
        slot, symbol, group = key
        if (slot, symbol) in symbols:
            spacings[key] = first - previous if previous is not None else None
            layers = plans[slot]["layers"][group]
            if layers:
                ce = ce_last.get((0, slot, dmrs, group))
                if ce is None or first < ce + PUBLISH_BOUND + PUBLISH_LEAD:
                    errors.append(f"test setup: slot {slot} symbol {symbol} group {group} "
                                  f"starts at {first}, its CE ended at {ce}")
                want = (slot, 0)
            else:
                want = "zero"
            got = seen.get(key)
            if got != {want}:
                errors.append(f"slot {slot} symbol {symbol} group {group}: "
                              f"{sorted(map(str, got or ()))}, the stream gives {want}")
            if outputs[key] != beats // 2:
                errors.append(f"slot {slot} symbol {symbol} group {group}: {outputs[key]} "
                              f"outputs for {beats // 2} subcarriers")
            checked += 1
        previous = first
    if not checked:
        errors.append(f"test setup: no occurrence of {sorted(symbols)} was sent")
    return spacings


def model_either(env, model, spacings, name):
    """Occurrences that the model leaves open although the stream decides them."""
    open_ones = [(occ.slot, occ.symbol, occ.group, spacings[(occ.slot, occ.symbol, occ.group)],
                  occ.reason) for occ in model.occurrences
                 if (occ.slot, occ.symbol, occ.group) in spacings and occ.outcome == "either"]
    record(f"{name}_{CFG_NAME}_model_either", open_ones)
    env.dut._log.info(f"model 'either' (slot, symbol, group, spacing): {open_ones}")
    return open_ones


def close_after_partial(spacings, plans, errors, low=24, high=50):
    """The stimulus must bring group 0 24 to 50 cycles after a partial last group."""
    close = [key for key, spacing in spacings.items()
             if key[2] == 0 and spacing is not None and low <= spacing <= high
             and plans[key[0]]["n_prb"] % 4]
    if not close:
        errors.append("test setup: no group 0 follows a partial last group by 24 to 50 cycles")
    return close


async def counters_zero(env, names, status_bits, errors):
    for name in names:
        value = await env.regs.read(name)
        if value:
            errors.append(f"{name} reads {value}, expected 0")
    status = await env.regs.read("STATUS")
    for bit in status_bits:
        if status >> STATUS_BITS.index(bit) & 1:
            errors.append(f"STATUS.{bit} set")


def cleared_in(env, window, errors):
    """The clears of MISSING_CNT and STATUS.MISSING completed inside window."""
    count = env.regs.address("MISSING_CNT")
    status = env.regs.address("STATUS")
    for address in (count, status):
        done = [t["cycle"] for t in env.apb_monitor.writes if t["addr"] == address]
        if not done or not window[0] <= done[-1] <= window[1]:
            errors.append(f"test setup: clear of {address:#05x} completed at {done[-1:]}, "
                          f"needed in {window}")


def kbest_plan(up, slot, entries, dmrs):
    """Layers, detectors and orders from (layers, det, mods) per group, with low-SNR channels for
    the K-best groups."""
    layers = [min(count, NL) for count, _, _ in entries]
    det = [kbest for _, kbest, _ in entries]
    mods = [list(mods or [0] * 4) for _, _, mods in entries]
    chans = {key: chan for key, chan in low_snr_channels(up, slot, layers, [dmrs]).items()
             if det[key[1]]}
    up.plan(slot, layers=layers, dmrs=[dmrs], det=det, mods=mods, chans=chans)
    return layers


# last groups of 12 and 24 subcarriers, symbols back to back at one beat per cycle

PHASES = [
    (1, [(KL, 1, [3, 2, 1, 0])]),
    (2, [(NL, 0, None)]),
    (5, [(NL, 0, None), (min(3, KL), 1, [1, 3, 0, 2])]),
    (6, [(1, 1, [2, 0, 0, 0]), (12, 0, None)]),
    (9, [(NL, 0, None), (min(2, KL), 1, [0, 1, 2, 3]), (KL, 1, [1, 1, 3, 3])]),
]


@cocotb.test(timeout_time=300, timeout_unit="ms")
async def partial_back_to_back(dut):
    """At N_PRB 1, 2, 5, 6 and 9 the CE of the DMRS symbol, then four symbols back to back at
    one beat per cycle, so that group 0 follows the last group of 12 or 24 subcarriers by 24 or
    48 cycles. K-best and linear groups take turns, the partial group among both."""
    env = await start(dut)
    errors = []
    plans = {}
    checked = set()
    dmrs = 2
    slot = 6100
    for n_prb, entries in PHASES:
        await env.configure(n_prb=n_prb)
        up = Uplink(env, n_prb, seed=6000 + n_prb)
        layers = kbest_plan(up, slot, entries, dmrs)
        plans[slot] = {"layers": layers, "n_prb": n_prb}
        await up.program(slot)
        base = env.cycle + 20
        head = up.data(slot, dmrs, base)
        up.ce(slot, dmrs, base + 10)
        t = base + 10 + up.groups * CE_GROUP_CYCLES + PUBLISH_BOUND + 600

        # the DMRS symbol's own events are cleared once they are counted
        await env.until(head[-1].at + MISSING_EVENT_MAX + 2)
        await env.regs.write("MISSING_CNT", 0)
        await env.regs.write("STATUS", MISSING_BIT)
        cleared_in(env, (head[-1].at + MISSING_EVENT_MAX + 1, t - 1), errors)

        for symbol in range(dmrs + 1, dmrs + 5):
            beats = up.data(slot, symbol, t)
            t = beats[-1].at + 1
            checked.add((slot, symbol))
        await env.settle()
        await counters_zero(env, ["MISSING_CNT"], ["MISSING"], errors)
        slot += 1

    model, report, errors2 = await finish(env)
    errors += errors2
    back_to_back_runs = {}
    for position in checked:
        back_to_back_runs.setdefault(position[0], set()).add(position)
    for run in back_to_back_runs.values():
        back_to_back(env, run, errors)
    spacings = require_detected(env, plans, checked, dmrs, errors)
    close_after_partial(spacings, plans, errors)
    model_either(env, model, spacings, "partial_back_to_back")
    await counters_zero(env, UL_COUNTERS, UL_STATUS[:-1], errors)
    await registers(env, model, report, ["KBEST_CNT", "KBEST_LINEAR_CNT", "RETIRE_UL_CNT"],
                    errors)
    await ce_drop_counts(env, errors, {})
    require(errors)


# 273 PRBs: the data symbol after its DMRS symbol, with downlink traffic beside it

def paced(beats, start, cycles):
    """Spreads the beats of one symbol evenly over cycles, the first at start."""
    for index, beat in enumerate(beats):
        beat.at = start + index * cycles // len(beats)
    return beats


def ce_order(up_ready, down_groups, down_from, start):
    """CE groups at one per 190 cycles over both directions: each uplink group once its DMRS
    data have passed, and a downlink group after every fourth uplink group from down_from on.
    Returns (direction, group, cycle) in order."""
    order = []
    waiting = list(down_groups)
    at = start
    for group, ready in enumerate(up_ready):
        at = max(at, ready)
        order.append((0, group, at))
        at += CE_GROUP_CYCLES
        if waiting and at >= down_from and group % 4 == 3:
            order.append((1, waiting.pop(0), at))
            at += CE_GROUP_CYCLES
    for group in waiting:
        order.append((1, group, at))
        at += CE_GROUP_CYCLES
    return order


async def data_after_dmrs_273(dut, name, carrier_rate):
    env = await start(dut, limit=150_000)
    n_prb = 273
    await env.configure(n_prb=n_prb)
    errors = []
    rng = random.Random(6273 + carrier_rate)
    slot = 6273
    dmrs, data = 2, 3
    srs_first, srs_second = 0, 3
    up = Uplink(env, n_prb, seed=6274 + carrier_rate)
    entries = []
    for group in range(up.groups):
        if group % 3 == 2 or group == up.groups - 1:
            entries.append((rng.randint(1, KL), 1, [rng.randrange(4) for _ in range(4)]))
        else:
            entries.append((rng.randint(1, NL), 0, None))
    layers = kbest_plan(up, slot, entries, dmrs)
    table = up.slots[slot]["entries"]
    plans = {slot: {"layers": layers, "n_prb": n_prb}}

    # downlink layers in groups 0 to 7, SRS in symbols 0 and 3, DL_SWITCH at its reset value 4
    down = Downlink(env, n_prb, seed=6275 + carrier_rate)
    down_groups = list(range(8))
    dl_layers = [rng.randint(1, NL) if group in down_groups else 0 for group in range(up.groups)]
    down.plan(slot, dl_layers, [[srs_first, srs_second] if group in down_groups else []
                                for group in range(up.groups)], entries=table)
    await up.program(slot)

    # the downlink symbol of the first SRS opens the slot, and its CE follows
    base = env.cycle + 20
    down.data(slot, srs_first, base)
    down.ce(slot, srs_first, base + 10, groups=down_groups)
    ce_start = base + 10 + len(down_groups) * CE_GROUP_CYCLES

    # downlink symbols 4 and 5 at the carrier's rate use the first SRS
    layer_start = base + 2 * down.subcarriers + 8
    first_dl = paced(down.data(slot, 4, 0, send=False), layer_start, SYMBOL_CYCLES)
    second_dl = paced(down.data(slot, 5, 0, send=False), layer_start + SYMBOL_CYCLES,
                      SYMBOL_CYCLES)
    env.dl.extend(first_dl + second_dl)
    promoted = max(beat.at for beat in first_dl
                   if beat.info["subc"] // SC_PER_GROUP == down_groups[-1])

    # uplink DMRS symbol, then the data symbol one symbol later
    start_ul = ce_start + 100
    if carrier_rate:
        dmrs_beats = paced(up.data(slot, dmrs, 0, send=False), start_ul, SYMBOL_CYCLES)
    else:
        dmrs_beats = up.data(slot, dmrs, start_ul, send=False)
    env.ul.extend(dmrs_beats)
    ready = {}
    for beat in dmrs_beats:
        ready[beat.info["subc"] // SC_PER_GROUP] = beat.at + 4
    order = ce_order([ready[group] for group in range(up.groups)], down_groups, promoted + 200,
                     ce_start)
    for direction, group, at in order:
        source = down if direction else up
        symbol = srs_second if direction else dmrs
        source.ce(slot, symbol, at, groups=[group])

    data_start = start_ul + SYMBOL_CYCLES
    if carrier_rate:
        data_beats = paced(up.data(slot, data, 0, send=False), data_start, SYMBOL_CYCLES)
        env.ul.extend(data_beats)
        checked = {(slot, data)}
    else:
        data_beats = up.data(slot, data, data_start)
        up.data(slot, data + 1, data_beats[-1].at + 1)
        checked = {(slot, data), (slot, data + 1)}

    # the DMRS symbol's events, which the rules make missing, are cleared before the data symbol
    last_dmrs_first = min(beat.at for beat in dmrs_beats
                          if beat.info["subc"] // SC_PER_GROUP == up.groups - 1)
    clear_from = last_dmrs_first + MISSING_EVENT_MAX + 1
    write_at(env, clear_from - 3, env.regs.address("MISSING_CNT"), 0)
    write_at(env, clear_from + 1, env.regs.address("STATUS"), MISSING_BIT)
    window = (clear_from, data_start)

    model, report, errors2 = await finish(env, wait=200)
    errors += errors2
    cleared_in(env, window, errors)
    if not carrier_rate:
        back_to_back(env, checked, errors)
    spacings = require_detected(env, plans, checked, dmrs, errors)
    close_after_partial(spacings, plans, errors)
    model_either(env, model, spacings, name)

    # the DMRS symbol has no version, and every downlink group uses the first SRS
    seen = ul_seen(env)
    for group in range(up.groups):
        if seen.get((slot, dmrs, group)) != {"missing"}:
            errors.append(f"DMRS symbol group {group}: {seen.get((slot, dmrs, group))}, "
                          f"no version exists")
    ce_last = ce_last_beats(env)
    dl_first = {key: first for key, first, _ in stream_occurrences(env.dl.sent)}
    dl_outcomes = dl_seen(env)
    for symbol in (4, 5):
        for group in range(down.groups):
            key = (slot, symbol, group)
            want = "zero"
            if dl_layers[group]:
                want = (slot, srs_first)
                loaded = ce_last[(1, slot, srs_first, group)] + DL_LOAD_BOUND
                newer = ce_last[(1, slot, srs_second, group)]
                if symbol == 4 and not loaded <= dl_first[key] < newer:
                    errors.append(f"test setup: downlink group {group} starts at "
                                  f"{dl_first[key]}, loaded at {loaded}, next SRS at {newer}")
            if dl_outcomes.get(key) != {want}:
                errors.append(f"m_dl_ant symbol {symbol} group {group}: "
                              f"{sorted(map(str, dl_outcomes.get(key) or ()))}, expected {want}")

    await counters_zero(env, ["MISSING_CNT"] + UL_COUNTERS + DL_COUNTERS, UL_STATUS + DL_STATUS,
                        errors)
    await registers(env, model, report, ["DL_MISSING_CNT", "KBEST_CNT", "RETIRE_UL_CNT",
                                         "RETIRE_DL_CNT"], errors)
    latency = await env.regs.read("WLAT_MAX")
    record(f"{name}_{CFG_NAME}_wlat_max_cycles", latency)
    if not 0 < latency <= PUBLISH_BOUND:
        errors.append(f"WLAT_MAX {latency} cycles")
    await ce_drop_counts(env, errors, {})
    require(errors)


@cocotb.test(timeout_time=900, timeout_unit="ms")
async def partial_273_one_beat(dut):
    """273 PRBs at one beat per cycle: the DMRS symbol, its CE at one group per 190 cycles with
    downlink CE groups among them, the data symbol one symbol after the DMRS and the next
    symbol back to back, so that group 0 follows group 68 (12 subcarriers) by 24 cycles."""
    await data_after_dmrs_273(dut, "partial_273_one_beat", carrier_rate=False)


@cocotb.test(timeout_time=900, timeout_unit="ms")
async def partial_273_carrier_rate(dut):
    """273 PRBs at the carrier's rate (3,276 subcarriers in 13,166 cycles): the data symbol right
    after its DMRS symbol, each CE group after its DMRS data, downlink CE groups among them, and
    group 0 of the data symbol about 48 cycles after group 68 of the DMRS symbol."""
    await data_after_dmrs_273(dut, "partial_273_carrier_rate", carrier_rate=True)
