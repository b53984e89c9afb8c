"""Bit layouts of the package types that cross the walker's ports, most significant field first."""

CTX = [("enclave", 6), ("virt", 1), ("priv", 1), ("s1_mode", 2), ("asid", 16), ("s1_root", 44),
       ("g_mode", 2), ("vmid", 14), ("g_root", 44), ("sum", 1), ("mxr_s1", 1), ("mxr_g", 1),
       ("pbmte_s1", 1), ("pbmte_g", 1)]

WALK_REQ = [("index", 3), ("vpn", 38), ("ctx", CTX)]

TLB_ENTRY = [("vpn", 38), ("size", 3), ("s1_size", 3), ("enclave", 6), ("virt", 1), ("s1_bare", 1),
             ("g_bare", 1), ("asid", 16), ("is_global", 1), ("vmid", 14), ("ppn", 28),
             ("s1_read", 1), ("s1_write", 1), ("s1_execute", 1), ("s1_user", 1), ("s1_dirty", 1),
             ("g_read", 1), ("g_write", 1), ("g_execute", 1), ("g_dirty", 1), ("pbmt", 2),
             ("owner", 6), ("owned", 1), ("own_state", 2), ("rights_read", 1), ("rights_write", 1),
             ("rights_execute", 1), ("key", 6)]

WALK_RESULT = [("status", 2), ("implicit", 1), ("own_denied", 1), ("g_stage", 1), ("level", 2),
               ("gpa", 50), ("table_ppn", 28), ("s1_leaf", 1), ("g_leaf", 1), ("entry", TLB_ENTRY)]

WALK_RESP = [("index", 3), ("result", WALK_RESULT)]

OWN_REQ = [("tag", 4), ("ppn", 28), ("enclave", 6), ("kind", 2)]

OWN_ENTRY = [("owned", 1), ("owner", 6), ("state", 2), ("reserved", 1), ("key", 6)]

OWN_RESP = [("tag", 4), ("entry", OWN_ENTRY), ("granule", 2), ("error", 1)]

READ_REQ = [("tag", 4), ("addr", 40), ("key", 6)]

READ_RESP = [("tag", 4), ("data", 64), ("error", 1)]

INVAL = [("virt", 1), ("g_stage", 1), ("addr_valid", 1), ("vpn", 38), ("asid_valid", 1),
         ("asid", 16), ("vmid_valid", 1), ("vmid", 14)]

BUMP = [("enclave", 6)]


def width(layout):
    return sum(width(kind) if isinstance(kind, list) else kind for _, kind in layout)


def pack(layout, values):
    """Pack a dict (nested dicts for nested structs; missing fields are zero) into an integer."""
    word = 0
    for name, kind in layout:
        bits = width(kind) if isinstance(kind, list) else kind
        value = values.get(name, 0) if values else 0
        if isinstance(kind, list):
            value = pack(kind, value if isinstance(value, dict) else {})
        if value < 0 or value >> bits:
            raise ValueError(f"field {name} value {value:#x} does not fit {bits} bits")
        word = (word << bits) | value
    return word


def unpack(layout, word):
    values = {}
    for name, kind in reversed(layout):
        bits = width(kind) if isinstance(kind, list) else kind
        part = word & ((1 << bits) - 1)
        values[name] = unpack(kind, part) if isinstance(kind, list) else part
        word >>= bits
    return values
