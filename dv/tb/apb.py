from cocotbext.apb import ApbBus, ApbMaster

from olm_model.top import RegisterMap


class Registers:
    """Register access through the cocotbext-apb master, logging every write with its cycle so
    that the model can replay it in order with the stream beats."""

    def __init__(self, dut, env):
        self.env = env
        self.map = RegisterMap()
        self.master = ApbMaster(ApbBus.from_prefix(dut, "s_apb"), dut.clk, timeout_max=64)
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


class ApbMonitor:
    """Logs every completed APB transfer with the cycle of its completion."""

    def __init__(self, dut):
        self.psel = dut.s_apb_psel
        self.penable = dut.s_apb_penable
        self.pready = dut.s_apb_pready
        self.pwrite = dut.s_apb_pwrite
        self.paddr = dut.s_apb_paddr
        self.pwdata = dut.s_apb_pwdata
        self.pstrb = dut.s_apb_pstrb
        self.prdata = dut.s_apb_prdata
        self.pslverr = dut.s_apb_pslverr
        self.transfers = []

    def tick(self, cycle):
        if not int(self.psel.value) or not int(self.penable.value) or not int(self.pready.value):
            return
        write = int(self.pwrite.value)
        self.transfers.append({
            "cycle": cycle,
            "write": bool(write),
            "addr": int(self.paddr.value),
            "wdata": int(self.pwdata.value),
            "strb": int(self.pstrb.value),
            "rdata": None if write else int(self.prdata.value),
            "slverr": int(self.pslverr.value),
        })

    @property
    def writes(self):
        return [t for t in self.transfers if t["write"]]
