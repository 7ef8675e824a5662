"""Drivers and the per-cycle loop around olm_wstore_dl_tb."""

import random
from collections import deque

from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge, Timer

from wstore_dl_model import DlModel
from wstore_types import HDR, PF_ROW, ROW, ROW_W, ROWS, pack, unpack

ACC = [("group", 7), ("slot", 16), ("symbol", 4)]
OCC = [("fetch", 1), ("group", 7), ("slot", 16), ("symbol", 4)]
DL_VER = [("valid", 1), ("slot", 16), ("symbol", 4)]
RSP = [("hit", 1), ("ver", DL_VER)]
EVT = [("promote", 1), ("cancel", 1)]


class DlCommit:
    def __init__(self, group, slot, symbol, start=0, rng=None):
        self.hdr = {"dir": 1, "group": group, "ver": {}, "prev_ver": {}, "slot": slot,
                    "symbol": symbol}
        rng = rng or random.Random(group)
        self.data = [rng.getrandbits(ROW_W) for _ in range(ROWS)]
        self.start = start
        self.hdr_cycle = None
        self.rows_sent = 0
        self.row_offered = False
        self.done_cycle = None


class DlBench:
    def __init__(self, dut, num_group, num_slot, seed=1):
        self.dut = dut
        self.num_group = num_group
        self.num_slot = num_slot
        self.model = DlModel(num_group, num_slot)
        self.rng = random.Random(seed)
        self.commits = deque()
        self.commit = None
        self.row_gap = 0.0
        self.events = {}
        self.switch = 4
        self.last_fetch = None
        self.cycle = 0
        self.hs = []
        self.outputs = []

    async def start(self):
        # rst_n is low before the first clock edge, so no flop leaves its random initial state
        self.dut.rst_n.value = 0
        self.dut.clk.value = 0
        self._idle_inputs()
        await Timer(1, unit="ns")
        Clock(self.dut.clk, 10, unit="ns").start(start_high=False)
        await self.reset(4)

    def _idle_inputs(self):
        d = self.dut
        d.dl_switch.value = self.switch
        d.cm_hdr_valid.value = 0
        d.cm_hdr.value = 0
        d.cm_row_valid.value = 0
        d.cm_row.value = 0
        d.acc_valid.value = 0
        d.acc.value = 0
        d.occ_valid.value = 0
        d.occ.value = 0

    async def reset(self, cycles):
        """Hold rst_n low; the commit in flight and every planned event are lost."""
        self.dut.rst_n.value = 0
        self._idle_inputs()
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        self.model.reset()
        self.cycle = 0
        if self.commit is not None and self.commit.hdr_cycle is not None:
            self.commit = None
        self.events = {}
        self.last_fetch = None
        self.hs.append((None, "reset", None))

    def acc(self, cycle, group, slot, symbol):
        self.events.setdefault(cycle, {})["acc"] = {"group": group, "slot": slot,
                                                    "symbol": symbol}

    def occ(self, cycle, group, slot, symbol, fetch=True):
        if fetch:
            # the precoder keeps fetching occurrences DL_OCC_SPACING cycles apart
            assert self.last_fetch is None or cycle - self.last_fetch >= 24, "spacing broken"
            self.last_fetch = cycle
        self.events.setdefault(cycle, {})["occ"] = {"fetch": int(fetch), "group": group,
                                                    "slot": slot, "symbol": symbol}

    def next_occ_cycle(self):
        """First cycle from the next one on at which a fetching occurrence may come."""
        c = self.cycle + 1
        return c if self.last_fetch is None else max(c, self.last_fetch + 24)

    def add_commit(self, group, slot, symbol, start=0):
        cm = DlCommit(group, slot, symbol, start=start, rng=self.rng)
        self.commits.append(cm)
        return cm

    def _drive(self):
        d = self.dut
        c = self.cycle
        d.dl_switch.value = self.switch

        if self.commit is None and self.commits and self.commits[0].start <= c:
            self.commit = self.commits.popleft()
        cm = self.commit
        d.cm_hdr_valid.value = 0
        d.cm_row_valid.value = 0
        if cm is not None:
            if cm.hdr_cycle is None:
                d.cm_hdr_valid.value = 1
                d.cm_hdr.value = pack(HDR, cm.hdr)
            elif cm.row_offered or self.rng.random() >= self.row_gap:
                r = cm.rows_sent
                d.cm_row_valid.value = 1
                d.cm_row.value = pack(ROW, {"row": r, "last": int(r == ROWS - 1),
                                            "data": cm.data[r]})
                cm.row_offered = True

        ev = self.events.pop(c, {})
        d.acc_valid.value = int("acc" in ev)
        d.acc.value = pack(ACC, ev.get("acc", {}))
        d.occ_valid.value = int("occ" in ev)
        d.occ.value = pack(OCC, ev.get("occ", {}))

    def _sample(self):
        d = self.dut
        return {
            "dl_switch": int(d.dl_switch.value),
            "cm_hdr_valid": int(d.cm_hdr_valid.value),
            "cm_hdr_ready": int(d.cm_hdr_ready.value),
            "cm_hdr": unpack(HDR, int(d.cm_hdr.value)),
            "cm_row_valid": int(d.cm_row_valid.value),
            "cm_row_ready": int(d.cm_row_ready.value),
            "cm_row": unpack(ROW, int(d.cm_row.value)),
            "acc_valid": int(d.acc_valid.value),
            "acc": unpack(ACC, int(d.acc.value)),
            "occ_valid": int(d.occ_valid.value),
            "occ": unpack(OCC, int(d.occ.value)),
            "occ_rsp_valid": int(d.occ_rsp_valid.value),
            "occ_rsp": unpack(RSP, int(d.occ_rsp.value)),
            "pf_row_valid": int(d.pf_row_valid.value),
            "pf_row": unpack(PF_ROW, int(d.pf_row.value)),
            "sw_evt": unpack(EVT, int(d.sw_evt.value)),
            "cm_done_valid": int(d.cm_done_valid.value),
            "cm_done_status": int(d.cm_done_status.value),
        }

    def _account(self, s):
        c = self.cycle
        cm = self.commit
        if s["cm_hdr_valid"] and s["cm_hdr_ready"]:
            cm.hdr_cycle = c
            self.hs.append((c, "hdr", cm))
        if s["cm_row_valid"] and s["cm_row_ready"]:
            cm.rows_sent += 1
            cm.row_offered = False
            if cm.rows_sent == ROWS:
                self.hs.append((c, "rows_done", cm))
                self.commit = None
        if s["occ_rsp_valid"]:
            self.outputs.append((c, "rsp", s["occ_rsp"]))
        if s["sw_evt"]["promote"] or s["sw_evt"]["cancel"]:
            self.outputs.append((c, "evt", s["sw_evt"]))
        if s["cm_done_valid"]:
            self.outputs.append((c, "done", None))

    async def tick(self):
        # drive just after the edge that starts the cycle, sample before the edge that ends it
        self._drive()
        await ReadOnly()
        s = self._sample()
        self.model.step(s)
        self._account(s)
        self.cycle += 1
        await RisingEdge(self.dut.clk)

    async def run(self, cycles):
        for _ in range(cycles):
            await self.tick()

    def busy(self):
        return (self.commit is not None or bool(self.commits) or bool(self.events)
                or self.model.state != "idle" or bool(self.model.outstanding()))

    async def drain(self, limit=20000):
        n = 0
        while self.busy():
            await self.tick()
            n += 1
            assert n < limit, "bank did not finish its traffic"
        await self.run(3)

    async def land(self, group, slot, symbol):
        """Commit one version and wait until it has landed."""
        self.add_commit(group, slot, symbol)
        await self.drain()

    def check(self):
        errors = self.model.errors
        assert not errors, "\n".join(errors[:20])

    def rsp_log(self):
        """(cycle of occ, group, promoted, required tag, hit) of every answered occurrence."""
        return self.model.answers
