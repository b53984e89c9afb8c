"""Two-stage walks: the nine mode combinations, G-stage faults, implicit accesses and PBMT."""

import dataclasses

import pytest

from . import (Access, Cause, CsrSelect, Csrs, FaultKind, GMode, PageSize, Pbmt, Priv, Request,
               S1Mode, leaf_pte, make_pte, satp_value, table_pte, translate)

VA = 0x4000_5123
GPA_PAGE = 0x2_0000_3000
PA_PAGE = 0x9876_5000


def run(world, ctx, va, access=Access.LOAD, hlvx=False):
    return translate(world.memory, ctx, Request(va, access, hlvx))


def build(world, s1_mode, g_mode, s1_perms="rwx", g_perms="rwx", **g_fields):
    w = world(s1_mode, g_mode)
    gpa_page = GPA_PAGE if s1_mode != S1Mode.BARE else VA & ~0xFFF
    if w.stage1:
        w.stage1.map(VA & ~0xFFF, gpa_page, PageSize.SIZE_4K, s1_perms)
    if w.gstage:
        w.gstage.map(gpa_page, PA_PAGE, PageSize.SIZE_4K, g_perms, user=True, **g_fields)
    return w


@pytest.mark.parametrize("s1_mode", list(S1Mode))
@pytest.mark.parametrize("g_mode", list(GMode))
def test_mode_combinations(world, s1_mode, g_mode):
    w = build(world, s1_mode, g_mode)
    result = run(w, w.context(virt=True), VA, Access.STORE)
    expected = {
        (False, False): VA,
        (True, False): GPA_PAGE | 0x123,
        (False, True): PA_PAGE | 0x123,
        (True, True): PA_PAGE | 0x123,
    }[(s1_mode != S1Mode.BARE, g_mode != GMode.BARE)]
    assert result.ok, result.describe()
    assert result.paddr == expected


@pytest.mark.parametrize("s1_mode", list(S1Mode))
def test_not_virtualized(world, s1_mode):
    w = build(world, s1_mode, GMode.BARE)
    result = run(w, w.context(virt=False), VA)
    assert result.ok and result.paddr == (VA if s1_mode == S1Mode.BARE else GPA_PAGE | 0x123)


# G-stage leaves
@pytest.mark.parametrize("g_mode, size, gpa, pa, probe, expected", [
    (GMode.SV39X4, PageSize.SIZE_2M, 0x1_4000_0000, 0x8060_0000, 0x1_401F_FF00, 0x807F_FF00),
    (GMode.SV39X4, PageSize.SIZE_1G, 0x180_4000_0000, 0xC000_0000, 0x180_7654_3210, 0xF654_3210),
    (GMode.SV48X4, PageSize.SIZE_512G, 0x3_FF80_0000_0000, 0x80_0000_0000,
     0x3_FF80_0000_1008, 0x80_0000_1008),
    (GMode.SV48X4, PageSize.SIZE_64K, 0x2_0000_0001_0000, 0x8123_0000,
     0x2_0000_0001_F00C, 0x8123_F00C),
    (GMode.SV39X4, PageSize.SIZE_4K, 0x1FF_FFFF_F000, 0x8000_F000, 0x1FF_FFFF_FFF8, 0x8000_FFF8),
])
def test_gstage_leaves(world, g_mode, size, gpa, pa, probe, expected):
    w = world(S1Mode.BARE, g_mode)
    w.gstage.map(gpa, pa, size, "rw", user=True)
    result = run(w, w.context(), probe)
    assert result.ok, result.describe()
    assert result.paddr == expected
    assert result.g_size == size and result.s1_size == PageSize.SIZE_4K
    # A bare stage 1 has no leaf to limit the installed size
    assert result.size == size
    assert result.guest_page == probe >> 12


def test_gstage_root_low_bits_ignored(world):
    w = world(S1Mode.BARE, GMode.SV39X4)
    w.gstage.map(0x5000, 0x9000_5000, PageSize.SIZE_4K, "r", user=True)
    ctx = dataclasses.replace(w.context(), g_root=w.gstage.root_ppn | 3)
    assert run(w, ctx, 0x5004).paddr == 0x9000_5004


@pytest.mark.parametrize("g_mode, gpa", [
    (GMode.SV39X4, 1 << 41), (GMode.SV39X4, 1 << 63), (GMode.SV48X4, 1 << 50)])
def test_gpa_width(world, g_mode, gpa):
    w = world(S1Mode.BARE, g_mode)
    result = run(w, w.context(), gpa | 0x10, Access.EXEC)
    assert result.cause == Cause.FETCH_GUEST_PAGE
    assert result.gpa == (gpa | 0x10) & ((1 << 50) - 1)
    assert not result.implicit


def test_stage1_gpa_beyond_gstage_width(world):
    w = world(S1Mode.SV39, GMode.SV39X4)
    w.stage1.map(0x1000, 1 << 42, PageSize.SIZE_4K, "rw")
    result = run(w, w.context(), 0x1008, Access.STORE)
    assert result.cause == Cause.STORE_GUEST_PAGE and result.gpa == (1 << 42) | 8


# G-stage permissions, with the GPA of the access
@pytest.mark.parametrize("g_perms, user, access, hlvx, mxr_s1, mxr_g, cause", [
    ("r", True, Access.LOAD, False, False, False, None),
    ("r", True, Access.STORE, False, False, False, Cause.STORE_GUEST_PAGE),
    ("r", True, Access.AMO, False, False, False, Cause.STORE_GUEST_PAGE),
    ("r", True, Access.EXEC, False, False, False, Cause.FETCH_GUEST_PAGE),
    ("rwx", False, Access.LOAD, False, False, False, Cause.LOAD_GUEST_PAGE),
    ("rwx", False, Access.EXEC, False, False, False, Cause.FETCH_GUEST_PAGE),
    ("x", True, Access.LOAD, False, False, False, Cause.LOAD_GUEST_PAGE),
    ("x", True, Access.LOAD, False, True, False, Cause.LOAD_GUEST_PAGE),
    ("x", True, Access.LOAD, False, True, True, None),
    ("x", True, Access.LOAD, True, False, False, None),
    ("r", True, Access.LOAD, True, False, False, Cause.LOAD_GUEST_PAGE),
    ("x", True, Access.EXEC, False, False, False, None),
])
def test_gstage_permissions(world, g_perms, user, access, hlvx, mxr_s1, mxr_g, cause):
    w = world(S1Mode.SV39, GMode.SV48X4)
    w.stage1.map(0x7000, GPA_PAGE, PageSize.SIZE_4K, "rwx")
    w.gstage.map(GPA_PAGE, PA_PAGE, PageSize.SIZE_4K, g_perms, user=user)
    result = run(w, w.context(mxr_s1=mxr_s1, mxr_g=mxr_g), 0x7ABC, access, hlvx)
    if cause is None:
        assert result.ok and result.paddr == PA_PAGE | 0xABC, result.describe()
    else:
        assert result.fault == FaultKind.GUEST_PAGE and result.cause == cause, result.describe()
        assert result.gpa == GPA_PAGE | 0xABC and result.tval == 0x7ABC
        assert not result.implicit


def test_vsstatus_mxr_only_stage1(world):
    w = world(S1Mode.SV39, GMode.SV39X4)
    w.stage1.map(0x7000, GPA_PAGE, PageSize.SIZE_4K, "x")
    w.gstage.map(GPA_PAGE, PA_PAGE, PageSize.SIZE_4K, "rx", user=True)
    assert run(w, w.context(mxr_s1=True), 0x7000).ok
    assert run(w, w.context(), 0x7000).cause == Cause.LOAD_PAGE


@pytest.mark.parametrize("accessed, dirty, access, cause", [
    (False, True, Access.LOAD, Cause.LOAD_GUEST_PAGE),
    (True, False, Access.LOAD, None),
    (True, False, Access.STORE, Cause.STORE_GUEST_PAGE),
    (True, False, Access.AMO, Cause.STORE_GUEST_PAGE),
])
def test_gstage_accessed_dirty(world, accessed, dirty, access, cause):
    w = build(world, S1Mode.SV48, GMode.SV39X4, accessed=accessed, dirty=dirty)
    result = run(w, w.context(), VA, access)
    assert (None if result.ok else result.cause) == cause


def test_stage1_fault_wins_over_gstage(world):
    w = world(S1Mode.SV39, GMode.SV39X4)
    w.stage1.map(0x7000, GPA_PAGE, PageSize.SIZE_4K, "r")
    assert run(w, w.context(), 0x7000, Access.STORE).cause == Cause.STORE_PAGE
    assert run(w, w.context(), 0x7000, Access.LOAD).cause == Cause.LOAD_GUEST_PAGE


# Malformed G-stage PTEs
G_LEAF = dict(v=True, r=True, w=True, x=True, u=True, a=True, d=True)


@pytest.mark.parametrize("level, pte, pbmte_g, cause", [
    (0, make_pte(0x98765, **{**G_LEAF, "v": False}), False, Cause.LOAD_GUEST_PAGE),
    (0, make_pte(0x98765, **{**G_LEAF, "r": False}), False, Cause.LOAD_GUEST_PAGE),
    (0, make_pte(0x98765, reserved=4, **G_LEAF), False, Cause.LOAD_GUEST_PAGE),
    (0, make_pte(0x98765, pbmt=1, **G_LEAF), False, Cause.LOAD_GUEST_PAGE),
    (0, make_pte(0x98765, pbmt=3, **G_LEAF), True, Cause.LOAD_GUEST_PAGE),
    (0, make_pte(0x98765, n=True, **G_LEAF), False, Cause.LOAD_GUEST_PAGE),
    (0, make_pte(0x98768, n=True, **G_LEAF), False, None),
    (0, make_pte(0x98765, g=True, **G_LEAF), False, None),
    (1, make_pte(0x98600, **G_LEAF), False, None),
    (1, make_pte(0x98610, **G_LEAF), False, Cause.LOAD_GUEST_PAGE),
])
def test_malformed_gstage(world, level, pte, pbmte_g, cause):
    w = world(S1Mode.BARE, GMode.SV39X4)
    w.gstage.set_pte(GPA_PAGE, level, pte)
    result = run(w, w.context(pbmte_g=pbmte_g), GPA_PAGE | 0x40)
    if cause is None:
        assert result.ok, result.describe()
    else:
        assert result.cause == cause and result.stage == "g" and result.level == level
        assert result.gpa == GPA_PAGE | 0x40


@pytest.mark.parametrize("fields", [dict(a=True), dict(d=True), dict(u=True), dict(pbmt=2)])
def test_malformed_gstage_pointer(world, fields):
    w = world(S1Mode.BARE, GMode.SV48X4)
    w.gstage.map(GPA_PAGE, PA_PAGE, PageSize.SIZE_4K, "rw", user=True)
    table = w.gstage.pte_address(GPA_PAGE, 0) & ~0xFFF
    w.gstage.set_pte(GPA_PAGE, 1, table_pte(table, **fields))
    result = run(w, w.context(pbmte_g=True), GPA_PAGE, Access.STORE)
    assert result.cause == Cause.STORE_GUEST_PAGE and result.level == 1


# Implicit G-stage accesses for VS-stage tables
def test_implicit_fault_reports_pte_address(world):
    w = build(world, S1Mode.SV39, GMode.SV39X4)
    leaf_table = w.stage1.pte_address(VA, 0) & ~0xFFF
    w.gstage.unmap(leaf_table)
    for access, cause in ((Access.LOAD, Cause.LOAD_GUEST_PAGE),
                          (Access.STORE, Cause.STORE_GUEST_PAGE),
                          (Access.EXEC, Cause.FETCH_GUEST_PAGE)):
        result = run(w, w.context(), VA, access)
        assert result.cause == cause and result.implicit and result.level == 0
        assert result.gpa == leaf_table + 8 * ((VA >> 12) & 0x1FF)
        assert result.tval == VA


def test_implicit_read_only_table_serves_store(world):
    w = build(world, S1Mode.SV48, GMode.SV48X4)
    root = w.stage1.root
    w.gstage.map(root, w.gstage.lookup(root), PageSize.SIZE_4K, "r", user=True)
    assert run(w, w.context(), VA, Access.STORE).ok


def status_context(world, mstatus_mxr=False, vsstatus_mxr=False):
    """Guest context built from CSR writes, so that each MXR bit reaches its own stages."""
    csrs = Csrs()
    csrs.write(CsrSelect.VSATP, satp_value(world.s1_mode, 0, world.stage1.root_ppn))
    csrs.write(CsrSelect.HGATP, satp_value(world.g_mode, 0, world.gstage.root_ppn))
    csrs.write(CsrSelect.MSTATUS, int(mstatus_mxr) << 19)
    csrs.write(CsrSelect.VSSTATUS, int(vsstatus_mxr) << 19)
    return csrs.context(True, Priv.S)


@pytest.mark.parametrize("perms, user, accessed, mstatus_mxr, vsstatus_mxr, ok", [
    ("x", True, True, False, False, False),
    ("x", True, True, True, False, False),
    ("x", True, True, False, True, False),
    ("x", True, True, True, True, False),
    ("rx", True, True, True, True, True),
    ("r", True, True, False, False, True),
    ("r", False, True, False, False, False),
    ("r", False, True, True, True, False),
    ("r", True, False, False, False, False),
    ("w", True, True, False, False, False),
])
def test_implicit_permissions(world, perms, user, accessed, mstatus_mxr, vsstatus_mxr, ok):
    w = build(world, S1Mode.SV39, GMode.SV39X4)
    root = w.stage1.root
    host = w.gstage.lookup(root)
    w.gstage.set_pte(root, 0, leaf_pte(host, perms, user=user, accessed=accessed)
                     if perms != "w" else make_pte(host >> 12, w=True, u=True, a=True))
    result = run(w, status_context(w, mstatus_mxr, vsstatus_mxr), VA, Access.STORE)
    if ok:
        assert result.ok, result.describe()
        assert result.paddr == PA_PAGE | 0x123
    else:
        assert result.cause == Cause.STORE_GUEST_PAGE and result.implicit, result.describe()
        assert result.gpa == root + 8 * ((VA >> 30) & 0x1FF)
        assert result.stage == "g" and result.tval == VA


@pytest.mark.parametrize("mstatus_mxr, vsstatus_mxr", [(True, False), (False, True), (True, True)])
@pytest.mark.parametrize("level", [2, 1, 0])
@pytest.mark.parametrize("access, cause", [
    (Access.LOAD, Cause.LOAD_GUEST_PAGE),
    (Access.STORE, Cause.STORE_GUEST_PAGE),
    (Access.AMO, Cause.STORE_GUEST_PAGE),
    (Access.EXEC, Cause.FETCH_GUEST_PAGE),
])
def test_implicit_read_ignores_mxr(world, mstatus_mxr, vsstatus_mxr, level, access, cause):
    w = build(world, S1Mode.SV39, GMode.SV39X4)
    entry = w.stage1.pte_address(VA, level)
    table = entry & ~0xFFF
    host = w.gstage.lookup(table)
    w.gstage.set_pte(table, 0, leaf_pte(host, "x", user=True))
    ctx = status_context(w, mstatus_mxr, vsstatus_mxr)
    assert ctx.mxr_s1 and ctx.mxr_g == mstatus_mxr
    result = run(w, ctx, VA, access)
    assert result.fault == FaultKind.GUEST_PAGE and result.cause == cause, result.describe()
    assert result.implicit and result.stage == "g"
    assert result.gpa == entry and result.tval == VA

    # Control: the same table page readable at the G-stage
    w.gstage.set_pte(table, 0, leaf_pte(host, "rx", user=True))
    result = run(w, ctx, VA, access)
    assert result.ok and result.paddr == PA_PAGE | 0x123, result.describe()


@pytest.mark.parametrize("mstatus_mxr, vsstatus_mxr, ok", [
    (False, False, False), (True, False, True), (False, True, False), (True, True, True)])
def test_explicit_load_keeps_mxr(world, mstatus_mxr, vsstatus_mxr, ok):
    w = build(world, S1Mode.SV39, GMode.SV39X4, s1_perms="r", g_perms="x")
    result = run(w, status_context(w, mstatus_mxr, vsstatus_mxr), VA)
    if ok:
        assert result.ok and result.paddr == PA_PAGE | 0x123, result.describe()
    else:
        assert result.cause == Cause.LOAD_GUEST_PAGE and not result.implicit, result.describe()
        assert result.gpa == GPA_PAGE | 0x123


def test_vs_table_gpa_beyond_width(world):
    w = build(world, S1Mode.SV39, GMode.SV39X4)
    w.stage1.set_pte(VA, 1, table_pte(1 << 45))
    result = run(w, w.context(), VA)
    assert result.cause == Cause.LOAD_GUEST_PAGE and result.implicit
    assert result.gpa == (1 << 45) + 8 * ((VA >> 12) & 0x1FF)


# PBMT of two stages
@pytest.mark.parametrize("s1_mode, s1_pbmt, g_pbmt, expected", [
    (S1Mode.SV39, Pbmt.PMA, Pbmt.PMA, Pbmt.PMA),
    (S1Mode.SV39, Pbmt.NC, Pbmt.IO, Pbmt.NC),
    (S1Mode.SV39, Pbmt.PMA, Pbmt.IO, Pbmt.IO),
    (S1Mode.SV39, Pbmt.IO, Pbmt.PMA, Pbmt.IO),
    (S1Mode.BARE, None, Pbmt.NC, Pbmt.NC),
])
def test_pbmt_two_stages(world, s1_mode, s1_pbmt, g_pbmt, expected):
    w = world(s1_mode, GMode.SV39X4)
    gpa = GPA_PAGE if w.stage1 else VA & ~0xFFF
    if w.stage1:
        w.stage1.map(VA & ~0xFFF, gpa, PageSize.SIZE_4K, "rw", pbmt=s1_pbmt)
    w.gstage.map(gpa, PA_PAGE, PageSize.SIZE_4K, "rw", user=True, pbmt=g_pbmt)
    result = run(w, w.context(pbmte_s1=True, pbmte_g=True), VA)
    assert result.ok and result.pbmt == expected


def test_vs_pbmt_needs_henvcfg(world):
    w = world(S1Mode.SV39, GMode.SV39X4)
    w.stage1.map(VA & ~0xFFF, GPA_PAGE, PageSize.SIZE_4K, "rw", pbmt=Pbmt.NC)
    w.gstage.map(GPA_PAGE, PA_PAGE, PageSize.SIZE_4K, "rw", user=True)
    result = run(w, w.context(pbmte_s1=False, pbmte_g=True), VA)
    assert result.cause == Cause.LOAD_PAGE and result.stage == "s1"


# Widths and bus errors in the G-stage
def test_gstage_leaf_beyond_40_bits(world):
    w = world(S1Mode.BARE, GMode.SV39X4)
    w.gstage.set_pte(GPA_PAGE, 0, leaf_pte(1 << 40, "rw", user=True))
    assert run(w, w.context(), GPA_PAGE, Access.STORE).cause == Cause.STORE_ACCESS


def test_vs_table_host_beyond_40_bits(world):
    w = build(world, S1Mode.SV39, GMode.SV39X4)
    root = w.stage1.root
    w.gstage.set_pte(root, 0, leaf_pte(1 << 41, "r", user=True))
    result = run(w, w.context(), VA, Access.EXEC)
    assert result.cause == Cause.FETCH_ACCESS


def test_gstage_bus_error(world):
    w = build(world, S1Mode.BARE, GMode.SV48X4)
    w.memory.set_error(w.gstage.pte_address(VA, 0))
    assert run(w, w.context(), VA, Access.STORE).cause == Cause.STORE_ACCESS


def test_installed_size_smallest_stage(world):
    w = world(S1Mode.SV39, GMode.SV39X4)
    w.stage1.map(0x4000_0000, 0x1_0000_0000 + (1 << 30), PageSize.SIZE_1G, "rw")
    w.gstage.map(0x1_4000_0000, 0x8060_0000, PageSize.SIZE_2M, "rw", user=True)
    result = run(w, w.context(), 0x4000_1234)
    assert result.ok and result.paddr == 0x8060_1234
    assert result.s1_size == PageSize.SIZE_1G and result.g_size == PageSize.SIZE_2M
    assert result.size == PageSize.SIZE_2M


def test_priv_user_in_vs_stage(world):
    w = world(S1Mode.SV39, GMode.SV39X4)
    w.stage1.map(0x7000, GPA_PAGE, PageSize.SIZE_4K, "rw", user=True)
    w.gstage.map(GPA_PAGE, PA_PAGE, PageSize.SIZE_4K, "rw", user=True)
    assert run(w, w.context(Priv.U), 0x7000).ok
    assert run(w, w.context(Priv.S), 0x7000).cause == Cause.LOAD_PAGE
    assert run(w, w.context(Priv.S, sum=True), 0x7000).ok
