import gzip
import pickle

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from olm_model.top import TopModel, alloc_words, replay

from .apb import ApbMonitor, Registers
from .drivers import ResetDriver, StreamDriver
from .monitor import DlAntMonitor, ReadyPattern, UlLayerMonitor
from .scoreboard import DlScoreboard, Scoreboard

CLOCK_PS = 2712


class Watchdog(AssertionError):
    pass


class TopEnv:
    """Clock, drivers, monitors and the register master around olm_top.

    Every component is stepped from one falling-edge loop: inputs change there and are sampled by
    the design at the next rising edge, and outputs are read there, mid-cycle, where they are
    stable. An input driven at tick c and an output accepted at tick c' are c' - c cycles apart.
    """

    def __init__(self, dut, pattern=None, limit=400_000, dl_pattern=None):
        self.dut = dut
        self.cycle = 0
        self.limit = limit
        self.ul = StreamDriver(dut, "s_ul_ant", "ul")
        self.ce = StreamDriver(dut, "s_ce", "ce")
        self.dl = StreamDriver(dut, "s_dl_layer", "dl")
        self.reset = ResetDriver(dut)
        self.monitor = UlLayerMonitor(dut, pattern or ReadyPattern())
        self.dl_monitor = DlAntMonitor(dut, dl_pattern or ReadyPattern())
        self.apb_monitor = ApbMonitor(dut)
        self.components = [self.reset, self.ul, self.ce, self.dl, self.monitor, self.dl_monitor,
                           self.apb_monitor]
        self.regs = None
        self.n_prb = None
        self.actions = {}
        self._task = None

    async def start(self):
        # rst_n is low before the first clock edge, so no flop leaves its random initial state
        self.dut.clk.value = 0
        await Timer(1, unit="ns")
        Clock(self.dut.clk, CLOCK_PS, unit="ps").start(start_high=False)
        self.regs = Registers(self.dut, self)
        self._task = cocotb.start_soon(self._loop())
        await RisingEdge(self.dut.clk)

    async def _loop(self):
        edge = FallingEdge(self.dut.clk)
        components = self.components
        while True:
            await edge
            self.cycle += 1
            if self.cycle > self.limit:
                raise Watchdog(f"cycle watchdog: {self.limit} cycles passed")
            for component in components:
                component.tick(self.cycle)
            if self.actions:
                for action in self.actions.pop(self.cycle, ()):
                    action()

    def schedule(self, cycle, action):
        """Runs action in the tick of the given cycle, after the components."""
        if cycle <= self.cycle:
            raise ValueError(f"cycle {cycle} is not in the future (now {self.cycle})")
        self.actions.setdefault(cycle, []).append(action)

    async def cycles(self, count):
        target = self.cycle + count
        await self.until(target)

    async def until(self, cycle):
        edge = FallingEdge(self.dut.clk)
        while self.cycle < cycle:
            await edge
        self._check_loop()

    def _check_loop(self):
        if self._task is not None and self._task.done():
            self._task.result()

    async def wait_for(self, condition, budget, what):
        """Waits until condition() holds, failing after budget cycles."""
        edge = FallingEdge(self.dut.clk)
        stop = self.cycle + budget
        while not condition():
            if self.cycle >= stop:
                raise Watchdog(f"timed out after {budget} cycles waiting for {what}")
            await edge
        self._check_loop()

    async def power_on(self, cycles=8):
        self.reset.schedule(self.cycle + 1, 0)
        self.reset.schedule(self.cycle + 1 + cycles, 1)
        await self.until(self.cycle + cycles + 2)

    async def drain(self, budget=60_000):
        await self.wait_for(lambda: self.ul.idle and self.ce.idle and self.dl.idle,
                            budget, "the input queues to empty")

    async def settle(self, quiet=120, budget=60_000):
        """Waits for the inputs to empty and then for quiet cycles without tvalid."""
        await self.drain(budget)
        drained = self.cycle
        await self.wait_for(lambda: self.cycle - max(self.monitor.last_valid,
                                                     self.dl_monitor.last_valid, drained) >= quiet,
                            budget, f"{quiet} cycles without an output beat")

    # register helpers

    async def configure(self, n_prb, enable=True, hold_timeout=0xFFFFFF, pivot=None,
                        dl_inflight=None, dl_power=None, dl_switch=None):
        self.n_prb = n_prb
        await self.regs.write("HOLD_TIMEOUT", hold_timeout)
        if dl_switch is not None:
            await self.regs.write("DL_SWITCH", dl_switch)
        if pivot is not None:
            await self.regs.write("PIVOT", pivot)
        if dl_inflight is not None:
            await self.regs.write("DL_INFLIGHT", dl_inflight)
        if dl_power is not None:
            await self.regs.write("DL_POWER", dl_power)
        await self.regs.write("CTRL", (n_prb << 16) | int(enable))

    async def write_alloc(self, entries, arm=True):
        """entries: one dict per group with the fields of alloc_words."""
        for group, entry in enumerate(entries):
            for word, value in enumerate(alloc_words(**entry)):
                await self.regs.write_addr(self.regs.map.address("ALLOC_ENTRY", (group, word)),
                                           value)
        if arm:
            await self.regs.write("ALLOC_CTRL", 1)

    async def soft_reset(self):
        ctrl = await self.regs.read("CTRL")
        await self.regs.write("CTRL", (ctrl & ~0x2) | 0x2)

    # model and scoreboard

    def events(self):
        ctrl = self.regs.map.address("CTRL")
        arm = self.regs.map.address("ALLOC_CTRL")
        events = [(cycle, 0, "rst", level) for cycle, level in self.reset.history]
        for transfer in self.apb_monitor.writes:
            early = transfer["addr"] == arm or (transfer["addr"] == ctrl and transfer["wdata"] & 2
                                                and transfer["strb"] & 1)
            events.append((transfer["cycle"], 1 if early else 5, "apb",
                           (transfer["addr"], transfer["wdata"], transfer["strb"])))
        # a CE group starting in the cycle of a slot boundary uses the tables before it
        for order, driver, kind in ((2, self.ce, "ce"), (3, self.ul, "ul"), (4, self.dl, "dl")):
            for beat in driver.sent:
                events.append((beat.cycle, order, kind, (beat.user, beat.data, beat.last)))
        return events

    def model(self):
        return replay(TopModel(self.regs.map), self.events())

    def score(self, fifo_gaps=0, latency_window=None, dl_fifo_gaps=0):
        model = self.model()
        report = Scoreboard(model, fifo_gaps).compare(self.monitor.beats, latency_window)
        self.dl_report = DlScoreboard(model, dl_fifo_gaps).compare(self.dl_monitor.beats)
        return model, report

    def protocol_errors(self):
        return self.monitor.errors + self.dl_monitor.errors + self.apb_monitor.errors

    def dump(self, path):
        """Saves the run (events and output beats) for an offline replay of the model."""
        beats = [(b.cycle, b.data, b.user_word, b.last) for b in self.monitor.beats]
        dl_beats = [(b.cycle, b.data, b.user_word, b.last) for b in self.dl_monitor.beats]
        with gzip.open(path, "wb") as handle:
            pickle.dump({"events": self.events(), "beats": beats, "dl_beats": dl_beats}, handle)
