"""Uplink prefetch at the ports: runs of short group occurrences at one beat per cycle, with and
without occurrences of one or two beats before them, on the build that OLM_CFG names."""

import cocotb

from olm_model.structs import CFG_NAME, SC_PER_GROUP, pub_t
from olm_model.top import PUB_LEAD

from tb.drivers import Beat
from tb.scenario import Uplink
from tb.traffic import CE_GROUP_CYCLES, ul_user
from top_cocotb import SYMBOL_GAP, finish, fit, record, registers, require, start
from top_spec_probe_cocotb import expect_ul, reads_as
from top_tdd_cocotb import first_cycles, ul_seen

DEFAULT = CFG_NAME == "CFG_DEFAULT"


def extra_beat(slot, symbol, subc, half, at, last=False):
    return Beat(0, ul_user(slot, symbol, subc, half), last, at,
                {"slot": slot, "symbol": symbol, "subc": subc, "half": half})


async def loaded_slot(env, n_prb, slot, seed, layers=2):
    """Programs a slot whose groups have DMRS in symbol 2, sends symbol 2 and the CE of every
    group, and returns the planner and the cycle from which the weights are published."""
    await env.configure(n_prb=n_prb)
    up = Uplink(env, n_prb, seed=seed)
    up.plan(slot, layers=fit([layers] * up.groups), dmrs=[2])
    await up.program(slot)
    base = env.cycle + 20
    up.data(slot, 2, base)
    up.ce(slot, 2, base + 10)
    return up, base + 10 + up.groups * CE_GROUP_CYCLES + SYMBOL_GAP


def back_to_back(up, slot, symbols, at):
    """Symbols at one beat per cycle, each first beat in the cycle after the tlast before."""
    for symbol in symbols:
        beats = up.data(slot, symbol, at)
        at = beats[-1].at + 1
    return at


async def run_of_symbols(dut, extras, counts):
    """N_PRB 1: symbols 3 to 12 of one slot back to back at one beat per cycle, with the extra
    beats of extras(slot, at) from the cycle after symbol 3 and symbol 4 in the cycle after the
    last of them. Symbols 4 to 12 must come out with the weights, except for the first
    counts["missing"] of them. counts also holds the wanted UL_FRAMING_CNT, UL_LENGTH_CNT and
    UL_LONE_CNT."""
    env = await start(dut)
    slot = 6100
    up, t = await loaded_slot(env, 1, slot, seed=6101)
    beats = up.data(slot, 3, t)
    at = beats[-1].at + 1
    extra = extras(slot, at)
    env.ul.extend(extra)
    back_to_back(up, slot, range(4, 13), max(beat.at for beat in extra) + 1)
    model, report, errors = await finish(env)
    missing = counts["missing"]
    wanted = {(slot, 3, 0): (slot, 0)}
    for symbol in range(4, 13):
        wanted[(slot, symbol, 0)] = "missing" if symbol < 4 + missing else (slot, 0)
    expect_ul(env, wanted, errors)
    await registers(env, model, report, ["MISSING_CNT", "UL_FRAMING_CNT", "UL_LENGTH_CNT",
                                         "UL_LONE_CNT"], errors)
    for name in ("UL_FRAMING_CNT", "UL_LENGTH_CNT", "UL_LONE_CNT"):
        await reads_as(env, name, counts[name], errors)
    require(errors)


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def prefetch_partial_back_to_back(dut):
    """At N_PRB 1, 2, 5 and 6 (a last group of 12 or 24 subcarriers) seven symbols follow each
    other at one beat per cycle after the CE of every group. Every group of every one of them
    uses its weights, group 0 included 24 or 48 cycles after the first beat of the last group."""
    env = await start(dut)
    errors = []
    slot = 6000
    wanted = {}
    for n_prb in (1, 2, 5, 6):
        up, t = await loaded_slot(env, n_prb, slot, seed=6000 + n_prb)
        back_to_back(up, slot, range(3, 10), t)
        for symbol in range(3, 10):
            for group in range(up.groups):
                wanted[(slot, symbol, group)] = (slot, 0)
        await env.settle()
        slot += 1
    model, report, errors2 = await finish(env)
    errors += errors2
    expect_ul(env, wanted, errors)
    await registers(env, model, report, ["MISSING_CNT", "UL_FRAMING_CNT", "UL_LENGTH_CNT",
                                         "UL_LONE_CNT"], errors)
    for name in ("UL_FRAMING_CNT", "UL_LENGTH_CNT", "UL_LONE_CNT"):
        await reads_as(env, name, 0, errors)
    require(errors)


@cocotb.test(timeout_time=400, timeout_unit="ms")
async def prefetch_273_back_to_back(dut):
    """Three symbols of 273 PRBs back to back at one beat per cycle after the CE of every group:
    group 0 of symbols 4 and 5 comes 24 cycles after the first beat of group 68 (12
    subcarriers), and every group uses its weights."""
    env = await start(dut)
    slot = 6273
    up, t = await loaded_slot(env, 273, slot, seed=6273, layers=1)
    back_to_back(up, slot, range(3, 6), t)
    model, report, errors = await finish(env)
    wanted = {(slot, symbol, group): (slot, 0) for symbol in range(3, 6)
              for group in range(up.groups)}
    expect_ul(env, wanted, errors)
    await registers(env, model, report, ["MISSING_CNT", "UL_FRAMING_CNT", "UL_LENGTH_CNT"],
                    errors)
    require(errors)


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def prefetch_after_short_symbol(dut):
    """A symbol of one subcarrier (two beats, tlast on the second) just before symbol 4. Its
    prefetch holds the weight store's port when symbol 4 requests group 0 again, and at
    CFG_DEFAULT each of the next 24-cycle occurrences finds the port busy with the prefetch
    before it: symbols 4, 5 and 6 miss their weights. Only a length error is reported, no framing
    error. At CFG_REDUCED only symbol 4 misses them, because the short symbol took the loaded
    weights."""

    def extras(slot, at):
        return [extra_beat(slot, 13, 0, 0, at), extra_beat(slot, 13, 0, 1, at + 1, last=True)]

    await run_of_symbols(dut, extras, {"missing": 3 if DEFAULT else 1, "UL_FRAMING_CNT": 0,
                                       "UL_LENGTH_CNT": 1, "UL_LONE_CNT": 0})


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def prefetch_after_lone_half1(dut):
    """A lone half-1 beat of another symbol in the cycle before symbol 4. The framing error and
    the lone beat are reported at that beat alone, and symbol 4 is checked afresh. At CFG_DEFAULT
    symbols 4, 5 and 6 miss their weights, at CFG_REDUCED symbol 4."""

    def extras(slot, at):
        return [extra_beat(slot, 13, 0, 1, at)]

    await run_of_symbols(dut, extras, {"missing": 3 if DEFAULT else 1, "UL_FRAMING_CNT": 1,
                                       "UL_LENGTH_CNT": 0, "UL_LONE_CNT": 1})


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def prefetch_after_two_lone_beats(dut):
    """Lone half-0 beats of two other symbols three cycles and one cycle before symbol 4. The
    store is reading the first one's prefetch and holds the second one's request when symbol 4
    requests group 0, so at CFG_DEFAULT symbols 4 to 8 miss their weights and symbol 9, the
    fifth occurrence of 24 cycles after them, has them. At CFG_REDUCED symbol 4 alone is missing.
    The second lone beat and the first beat of symbol 4 are framing errors."""

    def extras(slot, at):
        return [extra_beat(slot, 13, 0, 0, at), extra_beat(slot, 1, 0, 0, at + 2)]

    await run_of_symbols(dut, extras, {"missing": 5 if DEFAULT else 1, "UL_FRAMING_CNT": 2,
                                       "UL_LENGTH_CNT": 0, "UL_LONE_CNT": 2})


async def worst_backlog(dut, cycles):
    """N_PRB 8: lone half-0 beats of two other symbols three cycles and one cycle before group 0
    of symbol 4, which lasts the given number of cycles before group 1 begins. Returns the
    outcome of group 1."""
    env = await start(dut)
    slot = 6200
    up, t = await loaded_slot(env, 8, slot, seed=6201)
    beats = up.data(slot, 3, t)
    at = beats[-1].at + 1
    env.ul.extend([extra_beat(slot, 13, 0, 0, at), extra_beat(slot, 1, 0, 0, at + 2)])
    pairs, gap = divmod(cycles, 2)
    up.data(slot, 4, at + 3, subcarriers=list(range(pairs)) + list(range(48, 96)),
            group_gap=gap)
    model, report, errors = await finish(env)
    await registers(env, model, report, ["MISSING_CNT"], errors)
    require(errors)
    return ul_seen(env).get((slot, 4, 1))


@cocotb.test(timeout_time=100, timeout_unit="ms")
async def prefetch_worst_backlog_inside(dut):
    """Group 1 after a group 0 occurrence of 51 cycles (12 at CFG_REDUCED) that began with a
    prefetch read and a waiting request in the store: group 1 uses its weights."""
    got = await worst_backlog(dut, 51 if DEFAULT else 12)
    assert got == {(6200, 0)}, f"group 1: {got}"


@cocotb.test(timeout_time=100, timeout_unit="ms")
async def prefetch_worst_backlog_outside(dut):
    """The same with group 0 one cycle shorter: group 1 misses its weights."""
    got = await worst_backlog(dut, 50 if DEFAULT else 11)
    assert got == {"missing"}, f"group 1: {got}"


async def held_second_dmrs(env, slot, seed):
    """N_PRB 8, group 1 with DMRS in symbols 2 and 7 and group 0 in symbol 2 alone: symbol 2 and
    the CE of both groups, then the CE of group 1 in symbol 7 while the reader is still before
    symbol 7, so that its publication is held. Returns the planner and the CE beats of symbol 7."""
    await env.configure(n_prb=8)
    up = Uplink(env, 8, seed=seed)
    up.plan(slot, layers=fit([2, 2]), dmrs=[[2], [2, 7]])
    await up.program(slot)
    base = env.cycle + 20
    up.data(slot, 2, base)
    up.ce(slot, 2, base + 10)
    return up, up.ce(slot, 7, base + 10 + 2 * CE_GROUP_CYCLES + 200, groups=[1])


def expect_held_release(model, slot, released_at, name, errors):
    """The model's one job of group 1 version (slot, 1), with its CE over 2,000 cycles before the
    releasing beat of occurrence name and released by that beat."""
    jobs = [job for job in model.jobs if job.group == 1 and job.version.key() == (slot, 1)]
    if len(jobs) != 1 or jobs[0].release != released_at or \
            jobs[0].cycle_last + 2000 >= released_at:
        errors.append(f"model: group 1 version ({slot}, 1) jobs "
                      f"{[(job.cycle_last, job.release, job.state) for job in jobs]}, "
                      f"wanted one with its CE over 2,000 cycles before {name} and released at "
                      f"{name}")


async def published_while_previous_ran(dut, spacing, backlog):
    """N_PRB 8, group 1 with DMRS in symbols 2 and 7 and group 0 in symbol 2 alone. The CE of
    group 1 in symbol 7 comes while the reader is still before symbol 7, so its publication is
    held until the first beat of symbol 8, group 0 (P), releases it. That publication is made in
    P's first beat cycle or up to 8 cycles after it, while P runs and at least 31 cycles before
    group 1 (O), which follows P after the given number of cycles and needs that version. With
    backlog, lone half-0 beats of group 1 in symbols 3 and 5 come three cycles and one cycle
    before P, so that P starts with a prefetch read and a waiting request. Returns the
    environment, the slot and the errors so far."""
    env = await start(dut)
    slot = 6300
    up, ce = await held_second_dmrs(env, slot, 6301)
    start_p = ce[-1].at + SYMBOL_GAP
    if backlog:
        env.ul.extend([extra_beat(slot, 3, 48, 0, start_p - 3),
                       extra_beat(slot, 5, 48, 0, start_p - 1)])
    pairs = spacing // 2
    up.data(slot, 8, start_p, subcarriers=list(range(pairs)) + list(range(48, 96)))
    model, report, errors = await finish(env)

    first = first_cycles(env.ul)
    p_at, o_at = first[(slot, 8, 0)], first[(slot, 8, 1)]
    seen = ul_seen(env)
    dut._log.info("P at %d: %s, O at %d: %s", p_at, seen.get((slot, 8, 0)), o_at,
                  seen.get((slot, 8, 1)))
    if o_at - p_at != spacing:
        errors.append(f"P at {p_at}, O at {o_at}, wanted {spacing} cycles apart")
    if backlog and (first.get((slot, 3, 1)), first.get((slot, 5, 1))) != (p_at - 3, p_at - 1):
        errors.append("lone beats not placed 3 and 1 cycles before P")
    # the held publication, as the model sees the stimulus
    expect_held_release(model, slot, p_at, "P", errors)
    for occ in model.occurrences:
        if (occ.slot, occ.symbol, occ.group) == (slot, 8, 1) and occ.version.key() != (slot, 1):
            errors.append(f"model: O requires {occ.version}")
    await registers(env, model, report, ["MISSING_CNT", "TIMEOUT_CNT"], errors)
    return env, slot, errors


@cocotb.test(timeout_time=100, timeout_unit="ms")
async def prefetch_publication_backlog_72(dut):
    """P starts with a prefetch read and a waiting request, O's group is published once while P
    runs, and O begins 72 cycles after P: O starts clear, so it uses the new version."""
    env, slot, errors = await published_while_previous_ran(dut, 72, backlog=True)
    expect_ul(env, {(slot, 8, 1): (slot, 1)}, errors)
    require(errors)


@cocotb.test(timeout_time=100, timeout_unit="ms")
async def prefetch_publication_clear_40(dut):
    """P starts clear, long after the occurrence before it, O's group is published once while P
    runs, and O begins 40 cycles after P: P uses its weights and O the new version."""
    env, slot, errors = await published_while_previous_ran(dut, 40, backlog=False)
    expect_ul(env, {(slot, 8, 0): (slot, 0), (slot, 8, 1): (slot, 1)}, errors)
    require(errors)


class Publications:
    """pub_valid and pub of olm_top, read in every tick as the outputs are. The cycle of an
    uplink publication has no port, so these two nets are the only internal ones that a
    top-level test reads."""

    def __init__(self, dut):
        top = dut.u_top if CFG_NAME == "CFG_REDUCED" else dut
        self.valid = top.pub_valid
        self.pub = top.pub
        self.seen = []

    def tick(self, cycle):
        if int(self.valid.value):
            pub = pub_t.unpack(int(self.pub.value))
            self.seen.append((cycle, pub["group"], (pub["ver"]["slot"], pub["ver"]["idx"])))

    def of(self, group, first, last, version=None):
        return [(cycle, ver) for cycle, g, ver in self.seen
                if g == group and first <= cycle <= last and version in (None, ver)]


# (publication cycles after P's first beat aimed at, spacing from the publication to X). The
# weight latency moves by a few cycles from slot to slot, so each exact case is tried again in
# the next slot until its publication lands on the aim. A spacing of 30 is below the rule's lead.
EXACT = [(6, 31), (6, 30), (5, 31), (7, 31), (8, 31), (6, 32), (6, 36), (2, 31)]
SWEEP = [(aim, 31) for aim in range(9, 23)] + [(14, 30)]
TRIES = 4
# group 1 at N_PRB 5, 12 subcarriers
P_BEATS = 24


async def lead_case(env, up, watch, slot, latency, aim, spacing):
    """One slot: symbol 0, the CE of group 0 and then of group 1, symbol 2 placed from the
    latency so that P's first beat comes aim cycles before the publication of group 0, and
    symbol 3 the spacing after the publication seen, or right after P when that is earlier."""
    up.plan(slot, layers=fit([2, 2]), dmrs=[2])
    await up.program(slot)
    symbol0 = up.data(slot, 0, env.cycle + 20)
    ce = up.ce(slot, 2, symbol0[-1].at + 20, groups=[0])
    up.ce(slot, 2, ce[0].at + CE_GROUP_CYCLES, groups=[1])
    p_at = ce[-1].at + latency - aim
    symbol2 = up.data(slot, 2, p_at - 2 * SC_PER_GROUP)
    await env.wait_for(lambda: watch.of(0, 0, env.cycle, (slot, 0)), 4000,
                       f"the publication of group 0 in slot {slot}")
    published = watch.of(0, 0, env.cycle, (slot, 0))[0][0]
    up.data(slot, 3, max(published + spacing, symbol2[-1].at + 1))
    await env.wait_for(lambda: watch.of(1, 0, env.cycle, (slot, 0)), 4000,
                       f"the publication of group 1 in slot {slot}")
    await env.settle()
    return {"slot": slot, "aim": aim, "wanted": spacing, "latency": published - ce[-1].at,
            "offset": published - p_at}


def lead_outcome(env, watch, seen, case, errors):
    """Checks from the beats sent and the publications seen that P started clear and that group
    0 was published once while P ran, and X's outcome where the rule's lead is met."""
    slot = case["slot"]
    first = first_cycles(env.ul)
    o_at, p_at, x_at = first[(slot, 2, 0)], first[(slot, 2, 1)], first[(slot, 3, 0)]
    lead = watch.of(0, p_at, x_at - 1)
    if not lead and watch.of(0, o_at, p_at - 1, (slot, 0)):
        case.update(checked="published before P, logged", spacing=None, outcome=None)
        return case
    formed = []
    if p_at - o_at != 2 * SC_PER_GROUP:
        formed.append(f"P {p_at - o_at} cycles after the occurrence before it")
    if len(lead) != 1 or lead[0][1] != (slot, 0):
        formed.append(f"group 0 published {lead} while P ran")
    if watch.of(0, x_at, x_at + 3):
        formed.append(f"group 0 published {watch.of(0, x_at, x_at + 3)} at X")
    if watch.of(1, o_at, p_at - 1) or watch.of(1, p_at + 1, p_at + 4):
        formed.append(f"group 1 published {watch.of(1, o_at, p_at + 4)} before P's clear start")
    if formed:
        errors.append(f"slot {slot}: the case was not formed: {'; '.join(formed)}")
        case.update(checked="not formed", spacing=None, outcome=None)
        return case

    published = lead[0][0]
    outcome = seen.get((slot, 3, 0))
    case.update(offset=published - p_at, spacing=x_at - published, after_p=x_at - p_at,
                outcome=sorted(map(str, outcome or ())))
    after_last = published + case["wanted"] < p_at + P_BEATS
    if x_at - published != case["wanted"] and not after_last:
        errors.append(f"slot {slot}: X {x_at - published} cycles after the publication, "
                      f"wanted {case['wanted']}")
    if x_at - published < PUB_LEAD:
        case["checked"] = "logged"
    else:
        case["checked"] = "asserted"
        if outcome != {(slot, 0)}:
            errors.append(f"slot {slot}: publication {published - p_at} cycles after P's first "
                          f"beat, X {x_at - published} cycles after it: X {case['outcome']}, "
                          f"the rule gives ({slot}, 0)")
    if after_last:
        case["checked"] += ", X right after P"
    return case


@cocotb.test(timeout_time=600, timeout_unit="ms")
async def prefetch_publication_lead(dut):
    """N_PRB 5, each slot with DMRS in symbol 2. Symbol 0 is sent, the CE of group 0 is placed so
    that its new version is published while group 1 of symbol 2 (P) runs, and symbol 2 follows
    at one beat per cycle, long after symbol 0, so that P starts clear. Group 0 of symbol 3 (X)
    is sent after a pause, the given spacing after the publication seen at pub_valid. From 31
    cycles on the rule gives X the new version at any spacing from P. The store writes no commit
    row while P's prefetch reads, so at CFG_DEFAULT the aims from 9 cycles on give publications
    after that read. The first slot measures the cycles from the last CE beat to the
    publication. Group 1 of symbol 3 comes before its own new version and is only scored."""
    env = await start(dut)
    watch = Publications(dut)
    env.components.append(watch)
    await env.configure(n_prb=5)
    up = Uplink(env, 5, seed=6401)
    slot = 6400
    up.plan(slot, layers=fit([2, 2]), dmrs=[2])
    await up.program(slot)
    up.data(slot, 2, env.cycle + 20)
    ce = up.ce(slot, 2, env.cycle + 200)
    await env.wait_for(lambda: watch.of(1, 0, env.cycle, (slot, 0)), 6000,
                       "the first publications")
    await env.settle()
    ce_last = max(beat.at for beat in ce if beat.info["group"] == 0)
    latency = watch.of(0, 0, env.cycle, (slot, 0))[0][0] - ce_last

    cases = []
    for aim, spacing in EXACT + SWEEP:
        delay = 0
        for _ in range(TRIES if (aim, spacing) in EXACT else 1):
            slot += 1
            case = await lead_case(env, up, watch, slot, latency + delay, aim, spacing)
            cases.append(case)
            if case["offset"] == aim:
                break
            # A commit that met P's prefetch read was written after it, so its own latency is
            # not seen, and P is moved later instead.
            if case["offset"] <= 8:
                latency, delay = case["latency"], 0
            else:
                delay += 2
    model, report, errors = await finish(env)
    seen = ul_seen(env)
    planned = {(occ.slot, occ.symbol, occ.group): occ.outcome for occ in model.occurrences}
    for case in cases:
        lead_outcome(env, watch, seen, case, errors)
        case["model"] = planned.get((case["slot"], 3, 0))
        dut._log.info("slot %(slot)d aim %(aim)d latency %(latency)d: publication %(offset)s "
                      "cycles after P, X %(spacing)s after it: %(outcome)s (model %(model)s), "
                      "%(checked)s", case)
    record("publication_lead", cases)
    asserted = {(case["offset"], case["spacing"]) for case in cases
                if case["checked"].startswith("asserted")}
    dut._log.info("asserted (offset, spacing): %s", sorted(asserted))
    if (6, PUB_LEAD) not in asserted:
        errors.append("no asserted case with the publication 6 cycles after P's first beat and "
                      "X 31 cycles after it, the tightest one")
    await registers(env, model, report, ["MISSING_CNT", "TIMEOUT_CNT"], errors)
    require(errors)
