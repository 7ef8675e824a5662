"""Packed layouts of the weight store's ports, most significant field first."""

from olm_model import structs
from olm_model.pkgparse import configuration

SLOT_W = 16
SYM_W = 4
GROUP_W = 7
ROW_IDX_W = structs.WS_ROW_IDX_W
ROW_W = structs.WS_ROW_W
# rows per slot: the downlink bank has the weight rows and the sideband row, and the uplink bank one
# row more where the K-best record does not fit the sideband row's free bits
ROWS = structs.NUM_LAYER + 1
_BLOCKS = min(configuration(structs.CFG_NAME)["kbest_layers"], structs.NUM_LAYER)
_RECORD_W = _BLOCKS * 72 + max(_BLOCKS * (_BLOCKS - 1) // 2, 1) * 48
UL_ROWS = ROWS + int(structs.NUM_LAYER * 64 + 64 + _RECORD_W > structs.WS_ROW_W)

VER = [("valid", 1), ("slot", SLOT_W), ("idx", 1)]
HDR = [("dir", 1), ("group", GROUP_W), ("ver", VER), ("prev_ver", VER), ("slot", SLOT_W),
       ("symbol", SYM_W)]
ROW = [("row", ROW_IDX_W), ("last", 1), ("data", ROW_W)]
PF_REQ = [("group", GROUP_W)]
PF_ROW = [("group", GROUP_W), ("ver", VER), ("row", ROW_IDX_W), ("last", 1), ("data", ROW_W)]
PUB = [("group", GROUP_W), ("ver", VER)]
TAG = [("req_ver", VER), ("layers", 5), ("pair_ok", 1), ("sym_last", 1), ("grp_first", 1),
       ("group", GROUP_W), ("half", 1), ("subc", 12), ("symbol", SYM_W), ("slot", SLOT_W)]


def width(layout):
    return sum(width(w) if isinstance(w, list) else w for _, w in layout)


def pack(layout, value):
    word = 0
    for name, w in layout:
        if isinstance(w, list):
            field = pack(w, value.get(name, {}))
            bits = width(w)
        else:
            field = int(value.get(name, 0))
            bits = w
            assert 0 <= field < (1 << bits), (name, field)
        word = (word << bits) | field
    return word


def unpack(layout, word):
    value = {}
    for name, w in reversed(layout):
        if isinstance(w, list):
            bits = width(w)
            value[name] = unpack(w, word & ((1 << bits) - 1))
        else:
            bits = w
            value[name] = word & ((1 << bits) - 1)
        word >>= bits
    return value


def ver(slot, idx=0):
    return {"valid": 1, "slot": slot, "idx": idx}


NO_VER = {"valid": 0, "slot": 0, "idx": 0}


def ver_key(v):
    """Version as a comparable value, None when invalid."""
    return (v["slot"], v["idx"]) if v["valid"] else None
