"""Ownership table rows, table-page checks, key index and installed size."""

import pytest

from . import (FREE, Access, Allocator, Cause, CheckKind, GMode, Granule, OwnConfig, OwnEntry,
               OwnershipTable, OwnState, PageSize, Request, S1Mode, own_lookup, owned_by, rights,
               table_ok, translate)

DATA = 0x9000_0000
OWN_POOL = 0x9F00_0000
LIMIT = 0x800


def setup(world, s1_mode=S1Mode.SV39, g_mode=GMode.BARE, tables_owner=0):
    w = world(s1_mode, g_mode)
    w.own = OwnershipTable(w.memory, Allocator(OWN_POOL, 1 << 20), LIMIT)
    w.own.set_range(0x8000_0000, 1 << 26, owned_by(tables_owner))
    w.config = w.own.config()
    return w


def run(w, ctx, va, access=Access.LOAD, config=None):
    return translate(w.memory, ctx, Request(va, access), config or w.config)


# Access rules, one row of the rights table each
@pytest.mark.parametrize("entry, requester, read, write, execute", [
    (FREE, 0, False, False, False),
    (FREE, 5, False, False, False),
    (owned_by(5, 9), 5, True, True, True),
    (owned_by(5, 9), 6, False, False, False),
    (owned_by(5, 9), 0, False, False, False),
    (owned_by(5, 9, OwnState.SHARED_READ), 5, True, True, True),
    (owned_by(5, 9, OwnState.SHARED_READ), 6, True, False, False),
    (owned_by(5, 9, OwnState.SHARED_READ), 0, True, False, False),
    (owned_by(5, 9, OwnState.SHARED_WRITE), 5, True, True, True),
    (owned_by(5, 9, OwnState.SHARED_WRITE), 6, True, True, False),
    (owned_by(0, 0, OwnState.SHARED_WRITE), 7, True, True, False),
    (owned_by(5, 9, OwnState.RSVD), 5, True, True, True),
    (owned_by(5, 9, OwnState.RSVD), 6, False, False, False),
])
def test_rights_table(entry, requester, read, write, execute):
    granted = rights(entry, requester)
    assert (granted.read, granted.write, granted.execute) == (read, write, execute)


@pytest.mark.parametrize("entry, kind, requester, ok", [
    (owned_by(5), CheckKind.S1_TABLE, 5, True),
    (owned_by(5, 3, OwnState.SHARED_READ), CheckKind.S1_TABLE, 5, True),
    (owned_by(5, 3, OwnState.SHARED_WRITE), CheckKind.S1_TABLE, 5, True),
    (owned_by(0), CheckKind.S1_TABLE, 5, False),
    (owned_by(0), CheckKind.S1_TABLE, 0, True),
    (owned_by(0), CheckKind.G_TABLE, 5, True),
    (owned_by(5), CheckKind.G_TABLE, 5, False),
    (owned_by(0, 0, OwnState.SHARED_READ), CheckKind.G_TABLE, 9, True),
    (FREE, CheckKind.G_TABLE, 0, False),
    (FREE, CheckKind.S1_TABLE, 0, False),
])
def test_table_rule(entry, kind, requester, ok):
    assert table_ok(entry, kind, requester) == ok


def test_page_entry_layout():
    entry = OwnEntry(True, 0x2A, OwnState.SHARED_WRITE, 0x15)
    assert entry.encode() == 0x8000 | 0x2A << 9 | 2 << 7 | 0x15
    assert OwnEntry.decode(0xD4D5) == OwnEntry(True, 0x2A, OwnState.SHARED_READ, 0x15, 1)


# Lookups by descriptor kind
def test_lookup_kinds(world):
    w = setup(world)
    own = w.own
    own.set_uniform(DATA >> 21, owned_by(3, 7))
    answer = own_lookup(w.memory, w.config, DATA + 0x1F_F000)
    assert answer.entry == owned_by(3, 7) and answer.granule == Granule.SIZE_2M
    assert answer.reads == (OWN_POOL + 8 * (DATA >> 21),)

    own.set_page(DATA + 0x5000, owned_by(4, 8, OwnState.SHARED_READ))
    answer = own_lookup(w.memory, w.config, DATA + 0x5ABC)
    assert answer.entry == owned_by(4, 8, OwnState.SHARED_READ)
    assert answer.granule == Granule.SIZE_4K
    table = own.tables[DATA >> 21]
    assert w.memory.read64(OWN_POOL + 8 * (DATA >> 21)) == table | 2
    assert w.memory.read16(table + 10) == owned_by(4, 8, OwnState.SHARED_READ).encode()
    assert own_lookup(w.memory, w.config, DATA + 0x4000).entry == owned_by(3, 7)

    own.set_invalid(DATA >> 21)
    answer = own_lookup(w.memory, w.config, DATA)
    assert not answer.entry.owned and answer.granule == Granule.SIZE_2M

    own.set_descriptor(DATA >> 21, 3)
    assert not own_lookup(w.memory, w.config, DATA).entry.owned


def test_lookup_limit_and_disable(world):
    w = setup(world)
    w.own.set_uniform(LIMIT - 1, owned_by(2))
    assert own_lookup(w.memory, w.config, (LIMIT - 1) << 21).entry.owned
    assert not own_lookup(w.memory, w.config, LIMIT << 21).entry.owned
    disabled = OwnConfig(False, w.own.base, LIMIT)
    answer = own_lookup(w.memory, disabled, LIMIT << 21)
    assert answer.entry == owned_by(0, 0) and answer.granule == Granule.ANY and not answer.reads


def test_lookup_read_errors(world):
    w = setup(world)
    w.own.set_page(DATA, owned_by(0))
    w.memory.set_error(w.own.tables[DATA >> 21])
    answer = own_lookup(w.memory, w.config, DATA)
    assert answer.error and not answer.entry.owned
    w.memory.set_error(w.own.descriptor_address(DATA >> 21))
    answer = own_lookup(w.memory, w.config, DATA)
    assert answer.error and answer.granule == Granule.SIZE_2M


# Data-page checks inside walks
@pytest.mark.parametrize("state, requester, access, cause", [
    (OwnState.PRIVATE, 5, Access.STORE, None),
    (OwnState.PRIVATE, 6, Access.LOAD, Cause.LOAD_ACCESS),
    (OwnState.SHARED_READ, 6, Access.LOAD, None),
    (OwnState.SHARED_READ, 6, Access.STORE, Cause.STORE_ACCESS),
    (OwnState.SHARED_READ, 6, Access.AMO, Cause.STORE_ACCESS),
    (OwnState.SHARED_WRITE, 6, Access.STORE, None),
    (OwnState.SHARED_WRITE, 6, Access.EXEC, Cause.FETCH_ACCESS),
])
def test_data_page(world, state, requester, access, cause):
    w = setup(world, tables_owner=requester)
    w.stage1.map(0x1000, DATA, PageSize.SIZE_4K, "rwx")
    w.own.set_page(DATA, owned_by(5, 33, state))
    result = run(w, w.context(enclave=requester), 0x1010, access)
    if cause is None:
        assert result.ok and result.paddr == DATA | 0x10
        assert result.key == 33 and result.owner == 5
    else:
        assert result.fault.name == "ACCESS" and result.cause == cause
        assert result.stage == "own" and result.owner == 5


def test_page_fault_before_ownership(world):
    w = setup(world, tables_owner=6)
    w.stage1.map(0x1000, DATA, PageSize.SIZE_4K, "r")
    w.own.set_page(DATA, owned_by(5))
    assert run(w, w.context(enclave=6), 0x1000, Access.STORE).cause == Cause.STORE_PAGE


def test_key_comes_from_ownership(world):
    w = setup(world)
    w.stage1.map(0x1000, DATA, PageSize.SIZE_4K, "rw", rsw=3)
    w.own.set_page(DATA, owned_by(0, 0x2C))
    assert run(w, w.context(), 0x1000).key == 0x2C


@pytest.mark.parametrize("tables_owner, requester, ok", [(5, 5, True), (0, 5, False), (6, 5, False)])
def test_stage1_table_pages(world, tables_owner, requester, ok):
    w = setup(world, S1Mode.SV48, tables_owner=tables_owner)
    w.stage1.map(0x1000, DATA, PageSize.SIZE_4K, "rwx")
    w.own.set_page(DATA, owned_by(requester))
    result = run(w, w.context(enclave=requester), 0x1000, Access.EXEC)
    if ok:
        assert result.ok
    else:
        assert result.cause == Cause.FETCH_ACCESS and result.level == 3


def test_gstage_table_pages_owned_by_host(world):
    w = setup(world, S1Mode.SV39, GMode.SV39X4)
    w.stage1.map(0x1000, 0x2000, PageSize.SIZE_4K, "rw")
    w.gstage.map(0x2000, DATA, PageSize.SIZE_4K, "rw", user=True)
    w.own.set_page(DATA, owned_by(5))
    vs_pages = {w.gstage.lookup(table) for table in w.stage1.tables}
    for page in vs_pages:
        w.own.set_page(page, owned_by(5))
    ctx = w.context(enclave=5)
    assert run(w, ctx, 0x1000).ok

    w.own.set_page(w.gstage.root, owned_by(5))
    result = run(w, ctx, 0x1000)
    assert result.cause == Cause.LOAD_ACCESS and result.stage == "g" and result.implicit


def test_vs_table_page_denied(world):
    w = setup(world, S1Mode.SV39, GMode.SV39X4)
    w.stage1.map(0x1000, 0x2000, PageSize.SIZE_4K, "rw")
    w.gstage.map(0x2000, DATA, PageSize.SIZE_4K, "rw", user=True)
    w.own.set_page(DATA, owned_by(5))
    result = run(w, w.context(enclave=5), 0x1000, Access.STORE)
    assert result.cause == Cause.STORE_ACCESS and result.stage == "s1" and result.level == 2


def test_disabled_checking(world):
    w = setup(world, tables_owner=5)
    w.stage1.map(0x1000, DATA, PageSize.SIZE_4K, "rw")
    disabled = OwnConfig()
    result = run(w, w.context(enclave=0), 0x1000, Access.STORE, disabled)
    assert result.ok and result.key == 0 and result.owner == 0
    result = run(w, w.context(enclave=5), 0x1000, Access.LOAD, disabled)
    assert result.cause == Cause.LOAD_ACCESS


# Installed size: stage-1 leaf, G-stage leaf and ownership granule
@pytest.mark.parametrize("region, size", [("uniform", PageSize.SIZE_2M),
                                          ("table", PageSize.SIZE_4K),
                                          ("disabled", PageSize.SIZE_1G)])
def test_installed_size(world, region, size):
    w = setup(world)
    w.stage1.map(0x4000_0000, 0xC000_0000, PageSize.SIZE_1G, "rw")
    config = w.config
    if region == "uniform":
        w.own.set_uniform(0xC020_0000 >> 21, owned_by(0, 4))
    elif region == "table":
        w.own.set_page(0xC020_1000, owned_by(0, 4))
    else:
        config = OwnConfig()
    result = run(w, w.context(), 0x4020_1234, Access.LOAD, config)
    assert result.ok and result.paddr == 0xC020_1234
    assert result.size == size and result.s1_size == PageSize.SIZE_1G


def test_napot_over_table_region(world):
    w = setup(world)
    w.stage1.map(0x10000, DATA + 0x10000, PageSize.SIZE_64K, "rw")
    for page in range(16):
        w.own.set_page(DATA + 0x10000 + page * 0x1000, owned_by(0, page))
    result = run(w, w.context(), 0x1_7008)
    assert result.ok and result.key == 7 and result.size == PageSize.SIZE_4K
