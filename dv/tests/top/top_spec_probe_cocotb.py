import cocotb
import numpy as np

from olm_model.formats import ufloat16_decode, ufloat16_encode
from olm_model.structs import NUM_ANT, NUM_LAYER, SC_PER_GROUP, SC_PER_PRB
from olm_model.top import DL_LATENCY, SOFT_RST_CYCLES, STATUS_BITS, UL_H_SLOTS, UL_LATENCY

from tb.drivers import Beat
from tb.monitor import ReadyPattern
from tb.scenario import Downlink, Uplink
from tb.traffic import CE_GROUP_CYCLES, ul_user
from top_cocotb import (SYMBOL_GAP, ce_drop_counts, expected_status, finish, fit, record,
                        registers, require, require_weights, soft_reset_at, start,
                        ul_error_vectors)
from top_dl_cocotb import open_slot, plan_slot, require_dl
from top_spec_cocotb import READ_ONLY, REGISTERS, alloc_address, read_addr_at, write_at
from top_tdd_cocotb import dl_seen, ul_seen

TIMEOUT_BIT = 1 << STATUS_BITS.index("TIMEOUT")
# HWCFG of the two builds, as the interface specification gives it
HWCFG = {64: 0x10451040, 8: 0x10450208}
# beats are accepted again from the 19th cycle after the completion cycle of a soft reset
SOFT_RST_FIRST = SOFT_RST_CYCLES + 1
FIFO_BITS = 1 << STATUS_BITS.index("FIFO_DROP") | 1 << STATUS_BITS.index("DL_FIFO_DROP")


class AlternatingReady(ReadyPattern):
    """Random tready with windows in which it is high in every second cycle."""

    def __init__(self, seed, high):
        super().__init__("random", seed=seed, high=high)
        self.windows = []

    def __call__(self, cycle):
        ready = super().__call__(cycle)
        for start, stop in self.windows:
            if start <= cycle < stop:
                return cycle % 2
        return ready


def expect_ul(env, wanted, errors):
    """Outcome of every (slot, symbol, group) in wanted as seen at m_ul_layer: 'missing', 'zero'
    or the version (slot, index), the same on every subcarrier of the occurrence."""
    seen = ul_seen(env)
    for key, outcome in wanted.items():
        got = seen.get(key)
        if got != {outcome}:
            errors.append(f"slot {key[0]} symbol {key[1]} group {key[2]}: "
                          f"{sorted(map(str, got or ()))}, the rules give {outcome}")


def tlast_keys(env):
    return [beat.key for beat in env.monitor.beats if beat.last]


def model_gives(model, name, wanted, errors):
    """The model's figure must be the one that the rules give for the probe's stimulus."""
    if model.register_range(name) != (wanted, wanted):
        errors.append(f"model: {name} {model.register_range(name)}, the rules give {wanted}")


async def reads_as(env, name, wanted, errors):
    value = await env.regs.read(name)
    if value != wanted:
        errors.append(f"{name} reads {value:#x}, expected {wanted:#x}")
    return value


# last groups of 12 subcarriers at the full input rate

@cocotb.test(timeout_time=120, timeout_unit="ms")
async def probe_ul_back_to_back_partial(dut):
    """At N_PRB 1, 3, 5, 9 and 13 (one group of 12 or 36 subcarriers, last groups of 12) four
    symbols follow each other at one beat per cycle, each first beat in the cycle after the
    tlast of the symbol before. The group after the last one is group 0 of the next symbol, and
    24 beats are enough to prefetch it. At 13 PRBs a missing and a zero-layer group come
    between groups with weights."""
    env = await start(dut)
    errors = []
    slot = 5000
    wanted = {}
    lasts = []
    phases = [(1, [2], [0]), (3, [1], [0]), (5, [2, 1], [0, 1]), (9, [2, 1, 2], [0, 1, 2]),
              (13, [2, 1, 0, 2], [0, 3])]
    for n_prb, layers, sent in phases:
        await env.configure(n_prb=n_prb)
        up = Uplink(env, n_prb, seed=5100 + n_prb)
        up.plan(slot, layers=fit(layers), dmrs=[2])
        await up.program(slot)
        base = env.cycle + 20
        up.data(slot, 2, base)
        up.ce(slot, 2, base + 10, groups=sent)
        # one CE group above the last group, dropped as GROUP
        chan = up.slots[slot]["chans"][(2, 0)]
        env.ce.extend(up.traffic.ce_group(slot, 2, up.groups, chan,
                                          base + 10 + len(sent) * CE_GROUP_CYCLES))
        t = base + (len(sent) + 1) * CE_GROUP_CYCLES + SYMBOL_GAP
        last_subc = SC_PER_PRB * n_prb - 1
        lasts.append((slot, 2, last_subc))
        for symbol in range(3, 7):
            beats = up.data(slot, symbol, t)
            t = beats[-1].at + 1
            lasts.append((slot, symbol, last_subc))
            for group in range(up.groups):
                if not layers[group]:
                    wanted[(slot, symbol, group)] = "zero"
                elif group in sent:
                    wanted[(slot, symbol, group)] = (slot, 0)
                else:
                    wanted[(slot, symbol, group)] = "missing"
        await env.settle()
        slot += 1

    model, report, errors2 = await finish(env)
    errors += errors2
    for occ in model.occurrences:
        if wanted.get((occ.slot, occ.symbol, occ.group)) == (occ.slot, 0) \
                and occ.outcome != "weights":
            errors.append(f"slot {occ.slot} symbol {occ.symbol} group {occ.group}: the model "
                          f"gives '{occ.outcome}' ({occ.reason}), the test needs weights")
    expect_ul(env, wanted, errors)
    if tlast_keys(env) != lasts:
        errors.append(f"tlast on {tlast_keys(env)}, expected {lasts}")
    await registers(env, model, report, ["MISSING_CNT", "UL_FRAMING_CNT", "UL_LENGTH_CNT",
                                         "UL_LONE_CNT", "RETIRE_UL_CNT"], errors)
    for name in ("UL_FRAMING_CNT", "UL_LENGTH_CNT", "UL_LONE_CNT"):
        await reads_as(env, name, 0, errors)
    await ce_drop_counts(env, errors, {"GROUP": len(phases)})
    require(errors)


@cocotb.test(timeout_time=300, timeout_unit="ms")
async def probe_ul_273_back_to_back(dut):
    """Two symbols of 273 PRBs back to back at one beat per cycle after the CE of every group,
    group 67 with no layers, so group 68 (12 subcarriers) follows a zero-layer occurrence and
    group 0 of the second symbol follows group 68 by 24 beats. Every group with layers uses
    its weights."""
    env = await start(dut)
    n_prb = 273
    await env.configure(n_prb=n_prb)
    up = Uplink(env, n_prb, seed=5273)
    layers = fit([2, 1] * 35)[:up.groups]
    layers[67] = 0
    slot = 5273
    up.plan(slot, layers=layers, dmrs=[0])
    await up.program(slot)
    base = env.cycle + 20
    up.data(slot, 0, base)
    groups = [group for group in range(up.groups) if layers[group]]
    up.ce(slot, 0, base + 10, groups=groups)
    t = base + 10 + len(groups) * CE_GROUP_CYCLES + SYMBOL_GAP
    first = up.data(slot, 1, t)
    up.data(slot, 2, first[-1].at + 1)
    model, report, errors = await finish(env)
    for occ in model.occurrences:
        if occ.symbol in (1, 2) and occ.layers and occ.outcome != "weights":
            errors.append(f"symbol {occ.symbol} group {occ.group}: the model gives "
                          f"'{occ.outcome}' ({occ.reason}), the test needs weights")
    wanted = {}
    for symbol in (1, 2):
        for group in range(up.groups):
            wanted[(slot, symbol, group)] = (slot, 0) if layers[group] else "zero"
    expect_ul(env, wanted, errors)
    last_subc = SC_PER_PRB * n_prb - 1
    if tlast_keys(env) != [(slot, symbol, last_subc) for symbol in range(3)]:
        errors.append(f"tlast on {tlast_keys(env)}")
    sizes = {len(occ.outputs) for occ in model.occurrences if occ.group == up.groups - 1}
    if sizes != {n_prb * SC_PER_PRB - (up.groups - 1) * SC_PER_GROUP}:
        errors.append(f"model: group 68 holds {sizes} subcarriers")
    await registers(env, model, report, ["MISSING_CNT", "UL_FRAMING_CNT", "UL_LENGTH_CNT",
                                         "RETIRE_UL_CNT"], errors)
    # symbol 0 only, one event per group with layers
    await reads_as(env, "MISSING_CNT", len(groups), errors)
    await ce_drop_counts(env, errors, {})
    require(errors)


# the no-stall rule at the full input rate

@cocotb.test(timeout_time=200, timeout_unit="ms")
async def probe_full_rate_ready(dut):
    """Thirteen symbols of a slot back to back on both data streams at their full rates (one
    antenna beat per cycle, one layer beat every two cycles). m_ul_layer_tready is random at 60%
    with 800 cycles low and then 800 cycles high in every second cycle, which holds the FIFO
    at its level while beats enter and leave, and m_dl_ant_tready drops for 300 cycles. Both
    FIFOs fill to well over half and never to their 512 beats. Every output arrives once, in
    order, and nothing is dropped."""
    env = await start(dut, pattern=AlternatingReady(seed=5301, high=0.6))
    n_prb = 8
    await env.configure(n_prb=n_prb, dl_switch=1)
    slot = 5300
    up = Uplink(env, n_prb, seed=5301)
    down = Downlink(env, n_prb, seed=5302)
    entries = up.plan(slot, layers=fit([2, 1]), dmrs=[0])
    down.plan(slot, fit([1, 2]), [0], entries=entries)
    await env.write_alloc(entries)
    base = env.cycle + 20
    up.data(slot, 0, base)
    down.data(slot, 0, base + 1)
    up.ce(slot, 0, base + 10)
    down.ce(slot, 0, base + 10 + up.groups * CE_GROUP_CYCLES)
    t = base + 10 + (up.groups + down.groups) * CE_GROUP_CYCLES + SYMBOL_GAP
    ul_t = dl_t = t
    for symbol in range(1, 14):
        ul_t = up.data(slot, symbol, ul_t)[-1].at + 1
        dl_t = down.data(slot, symbol, dl_t)[-1].at + 2
    env.monitor.pattern.stall(t + 300, t + 1100)
    env.monitor.pattern.windows.append((t + 1100, t + 1900))
    env.dl_monitor.pattern.stall(t + 1500, t + 1800)
    model, report, errors = await finish(env, latency=False, dl_latency=False)
    positions = {(slot, symbol) for symbol in range(1, 14)}
    require_weights(model, positions, errors)
    require_dl(model, positions, errors, version=(slot, 0))
    if report.matched != len(model.expected) or report.gaps:
        errors.append(f"m_ul_layer: {report.matched} of {len(model.expected)} outputs")
    if env.dl_report.matched != len(model.dl_expected) or env.dl_report.gaps:
        errors.append(f"m_dl_ant: {env.dl_report.matched} of {len(model.dl_expected)} beats")

    # beats held in the FIFO and the output register, from the expected output cycles
    depth = {}
    streams = (("m_ul_layer", env.monitor, model.expected, lambda e: e.cycle + UL_LATENCY),
               ("m_dl_ant", env.dl_monitor, model.dl_expected,
                lambda e: e.cycle + DL_LATENCY - 1 + e.half))
    for name, monitor, expected, latency in streams:
        arrivals = sorted(latency(exp) for exp in expected)
        accepted = sorted(beat.cycle for beat in monitor.beats)
        held = peak = 0
        events = sorted([(c, 1) for c in arrivals] + [(c, -1) for c in accepted])
        for _, step in events:
            held += step
            peak = max(peak, held)
        depth[name] = peak
    record("probe_full_rate_ready_peak", depth)
    dut._log.info(f"largest number of beats held: {depth}")
    if depth["m_ul_layer"] < 300 or depth["m_dl_ant"] < 250:
        errors.append(f"test setup: the stalls held only {depth} beats")
    for name in ("FIFO_DROP_CNT", "DL_FIFO_DROP_CNT"):
        await reads_as(env, name, 0, errors)
    status = await env.regs.read("STATUS")
    if status & FIFO_BITS:
        errors.append(f"STATUS {status:#x} reports a FIFO drop")
    await registers(env, model, report, ["MISSING_CNT", "DL_MISSING_CNT", "UL_FRAMING_CNT",
                                         "UL_LENGTH_CNT", "DL_FRAMING_CNT", "DL_OVERFLOW_CNT"],
                    errors)
    require(errors)


# required versions across slots

@cocotb.test(timeout_time=120, timeout_unit="ms")
async def probe_ul_version_expiry(dut):
    """Slot A holds DMRS of group 0 in symbols 2 and 9 and of groups 1 and 2 in symbol 4, with
    the layer count of group 1 written as 31. Slot B has no DMRS of group 0 (and one layer
    where its weights were formed with two), a DMRS of group 1 in symbol 6 whose CE never
    comes, and no layers in group 2. Slot C has layers and no DMRS anywhere. B uses A's last
    versions up to its own DMRS, group 2 of B is zero although A's weights are loaded, and
    every group of C is missing because B, the slot before it, gives no valid version."""
    env = await start(dut)
    n_prb = 12
    await env.configure(n_prb=n_prb)
    a, b, c = 5400, 5401, 5402
    up = Uplink(env, n_prb, seed=5400)
    entries = {
        a: up.plan(a, layers=fit([2, 2, 2]), dmrs=[[2, 9], [4], [4]]),
        b: up.plan(b, layers=fit([1, 2, 0]), dmrs=[[], [6], []]),
        c: up.plan(c, layers=fit([2, 2, 2]), dmrs=[[], [], []]),
    }
    errors = []

    # slot A, with the layer count of group 1 above the build's layers
    await env.write_alloc(entries[a], arm=False)
    clamp = alloc_address(1, 0)
    await env.regs.write_addr(clamp, 31)
    stored = await env.regs.read_addr(clamp)
    if stored != NUM_LAYER:
        errors.append(f"ul_layers written as 31 reads {stored}, expected {NUM_LAYER}")
    await env.regs.write("ALLOC_CTRL", 1)
    t = env.cycle + 20
    first_a = up.data(a, 2, t)[0].at
    up.ce(a, 2, t + 10, groups=[0])
    t += 400
    up.data(a, 4, t)
    up.ce(a, 4, t + 10, groups=[1, 2])
    t += 2 * CE_GROUP_CYCLES + SYMBOL_GAP
    up.data(a, 5, t)
    t += 600
    up.data(a, 9, t)
    up.ce(a, 9, t + 10, groups=[0])
    t += SYMBOL_GAP + 200
    up.data(a, 10, t)
    await env.until(first_a + 4)
    await env.write_alloc(entries[b])

    t = max(t + 600, env.cycle + 20)
    first_b = up.data(b, 0, t)[0].at
    up.data(b, 6, t + 600)
    up.data(b, 7, t + 1200)
    await env.until(first_b + 4)
    await env.write_alloc(entries[c])
    t = max(t + 1800, env.cycle + 20)
    up.data(c, 0, t)
    up.data(c, 1, t + 600)
    model, report, errors2 = await finish(env)
    errors += errors2

    wanted = {(a, 5, 0): (a, 0), (a, 5, 1): (a, 0), (a, 5, 2): (a, 0),
              (a, 10, 0): (a, 1), (a, 10, 1): (a, 0), (a, 10, 2): (a, 0)}
    for symbol in (0, 6):
        wanted.update({(b, symbol, 0): (a, 1), (b, symbol, 1): (a, 0), (b, symbol, 2): "zero"})
    wanted.update({(b, 7, 0): (a, 1), (b, 7, 1): "missing", (b, 7, 2): "zero"})
    for symbol in (0, 1):
        wanted.update({(c, symbol, group): "missing" for group in range(3)})
    expect_ul(env, wanted, errors)

    # both layers of the weights that group 0 of slot B uses are detected
    for occ in model.occurrences:
        if (occ.slot, occ.group) == (b, 0) and occ.job is not None and occ.outputs:
            if occ.job.layers != 2 or occ.layers != 1:
                errors.append(f"model: slot B group 0 has {occ.layers} layers and weights of "
                              f"{occ.job.layers}")
    second = [beat for beat in env.monitor.beats if beat.key[0] == b
              and beat.key[2] < SC_PER_GROUP and beat.user["side"][1]["gain"]]
    if not second:
        errors.append("slot B group 0: layer 1 of the two-layer weights has no gain")
    await registers(env, model, report, ["MISSING_CNT", "RETIRE_UL_CNT", "SWAP_CNT"], errors)
    await ce_drop_counts(env, errors, {})
    require(errors)


# a publication that lands inside an occurrence of its own group

@cocotb.test(timeout_time=120, timeout_unit="ms")
async def probe_publish_mid_occurrence(dut):
    """One group (N_PRB 4), so the group after it is itself. In slot A the CE of the second DMRS
    (symbol 7) ends 43 cycles into symbol 7, whose beats come every 24 cycles, and its job
    retires before that occurrence ends. In slot B the CE of the second DMRS (symbol 9) ends
    inside a slow symbol 8, is held, and is released by the first beat of a slow symbol 9.
    Both slow occurrences keep the first version on every subcarrier, and the symbol after
    each uses the second."""
    env = await start(dut)
    n_prb = 4
    await env.configure(n_prb=n_prb)
    a, b = 5500, 5501
    up = Uplink(env, n_prb, seed=5500)
    entries_a = up.plan(a, layers=fit([2]), dmrs=[2, 7])
    entries_b = up.plan(b, layers=fit([2]), dmrs=[3, 9])
    await env.write_alloc(entries_a)
    errors = []
    slow = 24

    t = env.cycle + 20
    first_a = up.data(a, 2, t)[0].at
    up.ce(a, 2, t + 10)
    t += 300 + SYMBOL_GAP
    up.data(a, 6, t)
    t += 400
    slow_a = up.data(a, 7, t, spacing=slow)
    up.ce(a, 7, t + 40)
    read_addr_at(env, slow_a[-1].at - 3, env.regs.address("RETIRE_UL_CNT"))
    t = slow_a[-1].at + 1
    up.data(a, 8, t)
    await env.until(first_a + 4)
    await env.write_alloc(entries_b)

    t = max(t + 600, env.cycle + 20)
    up.data(b, 3, t)
    up.ce(b, 3, t + 10)
    t += 300 + SYMBOL_GAP
    slow_8 = up.data(b, 8, t, spacing=slow)
    held_last = up.ce(b, 9, t + 40)[-1].at
    read_addr_at(env, slow_8[-1].at - 3, env.regs.address("RETIRE_UL_CNT"))
    slow_9 = up.data(b, 9, slow_8[-1].at + 1, spacing=slow)
    up.data(b, 10, slow_9[-1].at + 1)
    model, report, errors2 = await finish(env)
    errors += errors2

    expect_ul(env, {(a, 7, 0): (a, 0), (a, 8, 0): (a, 1), (b, 8, 0): (b, 0), (b, 9, 0): (b, 0),
                    (b, 10, 0): (b, 1)}, errors)
    require_weights(model, {(a, 7), (a, 8), (b, 8), (b, 9), (b, 10)}, errors)
    # RETIRE_UL_CNT at the end of each slow symbol, after slot A's second job retired and
    # while slot B's is held
    retire = env.regs.address("RETIRE_UL_CNT")
    reads = [tr for tr in env.apb_monitor.transfers if not tr["write"] and tr["addr"] == retire]
    if len(reads) != 2:
        errors.append(f"test setup: {len(reads)} reads of RETIRE_UL_CNT")
    else:
        if reads[0]["rdata"] != 2:
            errors.append(f"RETIRE_UL_CNT {reads[0]['rdata']} at the end of slot A symbol 7, the "
                          f"job of symbol 7 must have retired (2)")
        if reads[1]["rdata"] != 3:
            errors.append(f"RETIRE_UL_CNT {reads[1]['rdata']} at the end of slot B symbol 8, the "
                          f"held job of symbol 9 must not have retired (3)")
    # the held job is taken 4 cycles after its last CE beat and retires after its release
    latency = await env.regs.read("WLAT_MAX")
    record("probe_publish_mid_occurrence_wlat_max", latency)
    if latency < slow_9[0].at - held_last - 4:
        errors.append(f"WLAT_MAX {latency}, the held job alone took at least "
                      f"{slow_9[0].at - held_last - 4} cycles")
    await registers(env, model, report, ["MISSING_CNT", "RETIRE_UL_CNT", "TIMEOUT_CNT"], errors)
    require(errors)


# soft reset with weight jobs in flight

@cocotb.test(timeout_time=150, timeout_unit="ms")
async def probe_soft_reset_held_publication(dut):
    """The CE of the second DMRS (symbol 6) comes while the reader is in symbol 2, so both
    commits are held, and a soft reset comes 400 cycles after it with HOLD_TIMEOUT at 3,000.
    The lost commits must neither time out nor retire, and every group is missing until the
    CE of symbol 6, sent again, is published once the reader reaches symbol 6."""
    env = await start(dut)
    n_prb = 8
    timeout = 3000
    await env.configure(n_prb=n_prb, hold_timeout=timeout)
    slot = 5600
    up = Uplink(env, n_prb, seed=5600)
    up.plan(slot, layers=fit([2, 1]), dmrs=[1, 6])
    await up.program(slot)
    errors = []
    retire = env.regs.address("RETIRE_UL_CNT")

    t = env.cycle + 20
    up.data(slot, 1, t)
    up.ce(slot, 1, t + 10)
    t += 10 + 2 * CE_GROUP_CYCLES + SYMBOL_GAP
    up.data(slot, 2, t)
    held = up.ce(slot, 6, t + 300)
    reset_tick = held[-1].at + 400
    read_addr_at(env, reset_tick - 10, retire)
    done = await soft_reset_at(env, reset_tick)

    # well past the time-out that the lost commits would have reached
    t = max(held[-1].at + 2000 + timeout + 1000, env.cycle + 20)
    up.data(slot, 3, t)
    up.ce(slot, 6, t + 300)
    t += 300 + 2 * CE_GROUP_CYCLES + 400
    up.data(slot, 6, t)
    t += SYMBOL_GAP
    up.data(slot, 7, t)
    model, report, errors2 = await finish(env)
    errors += errors2

    wanted = {}
    for group in range(up.groups):
        wanted.update({(slot, 2, group): (slot, 0), (slot, 3, group): "missing",
                       (slot, 6, group): "missing", (slot, 7, group): (slot, 1)})
    expect_ul(env, wanted, errors)
    reads = [tr for tr in env.apb_monitor.transfers if not tr["write"] and tr["addr"] == retire
             and tr["cycle"] < done]
    if [tr["rdata"] for tr in reads] != [2]:
        errors.append(f"RETIRE_UL_CNT before the soft reset {[tr['rdata'] for tr in reads]}, "
                      f"expected [2] with the commits of symbol 6 held")
    # the jobs of symbol 1 and those of symbol 6 sent after the reset
    model_gives(model, "RETIRE_UL_CNT", 2 * up.groups, errors)
    model_gives(model, "TIMEOUT_CNT", 0, errors)
    await reads_as(env, "TIMEOUT_INFO", 0, errors)
    status = await env.regs.read("STATUS")
    if status & TIMEOUT_BIT:
        errors.append(f"STATUS {status:#x} reports a time-out")
    await registers(env, model, report, ["RETIRE_UL_CNT", "TIMEOUT_CNT", "PIVOT_CNT", "WLAT_MAX",
                                         "STATUS", "MISSING_CNT", "SWAP_CNT"], errors)
    await ce_drop_counts(env, errors, {})
    require(errors)


@cocotb.test(timeout_time=150, timeout_unit="ms")
async def probe_soft_reset_jobs_in_flight(dut):
    """Sixteen one-layer CE groups back to back while a DMRS symbol of 64 PRBs streams: the
    first eight take the uplink H slots and the others are dropped as NO_SLOT. A soft reset
    completes 8 cycles after the last one, before any job can retire. Of sixteen new groups
    with other estimates, from the first cycle after the reset, the first eight must find a
    slot, and only their jobs retire and are used."""
    env = await start(dut)
    n_prb = 64
    await env.configure(n_prb=n_prb)
    slot = 5700
    up = Uplink(env, n_prb, seed=5700)
    up.plan(slot, layers=1, dmrs=[0])
    await up.program(slot)
    later = Uplink(env, n_prb, seed=5701)
    later.plan(slot, layers=1, dmrs=[0])
    errors = []

    t = env.cycle + 20
    up.data(slot, 0, t)
    burst = up.ce(slot, 0, t + 10, period=2)
    done = await soft_reset_at(env, burst[-1].at + 5)
    read_addr_at(env, done + 1, env.regs.address("RETIRE_UL_CNT"))
    again = later.ce(slot, 0, done + SOFT_RST_FIRST, period=2)
    if len(burst) != 2 * up.groups or len(again) != 2 * up.groups:
        errors.append("test setup: the bursts do not hold one group of two beats per group")
    up.data(slot, 1, again[-1].at + 3600)
    model, report, errors2 = await finish(env)
    errors += errors2

    kept = range(UL_H_SLOTS)
    for occ in model.occurrences:
        wanted = "weights" if occ.group in kept else "missing"
        if (occ.slot, occ.symbol) == (slot, 1) and occ.outcome != wanted:
            errors.append(f"model: group {occ.group} of symbol 1 '{occ.outcome}', the rules "
                          f"give '{wanted}'")
    expect_ul(env, {(slot, 1, group): (slot, 0) if group in kept else "missing"
                    for group in range(up.groups)}, errors)
    reads = [tr["rdata"] for tr in env.apb_monitor.transfers
             if not tr["write"] and tr["addr"] == env.regs.address("RETIRE_UL_CNT")]
    if reads[:1] != [0]:
        errors.append(f"RETIRE_UL_CNT {reads[:1]} right after the soft reset, expected 0")
    model_gives(model, "RETIRE_UL_CNT", len(kept), errors)
    drops = 2 * (up.groups - len(kept))
    if model.ce_drop_range(0, "NO_SLOT") != (drops, drops):
        errors.append(f"model: NO_SLOT drops {model.ce_drop_range(0, 'NO_SLOT')}, the rules give "
                      f"{drops}")
    await ce_drop_counts(env, errors, {"NO_SLOT": drops})
    await registers(env, model, report, ["RETIRE_UL_CNT", "PIVOT_CNT", "WLAT_MAX", "STATUS",
                                         "MISSING_CNT", "UL_FRAMING_CNT"], errors)
    require(errors)


# accuracy with users 20 dB apart

@cocotb.test(timeout_time=120, timeout_unit="ms")
async def probe_accuracy_spread(dut):
    """Sixteen groups of two users 20 dB apart, Rayleigh and line of sight, with the strong
    user at 0 and at 30 dB SNR. The detected layers of every group are within -40 dB of the
    float64 MMSE reference, because at 16 groups the 99% rule leaves no group out."""
    env = await start(dut)
    n_prb = 64
    await env.configure(n_prb=n_prb)
    slot = 5800
    up = Uplink(env, n_prb, seed=5800)
    classes = [(kind, snr) for kind in ("rayleigh_spread", "los_spread") for snr in (0.0, 30.0)]
    kinds = [classes[group % len(classes)][0] for group in range(up.groups)]
    entries = up.plan(slot, layers=NUM_LAYER, dmrs=[0], kinds=kinds)
    for group in range(up.groups):
        kind, snr = classes[group % len(classes)]
        chan = up.traffic.channel(NUM_LAYER, (slot, group, kind, snr), kind=kind, snr_db=snr)
        up.slots[slot]["chans"][(0, group)] = chan
        entries[group]["ul_nvar"] = chan.nvar
    await up.program(slot)
    t = env.cycle + 20
    up.data(slot, 0, t)
    up.ce(slot, 0, t + 10)
    up.data(slot, 1, t + 10 + up.groups * CE_GROUP_CYCLES + SYMBOL_GAP)
    model, report, errors = await finish(env)
    require_weights(model, {(slot, 1)}, errors)
    results = ul_error_vectors(env, model, up, slot, 0, 1, errors)
    dut._log.info(f"error vector per group (worst layer, dB): {results}")
    record("probe_accuracy_spread_db", results)
    if len(results) != up.groups:
        errors.append(f"{len(results)} of {up.groups} groups measured")
    require(errors)


# tlast on a half-0 beat

@cocotb.test(timeout_time=60, timeout_unit="ms")
async def probe_ul_tlast_on_half0(dut):
    """Symbol 1 carries tlast on the half 0 of its last subcarrier, and symbol 2 follows its
    half 1 at once. The last pair still gives an output, without tlast, the half 1 and the
    first beat of symbol 2 are framing errors, and symbol 1 is one beat short."""
    env = await start(dut)
    n_prb = 4
    await env.configure(n_prb=n_prb)
    slot = 5900
    up = Uplink(env, n_prb, seed=5900)
    up.plan(slot, layers=fit([2]), dmrs=[0])
    await up.program(slot)
    errors = []
    t = env.cycle + 20
    up.data(slot, 0, t)
    up.ce(slot, 0, t + 10)
    t += 10 + CE_GROUP_CYCLES + SYMBOL_GAP
    beats = up.data(slot, 1, t, last_on_end=False, send=False)
    beats[-2].last = True
    env.ul.extend(beats)
    following = up.data(slot, 2, beats[-1].at + 1)
    up.data(slot, 3, following[-1].at + 400)
    model, report, errors2 = await finish(env)
    errors += errors2

    last_subc = SC_PER_PRB * n_prb - 1
    outputs = [beat.key for beat in env.monitor.beats if beat.key[:2] == (slot, 1)]
    if outputs != [(slot, 1, subc) for subc in range(last_subc + 1)]:
        errors.append(f"symbol 1 gave {len(outputs)} outputs, expected {last_subc + 1}")
    wanted = [(slot, symbol, last_subc) for symbol in (0, 2, 3)]
    if tlast_keys(env) != wanted:
        errors.append(f"tlast on {tlast_keys(env)}, expected {wanted}")
    expect_ul(env, {(slot, symbol, 0): (slot, 0) for symbol in (1, 2, 3)}, errors)
    await reads_as(env, "UL_FRAMING_CNT", 2, errors)
    await reads_as(env, "UL_LENGTH_CNT", 1, errors)
    await reads_as(env, "UL_LONE_CNT", 0, errors)
    await registers(env, model, report, ["UL_FRAMING_CNT", "UL_LENGTH_CNT", "UL_LONE_CNT",
                                         "MISSING_CNT", "STATUS"], errors)
    require(errors)


# register access types while traffic runs

@cocotb.test(timeout_time=80, timeout_unit="ms")
async def probe_register_writes_in_traffic(dut):
    """Four symbols at one beat per cycle, each with one beat of subcarrier 200 after
    subcarrier 20 (a framing error that the length counts). Between those events the test
    writes CTRL with every reserved bit and an N_PRB of 511, DL_SWITCH with a field of 0, all
    ones to IRQ_EN and to every read-only register, STATUS and UL_FRAMING_CNT with no strobe,
    the reserved bits of STATUS, one STATUS bit and UL_FRAMING_CNT with one strobe. The stream
    keeps its N_PRB, read-only registers keep their values, and only the last two writes clear
    anything."""
    env = await start(dut)
    n_prb = 8
    await env.configure(n_prb=n_prb)
    slot = 6100
    up = Uplink(env, n_prb, seed=6100)
    up.plan(slot, layers=fit([2, 1]), dmrs=[0])
    await up.program(slot)
    errors = []
    address = env.regs.address
    status_addr = address("STATUS")
    framing_addr = address("UL_FRAMING_CNT")

    t = env.cycle + 20
    up.data(slot, 0, t)
    up.ce(slot, 0, t + 10)
    t += 10 + 2 * CE_GROUP_CYCLES + SYMBOL_GAP
    starts = []
    for symbol in range(1, 5):
        beats = up.data(slot, symbol, t, send=False)
        stray = Beat(0, ul_user(slot, symbol, 200, 0), False, beats[42].at)
        env.ul.send(stray)
        env.ul.extend(beats)
        starts.append(t)
        t = beats[-1].at + 200

    writes = {
        1: [(address("CTRL"), 0xFFFFFFFD, 0xF), (address("DL_SWITCH"), 0xFFFFFFF0, 0xF),
            (address("IRQ_EN"), 0xFFFFFFFF, 0xF)]
        + [(REGISTERS[name][0], 0xFFFFFFFF, 0xF) for name in READ_ONLY],
        2: [(status_addr, 0, 0xF), (status_addr, 0xFFFFFFFF, 0), (status_addr, 0xFFFC0000, 0xF),
            (status_addr, TIMEOUT_BIT, 0xF), (framing_addr, 0xFFFFFFFF, 0)],
        3: [(status_addr, 1 << STATUS_BITS.index("UL_FRAMING"), 0x1), (framing_addr, 0, 0x8)],
    }
    for index, batch in writes.items():
        tick = starts[index - 1] + 90
        for addr, value, strb in batch:
            write_at(env, tick, addr, value, strb)
            tick += 4
        if index >= 2:
            read_addr_at(env, tick, status_addr)
            read_addr_at(env, tick + 4, framing_addr)
    model, report, errors2 = await finish(env)
    errors += errors2

    require_weights(model, {(slot, symbol) for symbol in range(1, 5)}, errors)
    reads = [tr for tr in env.apb_monitor.transfers if not tr["write"]
             and tr["addr"] in (status_addr, framing_addr) and tr["cycle"] < t]
    framing_bit = 1 << STATUS_BITS.index("UL_FRAMING")
    values = [(tr["addr"], tr["rdata"]) for tr in reads]
    if len(values) != 4:
        errors.append(f"test setup: reads in traffic {values}")
    else:
        if not values[0][1] & framing_bit or values[1][1] != 2:
            errors.append(f"after the writes that clear nothing: STATUS {values[0][1]:#x}, "
                          f"UL_FRAMING_CNT {values[1][1]}, expected bit 1 set and 2")
        if values[2][1] & framing_bit or values[3][1] != 0:
            errors.append(f"after the clears: STATUS {values[2][1]:#x}, UL_FRAMING_CNT "
                          f"{values[3][1]}, expected bit 1 clear and 0")
    await reads_as(env, "CTRL", n_prb << 16 | 1, errors)
    await reads_as(env, "DL_SWITCH", 4, errors)
    await reads_as(env, "IRQ_EN", (1 << len(STATUS_BITS)) - 1, errors)
    for name in READ_ONLY:
        if name == "IRQ_PENDING":
            continue
        await reads_as(env, name, REGISTERS[name][1], errors)
    await reads_as(env, "HWCFG", HWCFG[NUM_ANT], errors)
    # symbol 4 only, after the clear
    await reads_as(env, "UL_FRAMING_CNT", 1, errors)
    await reads_as(env, "UL_LENGTH_CNT", 4, errors)
    await registers(env, model, report, ["CTRL", "DL_SWITCH", "IRQ_EN", "STATUS", "IRQ_PENDING",
                                         "UL_FRAMING_CNT", "UL_LENGTH_CNT", "MISSING_CNT"],
                    errors)
    status, _ = expected_status(model, report, env.dl_report)
    if not status or not int(dut.irq.value):
        errors.append(f"irq {int(dut.irq.value)} with every STATUS bit enabled and STATUS "
                      f"{status:#x} expected")
    require(errors)


# allocation fields of the job's own slot

def scaled(word, factor):
    return ufloat16_encode(ufloat16_decode(word) * factor)


@cocotb.test(timeout_time=120, timeout_unit="ms")
async def probe_alloc_fields_per_slot(dut):
    """Slots A and B carry the same channel estimates in both directions, with ul_nvar and
    dl_reg 8 times larger in B. The CE of A's DMRS and SRS in symbol 13 arrives after B has
    opened and must use A's fields, and the CE of B's symbol 2 uses B's. DL_SWITCH is 1, so
    symbol 1 of B uses A's weights and symbol 3 those of B in both directions."""
    env = await start(dut)
    n_prb = 8
    await env.configure(n_prb=n_prb, dl_switch=1)
    a, b = 6200, 6201
    up = Uplink(env, n_prb, seed=6200)
    down = Downlink(env, n_prb, seed=6201)
    entries = {}
    for slot, symbol in ((a, 13), (b, 2)):
        entries[slot] = up.plan(slot, layers=fit([2, 1]), dmrs=[symbol])
        down.plan(slot, fit([1, 2]), [symbol], entries=entries[slot])
    for group in range(up.groups):
        up.slots[b]["chans"][(2, group)] = up.slots[a]["chans"][(13, group)]
        down.slots[b]["chans"][(2, group)] = down.slots[a]["chans"][(13, group)]
        first, second = entries[a][group], entries[b][group]
        second["ul_nvar"] = scaled(first["ul_nvar"], 8)
        second["dl_reg"] = scaled(first["dl_reg"], 8)
    await env.write_alloc(entries[a])
    errors = []

    t = env.cycle + 20
    opened = up.data(a, 12, t)[0].at
    down.data(a, 12, t + 1)
    up.data(a, 13, t + 400)
    down.data(a, 13, t + 401)
    await env.until(opened + 4)
    await env.write_alloc(entries[b])

    # B opens before the CE of A's symbol 13
    t = max(t + 800, env.cycle + 20)
    up.data(b, 0, t)
    down.data(b, 0, t + 1)
    up.ce(a, 13, t + 300)
    down.ce(a, 13, t + 300 + up.groups * CE_GROUP_CYCLES)
    t += 300 + (up.groups + down.groups) * CE_GROUP_CYCLES + SYMBOL_GAP
    up.data(b, 1, t)
    down.data(b, 1, t + 1)
    t += 400
    up.data(b, 2, t)
    down.data(b, 2, t + 1)
    up.ce(b, 2, t + 300)
    down.ce(b, 2, t + 300 + up.groups * CE_GROUP_CYCLES)
    t += 300 + (up.groups + down.groups) * CE_GROUP_CYCLES + SYMBOL_GAP
    up.data(b, 3, t)
    down.data(b, 3, t + 1)
    model, report, errors2 = await finish(env)
    errors += errors2

    require_weights(model, {(b, 1), (b, 3)}, errors)
    require_dl(model, {(b, 1)}, errors, version=(a, 13))
    require_dl(model, {(b, 3)}, errors, version=(b, 2))
    wanted = {}
    for group in range(up.groups):
        wanted.update({(b, 1, group): (a, 0), (b, 3, group): (b, 0)})
    expect_ul(env, wanted, errors)
    seen = dl_seen(env)
    for group in range(down.groups):
        for symbol, version in ((1, (a, 13)), (3, (b, 2))):
            if seen.get((b, symbol, group)) != {version}:
                errors.append(f"downlink slot B symbol {symbol} group {group}: "
                              f"{seen.get((b, symbol, group))}, expected {version}")

    # the fields must change the weights, or the probe shows nothing
    for jobs, name in ((model.jobs, "uplink"), (model.dl_jobs, "downlink")):
        rows = {}
        for job in jobs:
            slot = job.version.slot if name == "uplink" else job.tag[0]
            rows.setdefault(job.group, {})[slot] = job.result["rows"]
        for group, by_slot in rows.items():
            if len(by_slot) != 2 or all(
                    np.array_equal(x, y) for x, y in zip(by_slot[a], by_slot[b])):
                errors.append(f"test setup: {name} group {group} has the same weights in both "
                              f"slots")
    await registers(env, model, report, ["MISSING_CNT", "DL_MISSING_CNT", "RETIRE_UL_CNT",
                                         "RETIRE_DL_CNT", "SWAP_CNT"], errors)
    await ce_drop_counts(env, errors, {}, {})
    require(errors)


# channel estimates of one slot out of symbol order

@cocotb.test(timeout_time=80, timeout_unit="ms")
async def probe_ul_ce_out_of_order(dut):
    """DMRS in symbols 2 and 7, and the CE of symbol 7 comes first, so symbol 8 uses version
    (n, 1). The CE of symbol 2 for group 0 then comes after symbol 8 and is published at once,
    because the reader has passed symbol 2. It replaces the one version that the bank keeps for
    the group, so group 0 of symbol 9 is missing while group 1 keeps (n, 1), until the CE of
    symbol 7 is sent again."""
    env = await start(dut)
    n_prb = 8
    await env.configure(n_prb=n_prb)
    slot = 6300
    up = Uplink(env, n_prb, seed=6300)
    up.plan(slot, layers=fit([2, 1]), dmrs=[2, 7])
    await up.program(slot)
    errors = []

    t = env.cycle + 20
    up.data(slot, 2, t)
    t += 400
    up.data(slot, 7, t)
    up.ce(slot, 7, t + 10)
    t += 10 + 2 * CE_GROUP_CYCLES + SYMBOL_GAP
    up.data(slot, 8, t)
    late = up.ce(slot, 2, t + 300, groups=[0])
    t = late[-1].at + SYMBOL_GAP
    up.data(slot, 9, t)
    again = up.ce(slot, 7, t + 300, groups=[0])
    up.data(slot, 10, again[-1].at + SYMBOL_GAP)
    model, report, errors2 = await finish(env)
    errors += errors2

    wanted = {(slot, 2, 0): "missing", (slot, 2, 1): "missing",
              (slot, 7, 0): "missing", (slot, 7, 1): "missing",
              (slot, 8, 0): (slot, 1), (slot, 8, 1): (slot, 1),
              (slot, 9, 0): "missing", (slot, 9, 1): (slot, 1),
              (slot, 10, 0): (slot, 1), (slot, 10, 1): (slot, 1)}
    expect_ul(env, wanted, errors)

    # group 0 was published again after the version that symbol 9 needs, so the loaded rule
    # leaves it open
    rules = {key: "missing" if rule == "missing" else "weights" for key, rule in wanted.items()}
    rules[(slot, 9, 0)] = "either"
    for occ in model.occurrences:
        rule = rules.get((occ.slot, occ.symbol, occ.group))
        if rule is not None and occ.outcome != rule:
            errors.append(f"symbol {occ.symbol} group {occ.group}: the model gives "
                          f"'{occ.outcome}' ({occ.reason}), the rules give {rule}")
    await reads_as(env, "RETIRE_UL_CNT", 4, errors)
    await reads_as(env, "MISSING_CNT", 5, errors)
    await registers(env, model, report, ["MISSING_CNT", "RETIRE_UL_CNT", "TIMEOUT_CNT"], errors)
    await ce_drop_counts(env, errors, {})
    require(errors)


# MISSING_CNT around the soft reset

@cocotb.test(timeout_time=120, timeout_unit="ms")
async def probe_missing_count_soft_reset(dut):
    """No DMRS, so groups 0 and 1 are missing and group 2 has no layers. A soft reset completes
    60 cycles into group 0 of symbol 1, which resumes after it as a new occurrence; 8 cycles after
    the first beat of symbol 2 (counted); 4 cycles after that of symbol 4 (open); and in the
    cycle of the first beat of symbol 6, whose beats are ignored. Whole symbols 3, 5 and 7 follow
    the cut ones, so that every reset has outputs after it. The rules give 10 or 11 missing
    occurrences."""
    env = await start(dut)
    n_prb = 12
    await env.configure(n_prb=n_prb)
    slot = 6000
    up = Uplink(env, n_prb, seed=6000)
    up.plan(slot, layers=fit([1, 2, 0]), dmrs=[[]] * 3)
    await up.program(slot)
    errors = []
    resets = []

    async def cut(symbol, at, subcarriers, offset):
        """Beats of a few subcarriers from at, and a soft reset completing offset cycles after
        the first of them."""
        beats = up.data(slot, symbol, at, subcarriers=subcarriers, last_on_end=False)
        done = await soft_reset_at(env, at + offset - 3)
        resets.append((beats[0].at, done))
        return done

    done = await cut(1, env.cycle + 20, list(range(20)), 60)
    rest = up.data(slot, 1, done + SOFT_RST_FIRST, subcarriers=list(range(20, 12 * n_prb)))
    for symbol, offset in ((2, 8), (4, 4), (6, 0)):
        done = await cut(symbol, rest[-1].at + 100, list(range(4)), offset)
        rest = up.data(slot, symbol + 1, done + SOFT_RST_FIRST + 50)
    model, report, errors2 = await finish(env)
    errors += errors2

    completed = [transfer["cycle"] for transfer in env.apb_monitor.writes
                 if transfer["addr"] == env.regs.address("CTRL") and transfer["wdata"] & 2]
    planned = [done for _, done in resets]
    if completed != planned:
        errors.append(f"test setup: soft resets complete at {completed}, planned {planned}")
    wanted = (10, 11)
    if model.register_range("MISSING_CNT") != wanted:
        errors.append(f"model: MISSING_CNT {model.register_range('MISSING_CNT')}, the rules "
                      f"give {wanted}")
    value = await env.regs.read("MISSING_CNT")
    if not wanted[0] <= value <= wanted[1]:
        errors.append(f"MISSING_CNT reads {value}, the rules give {wanted[0]} or {wanted[1]}")
    record("probe_missing_count_soft_reset", value)
    expect_ul(env, {(slot, symbol, group): ("missing", "missing", "zero")[group]
                    for symbol in (1, 3, 5, 7) for group in range(3)}, errors)
    await registers(env, model, report, ["MISSING_CNT", "STATUS"], errors)
    require(errors)


# PIVOT_INFO and TIMEOUT_INFO

@cocotb.test(timeout_time=120, timeout_unit="ms")
async def probe_pivot_timeout_capture(dut):
    """PIVOT_INFO after a flagged uplink job of group 1 and then a flagged downlink job of group
    0, TIMEOUT_INFO after the held commit of group 1's second DMRS times out, both kept when a
    flagged job is lost in a soft reset, and both 0 after rst_n."""
    env = await start(dut)
    n_prb = 8
    await env.configure(n_prb=n_prb)
    errors = []
    names = ["PIVOT_INFO", "TIMEOUT_INFO", "PIVOT_CNT", "TIMEOUT_CNT"]

    async def check(what, pivot, timeout):
        model, report, errors2 = await finish(env)
        errors.extend(f"{what}: {error}" for error in errors2)
        for name, wanted in (("PIVOT_INFO", pivot), ("TIMEOUT_INFO", timeout)):
            value = await env.regs.read(name)
            if value != wanted:
                errors.append(f"{what}: {name} reads {value:#x}, the rules give {wanted:#x}")
            if model.register_choices(name) != {wanted}:
                errors.append(f"{what}: model {name} {sorted(model.register_choices(name))}, the "
                              f"rules give {wanted:#x}")
        found = []
        await registers(env, model, report, names, found)
        errors.extend(f"{what}: {error}" for error in found)
        return model

    # flagged uplink job of group 1
    slot = 6100
    up = Uplink(env, n_prb, seed=6100)
    up.plan(slot, layers=fit([2, 2]), dmrs=[1], kinds=["rayleigh", "rank_deficient"])
    await up.program(slot)
    base = env.cycle + 20
    up.data(slot, 1, base)
    up.ce(slot, 1, base + 10)
    up.data(slot, 2, base + 2 * CE_GROUP_CYCLES + SYMBOL_GAP)
    model = await check("uplink pivot", 0x0001, 0)
    if [job.group for job in model.jobs if job.result["pivot_flag"]] != [1]:
        errors.append("test setup: the model does not flag group 1 alone")

    # flagged downlink job of group 0
    slot = 6101
    up, down = await plan_slot(env, n_prb, slot, fit([2, 2]), [3], seed=6101,
                               kinds=["rank_deficient", "rayleigh"])
    base = env.cycle + 20
    open_slot(up, slot, base)
    down.ce(slot, 3, base + 60)
    await env.until(base + 60 + 2 * CE_GROUP_CYCLES + SYMBOL_GAP)
    await check("downlink pivot", 0x8000, 0)

    # the commit of group 1's second DMRS waits for the reader, which comes after the time-out
    await env.regs.write("HOLD_TIMEOUT", 200)
    slot = 6102
    up = Uplink(env, n_prb, seed=6102)
    up.plan(slot, layers=fit([2, 2]), dmrs=[1, 3])
    await up.program(slot)
    base = env.cycle + 20
    up.data(slot, 1, base)
    up.ce(slot, 1, base + 10)
    held = up.ce(slot, 3, base + 10 + 2 * CE_GROUP_CYCLES + 400, groups=[1])
    reader = up.data(slot, 3, held[-1].at + 3000)
    up.data(slot, 4, reader[-1].at + 200)
    await check("hold time-out", 0x8000, 1)

    # a flagged job lost in a soft reset loads nothing
    await env.regs.write("HOLD_TIMEOUT", 0xFFFFFF)
    slot = 6103
    up = Uplink(env, n_prb, seed=6103)
    up.plan(slot, layers=fit([2, 2]), dmrs=[1], kinds=["rank_deficient", "rank_deficient"])
    await up.program(slot)
    base = env.cycle + 20
    up.data(slot, 0, base, subcarriers=list(range(4)))
    # two CE groups back to back, and the reset 2 cycles after the last beat
    # The groups start after the four outputs of symbol 0 have left, because the reset would
    # otherwise flush them and the scoreboard counts a flushed tail as lost.
    lost = up.ce(slot, 1, base + UL_LATENCY + 10, period=2 * fit([2])[0])
    done = await soft_reset_at(env, lost[-1].at - 1)
    await env.until(done + 3000)
    await check("soft reset", 0x8000, 1)

    # rst_n clears both
    low = env.cycle + 1
    env.reset.schedule(low, 0)
    env.reset.schedule(low + 8, 1)
    await env.until(low + 12)
    await check("rst_n", 0, 0)
    require(errors)
