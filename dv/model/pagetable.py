"""Page-table builder for Sv39, Sv48, Sv39x4 and Sv48x4 on the model's memory."""

from .constants import (LEVEL_SIZE, PAGE_BYTES, PAGE_SIZE, PTE_A, PTE_D, PTE_G, PTE_N,
                        PTE_PBMT_SHIFT, PTE_PPN_MASK, PTE_PPN_SHIFT, PTE_R,
                        PTE_RESERVED_SHIFT, PTE_U, PTE_V, PTE_W, PTE_X, GMode, PageSize,
                        S1Mode)

# levels, root table bytes, extra root index bits
MODES = {
    "sv39": (3, 1 << 12, 0),
    "sv48": (4, 1 << 12, 0),
    "sv39x4": (3, 1 << 14, 2),
    "sv48x4": (4, 1 << 14, 2),
}

# Keyed by type as well, because the S1Mode and GMode values overlap
MODE_NAMES = {
    (S1Mode, S1Mode.SV39): "sv39",
    (S1Mode, S1Mode.SV48): "sv48",
    (GMode, GMode.SV39X4): "sv39x4",
    (GMode, GMode.SV48X4): "sv48x4",
}

SIZE_LEVEL = {size: level for level, size in LEVEL_SIZE.items()}


def make_pte(ppn=0, *, v=True, r=False, w=False, x=False, u=False, g=False, a=False,
             d=False, rsw=0, pbmt=0, n=False, reserved=0):
    """PTE word from its fields; every field can be set to any value, legal or not."""
    pte = (ppn & PTE_PPN_MASK) << PTE_PPN_SHIFT
    pte |= PTE_V if v else 0
    pte |= PTE_R if r else 0
    pte |= PTE_W if w else 0
    pte |= PTE_X if x else 0
    pte |= PTE_U if u else 0
    pte |= PTE_G if g else 0
    pte |= PTE_A if a else 0
    pte |= PTE_D if d else 0
    pte |= (rsw & 3) << 8
    pte |= (reserved & 0x7F) << PTE_RESERVED_SHIFT
    pte |= (pbmt & 3) << PTE_PBMT_SHIFT
    pte |= PTE_N if n else 0
    return pte


def leaf_pte(pa, perms="rwx", *, user=False, glob=False, accessed=True, dirty=True, pbmt=0,
             napot=False, **extra):
    """Leaf PTE mapping the page at pa with permissions given as a subset of 'rwx'."""
    ppn = pa >> 12
    if napot:
        ppn = (ppn & ~0xF) | 0x8
    return make_pte(ppn, r="r" in perms, w="w" in perms, x="x" in perms, u=user, g=glob,
                    a=accessed, d=dirty, pbmt=pbmt, n=napot, **extra)


def table_pte(address, **extra):
    """Non-leaf PTE pointing to the table at address."""
    return make_pte(address >> 12, **extra)


def pte_fields(pte):
    return {
        "v": bool(pte & PTE_V), "r": bool(pte & PTE_R), "w": bool(pte & PTE_W),
        "x": bool(pte & PTE_X), "u": bool(pte & PTE_U), "g": bool(pte & PTE_G),
        "a": bool(pte & PTE_A), "d": bool(pte & PTE_D),
        "ppn": (pte >> PTE_PPN_SHIFT) & PTE_PPN_MASK,
        "reserved": (pte >> PTE_RESERVED_SHIFT) & 0x7F,
        "pbmt": (pte >> PTE_PBMT_SHIFT) & 3, "n": bool(pte & PTE_N),
    }


class HostSpace:
    """Table space addressed by host physical address."""

    def __init__(self, memory, allocator):
        self.memory = memory
        self.allocator = allocator

    def read64(self, address):
        return self.memory.read64(address)

    def write64(self, address, value):
        return self.memory.write64(address, value)

    def host_address(self, address):
        return address

    def alloc_table(self, size=PAGE_SIZE):
        return self.allocator.alloc(size, size)


class GuestSpace:
    """Table space addressed by guest physical address through a G-stage table.

    Each table page that it hands out is backed by a host page and mapped in
    the G-stage as a readable and writable user page with A and D set, which
    is what an implicit read of a VS-stage table needs.
    """

    def __init__(self, gstage, host_allocator, guest_allocator):
        self.gstage = gstage
        self.memory = gstage.space.memory
        self.host_allocator = host_allocator
        self.guest_allocator = guest_allocator
        self.backing = {}

    def host_address(self, address):
        return self.gstage.lookup(address)

    def read64(self, address):
        return self.memory.read64(self.host_address(address))

    def write64(self, address, value):
        return self.memory.write64(self.host_address(address), value)

    def alloc_table(self, size=PAGE_SIZE):
        gpa = self.guest_allocator.alloc(size, size)
        for offset in range(0, size, PAGE_SIZE):
            pa = self.host_allocator.alloc(PAGE_SIZE)
            self.backing[gpa + offset] = pa
            self.gstage.map(gpa + offset, pa, perms="rw", user=True)
        return gpa


class PageTable:
    """One radix table (stage 1 or G-stage) that maps pages of every size.

    Addresses of table pages are in the table's own space: host physical for
    a G-stage table or a non-virtualized stage-1 table, guest physical for a
    VS-stage table built through a GuestSpace.
    """

    def __init__(self, space, mode, root=None):
        if not isinstance(mode, str):
            mode = MODE_NAMES[(type(mode), mode)]
        self.space = space
        self.mode = mode
        self.levels, self.root_bytes, self.root_extra = MODES[mode]
        self.root = root if root is not None else space.alloc_table(self.root_bytes)
        self.tables = {self.root}

    @property
    def root_ppn(self):
        return self.root >> 12

    @property
    def is_gstage(self):
        return self.root_extra != 0

    def index(self, address, level):
        bits = 9 + (self.root_extra if level == self.levels - 1 else 0)
        return (address >> (12 + 9 * level)) & ((1 << bits) - 1)

    def pte_address(self, address, level, create=True, table_flags=None):
        """Address of the PTE for address at level, making the tables above it as needed."""
        table = self.root
        for current in range(self.levels - 1, level, -1):
            entry = table + 8 * self.index(address, current)
            pte = self.space.read64(entry)
            fields = pte_fields(pte)
            if fields["v"] and not (fields["r"] or fields["x"]):
                table = fields["ppn"] << 12
                continue
            if not create:
                return None
            table = self.space.alloc_table()
            self.tables.add(table)
            self.space.write64(entry, table_pte(table, **(table_flags or {})))
        return table + 8 * self.index(address, level)

    def set_pte(self, address, level, value):
        return self.space.write64(self.pte_address(address, level), value)

    def get_pte(self, address, level):
        entry = self.pte_address(address, level, create=False)
        return None if entry is None else self.space.read64(entry)

    def host_pages(self):
        """Host pages that hold this table's own table pages, as allocated."""
        backing = getattr(self.space, "backing", None)
        pages = set()
        for table in self.tables:
            size = self.root_bytes if table == self.root else PAGE_SIZE
            for offset in range(0, size, PAGE_SIZE):
                page = table + offset
                pages.add(backing[page] if backing is not None else page)
        return pages

    def host_pte_address(self, address, level):
        return self.space.host_address(self.pte_address(address, level))

    def map(self, va, pa, size=PageSize.SIZE_4K, perms="rwx", **fields):
        """Map the page of the given size at va to pa; returns the leaf PTE value."""
        size = PageSize(size)
        span = PAGE_BYTES[size]
        if va % span or pa % span:
            raise ValueError(f"{size.name} mapping {va:#x} -> {pa:#x} is not aligned")
        if size == PageSize.SIZE_64K:
            pte = leaf_pte(pa, perms, napot=True, **fields)
            for page in range(16):
                self.set_pte(va + page * PAGE_SIZE, 0, pte)
            return pte
        level = SIZE_LEVEL[size]
        if level >= self.levels:
            raise ValueError(f"{size.name} pages do not exist in {self.mode}")
        pte = leaf_pte(pa, perms, **fields)
        self.set_pte(va, level, pte)
        return pte

    def unmap(self, va, size=PageSize.SIZE_4K):
        size = PageSize(size)
        if size == PageSize.SIZE_64K:
            for page in range(16):
                self.set_pte(va + page * PAGE_SIZE, 0, 0)
        else:
            self.set_pte(va, SIZE_LEVEL[size], 0)

    def lookup(self, address):
        """Software translation that ignores permissions, for the builder's own use."""
        table = self.root
        for level in range(self.levels - 1, -1, -1):
            pte = self.space.read64(table + 8 * self.index(address, level))
            fields = pte_fields(pte)
            if not fields["v"]:
                raise KeyError(f"{address:#x} is not mapped in {self.mode} at {self.root:#x}")
            if fields["r"] or fields["x"]:
                span = 1 << (12 + 9 * level)
                return ((fields["ppn"] << 12) & ~(span - 1)) | (address & (span - 1))
            table = fields["ppn"] << 12
        raise KeyError(f"{address:#x} has no leaf in {self.mode}")

