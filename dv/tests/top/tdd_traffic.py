import random

from olm_model.structs import NUM_LAYER
from olm_model.top import alloc_words

from tb.scenario import Downlink, Uplink
from tb.traffic import CE_GROUP_CYCLES

SYMBOLS = 14
SYM_TIME_MOD = SYMBOLS * 65536
WEIGHT_LATENCY = 2000
# data that must find their weights loaded start this long after the version's last CE beat
READY_GAP = 2600
DL_SPACING = 2
SYMBOL_IDLE = 40

# register offsets
DL_SWITCH = 0x024
DL_PROMOTE_CNT = 0x194
DL_CANCEL_CNT = 0x198
ALLOC_CTRL = 0x040
ALLOC_WINDOW = 0x400


def sym_time(slot, symbol):
    return (SYMBOLS * slot + symbol) % SYM_TIME_MOD


def at_or_after(t, u):
    return (t - u) % SYM_TIME_MOD < SYM_TIME_MOD // 2


def activation(slot, symbol, switch):
    """The (slot, symbol) at which an SRS of (slot, symbol) activates."""
    t = (sym_time(slot, symbol) + switch) % SYM_TIME_MOD
    return (t // SYMBOLS) & 0xFFFF, t % SYMBOLS


def window_address(group, word):
    return ALLOC_WINDOW + 16 * group + 4 * word


def fit(layers):
    return [min(count, NUM_LAYER) for count in layers]


class Plan:
    """Allocation, channels and a timeline of beats over several slots of both directions.

    Beats go to the drivers at absolute cycles from a data cursor (both data streams share it,
    as they do in a TDD frame) and a separate CE cursor, so that CE groups never overlap. The
    last CE beat of every group is kept, so that the data that must use its weights can be
    placed READY_GAP cycles after it.
    """

    def __init__(self, env, n_prb, seed):
        self.env = env
        self.n_prb = n_prb
        self.seed = seed
        self.up = Uplink(env, n_prb, seed=seed)
        self.down = Downlink(env, n_prb, seed=seed + 1)
        self.groups = self.up.groups
        self.subcarriers = self.down.subcarriers
        self.entries = {}
        self.shadow = [[0, 0, 0] for _ in range(self.groups)]
        self.t = 0
        self.ce_free = 0
        self.ce_last = {}
        self.ce_end = 0
        self.slot_first = {}
        self.arm = {}

    # allocation

    def plan(self, slot, ul_layers, dl_layers, dmrs=(), srs=(), arm=True, kinds=None):
        """dmrs and srs: symbols for every group, or one list per group."""
        def per_group(value):
            if not value or isinstance(value[0], int):
                return [list(value)] * self.groups
            return [list(v) for v in value]

        ul_layers = fit(ul_layers if isinstance(ul_layers, list) else [ul_layers] * self.groups)
        dl_layers = fit(dl_layers if isinstance(dl_layers, list) else [dl_layers] * self.groups)
        entries = self.up.plan(slot, layers=ul_layers, dmrs=per_group(dmrs))
        self.down.plan(slot, dl_layers, per_group(srs), entries=entries, kinds=kinds)
        self.entries[slot] = entries
        self.arm[slot] = arm
        return entries

    def words(self, slot):
        return [alloc_words(**entry) for entry in self.entries[slot]]

    async def program(self, slot):
        """Writes the words of the slot that differ from the shadow, then arms it."""
        regs = self.env.regs
        for group, words in enumerate(self.words(slot)):
            for word, value in enumerate(words):
                if self.shadow[group][word] != value:
                    await regs.write_addr(window_address(group, word), value)
                    self.shadow[group][word] = value
        if self.arm[slot]:
            await regs.write_addr(ALLOC_CTRL, 1)

    # timeline

    def start(self, at):
        self.t = at
        self.ce_free = at

    def _first(self, slot, beats):
        if beats:
            self.slot_first[slot] = min(self.slot_first.get(slot, beats[0].at), beats[0].at)

    def dl(self, slot, symbol, idle=SYMBOL_IDLE, spacing=DL_SPACING, at=None, **options):
        """A downlink symbol at the data cursor, or at a given cycle beside it."""
        beats = self.down.data(slot, symbol, self.t if at is None else at, spacing=spacing,
                               **options)
        self._first(slot, beats)
        if at is None:
            self.t = beats[-1].at + idle
        return beats

    def ul(self, slot, symbol, idle=SYMBOL_IDLE, spacing=1, at=None, **options):
        beats = self.up.data(slot, symbol, self.t if at is None else at, spacing=spacing,
                             **options)
        self._first(slot, beats)
        if at is None:
            self.t = beats[-1].at + idle
        return beats

    def ce(self, direction, slot, symbol, groups=None, period=CE_GROUP_CYCLES, at=None,
           layers=None):
        """CE groups of one symbol, one per period, from the later of at (or the data cursor)
        and the end of the CE already queued. Groups with no layers in the slot's table are
        left out unless layers gives the group's length."""
        start = max(self.ce_free, self.t if at is None else at)
        source = self.down if direction else self.up
        order = list(range(self.groups)) if groups is None else list(groups)
        beats = []
        index = 0
        field = "dl_layers" if direction else "ul_layers"
        for group in order:
            if layers is None and not self.entries[slot][group][field]:
                continue
            part = source.ce(slot, symbol, start + index * period, groups=[group], layers=layers)
            if not part:
                continue
            index += 1
            beats += part
            self.ce_last[(direction, slot, symbol, group)] = part[-1].at
        if beats:
            self.ce_free = beats[-1].at + 2
            self.ce_end = max(self.ce_end, beats[-1].at)
        return beats

    def ready(self, gap=READY_GAP):
        """Moves the data cursor to where every CE queued so far has its weights loaded."""
        self.t = max(self.t, self.ce_end + gap)

    def wait(self, cycles):
        self.t += cycles

    async def run(self, margin=4):
        """Programs every slot's table after the boundary of the slot before it. The first
        slot's table is programmed before start()."""
        order = sorted(self.slot_first, key=self.slot_first.get)
        for previous, slot in zip(order, order[1:]):
            if slot not in self.entries:
                continue
            await self.env.until(self.slot_first[previous] + margin)
            await self.program(slot)
            if self.env.cycle >= self.slot_first[slot] - 1:
                raise AssertionError(f"test setup: slot {slot} programmed at cycle "
                                     f"{self.env.cycle}, its first beat is at "
                                     f"{self.slot_first[slot]}")


def layer_plan(groups, seed, low=1):
    rng = random.Random(seed)
    return fit([rng.randint(low, 16) for _ in range(groups)])
