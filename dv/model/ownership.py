"""Ownership table: page entries, region descriptors, lookups and the access rules."""

from dataclasses import dataclass

from .constants import PA_MASK, CheckKind, Granule, OwnState, RegionKind

REGION_SHIFT = 21
REGION_PAGES = 512
DESCRIPTOR_TABLE_MASK = PA_MASK & ~0xFFF


@dataclass(frozen=True)
class OwnEntry:
    """16-bit page entry: [15] owned, [14:9] owner, [8:7] state, [6] reserved, [5:0] key."""
    owned: bool = False
    owner: int = 0
    state: OwnState = OwnState.PRIVATE
    key: int = 0
    reserved: int = 0

    def encode(self):
        return ((int(self.owned) << 15) | ((self.owner & 0x3F) << 9) | ((int(self.state) & 3) << 7)
                | ((self.reserved & 1) << 6) | (self.key & 0x3F))

    @classmethod
    def decode(cls, value):
        return cls(bool(value >> 15 & 1), value >> 9 & 0x3F, OwnState(value >> 7 & 3),
                   value & 0x3F, value >> 6 & 1)

    def __str__(self):
        if not self.owned:
            return "free"
        return f"owner {self.owner} {self.state.name.lower()} key {self.key}"


FREE = OwnEntry()
HOST_PRIVATE = OwnEntry(True, 0, OwnState.PRIVATE, 0)


def owned_by(owner, key=0, state=OwnState.PRIVATE):
    return OwnEntry(True, owner, OwnState(state), key)


@dataclass(frozen=True)
class Rights:
    read: bool = False
    write: bool = False
    execute: bool = False


def rights(entry, requester):
    """Rights of a requester on a page, from its ownership entry."""
    if not entry.owned:
        return Rights()
    if entry.owner == requester:
        return Rights(True, True, True)
    if entry.state == OwnState.SHARED_READ:
        return Rights(True, False, False)
    if entry.state == OwnState.SHARED_WRITE:
        return Rights(True, True, False)
    return Rights()


def table_ok(entry, kind, requester):
    """A table page passes when the enclave the table kind needs owns it, in any state."""
    needed = 0 if kind == CheckKind.G_TABLE else requester
    return entry.owned and entry.state != OwnState.RSVD and entry.owner == needed


@dataclass(frozen=True)
class OwnConfig:
    enable: bool = False
    base: int = 0
    limit: int = 0


@dataclass(frozen=True)
class OwnAnswer:
    entry: OwnEntry
    granule: Granule
    error: bool = False
    reads: tuple = ()


def own_lookup(memory, config, pa, version=None):
    """Ownership entry of the page holding pa, with the granule it covers and the words read."""
    if not config.enable:
        return OwnAnswer(HOST_PRIVATE, Granule.ANY)
    region = (pa & PA_MASK) >> REGION_SHIFT
    if region >= config.limit:
        return OwnAnswer(FREE, Granule.SIZE_2M)
    descriptor_address = (config.base + region * 8) & PA_MASK
    reads = (descriptor_address,)
    if memory.read_error(descriptor_address, version):
        return OwnAnswer(FREE, Granule.SIZE_2M, True, reads)
    descriptor = memory.read64(descriptor_address, version)
    kind = RegionKind(descriptor & 3)
    if kind == RegionKind.UNIFORM:
        return OwnAnswer(OwnEntry.decode(descriptor >> 16 & 0xFFFF), Granule.SIZE_2M, False, reads)
    if kind != RegionKind.TABLE:
        return OwnAnswer(FREE, Granule.SIZE_2M, False, reads)
    page = (pa >> 12) & (REGION_PAGES - 1)
    entry_address = (descriptor & DESCRIPTOR_TABLE_MASK) + 2 * page
    reads = reads + (entry_address & ~7,)
    if memory.read_error(entry_address, version):
        return OwnAnswer(FREE, Granule.SIZE_4K, True, reads)
    return OwnAnswer(OwnEntry.decode(memory.read16(entry_address, version)), Granule.SIZE_4K,
                     False, reads)


class OwnershipTable:
    """Builder of the two-level ownership table in the model's memory.

    Regions start invalid (every page free). set_page turns a uniform or
    invalid region into a table region whose 512 entries keep the old value,
    so the other pages of the region are unchanged.
    """

    def __init__(self, memory, allocator, limit, base=None):
        self.memory = memory
        self.allocator = allocator
        self.limit = limit
        self.base = base if base is not None else allocator.alloc(max(8 * limit, 8), 4096)
        self.tables = {}

    def config(self, enable=True):
        return OwnConfig(enable, self.base, self.limit)

    def descriptor_address(self, region):
        return self.base + 8 * region

    def region_of(self, pa):
        return (pa & PA_MASK) >> REGION_SHIFT

    def set_invalid(self, region):
        self.tables.pop(region, None)
        return self.memory.write64(self.descriptor_address(region), int(RegionKind.INVALID))

    def set_uniform(self, region, entry):
        self.tables.pop(region, None)
        return self.memory.write64(self.descriptor_address(region),
                                   int(RegionKind.UNIFORM) | entry.encode() << 16)

    def set_descriptor(self, region, value):
        """Raw descriptor write, for malformed descriptors."""
        return self.memory.write64(self.descriptor_address(region), value)

    def set_table(self, region, fill=FREE, table=None):
        if table is None:
            table = self.tables.get(region) or self.allocator.alloc(4096)
        self.tables[region] = table
        word = fill.encode() * 0x0001_0001_0001_0001
        for offset in range(0, 1024, 8):
            self.memory.write64(table + offset, word)
        return self.memory.write64(self.descriptor_address(region),
                                   int(RegionKind.TABLE) | (table & DESCRIPTOR_TABLE_MASK))

    def entry(self, pa):
        return own_lookup(self.memory, self.config(), pa).entry

    def set_page(self, pa, entry):
        region = self.region_of(pa)
        if region >= self.limit:
            raise ValueError(f"page {pa:#x} is beyond the table limit")
        if region not in self.tables:
            self.set_table(region, fill=self.entry(pa))
        return self.memory.write16(self.tables[region] + 2 * ((pa >> 12) & 511), entry.encode())

    def set_range(self, pa, size, entry):
        """Give every page of [pa, pa+size) the entry, with uniform regions where whole."""
        end = pa + size
        while pa < end:
            region_base = pa & ~((1 << REGION_SHIFT) - 1)
            if pa == region_base and end - pa >= 1 << REGION_SHIFT:
                self.set_uniform(self.region_of(pa), entry)
                pa += 1 << REGION_SHIFT
            else:
                self.set_page(pa, entry)
                pa += 4096

    def page_entry_address(self, pa):
        region = self.region_of(pa)
        return self.tables[region] + 2 * ((pa >> 12) & 511)
