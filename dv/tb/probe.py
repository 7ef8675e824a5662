class SignalLog:
    """Values of chosen signals at every tick between start and stop, as {cycle: {name: value}}."""

    def __init__(self, dut, names, start=0, stop=None):
        self.handles = {name: getattr(dut, name) for name in names}
        self.start = start
        self.stop = stop
        self.values = {}

    def tick(self, cycle):
        if cycle < self.start or (self.stop is not None and cycle > self.stop):
            return
        self.values[cycle] = {name: int(handle.value) for name, handle in self.handles.items()}


class ApbTiming:
    """Wait states of every APB transfer: cycles with psel and penable high and pready low."""

    def __init__(self, dut):
        self.psel = dut.s_apb_psel
        self.penable = dut.s_apb_penable
        self.pready = dut.s_apb_pready
        self.paddr = dut.s_apb_paddr
        self.waits = 0
        self.transfers = []

    def tick(self, cycle):
        if not int(self.psel.value) or not int(self.penable.value):
            return
        if int(self.pready.value):
            self.transfers.append((cycle, int(self.paddr.value), self.waits))
            self.waits = 0
        else:
            self.waits += 1

