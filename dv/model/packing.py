"""Packing of the core-port structures to and from the integers a simulator sees."""

from .checker import Fence, Response
from .constants import FenceKind

# Fields from the most significant down, as the packed structs declare them
XLATE_REQ = (("tag", 6), ("vaddr", 64), ("priv", 1), ("virt", 1), ("access", 2), ("hlvx", 1))
XLATE_RESP = (("tag", 6), ("fault", 1), ("paddr", 40), ("key", 6), ("pbmt", 2),
              ("tag_enclave", 6), ("tag_epoch", 8), ("cause", 5), ("tval", 64),
              ("gpa_valid", 1), ("gpa", 50), ("implicit", 1))
FENCE_REQ = (("kind", 3), ("virt", 1), ("addr_valid", 1), ("addr", 64), ("id_valid", 1),
             ("id", 16), ("vmid", 14))
CSR_WRITE = (("data", 64), ("select", 3))
EPOCH_TAG = (("enclave", 6), ("epoch", 8))


def width(layout):
    return sum(bits for _, bits in layout)


def pack(layout, **values):
    word = 0
    for name, bits in layout:
        value = int(values.get(name, 0))
        if value < 0 or value >> bits:
            raise ValueError(f"{name}={value:#x} does not fit {bits} bits")
        word = word << bits | value
    return word


def unpack(layout, word):
    word = int(word)
    values = {}
    for name, bits in reversed(layout):
        values[name] = word & ((1 << bits) - 1)
        word >>= bits
    return values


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
