"""Bit layouts of the L2 TLB's ports and a reference model of its rules."""

import hashlib

# Field lists, most significant field first, as the package declares them
CTX_FIELDS = [("enclave", 6), ("virt", 1), ("priv", 1), ("s1_mode", 2), ("asid", 16),
              ("s1_root", 44), ("g_mode", 2), ("vmid", 14), ("g_root", 44), ("sum", 1),
              ("mxr_s1", 1), ("mxr_g", 1), ("pbmte_s1", 1), ("pbmte_g", 1)]
ENTRY_FIELDS = [("vpn", 38), ("size", 3), ("s1_size", 3), ("enclave", 6), ("virt", 1),
                ("s1_bare", 1), ("g_bare", 1), ("asid", 16), ("is_global", 1), ("vmid", 14),
                ("ppn", 28), ("s1_read", 1), ("s1_write", 1), ("s1_execute", 1), ("s1_user", 1),
                ("s1_dirty", 1), ("g_read", 1), ("g_write", 1), ("g_execute", 1), ("g_dirty", 1),
                ("pbmt", 2), ("owner", 6), ("owned", 1), ("own_state", 2), ("rights", 3),
                ("key", 6)]
RESULT_FIELDS = [("status", 2), ("implicit", 1), ("own_denied", 1), ("g_stage", 1), ("level", 2),
                 ("gpa", 50), ("table_ppn", 28), ("s1_leaf", 1), ("g_leaf", 1),
                 ("entry", ENTRY_FIELDS)]
REQ_FIELDS = [("dtlb", 1), ("slot", 4), ("vpn", 38), ("ctx", CTX_FIELDS), ("force_walk", 1)]
LOOKUP_FIELDS = [("dtlb", 1), ("slot", 4), ("status", 2), ("entry", ENTRY_FIELDS)]
WALK_RESP_FIELDS = [("itlb_slots", 4), ("dtlb_slots", 8), ("result", RESULT_FIELDS)]
WALK_REQ_FIELDS = [("index", 3), ("vpn", 38), ("ctx", CTX_FIELDS)]
PTW_RESP_FIELDS = [("index", 3), ("result", RESULT_FIELDS)]
INVAL_FIELDS = [("virt", 1), ("g_stage", 1), ("addr_valid", 1), ("vpn", 38), ("asid_valid", 1),
                ("asid", 16), ("vmid_valid", 1), ("vmid", 14)]

SIZE_4K, SIZE_64K, SIZE_2M, SIZE_1G, SIZE_512G = range(5)
S1_BARE, S1_SV39, S1_SV48 = range(3)
G_BARE, G_SV39X4, G_SV48X4 = range(3)
L2_HIT, L2_QUEUED, L2_QUEUE_FULL = range(3)
WALK_LEAF, WALK_PAGE_FAULT, WALK_GUEST_FAULT, WALK_ACCESS_FAULT = range(4)
MISS_QUEUE_DEPTH = 8
SIZE_MASK = {SIZE_4K: 0, SIZE_64K: 0xF, SIZE_2M: 0x1FF, SIZE_1G: 0x3FFFF, SIZE_512G: 0x7FFFFFF}


def width(fields):
    return sum(w if isinstance(w, int) else width(w) for _, w in fields)


def pack(fields, values):
    word = 0
    for name, w in fields:
        if isinstance(w, int):
            value = values.get(name, 0)
            assert 0 <= value < (1 << w), f"{name}={value} does not fit {w} bits"
            word = (word << w) | value
        else:
            word = (word << width(w)) | pack(w, values.get(name, {}))
    return word


def unpack(fields, word):
    values = {}
    shift = width(fields)
    for name, w in fields:
        sub = w if isinstance(w, int) else width(w)
        shift -= sub
        part = (word >> shift) & ((1 << sub) - 1)
        values[name] = part if isinstance(w, int) else unpack(w, part)
    return values


def freeze(values):
    return tuple(sorted((k, freeze(v) if isinstance(v, dict) else v) for k, v in values.items()))


# Matching rules, as the team contract states them for entries, invalidations and bumps
def entry_match(entry, vpn, ctx):
    mask = SIZE_MASK[entry["size"]]
    return ((entry["vpn"] & ~mask) == (vpn & ~mask)
            and entry["enclave"] == ctx["enclave"]
            and entry["virt"] == ctx["virt"]
            and entry["s1_bare"] == (ctx["s1_mode"] == S1_BARE)
            and entry["g_bare"] == (ctx["g_mode"] == G_BARE)
            and (not ctx["virt"] or entry["vmid"] == ctx["vmid"])
            and (entry["is_global"] or entry["asid"] == ctx["asid"]))


def inval_match(entry, inval):
    mask = SIZE_MASK[entry["s1_size"]]
    addr_hit = not inval["addr_valid"] or (entry["vpn"] & ~mask) == (inval["vpn"] & ~mask)
    asid_hit = not inval["asid_valid"] or (not entry["is_global"] and entry["asid"] == inval["asid"])
    vmid_hit = not inval["vmid_valid"] or entry["vmid"] == inval["vmid"]
    if inval["g_stage"]:
        return bool(entry["virt"]) and vmid_hit
    return (entry["virt"] == inval["virt"] and (not inval["virt"] or vmid_hit)
            and addr_hit and asid_hit)


def bump_match(entry, enclave):
    return entry["owner"] == enclave or entry["enclave"] == enclave


def _hash(*parts):
    digest = hashlib.sha256(repr(parts).encode()).digest()
    return int.from_bytes(digest[:8], "little")


class PageTables:
    """Generated mappings: each context maps every page, with sizes and faults drawn from a hash."""

    def __init__(self, seed, large_share=0.25, fault_share=0.05):
        self.seed = seed
        self.large_share = large_share
        self.fault_share = fault_share
        self.forced = {}

    def force_size(self, ctx, vpn, size, s1_size):
        self.forced[(freeze(ctx), vpn >> 9)] = (size, s1_size)

    def layout(self, ctx, vpn):
        key = (freeze(ctx), vpn >> 9)
        if key in self.forced:
            return self.forced[key]
        draw = _hash(self.seed, "size", key) % 1000
        if draw < 1000 * self.large_share * 0.4:
            return SIZE_64K, SIZE_64K
        if draw < 1000 * self.large_share * 0.7:
            return SIZE_2M, SIZE_2M
        if draw < 1000 * self.large_share * 0.85:
            return SIZE_4K, SIZE_2M
        if draw < 1000 * self.large_share:
            return SIZE_1G, SIZE_1G
        return SIZE_4K, SIZE_4K

    def walk(self, vpn, ctx):
        size, s1_size = self.layout(ctx, vpn)
        mask = SIZE_MASK[size]
        page = vpn & ~mask
        h = _hash(self.seed, "page", freeze(ctx), page)
        fault = (h % 1000) < 1000 * self.fault_share and ctx["enclave"] != 0
        entry = {
            "vpn": vpn, "size": size, "s1_size": s1_size, "enclave": ctx["enclave"],
            "virt": ctx["virt"], "s1_bare": int(ctx["s1_mode"] == S1_BARE),
            "g_bare": int(ctx["g_mode"] == G_BARE), "asid": ctx["asid"],
            "is_global": int((h >> 12) % 8 == 0), "vmid": ctx["vmid"],
            "ppn": ((h >> 16) & ((1 << 28) - 1)) & ~mask, "s1_read": 1, "s1_write": (h >> 44) & 1,
            "s1_execute": (h >> 45) & 1, "s1_user": (h >> 46) & 1, "s1_dirty": 1, "g_read": 1,
            "g_write": 1, "g_execute": 1, "g_dirty": 1, "pbmt": 0,
            "owner": [0, ctx["enclave"], 3][(h >> 48) % 3], "owned": 1, "own_state": 0,
            "rights": 7, "key": (h >> 52) & 0x3F,
        }
        if fault:
            return {"status": WALK_PAGE_FAULT, "level": 2, "gpa": 0, "table_ppn": 0,
                    "implicit": 0, "own_denied": 0, "g_stage": 0, "s1_leaf": 0, "g_leaf": 0,
                    "entry": entry}
        return {"status": WALK_LEAF, "level": 0, "gpa": vpn << 12 & ((1 << 50) - 1),
                "table_ppn": 0, "implicit": 0, "own_denied": 0, "g_stage": 0, "s1_leaf": 1,
                "g_leaf": 1, "entry": entry}


class MissQueueModel:
    """Walks the L2 must have queued: merges, slots, and which entries are in flight."""

    def __init__(self):
        self.entries = []      # dicts: key, vpn, ctx, slots (set), index, state
        self.done_count = 0    # completions whose free has not been seen yet

    def find_open(self, vpn, ctx):
        key = (vpn, freeze(ctx))
        for entry in self.entries:
            if entry["key"] == key and entry["state"] in ("wait", "walk"):
                return entry
        return None

    def open_count(self):
        return sum(1 for entry in self.entries if entry["state"] in ("wait", "walk"))

    def slot_waiting(self, slot):
        return any(slot in entry["slots"] for entry in self.entries if entry["state"] in ("wait", "walk"))
