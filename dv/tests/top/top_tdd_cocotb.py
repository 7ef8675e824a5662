import random
from collections import Counter, defaultdict

import cocotb

from olm_model.structs import ANT_PER_BEAT, KBEST_DEPTH, NUM_LAYER, SC_PER_GROUP
from olm_model.top import CE_CAUSES, SOFT_RST_CYCLES

from top_cocotb import (ce_drop_counts, finish, model_drops, record, registers, require,
                        soft_reset_at, start)

import tdd_traffic as tt
from tdd_traffic import READY_GAP, WEIGHT_LATENCY, Plan, activation, fit, layer_plan

UL_LATENCY = 19 + -(-(ANT_PER_BEAT.bit_length() - 1) // 2) + KBEST_DEPTH
DL_LATENCY = 44 + -(-(NUM_LAYER.bit_length() - 1) // 2)
RESULTS = {}


# run set-up

async def tdd_start(dut, name, limit, **options):
    env = await start(dut, limit=limit, **options)
    env.name = name
    # a window transfer can wait for the shadow copy, up to 80 cycles
    env.regs.master.timeout_max = 400
    return env


async def configure(env, n_prb, switch=None, dl_inflight=None):
    await env.configure(n_prb=n_prb, dl_inflight=dl_inflight)
    if switch is not None:
        await env.regs.write_addr(tt.DL_SWITCH, switch)


async def tdd_plan(dut, name, limit, n_prb, seed, switch=4):
    env = await tdd_start(dut, name, limit)
    await configure(env, n_prb, switch=switch)
    return env, Plan(env, n_prb, seed)


async def begin(plan, slot):
    """Writes the table of the first slot and opens the timeline 20 cycles later."""
    expect = Expect(plan)
    await plan.program(slot)
    plan.start(plan.env.cycle + 20)
    return expect


def first_version(plan, expect, slot):
    """Symbols 0 and 1, then the SRS of symbol 1 (O), which symbol 5 uses once it is loaded."""
    plan.dl(slot, 0)
    plan.dl(slot, 1)
    plan.ce(1, slot, 1)
    plan.ready()
    plan.dl(slot, 5)
    for group in range(plan.groups):
        zero = not plan.entries[slot][group]["dl_layers"]
        for symbol in (0, 1):
            expect.downlink(slot, symbol, group, "zero" if zero else "missing")
        expect.downlink(slot, 5, group, "zero" if zero else (slot, 1))


def read_addr_at(env, tick, address):
    env.schedule(tick, lambda: env.regs.master.read_nowait(address))


# outputs seen at the ports

def dl_outcome(word):
    flags = (word >> 33) & 0xFF
    if flags & 1:
        return "missing"
    version = ((word >> 45) & 0xFFFF, (word >> 41) & 0xF)
    return version if version != (0, 0) else "zero"


def dl_seen(env):
    seen = defaultdict(set)
    for beat in env.dl_monitor.beats:
        word = beat.user_word
        key = (word & 0xFFFF, (word >> 16) & 0xF, ((word >> 20) & 0xFFF) // SC_PER_GROUP)
        seen[key].add(dl_outcome(word))
    return seen


def ul_seen(env):
    seen = defaultdict(set)
    for beat in env.monitor.beats:
        user = beat.user
        key = (user["slot"], user["symbol"], user["subc"] // SC_PER_GROUP)
        if user["flags"] & 1:
            seen[key].add("missing")
        elif user["ver"]["valid"]:
            seen[key].add((user["ver"]["slot"], user["ver"]["idx"]))
        else:
            seen[key].add("zero")
    return seen


def first_cycles(driver):
    first = {}
    for beat in driver.sent:
        info = beat.info
        key = (info["slot"], info["symbol"], info["subc"] // SC_PER_GROUP)
        first.setdefault(key, beat.cycle)
    return first


class Expect:
    """Outcomes that a test derives from the specification's rules for its own stimulus.

    A version is given with the CE group it comes from; an occurrence whose first beat comes
    fewer than 2,000 cycles after that group's last CE beat may also be missing.
    """

    def __init__(self, plan):
        self.plan = plan
        self.dl = {}
        self.ul = {}

    def downlink(self, slot, symbol, group, want):
        self.dl[(slot, symbol, group)] = want

    def uplink(self, slot, symbol, group, want, dmrs_symbol=None):
        self.ul[(slot, symbol, group)] = (want, dmrs_symbol)

    def _allowed(self, first, ce_key, want):
        ce_last = self.plan.ce_last.get(ce_key)
        if ce_last is None:
            raise AssertionError(f"test setup: no CE group {ce_key} for the version {want}")
        if first is None or first < ce_last + WEIGHT_LATENCY:
            return {want, "missing"}
        return {want}

    def certain_dl(self, env):
        """Downlink occurrences whose outcome the rule decides alone."""
        first = first_cycles(env.dl)
        certain = set()
        for key, want in self.dl.items():
            if not isinstance(want, tuple) or len(self._allowed(
                    first.get(key), (1, want[0], want[1], key[2]), want)) == 1:
                certain.add(key)
        return certain

    def check(self, env, errors, limit=40):
        found = []
        seen = dl_seen(env)
        first = first_cycles(env.dl)
        for key, want in sorted(self.dl.items()):
            allowed = {want}
            if isinstance(want, tuple):
                allowed = self._allowed(first.get(key), (1, want[0], want[1], key[2]), want)
            got = seen.get(key)
            if not got:
                found.append(f"m_dl_ant slot {key[0]} symbol {key[1]} group {key[2]}: no output")
            elif len(got) != 1 or not got <= allowed:
                found.append(f"m_dl_ant slot {key[0]} symbol {key[1]} group {key[2]}: "
                             f"{sorted(map(str, got))}, expected {want}")
        seen = ul_seen(env)
        first = first_cycles(env.ul)
        for key, (want, dmrs_symbol) in sorted(self.ul.items()):
            allowed = {want}
            if isinstance(want, tuple):
                allowed = self._allowed(first.get(key), (0, want[0], dmrs_symbol, key[2]), want)
            got = seen.get(key)
            if not got:
                found.append(f"m_ul_layer slot {key[0]} symbol {key[1]} group {key[2]}: no output")
            elif len(got) != 1 or not got <= allowed:
                found.append(f"m_ul_layer slot {key[0]} symbol {key[1]} group {key[2]}: "
                             f"{sorted(map(str, got))}, expected {want}")
        errors += found[:limit]
        if len(found) > limit:
            errors.append(f"... {len(found) - limit} more outcomes differ from the rule")

    def check_model(self, model, errors, limit=20):
        """The model must agree with the outcomes that the test relies on."""
        found = []
        for occ in model.dl_occurrences:
            want = self.dl.get((occ.slot, occ.symbol, occ.group))
            if want is None:
                continue
            if isinstance(want, tuple):
                if occ.outcome not in ("weights", "either"):
                    found.append(f"model: downlink slot {occ.slot} symbol {occ.symbol} group "
                                 f"{occ.group} is {occ.outcome} ({occ.reason}), the rule gives "
                                 f"{want}")
                required = [(version.job.slot, version.job.symbol) for version in occ.required]
                if required != [want]:
                    found.append(f"model: downlink slot {occ.slot} symbol {occ.symbol} group "
                                 f"{occ.group} requires {required}, the rule gives {want}")
            elif occ.outcome != want:
                found.append(f"model: downlink slot {occ.slot} symbol {occ.symbol} group "
                             f"{occ.group} is {occ.outcome}, the rule gives {want}")
        errors += found[:limit]


def latency_errors(env):
    """Every output follows its input by the specified fixed latency."""
    errors = []
    # a position sent more than once (a jump back) is matched to its latest input before the output
    sent = defaultdict(list)
    for beat in env.dl.sent:
        sent[(beat.info["slot"], beat.info["symbol"], beat.info["subc"])].append(beat.cycle)
    seen = Counter()
    for beat in env.dl_monitor.beats:
        cycles = [cycle for cycle in sent.get(beat.key[:3], []) if cycle < beat.cycle]
        if cycles:
            seen[(beat.key[3], beat.cycle - max(cycles))] += 1
    wanted = {(0, DL_LATENCY - 1), (1, DL_LATENCY)}
    if seen and set(seen) != wanted:
        errors.append(f"m_dl_ant latencies (half, cycles) {dict(seen)}, specified {sorted(wanted)}")
    ul_sent = {}
    for beat in env.ul.sent:
        if beat.info["half"] == 1:
            ul_sent[(beat.info["slot"], beat.info["symbol"], beat.info["subc"])] = beat.cycle
    seen = Counter()
    for beat in env.monitor.beats:
        cycle = ul_sent.get(beat.key)
        if cycle is not None:
            seen[beat.cycle - cycle] += 1
    if seen and set(seen) != {UL_LATENCY}:
        errors.append(f"m_ul_layer latencies {dict(seen)}, specified {UL_LATENCY}")
    return errors


async def counter(env, model, address, name, wanted, errors):
    """A register read by address, against the test's own count and the model's."""
    value = await env.regs.read_addr(address)
    if wanted is not None and value != wanted:
        errors.append(f"{name} reads {value}, expected {wanted}")
    try:
        modelled = model.register(name)
    except (KeyError, AttributeError):
        modelled = None
    if modelled is not None and modelled != value:
        errors.append(f"{name} reads {value}, model {modelled}")
    return value


async def switch_counters(env, model, promoted, cancelled, errors):
    await counter(env, model, tt.DL_PROMOTE_CNT, "DL_PROMOTE_CNT", promoted, errors)
    await counter(env, model, tt.DL_CANCEL_CNT, "DL_CANCEL_CNT", cancelled, errors)


async def close(env, plan, expect, errors_before=(), **options):
    """Scores the run against the model and the test's expectations."""
    model, report, found = await finish(env, **options)
    errors = list(errors_before)
    expect.check_model(model, errors)
    expect.check(env, errors)
    errors += latency_errors(env) + found
    return model, report, errors


# TDD frames

def frame_slots(first_slot, frame):
    base = first_slot + 5 * frame
    return [(base + index) & 0xFFFF for index in range(5)]


async def tdd_frames(dut, name, n_prb, frames, srs_of, seed, first_slot, d_symbols=range(14),
                     s_symbols=range(10), u_symbols=range(14), u_dmrs=(2, 9), zero_group=True,
                     tail=False, limit=400_000):
    """DDDSU frames: three downlink slots, a special slot with downlink symbols 0 to 9, a guard
    and uplink symbols 12 and 13 (DMRS in 12, SRS in 12 or 13 per group), and an uplink slot
    with DMRS in u_dmrs. Each slot has its own table, armed after the boundary before it."""
    env, plan = await tdd_plan(dut, name, limit, n_prb, seed)
    groups = plan.groups
    ul_layers = layer_plan(groups, seed)
    dl_layers = layer_plan(groups, seed + 1)
    zero = groups - 1 if zero_group and groups > 1 else None
    srs = [[srs_of(group)] for group in range(groups)]
    for frame in range(frames + int(tail)):
        slots = frame_slots(first_slot, frame)
        for index in range(3):
            layers = list(dl_layers)
            # an occurrence with no layers still promotes the group's pending version
            if zero is not None and frame == 1 and index == 0:
                layers[zero] = 0
            plan.plan(slots[index], ul_layers, layers)
        plan.plan(slots[3], ul_layers, dl_layers, dmrs=[12], srs=srs)
        plan.plan(slots[4], ul_layers, dl_layers, dmrs=list(u_dmrs))

    expect = await begin(plan, frame_slots(first_slot, 0)[0])
    for frame in range(frames + int(tail)):
        slots = frame_slots(first_slot, frame)
        previous = frame_slots(first_slot, frame - 1)[3] if frame else None
        plan.ready()
        for index in range(3):
            for symbol in (d_symbols if frame < frames else (0,)):
                plan.dl(slots[index], symbol)
                for group in range(groups):
                    layers = plan.entries[slots[index]][group]["dl_layers"]
                    want = "zero" if not layers else (
                        (previous, srs_of(group)) if previous is not None else "missing")
                    expect.downlink(slots[index], symbol, group, want)
            if frame == frames:
                break
        if frame == frames:
            break

        # special slot: downlink, guard, uplink with DMRS and SRS
        for symbol in s_symbols:
            plan.dl(slots[3], symbol)
            for group in range(groups):
                want = (previous, srs_of(group)) if previous is not None else "missing"
                expect.downlink(slots[3], symbol, group, want)
        plan.wait(2 * tt.SYMBOL_IDLE)
        plan.ul(slots[3], 12)
        plan.ce(0, slots[3], 12)
        plan.ce(1, slots[3], 12)
        plan.ready()
        plan.ul(slots[3], 13)
        plan.ce(1, slots[3], 13)
        for group in range(groups):
            # the data of the DMRS symbol have no version, since the slot before has no DMRS
            expect.uplink(slots[3], 12, group, "missing")
            expect.uplink(slots[3], 13, group, (slots[3], 0), 12)

        # uplink slot
        dmrs_done = []
        for symbol in u_symbols:
            if any(d < symbol and d not in dmrs_done for d in u_dmrs):
                plan.ready()
                dmrs_done += [d for d in u_dmrs if d < symbol]
            plan.ul(slots[4], symbol)
            if symbol in u_dmrs:
                plan.ce(0, slots[4], symbol)
            before = [d for d in u_dmrs if d < symbol]
            for group in range(groups):
                if before:
                    want = ((slots[4], len(before) - 1), before[-1])
                else:
                    want = ((slots[3], 0), 12)
                expect.uplink(slots[4], symbol, group, *want)
    await plan.run()
    return env, plan, expect, dl_layers, zero


def frame_counts(frames, groups, tail):
    """Promotions: every group in every frame after the first (and in the tail)."""
    return groups * (frames - 1 + int(tail))


async def tdd_frame_test(dut, name, n_prb, frames, srs_of, seed, first_slot, tail=False,
                         **options):
    env, plan, expect, dl_layers, zero = await tdd_frames(dut, name, n_prb, frames, srs_of, seed,
                                                          first_slot, tail=tail, **options)
    model, report, errors = await close(env, plan, expect, wait=200)
    groups = plan.groups
    await switch_counters(env, model, frame_counts(frames, groups, tail), 0, errors)
    slots = 5 * frames + int(tail)
    for name_, wanted in (("SWAP_CNT", slots), ("CARRY_CNT", 0)):
        value = await env.regs.read(name_)
        if value != wanted:
            errors.append(f"{name_} reads {value}, expected {wanted}")
    await ce_drop_counts(env, errors, {}, {})
    await registers(env, model, report, ["DL_MISSING_CNT", "MISSING_CNT", "DL_FRAMING_CNT",
                                         "UL_FRAMING_CNT", "SWAP_CNT", "CARRY_CNT"], errors)
    latency = await env.regs.read("WLAT_DL_MAX")
    record(f"{name}_wlat_dl_max", latency)
    return env, model, errors


@cocotb.test(timeout_time=400, timeout_unit="ms")
async def tdd_frame(dut):
    """Three DDDSU frames at 14 PRBs (the last group partial), SRS in symbol 12 (odd groups) or
    13 (even groups)."""
    n_prb = 14
    env, model, errors = await tdd_frame_test(dut, "tdd_frame", n_prb, 3,
                                              lambda group: 13 - group % 2, seed=7001,
                                              first_slot=200)
    require(errors)


@cocotb.test(timeout_time=400, timeout_unit="ms")
async def tdd_gap_switch(dut):
    """Design review D2: SRS of every group in symbol 13 of the special slot, DL_SWITCH 4, and
    group 0 of the first downlink symbol after the gap uses the new version in every frame."""
    n_prb = 8
    frames = 4
    env, model, errors = await tdd_frame_test(dut, "tdd_gap_switch", n_prb, frames,
                                              lambda group: 13, seed=7101, first_slot=1000,
                                              zero_group=False)
    seen = dl_seen(env)
    for frame in range(1, frames):
        slot = frame_slots(1000, frame)[0]
        wanted = (frame_slots(1000, frame - 1)[3], 13)
        if seen.get((slot, 0, 0)) != {wanted}:
            errors.append(f"group 0 of slot {slot} symbol 0 after the gap: "
                          f"{sorted(map(str, seen.get((slot, 0, 0), ())))}, expected {wanted}")
    require(errors)


@cocotb.test(timeout_time=2000, timeout_unit="ms")
async def tdd_frame_273(dut):
    """One DDDSU frame at 273 PRBs and the first downlink symbol of the next, with a subset of
    each slot's symbols."""
    env, model, errors = await tdd_frame_test(
        dut, "tdd_frame_273", 273, 1, lambda group: 13 - group % 2, seed=7201,
        first_slot=300, tail=True, d_symbols=(0, 13), s_symbols=(0, 9), u_symbols=(2, 3),
        u_dmrs=(2,), zero_group=False, limit=1_000_000)
    require(errors)


# switch within a slot

def rule_version(history, slot, symbol, switch):
    """The newest SRS of a group whose activation is at or before (slot, symbol), for SRS
    groups that are all counted before that symbol's data, in the order of their symbols."""
    t = tt.sym_time(slot, symbol)
    active = [srs for srs in history if tt.at_or_after(t, tt.sym_time(*activation(*srs, switch)))]
    return active[-1] if active else "missing"


async def switch_in_slot(dut, name, switch, seed):
    """SRS of group 0 in symbol 2 and of group 1 in symbol 5 of slot X, after an older SRS in
    symbol 1 of slot X - 1. Each group switches at its SRS symbol + DL_SWITCH, and the symbol
    before uses the older version."""
    env, plan = await tdd_plan(dut, name, 200_000, 8, seed, switch=switch)
    before = await env.regs.read_addr(tt.DL_SWITCH)
    errors = []
    # writes of 0 and 15 leave the field unchanged
    for value in (0, 15, 0x10 | switch):
        await env.regs.write_addr(tt.DL_SWITCH, value)
    after = await env.regs.read_addr(tt.DL_SWITCH)
    if before != switch or after != switch:
        errors.append(f"DL_SWITCH reads {before:#x} and {after:#x}, expected {switch}")
    old, slot, after_slot = 500 + 20 * switch, 501 + 20 * switch, 502 + 20 * switch
    layers = layer_plan(plan.groups, seed)
    plan.plan(old, layers, layers, srs=[1])
    plan.plan(slot, layers, layers, srs=[[2], [5]])
    plan.plan(after_slot, layers, layers)
    history = {0: [], 1: []}
    expect = await begin(plan, old)

    def symbols(slot_, numbers, srs=None):
        for symbol in numbers:
            for group in range(plan.groups):
                wanted = rule_version(history[group], slot_, symbol, switch)
                # data that switch come after the new version's weights are loaded
                if isinstance(wanted, tuple) and wanted != rule_version(
                        history[group], *previous_symbol(slot_, symbol), switch):
                    plan.ready()
                expect.downlink(slot_, symbol, group, wanted)
            plan.dl(slot_, symbol)
            if srs is not None and symbol in srs:
                plan.ce(1, slot_, symbol, groups=srs[symbol])
                for group in srs[symbol]:
                    history[group].append((slot_, symbol))

    symbols(old, range(14), srs={1: [0, 1]})
    symbols(slot, range(14), srs={2: [0], 5: [1]})
    symbols(after_slot, range(4))
    await plan.run()
    model, report, errors2 = await close(env, plan, expect)
    errors += errors2
    # the symbol before each switch keeps the older version, the switching symbol takes the new
    for group, srs_symbol in ((0, 2), (1, 5)):
        switch_at = activation(slot, srs_symbol, switch)
        before_at = previous_symbol(*switch_at)
        wanted = {switch_at: (slot, srs_symbol), before_at: (old, 1)}
        for (at_slot, at_symbol), version in wanted.items():
            if expect.dl.get((at_slot, at_symbol, group)) != version:
                errors.append(f"test setup: group {group} at slot {at_slot} symbol {at_symbol} "
                              f"expects {expect.dl.get((at_slot, at_symbol, group))}")
    await switch_counters(env, model, 2 * plan.groups, 0, errors)
    await registers(env, model, report, ["DL_MISSING_CNT", "DL_FRAMING_CNT"], errors)
    require(errors)


def previous_symbol(slot, symbol):
    return ((slot - 1) & 0xFFFF, 13) if symbol == 0 else (slot, symbol - 1)


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def tdd_switch_in_slot_4(dut):
    await switch_in_slot(dut, "tdd_switch_in_slot_4", 4, seed=7301)


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def tdd_switch_in_slot_11(dut):
    await switch_in_slot(dut, "tdd_switch_in_slot_11", 11, seed=7311)


# design review D1: two SRS of one group close together

async def close_srs(dut, name, counted_first, loaded, seed=7401):
    """SRS O in symbol 2, A in symbol 12 and B in symbol 13 of slot 400 (B for groups 0 and 1
    only), DL_SWITCH 4, so A activates at slot 401 symbol 2 and B at symbol 3.

    With counted_first, B is counted before the stream reaches slot 401 symbol 2: A is cancelled
    and never used, symbol 2 keeps O and symbol 3 switches to B. Otherwise A is promoted at
    symbol 2 and B at symbol 3. With loaded, uplink CE groups between and before the downlink
    ones delay the downlink jobs, and the outputs must not change.
    """
    env, plan = await tdd_plan(dut, name, 200_000, 12, seed)
    groups = plan.groups
    first, second = 400, 401
    dl_layers = layer_plan(groups, seed)
    ul_layers = layer_plan(groups, seed + 1)
    # one DMRS symbol only: with no antenna stream, the commit of a second DMRS would be held by
    # the uplink hazard rule and hold every downlink job behind it
    plan.plan(first, ul_layers, dl_layers, dmrs=[12], srs=[[2, 12, 13], [2, 12, 13], [2, 12]])
    plan.plan(second, ul_layers, dl_layers)
    with_b = [0, 1]
    expect = await begin(plan, first)

    # O is used from symbol 6
    for symbol in range(2):
        plan.dl(first, symbol)
    plan.dl(first, 2)
    plan.ce(1, first, 2)
    for symbol in range(3, 6):
        plan.dl(first, symbol)
    plan.ready()
    for symbol in range(6, 12):
        plan.dl(first, symbol)
    for symbol in range(14):
        for group in range(groups):
            expect.downlink(first, symbol, group, "missing" if symbol < 6 else (first, 2))

    def send_a():
        if loaded:
            plan.ce(0, first, 12, groups=[0, 1])
            plan.ce(1, first, 12, groups=[0])
            plan.ce(0, first, 12, groups=[2])
            plan.ce(1, first, 12, groups=[1, 2])
        else:
            plan.ce(1, first, 12)

    plan.dl(first, 12)
    send_a()
    plan.dl(first, 13)
    if counted_first:
        plan.ce(1, first, 13, groups=with_b)
        # the stream runs on while the jobs of A and B commit
        plan.t = max(plan.t, plan.ce_free + 20)
        for symbol in range(3):
            plan.dl(second, symbol)
        plan.ready()
        for symbol in range(3, 8):
            plan.dl(second, symbol)
        for group in range(groups):
            for symbol in range(8):
                if group in with_b:
                    want = (first, 13) if symbol >= 3 else (first, 2)
                else:
                    want = (first, 12) if symbol >= 2 else (first, 2)
                expect.downlink(second, symbol, group, want)
        promoted, cancelled = 2 * groups, len(with_b)
    else:
        plan.ready()
        for symbol in range(3):
            plan.dl(second, symbol)
        plan.ce(1, first, 13, groups=with_b)
        plan.t = max(plan.t, plan.ce_free + 20)
        for symbol in range(3, 6):
            plan.dl(second, symbol)
        plan.ready()
        for symbol in range(6, 8):
            plan.dl(second, symbol)
        for group in range(groups):
            for symbol in range(8):
                want = (first, 12) if symbol >= 2 else (first, 2)
                if group in with_b and symbol >= 3:
                    want = (first, 13)
                expect.downlink(second, symbol, group, want)
        promoted, cancelled = 2 * groups + len(with_b), 0
    await plan.run()
    model, report, errors = await close(env, plan, expect)
    await switch_counters(env, model, promoted, cancelled, errors)
    await ce_drop_counts(env, errors, {}, {})
    await registers(env, model, report, ["DL_MISSING_CNT", "RETIRE_DL_CNT", "RETIRE_UL_CNT"],
                    errors)
    latency = await env.regs.read("WLAT_DL_MAX")
    record(f"{name}_wlat_dl_max", latency)

    # the precoded beats of every occurrence decided by the rule are the same with and without
    # the uplink load
    certain = expect.certain_dl(env)
    outputs = {beat.key: (beat.data, beat.user_word) for beat in env.dl_monitor.beats
               if (beat.key[0], beat.key[1], beat.key[2] // SC_PER_GROUP) in certain}
    other = RESULTS.get((counted_first, not loaded))
    if other is not None:
        differ = [key for key in outputs if key in other and outputs[key] != other[key]]
        if differ:
            errors.append(f"{len(differ)} m_dl_ant beats differ with the uplink load "
                          f"{'removed' if loaded else 'added'}, first {differ[0]}")
    RESULTS[(counted_first, loaded)] = outputs
    require(errors)


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def tdd_close_srs_cancel(dut):
    await close_srs(dut, "tdd_close_srs_cancel", counted_first=True, loaded=False)


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def tdd_close_srs_cancel_loaded(dut):
    await close_srs(dut, "tdd_close_srs_cancel_loaded", counted_first=True, loaded=True)


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def tdd_close_srs_promote(dut):
    await close_srs(dut, "tdd_close_srs_promote", counted_first=False, loaded=False)


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def tdd_close_srs_promote_loaded(dut):
    await close_srs(dut, "tdd_close_srs_promote_loaded", counted_first=False, loaded=True)


# design review D3: a full SRS symbol

async def srs_symbol(dut, name, n_prb, seed):
    """SRS of every group in symbol 2, one group per 190 cycles, with DL_INFLIGHT at its reset
    value. No group is dropped, every job commits within 2,000 cycles, and every group of the
    activation symbol 6 uses the new version."""
    env, plan = await tdd_plan(dut, name, 400_000, n_prb, seed)
    groups = plan.groups
    slot = 600
    layers = layer_plan(groups, seed)
    plan.plan(slot, layers, layers, srs=[2])
    expect = await begin(plan, slot)
    plan.dl(slot, 1, idle=0)
    ce = plan.ce(1, slot, 2, at=plan.slot_first[slot] + 20)
    # the activation symbol starts where its last group is 2,000 cycles behind its CE
    per_group = SC_PER_GROUP * tt.DL_SPACING
    start_at = max(plan.ce_last[(1, slot, 2, group)] + READY_GAP - per_group * group
                   for group in range(groups))
    plan.t = max(plan.t, start_at)
    for symbol in (6, 7):
        plan.dl(slot, symbol)
    for group in range(groups):
        expect.downlink(slot, 1, group, "missing")
        for symbol in (6, 7):
            expect.downlink(slot, symbol, group, (slot, 2))
    await plan.run()
    model, report, errors = await close(env, plan, expect, wait=200)
    if len({beat.info["group"] for beat in ce}) != groups:
        errors.append("test setup: not every group has an SRS CE group")
    await ce_drop_counts(env, errors, {}, {})
    retired = await env.regs.read("RETIRE_DL_CNT")
    if retired != groups:
        errors.append(f"RETIRE_DL_CNT {retired}, expected {groups}")
    latency = await env.regs.read("WLAT_DL_MAX")
    record(f"{name}_wlat_dl_max", latency)
    # the job is taken 4 cycles after the last CE beat and both end cycles count
    if not 0 < latency <= WEIGHT_LATENCY - 3:
        errors.append(f"WLAT_DL_MAX {latency}: a job committed more than {WEIGHT_LATENCY} "
                      "cycles after its last CE beat")
    inflight = await env.regs.read("DL_INFLIGHT")
    if inflight != env.regs.map.reset("DL_INFLIGHT"):
        errors.append(f"DL_INFLIGHT {inflight}, the test needs its reset value")
    await switch_counters(env, model, groups, 0, errors)
    await registers(env, model, report, ["DL_MISSING_CNT", "RETIRE_DL_CNT"], errors)
    require(errors)


@cocotb.test(timeout_time=1000, timeout_unit="ms")
async def tdd_srs_symbol_273(dut):
    await srs_symbol(dut, "tdd_srs_symbol_273", 273, seed=7501)


# design review D4: the downlink stream leads the CE stream by more than a slot

@cocotb.test(timeout_time=300, timeout_unit="ms")
async def tdd_lead_one_slot(dut):
    """SRS O in slot 599 symbol 10, then DMRS and SRS N in symbol 13 of slot 600, whose CE
    arrives while the downlink stream is already in slot 602. Every CE group of slot 600 finds
    its table, N (active from slot 601 symbol 3, a point the stream has passed) is promoted at
    each group's next occurrence, and the uplink of slot 601 uses the DMRS of slot 600. A CE
    group of slot 599, no longer among the three newest tables, is dropped as LATE and changes
    nothing."""
    seed = 7601
    env, plan = await tdd_plan(dut, "tdd_lead_one_slot", 300_000, 12, seed)
    groups = plan.groups
    dl_layers = layer_plan(groups, seed)
    ul_layers = layer_plan(groups, seed + 1)
    plan.plan(599, ul_layers, dl_layers, srs=[10])
    plan.plan(600, ul_layers, dl_layers, dmrs=[13], srs=[13])
    plan.plan(601, ul_layers, dl_layers)
    plan.plan(602, ul_layers, dl_layers)
    expect = await begin(plan, 599)

    for symbol in range(11):
        plan.dl(599, symbol)
    plan.ce(1, 599, 10)
    for symbol in range(11, 14):
        plan.dl(599, symbol)
    plan.ready()
    for symbol in range(10):
        plan.dl(600, symbol)
    for group in range(groups):
        for symbol in range(14):
            expect.downlink(599, symbol, group, "missing")
        for symbol in range(10):
            expect.downlink(600, symbol, group, (599, 10))

    # the downlink stream moves on to slots 601 and 602 before the CE of symbol 13 arrives
    plan.wait(4 * tt.SYMBOL_IDLE)
    for slot, symbols in ((601, range(14)), (602, range(4))):
        for symbol in symbols:
            plan.dl(slot, symbol)
            for group in range(groups):
                expect.downlink(slot, symbol, group, (599, 10))
    plan.ce(0, 600, 13)
    plan.ce(1, 600, 13)
    late = plan.ce(1, 599, 10, groups=[0])
    plan.ready()
    for symbol in range(4, 9):
        plan.dl(602, symbol)
        for group in range(groups):
            expect.downlink(602, symbol, group, (600, 13))
    for symbol in range(2):
        plan.ul(601, symbol)
        for group in range(groups):
            expect.uplink(601, symbol, group, (600, 0), 13)
    await plan.run()
    model, report, errors = await close(env, plan, expect)
    if not late:
        errors.append("test setup: no CE group of slot 599 after the lead")
    await ce_drop_counts(env, errors, {}, {"LATE": 1})
    await switch_counters(env, model, 2 * groups, 0, errors)
    await registers(env, model, report, ["DL_MISSING_CNT", "MISSING_CNT", "SWAP_CNT",
                                         "CE_DROP_INFO"], errors)
    require(errors)


# design review D5: three lookups of one slot's table in one cycle

@cocotb.test(timeout_time=300, timeout_unit="ms")
async def tdd_three_lookups(dut):
    """CE groups, uplink group occurrences and downlink group occurrences start together every
    192 cycles in slot 700, and on into slot 701 while the CE of slot 700 still streams, with
    the CE start swept over a few cycles either side. Layer counts differ per group and slot,
    some zero, so a lookup of the wrong entry or slot shows in the outputs."""
    seed = 7701
    env, plan = await tdd_plan(dut, "tdd_three_lookups", 300_000, 16, seed)
    groups = plan.groups
    period = 192
    tables = {
        700: ([3, 0, 16, 7], [5, 12, 0, 16], [1, 5], [3, 8]),
        701: ([9, 2, 0, 16], [0, 6, 14, 1], [9], [9]),
    }
    for slot, (ul_layers, dl_layers, dmrs, srs) in tables.items():
        plan.plan(slot, list(ul_layers), list(dl_layers), dmrs=dmrs, srs=srs)
    expect = await begin(plan, 700)

    # both data streams at one group per 192 cycles, starting in the same cycle
    offsets = [-2, -1, 0, 1, 2, 3]
    rng = random.Random(seed)
    sweep = 0
    pending = []
    for slot, symbols in ((700, range(9)), (701, range(4))):
        for symbol in symbols:
            start_at = plan.t
            plan.ul(slot, symbol, spacing=2, at=start_at)
            plan.dl(slot, symbol, spacing=4, at=start_at)
            # CE of the symbols before, each group's first beat beside an occurrence's first beat
            for index in range(groups):
                if not pending:
                    break
                direction, ce_slot, ce_symbol, group = pending.pop(0)
                at = start_at + index * period + offsets[sweep % len(offsets)]
                sweep += 1
                plan.ce(direction, ce_slot, ce_symbol, groups=[group], at=at)
            plan.t = start_at + groups * period + tt.SYMBOL_IDLE
            ul_layers, dl_layers, dmrs, srs = tables[slot]
            if symbol in dmrs:
                pending += [(0, slot, symbol, g) for g in range(groups) if ul_layers[g]]
            if symbol in srs:
                pending += [(1, slot, symbol, g) for g in range(groups) if dl_layers[g]]
            rng.shuffle(pending)
    if pending:
        raise AssertionError(f"test setup: CE groups left over {pending}")

    # then data that must find every version
    plan.ready()
    for symbol in (5, 6):
        plan.ul(701, symbol)
        plan.dl(701, symbol)
    for group in range(groups):
        dl_want = "zero" if not tables[701][1][group] else (
            (700, 8) if tables[700][1][group] else "missing")
        ul_want = "zero" if not tables[701][0][group] else (
            (700, 1) if tables[700][0][group] else "missing")
        for symbol in (5, 6):
            expect.downlink(701, symbol, group, dl_want)
            expect.uplink(701, symbol, group, ul_want, 5)
    await plan.run()
    model, report, errors = await close(env, plan, expect)
    zero = sum(1 for occ in model.dl_occurrences if occ.outcome == "zero")
    if not zero:
        errors.append("cover: no downlink occurrence with no layers")
    await ce_drop_counts(env, errors, {}, {})
    await registers(env, model, report, ["DL_MISSING_CNT", "MISSING_CNT", "RETIRE_DL_CNT",
                                         "RETIRE_UL_CNT"], errors)
    require(errors)


# design review D6: start-up, downlink-only operation and the slot-number wrap

def dl_only(plan, expect, history, switch, runs):
    """Downlink symbols in order; runs is a list of (slot, symbols, srs symbols of the slot).

    An SRS of a symbol is sent after that symbol's data, and the data where a version first
    applies wait until its weights are loaded."""
    for slot, symbols, srs in runs:
        for symbol in symbols:
            for group in range(plan.groups):
                wanted = rule_version(history[group], slot, symbol, switch)
                if plan.entries[slot][group]["dl_layers"] == 0:
                    wanted = "zero"
                elif isinstance(wanted, tuple) and wanted != rule_version(
                        history[group], *previous_symbol(slot, symbol), switch):
                    plan.ready()
                expect.downlink(slot, symbol, group, wanted)
            plan.dl(slot, symbol)
            if symbol in srs:
                plan.ce(1, slot, symbol)
                for group in range(plan.groups):
                    history[group].append((slot, symbol))


@cocotb.test(timeout_time=300, timeout_unit="ms")
async def tdd_first_slot_zero(dut):
    """After rst_n the first beat, a layer beat of slot 0, causes a boundary although slot 0 is
    not newer than the zero slot number of the tables, and the block then runs on the downlink
    alone through slots 0 to 2, with SRS in slot 0 symbol 2 and slot 1 symbol 12."""
    seed = 7801
    env, plan = await tdd_plan(dut, "tdd_first_slot_zero", 200_000, 8, seed)
    layers = layer_plan(plan.groups, seed)
    plan.plan(0, layers, layers, srs=[2])
    plan.plan(1, layers, layers, srs=[12])
    plan.plan(2, layers, layers)
    history = defaultdict(list)
    expect = await begin(plan, 0)
    dl_only(plan, expect, history, 4, [(0, range(14), (2,)), (1, range(14), (12,)),
                                       (2, range(6), ())])
    await plan.run()
    model, report, errors = await close(env, plan, expect)
    if env.ul.sent:
        errors.append("test setup: an uplink beat was sent")
    for name, wanted in (("SWAP_CNT", 3), ("CARRY_CNT", 0)):
        value = await env.regs.read(name)
        if value != wanted:
            errors.append(f"{name} reads {value}, expected {wanted}")
    await switch_counters(env, model, 2 * plan.groups, 0, errors)
    await registers(env, model, report, ["DL_MISSING_CNT", "SWAP_CNT", "STATUS"], errors)
    require(errors)


@cocotb.test(timeout_time=300, timeout_unit="ms")
async def tdd_slot_wrap(dut):
    """Downlink alone through slots 65,534, 65,535, 0 and 1. SRS N in slot 65,535 symbol 12
    activates at slot 0 symbol 2 across the wrap, and its CE arrives after slot 0 has started.
    SRS M in slot 0 symbol 13 activates at slot 1 symbol 3."""
    seed = 7901
    env, plan = await tdd_plan(dut, "tdd_slot_wrap", 200_000, 8, seed)
    layers = layer_plan(plan.groups, seed)
    plan.plan(65534, layers, layers, srs=[5])
    plan.plan(65535, layers, layers, srs=[12])
    plan.plan(0, layers, layers, srs=[13])
    plan.plan(1, layers, layers)
    history = defaultdict(list)
    expect = await begin(plan, 65534)
    dl_only(plan, expect, history, 4, [(65534, range(14), (5,)), (65535, range(13), ())])

    # the CE of symbol 12 comes after the first beat of slot 0
    plan.dl(65535, 13)
    plan.dl(0, 0)
    plan.ce(1, 65535, 12)
    for group in range(plan.groups):
        history[group].append((65535, 12))
        for slot, symbol in ((65535, 12), (65535, 13), (0, 0), (0, 1)):
            expect.downlink(slot, symbol, group, (65534, 5))
    plan.dl(0, 1)
    dl_only(plan, expect, history, 4, [(0, range(2, 14), (13,)), (1, range(6), ())])
    await plan.run()
    model, report, errors = await close(env, plan, expect)
    seen = dl_seen(env)
    for group in range(plan.groups):
        for key, wanted in (((0, 1, group), (65534, 5)), ((0, 2, group), (65535, 12)),
                            ((1, 2, group), (65535, 12)), ((1, 3, group), (0, 13))):
            if seen.get(key) != {wanted}:
                errors.append(f"slot {key[0]} symbol {key[1]} group {group}: "
                              f"{sorted(map(str, seen.get(key, ())))}, expected {wanted}")
    await switch_counters(env, model, 3 * plan.groups, 0, errors)
    await registers(env, model, report, ["DL_MISSING_CNT", "SWAP_CNT", "CARRY_CNT"], errors)
    require(errors)


# SRS groups dropped at ingress

@cocotb.test(timeout_time=400, timeout_unit="ms")
async def tdd_srs_dropped(dut):
    """SRS O of every group in symbol 1 is in force from symbol 5. A burst of SRS N in symbol 6
    for groups 0 to 15, four cycles apart, has groups 8 to 15 dropped as NO_SLOT, and N of group
    16 is dropped for its length. The dropped groups keep O, the others switch to N at symbol 10,
    and nothing is cancelled."""
    seed = 8001
    env, plan = await tdd_plan(dut, "tdd_srs_dropped", 300_000, 68, seed)
    groups = plan.groups
    burst = 16
    layers = [1] * burst + [2]
    plan.plan(900, layers, layers, srs=[1, 6])
    expect = await begin(plan, 900)
    plan.dl(900, 0)
    plan.dl(900, 1)
    plan.ce(1, 900, 1)
    for symbol in range(2, 5):
        plan.dl(900, symbol)
    plan.ready()
    plan.dl(900, 5)
    plan.ready()
    plan.ce(1, 900, 6, groups=range(burst), period=4)
    plan.ready()
    plan.ce(1, 900, 6, groups=[burst], layers=1)
    plan.dl(900, 6)
    for symbol in range(7, 10):
        plan.dl(900, symbol)
    plan.ready()
    for symbol in (10, 11):
        plan.dl(900, symbol)
    kept = set(range(burst // 2))
    for group in range(groups):
        for symbol in range(12):
            if symbol < 5:
                want = "missing"
            elif symbol >= 10 and group in kept:
                want = (900, 6)
            else:
                want = (900, 1)
            expect.downlink(900, symbol, group, want)
    await plan.run()
    model, report, errors = await close(env, plan, expect)
    await ce_drop_counts(env, errors, {}, {"NO_SLOT": burst - len(kept), "LENGTH": 1})
    info = await env.regs.read("CE_DROP_INFO")
    wanted = CE_CAUSES["LENGTH"] | burst << 8 | 1 << 15
    if info != wanted:
        errors.append(f"CE_DROP_INFO {info:#x}, expected {wanted:#x}")
    await switch_counters(env, model, groups + len(kept), 0, errors)
    await registers(env, model, report, ["DL_MISSING_CNT", "RETIRE_DL_CNT", "CE_DROP_INFO"],
                    errors)
    require(errors)


# resets in mid-refresh

async def reset_mid_refresh(dut, name, soft):
    """O (symbol 1) is current and N (symbol 5) pending with its jobs in flight when the reset
    comes. A layer beat and an APB read fall in the first cycle after it. Every group is then
    missing, also where N would have activated, until N2 (symbol 9), counted after the reset, is
    promoted. DL_SWITCH is 3 before the reset, which the soft reset keeps and rst_n returns
    to 4."""
    seed = 8101 + int(soft)
    n_prb = 8
    env, plan = await tdd_plan(dut, name, 200_000, n_prb, seed, switch=3)
    groups = plan.groups
    slot = 1100
    layers = layer_plan(groups, seed)
    plan.plan(slot, layers, layers, srs=[1, 5, 9])
    expect = await begin(plan, slot)
    plan.dl(slot, 0)
    plan.dl(slot, 1)
    plan.ce(1, slot, 1)
    for symbol in (2, 3):
        plan.dl(slot, symbol)
    plan.ready()
    for symbol in (4, 5, 6):
        plan.dl(slot, symbol)
    for group in range(groups):
        for symbol in range(7):
            expect.downlink(slot, symbol, group, (slot, 1) if symbol >= 4 else "missing")

    # N is counted after every output of symbol 6 has left, and its jobs are in flight
    plan.wait(DL_LATENCY + 20)
    plan.ce(1, slot, 5)
    reset_tick = plan.ce_end + 20
    errors = []
    await env.until(reset_tick - 40)
    promoted = await env.regs.read_addr(tt.DL_PROMOTE_CNT)
    if promoted != groups:
        errors.append(f"DL_PROMOTE_CNT {promoted} before the reset, expected {groups}")

    if soft:
        done = await soft_reset_at(env, reset_tick)
        first = done + SOFT_RST_CYCLES + 1
        read_addr_at(env, first - 2, tt.DL_PROMOTE_CNT)
        wanted_read, switch = promoted, 3
    else:
        low, high = reset_tick, reset_tick + 6
        env.reset.schedule(low, 0)
        env.reset.schedule(high, 1)
        first = high + 2
        read_addr_at(env, high, tt.DL_SWITCH)
        wanted_read, switch = 4, 4
    # one layer beat in the first cycle after the reset, the first subcarrier of symbol 7
    beat = plan.down.data(slot, 7, first, subcarriers=[0], last_on_end=False, send=False)[0]
    env.dl.send(beat)
    await env.until(first + 120)
    reads = [t for t in env.apb_monitor.transfers if t["cycle"] >= first and not t["write"]]
    if not reads or reads[0]["cycle"] != first + 1 or reads[0]["rdata"] != wanted_read:
        errors.append(f"APB read in the first cycle after the reset: "
                      f"{reads[0] if reads else None}, expected completion at {first + 1} "
                      f"reading {wanted_read}")
    if not soft:
        # ENABLE is 0 after rst_n, and the tables and the shadow are cleared
        if await env.regs.read("DL_DROP_CNT") != 1:
            errors.append("the layer beat after rst_n is not counted in DL_DROP_CNT")
        await configure(env, n_prb)
        plan.shadow = [[0, 0, 0] for _ in range(groups)]
        await plan.program(slot)
    else:
        got = dl_seen(env).get((slot, 7, 0))
        if got != {"missing"}:
            errors.append(f"the layer beat in the first cycle after the soft reset gives "
                          f"{sorted(map(str, got or ()))}, expected missing")

    # every commit under way has had time to land, and none may be used
    plan.t = env.cycle + WEIGHT_LATENCY + 600
    start_symbol = 8
    plan.dl(slot, start_symbol)
    plan.ce(1, slot, 9, at=plan.t)
    plan.dl(slot, 9)
    plan.dl(slot, 10)
    plan.ready()
    for symbol in (11, 12, 13):
        plan.dl(slot, symbol)
    activates = 9 + switch
    for group in range(groups):
        for symbol in range(start_symbol, 14):
            expect.downlink(slot, symbol, group, (slot, 9) if symbol >= activates else "missing")
    await env.until(plan.t)
    model, report, errors2 = await close(env, plan, expect)
    errors += errors2
    swaps = await env.regs.read("SWAP_CNT")
    if swaps != 1:
        errors.append(f"SWAP_CNT {swaps}, expected 1 (one boundary since the last rst_n)")
    await counter(env, model, tt.DL_SWITCH, "DL_SWITCH", switch, errors)
    promoted_after = groups * (2 if soft else 1)
    await switch_counters(env, model, promoted_after, 0, errors)
    await registers(env, model, report, ["DL_MISSING_CNT", "DL_DROP_CNT"], errors)
    require(errors)


@cocotb.test(timeout_time=300, timeout_unit="ms")
async def tdd_soft_reset_mid_refresh(dut):
    await reset_mid_refresh(dut, "tdd_soft_reset_mid_refresh", soft=True)


@cocotb.test(timeout_time=300, timeout_unit="ms")
async def tdd_rst_n_mid_refresh(dut):
    await reset_mid_refresh(dut, "tdd_rst_n_mid_refresh", soft=False)


# window transfers that meet the shadow copy after a swap

@cocotb.test(timeout_time=200, timeout_unit="ms")
async def tdd_window_after_swap(dut):
    """A write of group 0's layer counts, a read of it, a read of ID and a write of
    ALLOC_CTRL.ARM start at a sweep of offsets around each of several swaps. The window
    transfers that meet the copy complete after wait states, the read returns the written
    value, ID keeps its one wait state, and the next boundary takes the written counts."""
    seed = 8201
    env, plan = await tdd_plan(dut, "tdd_window_after_swap", 200_000, 4, seed)
    offsets = [-6, -4, -3, -2, -1, 0, 1, 2, 3, 5, 8, 20, 60]
    counts = [3, 0, 7, 0, 16, 1, 0, 5, 0, 2, 9, 0, 4, 6]
    slots = [1300 + index for index in range(len(offsets) + 1)]
    for slot, layers in zip(slots, counts):
        plan.plan(slot, layers, layers)
    expect = await begin(plan, slots[0])
    spacing = 400
    base = plan.t
    for index, slot in enumerate(slots):
        plan.t = base + index * spacing
        plan.dl(slot, 0)
    address = tt.window_address(0, 0)
    errors = []
    window_reads = []
    for index, offset in enumerate(offsets):
        boundary = plan.slot_first[slots[index]]
        value = plan.words(slots[index + 1])[0][0]
        tick = boundary + offset
        await env.until(tick - 1)
        env.schedule(tick, lambda value=value: (
            env.regs.master.write_nowait(address, value),
            env.regs.master.read_nowait(address),
            env.regs.master.read_nowait(env.regs.address("ID")),
            env.regs.master.write_nowait(tt.ALLOC_CTRL, 1)))
        window_reads.append((tick, value))
        plan.shadow[0][0] = value
        await env.until(boundary + spacing - 60)
    await env.until(plan.slot_first[slots[-1]] + 200)

    # transfers in order: write, window read, ID read, arm, for each offset
    transfers = [t for t in env.apb_monitor.transfers if t["cycle"] > plan.slot_first[slots[0]]
                 - 10]
    groups_of_four = [transfers[4 * i:4 * i + 4] for i in range(len(offsets))]
    durations = []
    steps = set()
    for (tick, value), group in zip(window_reads, groups_of_four):
        if len(group) != 4:
            errors.append(f"transfers started at cycle {tick}: {len(group)} of 4 completed")
            continue
        write, read, ident, arm = group
        if read["rdata"] != value:
            errors.append(f"window read after the write at cycle {tick} returned "
                          f"{read['rdata']:#x}, expected {value:#x}")
        if ident["rdata"] != env.regs.map.reset("ID"):
            errors.append(f"ID read after the window read at cycle {tick}: {ident}")
        steps.add(ident["cycle"] - read["cycle"])
        durations.append(write["cycle"] - tick)
        if write["cycle"] - tick > 80 + 4:
            errors.append(f"window write started at cycle {tick} completed at "
                          f"{write['cycle']}, more than 80 cycles of copy later")
    record("tdd_window_after_swap_write_cycles", durations)
    # an ID read right behind a stalled window read keeps its one wait state
    if len(steps) != 1:
        errors.append(f"ID reads completed {sorted(steps)} cycles after the window reads")
    if max(durations, default=0) <= 3:
        errors.append(f"cover: no window write waited for the shadow copy ({durations})")

    # a write that completes before the boundary cycle reaches that boundary's table, one that
    # completes in it or later reaches the next
    for index, ((tick, value), group) in enumerate(zip(window_reads, groups_of_four)):
        if len(group) != 4:
            continue
        slot = slots[index]
        early = group[0]["cycle"] < plan.slot_first[slot]
        layers = (value >> 8) & 0x1F if early else plan.entries[slot][0]["dl_layers"]
        expect.downlink(slot, 0, 0, "missing" if layers else "zero")
    model, report, errors2 = await close(env, plan, expect)
    errors += errors2
    for occ in model.dl_occurrences:
        seen = dl_seen(env).get((occ.slot, occ.symbol, occ.group))
        wanted = "zero" if occ.layers == 0 else "missing"
        if seen != {wanted}:
            errors.append(f"slot {occ.slot} group {occ.group}: {sorted(map(str, seen or ()))}, "
                          f"the model's table gives {occ.layers} layers")
    await registers(env, model, report, ["SWAP_CNT", "CARRY_CNT", "DL_MISSING_CNT"], errors)
    require(errors)


# design review D1: a commit that meets the promotion of its own version

@cocotb.test(timeout_time=1000, timeout_unit="ms")
async def tdd_commit_meets_promotion(dut):
    """In each of many slots an SRS of both groups in symbol 2 activates at symbol 6, and the
    first beat of symbol 6 follows the last CE beat by a delay swept a few cycles further each
    slot, so that the commit lands before, with or after the promotion. The occurrence may use
    the version or be missing, but symbols 0 and 1 of the next slot, 2,000 cycles on, must use it.
    The commits outnumber the bank's slots, so a slot freed while its version is current would be
    overwritten and show in the precoded values."""
    seed = 8301
    env, plan = await tdd_plan(dut, "tdd_commit_meets_promotion", 600_000, 8, seed)
    groups = plan.groups
    rounds = 80
    # the sweep spans the job latency, which is longer at the larger configuration
    step = 9 if NUM_LAYER <= 4 else 20
    first = 1500
    layers = layer_plan(groups, seed)
    plan.plan(first, layers, layers, srs=[2])
    for index in range(1, rounds + 1):
        plan.plan(first + index, layers, layers, srs=[2], arm=False)
    expect = await begin(plan, first)
    for index in range(rounds + 1):
        slot = first + index
        plan.ready()
        for symbol in (0, 1):
            plan.dl(slot, symbol)
            for group in range(groups):
                expect.downlink(slot, symbol, group, (slot - 1, 2) if index else "missing")
        if index == rounds:
            break
        ce = plan.ce(1, slot, 2)
        plan.t = ce[-1].at + 20 + step * index
        for symbol in (6, 7):
            plan.dl(slot, symbol)
            for group in range(groups):
                expect.downlink(slot, symbol, group, (slot, 2))
    await plan.run()
    model, report, errors = await close(env, plan, expect)
    await switch_counters(env, model, groups * rounds, 0, errors)
    await ce_drop_counts(env, errors, {}, {})
    await registers(env, model, report, ["DL_MISSING_CNT", "CARRY_CNT"], errors)
    latency = await env.regs.read("WLAT_DL_MAX")
    record("tdd_commit_meets_promotion_wlat_dl_max", latency)
    require(errors)


# an SRS group counted in the cycle of an occurrence's first beat

@cocotb.test(timeout_time=500, timeout_unit="ms")
async def tdd_srs_meets_occurrence(dut):
    """SRS A of both groups in symbol 2 activates at symbol 6. SRS B of group 0 in symbol 3 has
    its last CE beat a few cycles before, in or after the cycle of group 0's first beat in symbol
    6, one offset per slot. B counted in that cycle or before cancels A, so symbol 6 keeps the
    version before; B counted after it finds A promoted."""
    seed = 8401
    env, plan = await tdd_plan(dut, "tdd_srs_meets_occurrence", 400_000, 8, seed)
    groups = plan.groups
    offsets = [60, -3, -2, -1, 0, 1, 2, 3]
    first = 1900
    layers = layer_plan(groups, seed)
    for index in range(len(offsets) + 1):
        plan.plan(first + index, layers, layers, srs=[2, 3], arm=index == 0)
    expect = await begin(plan, first)
    current = {0: "missing", 1: "missing"}
    promoted = cancelled = 0
    for index, offset in enumerate(offsets + [None]):
        slot = first + index
        plan.ready()
        for symbol in (0, 1):
            plan.dl(slot, symbol)
            for group in range(groups):
                expect.downlink(slot, symbol, group, current[group])
        if offset is None:
            break
        plan.ce(1, slot, 2)
        plan.ready()
        occurrence = plan.t
        beats = 2 * plan.entries[slot][0]["dl_layers"]
        ce = plan.ce(1, slot, 3, groups=[0], at=occurrence + offset - (beats - 1))
        if ce[-1].at != occurrence + offset:
            raise AssertionError(f"test setup: the last CE beat is at {ce[-1].at}, not "
                                 f"{occurrence + offset}")
        plan.dl(slot, 6)
        plan.dl(slot, 7)
        plan.ready()
        plan.dl(slot, 8)
        expect.downlink(slot, 6, 0, current[0] if offset <= 0 else (slot, 2))
        for symbol in (7, 8):
            expect.downlink(slot, symbol, 0, (slot, 3))
        for symbol in (6, 7, 8):
            expect.downlink(slot, symbol, 1, (slot, 2))
        promoted += 2 + int(offset > 0)
        cancelled += int(offset <= 0)
        current = {0: (slot, 3), 1: (slot, 2)}
    await plan.run()
    model, report, errors = await close(env, plan, expect)
    await switch_counters(env, model, promoted, cancelled, errors)
    await registers(env, model, report, ["DL_MISSING_CNT", "CARRY_CNT"], errors)
    require(errors)


# promotion at occurrences that fetch nothing

@cocotb.test(timeout_time=300, timeout_unit="ms")
async def tdd_promote_without_fetch(dut):
    """A pending version is promoted at an occurrence made missing by the spacing rule (group 1
    in slot 1800 symbol 10, 8 cycles after group 0) and at one with no layers (group 2 in slot
    1801 symbol 1). A newer SRS counted right after each would cancel the version had it stayed
    pending, so the following occurrences show whether it was promoted."""
    seed = 8501
    env, plan = await tdd_plan(dut, "tdd_promote_without_fetch", 300_000, 12, seed)
    groups = plan.groups
    x = 1800
    layers = layer_plan(groups, seed)
    plan.plan(x, layers, layers, srs=[1, 6, 11])
    plan.plan(x + 1, layers, layers[:2] + [0])
    plan.plan(x + 2, 0, layers, srs=[0])
    expect = await begin(plan, x)

    first_version(plan, expect, x)
    plan.ce(1, x, 6)
    plan.ready()
    # group 0 holds four subcarriers, so group 1 starts 8 cycles after it
    plan.dl(x, 10, subcarriers=[0, 1, 2, 3] + list(range(SC_PER_GROUP, 3 * SC_PER_GROUP)))
    plan.ce(1, x, 11, groups=[1, 2])
    plan.ready()
    plan.dl(x, 12)
    plan.dl(x + 1, 0)
    plan.dl(x + 1, 1)
    # the uplink stream opens slot 1802, whose SRS of group 2 follows the occurrence with no layers
    plan.ul(x + 2, 0)
    plan.ce(1, x + 2, 0, groups=[2])
    plan.ready()
    plan.dl(x + 2, 0)
    plan.dl(x + 2, 1)
    plan.ready()
    plan.dl(x + 2, 4)
    for group in range(groups):
        expect.downlink(x, 10, group, "missing" if group == 1 else (x, 6))
        expect.downlink(x, 12, group, (x, 6))
        expect.downlink(x + 1, 0, group, "zero" if group == 2 else (x, 6))
        expect.downlink(x + 1, 1, group, {0: (x, 6), 1: (x, 11), 2: "zero"}[group])
        for symbol in (0, 1):
            expect.downlink(x + 2, symbol, group, {0: (x, 6), 1: (x, 11), 2: (x, 11)}[group])
        expect.downlink(x + 2, 4, group, {0: (x, 6), 1: (x, 11), 2: (x + 2, 0)}[group])
    await plan.run()
    model, report, errors = await close(env, plan, expect)
    await switch_counters(env, model, 3 * groups, 0, errors)
    await registers(env, model, report, ["DL_MISSING_CNT", "DL_FRAMING_CNT", "SWAP_CNT",
                                         "MISSING_CNT"], errors)
    require(errors)


# random TDD traffic against the model

async def random_tdd(dut, name, seed, n_prb, slots=6):
    """Random frames: each slot has a random run of downlink symbols, a guard and uplink symbols,
    random layer counts (some zero), DMRS and SRS symbols, and DL_SWITCH is drawn once. The CE of
    a symbol follows its data by zero to three symbols, so it can arrive after the next slot has
    started. The model decides every outcome."""
    rng = random.Random(seed)
    switch = rng.randint(1, 14)
    env, plan = await tdd_plan(dut, name, 600_000, n_prb, seed, switch=switch)
    groups = plan.groups
    first = rng.randrange(65536)
    layouts = []
    table = None
    for index in range(slots):
        slot = (first + index) & 0xFFFF
        arm = index == 0 or rng.random() < 0.8
        # a slot that carries the table before it keeps that slot's symbols, so that DMRS
        # symbols always carry uplink data
        if arm:
            downlink = rng.choice([14, 14, 10, 6, 0])
            uplink = list(range(min(14, downlink + rng.choice([0, 2])), 14))
            ul_layers = [rng.choice([0, 1, 3, 8, 16]) for _ in range(groups)]
            dl_layers = [rng.choice([0, 2, 5, 11, 16]) for _ in range(groups)]
            dmrs = [sorted(rng.sample(uplink, min(len(uplink), rng.randint(0, 2))))
                    for _ in range(groups)]
            srs = [sorted(rng.sample(uplink or list(range(14)), rng.randint(0, 2)))
                   for _ in range(groups)]
            table = (ul_layers, dl_layers, dmrs, srs)
        # a slot without an armed shadow carries the table before it
        ul_layers, dl_layers, dmrs, srs = table
        plan.plan(slot, ul_layers, dl_layers, dmrs=dmrs, srs=srs, arm=arm)
        layouts.append((slot, downlink, uplink))
    expect = await begin(plan, first)
    pending = []
    for slot, downlink, uplink in layouts:
        entries = plan.entries[slot]
        for symbol in range(14):
            if symbol < downlink:
                plan.dl(slot, symbol, spacing=rng.choice([2, 2, 3]))
            elif symbol in uplink:
                plan.ul(slot, symbol, spacing=rng.choice([1, 1, 2]))
            else:
                plan.wait(200)
            for direction, field in ((0, "dmrs_mask"), (1, "srs_mask")):
                ce_groups = [g for g in range(groups) if entries[g][field] >> symbol & 1]
                if ce_groups:
                    pending.append([rng.randint(0, 3), direction, slot, symbol, ce_groups])
            # uplink CE groups go in symbol order, because an older version published after a
            # newer one replaces it in the uplink bank; SRS groups may overtake each other
            uplink_held = False
            for item in list(pending):
                item[0] -= 1
                if item[0] < 0 and not (item[1] == 0 and uplink_held):
                    pending.remove(item)
                    plan.ce(item[1], item[2], item[3], groups=item[4])
                elif item[1] == 0:
                    uplink_held = True
    for item in pending:
        plan.ce(item[1], item[2], item[3], groups=item[4])
    await plan.run()
    model, report, errors = await close(env, plan, expect, wait=200)
    outcomes = Counter(occ.outcome for occ in model.dl_occurrences)
    dut._log.info(f"DL_SWITCH {switch}, downlink outcomes {dict(outcomes)}, switch events "
                  f"{Counter(event[1] for event in model.switch_events)}")
    for name_ in ("DL_PROMOTE_CNT", "DL_CANCEL_CNT"):
        value = await env.regs.read(name_)
        low, high = model.register_range(name_)
        if not low <= value <= high:
            errors.append(f"{name_} reads {value}, model {low} to {high}")
    await ce_drop_counts(env, errors, *model_drops(model))
    await registers(env, model, report, ["DL_MISSING_CNT", "MISSING_CNT", "SWAP_CNT", "CARRY_CNT",
                                         "DL_FRAMING_CNT", "UL_FRAMING_CNT"], errors)
    require(errors)


@cocotb.test(timeout_time=1000, timeout_unit="ms")
async def tdd_random_a(dut):
    await random_tdd(dut, "tdd_random_a", seed=8601, n_prb=12)


@cocotb.test(timeout_time=1000, timeout_unit="ms")
async def tdd_random_b(dut):
    await random_tdd(dut, "tdd_random_b", seed=8602, n_prb=7)


# slot boundaries from both streams in one cycle

@cocotb.test(timeout_time=200, timeout_unit="ms")
async def tdd_boundary_both_streams(dut):
    """The first beats of an uplink and a downlink symbol of slot 2001 in one cycle make one
    boundary. An uplink beat that opens slot 2002 in the cycle of a layer beat of slot 2001 leaves
    that beat on the table of 2001. Beats of slots 2004 (uplink) and 2003 (downlink) in one cycle
    make one boundary to 2004, and slot 2003 never gets a table, so its layers count as 0."""
    env, plan = await tdd_plan(dut, "tdd_boundary_both_streams", 200_000, 8, 8701)
    tables = {2000: [3, 0], 2001: [0, 5], 2002: [4, 4], 2004: [2, 0]}
    for slot, layers in tables.items():
        plan.plan(slot, 0, list(layers))
    expect = await begin(plan, 2000)
    gap = 400
    steps = [((2000, 0), None), ((2001, 1), (2001, 0)), ((2001, 2), (2002, 0)),
             ((2003, 0), (2004, 0)), ((2004, 1), None)]
    starts = []
    for (dl_slot, dl_symbol), uplink in steps:
        at = plan.t
        plan.dl(dl_slot, dl_symbol, at=at)
        if uplink is not None:
            plan.ul(*uplink, at=at)
        starts.append(at)
        plan.t = at + gap
    for index, slot in ((1, 2001), (2, 2002), (3, 2004)):
        await env.until(starts[index - 1] + 4)
        await plan.program(slot)
        if env.cycle >= starts[index] - 1:
            raise AssertionError(f"test setup: slot {slot} programmed too late")
    wanted = {(2000, 0): tables[2000], (2001, 1): tables[2001], (2001, 2): tables[2001],
              (2003, 0): [0, 0], (2004, 1): tables[2004]}
    for (slot, symbol), layers in wanted.items():
        for group in range(plan.groups):
            expect.downlink(slot, symbol, group, "missing" if layers[group] else "zero")
    model, report, errors = await close(env, plan, expect)
    for name, value in (("SWAP_CNT", 4), ("CARRY_CNT", 0)):
        read = await env.regs.read(name)
        if read != value:
            errors.append(f"{name} reads {read}, expected {value}")
    boundaries = [(cycle, slot) for cycle, slot, _, _ in model.boundaries]
    if [slot for _, slot in boundaries] != [2000, 2001, 2002, 2004]:
        errors.append(f"model: boundaries {boundaries}")
    await registers(env, model, report, ["DL_MISSING_CNT", "SWAP_CNT", "MISSING_CNT"], errors)
    require(errors)


# a version whose weights are discarded under PIVOT.SKIP

@cocotb.test(timeout_time=300, timeout_unit="ms")
async def tdd_pivot_skip_switch(dut):
    """SRS P of group 0 in slot 2101 comes from a rank-deficient channel and its weights are
    discarded under PIVOT.SKIP. P is still promoted at its activation, so group 0 is missing from
    there until Q of slot 2102 is promoted, while group 1 switches normally."""
    env, plan = await tdd_plan(dut, "tdd_pivot_skip_switch", 300_000, 8, 8801)
    threshold = (1 << 23) // 100
    await env.regs.write("PIVOT", threshold | 1 << 31)
    layers = fit([NUM_LAYER, 12])
    for slot, kinds in ((2100, None), (2101, ["rank_deficient", "rayleigh"]), (2102, None)):
        plan.plan(slot, layers, layers, srs=[1], kinds=kinds)
    # no regularization, so that the pair of equal columns leaves a pivot below the threshold
    plan.entries[2101][0]["dl_reg"] = 0
    history = defaultdict(list)
    expect = await begin(plan, 2100)
    dl_only(plan, expect, history, 4, [(2100, range(9), (1,)), (2101, range(9), (1,)),
                                       (2102, range(9), (1,))])
    # group 0 has no loaded weights from P's activation until Q's
    for slot, symbol in [(2101, s) for s in range(5, 9)] + [(2102, s) for s in range(5)]:
        expect.downlink(slot, symbol, 0, "missing")
    await plan.run()
    model, report, errors = await close(env, plan, expect)
    flagged = {(job.slot, job.group) for job in model.dl_jobs if job.result["pivot_flag"]}
    if flagged != {(2101, 0)}:
        errors.append(f"test setup: the model flags the jobs {sorted(flagged)}, the test needs "
                      "group 0 of slot 2101 alone")
    await switch_counters(env, model, 3 * plan.groups, 0, errors)
    await registers(env, model, report, ["DL_MISSING_CNT", "PIVOT_CNT"], errors)
    require(errors)


# a reset in the middle of the shadow copy

async def reset_mid_copy(dut, name, soft):
    """A reset comes 40 cycles after a swap, while the shadow copy runs. The soft reset keeps the
    tables, the shadow and its copy, so a window read in the first cycle after it returns the
    programmed words; rst_n clears them, so the shadow reads 0. The next boundary then takes the
    shadow as it reads."""
    n_prb = 16
    env, plan = await tdd_plan(dut, name, 100_000, n_prb, 8901 + int(soft))
    layers = [3, 0, 5, 0]
    plan.plan(2200, 0, fit(layers), srs=[3])
    plan.plan(2201, 0, fit(layers), srs=[3])
    expect = await begin(plan, 2200)
    boundary = plan.t
    plan.dl(2200, 0)
    errors = []
    first_read = tt.window_address(0, 0)
    # the missing event of the symbol's first occurrence is reported before the reset comes
    if soft:
        done = await soft_reset_at(env, boundary + 40)
        first = done + SOFT_RST_CYCLES + 1
    else:
        env.reset.schedule(boundary + 40, 0)
        env.reset.schedule(boundary + 46, 1)
        first = boundary + 48
    read_addr_at(env, first - 2, first_read)
    await env.until(first + 120)
    reads = [t for t in env.apb_monitor.transfers if t["cycle"] >= first and not t["write"]]
    programmed = plan.words(2200)
    wanted = programmed[0][0] if soft else 0
    if not reads or reads[0]["rdata"] != wanted:
        errors.append(f"window read in the first cycle after the reset: "
                      f"{reads[0] if reads else None}, expected {wanted:#x}")
    for group in range(plan.groups):
        for word in range(3):
            value = await env.regs.read_addr(tt.window_address(group, word))
            wanted = programmed[group][word] if soft else 0
            if value != wanted:
                errors.append(f"shadow group {group} word {word} reads {value:#x} after the "
                              f"reset, expected {wanted:#x}")
    armed = await env.regs.read("ALLOC_CTRL")
    if armed:
        errors.append(f"ALLOC_CTRL reads {armed} after the swap and the reset")
    if not soft:
        await configure(env, n_prb, switch=4)
        plan.shadow = [[0, 0, 0] for _ in range(plan.groups)]
    await plan.program(2201)
    plan.t = max(plan.t, env.cycle + 20)
    plan.dl(2201, 0)
    for group, count in enumerate(fit(layers)):
        expect.downlink(2201, 0, group, "missing" if count else "zero")
    model, report, errors2 = await close(env, plan, expect)
    errors += errors2
    await registers(env, model, report, ["SWAP_CNT", "CARRY_CNT", "DL_MISSING_CNT"], errors)
    require(errors)


@cocotb.test(timeout_time=100, timeout_unit="ms")
async def tdd_soft_reset_mid_copy(dut):
    await reset_mid_copy(dut, "tdd_soft_reset_mid_copy", soft=True)


@cocotb.test(timeout_time=100, timeout_unit="ms")
async def tdd_rst_n_mid_copy(dut):
    await reset_mid_copy(dut, "tdd_rst_n_mid_copy", soft=False)


@cocotb.test(timeout_time=1000, timeout_unit="ms")
async def tdd_random_c(dut):
    await random_tdd(dut, "tdd_random_c", seed=8603, n_prb=20, slots=8)


# an SRS group counted twice with one tag

async def same_tag_twice(dut, name, settled, seed):
    """Group 0's SRS of slot 2300 symbol 2 is counted twice, with different estimates. The second
    count cancels the first pending version and starts a new one with the same tag, which only a
    commit after that count loads, so from the activation at symbol 6 group 0 must use the second
    estimate's weights. With settled, the first job commits before the second count; otherwise
    both commit after it."""
    env, plan = await tdd_plan(dut, name, 200_000, 8, seed)
    slot = 2300
    layers = layer_plan(plan.groups, seed)
    plan.plan(slot, layers, layers, srs=[2])
    expect = await begin(plan, slot)
    plan.dl(slot, 0)
    plan.dl(slot, 1)
    plan.ce(1, slot, 2)
    if settled:
        plan.ready()
    traffic = plan.down.traffic
    other = traffic.channel(layers[0], ("second estimate", slot, 2, 0))
    at = max(plan.ce_free, plan.t)
    beats = traffic.ce_group(slot, 2, 0, other, at, direction=1)
    env.ce.extend(beats)
    plan.ce_last[(1, slot, 2, 0)] = beats[-1].at
    plan.ce_free = plan.ce_end = beats[-1].at + 2
    plan.ready()
    for symbol in (6, 7):
        plan.dl(slot, symbol)
    for group in range(plan.groups):
        for symbol in (0, 1):
            expect.downlink(slot, symbol, group, "missing")
        for symbol in (6, 7):
            expect.downlink(slot, symbol, group, (slot, 2))
    await plan.run()
    model, report, errors = await close(env, plan, expect)
    for occ in model.dl_occurrences:
        if occ.symbol in (6, 7) and occ.group == 0:
            lasts = [job.cycle_last for job in occ.candidates]
            if occ.outcome != "weights" or lasts != [beats[-1].cycle]:
                errors.append(f"model: symbol {occ.symbol} group 0 is {occ.outcome} with jobs "
                              f"ending at {lasts}, the test needs the second estimate's job")
    await switch_counters(env, model, plan.groups, 1, errors)
    await registers(env, model, report, ["DL_MISSING_CNT", "RETIRE_DL_CNT"], errors)
    require(errors)


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def tdd_same_tag_settled(dut):
    await same_tag_twice(dut, "tdd_same_tag_settled", settled=True, seed=9001)


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def tdd_same_tag_back_to_back(dut):
    await same_tag_twice(dut, "tdd_same_tag_back_to_back", settled=False, seed=9011)


# an SRS group that starts around the slot boundary of its own slot

@cocotb.test(timeout_time=300, timeout_unit="ms")
async def tdd_srs_meets_boundary(dut):
    """The first CE beat of an SRS group of slot 2400 + k comes a cycle before, in, or a few cycles
    after the cycle of the layer beat that opens that slot, one offset per slot. A group that
    starts in the boundary cycle or before finds no table and is dropped as LATE, so the version
    before stays in force at symbol 5; one that starts later is counted and used."""
    seed = 9101
    env, plan = await tdd_plan(dut, "tdd_srs_meets_boundary", 300_000, 4, seed)
    offsets = [5, -1, 0, 1, 2, 3]
    first = 2400
    layers = fit([6])
    for index in range(len(offsets)):
        plan.plan(first + index, layers, layers, srs=[0], arm=index == 0)
    expect = await begin(plan, first)
    current = "missing"
    late = 0
    for index, offset in enumerate(offsets):
        slot = first + index
        plan.ready()
        boundary = plan.t
        plan.dl(slot, 0)
        expect.downlink(slot, 0, 0, current)
        plan.ce(1, slot, 0, at=boundary + offset)
        if offset <= 0:
            late += 1
        else:
            current = (slot, 0)
        plan.ready()
        plan.dl(slot, 5)
        expect.downlink(slot, 5, 0, current)
    await plan.run()
    model, report, errors = await close(env, plan, expect)
    await ce_drop_counts(env, errors, {}, {"LATE": late})
    await switch_counters(env, model, len(offsets) - late, 0, errors)
    await registers(env, model, report, ["DL_MISSING_CNT", "CARRY_CNT"], errors)
    require(errors)


# a group twice in one symbol, and DL_SWITCH written with versions pending

def passes_seen(env, slot, symbol):
    """Outcomes of each group in each pass over one symbol, a pass ending where the subcarrier
    goes back."""
    seen = defaultdict(set)
    passes = 0
    previous = None
    for beat in env.dl_monitor.beats:
        beat_slot, beat_symbol, subc, _ = beat.key
        if (beat_slot, beat_symbol) != (slot, symbol):
            continue
        if previous is not None and subc < previous:
            passes += 1
        previous = subc
        seen[(passes, subc // SC_PER_GROUP)].add(dl_outcome(beat.user_word))
    return seen


@cocotb.test(timeout_time=300, timeout_unit="ms")
async def tdd_repeat_group_switch(dut):
    """DL_SWITCH 1. Symbol 4 of slot 600 runs over both groups without tlast and then jumps back
    to subcarrier 0 and runs again. Between the two passes SRS B of group 0 (symbol 3, activation
    4) and SRS C of group 1 (symbol 12, activation 13) are counted and loaded. The second
    occurrence of group 0 promotes B while its first used A, and group 1 keeps A until symbol
    13."""
    seed = 8701
    env, plan = await tdd_plan(dut, "tdd_repeat_group_switch", 200_000, 8, seed, switch=1)
    x = 600
    layers = layer_plan(plan.groups, seed)
    plan.plan(x, layers, layers, srs=[[0, 3], [0, 12]])
    expect = await begin(plan, x)
    plan.dl(x, 0)
    plan.ce(1, x, 0)
    plan.ready()
    first_pass = plan.dl(x, 4, last_on_end=False)
    plan.ce(1, x, 3, groups=[0])
    plan.ce(1, x, 12, groups=[1])
    plan.ready()
    second_pass = plan.dl(x, 4)
    plan.dl(x, 5)
    plan.dl(x, 13)
    for group in range(plan.groups):
        expect.downlink(x, 0, group, "missing")
        expect.downlink(x, 5, group, ((x, 3), (x, 0))[group])
        expect.downlink(x, 13, group, ((x, 3), (x, 12))[group])
    await plan.run()
    model, report, errors = await close(env, plan, expect)

    wanted = {(0, 0): (x, 0), (0, 1): (x, 0), (1, 0): (x, 3), (1, 1): (x, 0)}
    seen = passes_seen(env, x, 4)
    for key, version in wanted.items():
        if seen.get(key) != {version}:
            errors.append(f"symbol 4 pass {key[0]} group {key[1]}: "
                          f"{sorted(map(str, seen.get(key, ())))}, the rule gives {version}")
    occurrences = [occ for occ in model.dl_occurrences if (occ.slot, occ.symbol) == (x, 4)]
    required = [(occ.group, occ.outcome, [(v.job.slot, v.job.symbol) for v in occ.required])
                for occ in occurrences]
    if required != [(group, "weights", [version]) for (_, group), version in wanted.items()]:
        errors.append(f"model: symbol 4 occurrences {required}")
    ce_b = plan.ce_last[(1, x, 3, 0)]
    if not first_pass[-1].at < ce_b < second_pass[0].at - WEIGHT_LATENCY:
        errors.append("test setup: SRS B is not counted and loaded between the two passes")
    await switch_counters(env, model, plan.groups + 2, 0, errors)
    await counter(env, model, env.regs.address("DL_FRAMING_CNT"), "DL_FRAMING_CNT", 1, errors)
    await registers(env, model, report, ["DL_MISSING_CNT"], errors)
    require(errors)


@cocotb.test(timeout_time=300, timeout_unit="ms")
async def tdd_switch_write_pending(dut):
    """SRS A of group 0 (slot 610 symbol 6) is counted at DL_SWITCH 4, and DL_SWITCH is written
    to 1 before symbol 8, so A is used from symbol 8 instead of 10. SRS B of group 1 (symbol 9)
    is counted at 1 and DL_SWITCH is written back to 4 before symbol 10, so B is used from
    symbol 13 instead of 10, and A stays current."""
    seed = 8711
    env, plan = await tdd_plan(dut, "tdd_switch_write_pending", 200_000, 8, seed, switch=4)
    x = 610
    layers = layer_plan(plan.groups, seed)
    plan.plan(x, layers, layers, srs=[[1, 6], [1, 9]])
    expect = await begin(plan, x)
    address = env.regs.address("DL_SWITCH")
    plan.dl(x, 0)
    plan.ce(1, x, 1)
    plan.ready()
    plan.dl(x, 5)
    plan.ce(1, x, 6, groups=[0])
    plan.dl(x, 6)
    plan.dl(x, 7)
    plan.ready()
    lower = plan.t - 300
    symbol_8 = plan.dl(x, 8)
    b_last = plan.ce(1, x, 9, groups=[1])[-1].at
    raise_at = b_last + 50
    plan.ready()
    symbol_10 = plan.dl(x, 10)
    for symbol in (11, 12, 13):
        plan.dl(x, symbol)
    for tick, value in ((lower, 1), (raise_at, 4)):
        env.schedule(tick, lambda value=value: env.regs.master.write_nowait(address, value))
    wanted = {0: ("missing", "missing"), 5: ((x, 1), (x, 1)), 6: ((x, 1), (x, 1)),
              7: ((x, 1), (x, 1)), 8: ((x, 6), (x, 1)), 10: ((x, 6), (x, 1)),
              11: ((x, 6), (x, 1)), 12: ((x, 6), (x, 1)), 13: ((x, 6), (x, 9))}
    for symbol, outcomes in wanted.items():
        for group in range(plan.groups):
            expect.downlink(x, symbol, group, outcomes[group])
    await plan.run()
    model, report, errors = await close(env, plan, expect)

    # both writes must complete before the first beat of the symbol they are meant for
    done = [transfer["cycle"] for transfer in env.apb_monitor.writes
            if transfer["addr"] == address and transfer["cycle"] > lower]
    if len(done) != 2 or not (done[0] < symbol_8[0].at and b_last < done[1] < symbol_10[0].at):
        errors.append(f"test setup: DL_SWITCH writes complete at {done}, symbol 8 starts at "
                      f"{symbol_8[0].at} and symbol 10 at {symbol_10[0].at}")
    await switch_counters(env, model, plan.groups + 2, 0, errors)
    await counter(env, model, address, "DL_SWITCH", 4, errors)
    await registers(env, model, report, ["DL_MISSING_CNT", "DL_FRAMING_CNT"], errors)
    require(errors)


@cocotb.test(timeout_time=500, timeout_unit="ms")
async def tdd_switch_write_meets_first_beat(dut):
    """In each slot an SRS of symbol 1 is pending at DL_SWITCH 4 when symbol 3 starts, and a write
    of 1, which makes it due, completes a few cycles before, in or after the cycle of the first
    beat of symbol 3, one offset per slot. A write completing in that cycle or before applies,
    one completing 8 or more cycles after it does not, and in between symbol 3 may use either
    version but must use one. DL_SWITCH goes back to 4 after symbol 6."""
    seed = 8721
    env, plan = await tdd_plan(dut, "tdd_switch_write_meets_first_beat", 400_000, 4, seed)
    offsets = [-2, 0, 1, 4, 5, 6, 7, 8, 9]
    first = 620
    layers = fit([6])
    address = env.regs.address("DL_SWITCH")
    for index in range(len(offsets)):
        plan.plan(first + index, layers, layers, srs=[1], arm=index == 0)
    expect = await begin(plan, first)
    previous = "missing"
    planned = {}
    for index, offset in enumerate(offsets):
        slot = first + index
        plan.dl(slot, 0)
        expect.downlink(slot, 0, 0, previous)
        plan.ce(1, slot, 1)
        plan.ready()
        beats = plan.dl(slot, 3)
        planned[slot] = (beats[0].at, beats[0].at + offset)
        env.schedule(beats[0].at + offset - 3,
                     lambda: env.regs.master.write_nowait(address, 1))
        if offset <= 0:
            expect.downlink(slot, 3, 0, (slot, 1))
        elif offset >= 8:
            expect.downlink(slot, 3, 0, previous)
        plan.dl(slot, 6)
        expect.downlink(slot, 6, 0, (slot, 1))
        env.schedule(plan.t, lambda: env.regs.master.write_nowait(address, 4))
        plan.wait(40)
        previous = (slot, 1)
    await plan.run()
    model, report, errors = await close(env, plan, expect)

    done = sorted(transfer["cycle"] for transfer in env.apb_monitor.writes
                  if transfer["addr"] == address and transfer["wdata"] == 1)
    if done != sorted(write for _, write in planned.values()):
        errors.append(f"test setup: writes of 1 complete at {done}, planned "
                      f"{sorted(write for _, write in planned.values())}")
    seen = dl_seen(env)
    found = {}
    for index, offset in enumerate(offsets):
        slot = first + index
        got = seen.get((slot, 3, 0), set())
        allowed = {(slot, 1), (slot - 1, 1) if index else "missing"}
        if len(got) != 1 or not got <= allowed:
            errors.append(f"slot {slot} symbol 3 with the write {offset} cycles after its first "
                          f"beat: {sorted(map(str, got))}, expected one of "
                          f"{sorted(map(str, allowed))}")
        found[offset] = "new" if got == {(slot, 1)} else "old"
    dut._log.info(f"DL_SWITCH used by symbol 3 by write offset: {found}")
    record("tdd_switch_write_meets_first_beat", found)
    await registers(env, model, report, ["DL_MISSING_CNT", "DL_PROMOTE_CNT", "DL_CANCEL_CNT"],
                    errors)
    require(errors)
