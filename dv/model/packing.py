"""Packing of the shared package's structures to and from the integers a simulator sees."""

from dataclasses import fields as dataclass_fields

from .checker import Fence, Response
from .constants import FenceKind

# Fields from the most significant down, as the packed structs declare them. A field whose
# width is a tuple is a nested struct, packed and unpacked as a dict.
XLATE_REQ = (("tag", 6), ("vaddr", 64), ("priv", 1), ("virt", 1), ("access", 2), ("hlvx", 1))
XLATE_RESP = (("tag", 6), ("fault", 1), ("paddr", 40), ("key", 6), ("pbmt", 2),
              ("tag_enclave", 6), ("tag_epoch", 8), ("cause", 5), ("tval", 64),
              ("gpa_valid", 1), ("gpa", 50), ("implicit", 1))
FENCE_REQ = (("kind", 3), ("virt", 1), ("addr_valid", 1), ("addr", 64), ("id_valid", 1),
             ("id", 16), ("vmid", 14))
CSR_WRITE = (("data", 64), ("select", 3))
EPOCH_TAG = (("enclave", 6), ("epoch", 8))

XLATE_CTX = (("enclave", 6), ("virt", 1), ("priv", 1), ("s1_mode", 2), ("asid", 16),
             ("s1_root", 44), ("g_mode", 2), ("vmid", 14), ("g_root", 44), ("sum", 1),
             ("mxr_s1", 1), ("mxr_g", 1), ("pbmte_s1", 1), ("pbmte_g", 1))
OWN_RIGHTS = (("read", 1), ("write", 1), ("execute", 1))
TLB_ENTRY = (("vpn", 38), ("size", 3), ("s1_size", 3), ("enclave", 6), ("virt", 1),
             ("s1_bare", 1), ("g_bare", 1), ("asid", 16), ("is_global", 1), ("vmid", 14),
             ("ppn", 28), ("s1_read", 1), ("s1_write", 1), ("s1_execute", 1), ("s1_user", 1),
             ("s1_dirty", 1), ("g_read", 1), ("g_write", 1), ("g_execute", 1), ("g_dirty", 1),
             ("pbmt", 2), ("owner", 6), ("owned", 1), ("own_state", 2), ("rights", OWN_RIGHTS),
             ("key", 6))
WALK_RESULT = (("status", 2), ("implicit", 1), ("own_denied", 1), ("g_stage", 1), ("level", 2),
               ("gpa", 50), ("table_ppn", 28), ("s1_leaf", 1), ("g_leaf", 1),
               ("entry", TLB_ENTRY))
WALK_REQ = (("index", 3), ("vpn", 38), ("ctx", XLATE_CTX))
WALK_RESP = (("index", 3), ("result", WALK_RESULT))
L2_REQ = (("dtlb", 1), ("slot", 4), ("vpn", 38), ("ctx", XLATE_CTX), ("force_walk", 1))
L2_LOOKUP_RESP = (("dtlb", 1), ("slot", 4), ("status", 2), ("entry", TLB_ENTRY))
L2_WALK_RESP = (("itlb_slots", 4), ("dtlb_slots", 8), ("result", WALK_RESULT))
L2_SLOT = (("dtlb", 1), ("slot", 4))
L2_SLOTS = (("itlb_slots", 4), ("dtlb_slots", 8))
OWN_ENTRY = (("owned", 1), ("owner", 6), ("state", 2), ("reserved", 1), ("key", 6))
OWN_REQ = (("tag", 4), ("ppn", 28), ("enclave", 6), ("kind", 2))
OWN_RESP = (("tag", 4), ("entry", OWN_ENTRY), ("granule", 2), ("error", 1))
READ_REQ = (("tag", 4), ("addr", 40), ("key", 6))
READ_RESP = (("tag", 4), ("data", 64), ("error", 1))
INVAL = (("virt", 1), ("g_stage", 1), ("addr_valid", 1), ("vpn", 38), ("asid_valid", 1),
         ("asid", 16), ("vmid_valid", 1), ("vmid", 14))
BUMP = (("enclave", 6),)


def width(layout):
    return sum(width(bits) if isinstance(bits, tuple) else bits for _, bits in layout)


def pack(layout, values=None, **named):
    """Pack a dict (or keywords, or a dataclass) into an integer; missing fields are zero."""
    if values is not None and not isinstance(values, dict):
        values = {field.name: getattr(values, field.name) for field in dataclass_fields(values)}
    values = {**(values or {}), **named}
    word = 0
    for name, bits in layout:
        value = values.get(name, 0)
        if isinstance(bits, tuple):
            nested = value if isinstance(value, int) else pack(bits, value or {})
            word = word << width(bits) | nested
            continue
        value = int(value)
        if value < 0 or value >> bits:
            raise ValueError(f"{name}={value:#x} does not fit {bits} bits")
        word = word << bits | value
    return word


def unpack(layout, word):
    word = int(word)
    values = {}
    for name, bits in reversed(layout):
        size = width(bits) if isinstance(bits, tuple) else bits
        part = word & ((1 << size) - 1)
        values[name] = unpack(bits, part) if isinstance(bits, tuple) else part
        word >>= size
    return dict(reversed(values.items()))


def pack_request(vaddr, access, priv, virt=False, hlvx=False, tag=0):
    return pack(XLATE_REQ, tag=tag, vaddr=vaddr, priv=int(priv), virt=int(virt),
                access=int(access), hlvx=int(hlvx))


def unpack_response(word):
    fields = unpack(XLATE_RESP, word)
    for name in ("fault", "gpa_valid", "implicit"):
        fields[name] = bool(fields[name])
    return Response(**fields)


def pack_fence(fence):
    kind = FenceKind(fence.kind)
    address = fence.addr if fence.addr is not None else 0
    identifier = fence.asid_or_vmid if fence.asid_or_vmid is not None else 0
    return pack(FENCE_REQ, kind=int(kind), virt=int(fence.virt),
                addr_valid=int(fence.addr is not None), addr=address,
                id_valid=int(fence.asid_or_vmid is not None), id=identifier, vmid=fence.vmid)


def unpack_fence(word):
    fields = unpack(FENCE_REQ, word)
    return Fence(FenceKind(fields["kind"]), bool(fields["virt"]),
                 fields["addr"] if fields["addr_valid"] else None,
                 fields["id"] if fields["id_valid"] else None, fields["vmid"])


def pack_csr_write(select, data):
    return pack(CSR_WRITE, data=data, select=int(select))


def pack_epoch_tag(enclave, epoch):
    return pack(EPOCH_TAG, enclave=enclave, epoch=epoch)
