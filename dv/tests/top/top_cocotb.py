import dataclasses
import inspect
import json
import os
import random
from pathlib import Path

import cocotb
import numpy as np

from olm_model import reference, structs
from olm_model.formats import ufloat16_encode
from olm_model.structs import (MAX_GROUP, MAX_PRB, NUM_LAYER, OUT_FIFO_DEPTH, PRB_PER_GROUP,
                               SC_PER_PRB)
from olm_model.top import (CE_CAUSES, DL_LATENCY, H_SLOTS, RANGED, SOFT_RST_CYCLES,
                           STATUS_BITS, UL_LATENCY)

from tb.drivers import Beat
from tb.env import TopEnv
from tb.monitor import ReadyPattern
from tb.scenario import Uplink, mask_of
from tb.scoreboard import MAX_LATENCY
from tb.streams import unpack_samples

SYMBOL_GAP = 2600
OUT_UNIT = 2.0 ** 10
MEASURED = Path(os.environ.get("OLM_MEASURED", "measured.json"))
CURRENT = {}


def fit(layers):
    """Layer counts of a plan, none above the layers of the configuration."""
    return [min(count, NUM_LAYER) for count in layers]


def record(name, value):
    data = json.loads(MEASURED.read_text()) if MEASURED.exists() else {}
    data[name] = value
    MEASURED.write_text(json.dumps(data, indent=1, sort_keys=True))


async def start(dut, pattern=None, limit=400_000, dl_pattern=None):
    env = TopEnv(dut, pattern, limit, dl_pattern)
    env.name = inspect.stack()[1].function
    CURRENT["env"] = env
    await env.start()
    await env.power_on()
    return env


async def finish(env, fifo_gaps=0, latency=True, quiet=150, wait=0, dl_fifo_gaps=0,
                 dl_latency=True):
    """Settles, replays the run in the model and scores every output of both streams."""
    await env.settle(quiet)
    if wait:
        await env.cycles(wait)
    model, report = env.score(fifo_gaps, dl_fifo_gaps=dl_fifo_gaps)
    dl = env.dl_report
    log = env.dut._log
    log.info(f"outputs {report.matched}, occurrences {dict(report.outcomes)}, "
             f"latencies {dict(report.latencies)}, gaps {[(g.start, g.size) for g in report.gaps]}")
    if model.dl_expected or dl.matched:
        log.info(f"m_dl_ant beats {dl.matched} of {len(model.dl_expected)}, versions "
                 f"{dict(dl.versions)}, latencies half 0 {dict(dl.latencies[0])} half 1 "
                 f"{dict(dl.latencies[1])}, gaps {[(g.start, g.size) for g in dl.gaps]}")
    errors = list(report.errors) + list(dl.errors) + env.protocol_errors()
    for part in (report, dl):
        if part.error_count > len(part.errors):
            errors.append(f"... {part.error_count - len(part.errors)} more scoreboard errors")
    if dl_latency:
        errors += dl_latency_errors(dl)
    if model.dl_expected and dl.matched == 0:
        errors.append("no m_dl_ant beat seen")
    if latency and report.latencies:
        values = sorted(report.latencies)
        if len(values) != 1 or values[0] > MAX_LATENCY or values[0] != UL_LATENCY:
            errors.append(f"latency not constant, above {MAX_LATENCY} or other than the "
                          f"specified {UL_LATENCY}: {dict(report.latencies)}")
    if report.matched == 0 and model.expected:
        errors.append("no output beat seen")
    return model, report, errors


def dl_latency_errors(dl):
    """Half 1 follows its layer beat by the specified latency and half 0 by one cycle less, at
    every output, which also keeps both within 48."""
    errors = []
    if not dl.latencies[1]:
        return errors
    for half in (0, 1):
        wanted = DL_LATENCY - 1 + half
        if set(dl.latencies[half]) != {wanted} or wanted > MAX_LATENCY:
            errors.append(f"m_dl_ant half {half} latencies {dict(dl.latencies[half])}, specified "
                          f"{wanted} at every beat")
    record("dl_latency", sorted(dl.latencies[1]))
    return errors


def expected_status(model, report, dl):
    """STATUS from the model and the scoreboards, and the mask of bits that may read either
    way."""
    status, unknown = model.status_bits()
    if not report.missing_occurrences and report.missing_open:
        unknown |= 1 << 6
    status |= (int(report.missing_occurrences > 0) << 6
               | int(report.saturated_layers + report.dropped_saturated > 0) << 10
               | int(any(gap.fifo for gap in report.gaps)) << 9
               | int(dl.missing_occurrences > 0) << 15
               | int(any(gap.fifo for gap in dl.gaps)) << 16
               | int(dl.saturated_layers > 0) << 17)
    return status & ~unknown, unknown


async def registers(env, model, report, names, errors):
    """Reads registers and compares them with the model."""
    dl = env.dl_report
    for name in names:
        value = await env.regs.read(name)
        if name == "DL_MISSING_CNT":
            wanted = dl.missing_occurrences
            if dl.outcomes["open and not seen"]:
                low, high = wanted, wanted + dl.outcomes["open and not seen"]
                if not low <= value <= high:
                    errors.append(f"DL_MISSING_CNT reads {value}, model {low} to {high}")
                continue
        elif name == "DL_SAT_CNT":
            wanted = dl.saturated_layers
            if dl.dropped_open:
                errors.append(f"DL_SAT_CNT: {dl.dropped_open} dropped beats of open occurrences")
        elif name == "DL_FIFO_DROP_CNT":
            wanted = sum(gap.size for gap in dl.gaps if gap.fifo) // 2
        elif name == "MISSING_CNT":
            wanted = report.missing_occurrences
            if report.missing_open:
                high = wanted + report.missing_open
                if not wanted <= value <= high:
                    errors.append(f"MISSING_CNT reads {value}, model {wanted} to {high}")
                continue
        elif name in ("PIVOT_INFO", "TIMEOUT_INFO"):
            choices = model.register_choices(name)
            if value not in choices:
                errors.append(f"{name} reads {value:#x}, model {sorted(map(hex, choices))}")
            continue
        elif name == "UL_SAT_CNT":
            # outputs dropped at a full FIFO count as well
            wanted = report.saturated_layers + report.dropped_saturated
            if report.dropped_open:
                if not wanted <= value <= wanted + report.dropped_open:
                    errors.append(f"UL_SAT_CNT reads {value}, model {wanted} to "
                                  f"{wanted + report.dropped_open}")
                continue
        elif name in RANGED or name in ("DL_PROMOTE_CNT", "DL_CANCEL_CNT"):
            low, high = model.register_range(name)
            if not low <= value <= high:
                errors.append(f"{name} reads {value}, model {low} to {high}")
            continue
        elif name in ("STATUS", "IRQ_PENDING"):
            wanted, unknown = expected_status(model, report, dl)
            if name == "IRQ_PENDING":
                wanted &= model.register("IRQ_EN")
            value &= ~unknown
        else:
            wanted = model.register(name)
        if wanted is None:
            errors.append(f"{name}: the model gives no value to compare with")
        elif value != wanted:
            errors.append(f"{name} reads {value:#x}, model {wanted:#x}")


async def ce_drop_counts(env, errors, wanted, dl_wanted=None):
    """Uplink drops in CE_DROP_CNT and downlink drops in DL_CE_DROP_CNT, per cause."""
    for name, counts in (("CE_DROP_CNT", wanted), ("DL_CE_DROP_CNT", dl_wanted or {})):
        for cause, code in CE_CAUSES.items():
            value = await env.regs.read(name, code)
            if value != counts.get(cause, 0):
                errors.append(f"{name}[{cause}] reads {value}, expected {counts.get(cause, 0)}")


def model_drops(model):
    """The model's drop counts of both directions, as ce_drop_counts takes them."""
    return ({cause: model.ce_drop_counts[code] for cause, code in CE_CAUSES.items()},
            {cause: model.dl_ce_drop_counts[code] for cause, code in CE_CAUSES.items()})


def require(errors):
    env = CURRENT.get("env")
    if errors and env is not None:
        env.dump(MEASURED.parent / f"{env.name}.run.pkl.gz")
    assert not errors, "\n".join(errors)


def require_weights(model, symbols, errors):
    """Every occurrence of the given (slot, symbol) positions must be planned to use weights."""
    for occ in model.occurrences:
        if (occ.slot, occ.symbol) in symbols and occ.outcome != "weights":
            errors.append(f"slot {occ.slot} symbol {occ.symbol} group {occ.group}: the model "
                          f"gives '{occ.outcome}' ({occ.reason}), the test needs weights")


# normal operation

@cocotb.test(timeout_time=20, timeout_unit="ms")
async def smoke(dut):
    env = await start(dut)
    await env.configure(n_prb=8)
    up = Uplink(env, 8, seed=11)
    slot = 100
    up.plan(slot, layers=NUM_LAYER, dmrs=[2])
    await up.program(slot)

    base = env.cycle + 20
    up.data(slot, 0, base)
    up.data(slot, 1, base + 300)
    up.data(slot, 2, base + 600)
    up.ce(slot, 2, base + 620)
    up.data(slot, 3, base + 600 + SYMBOL_GAP)
    up.data(slot, 4, base + 900 + SYMBOL_GAP)
    model, report, errors = await finish(env)
    require_weights(model, {(slot, 3), (slot, 4)}, errors)
    for occ in model.occurrences:
        if occ.symbol <= 2 and occ.outcome != "missing":
            errors.append(f"symbol {occ.symbol} group {occ.group} should be missing")
    await registers(env, model, report, ["MISSING_CNT", "SWAP_CNT", "CARRY_CNT", "STATUS",
                                         "RETIRE_UL_CNT", "UL_FRAMING_CNT", "UL_LENGTH_CNT",
                                         "UL_LONE_CNT", "UL_SAT_CNT"], errors)
    await ce_drop_counts(env, errors, {})
    latency = await env.regs.read("WLAT_MAX")
    record("smoke_wlat_max", latency)
    if not 0 < latency <= 2000:
        errors.append(f"WLAT_MAX {latency}")
    for latency_value in report.latencies:
        record("ul_latency", latency_value)
    require(errors)


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def layer_counts(dut):
    env = await start(dut)
    n_prb = 32
    await env.configure(n_prb=n_prb)
    up = Uplink(env, n_prb, seed=21)
    plans = {200: [1, 9, 2, 10, 3, 11, 4, 12], 201: [NUM_LAYER, 5, 15, 6, 14, 7, 13, 8]}
    base = env.cycle
    for slot, layers in plans.items():
        up.plan(slot, layers=layers, dmrs=[0])
        await up.program(slot)
        base = max(env.cycle + 20, base)
        up.data(slot, 0, base)
        up.ce(slot, 0, base + 20)
        up.data(slot, 1, base + 8 * 190 + SYMBOL_GAP)
        up.data(slot, 2, base + 8 * 190 + SYMBOL_GAP + 800)
        base += 8 * 190 + SYMBOL_GAP + 1700
        await env.until(base - 400)
    model, report, errors = await finish(env)
    require_weights(model, {(200, 1), (200, 2), (201, 1), (201, 2), (201, 0)}, errors)
    seen = {occ.layers for occ in model.occurrences if occ.outcome == "weights"}
    if seen != set(range(1, NUM_LAYER + 1)):
        errors.append(f"layer counts with weights {sorted(seen)}")
    await registers(env, model, report, ["MISSING_CNT", "RETIRE_UL_CNT", "UL_SAT_CNT"], errors)
    await ce_drop_counts(env, errors, {})
    require(errors)


@cocotb.test(timeout_time=30, timeout_unit="ms")
async def rank_deficient(dut):
    env = await start(dut)
    n_prb = 16
    # the first slot runs at the reset threshold, which must flag a duplicated user
    await env.configure(n_prb=n_prb)
    threshold = await env.regs.read("PIVOT")
    up = Uplink(env, n_prb, seed=31)
    kinds = ["rank_deficient", "rayleigh", "rank_deficient", "colocated"]
    up.plan(300, layers=[NUM_LAYER, NUM_LAYER, 4, 8], dmrs=[1], kinds=kinds)
    await up.program(300)
    base = env.cycle + 20
    up.data(300, 1, base)
    up.ce(300, 1, base + 10)
    up.data(300, 2, base + 4 * 190 + SYMBOL_GAP)
    await env.until(base + 4 * 190 + SYMBOL_GAP + 500)

    # second slot with the skip policy: flagged jobs publish nothing
    await env.regs.write("PIVOT", threshold | 1 << 31)
    up.plan(301, layers=[NUM_LAYER, NUM_LAYER, 4, 8], dmrs=[1], kinds=kinds)
    await up.program(301)
    base = env.cycle + 20
    up.data(301, 1, base)
    up.ce(301, 1, base + 10)
    up.data(301, 2, base + 4 * 190 + SYMBOL_GAP)
    model, report, errors = await finish(env, wait=200)

    flagged = [job for job in model.jobs if job.result["pivot_flag"]]
    dut._log.info(f"jobs with a pivot flag: {[(j.version.slot, j.group) for j in flagged]}")
    if not any(job.group == 0 for job in flagged):
        errors.append("the rank-deficient group 0 raised no pivot flag in the model")
    if any(job.group == 1 for job in flagged):
        errors.append("the full-rank group 1 raised a pivot flag in the model")
    require_weights(model, {(300, 2)}, errors)
    if threshold != 1 << 16:
        errors.append(f"PIVOT reads {threshold:#x} after reset, expected 0x10000")
    if not any(job.group == 0 and job.version.slot == 300 for job in flagged):
        errors.append("group 0 was not flagged at the reset threshold")
    status = await env.regs.read("STATUS")
    if not status >> STATUS_BITS.index("PIVOT") & 1:
        errors.append(f"STATUS {status:#x} has no pivot bit")
    if await env.regs.read("PIVOT_CNT") < 1:
        errors.append("PIVOT_CNT did not count the flagged jobs")
    await registers(env, model, report, ["PIVOT_CNT", "MISSING_CNT", "STATUS", "PIVOT_INFO"],
                    errors)
    info = await env.regs.read("PIVOT_INFO")
    if info & 0x7F not in {job.group for job in flagged}:
        errors.append(f"PIVOT_INFO group {info & 0x7F} is not a flagged group")
    require(errors)


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def second_dmrs(dut):
    env = await start(dut)
    n_prb = 12
    await env.configure(n_prb=n_prb)
    up = Uplink(env, n_prb, seed=41)
    slot = 400
    up.plan(slot, layers=[8, NUM_LAYER, 3], dmrs=[2, 7])
    await up.program(slot)
    base = env.cycle + 20
    up.data(slot, 2, base)
    up.ce(slot, 2, base + 10)
    t = base + SYMBOL_GAP + 600
    up.data(slot, 3, t)
    up.data(slot, 6, t + 400)
    # the CE of symbol 7 is complete long before symbol 7's data, so its publication waits
    up.ce(slot, 7, t + 450)
    up.data(slot, 7, t + 450 + SYMBOL_GAP)
    up.data(slot, 8, t + 450 + 2 * SYMBOL_GAP)
    up.data(slot, 9, t + 450 + 2 * SYMBOL_GAP + 400)
    # the next slot starts without an armed table, so the allocation carries over
    up.slots[slot + 1] = up.slots[slot]
    up.data(slot + 1, 0, t + 450 + 2 * SYMBOL_GAP + 800)
    up.data(slot + 1, 1, t + 450 + 2 * SYMBOL_GAP + 1100)
    model, report, errors = await finish(env)
    require_weights(model, {(slot, s) for s in (3, 6, 7, 8, 9)} | {(slot + 1, 0), (slot + 1, 1)},
                    errors)
    for occ in model.occurrences:
        if occ.slot == slot + 1 and occ.version.key() != (slot, 1):
            errors.append(f"model: slot {slot + 1} symbol {occ.symbol} requires {occ.version}")
    for occ in model.occurrences:
        if occ.symbol in (3, 6, 7) and occ.version and occ.version.idx != 0:
            errors.append(f"model: symbol {occ.symbol} requires {occ.version}")
        if occ.symbol in (8, 9) and occ.version and occ.version.idx != 1:
            errors.append(f"model: symbol {occ.symbol} requires {occ.version}")
    await registers(env, model, report, ["MISSING_CNT", "RETIRE_UL_CNT", "CARRY_CNT", "SWAP_CNT",
                                         "STATUS"], errors)
    require(errors)


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def partial_groups(dut):
    env = await start(dut)
    errors = []
    slot = 500
    for n_prb in (5, 6, 7, 1, 13):
        await env.configure(n_prb=n_prb)
        up = Uplink(env, n_prb, seed=n_prb)
        up.plan(slot, layers=[NUM_LAYER, 7, 12, 4][:up.groups] + [5] * max(0, up.groups - 4), dmrs=[3])
        await up.program(slot)
        base = env.cycle + 20
        up.data(slot, 3, base)
        up.ce(slot, 3, base + 10)
        t = base + up.groups * 190 + SYMBOL_GAP
        up.data(slot, 4, t)
        up.data(slot, 5, t + 400)
        await env.settle()
        slot += 1
    model, report, errors = await finish(env)
    require_weights(model, {(s, y) for s in range(500, 505) for y in (4, 5)}, errors)
    await registers(env, model, report, ["MISSING_CNT", "UL_LENGTH_CNT", "UL_FRAMING_CNT"], errors)
    await ce_drop_counts(env, errors, {})
    require(errors)


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def tagging_273(dut):
    env = await start(dut)
    await env.configure(n_prb=273)
    up = Uplink(env, 273, seed=51)
    up.plan(600, layers=2, dmrs=[5])
    await up.program(600)
    base = env.cycle + 20
    up.data(600, 0, base)
    subcarriers = SC_PER_PRB * 273
    up.data(600, 1, base + 2 * subcarriers + 100)
    model, report, errors = await finish(env)
    groups = [occ for occ in model.occurrences if occ.symbol == 0]
    if len(groups) != MAX_GROUP or sum(len(occ.outputs) for occ in groups) != subcarriers:
        errors.append(f"model: {len(groups)} occurrences in symbol 0")
    if len(groups[-1].outputs) != SC_PER_PRB * (273 - PRB_PER_GROUP * (MAX_GROUP - 1)):
        errors.append(f"model: last group holds {len(groups[-1].outputs)} subcarriers")
    last = [beat for beat in env.monitor.beats if beat.last]
    if [beat.key for beat in last] != [(600, 0, subcarriers - 1), (600, 1, subcarriers - 1)]:
        errors.append(f"tlast on {[beat.key for beat in last]}")
    await registers(env, model, report, ["MISSING_CNT", "UL_LENGTH_CNT", "UL_FRAMING_CNT"], errors)
    require(errors)


# backpressure and output overflow

@cocotb.test(timeout_time=60, timeout_unit="ms")
async def output_stall(dut):
    pattern = ReadyPattern()
    env = await start(dut, pattern)
    n_prb = 12
    await env.configure(n_prb=n_prb)
    up = Uplink(env, n_prb, seed=61)
    up.plan(700, layers=fit([16, 12, 16]), dmrs=[0])
    await up.program(700)
    base = env.cycle + 20
    up.data(700, 0, base)
    up.ce(700, 0, base + 10)
    t = base + 3 * 190 + SYMBOL_GAP
    await env.until(t - 10)
    before = len(env.monitor.beats)
    stall_start = env.cycle + 1
    pattern.stall(stall_start, stall_start + 8000)
    for index, symbol in enumerate(range(1, 8)):
        up.data(700, symbol, t + index * 320)
    up.data(700, 8, stall_start + 8000)
    up.data(700, 9, stall_start + 8400)
    await env.until(stall_start + 8000)
    model, report, errors = await finish(env, fifo_gaps=1, latency=False)
    gaps = [gap for gap in report.gaps if not gap.tail]
    if len(gaps) != 1:
        errors.append(f"expected one run of dropped outputs, got {[(g.start, g.size) for g in gaps]}")
    else:
        gap = gaps[0]
        kept = gap.start - before
        if kept != OUT_FIFO_DEPTH:
            errors.append(f"{kept} outputs kept during the stall, expected {OUT_FIFO_DEPTH}")
        first = model.expected[gap.start]
        last = model.expected[gap.stop - 1]
        position = (lambda e: e.slot | e.symbol << 16 | e.subc << 20)
        for name, exp in (("FIFO_FIRST", first), ("FIFO_LAST", last)):
            value = await env.regs.read(name)
            if value != position(exp):
                errors.append(f"{name} {value:#010x}, expected {position(exp):#010x} {exp.key}")
        count = await env.regs.read("FIFO_DROP_CNT")
        if count != gap.size:
            errors.append(f"FIFO_DROP_CNT {count}, expected {gap.size}")
        record("fifo_kept_during_stall", kept)
    status = await env.regs.read("STATUS")
    if not status >> 9 & 1:
        errors.append("STATUS.FIFO_DROP not set")
    require_weights(model, {(700, s) for s in range(1, 10)}, errors)
    require(errors)


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def random_traffic(dut):
    await random_run(dut, seed=71, n_prb=20, pattern=ReadyPattern("random", seed=72, high=0.6))


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def random_traffic_partial(dut):
    await random_run(dut, seed=91, n_prb=7, pattern=ReadyPattern("bursts", on=30, off=45))


@cocotb.test(timeout_time=90, timeout_unit="ms")
async def random_soft_reset(dut):
    await random_run(dut, seed=101, n_prb=33, pattern=ReadyPattern("random", seed=102, high=0.8),
                     slots=4, soft_reset_slot=801)


@cocotb.test(timeout_time=90, timeout_unit="ms")
async def random_long(dut):
    await random_run(dut, seed=111, n_prb=12, pattern=ReadyPattern("random", seed=112, high=0.5),
                     slots=5)


async def random_run(dut, seed, n_prb, pattern, slots=3, soft_reset_slot=None):
    rng = random.Random(seed)
    env = await start(dut, pattern)
    env.name = inspect.stack()[1].function
    await env.configure(n_prb=n_prb)
    up = Uplink(env, n_prb, seed=seed + 2)
    groups = up.groups
    base = env.cycle
    for slot in range(800, 800 + slots):
        layers = fit([rng.choice([0, 1, 2, 4, 8, 11, NUM_LAYER]) for _ in range(groups)])
        layers[rng.randrange(groups)] = 0
        dmrs = [sorted(rng.sample([0, 1, 2, 3], rng.choice([1, 2]))) for _ in range(groups)]
        up.plan(slot, layers=layers, dmrs=dmrs)
        await up.program(slot)
        base = max(base, env.cycle + 20)
        for symbol in range(5):
            at = base + symbol * (groups * 190 + SYMBOL_GAP)
            up.data(slot, symbol, at, spacing=rng.choice([1, 2]))
            carrying = [g for g in range(groups) if symbol in dmrs[g] and layers[g]]
            up.ce(slot, symbol, at + 5, groups=carrying)
        if slot == soft_reset_slot:
            await soft_reset_at(env, base + rng.randrange(5 * (groups * 190 + SYMBOL_GAP)))
        base += 5 * (groups * 190 + SYMBOL_GAP)
        await env.until(base - 300)
    model, report, errors = await finish(env, latency=False)
    for outcome in ("weights", "missing", "zero"):
        if not report.outcomes[outcome]:
            errors.append(f"cover: no occurrence with outcome '{outcome}'")
    if not env.monitor.stall_cycles:
        errors.append("cover: tready never held an offered beat")
    # jobs in flight at a soft reset never retire
    names = ["MISSING_CNT", "SWAP_CNT", "UL_SAT_CNT"]
    if soft_reset_slot is None:
        names.append("RETIRE_UL_CNT")
    await registers(env, model, report, names, errors)
    await ce_drop_counts(env, errors, *model_drops(model))
    require(errors)


@cocotb.test(timeout_time=30, timeout_unit="ms")
async def out_of_range(dut):
    env = await start(dut)
    n_prb = 8
    await env.configure(n_prb=n_prb)
    up = Uplink(env, n_prb, seed=83)
    up.plan(880, layers=[9, NUM_LAYER], dmrs=[0])
    await up.program(880)
    t = await run_slot(env, up, 880, env.cycle + 20, symbols=())

    # beats of subcarrier 100 (at or above 12 N_PRB) between two subcarriers and between the
    # two halves of one, which still pair
    beats = up.data(880, 1, t, send=False)
    extra = up.data(880, 1, t, send=False, subcarriers=[100, 101])
    stream = beats[:30] + extra[:2] + beats[30:61] + extra[2:3] + beats[61:]
    for index, beat in enumerate(stream):
        beat.at = t + index
    env.ul.extend(stream)
    up.data(880, 2, t + 400)
    model, report, errors = await finish(env)
    require_weights(model, {(880, 1), (880, 2)}, errors)
    framing = await env.regs.read("UL_FRAMING_CNT")
    if framing != 3:
        errors.append(f"UL_FRAMING_CNT {framing}, expected 3")
    await registers(env, model, report, ["UL_FRAMING_CNT", "UL_LENGTH_CNT", "UL_LONE_CNT",
                                         "MISSING_CNT"], errors)
    require(errors)


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def no_slot_burst(dut):
    env = await start(dut)
    n_prb = 96
    await env.configure(n_prb=n_prb)
    up = Uplink(env, n_prb, seed=87)
    up.plan(890, layers=1, dmrs=[2])
    await up.program(890)
    base = env.cycle + 20
    up.data(890, 2, base)
    # 24 groups of two beats back to back, far above one group per 190 cycles
    up.ce(890, 2, base + 10, period=2)
    up.data(890, 3, base + 2400 + SYMBOL_GAP)
    up.data(890, 4, base + 2400 + 2 * SYMBOL_GAP)
    model, report, errors = await finish(env, wait=500)
    dropped = await env.regs.read("CE_DROP_CNT", CE_CAUSES["NO_SLOT"])
    retired = await env.regs.read("RETIRE_UL_CNT")
    low, high = model.ce_drop_range(0, "NO_SLOT")
    dut._log.info(f"NO_SLOT drops {dropped} (the model allows {low} to {high}), retired jobs "
                  f"{retired}")
    if dropped + retired != up.groups:
        errors.append(f"{dropped} NO_SLOT drops and {retired} retired jobs for {up.groups} groups")
    if not dropped:
        errors.append("cover: no NO_SLOT drop with 24 groups in 48 cycles and 8 uplink H slots")
    if not low <= dropped <= high:
        errors.append(f"{dropped} NO_SLOT drops, the model allows {low} to {high}")
    if report.outcomes["weights"] == 0:
        errors.append("no occurrence used weights after the burst")
    await ce_drop_counts(env, errors, {"NO_SLOT": dropped})
    await registers(env, model, report, ["MISSING_CNT", "RETIRE_UL_CNT"], errors)
    require(errors)


@cocotb.test(timeout_time=30, timeout_unit="ms")
async def saturation(dut):
    env = await start(dut)
    n_prb = 8
    await env.configure(n_prb=n_prb)
    up = Uplink(env, n_prb, seed=75)
    up.plan(850, layers=[4, 2], dmrs=[0])
    weak = weak_estimates(up, 850)
    await up.program(850)
    base = env.cycle + 20
    up.data(850, 0, base)
    for index, group in enumerate(range(up.groups)):
        env.ce.extend(up.traffic.ce_group(850, 0, group, weak[(0, group)], base + 10 + 190 * index))
    t = base + up.groups * 190 + SYMBOL_GAP
    up.data(850, 1, t)
    model, report, errors = await finish(env)
    require_weights(model, {(850, 1)}, errors)
    if not report.saturated_layers:
        errors.append("cover: no saturated layer")
    await registers(env, model, report, ["UL_SAT_CNT", "STATUS"], errors)
    require(errors)


def weak_estimates(up, slot, factor=64):
    """Channel estimates weaker than the channel of the data, which drive the layers past full
    scale."""
    weak = {}
    for (symbol, group), chan in up.slots[slot]["chans"].items():
        weak[(symbol, group)] = dataclasses.replace(
            chan, h_re=np.floor(chan.h_re / factor + 0.5).astype(np.int64),
            h_im=np.floor(chan.h_im / factor + 0.5).astype(np.int64),
            nvar=ufloat16_encode(chan.noise_var / factor ** 2))
        up.slots[slot]["entries"][group]["ul_nvar"] = weak[(symbol, group)].nvar
    return weak


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def saturation_fifo_drop(dut):
    pattern = ReadyPattern()
    env = await start(dut, pattern)
    n_prb = 8
    await env.configure(n_prb=n_prb)
    up = Uplink(env, n_prb, seed=76)
    slot = 860
    up.plan(slot, layers=[6, 3], dmrs=[0])
    weak = weak_estimates(up, slot)
    await up.program(slot)
    base = env.cycle + 20
    up.data(slot, 0, base)
    for group in range(up.groups):
        env.ce.extend(up.traffic.ce_group(slot, 0, group, weak[(0, group)], base + 10 + 190 * group))
    t = base + up.groups * 190 + SYMBOL_GAP
    await env.until(t - 10)

    # saturating symbols stream into a stalled output until beats are dropped
    stall_start = env.cycle + 1
    pattern.stall(stall_start, stall_start + 6000)
    for index, symbol in enumerate(range(1, 8)):
        up.data(slot, symbol, t + index * 220)
    up.data(slot, 8, stall_start + 6200)
    await env.until(stall_start + 6000)
    model, report, errors = await finish(env, fifo_gaps=1, latency=False)
    require_weights(model, {(slot, s) for s in range(1, 9)}, errors)
    dut._log.info(f"saturated layers: {report.saturated_layers} in accepted outputs, "
                  f"{report.dropped_saturated} in dropped outputs")
    if not [gap for gap in report.gaps if gap.fifo]:
        errors.append("cover: no output dropped at a full FIFO")
    if not report.dropped_saturated:
        errors.append("cover: no saturated layer among the dropped outputs")
    if report.dropped_open:
        errors.append(f"test setup: {report.dropped_open} dropped layers with an open outcome")
    dropped = sum(gap.size for gap in report.gaps if gap.fifo)
    count = await env.regs.read("FIFO_DROP_CNT")
    if count != dropped:
        errors.append(f"FIFO_DROP_CNT {count}, expected {dropped}")
    await registers(env, model, report, ["UL_SAT_CNT", "STATUS", "MISSING_CNT"], errors)
    require(errors)


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def hold_timeout(dut):
    env = await start(dut)
    n_prb = 8
    timeout = 4000
    await env.configure(n_prb=n_prb, hold_timeout=timeout)
    up = Uplink(env, n_prb, seed=77)
    up.plan(870, layers=[8, 5], dmrs=[0, 3])
    await up.program(870)
    t = await run_slot(env, up, 870, env.cycle + 20, symbols=(1,))
    # the CE of symbol 3 comes early and the reader stays before symbol 3 past the timeout
    up.ce(870, 3, t)
    quiet = t + 2 * 190 + 2000 + timeout + 2000
    up.data(870, 3, quiet)
    up.data(870, 4, quiet + 400)
    model, report, errors = await finish(env)
    require_weights(model, {(870, 1), (870, 3)}, errors)
    # group 1 commits behind the held commit of group 0, so its own hold may end in time
    for occ in model.occurrences:
        if (occ.symbol, occ.group) == (4, 0) and occ.outcome != "missing":
            errors.append(f"model: symbol 4 group 0 is {occ.outcome}")
    discarded = await env.regs.read("TIMEOUT_CNT")
    certain, possible = model.timeouts()
    if not certain <= discarded <= possible or not certain:
        errors.append(f"TIMEOUT_CNT {discarded}, model {certain} to {possible}")
    status = await env.regs.read("STATUS")
    if not status >> 8 & 1:
        errors.append("STATUS.TIMEOUT not set")
    info = await env.regs.read("TIMEOUT_INFO")
    if info & 0x7F not in (0, 1):
        errors.append(f"TIMEOUT_INFO {info:#x}")
    await registers(env, model, report, ["MISSING_CNT", "TIMEOUT_INFO"], errors)
    require(errors)


@cocotb.test(timeout_time=30, timeout_unit="ms")
async def enable_mid_symbol(dut):
    env = await start(dut)
    n_prb = 8
    await env.configure(n_prb=n_prb)
    up = Uplink(env, n_prb, seed=79)
    up.plan(860, layers=[NUM_LAYER, 6], dmrs=[0])
    await up.program(860)
    t = await run_slot(env, up, 860, env.cycle + 20, symbols=())

    # ENABLE at 0 for beats t + 40 to t + 59 of symbol 1 (inside group 0), so the first
    # enabled beat after it is a half 0 and the occurrence carries on with its weights
    ctrl = env.regs.map.address("CTRL")
    up.data(860, 1, t)
    env.schedule(t + 36, lambda: env.regs.master.write_nowait(ctrl, n_prb << 16))
    env.schedule(t + 56, lambda: env.regs.master.write_nowait(ctrl, n_prb << 16 | 1))
    up.data(860, 2, t + 400)
    model, report, errors = await finish(env)
    require_weights(model, {(860, 1), (860, 2)}, errors)
    writes = [w["cycle"] for w in env.apb_monitor.writes if w["addr"] == ctrl][-2:]
    if writes != [t + 39, t + 59]:
        errors.append(f"test setup: ENABLE writes completed at {writes}")
    await registers(env, model, report, ["UL_DROP_CNT", "UL_FRAMING_CNT", "UL_LENGTH_CNT",
                                         "UL_LONE_CNT", "MISSING_CNT"], errors)
    require(errors)


# resets

async def run_slot(env, up, slot, base, dmrs_symbol=0, symbols=(1, 2)):
    up.data(slot, dmrs_symbol, base)
    up.ce(slot, dmrs_symbol, base + 10)
    t = base + up.groups * 190 + SYMBOL_GAP
    for index, symbol in enumerate(symbols):
        up.data(slot, symbol, t + index * 500)
    return t + len(symbols) * 500


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def rst_n_mid_traffic(dut):
    env = await start(dut)
    n_prb = 8
    await env.configure(n_prb=n_prb)
    up = Uplink(env, n_prb, seed=81)
    up.plan(900, layers=fit([6, 16]), dmrs=[0])
    await up.program(900)
    end = await run_slot(env, up, 900, env.cycle + 20, symbols=(1, 2, 3))
    symbol3 = end - 500

    # rst_n in mid-symbol while the stream goes on, with an APB read in the first cycle after
    low = symbol3 + 50
    high = low + 6
    env.reset.schedule(low, 0)
    env.reset.schedule(high, 1)
    read_at(env, high, "CTRL")
    await env.until(symbol3 + 260)
    errors = []
    transfer = [t for t in env.apb_monitor.transfers if t["cycle"] > high][0]
    if transfer["cycle"] != high + 3 or transfer["rdata"] != 0x01110000:
        errors.append(f"APB read after rst_n: {transfer}, expected completion at {high + 3} "
                      f"with 0x01110000")

    # beats from the first cycle after the reset on are accepted and dropped, as ENABLE is 0
    dropped = sum(1 for beat in env.ul.sent if beat.cycle >= high + 2)
    drops = await env.regs.read("UL_DROP_CNT")
    if drops != dropped:
        errors.append(f"UL_DROP_CNT {drops} after rst_n, expected {dropped} (beats from the "
                      "second cycle after rst_n rises)")

    await env.configure(n_prb=n_prb)
    up.plan(902, layers=fit([16, 3]), dmrs=[0])
    await up.program(902)
    await run_slot(env, up, 902, env.cycle + 20)
    model, report, errors2 = await finish(env)
    errors += errors2
    require_weights(model, {(902, 1), (902, 2)}, errors)
    await registers(env, model, report, ["MISSING_CNT", "SWAP_CNT", "UL_DROP_CNT"], errors)
    require(errors)


async def soft_reset_at(env, tick):
    """Queues a write of CTRL.SOFT_RST in the given tick, so that it completes at tick + 3."""
    ctrl = env.regs.map.address("CTRL")
    value = (env.n_prb << 16) | 0x3
    env.schedule(tick, lambda: env.regs.master.write_nowait(ctrl, value))
    await env.until(tick + 1)
    return tick + 3


def read_at(env, tick, name):
    address = env.regs.address(name)
    env.schedule(tick, lambda: env.regs.master.read_nowait(address))


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def soft_reset_mid_traffic(dut):
    env = await start(dut)
    n_prb = 8
    env.n_prb = n_prb
    await env.configure(n_prb=n_prb)
    up = Uplink(env, n_prb, seed=91)
    up.plan(1000, layers=fit([16, 9]), dmrs=[0, 6])
    await up.program(1000)
    base = env.cycle + 20
    end = await run_slot(env, up, 1000, base, symbols=(1, 2))
    symbol2 = end - 500
    await env.until(symbol2 - 200)
    swaps_before = await env.regs.read("SWAP_CNT")

    # soft reset while symbol 2 streams at one beat per cycle; the beat in the first cycle after
    # it is the half 0 of subcarrier 41, and an APB read starts its access phase there too
    done = await soft_reset_at(env, symbol2 + 60)
    first = done + SOFT_RST_CYCLES + 1
    read_at(env, first - 2, "SWAP_CNT")
    await env.until(first + 60)
    errors = []
    soft = [t for t in env.apb_monitor.transfers if t["write"] and t["wdata"] & 2]
    if not soft or soft[-1]["cycle"] != done:
        errors.append(f"soft reset write completed at {soft[-1]['cycle'] if soft else None}, "
                      f"expected {done}")
    read = [t for t in env.apb_monitor.transfers if t["cycle"] > done and not t["write"]][0]
    if read["cycle"] != first + 1 or read["rdata"] != swaps_before:
        errors.append(f"APB read after the soft reset: {read}, expected completion at "
                      f"{first + 1} with {swaps_before}")
    if not any(beat.key == (1000, 2, (first - symbol2) // 2) for beat in env.monitor.beats):
        errors.append(f"no output for subcarrier {(first - symbol2) // 2}, whose half 0 came in "
                      "the first cycle after the soft reset")

    # new weights after the soft reset
    up.ce(1000, 6, env.cycle + 200)
    t = env.cycle + 200 + 2 * 190 + SYMBOL_GAP
    up.data(1000, 6, t - SYMBOL_GAP + 500)
    up.data(1000, 7, t)
    model, report, errors2 = await finish(env)
    errors += errors2
    require_weights(model, {(1000, 7), (1000, 1)}, errors)
    for occ in model.occurrences:
        if occ.symbol == 2 and occ.first_cycle > done and occ.outcome != "missing":
            errors.append(f"symbol 2 group {occ.group} after the soft reset is not missing")
        if occ.symbol == 2 and occ.first_cycle < done and occ.outcome != "weights":
            errors.append(f"symbol 2 group {occ.group} before the soft reset has no weights")
    await registers(env, model, report, ["SWAP_CNT", "CARRY_CNT", "MISSING_CNT", "CTRL"], errors)
    require(errors)


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def soft_reset_offered_beat(dut):
    pattern = ReadyPattern()
    env = await start(dut, pattern)
    n_prb = 4
    env.n_prb = n_prb
    await env.configure(n_prb=n_prb)
    up = Uplink(env, n_prb, seed=101)
    up.plan(1100, layers=[NUM_LAYER], dmrs=[0])
    await up.program(1100)
    base = env.cycle + 20
    t = await run_slot(env, up, 1100, base, symbols=(1,))
    stall = t - 400
    pattern.stall(stall, stall + 400)
    await env.wait_for(lambda: int(env.dut.m_ul_layer_tvalid.value) == 1 and env.cycle > stall + 30,
                       5000, "an offered output beat")
    offered = (int(env.dut.m_ul_layer_tdata.value), int(env.dut.m_ul_layer_tuser.value))
    accepted_before = len(env.monitor.beats)
    done = await soft_reset_at(env, env.cycle + 1)
    await env.until(stall + 400 + 5)
    errors = []
    if len(env.monitor.beats) <= accepted_before:
        errors.append("the offered beat was not delivered after the soft reset")
    else:
        beat = env.monitor.beats[accepted_before]
        if beat.data != offered[0]:
            errors.append("the beat delivered after the soft reset is not the one offered")
        if len(env.monitor.beats) != accepted_before + 1:
            errors.append(f"{len(env.monitor.beats) - accepted_before} beats followed the soft "
                          "reset without new input")
    if done > stall + 400:
        errors.append("the soft reset did not happen during the stall")
    up.plan(1101, layers=[4], dmrs=[0])
    await up.program(1101)
    await run_slot(env, up, 1101, env.cycle + 20, symbols=(1,))
    model, report, errors2 = await finish(env, latency=False)
    errors += errors2
    require_weights(model, {(1101, 1)}, errors)
    require(errors)


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def soft_reset_armed(dut):
    env = await start(dut)
    n_prb = 8
    env.n_prb = n_prb
    await env.configure(n_prb=n_prb)
    up = Uplink(env, n_prb, seed=111)
    up.plan(1200, layers=[5, 11], dmrs=[1, 9])
    await up.program(1200)
    base = env.cycle + 20
    up.data(1200, 0, base)
    t = await run_slot(env, up, 1200, base + 300, dmrs_symbol=1, symbols=(2, 3))
    await env.until(t)
    # arm the next slot's table with other layer counts, then reset the datapath mid-slot
    up.plan(1201, layers=[NUM_LAYER, 2], dmrs=[0])
    await up.program(1201)
    done = await soft_reset_at(env, env.cycle + 5)
    await env.until(done + 40)
    errors = []
    armed = await env.regs.read("ALLOC_CTRL")
    if armed != 1:
        errors.append(f"ALLOC_CTRL reads {armed} after the soft reset, expected armed")
    base = env.cycle + 20
    up.data(1200, 9, base)
    up.ce(1200, 9, base + 10)
    up.data(1200, 10, base + 2 * 190 + SYMBOL_GAP)
    await env.settle()
    armed_mid = await env.regs.read("ALLOC_CTRL")
    if armed_mid != 1:
        errors.append("the armed table was swapped in before slot 1201 started")
    t = await run_slot(env, up, 1201, env.cycle + 20, symbols=(1,))
    model, report, errors2 = await finish(env)
    errors += errors2
    require_weights(model, {(1200, 10), (1201, 1)}, errors)
    await registers(env, model, report, ["SWAP_CNT", "ALLOC_CTRL", "MISSING_CNT"], errors)
    await ce_drop_counts(env, errors, {})
    require(errors)


# weight latency and the design review cases

@cocotb.test(timeout_time=90, timeout_unit="ms")
async def weight_latency(dut):
    env = await start(dut)
    n_prb = 48
    await env.configure(n_prb=n_prb)
    up = Uplink(env, n_prb, seed=121)
    groups = up.groups
    period = groups * 192
    errors = []
    base = env.cycle
    for slot in (1300, 1301):
        up.plan(slot, layers=NUM_LAYER, dmrs=[0])
        await up.program(slot)
        base = max(base, env.cycle + 20)
        # data at half load (one beat every two cycles) and CE at one group per 190 cycles
        up.data(slot, 0, base, spacing=2)
        up.ce(slot, 0, base + 40)
        up.data(slot, 1, base + period, spacing=2)
        base += 2 * period + 200
        await env.until(base - 300)
    model, report, errors2 = await finish(env, wait=2500)
    errors += errors2
    require_weights(model, {(1300, 1), (1301, 0), (1301, 1)}, errors)
    missing = [occ for occ in model.occurrences if occ.outcome != "weights"
               and (occ.slot, occ.symbol) != (1300, 0)]
    if missing:
        errors.append(f"{len(missing)} occurrences without weights after the first DMRS")
    latency = await env.regs.read("WLAT_MAX")
    record("wlat_max_cycles", latency)
    dut._log.info(f"WLAT_MAX {latency} cycles")
    if not 0 < latency <= 2000:
        errors.append(f"WLAT_MAX {latency} cycles, target 2000")
    await registers(env, model, report, ["MISSING_CNT", "RETIRE_UL_CNT"], errors)
    await ce_drop_counts(env, errors, {})
    require(errors)


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def review_r2_late_ce(dut):
    env = await start(dut)
    n_prb = 8
    await env.configure(n_prb=n_prb)
    up = Uplink(env, n_prb, seed=131)
    up.plan(1400, layers=[7, 13], dmrs=[13])
    await up.program(1400)
    base = env.cycle + 20
    up.data(1400, 12, base)
    up.data(1400, 13, base + 300)
    await env.settle()
    up.plan(1401, layers=[2, NUM_LAYER], dmrs=[4])
    await up.program(1401)
    base = env.cycle + 20
    up.data(1401, 0, base)
    # the CE of slot 1400 symbol 13 arrives after slot 1401 has started
    up.ce(1400, 13, base + 300)
    up.data(1401, 1, base + 300 + SYMBOL_GAP)
    up.data(1401, 2, base + 700 + SYMBOL_GAP)
    model, report, errors = await finish(env)
    require_weights(model, {(1401, 1), (1401, 2)}, errors)
    for occ in model.occurrences:
        if (occ.slot, occ.symbol) == (1401, 1) and occ.version.key() != (1400, 0):
            errors.append(f"model: slot 1401 symbol 1 requires {occ.version}")
    await ce_drop_counts(env, errors, {})
    await registers(env, model, report, ["RETIRE_UL_CNT", "MISSING_CNT"], errors)
    require(errors)


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def slot_wrap(dut):
    env = await start(dut)
    n_prb = 8
    await env.configure(n_prb=n_prb)
    up = Uplink(env, n_prb, seed=135)
    up.plan(65535, layers=[3, 12], dmrs=[11])
    await up.program(65535)
    base = env.cycle + 20
    up.data(65535, 11, base)
    up.ce(65535, 11, base + 10)
    up.data(65535, 12, base + SYMBOL_GAP + 400)
    await env.settle()
    # slot 0 follows slot 65535, so its data before its own DMRS use version (65535, 0)
    up.plan(0, layers=[3, 12], dmrs=[5])
    await up.program(0)
    base = env.cycle + 20
    up.data(0, 0, base)
    up.data(0, 4, base + 300)
    up.data(0, 5, base + 600)
    up.ce(0, 5, base + 610)
    up.data(0, 6, base + 610 + SYMBOL_GAP)
    model, report, errors = await finish(env)
    require_weights(model, {(65535, 12), (0, 0), (0, 4), (0, 5), (0, 6)}, errors)
    for occ in model.occurrences:
        wanted = (0, 0) if occ.symbol == 6 else (65535, 0)
        if occ.slot == 0 and occ.version.key() != wanted:
            errors.append(f"model: slot 0 symbol {occ.symbol} requires {occ.version}")
    await registers(env, model, report, ["MISSING_CNT", "SWAP_CNT", "RETIRE_UL_CNT"], errors)
    require(errors)


@cocotb.test(timeout_time=90, timeout_unit="ms")
async def review_r4_first_slot(dut):
    env = await start(dut)
    n_prb = 96
    await env.configure(n_prb=n_prb)
    up = Uplink(env, n_prb, seed=141)
    groups = up.groups
    period = groups * 192
    up.plan(1500, layers=NUM_LAYER, dmrs=[2])
    await up.program(1500)
    base = env.cycle + 20
    up.data(1500, 0, base)
    up.data(1500, 1, base + 2400)
    up.data(1500, 2, base + 4800, spacing=2)
    up.ce(1500, 2, base + 4800 + 40)
    up.data(1500, 3, base + 4800 + period, spacing=2)
    model, report, errors = await finish(env, wait=500)
    require_weights(model, {(1500, 3)}, errors)
    latency = await env.regs.read("WLAT_MAX")
    record("r4_wlat_max_cycles", latency)
    if not 0 < latency <= 2000:
        errors.append(f"WLAT_MAX {latency} cycles in the first slot after reset")
    await ce_drop_counts(env, errors, {})
    await registers(env, model, report, ["RETIRE_UL_CNT", "MISSING_CNT"], errors)
    require(errors)


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def review_r5_type_b(dut):
    env = await start(dut)
    n_prb = 8
    await env.configure(n_prb=n_prb)
    up = Uplink(env, n_prb, seed=151)
    up.plan(1600, layers=[4, 10], dmrs=[0])
    await up.program(1600)
    base = env.cycle + 20
    up.data(1600, 0, base)
    up.ce(1600, 0, base + 10)
    up.data(1600, 1, base + SYMBOL_GAP + 400)
    up.data(1600, 13, base + SYMBOL_GAP + 800)
    await env.settle()
    up.plan(1601, layers=[4, 10], dmrs=[2, 11])
    await up.program(1601)
    base = env.cycle + 20
    for symbol in (0, 1, 2):
        up.data(1601, symbol, base + 300 * symbol)
    up.ce(1601, 2, base + 610)
    up.data(1601, 3, base + 610 + SYMBOL_GAP)
    model, report, errors = await finish(env)
    require_weights(model, {(1601, s) for s in (0, 1, 2, 3)}, errors)
    for occ in model.occurrences:
        if occ.slot == 1601 and occ.symbol in (0, 1, 2) and occ.version.key() != (1600, 0):
            errors.append(f"model: slot 1601 symbol {occ.symbol} requires {occ.version}")
    await registers(env, model, report, ["MISSING_CNT"], errors)
    require(errors)


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def review_r6_second_half_first(dut):
    env = await start(dut)
    n_prb = 8
    env.n_prb = n_prb
    await env.configure(n_prb=n_prb)
    up = Uplink(env, n_prb, seed=161)
    up.plan(1700, layers=[NUM_LAYER, NUM_LAYER], dmrs=[0])
    await up.program(1700)
    t = await run_slot(env, up, 1700, env.cycle + 20, symbols=())
    await env.until(t - 100)

    # symbol 1 streams at one beat per cycle; the soft reset ends so that the first beat
    # accepted after it is a half-1 beat
    start_tick = env.cycle + 10
    beats = up.data(1700, 1, start_tick, send=False)
    env.ul.extend(beats)
    done = await soft_reset_at(env, start_tick + 41)
    first = done + SOFT_RST_CYCLES + 1
    errors = []
    index = first - start_tick
    if beats[index].info["half"] != 1:
        errors.append(f"test setup: beat at the first accepted cycle is half {beats[index].info['half']}")
    await env.until(start_tick + len(beats) + 50)
    lone = await env.regs.read("UL_LONE_CNT")
    if lone != 1:
        errors.append(f"UL_LONE_CNT {lone} after the soft reset, expected 1")

    # rst_n, then ENABLE written so that the first enabled beat is a half-1 beat
    low = env.cycle + 5
    env.reset.schedule(low, 0)
    env.reset.schedule(low + 4, 1)
    await env.until(low + 10)
    start_tick = env.cycle + 40
    beats = up.data(1700, 2, start_tick, send=False)
    env.ul.extend(beats)
    await env.regs.write("HOLD_TIMEOUT", 0xFFFFFF)
    ctrl = env.regs.map.address("CTRL")
    env.schedule(start_tick + 61, lambda: env.regs.master.write_nowait(ctrl, (n_prb << 16) | 1))
    await env.until(start_tick + 70)
    enable = [t for t in env.apb_monitor.writes if t["addr"] == ctrl][-1]["cycle"]
    if beats[enable + 1 - start_tick].info["half"] != 1:
        errors.append("test setup: the first enabled beat is not half 1")
    model, report, errors2 = await finish(env)
    errors += errors2
    await registers(env, model, report, ["UL_LONE_CNT", "UL_FRAMING_CNT"], errors)
    require(errors)


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def short_symbol_and_jump(dut):
    env = await start(dut)
    n_prb = 12
    await env.configure(n_prb=n_prb)
    up = Uplink(env, n_prb, seed=171)
    up.plan(1800, layers=[NUM_LAYER, 8, 12], dmrs=[0])
    await up.program(1800)
    t = await run_slot(env, up, 1800, env.cycle + 20, symbols=(1,))
    # symbol 2 stops inside group 1, so symbol 3 starts with group 0 not prefetched
    up.data(1800, 2, t + 100, subcarriers=list(range(0, 70)))
    up.data(1800, 3, t + 400)
    # symbol 4 jumps from group 0 into group 2
    up.data(1800, 4, t + 800, subcarriers=list(range(0, 20)) + list(range(100, 144)))
    up.data(1800, 5, t + 1100)
    up.data(1800, 6, t + 1500)
    model, report, errors = await finish(env)
    for occ in model.occurrences:
        if (occ.symbol, occ.group) in ((3, 0), (4, 2)) and occ.request_cycle is not None:
            errors.append(f"model: symbol {occ.symbol} group {occ.group} was prefetched")
    require_weights(model, {(1800, 1), (1800, 5), (1800, 6)}, errors)
    await registers(env, model, report, ["MISSING_CNT", "UL_FRAMING_CNT", "UL_LENGTH_CNT",
                                         "UL_LONE_CNT", "STATUS"], errors)
    require(errors)


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def repeated_subcarrier(dut):
    env = await start(dut)
    n_prb = 12
    await env.configure(n_prb=n_prb)
    up = Uplink(env, n_prb, seed=173)
    up.plan(1810, layers=[5, NUM_LAYER, 9], dmrs=[0])
    await up.program(1810)
    t = await run_slot(env, up, 1810, env.cycle + 20, symbols=(1,))

    # symbol 2 goes back to the first subcarrier of group 1 and later jumps inside group 2;
    # neither starts a new occurrence, so both groups keep the weights checked at their first
    # beat and the prefetch order is unchanged
    order = list(range(0, 60)) + list(range(48, 110)) + list(range(124, 144))
    up.data(1810, 2, t + 100, subcarriers=order)
    up.data(1810, 3, t + 500)
    model, report, errors = await finish(env)
    occurrences = [(occ.group, len(occ.outputs)) for occ in model.occurrences
                   if (occ.slot, occ.symbol) == (1810, 2)]
    if occurrences != [(0, 48), (1, 60), (2, 34)]:
        errors.append(f"model: occurrences of symbol 2 {occurrences}")
    require_weights(model, {(1810, 1), (1810, 2), (1810, 3)}, errors)
    framing = await env.regs.read("UL_FRAMING_CNT")
    if framing != 2:
        errors.append(f"UL_FRAMING_CNT {framing}, expected 2")
    await registers(env, model, report, ["MISSING_CNT", "UL_FRAMING_CNT", "UL_LENGTH_CNT",
                                         "UL_LONE_CNT", "STATUS"], errors)
    require(errors)


def retag(beats, **fields):
    for beat in beats:
        user = structs.ce_user_t.unpack(beat.user)
        user.update(fields)
        beat.user = structs.ce_user_t.pack(user)
    return beats


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def ce_drops(dut):
    env = await start(dut)
    n_prb = 8
    await env.configure(n_prb=n_prb)
    up = Uplink(env, n_prb, seed=191)
    up.plan(2000, layers=[4, 6], dmrs=[3])
    await up.program(2000)
    base = env.cycle + 20
    up.data(2000, 2, base)
    up.data(2000, 3, base + 300)
    at = base + 320
    up.ce(2000, 3, at, groups=[0], layers=3)        # LENGTH
    up.ce(2000, 2, at + 50, groups=[1])             # SYMBOL
    env.ce.extend(retag(up.ce(2000, 3, at + 100, groups=[1], send=False), group=5))  # GROUP
    env.ce.extend(retag(up.ce(2000, 3, at + 150, groups=[1], send=False), slot=1990))  # LATE
    up.ce(2000, 3, at + 200, groups=[0, 1])         # accepted
    ctrl = env.regs.map.address("CTRL")
    env.schedule(at + 440, lambda: env.regs.master.write_nowait(ctrl, n_prb << 16))
    env.schedule(at + 455, lambda: env.regs.master.write_nowait(ctrl, n_prb << 16 | 1))
    up.ce(2000, 3, at + 450, groups=[0], spacing=2)  # DISABLED
    up.data(2000, 4, at + 200 + 380 + SYMBOL_GAP)
    await env.until(at + 700)
    model, report, errors = await finish(env)
    await ce_drop_counts(env, errors, {"LENGTH": 1, "SYMBOL": 1, "GROUP": 1, "LATE": 1,
                                       "DISABLED": 1})
    require_weights(model, {(2000, 4)}, errors)
    await registers(env, model, report, ["CE_DROP_INFO", "RETIRE_UL_CNT", "STATUS"], errors)
    require(errors)


# registers

@cocotb.test(timeout_time=20, timeout_unit="ms")
async def register_access(dut):
    env = await start(dut)
    regs = env.regs
    errors = []
    for name in ("ID", "VERSION", "HWCFG", "CTRL", "PIVOT", "HOLD_TIMEOUT", "DL_INFLIGHT",
                 "DL_POWER", "STATUS", "IRQ_EN", "IRQ_PENDING", "ALLOC_CTRL", "WLAT_MAX",
                 "UL_DROP_CNT", "CE_DROP_INFO", "FIFO_FIRST"):
        value = await regs.read(name)
        if value != regs.map.reset(name):
            errors.append(f"{name} resets to {value:#x}, expected {regs.map.reset(name):#x}")

    # N_PRB keeps its value on 0 or above the largest carrier, DL_INFLIGHT stores the H slots
    # at most
    await regs.write("CTRL", 0 << 16)
    if (await regs.read("CTRL")) >> 16 != MAX_PRB:
        errors.append("a write of N_PRB = 0 changed the field")
    await regs.write("CTRL", 300 << 16)
    if (await regs.read("CTRL")) >> 16 != MAX_PRB:
        errors.append("a write of N_PRB = 300 changed the field")
    await regs.write("DL_INFLIGHT", 31)
    if await regs.read("DL_INFLIGHT") != H_SLOTS:
        errors.append(f"DL_INFLIGHT above {H_SLOTS} not stored as {H_SLOTS}")

    # strobes and the allocation window
    address = regs.map.address("ALLOC_ENTRY", (68, 1))
    await regs.write_addr(address, 0x12345678)
    await regs.master.write(address, 0xAABBCCDD, strb=0b0101)
    value = await regs.read_addr(address)
    if value != 0x12BB56DD:
        errors.append(f"allocation word with strobes reads {value:#x}, expected 0x12bb56dd")
    await regs.write_addr(regs.map.address("ALLOC_ENTRY", (3, 0)), 0x1F1F)
    if await regs.read_addr(regs.map.address("ALLOC_ENTRY", (3, 0))) != NUM_LAYER * 0x101:
        errors.append(f"layer counts above {NUM_LAYER} not stored as {NUM_LAYER}")

    # unmapped addresses
    await regs.master.write(0x850, 1, error_expected=True)
    await regs.master.read(0x0C0, error_expected=True)

    # status, interrupt and counters: a beat while disabled
    await regs.write("IRQ_EN", 1)
    env.ul.send(_ul_beat(env.cycle + 2))
    await env.cycles(6)
    if int(dut.irq.value) != 1:
        errors.append("irq low with STATUS.UL_DROP enabled")
    if await regs.read("UL_DROP_CNT") != 1 or await regs.read("STATUS") != 1:
        errors.append("UL_DROP not counted")
    await regs.write("STATUS", 1)
    await regs.write("UL_DROP_CNT", 0)
    await env.cycles(2)
    if await regs.read("STATUS") != 0 or await regs.read("UL_DROP_CNT") != 0 or int(dut.irq.value):
        errors.append("STATUS, counter or irq not cleared")
    require(errors + env.protocol_errors())


def _ul_beat(at):
    return Beat(0, structs.ul_ant_user_t.pack(slot=1, symbol=0, subc=0, half=0), False, at)


# full carrier and accuracy

@cocotb.test(timeout_time=400, timeout_unit="ms")
async def full_carrier(dut):
    env = await start(dut, limit=200_000)
    n_prb = 273
    await env.configure(n_prb=n_prb)
    up = Uplink(env, n_prb, seed=201)
    rng = random.Random(202)
    up.plan(2100, layers=[rng.randint(1, NUM_LAYER) for _ in range(MAX_GROUP)], dmrs=[2])
    await up.program(2100)
    base = env.cycle + 20
    symbol_cycles = 13_166
    up.data(2100, 2, base, spacing=2)
    up.ce(2100, 2, base + 40)
    up.data(2100, 3, base + symbol_cycles, spacing=2)
    model, report, errors = await finish(env, wait=200)
    require_weights(model, {(2100, 3)}, errors)
    latency = await env.regs.read("WLAT_MAX")
    record("full_carrier_wlat_max_cycles", latency)
    if not 0 < latency <= 2000:
        errors.append(f"WLAT_MAX {latency} cycles at 273 PRBs")
    await ce_drop_counts(env, errors, {})
    await registers(env, model, report, ["MISSING_CNT", "RETIRE_UL_CNT", "UL_LENGTH_CNT"], errors)
    require(errors)


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def accuracy_spot(dut):
    env = await start(dut)
    n_prb = 32
    await env.configure(n_prb=n_prb)
    up = Uplink(env, n_prb, seed=211)
    kinds = ["rayleigh", "los", "rayleigh_spread", "los_spread"] * 2
    up.plan(2200, layers=[NUM_LAYER, 8, 12, 4, NUM_LAYER, 2, 10, 6], dmrs=[0], kinds=kinds)
    await up.program(2200)
    base = env.cycle + 20
    up.data(2200, 0, base)
    up.ce(2200, 0, base + 10)
    up.data(2200, 1, base + 8 * 190 + SYMBOL_GAP)
    model, report, errors = await finish(env)
    results = ul_error_vectors(env, model, up, 2200, 0, 1, errors)
    dut._log.info(f"error vector per group (worst layer, dB): {results}")
    record("accuracy_spot_db", results)
    require(errors)


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def accuracy_hard_classes(dut):
    env = await start(dut)
    n_prb = 64
    await env.configure(n_prb=n_prb)
    up = Uplink(env, n_prb, seed=231)
    kinds = ["colocated", "colocated_spread", "rayleigh_spread", "los_spread"] * 4
    up.plan(2300, layers=fit([16] * 4 + [12] * 4 + [8] * 4 + [2] * 4), dmrs=[0], kinds=kinds)
    await up.program(2300)
    base = env.cycle + 20
    up.data(2300, 0, base)
    up.ce(2300, 0, base + 10)
    up.data(2300, 1, base + up.groups * 190 + SYMBOL_GAP)
    model, report, errors = await finish(env)
    require_weights(model, {(2300, 1)}, errors)
    results = ul_error_vectors(env, model, up, 2300, 0, 1, errors)
    dut._log.info(f"error vector per group (worst layer, dB): {results}")
    record("accuracy_hard_classes_db", results)
    require(errors)


def ul_error_vectors(env, model, up, slot, dmrs, symbol, errors, limit=-40.0):
    """Error vector of each group's detected layers in one symbol against the float64 MMSE
    reference of its channel estimate, as (group, class, layers, dB of the worst layer)."""
    results = []
    by_key = {beat.key: beat for beat in env.monitor.beats}
    for occ in model.occurrences:
        if (occ.slot, occ.symbol) != (slot, symbol) or occ.job is None:
            continue
        chan = up.slots[slot]["chans"][(dmrs, occ.group)]
        layers = occ.layers
        detected, received = [], []
        for exp in occ.outputs:
            beat = by_key.get(exp.key)
            if beat is None:
                continue
            re_out, im_out = unpack_samples(beat.data, NUM_LAYER)
            detected.append((re_out[:layers] + 1j * im_out[:layers]) / OUT_UNIT)
            received.append(exp.y_re + 1j * exp.y_im)
        if not detected:
            errors.append(f"no outputs of group {occ.group}")
            continue
        expected = reference.detect(chan.h_int, chan.nvar_value, np.array(received))
        error = float(np.max(reference.error_db(np.array(detected), expected, axis=0)))
        results.append((occ.group, chan.kind, layers, round(error, 1)))
        if error > limit:
            errors.append(f"group {occ.group} ({chan.kind}, {layers} layers): {error:.1f} dB")
    if not results:
        errors.append(f"no group of slot {slot} symbol {symbol} to measure")
    return results
