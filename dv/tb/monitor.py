import random

from olm_model.structs import NUM_LAYER


class ReadyPattern:
    """tready as a function of the cycle, with stretches forced low on top."""

    def __init__(self, kind="always", seed=1, high=0.7, on=40, off=25):
        self.kind = kind
        self.rng = random.Random(seed)
        self.high = high
        self.on = on
        self.off = off
        self.stalls = []

    def stall(self, start, stop):
        self.stalls.append((start, stop))

    def __call__(self, cycle):
        for start, stop in self.stalls:
            if start <= cycle < stop:
                return 0
        if self.kind == "always":
            return 1
        if self.kind == "random":
            return int(self.rng.random() < self.high)
        if self.kind == "bursts":
            return int(cycle % (self.on + self.off) < self.on)
        if self.kind == "never":
            return 0
        raise ValueError(f"unknown ready pattern {self.kind}")


def decode_ul_user(word):
    """ul_layer_user_t fields by their bit positions (slot at bit 0, side[0] at bit 58)."""
    side = []
    for layer in range(NUM_LAYER):
        base = 58 + 32 * layer
        side.append({"gain": (word >> (base + 16)) & 0xFFFF, "nvar": (word >> base) & 0xFFFF})
    return {
        "slot": word & 0xFFFF,
        "symbol": (word >> 16) & 0xF,
        "subc": (word >> 20) & 0xFFF,
        "flags": (word >> 32) & 0xFF,
        "ver": {"idx": (word >> 40) & 1, "slot": (word >> 41) & 0xFFFF, "valid": (word >> 57) & 1},
        "side": side,
    }


class LayerBeat:
    def __init__(self, cycle, data, user_word, last):
        self.cycle = cycle
        self.data = data
        self.user_word = user_word
        self.last = last
        self._user = None
        self.key = (user_word & 0xFFFF, (user_word >> 16) & 0xF, (user_word >> 20) & 0xFFF)

    @property
    def user(self):
        if self._user is None:
            self._user = decode_ul_user(self.user_word)
        return self._user


def decode_dl_user(word):
    """dl_ant_user_t fields by their bit positions (slot at bit 0, ver.symbol at bit 41 and
    ver.slot at bit 45); ver is the 20-bit pair, SRS slot above SRS symbol."""
    return {
        "slot": word & 0xFFFF,
        "symbol": (word >> 16) & 0xF,
        "subc": (word >> 20) & 0xFFF,
        "half": (word >> 32) & 1,
        "flags": (word >> 33) & 0xFF,
        "ver": (word >> 41) & 0xFFFFF,
        "ver_symbol": (word >> 41) & 0xF,
        "ver_slot": (word >> 45) & 0xFFFF,
    }


class AntennaBeat(LayerBeat):
    def __init__(self, cycle, data, user_word, last):
        super().__init__(cycle, data, user_word, last)
        self.key = (user_word & 0xFFFF, (user_word >> 16) & 0xF, (user_word >> 20) & 0xFFF,
                    (user_word >> 32) & 1)

    @property
    def user(self):
        if self._user is None:
            self._user = decode_dl_user(self.user_word)
        return self._user


class OutputMonitor:
    """Output stream sink: drives tready from the pattern, collects every accepted beat and checks
    that an offered beat is held unchanged until it is accepted."""

    beat_class = LayerBeat

    def __init__(self, dut, prefix, pattern=None):
        self.name = prefix
        self.tvalid = getattr(dut, f"{prefix}_tvalid")
        self.tready = getattr(dut, f"{prefix}_tready")
        self.tdata = getattr(dut, f"{prefix}_tdata")
        self.tuser = getattr(dut, f"{prefix}_tuser")
        self.tlast = getattr(dut, f"{prefix}_tlast")
        self.rst_n = dut.rst_n
        self.pattern = pattern or ReadyPattern()
        self.beats = []
        self.errors = []
        self.offered = None
        self.ready = 0
        self.tready.value = 0
        self.stall_cycles = 0
        self.last_valid = 0

    def _sample(self):
        return (int(self.tdata.value), int(self.tuser.value), int(self.tlast.value))

    def _error(self, text):
        if len(self.errors) < 20:
            self.errors.append(f"{self.name}: {text}")

    def tick(self, cycle):
        ready = self.pattern(cycle)
        if ready != self.ready:
            self.tready.value = ready
            self.ready = ready
        valid = int(self.tvalid.value)

        # an offered beat stays until accepted, except across rst_n
        in_reset = not int(self.rst_n.value)
        if in_reset:
            self.offered = None
            if valid:
                self._error(f"cycle {cycle}: tvalid high while rst_n is low")
        elif self.offered is not None:
            if not valid:
                self._error(f"cycle {cycle}: tvalid dropped before the beat was accepted")
                self.offered = None
            elif self._sample() != self.offered:
                self._error(f"cycle {cycle}: offered beat changed before acceptance")

        if not valid:
            self.offered = None
            return
        self.last_valid = cycle
        if not ready:
            self.stall_cycles += 1
            if self.offered is None:
                self.offered = self._sample()
            return
        data, user, last = self._sample()
        self.offered = None
        self.beats.append(self.beat_class(cycle, data, user, bool(last)))


class UlLayerMonitor(OutputMonitor):
    def __init__(self, dut, pattern=None):
        super().__init__(dut, "m_ul_layer", pattern)


class DlAntMonitor(OutputMonitor):
    beat_class = AntennaBeat

    def __init__(self, dut, pattern=None):
        super().__init__(dut, "m_dl_ant", pattern)
