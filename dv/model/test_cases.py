"""Walk case files build, and the packed core-port structures round-trip."""

import pytest

from . import (Access, Allocator, Cause, CsrSelect, Fence, FenceKind, Memory, OwnConfig, Priv,
               Response, translate)
from .cases import CaseBuilder, case_files, load_cases
from .packing import (CSR_WRITE, FENCE_REQ, XLATE_REQ, XLATE_RESP, pack, pack_csr_write,
                      pack_fence, pack_request, unpack, unpack_fence, unpack_response, width)


def build_all():
    memory = Memory()
    builder = CaseBuilder(memory, Allocator(0x8200_0000, 0x0200_0000))
    accesses = []
    for case in load_cases(case_files()):
        accesses += builder.build(case).accesses
    return memory, accesses


def test_case_files_build():
    assert case_files(), "no walk case files"
    memory, accesses = build_all()
    assert len(accesses) > 250
    causes = set()
    for access in accesses:
        result = translate(memory, access.ctx, access.request, OwnConfig())
        causes.add(result.cause if not result.ok else 0)
    assert {0, 1, 5, 7, 12, 13, 15, 20, 21, 23} <= causes


def test_case_contexts_follow_csrs():
    memory, accesses = build_all()
    virtual = [access for access in accesses if access.virt and access.ctx.g_mode]
    assert virtual
    access = virtual[0]
    hgatp = access.csr_value(CsrSelect.HGATP)
    assert access.ctx.g_root == hgatp & ((1 << 44) - 1)
    assert access.ctx.vmid == hgatp >> 44 & 0x3FFF
    assert access.csr_value(CsrSelect.SATP) == 0


# Packed structures
def test_widths():
    assert width(XLATE_REQ) == 75
    assert width(XLATE_RESP) == 190
    assert width(FENCE_REQ) == 100
    assert width(CSR_WRITE) == 67


def test_request_layout():
    word = pack_request(0x1234_5000, Access.STORE, Priv.U, True, False, 0x2A)
    assert word >> 69 == 0x2A
    assert (word >> 5) & ((1 << 64) - 1) == 0x1234_5000
    assert word & 0x1F == 0b0_1_01_0


def test_response_round_trip():
    response = Response(fault=True, cause=Cause.STORE_GUEST_PAGE, tval=(1 << 64) - 8,
                        gpa_valid=True, gpa=(1 << 50) - 4, implicit=True, tag_enclave=63,
                        tag_epoch=255, paddr=(1 << 40) - 1, key=5, pbmt=2, tag=7)
    fields = {name: int(getattr(response, name)) for name, _ in XLATE_RESP}
    assert unpack_response(pack(XLATE_RESP, **fields)) == response
    assert unpack(XLATE_RESP, 1)["implicit"] == 1
    assert unpack(XLATE_RESP, 1 << 189)["tag"] == 32


@pytest.mark.parametrize("fence", [
    Fence(FenceKind.SFENCE_VMA),
    Fence(FenceKind.HFENCE_VVMA, True, 0xFFFF_FFFF_FFFF_F000, 0xFFFF, 0x3FFF),
    Fence(FenceKind.HINVAL_GVMA, False, 0x1234, None, 5),
])
def test_fence_round_trip(fence):
    assert unpack_fence(pack_fence(fence)) == fence


def test_csr_write_layout():
    assert pack_csr_write(CsrSelect.HGATP, 1 << 63) == (1 << 66) | 2
    with pytest.raises(ValueError):
        pack(CSR_WRITE, data=1 << 64)
