"""Packed layouts of the olm_cfg structs seen at the olm_seq ports, first field at the MSB."""

from olm_model.structs import JOB_W, NUM_LAYER  # noqa: F401, the configuration under test

GROUP_W = 7
SLOT_W = 16
SYM_W = 4
LAYERS_W = 5
EXP_W = 8

WF_FORM, WF_COMMIT, WF_DISCARD = 0, 1, 2
WF_OK, WF_PUBLISHED, WF_TIMEOUT, WF_DROPPED = 0, 1, 2, 3
DIR_UL, DIR_DL = 0, 1


class Packed:
    def __init__(self, *fields):
        self.fields = fields
        self.width = sum(w for _, w in fields)

    def pack(self, **values):
        word = 0
        for name, width in self.fields:
            value = values.get(name, 0)
            if isinstance(value, dict):
                raise TypeError(name)
            word = (word << width) | (value & ((1 << width) - 1))
        return word

    def unpack(self, word):
        out = {}
        for name, width in reversed(self.fields):
            out[name] = word & ((1 << width) - 1)
            word >>= width
        return out


VER_W = 1 + SLOT_W + 1
UFLOAT_W = 16

JOB = Packed(("hslot", JOB_W), ("dir", 1), ("group", GROUP_W), ("slot", SLOT_W),
             ("symbol", SYM_W), ("ver", VER_W), ("prev_ver", VER_W), ("layers", LAYERS_W),
             ("reg_val", UFLOAT_W), ("det", 1))
GRAM_CMD = Packed(("rob", JOB_W), ("hslot", JOB_W), ("dir", 1), ("layers", LAYERS_W),
                  ("reg_val", UFLOAT_W))
GRAM_RSP = Packed(("rob", JOB_W), ("bexp", EXP_W))
INV_CMD = Packed(("rob", JOB_W), ("layers", LAYERS_W))
INV_RSP = Packed(("rob", JOB_W), ("pivot_flag", 1), ("pivot_mask", NUM_LAYER))
WF_CMD = Packed(("rob", JOB_W), ("op", 2), ("hslot", JOB_W), ("dir", 1), ("group", GROUP_W),
                ("layers", LAYERS_W), ("reg_val", UFLOAT_W), ("bexp", EXP_W), ("slot", SLOT_W),
                ("symbol", SYM_W), ("ver", VER_W), ("prev_ver", VER_W), ("pivot_flag", 1),
                ("pivot_mask", NUM_LAYER), ("det", 1))
WF_RSP = Packed(("rob", JOB_W), ("op", 2), ("status", 2))
EVT = Packed(("retire", 1), ("dir", 1), ("group", GROUP_W), ("latency", 16), ("pivot", 1),
             ("timeout", 1))
CTRL = Packed(("enable", 1), ("n_prb", 9), ("pivot_thr", 24), ("pivot_skip", 1),
              ("hold_timeout", 24), ("dl_inflight", 5), ("dl_power", 16), ("dl_switch", 4),
              ("llr_clip", 15))
