"""Encodings shared with the design, as the specification and the shared package give them."""

from enum import IntEnum

PA_BITS = 40
GPA_BITS = 50
VA_BITS = 64
PAGE_SHIFT = 12
PAGE_SIZE = 1 << PAGE_SHIFT
PTE_SIZE = 8
ENCLAVES = 64
EPOCH_MODULUS = 256
COUNT_MAX = 255
ASID_MASK = (1 << 16) - 1
VMID_MASK = (1 << 14) - 1
ROOT_PPN_MASK = (1 << 44) - 1
PA_MASK = (1 << PA_BITS) - 1
GPA_MASK = (1 << GPA_BITS) - 1
XLEN_MASK = (1 << 64) - 1


class Access(IntEnum):
    LOAD = 0
    STORE = 1
    AMO = 2
    EXEC = 3


class Priv(IntEnum):
    U = 0
    S = 1


class S1Mode(IntEnum):
    BARE = 0
    SV39 = 1
    SV48 = 2


class GMode(IntEnum):
    BARE = 0
    SV39X4 = 1
    SV48X4 = 2


class PageSize(IntEnum):
    SIZE_4K = 0
    SIZE_64K = 1
    SIZE_2M = 2
    SIZE_1G = 3
    SIZE_512G = 4


PAGE_BYTES = {
    PageSize.SIZE_4K: 1 << 12,
    PageSize.SIZE_64K: 1 << 16,
    PageSize.SIZE_2M: 1 << 21,
    PageSize.SIZE_1G: 1 << 30,
    PageSize.SIZE_512G: 1 << 39,
}

# Leaf level of each size in a radix table
LEVEL_SIZE = {
    0: PageSize.SIZE_4K,
    1: PageSize.SIZE_2M,
    2: PageSize.SIZE_1G,
    3: PageSize.SIZE_512G,
}


class Pbmt(IntEnum):
    PMA = 0
    NC = 1
    IO = 2
    RSVD = 3


class Cause(IntEnum):
    FETCH_ACCESS = 1
    LOAD_ACCESS = 5
    STORE_ACCESS = 7
    FETCH_PAGE = 12
    LOAD_PAGE = 13
    STORE_PAGE = 15
    FETCH_GUEST_PAGE = 20
    LOAD_GUEST_PAGE = 21
    STORE_GUEST_PAGE = 23


class FaultKind(IntEnum):
    """Walk outcome, independent of the access type (walk_status_e)."""
    NONE = 0
    PAGE = 1
    GUEST_PAGE = 2
    ACCESS = 3


def fault_cause(kind, access):
    """Exception code of a fault kind for an access type, as mcause takes it."""
    access = Access(access)
    if kind == FaultKind.PAGE:
        table = (Cause.LOAD_PAGE, Cause.STORE_PAGE, Cause.STORE_PAGE, Cause.FETCH_PAGE)
    elif kind == FaultKind.GUEST_PAGE:
        table = (Cause.LOAD_GUEST_PAGE, Cause.STORE_GUEST_PAGE, Cause.STORE_GUEST_PAGE,
                 Cause.FETCH_GUEST_PAGE)
    elif kind == FaultKind.ACCESS:
        table = (Cause.LOAD_ACCESS, Cause.STORE_ACCESS, Cause.STORE_ACCESS, Cause.FETCH_ACCESS)
    else:
        raise ValueError(f"no cause for {kind!r}")
    return table[access]


class L2Status(IntEnum):
    """Answer of an L2 lookup to its L1 slot (l2_status_e)."""
    HIT = 0
    QUEUED = 1
    REFUSED = 2
    STALE = 3


MISS_QUEUE_DEPTH = 8


class CsrSelect(IntEnum):
    SATP = 0
    VSATP = 1
    HGATP = 2
    MSTATUS = 3
    VSSTATUS = 4
    MENVCFG = 5
    HENVCFG = 6
    ENCLAVE = 7


SATP_MODE_BARE = 0
SATP_MODE_SV39 = 8
SATP_MODE_SV48 = 9
MSTATUS_SUM_BIT = 18
MSTATUS_MXR_BIT = 19
ENVCFG_PBMTE_BIT = 62


class FenceKind(IntEnum):
    SFENCE_VMA = 0
    HFENCE_VVMA = 1
    HFENCE_GVMA = 2
    SINVAL_VMA = 3
    HINVAL_VVMA = 4
    HINVAL_GVMA = 5
    W_INVAL = 6
    INVAL_IR = 7


class OwnState(IntEnum):
    PRIVATE = 0
    SHARED_READ = 1
    SHARED_WRITE = 2
    RSVD = 3


class RegionKind(IntEnum):
    INVALID = 0
    UNIFORM = 1
    TABLE = 2
    RSVD = 3


class Granule(IntEnum):
    SIZE_4K = 0
    SIZE_2M = 1
    ANY = 2


class CheckKind(IntEnum):
    DATA = 0
    S1_TABLE = 1
    G_TABLE = 2


# PTE fields
PTE_V = 1 << 0
PTE_R = 1 << 1
PTE_W = 1 << 2
PTE_X = 1 << 3
PTE_U = 1 << 4
PTE_G = 1 << 5
PTE_A = 1 << 6
PTE_D = 1 << 7
PTE_PPN_SHIFT = 10
PTE_PPN_MASK = (1 << 44) - 1
PTE_RESERVED_SHIFT = 54
PTE_RESERVED_MASK = 0x7F
PTE_PBMT_SHIFT = 61
PTE_N = 1 << 63
