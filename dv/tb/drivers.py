import heapq
import itertools
from collections import deque
from dataclasses import dataclass, field


@dataclass
class Beat:
    data: int
    user: int
    last: bool = False
    at: int = 0
    info: dict = field(default_factory=dict)
    cycle: int | None = None


class StreamDriver:
    """Input stream without tready: queued beats go out in the order of their cycles, each at the
    first free tick at or after its own cycle, one per cycle, and tvalid is low otherwise."""

    def __init__(self, dut, prefix, name=None):
        self.name = name or prefix
        self.tvalid = getattr(dut, f"{prefix}_tvalid")
        self.tdata = getattr(dut, f"{prefix}_tdata")
        self.tuser = getattr(dut, f"{prefix}_tuser")
        self.tlast = getattr(dut, f"{prefix}_tlast")
        self.queue = []
        self.order = itertools.count()
        self.sent = []
        self.driving = False
        self.tvalid.value = 0
        self.tdata.value = 0
        self.tuser.value = 0
        self.tlast.value = 0

    def send(self, beat):
        heapq.heappush(self.queue, (beat.at, next(self.order), beat))

    def extend(self, beats):
        for beat in beats:
            self.send(beat)

    @property
    def idle(self):
        return not self.queue

    def tick(self, cycle):
        if self.queue and self.queue[0][0] <= cycle:
            beat = heapq.heappop(self.queue)[2]
            self.tdata.value = beat.data
            self.tuser.value = beat.user
            self.tlast.value = int(beat.last)
            if not self.driving:
                self.tvalid.value = 1
                self.driving = True
            beat.cycle = cycle
            self.sent.append(beat)
        elif self.driving:
            self.tvalid.value = 0
            self.driving = False


class ResetDriver:
    """rst_n as a list of (cycle, level) changes, applied at the tick of that cycle."""

    def __init__(self, dut):
        self.rst_n = dut.rst_n
        self.queue = deque()
        self.history = []
        self.level = 0
        self.rst_n.value = 0

    def schedule(self, cycle, level):
        self.queue.append((cycle, level))

    @property
    def idle(self):
        return not self.queue

    def tick(self, cycle):
        while self.queue and self.queue[0][0] <= cycle:
            _, level = self.queue.popleft()
            self.rst_n.value = level
            self.level = level
            self.history.append((cycle, level))
