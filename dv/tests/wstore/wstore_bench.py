"""Drivers and the per-cycle loop around olm_wstore_tb."""

import random
from collections import deque

from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge, Timer

from wstore_model import Model
from wstore_types import (HDR, PF_REQ, PF_ROW, PUB, ROW, ROW_W, UL_ROWS, TAG, NO_VER, pack, unpack)


class Commit:
    def __init__(self, group, ver, prev_ver=NO_VER, slot=0, symbol=0, start=0, data=None,
                 rng=None):
        self.hdr = {"dir": 0, "group": group, "ver": ver, "prev_ver": prev_ver,
                    "slot": slot, "symbol": symbol}
        rng = rng or random.Random(group)
        self.data = data or [rng.getrandbits(ROW_W) for _ in range(UL_ROWS)]
        self.start = start
        self.hdr_cycle = None
        self.rows_sent = 0


class Bench:
    def __init__(self, dut, num_group, num_slot, seed=1):
        self.dut = dut
        self.num_group = num_group
        self.num_slot = num_slot
        self.model = Model(num_group, num_slot)
        self.rng = random.Random(seed)
        self.commits = deque()
        self.commit = None
        self.row_gap = 0.0
        self.pf_queue = deque()
        self.pf_cur = None
        self.rd_plan = {}
        self.hold_timeout = 0
        self.cycle = 0
        self.in_reset = True
        self.hs = []
        self.outputs = []

    async def start(self):
        self.dut.watch_group.value = 0
        self.dut.watch_slot.value = 0
        self.dut.watch_symbol.value = 0
        # rst_n is low before the first clock edge, so no flop leaves its random initial state
        self.dut.rst_n.value = 0
        self.dut.clk.value = 0
        self._idle_inputs()
        await Timer(1, unit="ns")
        Clock(self.dut.clk, 10, unit="ns").start(start_high=False)
        await self.reset(4)

    def watch(self, group, slot, symbol):
        self.dut.watch_group.value = group
        self.dut.watch_slot.value = slot
        self.dut.watch_symbol.value = symbol

    def _idle_inputs(self):
        d = self.dut
        d.hold_timeout.value = self.hold_timeout
        d.cm_hdr_valid.value = 0
        d.cm_hdr.value = 0
        d.cm_row_valid.value = 0
        d.cm_row.value = 0
        d.pf_req_valid.value = 0
        d.pf_req.value = 0
        d.rd_valid.value = 0
        d.rd_tag.value = 0

    async def reset(self, cycles, keep_commit=False):
        """Hold rst_n low for some cycles; the commit in flight is lost unless kept."""
        self.dut.rst_n.value = 0
        self.in_reset = True
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        self.in_reset = False
        self.model.reset()
        self.cycle = 0
        if not keep_commit and self.commit is not None and self.commit.hdr_cycle is not None:
            self.commit = None
        if self.pf_cur is not None and self.pf_cur[2]:
            self.pf_cur = None
        self.hs.append((None, "reset", None))

    # stimulus for the coming cycle
    def _drive(self):
        d = self.dut
        c = self.cycle
        d.hold_timeout.value = self.hold_timeout

        if self.commit is None and self.commits and self.commits[0].start <= c:
            self.commit = self.commits.popleft()
        cm = self.commit
        d.cm_hdr_valid.value = 0
        d.cm_row_valid.value = 0
        if cm is not None:
            if cm.hdr_cycle is None:
                d.cm_hdr_valid.value = 1
                d.cm_hdr.value = pack(HDR, cm.hdr)
            else:
                if getattr(cm, "row_offered", False) or self.rng.random() >= self.row_gap:
                    r = cm.rows_sent
                    d.cm_row_valid.value = 1
                    d.cm_row.value = pack(ROW, {"row": r, "last": int(r == UL_ROWS - 1),
                                                "data": cm.data[r]})
                    cm.row_offered = True

        if self.pf_cur is None and self.pf_queue and self.pf_queue[0][0] <= c:
            self.pf_cur = [self.pf_queue.popleft()[1], c, False]
        d.pf_req_valid.value = int(self.pf_cur is not None)
        d.pf_req.value = pack(PF_REQ, {"group": self.pf_cur[0] if self.pf_cur else 0})
        if self.pf_cur is not None:
            self.pf_cur[2] = True

        tag = self.rd_plan.pop(c, None)
        d.rd_valid.value = int(tag is not None)
        d.rd_tag.value = pack(TAG, tag or {})

    def _sample(self):
        d = self.dut
        s = {
            "cm_hdr_valid": int(d.cm_hdr_valid.value),
            "cm_hdr_ready": int(d.cm_hdr_ready.value),
            "cm_hdr": unpack(HDR, int(d.cm_hdr.value)),
            "cm_row_valid": int(d.cm_row_valid.value),
            "cm_row_ready": int(d.cm_row_ready.value),
            "cm_row": unpack(ROW, int(d.cm_row.value)),
            "pf_req_valid": int(d.pf_req_valid.value),
            "pf_req_ready": int(d.pf_req_ready.value),
            "pf_req": unpack(PF_REQ, int(d.pf_req.value)),
            "rd_valid": int(d.rd_valid.value),
            "rd_tag": unpack(TAG, int(d.rd_tag.value)),
            "hold_timeout": int(d.hold_timeout.value),
            "pf_row_valid": int(d.pf_row_valid.value),
            "pf_row": unpack(PF_ROW, int(d.pf_row.value)),
            "pub_valid": int(d.pub_valid.value),
            "pub": unpack(PUB, int(d.pub.value)),
            "cm_done_valid": int(d.cm_done_valid.value),
            "cm_done_status": int(d.cm_done_status.value),
            "timeout_valid": int(d.timeout_valid.value),
            "timeout_group": int(d.timeout_group.value),
        }
        return s

    def _account(self, s):
        c = self.cycle
        cm = self.commit
        if s["cm_hdr_valid"] and s["cm_hdr_ready"]:
            cm.hdr_cycle = c
            self.hs.append((c, "hdr", cm))
        if s["cm_row_valid"] and s["cm_row_ready"]:
            cm.rows_sent += 1
            cm.row_offered = False
            if cm.rows_sent == UL_ROWS:
                self.hs.append((c, "rows_done", cm))
                self.commit = None
        if s["pf_req_valid"] and s["pf_req_ready"]:
            self.hs.append((c, "pf", s["pf_req"]["group"]))
            self.pf_cur = None
        if s["pub_valid"]:
            self.outputs.append((c, "pub", s["pub"]))
        if s["cm_done_valid"]:
            self.outputs.append((c, "done", s["cm_done_status"]))
        if s["timeout_valid"]:
            self.outputs.append((c, "timeout", s["timeout_group"]))

    async def run(self, cycles):
        for _ in range(cycles):
            await self.tick()

    async def tick(self):
        # drive just after the edge that starts the cycle, sample before the edge that ends it
        self._drive()
        await ReadOnly()
        s = self._sample()
        self.model.step(s)
        self._account(s)
        self.cycle += 1
        await RisingEdge(self.dut.clk)

    def busy(self):
        return (self.commit is not None or bool(self.commits) or self.pf_cur is not None
                or bool(self.pf_queue) or self.model.state != "idle"
                or bool(self.model.outstanding()))

    async def drain(self, limit=5000):
        n = 0
        while self.busy():
            await self.tick()
            n += 1
            assert n < limit, "store did not finish its traffic"
        await self.run(3)

    def check(self):
        errors = self.model.errors
        assert not errors, "\n".join(errors[:20])
