import numpy as np

from .drivers import Beat
from .streams import NUM_LAYER, pack_samples
from .traffic import CE_GROUP_CYCLES, Traffic, dl_user


def mask_of(symbols):
    mask = 0
    for symbol in symbols:
        mask |= 1 << symbol
    return mask


class Uplink:
    """Allocation, channel estimates and antenna data of a run, kept consistent per slot.

    Each slot has a layer count per group and DMRS symbols per group; every (slot, DMRS symbol,
    group) has its own channel, and the data of a symbol are shaped by the channel of the latest
    DMRS before it.
    """

    def __init__(self, env, n_prb, seed=1, kind="rayleigh"):
        self.env = env
        self.traffic = Traffic(n_prb, seed, kind)
        self.n_prb = n_prb
        self.groups = self.traffic.groups
        self.slots = {}
        self.kind_of = {}

    def plan(self, slot, layers, dmrs, kinds=None, nvar=None, det=None, mods=None, chans=None):
        """layers and dmrs: one entry per group (an int or list, a list of symbols).

        det and mods (one entry per group, or one for all) add window word 3, and the data of a
        group with mods are QAM of those orders. chans gives channels by (symbol, group) in place
        of the generated ones.
        """
        if isinstance(layers, int):
            layers = [layers] * self.groups
        if dmrs and isinstance(dmrs[0], int):
            dmrs = [list(dmrs)] * self.groups
        if isinstance(det, int):
            det = [det] * self.groups
        if mods is not None and isinstance(mods[0], int):
            mods = [list(mods)] * self.groups
        given = chans or {}
        chans = {}
        entries = []
        for group in range(self.groups):
            kind = kinds[group] if kinds else None
            for symbol in sorted(dmrs[group])[:2]:
                chans[(symbol, group)] = given.get((symbol, group)) or self.traffic.channel(
                    layers[group], (slot, symbol, group, kind), kind=kind)
            first = chans.get((sorted(dmrs[group])[0], group)) if dmrs[group] else None
            entry = {
                "ul_layers": layers[group],
                "ul_nvar": nvar if nvar is not None else (first.nvar if first else 0),
                "dmrs_mask": mask_of(dmrs[group]),
            }
            if det is not None or mods is not None:
                entry["det"] = det[group] if det is not None else 0
                entry["mods"] = mods[group] if mods is not None else [0] * 4
            entries.append(entry)
        self.slots[slot] = {"layers": layers, "dmrs": dmrs, "chans": chans, "entries": entries,
                            "mods": mods}
        return entries

    async def program(self, slot, arm=True):
        await self.env.write_alloc(self.slots[slot]["entries"], arm)

    def channel_for(self, slot, symbol, group):
        plan = self.slots.get(slot)
        if plan is None:
            return None
        best = None
        for (dmrs_symbol, chan_group), chan in plan["chans"].items():
            if chan_group == group and dmrs_symbol <= symbol:
                if best is None or dmrs_symbol > best[0]:
                    best = (dmrs_symbol, chan)
        if best is None:
            for (dmrs_symbol, chan_group), chan in plan["chans"].items():
                if chan_group == group:
                    return chan
            return None
        return best[1]

    def ce(self, slot, symbol, at, groups=None, period=CE_GROUP_CYCLES, send=True, direction=0,
           layers=None, spacing=1):
        plan = self.slots[slot]
        beats = []
        order = list(groups) if groups is not None else list(range(self.groups))
        for index, group in enumerate(order):
            chan = plan["chans"].get((symbol, group))
            if chan is None:
                chan = self.channel_for(slot, symbol, group)
            if chan is None:
                continue
            beats += self.traffic.ce_group(slot, symbol, group, chan, at + index * period,
                                           direction=direction, layers=layers, spacing=spacing)
        if send:
            self.env.ce.extend(beats)
        return beats

    def data(self, slot, symbol, at, send=True, **options):
        chans = {group: self.channel_for(slot, symbol, group) for group in range(self.groups)}
        mods = self.slots.get(slot, {}).get("mods")
        if mods is not None and "mods" not in options:
            options["mods"] = dict(enumerate(mods))
        beats = self.traffic.ul_symbol(slot, symbol, chans, at, **options)
        if send:
            self.env.ul.extend(beats)
        return beats


class Downlink:
    """Downlink allocation, SRS channel estimates and layer beats of a run.

    Every (slot, SRS symbol, group) has its own channel. The allocation entries can be shared
    with an Uplink plan of the same slot, so one table carries both directions.
    """

    def __init__(self, env, n_prb, seed=1, kind="rayleigh", amplitude=1024):
        self.env = env
        self.traffic = Traffic(n_prb, seed, kind)
        self.n_prb = n_prb
        self.groups = self.traffic.groups
        self.subcarriers = self.traffic.subcarriers
        self.seed = seed
        self.amplitude = amplitude
        self.slots = {}

    def plan(self, slot, layers, srs, entries=None, kinds=None):
        if isinstance(layers, int):
            layers = [layers] * self.groups
        if srs and isinstance(srs[0], int):
            srs = [list(srs)] * self.groups
        if entries is None:
            entries = [{} for _ in range(self.groups)]
        chans = {}
        for group in range(self.groups):
            kind = kinds[group] if kinds else None
            for symbol in srs[group]:
                chans[(symbol, group)] = self.traffic.channel(
                    layers[group], ("dl", slot, symbol, group, kind), kind=kind)
            first = chans.get((srs[group][0], group)) if srs[group] else None
            entries[group].update(dl_layers=layers[group], srs_mask=mask_of(srs[group]),
                                  dl_reg=first.nvar if first else 0)
        self.slots[slot] = {"layers": layers, "srs": srs, "chans": chans, "entries": entries}
        return entries

    async def program(self, slot, arm=True):
        await self.env.write_alloc(self.slots[slot]["entries"], arm)

    def ce(self, slot, symbol, at, groups=None, period=CE_GROUP_CYCLES, send=True, layers=None,
           spacing=1):
        plan = self.slots[slot]
        beats = []
        order = list(groups) if groups is not None else list(range(self.groups))
        for index, group in enumerate(order):
            chan = plan["chans"].get((symbol, group))
            if chan is None:
                continue
            beats += self.traffic.ce_group(slot, symbol, group, chan, at + index * period,
                                           direction=1, layers=layers, spacing=spacing)
        if send:
            self.env.ce.extend(beats)
        return beats

    def data(self, slot, symbol, at, spacing=2, subcarriers=None, early=(), last_on_end=True,
             send=True, amplitude=None):
        """One beat per subcarrier, spacing cycles apart; a position in early follows the beat
        before it by one cycle, which the block must drop as an overflow."""
        if subcarriers is None:
            subcarriers = list(range(self.subcarriers))
        rng = np.random.default_rng([self.seed, slot, symbol])
        level = amplitude or self.amplitude
        beats = []
        cycle = at
        early = set(early)
        for position, subc in enumerate(subcarriers):
            if position:
                cycle += 1 if position in early else spacing
            s_re = rng.choice([-level, level], NUM_LAYER)
            s_im = rng.choice([-level, level], NUM_LAYER)
            last = last_on_end and position == len(subcarriers) - 1
            beats.append(Beat(pack_samples(s_re, s_im), dl_user(slot, symbol, subc), last, cycle,
                              {"slot": slot, "symbol": symbol, "subc": subc}))
        if send:
            self.env.dl.extend(beats)
        return beats
