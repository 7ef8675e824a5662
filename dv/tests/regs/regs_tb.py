"""olm_regs with olm_alloc: the register map, strobes, status, counters, window and soft reset.

Expected values are those of the register tables in doc/interface.rst, typed in here.
"""

import random
import sys
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

from olm_model.structs import ANT_PER_BEAT, CFG, NUM_ANT, NUM_LAYER, Struct  # noqa: E402

# olm_pkg layouts with the K-best fields (det, mods, llr_clip)
alloc_entry_t = Struct("alloc_entry_t", [
    ("mods", 8), ("det", 1), ("srs_mask", 14), ("dmrs_mask", 14), ("dl_reg", 16), ("ul_nvar", 16),
    ("dl_layers", 5), ("ul_layers", 5)])
ctrl_t = Struct("ctrl_t", [
    ("enable", 1), ("n_prb", 9), ("pivot_thr", 24), ("pivot_skip", 1), ("hold_timeout", 24),
    ("dl_inflight", 5), ("dl_power", 16), ("dl_switch", 4), ("llr_clip", 15)])

# sizes of the configuration under test, OLM_CFG
NUM_JOB = CFG["num_job"]
NUM_GROUPS = -(-CFG["max_prb"] // CFG["prb_per_group"])
DL_SAT_W = ANT_PER_BEAT.bit_length()
DL_SAT_ALL = (1 << DL_SAT_W) - 1
HWCFG = NUM_ANT | NUM_LAYER << 8 | NUM_GROUPS << 16 | NUM_JOB << 24

ing_evt_t = Struct("ing_evt_t", [
    ("ul_drop", 1), ("ul_framing", 1), ("ul_length", 1), ("ul_lone", 1), ("ce_drop", 1),
    ("ce_cause", 3), ("ce_group", 7), ("ce_dir", 1), ("kbest_accept", 1), ("kbest_linear", 1),
    ("dl_drop", 1), ("dl_framing", 1), ("dl_overflow", 1),
    ("dl_ov_slot", 16), ("dl_ov_symbol", 4), ("dl_ov_subc", 12)])
seq_evt_t = Struct("seq_evt_t", [
    ("retire", 1), ("dir", 1), ("group", 7), ("latency", 16), ("pivot", 1), ("timeout", 1)])
ulap_evt_t = Struct("ulap_evt_t", [
    ("missing", 1), ("sat_count", 5), ("fifo_drop", 1), ("drop_slot", 16), ("drop_symbol", 4),
    ("drop_subc", 12)])
dlap_evt_t = Struct("dlap_evt_t", [
    ("missing", 1), ("sat_count", DL_SAT_W), ("fifo_drop", 1), ("drop_slot", 16),
    ("drop_symbol", 4),
    ("drop_subc", 12)])
dl_sw_evt_t = Struct("dl_sw_evt_t", [("promote", 1), ("cancel", 1)])
alloc_req_t = Struct("alloc_req_t", [("slot", 16), ("group", 7)])
alloc_rsp_t = Struct("alloc_rsp_t", [
    ("cur_hit", 1), ("cur", alloc_entry_t), ("prev_hit", 1), ("prev", alloc_entry_t)])

RESET = {
    0x000: 0x4F4C4D49, 0x004: 0x00010100, 0x008: HWCFG, 0x010: 0x01110000,
    0x014: 0x00010000, 0x018: 0x00008000, 0x01C: 8, 0x020: 0x00008400, 0x024: 4, 0x028: 0x7FFF,
    0x030: 0,
    0x034: 0, 0x038: 0,
    0x040: 0, 0x050: 0, 0x054: 0, 0x058: 0, 0x060: 0, 0x064: 0, 0x068: 0, 0x06C: 0, 0x070: 0,
    0x074: 0, 0x078: 0,
}
COUNTERS = {
    "UL_DROP": 0x100, "UL_FRAMING": 0x104, "UL_LENGTH": 0x108, "UL_LONE": 0x10C,
    "DL_DROP": 0x110, "MISSING": 0x114, "UL_SAT": 0x118, "FIFO_DROP": 0x11C, "PIVOT": 0x120,
    "TIMEOUT": 0x124, "SWAP": 0x128, "CARRY": 0x12C, "RETIRE_UL": 0x130, "RETIRE_DL": 0x134,
}
COUNTERS_INDEX = {name: i for i, name in enumerate(COUNTERS)}
# storage index of DL_SAT_CNT inside olm_regs, used only to preload it
DL_SAT_INDEX = 29
DL_COUNTERS = {
    "DL_FRAMING": 0x180, "DL_OVERFLOW": 0x184, "DL_MISSING": 0x188, "DL_SAT": 0x18C,
    "DL_FIFO_DROP": 0x190, "DL_PROMOTE": 0x194, "DL_CANCEL": 0x198, "KBEST": 0x19C,
    "KBEST_LINEAR": 0x1A0,
}
# storage index of KBEST_CNT, KBEST_LINEAR_CNT follows it
KBEST_INDEX = 33
# storage index of the first of the two switch counters
DL_PROMOTE_INDEX = 31
CE_COUNT = 0x140
DL_CE_COUNT = 0x160
NUM_CAUSES = 6
STATUS_BITS = ["UL_DROP", "UL_FRAMING", "UL_LENGTH", "UL_LONE", "CE_DROP", "DL_DROP", "MISSING",
               "PIVOT", "TIMEOUT", "FIFO_DROP", "UL_SAT", "CARRY", "SLOT", "DL_FRAMING",
               "DL_OVERFLOW", "DL_MISSING", "DL_FIFO_DROP", "DL_SAT", "KBEST_LINEAR"]
ST = {name: 1 << i for i, name in enumerate(STATUS_BITS)}
ST_ALL = (1 << len(STATUS_BITS)) - 1
WINDOW = 0x400
RW_MASKS = {0x010: 0x01FF0001, 0x014: 0x80FFFFFF, 0x018: 0x00FFFFFF, 0x01C: 0x1F,
            0x020: 0xFFFF, 0x024: 0xF, 0x028: 0x7FFF, 0x034: ST_ALL}
UNMAPPED = [0x00C, 0x02C, 0x03C, 0x044, 0x04C, 0x05C, 0x07C, 0x0FC, 0x138, 0x13C, 0x158,
            0x15C, 0x178, 0x17C, 0x1A4, 0x1FC, 0x200, 0x3FC, 0x850, 0x854, 0xA00, 0xFFC]
LLR_CLIP = 0x028
DL_SWITCH = 0x024
DL_SWITCH_MAX = 14
ALLOC_CTRL = 0x040
SOFT_RST_CYCLES = 16
SOFT_RST_READ = 18


class Tb:
    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.swaps = []
        self.carries = []
        self.irq = []
        self.soft = []
        self.busy = []
        self.window_writes = 0
        self.arms = 0

    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk, 2.71, "ns").start())
        self.dut.rst_n.value = 0
        await self.step()
        await self.step()
        self.dut.rst_n.value = 1

    async def step(self, psel=0, penable=0, pwrite=0, paddr=0, pwdata=0, pstrb=0, ing=None,
                   seq=None, ulap=None, dlap=None, timeout=None, slot=None, ce_req=None, sw=None,
                   dl_slot=None, busy=0):
        """One cycle: drive the inputs, then sample the outputs of that cycle."""
        d = self.dut
        d.psel.value = psel
        d.penable.value = penable
        d.pwrite.value = pwrite
        d.paddr.value = paddr
        d.pwdata.value = pwdata
        d.pstrb.value = pstrb
        d.ing_evt.value = ing_evt_t.pack(ing or {})
        d.seq_evt.value = seq_evt_t.pack(seq or {})
        d.ulap_evt.value = ulap_evt_t.pack(ulap or {})
        d.dlap_evt.value = dlap_evt_t.pack(dlap or {})
        d.ws_ul_timeout.value = int(timeout is not None)
        d.ws_ul_timeout_group.value = timeout or 0
        d.ul_slot_valid.value = int(slot is not None)
        d.ul_slot.value = slot or 0
        d.dl_slot_valid.value = int(dl_slot is not None)
        d.dl_slot.value = dl_slot or 0
        d.busy_force.value = busy
        d.dl_sw_evt.value = dl_sw_evt_t.pack(sw or {})
        d.ce_req_valid.value = int(ce_req is not None)
        d.ce_req.value = alloc_req_t.pack(ce_req or {})
        await ReadOnly()
        out = dict(pready=int(d.pready.value), prdata=int(d.prdata.value),
                   pslverr=int(d.pslverr.value), irq=int(d.irq.value),
                   soft_rst=int(d.soft_rst.value), ctrl=ctrl_t.unpack(int(d.ctrl.value)),
                   ce_rsp=d.ce_rsp.value)
        if int(d.alloc_swap.value):
            self.swaps.append(self.cycle)
        if int(d.alloc_carry.value):
            self.carries.append(self.cycle)
        self.irq.append(out["irq"])
        self.soft.append(out["soft_rst"])
        # the shadow is held from the swap pulse to the end of the copy
        self.busy.append(int(d.alloc_busy.value) | int(d.alloc_swap.value))
        regs = getattr(d, "u_tb", d).u_regs
        self.window_writes += int(regs.alloc_wr_valid.value)
        self.arms += int(regs.alloc_arm.value)
        await FallingEdge(d.clk)
        self.cycle += 1
        return out

    async def xfer(self, addr, write=0, data=0, strb=0xF, during=None, limit=200):
        """One APB transfer; during maps cycle k of the transfer (0 setup, 1 the first access
        cycle, and so on) to extra inputs of that cycle.

        A transfer has one wait state. A transfer to the allocation window and a write to
        ALLOC_CTRL are held while the shadow is held, and then take their one wait state.
        """
        during = during or {}
        bus = dict(psel=1, pwrite=write, paddr=addr, pwdata=data, pstrb=strb if write else 0)
        out = await self.step(penable=0, **bus, **during.get(0, {}))
        assert out["pready"] == 0
        shadow = WINDOW <= (addr & ~3) < WINDOW + 16 * NUM_GROUPS or (
            write and (addr & ~3) == ALLOC_CTRL)
        sampled = None
        for k in range(1, limit):
            out = await self.step(penable=1, **bus, **during.get(k, {}))
            held = shadow and self.busy[-1]
            if sampled is not None:
                assert out["pready"] == 1, (hex(addr), k, "completes after its wait cycle")
                break
            assert out["pready"] == 0, (hex(addr), k)
            if not held:
                sampled = k
        else:
            raise AssertionError(f"transfer to {addr:#x} never completed")
        self.completion_cycle = self.cycle - 1
        self.wait_states = k - 1
        return out["prdata"], out["pslverr"]

    async def read(self, addr, during=None):
        data, err = await self.xfer(addr, during=during)
        assert err == 0, hex(addr)
        return data

    async def write(self, addr, data, strb=0xF, during=None):
        _, err = await self.xfer(addr, 1, data, strb, during=during)
        assert err == 0, hex(addr)

    async def idle(self, cycles=1, **inputs):
        for _ in range(cycles):
            await self.step(**inputs)


async def setup(dut):
    tb = Tb(dut)
    await tb.start()
    return tb


def count_storage(dut):
    """Counter storage of olm_regs, also below the harness of another configuration."""
    return getattr(dut, "u_tb", dut).u_regs.u_events.count


def strobe_mask(strb):
    return sum(0xFF << (8 * b) for b in range(4) if strb >> b & 1)


@cocotb.test()
async def reset_values_and_first_access(dut):
    """Every register reads its reset value, the first access right after reset included."""
    tb = Tb(dut)
    cocotb.start_soon(Clock(dut.clk, 2.71, "ns").start())
    dut.rst_n.value = 0
    # a transfer started during reset waits, and completes after it with reset values
    out = await tb.step(psel=1, penable=0, paddr=0x000)
    for _ in range(3):
        out = await tb.step(psel=1, penable=1, paddr=0x000)
        assert out["pready"] == 0 and out["irq"] == 0 and out["soft_rst"] == 0
    dut.rst_n.value = 1
    out = await tb.step(psel=1, penable=1, paddr=0x000)
    assert out["pready"] == 0
    out = await tb.step(psel=1, penable=1, paddr=0x000)
    assert out["pready"] == 1 and out["prdata"] == RESET[0x000] and out["pslverr"] == 0
    await tb.idle()

    for addr, value in RESET.items():
        assert await tb.read(addr) == value, hex(addr)
    for addr in (list(COUNTERS.values()) + list(DL_COUNTERS.values()) +
                 [base + 4 * c for base in (CE_COUNT, DL_CE_COUNT) for c in range(NUM_CAUSES)]):
        assert await tb.read(addr) == 0, hex(addr)
    for g in [0, 37, 68]:
        for w in range(4):
            assert await tb.read(WINDOW + 16 * g + 4 * w) == 0
    ctrl = (await tb.step())["ctrl"]
    assert ctrl == dict(enable=0, n_prb=273, pivot_thr=0x010000, pivot_skip=0,
                        hold_timeout=0x8000, dl_inflight=8, dl_power=0x8400, dl_switch=4,
                        llr_clip=0x7FFF)

    # reset in mid-operation clears what was written
    await tb.write(0x010, 0x00050001)
    await tb.write(0x034, ST_ALL)
    await tb.write(DL_SWITCH, 9)
    await tb.write(LLR_CLIP, 0x123)
    await tb.idle(2, ing=dict(ul_drop=1, dl_overflow=1, kbest_linear=1), dlap=dict(sat_count=2),
                  sw=dict(promote=1, cancel=1))
    await tb.idle(1, ing=dict(kbest_accept=1))
    dut.rst_n.value = 0
    await tb.idle(2)
    dut.rst_n.value = 1
    for addr in [0x010, 0x024, LLR_CLIP, 0x030, 0x034, 0x100, 0x184, 0x18C, 0x194, 0x198,
                 0x19C, 0x1A0]:
        assert await tb.read(addr) == RESET.get(addr, 0), hex(addr)


@cocotb.test()
async def unmapped_and_read_only(dut):
    """Unmapped addresses raise PSLVERR and change nothing, read-only writes are ignored."""
    tb = await setup(dut)
    for addr in UNMAPPED:
        data, err = await tb.xfer(addr)
        assert err == 1 and data == 0, hex(addr)
        _, err = await tb.xfer(addr, 1, 0xFFFFFFFF)
        assert err == 1, hex(addr)
    for addr in [0x000, 0x004, 0x008, 0x038, 0x050, 0x054, 0x058, 0x060, 0x064, 0x070, 0x074,
                 0x078]:
        await tb.write(addr, 0xFFFFFFFF)
    for addr, value in RESET.items():
        assert await tb.read(addr) == value, hex(addr)
    # the lowest two address bits are ignored
    assert await tb.read(0x003) == RESET[0x000]


@cocotb.test()
async def read_write_and_strobes(dut):
    """Read-write fields with random strobes, N_PRB range and the in-flight clamp."""
    tb = await setup(dut)
    rng = random.Random(11)
    shadow = {a: RESET[a] for a in RW_MASKS}
    for _ in range(60):
        addr = rng.choice(list(RW_MASKS))
        data = rng.getrandbits(32)
        strb = rng.randrange(16)
        if addr == 0x010:
            data &= ~0x2
        await tb.write(addr, data, strb)
        new = (data & strobe_mask(strb)) | (shadow[addr] & ~strobe_mask(strb))
        new &= RW_MASKS[addr]
        if addr == 0x010:
            n_prb = new >> 16 & 0x1FF
            if n_prb == 0 or n_prb > 273:
                new = (new & ~0x01FF0000) | (shadow[addr] & 0x01FF0000)
        if addr == 0x01C and new > NUM_JOB:
            new = NUM_JOB
        if addr == DL_SWITCH and not 1 <= new <= DL_SWITCH_MAX:
            new = shadow[addr]
        shadow[addr] = new
        for check in RW_MASKS:
            assert await tb.read(check) == shadow[check], (hex(check), hex(shadow[check]))
    ctrl = (await tb.step())["ctrl"]
    assert ctrl["enable"] == shadow[0x010] & 1
    assert ctrl["n_prb"] == shadow[0x010] >> 16 & 0x1FF
    assert ctrl["pivot_thr"] == shadow[0x014] & 0xFFFFFF
    assert ctrl["pivot_skip"] == shadow[0x014] >> 31
    assert ctrl["hold_timeout"] == shadow[0x018]
    assert ctrl["dl_inflight"] == shadow[0x01C]
    assert ctrl["dl_power"] == shadow[0x020]
    assert ctrl["dl_switch"] == shadow[DL_SWITCH]
    assert ctrl["llr_clip"] == shadow[LLR_CLIP]

    # N_PRB edge values
    for value, expect in [(1, 1), (273, 273), (0, 273), (274, 273), (511, 273), (100, 100)]:
        await tb.write(0x010, value << 16)
        assert await tb.read(0x010) >> 16 == expect, value
        if expect == value:
            last = value
    assert (await tb.step())["ctrl"]["n_prb"] == last


@cocotb.test()
async def status_and_interrupt(dut):
    """Write-one-to-clear, set over clear in one cycle, enables, pending and irq timing."""
    tb = await setup(dut)
    sources = [
        ("UL_DROP", dict(ing=dict(ul_drop=1))), ("UL_FRAMING", dict(ing=dict(ul_framing=1))),
        ("UL_LENGTH", dict(ing=dict(ul_length=1))), ("UL_LONE", dict(ing=dict(ul_lone=1))),
        ("CE_DROP", dict(ing=dict(ce_drop=1, ce_cause=3, ce_group=9))),
        ("CE_DROP", dict(ing=dict(ce_drop=1, ce_cause=1, ce_group=68, ce_dir=1))),
        ("DL_DROP", dict(ing=dict(dl_drop=1))), ("MISSING", dict(ulap=dict(missing=1))),
        ("PIVOT", dict(seq=dict(retire=1, pivot=1, group=5))), ("TIMEOUT", dict(timeout=7)),
        ("FIFO_DROP", dict(ulap=dict(fifo_drop=1))), ("UL_SAT", dict(ulap=dict(sat_count=3))),
        ("CARRY", dict(slot=4)), ("DL_FRAMING", dict(ing=dict(dl_framing=1))),
        ("DL_OVERFLOW", dict(ing=dict(dl_overflow=1, dl_ov_subc=7))),
        ("DL_MISSING", dict(dlap=dict(missing=1))), ("DL_FIFO_DROP", dict(dlap=dict(fifo_drop=1))),
        ("DL_SAT", dict(dlap=dict(sat_count=ANT_PER_BEAT))),
        ("KBEST_LINEAR", dict(ing=dict(kbest_linear=1))),
    ]
    for name, inputs in sources:
        await tb.idle(1, **inputs)
        await tb.idle(2)
        expect = ST[name] | (ST["SLOT"] if name == "CARRY" else 0)
        assert await tb.read(0x030) == expect, name
        await tb.write(0x030, ST_ALL)
        assert await tb.read(0x030) == 0, name
    # events that are not status sources: a retire without pivot, an accepted K-best group
    await tb.idle(1, seq=dict(retire=1, latency=5))
    await tb.idle(1, ing=dict(kbest_accept=1))
    await tb.idle(2)
    assert await tb.read(0x030) == 0

    # partial clear, byte strobes
    await tb.idle(1, ing=dict(ul_drop=1, ce_drop=1), ulap=dict(sat_count=1))
    await tb.write(0x030, 0xFFFF, strb=0x1)
    assert await tb.read(0x030) == ST["UL_SAT"]
    await tb.write(0x030, ST["UL_SAT"], strb=0x2)
    assert await tb.read(0x030) == 0

    # set and clear in the same cycle: the bit stays set
    await tb.idle(1, ing=dict(ul_lone=1))
    await tb.write(0x030, ST["UL_LONE"], during={2: dict(ing=dict(ul_lone=1))})
    assert await tb.read(0x030) == ST["UL_LONE"]
    await tb.write(0x030, ST["UL_LONE"])

    # irq follows STATUS & IRQ_EN one cycle later
    await tb.write(0x034, ST["MISSING"] | ST["TIMEOUT"])
    start = tb.cycle
    await tb.idle(1, ulap=dict(missing=1))
    await tb.idle(3)
    # the event is in cycle start, STATUS is set from start + 1, irq from start + 2
    assert tb.irq[start:start + 4] == [0, 0, 1, 1], tb.irq[start:start + 4]
    assert await tb.read(0x038) == ST["MISSING"]
    await tb.idle(1, ing=dict(ul_drop=1))
    assert await tb.read(0x038) == ST["MISSING"]
    assert await tb.read(0x030) == ST["MISSING"] | ST["UL_DROP"]
    await tb.write(0x034, 0)
    await tb.idle(2)
    assert tb.irq[-1] == 0
    await tb.write(0x034, ST["UL_DROP"])
    await tb.idle(2)
    assert tb.irq[-1] == 1
    await tb.write(0x030, ST["UL_DROP"])
    await tb.idle(2)
    assert tb.irq[-1] == 0

    # every downlink bit raises irq through its own enable only
    await tb.write(0x030, ST_ALL)
    dl_sources = [("DL_DROP", dict(ing=dict(dl_drop=1))),
                  ("DL_FRAMING", dict(ing=dict(dl_framing=1))),
                  ("DL_OVERFLOW", dict(ing=dict(dl_overflow=1))),
                  ("DL_MISSING", dict(dlap=dict(missing=1))),
                  ("DL_FIFO_DROP", dict(dlap=dict(fifo_drop=1))),
                  ("DL_SAT", dict(dlap=dict(sat_count=1))),
                  ("KBEST_LINEAR", dict(ing=dict(kbest_linear=1)))]
    for name, inputs in dl_sources:
        await tb.write(0x034, ST_ALL & ~ST[name])
        await tb.idle(1, **inputs)
        await tb.idle(2)
        assert tb.irq[-1] == 0, name
        assert await tb.read(0x038) == 0, name
        await tb.write(0x034, ST[name])
        await tb.idle(2)
        assert tb.irq[-1] == 1, name
        assert await tb.read(0x038) == ST[name], name
        await tb.write(0x030, ST[name])
        await tb.idle(2)
        assert tb.irq[-1] == 0, name
    await tb.write(0x034, 0)


@cocotb.test()
async def counters(dut):
    """Each event counts once in its own counter, clears keep a same-cycle event."""
    tb = await setup(dut)
    plan = [
        ("UL_DROP", dict(ing=dict(ul_drop=1)), 1), ("UL_FRAMING", dict(ing=dict(ul_framing=1)), 1),
        ("UL_LENGTH", dict(ing=dict(ul_length=1)), 1), ("UL_LONE", dict(ing=dict(ul_lone=1)), 1),
        ("DL_DROP", dict(ing=dict(dl_drop=1)), 1), ("MISSING", dict(ulap=dict(missing=1)), 1),
        ("UL_SAT", dict(ulap=dict(sat_count=17)), 17),
        ("FIFO_DROP", dict(ulap=dict(fifo_drop=1)), 1),
        ("PIVOT", dict(seq=dict(retire=1, pivot=1)), 1), ("TIMEOUT", dict(timeout=3), 1),
        ("RETIRE_UL", dict(seq=dict(retire=1, dir=0)), 1),
        ("RETIRE_DL", dict(seq=dict(retire=1, dir=1)), 1),
        ("DL_FRAMING", dict(ing=dict(dl_framing=1)), 1),
        ("DL_OVERFLOW", dict(ing=dict(dl_overflow=1)), 1),
        ("DL_MISSING", dict(dlap=dict(missing=1)), 1),
        ("DL_SAT", dict(dlap=dict(sat_count=min(33, DL_SAT_ALL))), min(33, DL_SAT_ALL)),
        ("DL_FIFO_DROP", dict(dlap=dict(fifo_drop=1)), 1),
        ("DL_PROMOTE", dict(sw=dict(promote=1)), 1),
        ("DL_CANCEL", dict(sw=dict(cancel=1)), 1),
    ]
    all_counters = dict(COUNTERS, **DL_COUNTERS)
    expect = {name: 0 for name in all_counters}
    ce_expect = {base: [0] * NUM_CAUSES for base in (CE_COUNT, DL_CE_COUNT)}
    rng = random.Random(5)
    # every cause of both directions, then random ones
    drops = [(c, d) for d in range(2) for c in range(NUM_CAUSES)]
    drops += [(rng.randrange(NUM_CAUSES), rng.randrange(2)) for _ in range(40 - len(drops))]
    rng.shuffle(drops)
    for cause, direction in drops:
        name, inputs, amount = rng.choice(plan)
        await tb.idle(1, **inputs)
        expect[name] += amount
        if name == "PIVOT":
            expect["RETIRE_UL"] += 1
        await tb.idle(1, ing=dict(ce_drop=1, ce_cause=cause, ce_dir=direction))
        ce_expect[(CE_COUNT, DL_CE_COUNT)[direction]][cause] += 1
    # slot boundaries: the first has no armed shadow
    await tb.idle(1, slot=1)
    expect["CARRY"] += 1
    await tb.write(0x040, 1)
    await tb.idle(1)
    await tb.idle(1, slot=2)
    expect["SWAP"] += 1
    await tb.idle(2)
    for name, addr in all_counters.items():
        assert await tb.read(addr) == expect[name], name
    for base, counts in ce_expect.items():
        for c in range(NUM_CAUSES):
            assert await tb.read(base + 4 * c) == counts[c], (hex(base), c)

    # an event in the wait cycle of a read is not in the value read, but is counted
    value = await tb.read(COUNTERS["UL_DROP"], during={1: dict(ing=dict(ul_drop=1))})
    assert value == expect["UL_DROP"]
    assert await tb.read(COUNTERS["UL_DROP"]) == expect["UL_DROP"] + 1

    # a write clears, an event in its completion cycle survives the clear
    await tb.write(COUNTERS["UL_DROP"], 0x1234)
    assert await tb.read(COUNTERS["UL_DROP"]) == 0
    await tb.write(COUNTERS["UL_SAT"], 0, during={2: dict(ulap=dict(sat_count=4))})
    assert await tb.read(COUNTERS["UL_SAT"]) == 4
    await tb.write(CE_COUNT + 8, 0)
    assert await tb.read(CE_COUNT + 8) == 0
    assert await tb.read(CE_COUNT + 4) == ce_expect[CE_COUNT][1]
    assert await tb.read(DL_CE_COUNT + 8) == ce_expect[DL_CE_COUNT][2]
    await tb.write(DL_CE_COUNT + 20, 0, during={2: dict(ing=dict(ce_drop=1, ce_cause=5,
                                                                 ce_dir=1))})
    assert await tb.read(DL_CE_COUNT + 20) == 1
    assert await tb.read(CE_COUNT + 20) == ce_expect[CE_COUNT][5]
    # a write with no strobe leaves the counter
    await tb.write(COUNTERS["MISSING"], 0, strb=0)
    assert await tb.read(COUNTERS["MISSING"]) == expect["MISSING"]
    # the downlink counters clear alone, and keep an event of the clearing cycle
    for name, addr in DL_COUNTERS.items():
        await tb.write(addr, 0)
        assert await tb.read(addr) == 0, name
    await tb.write(DL_COUNTERS["DL_SAT"], 0, during={2: dict(dlap=dict(sat_count=DL_SAT_ALL))})
    assert await tb.read(DL_COUNTERS["DL_SAT"]) == DL_SAT_ALL
    assert await tb.read(COUNTERS["UL_SAT"]) == 4


@cocotb.test()
async def capture_registers(dut):
    """CE drop, pivot and timeout details, the FIFO drop range and the latency maximum."""
    tb = await setup(dut)
    await tb.idle(1, ing=dict(ce_drop=1, ce_cause=5, ce_group=44, ce_dir=1))
    await tb.idle(2)
    assert await tb.read(0x050) == 5 | 44 << 8 | 1 << 15
    await tb.idle(1, ing=dict(ce_drop=1, ce_cause=2, ce_group=61))
    await tb.idle(1, ing=dict(ce_dir=1))
    await tb.idle(1, seq=dict(retire=1, pivot=1, dir=1, group=12))
    await tb.idle(1, timeout=33)
    await tb.idle(2)
    assert await tb.read(0x050) == 2 | 61 << 8
    assert await tb.read(0x054) == 12 | 1 << 15
    assert await tb.read(0x058) == 33

    def pos(slot, symbol, subc):
        return slot | symbol << 16 | subc << 20

    def drop(slot, symbol, subc):
        return dict(ulap=dict(fifo_drop=1, drop_slot=slot, drop_symbol=symbol, drop_subc=subc))

    await tb.idle(1, **drop(7, 3, 100))
    await tb.idle(1, **drop(7, 3, 101))
    await tb.idle(1, **drop(8, 0, 5))
    await tb.idle(2)
    assert await tb.read(0x060) == pos(7, 3, 100)
    assert await tb.read(0x064) == pos(8, 0, 5)
    await tb.write(0x030, ST["FIFO_DROP"])
    assert await tb.read(0x060) == pos(7, 3, 100)
    await tb.idle(1, **drop(9, 1, 2))
    await tb.idle(2)
    assert await tb.read(0x060) == pos(9, 1, 2)
    assert await tb.read(0x064) == pos(9, 1, 2)
    # a drop in the cycle of the clear starts the new range
    await tb.write(0x030, ST["FIFO_DROP"], during={2: drop(10, 2, 3)})
    assert await tb.read(0x030) & ST["FIFO_DROP"]
    assert await tb.read(0x060) == pos(10, 2, 3)
    assert await tb.read(0x064) == pos(10, 2, 3)

    # latency maximum of uplink retirements only
    for lat, direction in [(500, 0), (1500, 0), (900, 0), (4000, 1)]:
        await tb.idle(1, seq=dict(retire=1, dir=direction, latency=lat))
    await tb.idle(1, seq=dict(retire=0, dir=0, latency=60000))
    await tb.idle(2)
    assert await tb.read(0x068) == 1500
    await tb.write(0x068, 0)
    assert await tb.read(0x068) == 0
    await tb.write(0x068, 0, during={2: dict(seq=dict(retire=1, latency=77))})
    assert await tb.read(0x068) == 77

    # latency maximum of downlink retirements only
    assert await tb.read(0x06C) == 4000
    await tb.write(0x06C, 0)
    for lat, direction in [(800, 1), (2500, 1), (1200, 1), (9000, 0)]:
        await tb.idle(1, seq=dict(retire=1, dir=direction, latency=lat))
    await tb.idle(1, seq=dict(retire=0, dir=1, latency=60000))
    await tb.idle(2)
    assert await tb.read(0x06C) == 2500
    assert await tb.read(0x068) == 9000
    await tb.write(0x06C, 0)
    assert await tb.read(0x06C) == 0 and await tb.read(0x068) == 9000
    await tb.write(0x06C, 0, during={2: dict(seq=dict(retire=1, dir=1, latency=55))})
    assert await tb.read(0x06C) == 55

    # overflow position: the last one is kept, clearing the status bit keeps it
    for slot, symbol, subc in [(3, 4, 5), (6, 7, 3275)]:
        await tb.idle(1, ing=dict(dl_overflow=1, dl_ov_slot=slot, dl_ov_symbol=symbol,
                                  dl_ov_subc=subc))
    await tb.idle(2)
    assert await tb.read(0x070) == pos(6, 7, 3275)
    await tb.write(0x030, ST["DL_OVERFLOW"])
    assert await tb.read(0x070) == pos(6, 7, 3275)

    # downlink FIFO drop range, independent of the uplink one
    def dl_drop(slot, symbol, subc):
        return dict(dlap=dict(fifo_drop=1, drop_slot=slot, drop_symbol=symbol, drop_subc=subc))

    await tb.idle(1, **dl_drop(20, 1, 7))
    await tb.idle(1, **dl_drop(20, 1, 9))
    await tb.idle(2)
    assert await tb.read(0x074) == pos(20, 1, 7)
    assert await tb.read(0x078) == pos(20, 1, 9)
    assert await tb.read(0x060) == pos(10, 2, 3)
    await tb.write(0x030, ST["DL_FIFO_DROP"])
    assert await tb.read(0x074) == pos(20, 1, 7)
    await tb.idle(1, **dl_drop(21, 0, 0))
    await tb.idle(2)
    assert await tb.read(0x074) == pos(21, 0, 0) and await tb.read(0x078) == pos(21, 0, 0)
    await tb.write(0x030, ST["DL_FIFO_DROP"], during={2: dl_drop(22, 5, 1)})
    assert await tb.read(0x030) & ST["DL_FIFO_DROP"]
    assert await tb.read(0x074) == pos(22, 5, 1) and await tb.read(0x078) == pos(22, 5, 1)


def entry_words(e):
    return [e["ul_layers"] | e["dl_layers"] << 8, e["ul_nvar"] | e["dl_reg"] << 16,
            e["dmrs_mask"] | e["srs_mask"] << 16, e["det"] | e["mods"] << 8]


PREV_FIELDS = ("ul_layers", "dl_layers", "dmrs_mask")


async def lookup(tb, slot, group):
    """Active-table contents through the CE lookup port, two cycles later."""
    await tb.step(ce_req=dict(slot=slot, group=group))
    await tb.step()
    out = await tb.step()

    # ce_rsp is not reset and holds its power-up value until the first response
    assert out["ce_rsp"].is_resolvable, out["ce_rsp"]
    return alloc_rsp_t.unpack(int(out["ce_rsp"]))


@cocotb.test()
async def allocation_window(dut):
    """Window writes with strobes, clamping, readback, arming and the boundary collisions."""
    tb = await setup(dut)
    rng = random.Random(3)
    shadow = {}
    for g in [0, 1, 35, 68]:
        e = dict(ul_layers=rng.randrange(NUM_LAYER + 1), dl_layers=rng.randrange(NUM_LAYER + 1),
                 ul_nvar=rng.getrandbits(16), dl_reg=rng.getrandbits(16),
                 dmrs_mask=rng.getrandbits(14), srs_mask=rng.getrandbits(14),
                 det=rng.getrandbits(1), mods=rng.getrandbits(8))
        shadow[g] = e
        for w, value in enumerate(entry_words(e)):
            await tb.write(WINDOW + 16 * g + 4 * w, value | (rng.getrandbits(32) & ~value &
                                                             [0xFFFFE0E0, 0, 0xC000C000,
                                                              0xFFFF00FE][w]))
    for g, e in shadow.items():
        for w, value in enumerate(entry_words(e)):
            assert await tb.read(WINDOW + 16 * g + 4 * w) == value, (g, w)
    # strobes merge into the stored word
    await tb.write(WINDOW + 16 * 35 + 4, 0xAAAA5555, strb=0b1001)
    old = entry_words(shadow[35])[1]
    new = (0xAAAA5555 & 0xFF0000FF) | (old & 0x00FFFF00)
    shadow[35]["ul_nvar"] = new & 0xFFFF
    shadow[35]["dl_reg"] = new >> 16
    assert await tb.read(WINDOW + 16 * 35 + 4) == new
    # layer counts above the build's layers store its layers
    await tb.write(WINDOW + 16 * 1, 31 | (NUM_LAYER + 1) << 8)
    shadow[1]["ul_layers"] = NUM_LAYER
    shadow[1]["dl_layers"] = NUM_LAYER
    assert await tb.read(WINDOW + 16 * 1) == NUM_LAYER | NUM_LAYER << 8

    # arm, then a boundary makes the shadow active
    await tb.write(0x040, 1)
    assert await tb.read(0x040) == 1
    await tb.write(0x040, 0)
    assert await tb.read(0x040) == 1
    await tb.idle(1, slot=100)
    await tb.idle(1)
    assert await tb.read(0x040) == 0
    rsp = await lookup(tb, 100, 35)
    assert rsp["cur_hit"] == 1 and rsp["cur"] == shadow[35]
    assert rsp["prev_hit"] == 0

    # ul_slot_valid comes two cycles after the s_ul_ant beat that causes the boundary, so a
    # boundary two cycles after the completion of a window write copies the shadow before it
    await tb.write(0x040, 1)
    before = dict(shadow[68])
    await tb.write(WINDOW + 16 * 68, 5)
    await tb.idle(1)
    await tb.idle(1, slot=101)
    shadow[68]["ul_layers"] = min(5, NUM_LAYER)
    shadow[68]["dl_layers"] = 0
    rsp = await lookup(tb, 101, 68)
    assert rsp["cur"] == before
    # the CE port reads only the layer counts and DMRS mask of the table before
    assert rsp["prev_hit"] == 1
    assert all(rsp["prev"][k] == before[k] for k in PREV_FIELDS), (rsp["prev"], before)
    assert await tb.read(WINDOW + 16 * 68) == min(5, NUM_LAYER)
    # and a boundary one cycle later takes the write
    await tb.write(0x040, 1)
    await tb.write(WINDOW + 16 * 68, 6 | 2 << 8)
    await tb.idle(2)
    await tb.idle(1, slot=102)
    shadow[68]["ul_layers"] = min(6, NUM_LAYER)
    shadow[68]["dl_layers"] = 2
    rsp = await lookup(tb, 102, 68)
    assert rsp["cur"] == shadow[68]

    # an arm two cycles before a boundary applies to it, and leaves the shadow disarmed
    swaps = len(tb.swaps)
    await tb.write(0x040, 1)
    await tb.idle(1)
    await tb.idle(1, slot=103)
    await tb.idle(1)
    assert len(tb.swaps) == swaps + 1
    assert await tb.read(0x040) == 0
    rsp = await lookup(tb, 103, 68)
    assert rsp["cur"] == shadow[68]
    # an arm one cycle later is kept for the next boundary
    carries = len(tb.carries)
    await tb.write(0x040, 1)
    await tb.idle(1, slot=104)
    await tb.idle(1)
    assert len(tb.carries) == carries + 1
    assert await tb.read(0x040) == 1
    await tb.idle(1, slot=105)
    await tb.idle(1)
    assert len(tb.swaps) == swaps + 2
    assert await tb.read(0x040) == 0

    # no armed shadow: the contents carry over, and the previous slot is reachable
    carries = len(tb.carries)
    await tb.idle(1, slot=106)
    await tb.idle(1)
    assert len(tb.carries) == carries + 1
    rsp = await lookup(tb, 106, 68)
    assert rsp["cur"] == shadow[68] and rsp["prev_hit"] == 1
    rsp = await lookup(tb, 105, 0)
    assert rsp["cur_hit"] == 1
    rsp = await lookup(tb, 103, 0)
    assert rsp["cur_hit"] == 0

    # the same slot again is no boundary
    swaps, carries = len(tb.swaps), len(tb.carries)
    await tb.idle(3, slot=106)
    assert (len(tb.swaps), len(tb.carries)) == (swaps, carries)

    # the three newest slots keep their tables, and an older slot makes no boundary
    rsp = await lookup(tb, 105, 0)
    assert rsp["cur_hit"] == 1 and rsp["prev_hit"] == 1
    rsp = await lookup(tb, 104, 0)
    assert rsp["cur_hit"] == 1 and rsp["prev_hit"] == 0
    await tb.idle(2, slot=104, dl_slot=105)
    await tb.idle(2)
    assert (len(tb.swaps), len(tb.carries)) == (swaps, carries)
    # the layer stream makes boundaries as well, one with the antenna stream in one cycle
    await tb.idle(1, dl_slot=107)
    await tb.idle(1, slot=109, dl_slot=108)
    await tb.idle(2)
    assert (len(tb.swaps), len(tb.carries)) == (swaps, carries + 2)
    rsp = await lookup(tb, 109, 68)
    assert rsp["cur_hit"] == 1 and rsp["cur"] == shadow[68]
    assert (await lookup(tb, 108, 68))["cur_hit"] == 0
    assert (await lookup(tb, 106, 68))["cur_hit"] == 1


@cocotb.test()
async def soft_reset_pulse(dut):
    """The soft reset is a 16-cycle pulse, the bit reads 1 for 18 cycles, registers stay."""
    tb = await setup(dut)
    await tb.write(0x010, 0x00200001)
    await tb.write(0x034, 0x0F0F)
    await tb.write(0x010, 0x00200003)
    done = tb.completion_cycle
    reads = []
    while tb.cycle < done + SOFT_RST_READ + 6:
        cycle = tb.cycle
        data, _ = await tb.xfer(0x010)
        reads.append((cycle + 1, data >> 1 & 1))
    await tb.idle(4)
    pulse = [c for c in range(done, tb.cycle) if tb.soft[c]]
    assert pulse == list(range(done + 1, done + 1 + SOFT_RST_CYCLES)), pulse
    for wait_cycle, bit in reads:
        assert bit == int(wait_cycle <= done + SOFT_RST_READ), (wait_cycle, done, bit)
    assert await tb.read(0x010) == 0x00200001
    assert await tb.read(0x034) == 0x0F0F


@cocotb.test()
async def kbest_registers(dut):
    """LLR_CLIP to ctrl and through the soft reset, the two K-best counters with their clears
    and saturation, STATUS.KBEST_LINEAR and its interrupt."""
    tb = await setup(dut)
    assert await tb.read(LLR_CLIP) == 0x7FFF
    for data, strb, expect in [(0x0, 0xF, 0x0), (0xFFFFFFFF, 0xF, 0x7FFF), (0x1234, 0x1, 0x7F34),
                               (0x0000AB00, 0x2, 0x2B34), (0xFFFF0000, 0xC, 0x2B34),
                               (0x0001, 0xF, 0x0001)]:
        await tb.write(LLR_CLIP, data, strb)
        assert await tb.read(LLR_CLIP) == expect, hex(data)
        assert (await tb.step())["ctrl"]["llr_clip"] == expect

    # one count per event, both in one cycle, and neither counts the other
    for ing, accept, linear in [(dict(kbest_accept=1), 1, 0), (dict(kbest_linear=1), 0, 1),
                                (dict(kbest_accept=1, kbest_linear=1), 1, 1),
                                (dict(kbest_accept=1, ce_drop=1, ce_cause=2), 1, 0)]:
        before = [await tb.read(DL_COUNTERS[n]) for n in ("KBEST", "KBEST_LINEAR")]
        await tb.idle(1, ing=ing)
        await tb.idle(1)
        after = [await tb.read(DL_COUNTERS[n]) for n in ("KBEST", "KBEST_LINEAR")]
        assert after == [before[0] + accept, before[1] + linear], (ing, before, after)
    assert await tb.read(0x030) == ST["KBEST_LINEAR"] | ST["CE_DROP"]
    await tb.write(0x030, ST["CE_DROP"])
    assert await tb.read(0x030) == ST["KBEST_LINEAR"]

    # interrupt through IRQ_EN bit 18 alone
    await tb.write(0x034, ST["KBEST_LINEAR"])
    await tb.idle(2)
    assert tb.irq[-1] == 1 and await tb.read(0x038) == ST["KBEST_LINEAR"]
    await tb.write(0x030, ST["KBEST_LINEAR"])
    await tb.idle(2)
    assert tb.irq[-1] == 0
    start = tb.cycle
    await tb.idle(1, ing=dict(kbest_linear=1))
    await tb.idle(3)
    assert tb.irq[start:start + 4] == [0, 0, 1, 1], tb.irq[start:start + 4]
    await tb.write(0x030, ST_ALL)
    await tb.write(0x034, 0)

    # write to clear, an event of the completion cycle survives, the other counter stays
    linear = await tb.read(DL_COUNTERS["KBEST_LINEAR"])
    await tb.write(DL_COUNTERS["KBEST"], 0, during={2: dict(ing=dict(kbest_accept=1))})
    assert await tb.read(DL_COUNTERS["KBEST"]) == 1
    assert await tb.read(DL_COUNTERS["KBEST_LINEAR"]) == linear
    await tb.write(DL_COUNTERS["KBEST_LINEAR"], 0)
    assert await tb.read(DL_COUNTERS["KBEST_LINEAR"]) == 0

    # both stop at all ones
    for index in (KBEST_INDEX, KBEST_INDEX + 1):
        count_storage(dut)[index].value = 0xFFFFFFFE
    await tb.idle(3, ing=dict(kbest_accept=1, kbest_linear=1))
    assert await tb.read(DL_COUNTERS["KBEST"]) == 0xFFFFFFFF
    assert await tb.read(DL_COUNTERS["KBEST_LINEAR"]) == 0xFFFFFFFF
    await tb.write(DL_COUNTERS["KBEST"], 0)
    await tb.write(DL_COUNTERS["KBEST_LINEAR"], 0)
    await tb.write(0x030, ST_ALL)

    # the soft reset drops the K-best events of its write's completion cycle, keeps the
    # counters, the status and LLR_CLIP, and counts the events after it
    await tb.write(LLR_CLIP, 0x0456)
    await tb.idle(1, ing=dict(kbest_accept=1, kbest_linear=1))
    await tb.write(0x010, 0x01110003, during={2: dict(ing=dict(kbest_accept=1, kbest_linear=1,
                                                               ul_drop=1))})
    await tb.idle(SOFT_RST_READ + 2)
    await tb.idle(1, ing=dict(kbest_accept=1))
    assert await tb.read(DL_COUNTERS["KBEST"]) == 2
    assert await tb.read(DL_COUNTERS["KBEST_LINEAR"]) == 1
    assert await tb.read(0x030) == ST["KBEST_LINEAR"] | ST["UL_DROP"]
    assert await tb.read(LLR_CLIP) == 0x0456
    assert (await tb.step())["ctrl"]["llr_clip"] == 0x0456


@cocotb.test()
async def counter_saturates(dut):
    """A counter stops at all ones: it is preloaded near the top through the hierarchy."""
    tb = await setup(dut)
    count_storage(dut)[COUNTERS_INDEX["UL_SAT"]].value = 0xFFFFFFF0
    await tb.idle(1)
    assert await tb.read(COUNTERS["UL_SAT"]) == 0xFFFFFFF0
    await tb.idle(1, ulap=dict(sat_count=15))
    await tb.idle(1)
    assert await tb.read(COUNTERS["UL_SAT"]) == 0xFFFFFFFF
    await tb.idle(1, ulap=dict(sat_count=16))
    await tb.idle(1, ulap=dict(sat_count=1))
    assert await tb.read(COUNTERS["UL_SAT"]) == 0xFFFFFFFF
    count_storage(dut)[COUNTERS_INDEX["UL_DROP"]].value = 0xFFFFFFFE
    await tb.idle(3, ing=dict(ul_drop=1))
    assert await tb.read(COUNTERS["UL_DROP"]) == 0xFFFFFFFF
    await tb.write(COUNTERS["UL_DROP"], 0)
    assert await tb.read(COUNTERS["UL_DROP"]) == 0
    # a full downlink saturation count stops at all ones as well
    count_storage(dut)[DL_SAT_INDEX].value = 0xFFFFFFFF - DL_SAT_ALL
    await tb.idle(1, dlap=dict(sat_count=DL_SAT_ALL))
    await tb.idle(1)
    assert await tb.read(DL_COUNTERS["DL_SAT"]) == 0xFFFFFFFF
    # and the switch counters, each alone
    for index in (DL_PROMOTE_INDEX, DL_PROMOTE_INDEX + 1):
        count_storage(dut)[index].value = 0xFFFFFFFE
    await tb.idle(3, sw=dict(promote=1, cancel=1))
    assert await tb.read(DL_COUNTERS["DL_PROMOTE"]) == 0xFFFFFFFF
    assert await tb.read(DL_COUNTERS["DL_CANCEL"]) == 0xFFFFFFFF
    await tb.write(DL_COUNTERS["DL_PROMOTE"], 0, during={2: dict(sw=dict(promote=1))})
    assert await tb.read(DL_COUNTERS["DL_PROMOTE"]) == 1
    assert await tb.read(DL_COUNTERS["DL_CANCEL"]) == 0xFFFFFFFF


async def read_near_boundary(tb, addr, offset, slot):
    """Reads addr with its wait cycle offset cycles after the boundary cycle.

    The boundary cycle is that of the s_ul_ant beat, two cycles before ul_slot_valid here.
    """
    boundary = 1 + 2 - offset
    if boundary < 0:
        await tb.idle(1, slot=slot)
        await tb.idle(-boundary - 1)
        return await tb.read(addr)
    if boundary > 2:
        data = await tb.read(addr)
        await tb.idle(boundary - 3)
        await tb.idle(1, slot=slot)
        return data
    return await tb.read(addr, during={boundary: dict(slot=slot)})


async def clear_near_boundary(tb, addr, data, offset, slot):
    """Writes addr with its completion cycle offset cycles after the boundary cycle."""
    boundary = 2 + 2 - offset
    if boundary > 2:
        await tb.write(addr, data)
        await tb.idle(boundary - 3)
        await tb.idle(1, slot=slot)
    else:
        await tb.write(addr, data, during={boundary: dict(slot=slot)})


@cocotb.test()
async def reads_at_slot_boundary(dut):
    """ARM, STATUS, IRQ_PENDING and the boundary counters read on and after the boundary cycle."""
    tb = await setup(dut)
    await tb.write(0x034, ST["SLOT"] | ST["CARRY"])
    await tb.idle(1, slot=1)
    slot = 2
    swaps = 0
    carries = 1
    for armed in (True, False):
        for offset in range(5):
            for addr in (0x040, 0x030, 0x038, COUNTERS["SWAP"], COUNTERS["CARRY"]):
                await tb.write(0x030, ST_ALL)
                if armed:
                    await tb.write(0x040, 1)
                await tb.idle(4)
                before = {0x040: int(armed), 0x030: 0, 0x038: 0, COUNTERS["SWAP"]: swaps,
                          COUNTERS["CARRY"]: carries}
                swaps += int(armed)
                carries += int(not armed)
                events = ST["SLOT"] | (0 if armed else ST["CARRY"])
                after = {0x040: 0, 0x030: events, 0x038: events, COUNTERS["SWAP"]: swaps,
                         COUNTERS["CARRY"]: carries}
                value = await read_near_boundary(tb, addr, offset, slot)
                expect = before[addr] if offset <= 2 else after[addr]
                assert value == expect, (armed, offset, hex(addr), value, expect)
                assert await tb.read(addr) == after[addr], (armed, offset, hex(addr))
                slot += 1

    # irq follows STATUS one cycle later, in the fourth cycle after the boundary cycle
    await tb.write(0x030, ST_ALL)
    await tb.idle(4)
    start = tb.cycle
    await tb.idle(1, slot=slot)
    slot += 1
    await tb.idle(4)
    # ul_slot_valid at start is two cycles after the boundary cycle
    assert tb.irq[start:start + 4] == [0, 0, 1, 1], tb.irq[start:start + 4]

    # an arm completed in the boundary cycle applies to it, one completed later to the next
    for offset, applies in ((0, True), (1, False), (2, False)):
        await tb.write(0x030, ST_ALL)
        await tb.idle(4)
        await clear_near_boundary(tb, 0x040, 1, offset, slot)
        slot += 1
        assert await tb.read(0x040) == int(not applies), offset
        assert await tb.read(0x030) == ST["SLOT"] | (0 if applies else ST["CARRY"]), offset
        if not applies:
            await tb.idle(1, slot=slot)
            slot += 1
            assert await tb.read(0x040) == 0

    # a clear meets the boundary's update when it completes two cycles after the boundary cycle
    for offset in range(5):
        await tb.write(0x030, ST_ALL)
        await tb.idle(4)
        await clear_near_boundary(tb, 0x030, ST_ALL, offset, slot)
        slot += 1
        expect = ST["SLOT"] | ST["CARRY"] if offset <= 2 else 0
        assert await tb.read(0x030) == expect, offset
        await clear_near_boundary(tb, COUNTERS["CARRY"], 0, offset, slot)
        slot += 1
        assert await tb.read(COUNTERS["CARRY"]) == int(offset <= 2), offset
    await tb.write(0x034, 0)


@cocotb.test()
async def dl_switch_register(dut):
    """DL_SWITCH keeps writes of 1 to 14 only, honours the strobe and drives ctrl.dl_switch."""
    tb = await setup(dut)
    assert await tb.read(DL_SWITCH) == 4
    value = 4
    for data, strb in [(1, 0xF), (14, 0xF), (0, 0xF), (15, 0xF), (7, 0xF), (0xFFFFFFF3, 0xF),
                       (0x10, 0xF), (5, 0xE), (9, 0x1), (0x0000000E, 0x1)]:
        await tb.write(DL_SWITCH, data, strb)
        new = data & 0xF if strb & 1 else value
        if 1 <= new <= DL_SWITCH_MAX:
            value = new
        assert await tb.read(DL_SWITCH) == value, (hex(data), strb, value)
        assert (await tb.step())["ctrl"]["dl_switch"] == value
    # the value applies from the edge that ends the write
    await tb.write(DL_SWITCH, 2)
    assert (await tb.step())["ctrl"]["dl_switch"] == 2
    # the soft reset keeps it
    await tb.write(0x010, 0x01110002)
    await tb.idle(SOFT_RST_READ + 2)
    assert await tb.read(DL_SWITCH) == 2


@cocotb.test()
async def switch_counters(dut):
    """DL_PROMOTE_CNT and DL_CANCEL_CNT: both in one cycle, clears, reads and the soft reset
    write."""
    tb = await setup(dut)
    promote, cancel = DL_COUNTERS["DL_PROMOTE"], DL_COUNTERS["DL_CANCEL"]
    rng = random.Random(17)
    counts = [0, 0]
    for _ in range(50):
        p, c = rng.randrange(2), rng.randrange(2)
        await tb.idle(1, sw=dict(promote=p, cancel=c))
        counts[0] += p
        counts[1] += c
    assert await tb.read(promote) == counts[0]
    assert await tb.read(cancel) == counts[1]
    # neither counter sets a status bit
    assert await tb.read(0x030) == 0

    # a clear keeps an event of its completion cycle, the other counter is left alone
    await tb.write(promote, 0, during={2: dict(sw=dict(promote=1, cancel=1))})
    assert await tb.read(promote) == 1
    assert await tb.read(cancel) == counts[1] + 1
    await tb.write(cancel, 0, strb=0x8)
    assert await tb.read(cancel) == 0
    await tb.write(promote, 0, strb=0)
    assert await tb.read(promote) == 1
    # an event in the wait cycle of a read is counted after it
    assert await tb.read(cancel, during={1: dict(sw=dict(cancel=1))}) == 0
    assert await tb.read(cancel) == 1

    # the soft reset write drops the events of its completion cycle only
    await tb.write(0x010, 0x01110002, during={1: dict(sw=dict(promote=1)),
                                              2: dict(sw=dict(promote=1, cancel=1))})
    await tb.idle(SOFT_RST_READ + 2)
    assert await tb.read(promote) == 2
    assert await tb.read(cancel) == 1


@cocotb.test()
async def shadow_wait_states(dut):
    """Window transfers and ALLOC_CTRL writes wait while the shadow is held, once each, and
    every other transfer keeps its one wait state."""
    tb = await setup(dut)

    def busy(first, last):
        return {k: dict(busy=1) for k in range(first, last + 1)}

    word = WINDOW + 16 * 9 + 4
    await tb.write(word, 0x11112222)
    writes = tb.window_writes

    # a read held from its first access cycle: the wait cycle comes once the shadow is free
    for cycles in (1, 2, 7, 80):
        assert await tb.read(word, during=busy(1, cycles)) == 0x11112222
        assert tb.wait_states == cycles + 1, (cycles, tb.wait_states)
    # busy in the setup cycle alone does not hold a transfer
    assert await tb.read(word, during=busy(0, 0)) == 0x11112222
    assert tb.wait_states == 1

    # a held write lands once, with its strobes merged into the word read in its wait cycle
    await tb.write(word, 0xAAAABBBB, strb=0b0011, during=busy(0, 12))
    assert tb.wait_states == 13
    assert tb.window_writes == writes + 1
    assert await tb.read(word) == 0x1111BBBB
    await tb.write(word + 4, 0x1, during=busy(1, 3))
    assert tb.window_writes == writes + 2
    assert await tb.read(word + 4) == 0x1

    # every other transfer keeps one wait state while the shadow is held
    held = busy(0, 4)
    for addr in (0x000, 0x010, DL_SWITCH, ALLOC_CTRL, 0x100, 0x194):
        await tb.read(addr, during=held)
        assert tb.wait_states == 1, hex(addr)
    await tb.write(0x034, ST["CE_DROP"], during=held)
    assert tb.wait_states == 1
    assert await tb.read(0x034) == ST["CE_DROP"]
    await tb.write(0x034, 0)
    data, err = await tb.xfer(0x850, during=held)
    assert err == 1 and data == 0 and tb.wait_states == 1

    # an arm write is held as well and applies once: one swap, then a carry
    arms = tb.arms
    await tb.write(ALLOC_CTRL, 1, during=busy(1, 5))
    assert tb.wait_states == 6 and tb.arms == arms + 1
    assert await tb.read(ALLOC_CTRL) == 1
    swaps, carries = len(tb.swaps), len(tb.carries)
    await tb.idle(1, slot=40)
    await tb.idle(4)
    await tb.idle(1, slot=41)
    await tb.idle(4)
    assert (len(tb.swaps), len(tb.carries)) == (swaps + 1, carries + 1)

    # a window write whose wait cycle meets the swap pulse waits, and lands in the shadow only
    await tb.write(ALLOC_CTRL, 1)
    await tb.write(word, 0x33334444, during={1: dict(slot=42)})
    assert tb.wait_states >= 2
    assert await tb.read(word) == 0x33334444
    rsp = await lookup(tb, 42, 9)
    assert rsp["cur_hit"] == 1
    assert rsp["cur"]["ul_nvar"] == 0xBBBB and rsp["cur"]["dl_reg"] == 0x1111

    # a reset while a transfer is held ends it, and the first transfer after it is not held
    bus = dict(psel=1, pwrite=0, paddr=word)
    await tb.step(penable=0, **bus)
    for _ in range(3):
        assert (await tb.step(penable=1, busy=1, **bus))["pready"] == 0
    dut.rst_n.value = 0
    await tb.idle(2)
    dut.rst_n.value = 1
    assert await tb.read(word) == 0
    assert tb.wait_states == 1


@cocotb.test()
async def copy_after_swap(dut):
    """After a swap the shadow copy holds window transfers and ALLOC_CTRL writes, then they
    complete and land in the shadow only."""
    tb = await setup(dut)
    word = WINDOW + 16 * 68
    await tb.write(word, 3 | 4 << 8)
    await tb.write(ALLOC_CTRL, 1)
    await tb.idle(3)
    await tb.idle(1, slot=500)
    start = tb.cycle
    await tb.write(word, 1 | 1 << 8)
    held = tb.wait_states
    await tb.write(ALLOC_CTRL, 1)
    copy = [c for c in range(start - 1, tb.cycle) if tb.busy[c]]
    assert copy and copy == list(range(copy[0], copy[-1] + 1)) and len(copy) <= 81, copy
    assert copy[0] == start - 1, "held from the swap pulse"
    assert held >= 2, held
    assert await tb.read(word) == 1 | 1 << 8
    rsp = await lookup(tb, 500, 68)
    assert rsp["cur"]["ul_layers"] == min(3, NUM_LAYER)
    assert rsp["cur"]["dl_layers"] == min(4, NUM_LAYER)
    # a read of ALLOC_CTRL is not held, and shows the arm for the next boundary
    assert await tb.read(ALLOC_CTRL) == 1
    await tb.idle(1, dl_slot=501)
    await tb.idle(1)
    rsp = await lookup(tb, 501, 68)
    assert rsp["cur"]["ul_layers"] == 1 and rsp["cur"]["dl_layers"] == 1
