"""Walk results as the walker reports them, the answers derived from them, and the L2's view."""

import dataclasses

import pytest

from . import (Access, Allocator, Context, FaultKind, GMode, Granule, Memory, OwnConfig,
               OwnEntry, OwnershipTable, OwnState, PageSize, Priv, Request, S1Mode, owned_by,
               translate)
from .ownership import OwnAnswer
from .packing import TLB_ENTRY, WALK_RESP, WALK_RESULT, pack, unpack
from .test_cases import build_all
from .units import (MissQueueView, TlbView, answer_kind, bump_covers_context,
                    bump_covers_entry, entry_matches, inval_covers_context, inval_covers_entry,
                    request_result, request_vaddr, walk_result)

VA = 0x4000_5000
GPA_PAGE = 0x2_0000_3000
PA_PAGE = 0x9876_5000
ACCESSES = [(Access.LOAD, False), (Access.STORE, False), (Access.AMO, False),
            (Access.EXEC, False), (Access.LOAD, True)]


def build(world, s1_mode, g_mode, s1_perms="rwx", g_perms="rwx", s1_size=PageSize.SIZE_4K,
          g_size=PageSize.SIZE_4K, **s1_fields):
    w = world(s1_mode, g_mode)
    gpa_page = GPA_PAGE if s1_mode != S1Mode.BARE else VA
    if w.stage1:
        span = 1 << {PageSize.SIZE_4K: 12, PageSize.SIZE_2M: 21}[s1_size]
        w.stage1.map(VA & ~(span - 1), gpa_page & ~(span - 1), s1_size, s1_perms, **s1_fields)
    if w.gstage:
        span = 1 << {PageSize.SIZE_4K: 12, PageSize.SIZE_2M: 21}[g_size]
        w.gstage.map(gpa_page & ~(span - 1), PA_PAGE & ~(span - 1), g_size, g_perms, user=True)
    return w


def consistent(memory, ctx, vpn, own=None, own_config=None):
    """Every access's answer from the walk result equals the reference translation's."""
    result = walk_result(memory, ctx, vpn, own=own, own_config=own_config)
    fields = unpack(WALK_RESULT, pack(WALK_RESULT, result.port_fields()))
    for access, hlvx in ACCESSES:
        want = request_result(memory, ctx, vpn, access, hlvx, own=own, own_config=own_config)
        got = answer_kind(fields, access, hlvx, ctx)
        assert got == want.fault, f"{access.name} hlvx {hlvx}: {got.name}, {want.describe()}"
        if got == FaultKind.GUEST_PAGE:
            assert (fields["gpa"], bool(fields["implicit"])) == (want.gpa, want.implicit)
    return result, fields


# Walk results
def test_leaf_carries_both_stages_and_rights(world):
    w = build(world, S1Mode.SV39, GMode.SV39X4, s1_perms="r", g_perms="rw", user=True)
    s1_tables = w.stage1.host_pages()

    def own(pa):
        page = pa & ~0xFFF
        if page == PA_PAGE:
            return OwnAnswer(OwnEntry(True, 5, OwnState.SHARED_READ, 9), Granule.SIZE_4K)
        return OwnAnswer(OwnEntry(True, 3 if page in s1_tables else 0), Granule.SIZE_2M)

    ctx = w.context(enclave=3, priv=Priv.U)
    result, fields = consistent(w.memory, ctx, VA >> 12, own=own)
    assert result.ok and result.level == 0 and result.gpa == GPA_PAGE
    entry = result.entry
    assert entry["ppn"] == PA_PAGE >> 12 and entry["vpn"] == VA >> 12
    assert (entry["s1_read"], entry["s1_write"], entry["s1_user"]) == (1, 0, 1)
    assert (entry["g_read"], entry["g_write"], entry["g_execute"]) == (1, 1, 0)
    assert (entry["owner"], entry["key"], entry["enclave"]) == (5, 9, 3)
    assert (entry["rights_read"], entry["rights_write"], entry["rights_execute"]) == (1, 0, 0)
    assert answer_kind(fields, Access.LOAD, False, ctx) == FaultKind.NONE
    assert answer_kind(fields, Access.STORE, False, ctx) == FaultKind.PAGE
    assert answer_kind(fields, Access.EXEC, False, ctx) == FaultKind.PAGE
    result, fields = consistent(w.memory, dataclasses.replace(ctx, enclave=4), VA >> 12, own=own)
    assert result.status == FaultKind.ACCESS and result.own_denied == 1


def test_result_independent_of_access(world):
    w = build(world, S1Mode.SV48, GMode.BARE, s1_perms="r", dirty=False)
    ctx = w.context(virt=False)
    result, fields = consistent(w.memory, ctx, VA >> 12)
    assert result.ok and result.entry["s1_dirty"] == 0
    assert answer_kind(fields, Access.LOAD, False, ctx) == FaultKind.NONE
    assert answer_kind(fields, Access.AMO, False, ctx) == FaultKind.PAGE


def test_a_clear_is_a_walk_fault(world):
    w = build(world, S1Mode.SV39, GMode.BARE, accessed=False)
    result, _ = consistent(w.memory, w.context(virt=False), VA >> 12)
    assert result.status == FaultKind.PAGE and result.s1_leaf == 0 and result.level == 0


def test_implicit_guest_fault_on_table_read(world):
    w = build(world, S1Mode.SV39, GMode.SV39X4)
    root_gpa = w.stage1.root
    w.gstage.map(root_gpa, w.gstage.lookup(root_gpa), PageSize.SIZE_4K, "x", user=True)
    result, _ = consistent(w.memory, w.context(), VA >> 12)
    index = (VA >> 30) & 0x1FF
    assert (result.status, result.implicit, result.g_stage) == (FaultKind.GUEST_PAGE, 1, 1)
    assert result.gpa == root_gpa + 8 * index
    assert result.s1_leaf == 0 and result.g_leaf == 0 and result.level == 0


def test_table_page_denial_names_the_page(world):
    w = build(world, S1Mode.SV39, GMode.BARE)
    table = w.stage1.pte_address(VA, 0) & ~0xFFF
    owners = {table >> 12: OwnEntry(True, 4, OwnState.SHARED_WRITE, 2)}

    def own(pa):
        return OwnAnswer(owners.get(pa >> 12, OwnEntry(True, 7, OwnState.PRIVATE, 1)),
                         Granule.SIZE_4K)

    result, _ = consistent(w.memory, w.context(enclave=7, virt=False), VA >> 12, own=own)
    assert (result.status, result.own_denied, result.level) == (FaultKind.ACCESS, 1, 0)
    assert result.table_ppn == table >> 12
    assert (result.entry["owner"], result.entry["own_state"]) == (4, OwnState.SHARED_WRITE)


def test_wide_leaf_reported_by_g_stage(world):
    w = build(world, S1Mode.SV39, GMode.SV39X4)
    w.gstage.set_pte(GPA_PAGE, 0, w.gstage.get_pte(GPA_PAGE, 0) | (1 << 40 >> 2))
    result, _ = consistent(w.memory, w.context(), VA >> 12)
    assert (result.status, result.g_stage, result.level) == (FaultKind.ACCESS, 1, 0)
    assert result.g_leaf == 1 and result.gpa == GPA_PAGE


def test_installed_size_ignores_a_bare_stage(world):
    w = build(world, S1Mode.BARE, GMode.SV39X4, g_size=PageSize.SIZE_2M)
    result, _ = consistent(w.memory, w.context(), VA >> 12)
    assert result.entry["size"] == PageSize.SIZE_2M
    assert result.entry["s1_bare"] == 1


def test_installed_size_follows_ownership_granule(world):
    memory = Memory()
    w = world(S1Mode.SV39, GMode.BARE, memory=memory)
    w.stage1.map(0x20_0000, 0x8060_0000, PageSize.SIZE_2M, "rw")
    table = OwnershipTable(memory, Allocator(0xA000_0000, 1 << 24), limit=1 << 12)
    table.set_range(0x8000_0000, 1 << 26, owned_by(0))
    config = table.config()
    result, _ = consistent(memory, w.context(virt=False), 0x20_5000 >> 12, own_config=config)
    assert (result.entry["s1_size"], result.entry["size"]) == (PageSize.SIZE_2M, PageSize.SIZE_2M)
    table.set_page(0x8060_5000, owned_by(0, key=3))
    result, _ = consistent(memory, w.context(virt=False), 0x20_5000 >> 12, own_config=config)
    assert result.entry["size"] == PageSize.SIZE_4K and result.entry["key"] == 3


def test_request_address_sign_extends_translated_stage():
    sv39 = Context(s1_mode=S1Mode.SV39)
    assert request_vaddr(sv39, 0x3F_FFFF_FFFF) == (1 << 64) - (1 << 12)
    assert request_vaddr(Context(), 0x20_0000_0000) == 0x20_0000_0000 << 12


def test_non_canonical_walk(world):
    w = build(world, S1Mode.SV39, GMode.BARE)
    result, _ = consistent(w.memory, w.context(virt=False), (VA >> 12) | (1 << 30))
    assert (result.status, result.level, result.g_stage) == (FaultKind.PAGE, 2, 0)


def test_differences_name_the_field(world):
    w = build(world, S1Mode.SV39, GMode.BARE)
    result = walk_result(w.memory, w.context(virt=False), VA >> 12)
    fields = unpack(WALK_RESULT, pack(WALK_RESULT, result.port_fields()))
    assert result.differences(fields) == []
    fields["entry"]["rights"]["write"] ^= 1
    fields["gpa"] ^= 1 << 12
    wrong = result.differences(fields)
    assert len(wrong) == 2 and wrong[0].startswith("gpa") and "rights_write" in wrong[1]
    fields["status"] = FaultKind.PAGE
    assert result.differences(fields)[0].startswith("status")


def test_word_errors_fault_only_that_word(world):
    w = build(world, S1Mode.SV39, GMode.BARE)
    leaf = w.stage1.pte_address(VA, 0)
    version = w.memory.set_word_error(leaf)
    assert w.memory.read_error(leaf) and not w.memory.read_error(leaf + 8)
    assert w.memory.last_error_change(leaf + 8, version) == version
    result, _ = consistent(w.memory, w.context(virt=False), VA >> 12)
    assert (result.status, result.level) == (FaultKind.ACCESS, 0)
    assert translate(w.memory, w.context(virt=False), Request(VA + 0x1000)).fault != FaultKind.ACCESS


def test_walk_cases_agree_with_translation():
    memory, accesses = build_all()
    checked = 0
    for access in accesses:
        vpn = access.request.vaddr >> 12 & ((1 << 38) - 1)
        # The L1 answers requests whose address does not survive the port itself
        if request_vaddr(access.ctx, vpn) != access.request.vaddr & ~0xFFF:
            continue
        ctx = dataclasses.replace(access.ctx, asid=1)
        consistent(memory, ctx, vpn, own_config=OwnConfig())
        checked += 1
    assert checked > 200


# L2 view
def entry(vpn, size=PageSize.SIZE_4K, s1_size=None, **fields):
    values = {name: 0 for name, _ in TLB_ENTRY}
    values.update(vpn=vpn, size=size, s1_size=size if s1_size is None else s1_size, enclave=1,
                  asid=5, g_bare=1, rights={"read": 1, "write": 1, "execute": 1}, owner=1)
    values.update(fields)
    return values


def inval(**fields):
    values = dict(virt=0, g_stage=0, addr_valid=0, vpn=0, asid_valid=0, asid=0, vmid_valid=0,
                  vmid=0)
    values.update(fields)
    return values


CTX = Context(enclave=1, s1_mode=S1Mode.SV39, asid=5)
GUEST = Context(enclave=1, virt=True, s1_mode=S1Mode.SV39, asid=5, g_mode=GMode.SV39X4, vmid=3)


def test_entry_match_at_its_own_size():
    large = entry(0x1234, PageSize.SIZE_2M)
    assert entry_matches(large, 0x1200, CTX) and entry_matches(large, 0x13FF, CTX)
    assert not entry_matches(large, 0x1400, CTX)
    assert not entry_matches(large, 0x1234, dataclasses.replace(CTX, asid=6))
    assert entry_matches(dict(large, is_global=1), 0x1234, dataclasses.replace(CTX, asid=6))
    assert not entry_matches(large, 0x1234, dataclasses.replace(CTX, enclave=2))
    assert not entry_matches(large, 0x1234, dataclasses.replace(CTX, s1_mode=S1Mode.BARE))
    guest = entry(0x1234, virt=1, g_bare=0, vmid=3)
    assert entry_matches(guest, 0x1234, GUEST)
    assert not entry_matches(guest, 0x1234, dataclasses.replace(GUEST, vmid=4))


def test_invalidation_rules():
    fragment = entry(0x1205, PageSize.SIZE_4K, PageSize.SIZE_2M)
    assert inval_covers_entry(fragment, inval(addr_valid=1, vpn=0x13FF))
    assert not inval_covers_entry(fragment, inval(addr_valid=1, vpn=0x1400))
    assert not inval_covers_entry(dict(fragment, is_global=1), inval(asid_valid=1, asid=5))
    assert not inval_covers_entry(fragment, inval(virt=1))
    guest = entry(0x1234, virt=1, vmid=3)
    assert inval_covers_entry(guest, inval(g_stage=1, vmid_valid=1, vmid=3, addr_valid=1, vpn=9))
    assert not inval_covers_entry(guest, inval(g_stage=1, vmid_valid=1, vmid=4))
    assert not inval_covers_entry(fragment, inval(g_stage=1))
    assert inval_covers_entry(guest, inval(virt=1, vmid_valid=1, vmid=3, asid_valid=1, asid=5))


def test_staleness_is_scoped():
    assert inval_covers_context(CTX, inval(asid_valid=1, asid=5, addr_valid=1, vpn=1))
    assert not inval_covers_context(CTX, inval(asid_valid=1, asid=6))
    assert not inval_covers_context(CTX, inval(virt=1))
    assert inval_covers_context(GUEST, inval(g_stage=1, vmid_valid=1, vmid=3))
    assert not inval_covers_context(GUEST, inval(virt=1, vmid_valid=1, vmid=4))
    assert bump_covers_context(CTX, 1) and not bump_covers_context(CTX, 2)
    assert not bump_covers_context(dataclasses.replace(CTX, enclave=0), 0)


def test_view_follows_fills_invalidations_and_bumps():
    view = TlbView()
    mine = entry(0x1234)
    foreign = entry(0x2234, owner=6)
    view.fill(mine)
    view.fill(foreign)
    assert view.candidates(0x1234, CTX) == [mine]
    assert view.check_hit(mine, 0x1234, CTX) is None
    assert "does not match" in view.check_hit(mine, 0x1235, CTX)
    view.invalidate(inval(asid_valid=1, asid=6))
    assert view.check_hit(mine, 0x1234, CTX) is None
    assert bump_covers_entry(foreign, 6) and bump_covers_entry(foreign, 1)
    view.bump(6)
    assert view.check_hit(mine, 0x1234, CTX) is None
    assert "covers it" in view.check_hit(foreign, 0x2234, CTX)
    view.invalidate(inval(addr_valid=1, vpn=0x1234))
    assert view.candidates(0x1234, CTX) == []


def test_miss_queue_merges_and_fills():
    queue = MissQueueView(depth=2)
    first, joined = queue.miss(0x10, CTX, (1, 0))
    assert not joined
    _, joined = queue.miss(0x10, CTX, (0, 1))
    assert joined and first.slots == {(1, 0), (0, 1)}
    assert queue.may_refuse(0x10, CTX) is not None
    queue.miss(0x10, GUEST, (1, 2))
    assert queue.may_refuse(0x11, CTX) is None
    with pytest.raises(ValueError):
        queue.miss(0x11, CTX, (1, 3))
    walk, problem = queue.start(0x10, CTX, 4)
    assert walk is first and problem is None
    other, problem = queue.start(0x10, GUEST, 4)
    assert other is not None and "index 4" in problem
    assert queue.start(0x12, CTX, 5) == (None, "no queued miss asked for vpn 0x12")
    assert queue.complete(4) is first and queue.open_count() == 1
    assert queue.may_refuse(0x11, CTX) is None
    queue.forwarded(first)
    queue.freed()
    assert queue.may_refuse(0x11, CTX) is not None


def test_miss_queue_serves_refused_misses_in_order():
    queue = MissQueueView(depth=2)
    queue.miss(0x10, CTX, (1, 0))
    queue.miss(0x20, CTX, (1, 1))
    for slot, vpn in (((0, 0), 0x30), ((1, 2), 0x30), ((1, 3), 0x40)):
        assert queue.may_refuse(vpn, CTX, slot) is None
        queue.refuse(slot)
    walk, _ = queue.start(0x10, CTX, 0)
    queue.complete(0)
    queue.forwarded(walk)

    # A free place goes to the oldest refused miss, and no other miss may take it
    assert "ahead of slot (0, 0)" in queue.wake((1, 2))
    assert queue.wake((0, 0)) is None
    assert queue.may_refuse(0x50, CTX, (1, 4)) is None
    with pytest.raises(ValueError):
        queue.miss(0x50, CTX, (1, 4))
    assert queue.may_refuse(0x30, CTX, (0, 0)) == "a place is kept for it"
    first, joined = queue.miss(0x30, CTX, (0, 0))
    assert not joined and queue.kept == set()

    # The next woken miss joins that walk and passes its place on
    walk, _ = queue.start(0x20, CTX, 1)
    queue.complete(1)
    queue.forwarded(walk)
    assert queue.wake((1, 2)) is None
    _, joined = queue.miss(0x30, CTX, (1, 2))
    assert joined and queue.kept == set()
    assert queue.wake((1, 3)) is None
    _, joined = queue.miss(0x40, CTX, (1, 3))
    assert not joined and queue.refused == [] and queue.open_count() == 2


def test_nested_packing_round_trip():
    value = {"index": 5, "result": {"status": 2, "gpa": 0x3_FFFF_FFFF_F000,
                                    "entry": entry(0x12345, rights={"read": 1, "write": 0,
                                                                    "execute": 1})}}
    word = pack(WALK_RESP, value)
    back = unpack(WALK_RESP, word)
    assert back["index"] == 5 and back["result"]["gpa"] == 0x3_FFFF_FFFF_F000
    assert back["result"]["entry"]["rights"] == {"read": 1, "write": 0, "execute": 1}
    assert pack(WALK_RESP, back) == word
    assert pack(WALK_RESP, index=5, result=pack(WALK_RESULT, value["result"])) == word
