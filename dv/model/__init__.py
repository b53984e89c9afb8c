"""Transaction-level reference model of Poggio-MMU.

Typical use in a testbench::

    from model import *

    model = Model(instances=4)
    model.memory.listeners.append(lambda address, data: ram.write(address, data))
    host = Allocator(0x8000_0000, 1 << 24)
    space = HostSpace(model.memory, host)
    table = PageTable(space, "sv39")
    table.map(0x4000_0000, 0x8100_0000, PageSize.SIZE_2M, "rw", user=True)
    model.csr_write(0, CsrSelect.SATP, satp_value(S1Mode.SV39, 5, table.root_ppn))

    # when the port accepts a request
    port = PortContext(0, model.context(0, virt=False, priv=Priv.U), accepted=model.now)
    # when the response comes back
    ok, why = model.check_response(port, Request(va, Access.LOAD), Response(...))

The document Reference model, beside this package, lists the whole interface.
"""

from .checker import Fence, Model, PortContext, Response, fence_covers
from .constants import (Access, Cause, CheckKind, CsrSelect, FaultKind, FenceKind, GMode,
                        Granule, OwnState, PageSize, Pbmt, Priv, RegionKind, S1Mode,
                        PAGE_BYTES, fault_cause)
from .epoch import OUTSTANDING_LIMIT, EpochCounters
from .memory import Allocator, Memory
from .ownership import (FREE, HOST_PRIVATE, OwnAnswer, OwnConfig, OwnEntry, OwnershipTable,
                        Rights, own_lookup, owned_by, rights, table_ok)
from .pagetable import (GuestSpace, HostSpace, PageTable, leaf_pte, make_pte, pte_fields,
                        table_pte)
from .packing import (pack_csr_write, pack_epoch_tag, pack_fence, pack_request, unpack_fence,
                      unpack_response)
from .walk import Context, Csrs, Request, Result, Walker, satp_value, translate, translations

__all__ = [
    "Access", "Allocator", "Cause", "CheckKind", "Context", "CsrSelect", "Csrs",
    "EpochCounters", "FREE", "FaultKind", "Fence", "FenceKind", "GMode", "Granule",
    "GuestSpace", "HOST_PRIVATE", "HostSpace", "Memory", "Model", "OUTSTANDING_LIMIT",
    "OwnAnswer", "OwnConfig", "OwnEntry", "OwnState", "OwnershipTable", "PAGE_BYTES",
    "PageSize", "PageTable", "Pbmt", "PortContext", "Priv", "RegionKind", "Request",
    "Response", "Result", "Rights", "S1Mode", "Walker", "fault_cause", "fence_covers",
    "leaf_pte", "make_pte", "pack_csr_write", "pack_epoch_tag", "pack_fence", "pack_request",
    "unpack_fence", "unpack_response", "own_lookup", "owned_by", "pte_fields", "rights", "satp_value",
    "table_ok", "table_pte", "translate", "translations",
]
