"""Single-stage walks: Sv39, Sv48 and Bare, every leaf size and every stage-1 fault."""

import pytest

from . import (Access, Cause, FaultKind, PageSize, Pbmt, Priv, Request, S1Mode, leaf_pte,
               make_pte, table_pte, translate)


def run(world, ctx, va, access=Access.LOAD, hlvx=False):
    return translate(world.memory, ctx, Request(va, access, hlvx))


# Leaves of every size
@pytest.mark.parametrize("mode, size, va, pa, probe, expected", [
    (S1Mode.SV39, PageSize.SIZE_4K, 0x0000_1000, 0x9000_0000, 0x0000_1234, 0x9000_0234),
    (S1Mode.SV39, PageSize.SIZE_2M, 0x4000_0000, 0x8120_0000, 0x4012_3456, 0x8132_3456),
    (S1Mode.SV39, PageSize.SIZE_1G, 0x40_0000_0000 - (1 << 30), 0xC000_0000,
     0x3F_C123_4567, 0xC123_4567),
    (S1Mode.SV48, PageSize.SIZE_4K, 0x7F_FFFF_F000, 0x9000_1000, 0x7F_FFFF_FABC, 0x9000_1ABC),
    (S1Mode.SV48, PageSize.SIZE_2M, 0x1234_5660_0000, 0xA000_0000, 0x1234_567F_FFFF, 0xA01F_FFFF),
    (S1Mode.SV48, PageSize.SIZE_1G, 0x7000_4000_0000, 0x4000_0000, 0x7000_7FFF_0008, 0x7FFF_0008),
    (S1Mode.SV48, PageSize.SIZE_512G, 0x0000_8000_0000_0000 - (1 << 39), 0x80_0000_0000,
     0x7F80_1234_5678, 0x80_1234_5678),
    (S1Mode.SV39, PageSize.SIZE_64K, 0x0001_0000, 0x9003_0000, 0x0001_5ABC, 0x9003_5ABC),
    (S1Mode.SV48, PageSize.SIZE_64K, 0x5555_5555_0000, 0x8765_0000, 0x5555_5555_FFF8, 0x8765_FFF8),
])
def test_leaf_sizes(world, mode, size, va, pa, probe, expected):
    w = world(mode)
    w.stage1.map(va, pa, size, "rwx")
    result = run(w, w.context(), probe)
    assert result.ok, result.describe()
    assert result.paddr == expected
    assert result.s1_size == size
    assert result.size == size
    assert result.owner == 0 and result.key == 0


def test_upper_half_sv39(world):
    w = world(S1Mode.SV39)
    w.stage1.map(0xFFFF_FFC0_0000_0000, 0x8800_0000, PageSize.SIZE_2M, "r")
    result = run(w, w.context(), 0xFFFF_FFC0_0012_3450)
    assert result.ok and result.paddr == 0x8812_3450


@pytest.mark.parametrize("mode, va", [
    (S1Mode.SV39, 0x0000_0040_0000_0000),
    (S1Mode.SV39, 0xFFFF_FF80_0000_0000 ^ (1 << 38)),
    (S1Mode.SV48, 0x0000_8000_0000_0000),
    (S1Mode.SV48, 0x8000_0000_0000_0000),
])
@pytest.mark.parametrize("access, cause", [
    (Access.LOAD, Cause.LOAD_PAGE), (Access.STORE, Cause.STORE_PAGE),
    (Access.AMO, Cause.STORE_PAGE), (Access.EXEC, Cause.FETCH_PAGE)])
def test_non_canonical(world, mode, va, access, cause):
    w = world(mode)
    result = run(w, w.context(), va, access)
    assert result.cause == cause and result.tval == va
    assert result.gpa is None


# Permissions
@pytest.mark.parametrize("perms, user, priv, sum_bit, mxr, access, hlvx, cause", [
    ("r", False, Priv.S, False, False, Access.LOAD, False, None),
    ("r", False, Priv.S, False, False, Access.STORE, False, Cause.STORE_PAGE),
    ("r", False, Priv.S, False, False, Access.AMO, False, Cause.STORE_PAGE),
    ("r", False, Priv.S, False, False, Access.EXEC, False, Cause.FETCH_PAGE),
    ("rw", False, Priv.S, False, False, Access.STORE, False, None),
    ("x", False, Priv.S, False, False, Access.LOAD, False, Cause.LOAD_PAGE),
    ("x", False, Priv.S, False, True, Access.LOAD, False, None),
    ("x", False, Priv.S, False, False, Access.EXEC, False, None),
    ("x", False, Priv.S, False, False, Access.LOAD, True, None),
    ("r", False, Priv.S, False, False, Access.LOAD, True, Cause.LOAD_PAGE),
    ("rwx", False, Priv.U, False, False, Access.LOAD, False, Cause.LOAD_PAGE),
    ("rwx", False, Priv.U, True, False, Access.EXEC, False, Cause.FETCH_PAGE),
    ("rwx", True, Priv.U, False, False, Access.LOAD, False, None),
    ("rwx", True, Priv.U, False, False, Access.EXEC, False, None),
    ("rwx", True, Priv.S, False, False, Access.LOAD, False, Cause.LOAD_PAGE),
    ("rwx", True, Priv.S, False, False, Access.STORE, False, Cause.STORE_PAGE),
    ("rwx", True, Priv.S, True, False, Access.LOAD, False, None),
    ("rwx", True, Priv.S, True, False, Access.STORE, False, None),
    ("rwx", True, Priv.S, True, False, Access.EXEC, False, Cause.FETCH_PAGE),
    ("x", True, Priv.U, False, True, Access.LOAD, False, None),
])
def test_permissions(world, perms, user, priv, sum_bit, mxr, access, hlvx, cause):
    w = world(S1Mode.SV39)
    w.stage1.map(0x2000, 0x9000_0000, PageSize.SIZE_4K, perms, user=user)
    ctx = w.context(priv, sum=sum_bit, mxr_s1=mxr, mxr_g=mxr)
    result = run(w, ctx, 0x2010, access, hlvx)
    if cause is None:
        assert result.ok, result.describe()
        assert result.paddr == 0x9000_0010
    else:
        assert result.fault == FaultKind.PAGE and result.cause == cause, result.describe()
        assert result.tval == 0x2010


@pytest.mark.parametrize("accessed, dirty, access, cause", [
    (False, True, Access.LOAD, Cause.LOAD_PAGE),
    (False, True, Access.EXEC, Cause.FETCH_PAGE),
    (False, True, Access.STORE, Cause.STORE_PAGE),
    (True, False, Access.LOAD, None),
    (True, False, Access.EXEC, None),
    (True, False, Access.STORE, Cause.STORE_PAGE),
    (True, False, Access.AMO, Cause.STORE_PAGE),
    (True, True, Access.AMO, None),
])
def test_accessed_dirty(world, accessed, dirty, access, cause):
    w = world(S1Mode.SV48)
    w.stage1.map(0x4000, 0x9000_4000, PageSize.SIZE_4K, "rwx", accessed=accessed, dirty=dirty)
    result = run(w, w.context(), 0x4008, access)
    assert (result.cause if not result.ok else None) == cause, result.describe()


# Malformed PTEs
LEAF = dict(v=True, r=True, w=True, x=True, a=True, d=True)


@pytest.mark.parametrize("level, pte, pbmte, cause", [
    (0, make_pte(0x90000, **{**LEAF, "v": False}), False, Cause.LOAD_PAGE),
    (0, make_pte(0x90000, **{**LEAF, "r": False, "x": False}), False, Cause.LOAD_PAGE),
    (0, make_pte(0x90000, **{**LEAF, "r": False}), False, Cause.LOAD_PAGE),
    (0, make_pte(0x90000, reserved=1, **LEAF), False, Cause.LOAD_PAGE),
    (0, make_pte(0x90000, reserved=0x40, **LEAF), False, Cause.LOAD_PAGE),
    (0, make_pte(0x90000, pbmt=1, **LEAF), False, Cause.LOAD_PAGE),
    (0, make_pte(0x90000, pbmt=2, **LEAF), False, Cause.LOAD_PAGE),
    (0, make_pte(0x90000, pbmt=3, **LEAF), True, Cause.LOAD_PAGE),
    (0, make_pte(0x90000, pbmt=1, **LEAF), True, None),
    (0, make_pte(0x90000, pbmt=2, **LEAF), True, None),
    (0, make_pte(0x90001, n=True, **LEAF), False, Cause.LOAD_PAGE),
    (0, make_pte(0x90002, n=True, **LEAF), False, Cause.LOAD_PAGE),
    (0, make_pte(0x90004, n=True, **LEAF), False, Cause.LOAD_PAGE),
    (0, make_pte(0x90000, n=True, **LEAF), False, Cause.LOAD_PAGE),
    (0, make_pte(0x90008, n=True, **LEAF), False, None),
    (0, make_pte(0x90000, rsw=3, **LEAF), False, None),
    (0, make_pte(0x90000, g=True, **LEAF), False, None),
    (1, make_pte(0x90008, n=True, **LEAF), False, Cause.LOAD_PAGE),
    (1, make_pte(0x90001, **LEAF), False, Cause.LOAD_PAGE),
    (1, make_pte(0x90100, **LEAF), False, Cause.LOAD_PAGE),
    (1, make_pte(0x90200, **LEAF), False, None),
    (2, make_pte(0x80200, **LEAF), False, Cause.LOAD_PAGE),
    (2, make_pte(0xC0000, **LEAF), False, None),
])
def test_malformed_leaf(world, level, pte, pbmte, cause):
    w = world(S1Mode.SV39)
    w.stage1.set_pte(0x1000, level, pte)
    result = run(w, w.context(pbmte_s1=pbmte), 0x1000)
    if cause is None:
        assert result.ok, result.describe()
    else:
        assert result.cause == cause and result.stage == "s1" and result.level == level, \
            result.describe()


@pytest.mark.parametrize("fields, pbmte, cause", [
    (dict(), False, None),
    (dict(a=True), False, Cause.STORE_PAGE),
    (dict(d=True), False, Cause.STORE_PAGE),
    (dict(u=True), False, Cause.STORE_PAGE),
    (dict(n=True), False, Cause.STORE_PAGE),
    (dict(pbmt=1), True, Cause.STORE_PAGE),
    (dict(reserved=2), False, Cause.STORE_PAGE),
    (dict(w=True), False, Cause.STORE_PAGE),
    (dict(g=True), False, None),
])
def test_malformed_pointer(world, fields, pbmte, cause):
    w = world(S1Mode.SV39)
    w.stage1.map(0x3000, 0x9000_3000, PageSize.SIZE_4K, "rw")
    table = w.stage1.pte_address(0x3000, 0) & ~0xFFF
    w.stage1.set_pte(0x3000, 1, table_pte(table, **fields))
    result = run(w, w.context(pbmte_s1=pbmte), 0x3000, Access.STORE)
    if cause is None:
        assert result.ok and result.paddr == 0x9000_3000
    else:
        assert result.cause == cause and result.level == 1, result.describe()


def test_pointer_at_level_zero(world):
    w = world(S1Mode.SV39)
    w.stage1.set_pte(0x5000, 0, table_pte(0x9000_0000))
    result = run(w, w.context(), 0x5000, Access.EXEC)
    assert result.cause == Cause.FETCH_PAGE and result.level == 0


def test_napot_replaces_low_page_bits(world):
    w = world(S1Mode.SV39)
    w.stage1.map(0x30000, 0x9005_0000, PageSize.SIZE_64K, "r")
    pte = w.stage1.get_pte(0x37000, 0)
    assert pte >> 10 & 0xF == 0x8 and pte >> 63
    result = run(w, w.context(), 0x3_7123)
    assert result.paddr == 0x9005_7123 and result.size == PageSize.SIZE_64K


# PBMT
@pytest.mark.parametrize("pbmt", [Pbmt.PMA, Pbmt.NC, Pbmt.IO])
def test_pbmt_value(world, pbmt):
    w = world(S1Mode.SV48)
    w.stage1.map(0x20_0000, 0x9020_0000, PageSize.SIZE_2M, "rw", pbmt=pbmt)
    result = run(w, w.context(pbmte_s1=True), 0x20_0040)
    assert result.ok and result.pbmt == pbmt


# Physical address width and bus errors
def test_leaf_beyond_40_bits(world):
    w = world(S1Mode.SV39)
    w.stage1.set_pte(0x6000, 0, leaf_pte(1 << 40, "rw"))
    result = run(w, w.context(), 0x6000, Access.STORE)
    assert result.fault == FaultKind.ACCESS and result.cause == Cause.STORE_ACCESS


def test_permission_fault_before_width(world):
    w = world(S1Mode.SV39)
    w.stage1.set_pte(0x6000, 0, leaf_pte(1 << 40, "r"))
    result = run(w, w.context(), 0x6000, Access.STORE)
    assert result.cause == Cause.STORE_PAGE


def test_table_beyond_40_bits(world):
    w = world(S1Mode.SV39)
    w.stage1.set_pte(0x6000, 1, table_pte(1 << 41))
    result = run(w, w.context(), 0x6000, Access.EXEC)
    assert result.cause == Cause.FETCH_ACCESS and result.level == 0


def test_root_beyond_40_bits(world):
    w = world(S1Mode.SV48)
    ctx = w.context()
    ctx = type(ctx)(**{**ctx.__dict__, "s1_root": 1 << 30})
    result = run(w, ctx, 0x1000)
    assert result.cause == Cause.LOAD_ACCESS and result.level == 3


def test_pte_bus_error(world):
    w = world(S1Mode.SV39)
    w.stage1.map(0x7000, 0x9000_7000, PageSize.SIZE_4K, "rw")
    w.memory.set_error(w.stage1.pte_address(0x7000, 0))
    assert run(w, w.context(), 0x7000, Access.AMO).cause == Cause.STORE_ACCESS
    w.memory.set_error(w.stage1.pte_address(0x7000, 0), False)
    assert run(w, w.context(), 0x7000, Access.AMO).ok


@pytest.mark.parametrize("va, access, cause", [
    (0x12_3456_789A, Access.LOAD, None),
    (0xFF_FFFF_FFF8, Access.STORE, None),
    (0x100_0000_0000, Access.LOAD, Cause.LOAD_ACCESS),
    (0x8000_0000_0000_0000, Access.EXEC, Cause.FETCH_ACCESS),
])
def test_bare(world, va, access, cause):
    w = world(S1Mode.BARE)
    result = run(w, w.context(), va, access)
    if cause is None:
        assert result.ok and result.paddr == va
    else:
        assert result.cause == cause and result.tval == va


def test_global_bit_on_path(world):
    w = world(S1Mode.SV39)
    w.stage1.map(0x8000, 0x9000_8000, PageSize.SIZE_4K, "r")
    assert not run(w, w.context(), 0x8000).is_global
    table = w.stage1.pte_address(0x8000, 0) & ~0xFFF
    w.stage1.set_pte(0x8000, 1, table_pte(table, g=True))
    assert run(w, w.context(), 0x8000).is_global
