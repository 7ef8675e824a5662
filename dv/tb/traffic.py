import zlib

import numpy as np

from olm_model import channels, kbest, structs

from .drivers import Beat
from .streams import antenna_words, ce_words

SC_PER_PRB = structs.SC_PER_PRB
PRB_PER_GROUP = structs.PRB_PER_GROUP
SC_PER_GROUP = structs.SC_PER_GROUP
CE_GROUP_CYCLES = 190


def group_count(n_prb):
    return -(-n_prb // PRB_PER_GROUP)


def ul_user(slot, symbol, subc, half):
    return structs.ul_ant_user_t.pack(slot=slot, symbol=symbol, subc=subc, half=half)


def dl_user(slot, symbol, subc):
    return structs.dl_layer_user_t.pack(slot=slot, symbol=symbol, subc=subc)


def ce_user(slot, symbol, group, direction=0):
    return structs.ce_user_t.pack(dir=direction, slot=slot, symbol=symbol, group=group)


class Traffic:
    """Builds timed beats for s_ul_ant and s_ce from channel-estimate groups."""

    def __init__(self, n_prb, seed=1, kind="rayleigh"):
        self.n_prb = n_prb
        self.groups = group_count(n_prb)
        self.subcarriers = SC_PER_PRB * n_prb
        self.seed = seed
        self.kind = kind
        self.noise_seed = 0

    def channel(self, layers, key, kind=None, **options):
        """A channel-estimate group, the same for the same key."""
        seed = (self.seed * 1_000_003 + zlib.crc32(repr(key).encode())) & 0x7FFFFFFF
        return channels.make_group(kind or self.kind, max(1, layers), seed, **options)

    def ce_group(self, slot, symbol, group, chan, at, direction=0, layers=None, spacing=1):
        """The 2L beats of one group, layer-major; layers below chan.layers send a truncated group."""
        words = ce_words(chan.h_re, chan.h_im)
        if layers is not None:
            words = words[:2 * layers]
        user = ce_user(slot, symbol, group, direction)
        beats = []
        for index, word in enumerate(words):
            beats.append(Beat(word, user, index == len(words) - 1, at + index * spacing,
                              {"slot": slot, "symbol": symbol, "group": group, "dir": direction}))
        return beats

    def ce_symbol(self, slot, symbol, chans, at, groups=None, period=CE_GROUP_CYCLES):
        """CE groups of one DMRS symbol, one group per period cycles; chans maps group to channel."""
        beats = []
        for index, group in enumerate(groups if groups is not None else range(self.groups)):
            if chans.get(group) is None:
                continue
            beats += self.ce_group(slot, symbol, group, chans[group], at + index * period)
        return beats

    def samples(self, chan, count, scale=1.0, mods=None):
        self.noise_seed += 1
        if mods is not None:
            _, y_re, y_im = modulated(chan, count, mods, seed=(self.seed, self.noise_seed))
        else:
            _, y_re, y_im, _ = channels.received(chan, count, seed=self.noise_seed)
        if scale != 1.0:
            y_re = np.clip(np.floor(y_re * scale + 0.5), -32768, 32767).astype(np.int64)
            y_im = np.clip(np.floor(y_im * scale + 0.5), -32768, 32767).astype(np.int64)
        return y_re, y_im

    def ul_symbol(self, slot, symbol, chans, at, subcarriers=None, spacing=1, group_gap=0,
                  last_on_end=True, scale=1.0, mods=None):
        """Two beats per subcarrier in order; chans maps group to the channel that shapes its data.

        spacing is the number of cycles from one beat to the next, group_gap adds idle cycles
        after each group. subcarriers can be cut short or reordered to make framing errors.
        mods maps a group to the modulation orders of its layers, for QAM data of those orders.
        """
        if subcarriers is None:
            subcarriers = list(range(self.subcarriers))
        cached = {}
        beats = []
        cycle = at
        previous_group = None
        for position, subc in enumerate(subcarriers):
            group = subc // SC_PER_GROUP
            if previous_group is not None and group != previous_group:
                cycle += group_gap
            previous_group = group
            if group not in cached:
                chan = chans.get(group) if chans.get(group) is not None else self._filler()
                orders = mods.get(group) if mods else None
                cached[group] = self.samples(chan, SC_PER_GROUP, scale, orders)
            y_re, y_im = cached[group]
            row = subc % SC_PER_GROUP
            words = antenna_words(y_re[row], y_im[row])
            for half, word in enumerate(words):
                last = last_on_end and position == len(subcarriers) - 1 and half == 1
                beats.append(Beat(word, ul_user(slot, symbol, subc, half), last, cycle,
                                  {"slot": slot, "symbol": symbol, "subc": subc, "half": half}))
                cycle += spacing
        return beats

    def _filler(self):
        if not hasattr(self, "_filler_chan"):
            self._filler_chan = self.channel(min(4, structs.NUM_LAYER), ("filler",))
        return self._filler_chan



def modulated(chan, count, mods, seed=0):
    """y = H x + n for count subcarriers with the unit-power QAM of each layer's order.

    Returns the symbols x (count x layers) and the quantized samples.
    """
    rng = np.random.default_rng([chan.seed, *np.atleast_1d(seed)])
    x = np.zeros((count, chan.layers), dtype=np.complex128)
    for layer in range(chan.layers):
        const = kbest.CONSTELLATIONS[mods[layer] if layer < len(mods) else 0]
        bits = rng.integers(0, 2, (count, const.bits))
        re, im = const.map(bits)
        x[:, layer] = (re + 1j * im) / const.norm
    noise = (rng.standard_normal((count, structs.NUM_ANT))
             + 1j * rng.standard_normal((count, structs.NUM_ANT))) * np.sqrt(chan.noise_var / 2.0)
    y = x @ chan.h.T + noise
    return x, _quantize(y.real), _quantize(y.imag)


def _quantize(values):
    return np.clip(np.floor(values + 0.5), -32768, 32767).astype(np.int64)
