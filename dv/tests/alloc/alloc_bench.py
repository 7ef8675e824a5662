"""Per-cycle driver and checker around olm_alloc_tb."""

import os
import random

from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge, Timer

from alloc_model import (ENTRY_W, LAG, UL_VIEW, VIEW, Model, entry_word, newer, pack_entry,
                         zero_entry)

REDUCED = os.environ.get("OLM_CFG") == "CFG_REDUCED"
GROUPS = 69
NUM_LAYER = 2 if REDUCED else 16
PORTS = ("ce", "ul", "dl")
COPY_LIMIT = 80
# fields that each response carries, for its current and its previous table
CARRIED = {"ce": (None, VIEW), "ul": (UL_VIEW, VIEW), "dl": (VIEW, ())}


def pack_wr(group, word, data):
    return (group << 34) | (word << 32) | (data & 0xFFFFFFFF)


def pack_req(slot, group):
    return (slot << 7) | group


def carried(entry, fields):
    if fields is None:
        return dict(entry)
    kept = zero_entry()
    for name in fields:
        kept[name] = entry[name]
    return kept


def expected_rsp(port, lookup):
    cur_hit, cur, prev_hit, prev = lookup
    cur_fields, prev_fields = CARRIED[port]
    if not prev_fields:
        prev_hit, prev = False, zero_entry()
    value = pack_entry(carried(prev, prev_fields)) | (int(prev_hit) << ENTRY_W)
    value |= pack_entry(carried(cur, cur_fields)) << (ENTRY_W + 1)
    value |= int(cur_hit) << (2 * ENTRY_W + 1)
    return value


class Bench:
    def __init__(self, dut, seed=1):
        self.dut = dut
        self.rng = random.Random(seed)
        self.model = Model(GROUPS, NUM_LAYER)
        self.cycle = 0
        self.plan = {}
        self.expect_rd = {}
        self.expect_rsp = {port: {} for port in PORTS}
        self.busy_prev = 0
        self.busy_now = 0
        self.swap_prev = False
        self.copy_start = None
        self.write_cycles = set()
        self.errors = []
        self.seen = {"swap": 0, "carry": 0, "both": 0, "busy": 0, "swap_in_copy": 0,
                     "held": 0, "rsp_hit": 0, "prev_hit": 0, "rd": 0, "wr": 0,
                     "rd_after_copy": 0, "ul_mods": 0}

    # setup

    def _idle(self):
        d = self.dut
        for name in ("wr_valid", "arm", "rd_valid", "ul_slot_valid", "dl_slot_valid",
                     "ce_req_valid", "ul_req_valid", "dl_req_valid"):
            getattr(d, name).value = 0
        for name in ("wr", "rd", "ul_slot", "dl_slot", "ce_req", "ul_req", "dl_req"):
            getattr(d, name).value = 0

    async def start(self):
        # rst_n is low before the first clock edge, so no flop leaves its random initial state
        self.dut.rst_n.value = 0
        self.dut.clk.value = 0
        self._idle()
        await Timer(1, unit="ns")
        Clock(self.dut.clk, 10, unit="ns").start(start_high=False)
        await self.reset(3)

    async def reset(self, cycles):
        """Holds rst_n low for some cycles; the next cycle is the first one after the reset."""
        self.dut.rst_n.value = 0
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)
            self._idle()
        self.dut.rst_n.value = 1
        self.model.reset()
        self.plan = {c: p for c, p in self.plan.items() if c > self.cycle + cycles}
        self.cycle += cycles
        self.expect_rd = {}
        self.expect_rsp = {port: {} for port in PORTS}
        self.busy_prev = 0
        self.swap_prev = False
        self.copy_start = None

    # plans

    def at(self, cycle):
        return self.plan.setdefault(cycle, {})

    def window_write(self, completion, group, word, data):
        """A window transfer as olm_regs makes it: the merge read, then the write."""
        self.at(completion - 1)["read"] = (group, word)
        self.at(completion)["write"] = (group, word, data)

    def window_read(self, wait_cycle, group, word):
        self.at(wait_cycle)["read"] = (group, word)

    def arm(self, completion):
        self.at(completion)["arm"] = True

    def beat(self, cycle, ul=None, dl=None):
        plan = self.at(cycle)
        if ul is not None:
            plan["ul"] = ul
        if dl is not None:
            plan["dl"] = dl

    def request(self, cycle, port, slot, group):
        self.at(cycle).setdefault("reqs", {})[port] = (slot, group)

    def transfer_allowed(self, cycle_plan):
        """olm_regs takes no wait cycle of a window or ALLOC_CTRL transfer in the swap cycle or
        while busy is high."""
        if self.busy_now:
            return False
        return not self.model.predict_swap(self.cycle, cycle_plan.get("ul"), cycle_plan.get("dl"))

    # one cycle

    async def step(self, hook=None):
        n = self.cycle
        # busy of this cycle depends on registers only, so it is known once the edge has settled
        await Timer(1, unit="ns")
        self.busy_now = int(self.dut.busy.value)
        plan = self.plan.pop(n, {})
        if hook is not None:
            hook(self, n, plan)
        d = self.dut
        ul, dl = plan.get("ul"), plan.get("dl")
        d.ul_slot_valid.value = int(ul is not None)
        d.ul_slot.value = ul or 0
        d.dl_slot_valid.value = int(dl is not None)
        d.dl_slot.value = dl or 0
        d.arm.value = int(plan.get("arm", False))
        write = plan.get("write")
        d.wr_valid.value = int(write is not None)
        d.wr.value = pack_wr(*write) if write else 0
        read = plan.get("read")
        d.rd_valid.value = int(read is not None)
        d.rd.value = pack_wr(read[0], read[1], 0) if read else 0
        reqs = plan.get("reqs", {})
        for port in PORTS:
            req = reqs.get(port)
            getattr(d, f"{port}_req_valid").value = int(req is not None)
            getattr(d, f"{port}_req").value = pack_req(*req) if req else 0

        armed = self.model.armed_output(n)
        if ul is not None and dl is not None:
            active = self.model.tables[0].slot if self.model.tables else None
            if active is None or (newer(ul, active) and newer(dl, active)):
                self.seen["both"] += 1
        swap, carry = self.model.step(n, ul, dl, plan.get("arm", False), write)
        if read is not None:
            self.expect_rd[n + 1] = entry_word(self.model.window(n, read[0]), read[1])
            self.seen["rd"] += 1
            if self.busy_prev:
                self.seen["rd_after_copy"] += 1
        if write is not None:
            self.seen["wr"] += 1
            self.write_cycles.add(n)
        for port, (slot, group) in reqs.items():
            lookup = self.model.lookup(slot, group)
            self.expect_rsp[port][n + 2] = expected_rsp(port, lookup)
            if port == "ul" and lookup[0] and lookup[1]["mods"]:
                self.seen["ul_mods"] += 1

        await ReadOnly()
        self.check(n, "swap", int(d.swap.value), int(swap))
        self.check(n, "carry", int(d.carry.value), int(carry))
        self.check(n, "armed", int(d.armed.value), int(armed))
        if n in self.expect_rd:
            self.check(n, "rd_data", int(d.rd_data.value), self.expect_rd.pop(n))
        for port in PORTS:
            want = self.expect_rsp[port].pop(n, 0)
            got = int(getattr(d, f"{port}_rsp").value)
            self.check(n, f"{port}_rsp", got, want)
            if want >> (2 * ENTRY_W + 1):
                self.seen["rsp_hit"] += 1
            if (want >> ENTRY_W) & 1:
                self.seen["prev_hit"] += 1
        busy = int(d.busy.value)
        self.check_busy(n, busy, plan)
        if n - LAG in self.write_cycles and (swap or busy):
            self.seen["held"] += 1
        self.write_cycles.discard(n - LAG)
        if swap:
            self.seen["swap"] += 1
        if carry:
            self.seen["carry"] += 1
        self.busy_prev = busy
        self.swap_prev = swap
        await RisingEdge(d.clk)
        self.cycle += 1

    def check_busy(self, n, busy, plan):
        if busy and not self.busy_prev:
            self.check(n, "busy rises after a swap", int(self.swap_prev), 1)
            self.copy_start = n
        if self.swap_prev and not self.busy_prev:
            self.check(n, "busy after a swap", busy, 1)
        if busy:
            self.seen["busy"] += 1
            if self.swap_prev and self.busy_prev:
                self.seen["swap_in_copy"] += 1
            self.check(n, "copy within 80 cycles", int(n - self.copy_start < COPY_LIMIT), 1)
            if plan.get("read") or plan.get("write") or plan.get("arm"):
                self.errors.append(f"cycle {n}: the bench made a transfer while busy")

    def check(self, n, what, got, want):
        if got != want:
            self.errors.append(f"cycle {n}: {what} is {got:#x}, expected {want:#x}")

    async def run(self, cycles, hook=None):
        for _ in range(cycles):
            await self.step(hook)

    def finish(self, **needed):
        """Fails on any mismatch and on a scenario that the run did not reach."""
        self.dut._log.info("events: %s", self.seen)
        for name, least in needed.items():
            if self.seen[name] < least:
                self.errors.append(f"only {self.seen[name]} {name} events, at least {least} needed")
        assert not self.errors, "\n".join(self.errors[:20])
