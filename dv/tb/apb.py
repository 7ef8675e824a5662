from cocotbext.apb import ApbBus, ApbMaster

from olm_model.top import RegisterMap


class Registers:
    """Register access through the cocotbext-apb master, logging every write with its cycle so
    that the model can replay it in order with the stream beats."""

    def __init__(self, dut, env):
        self.env = env
        self.map = RegisterMap()
        # the shadow copy after a swap can hold a window transfer for up to 80 cycles
        self.master = ApbMaster(ApbBus.from_prefix(dut, "s_apb"), dut.clk, timeout_max=128)
        self.master.log.setLevel("WARNING")
        self.writes = []
        self.reads = []

    def address(self, name, index=0):
        return self.map.address(name, index)

    async def write(self, name, value, index=0):
        await self.write_addr(self.address(name, index), value)

    async def write_addr(self, addr, value):
        start = self.env.cycle
        await self.master.write(addr, value & 0xFFFFFFFF)
        self.writes.append((start, self.env.cycle, addr, value & 0xFFFFFFFF))

    async def read(self, name, index=0):
        return await self.read_addr(self.address(name, index))

    async def read_addr(self, addr):
        value = await self.master.read(addr)
        value = int.from_bytes(value, "little") if isinstance(value, bytes) else int(value)
        self.reads.append((self.env.cycle, addr, value))
        return value

    async def field(self, name, field, index=0):
        value = await self.read(name, index)
        return self.map.get_field(name, field, value)

    async def write_fields(self, name, index=0, **fields):
        await self.write(name, self.map.make(name, **fields), index)


# wait states of a transfer held by the shadow copy: the copy ends at most 80 cycles after the
# edge at which the swap takes effect, which can come one cycle into the access phase
COPY_WAIT_MAX = 82


class ApbMonitor:
    """Logs every completed APB transfer with the cycle of its completion and its wait states.

    Every transfer has one wait state, except a transfer to the allocation window or a write to
    ALLOC_CTRL that the shadow copy holds.
    """

    def __init__(self, dut, window=(0x400, 0x850), alloc_ctrl=0x040):
        self.psel = dut.s_apb_psel
        self.penable = dut.s_apb_penable
        self.pready = dut.s_apb_pready
        self.pwrite = dut.s_apb_pwrite
        self.paddr = dut.s_apb_paddr
        self.pwdata = dut.s_apb_pwdata
        self.pstrb = dut.s_apb_pstrb
        self.prdata = dut.s_apb_prdata
        self.pslverr = dut.s_apb_pslverr
        self.window = window
        self.alloc_ctrl = alloc_ctrl
        self.transfers = []
        self.errors = []
        self.access_start = None

    def tick(self, cycle):
        if not int(self.psel.value) or not int(self.penable.value):
            self.access_start = None
            return
        if self.access_start is None:
            self.access_start = cycle
        if not int(self.pready.value):
            return
        write = int(self.pwrite.value)
        addr = int(self.paddr.value)
        waits = cycle - self.access_start
        self.access_start = None
        self.transfers.append({
            "cycle": cycle,
            "write": bool(write),
            "addr": addr,
            "wdata": int(self.pwdata.value),
            "strb": int(self.pstrb.value),
            "rdata": None if write else int(self.prdata.value),
            "slverr": int(self.pslverr.value),
            "waits": waits,
        })
        held = self.window[0] <= (addr & 0xFFC) < self.window[1] or (
            write and (addr & 0xFFC) == self.alloc_ctrl)
        limit = COPY_WAIT_MAX if held else 1
        if not 1 <= waits <= limit and len(self.errors) < 20:
            self.errors.append(f"APB transfer to {addr:#05x} completing at cycle {cycle} had "
                               f"{waits} wait states, at most {limit} allowed")

    @property
    def stalled(self):
        """Transfers that the shadow copy held."""
        return [t for t in self.transfers if t["waits"] > 1]

    @property
    def writes(self):
        return [t for t in self.transfers if t["write"]]
