"""Two-stage page-table walk model, written from the RISC-V privileged specification."""

from dataclasses import dataclass, field

# Modes, sizes and codes as the package numbers them
S1_BARE, S1_SV39, S1_SV48 = 0, 1, 2
G_BARE, G_SV39X4, G_SV48X4 = 0, 1, 2
SIZE_4K, SIZE_64K, SIZE_2M, SIZE_1G, SIZE_512G = range(5)
SIZE_NAMES = ["4K", "64K", "2M", "1G", "512G"]
WALK_LEAF, WALK_PAGE_FAULT, WALK_GUEST_FAULT, WALK_ACCESS_FAULT = range(4)
STATUS_NAMES = ["leaf", "page fault", "guest-page fault", "access fault"]
CHECK_DATA, CHECK_S1_TABLE, CHECK_G_TABLE = range(3)
ACCESS_LOAD, ACCESS_STORE, ACCESS_AMO, ACCESS_EXEC = range(4)
ACCESS_NAMES = ["load", "store", "AMO", "fetch"]
GRANULE_4K, GRANULE_2M, GRANULE_ANY = range(3)
STATE_PRIVATE, STATE_SHARED_READ, STATE_SHARED_WRITE, STATE_RSVD = range(4)
PBMT_PMA, PBMT_NC, PBMT_IO, PBMT_RSVD = range(4)

PA_BITS = 40
PPN_BITS = PA_BITS - 12

# PTE fields
PTE_V, PTE_R, PTE_W, PTE_X, PTE_U, PTE_G, PTE_A, PTE_D = (1 << i for i in range(8))
PTE_N = 1 << 63


def pte_ppn(pte):
    return (pte >> 10) & ((1 << 44) - 1)


def pte_pbmt(pte):
    return (pte >> 61) & 3


def make_pte(ppn, flags, pbmt=0, napot=False, reserved=0):
    return ((PTE_N if napot else 0) | (pbmt << 61) | (reserved << 54) | (ppn << 10) | flags) & ((1 << 64) - 1)


def size_pages(size):
    return [1, 16, 1 << 9, 1 << 18, 1 << 27][size]


def level_size(level):
    return [SIZE_4K, SIZE_2M, SIZE_1G, SIZE_512G][level]


@dataclass
class Context:
    enclave: int = 1
    virt: int = 0
    priv: int = 1
    s1_mode: int = S1_SV39
    asid: int = 0
    s1_root: int = 0
    g_mode: int = G_BARE
    vmid: int = 0
    g_root: int = 0
    sum: int = 0
    mxr_s1: int = 0
    mxr_g: int = 0
    pbmte_s1: int = 1
    pbmte_g: int = 1


@dataclass
class OwnEntry:
    owned: int = 1
    owner: int = 0
    state: int = STATE_PRIVATE
    key: int = 0


@dataclass
class Result:
    status: int = WALK_LEAF
    implicit: int = 0
    own_denied: int = 0
    g_stage: int = 0
    level: int = 0
    gpa: int = 0
    table_ppn: int = 0
    s1_leaf: int = 1
    g_leaf: int = 1
    entry: dict = field(default_factory=dict)


class Fault(Exception):
    def __init__(self, status, g_stage, level, gpa=0, implicit=0, own_denied=0, table_ppn=0, own=None):
        super().__init__(STATUS_NAMES[status])
        self.result = Result(status=status, implicit=implicit, own_denied=own_denied, g_stage=g_stage,
                             level=level, gpa=gpa, table_ppn=table_ppn)
        # Entry of a denied table page, which the violation log reports
        self.own = own


def own_rights(entry, requester):
    if not entry.owned:
        return (0, 0, 0)
    if entry.owner == requester:
        return (1, 1, 1)
    if entry.state == STATE_SHARED_READ:
        return (1, 0, 0)
    if entry.state == STATE_SHARED_WRITE:
        return (1, 1, 0)
    return (0, 0, 0)


def own_table_ok(entry, kind, requester, error):
    needed = 0 if kind == CHECK_G_TABLE else requester
    return not error and entry.owned and entry.state != STATE_RSVD and entry.owner == needed


def s1_permits(s1, access, hlvx, ctx):
    """Stage-1 leaf permission of one access (Svade: a store to a page with D clear faults)."""
    if access == ACCESS_EXEC:
        allowed = s1["execute"]
    elif access == ACCESS_LOAD:
        allowed = s1["execute"] if hlvx else s1["read"] or (ctx.mxr_s1 and s1["execute"])
    else:
        allowed = s1["write"] and s1["dirty"]
    if ctx.priv == 0:
        allowed = allowed and s1["user"]
    elif s1["user"]:
        allowed = allowed and ctx.sum and access != ACCESS_EXEC
    return bool(allowed)


def g_permits(g, access, hlvx, ctx):
    """G-stage leaf permission of one access; every guest access counts as a user access."""
    if access == ACCESS_EXEC:
        return bool(g["execute"])
    if access == ACCESS_LOAD:
        return bool(g["execute"] if hlvx else g["read"] or (ctx.mxr_g and g["execute"]))
    return bool(g["write"] and g["dirty"])


def data_permits(rights, access):
    return bool(rights[{ACCESS_EXEC: 2, ACCESS_LOAD: 0}.get(access, 1)])


def result_check(result, access, hlvx, ctx):
    """How an L1 answers one waiting request from a walk result (dict as the port carries it)."""
    entry = result["entry"]
    s1 = dict(read=entry["s1_read"], write=entry["s1_write"], execute=entry["s1_execute"],
              user=entry["s1_user"], dirty=entry["s1_dirty"])
    g = dict(read=entry["g_read"], write=entry["g_write"], execute=entry["g_execute"],
             dirty=entry["g_dirty"])
    s1_ok = entry["s1_bare"] or s1_permits(s1, access, hlvx, ctx)
    g_ok = entry["g_bare"] or g_permits(g, access, hlvx, ctx)
    if result["status"] == WALK_LEAF:
        rights = (entry["rights_read"], entry["rights_write"], entry["rights_execute"])
        if not s1_ok:
            return WALK_PAGE_FAULT
        if not g_ok:
            return WALK_GUEST_FAULT
        return WALK_LEAF if data_permits(rights, access) else WALK_ACCESS_FAULT
    if result["s1_leaf"] and not s1_ok:
        return WALK_PAGE_FAULT
    if result["g_leaf"] and not g_ok:
        return WALK_GUEST_FAULT
    return result["status"]


def decode_reserved(pte, level, g_stage, pbmte):
    """True when the PTE is invalid or uses a reserved encoding at this level."""
    v, r, w, x = pte & PTE_V, pte & PTE_R, pte & PTE_W, pte & PTE_X
    reserved = (pte >> 54) & 0x7F
    pbmt = pte_pbmt(pte)
    napot = pte & PTE_N
    if not v or (w and not r) or reserved or (pbmt and not pbmte):
        return True
    leaf = r or x
    if not leaf:
        # non-leaf: A, D, U, N and PBMT are reserved, and level 0 cannot point further
        return bool(pte & (PTE_A | PTE_D | PTE_U) or napot or pbmt or level == 0)
    if pbmt == PBMT_RSVD or not pte & PTE_A:
        return True
    if g_stage and not pte & PTE_U:
        return True
    ppn = pte_ppn(pte)
    if level > 0 and ppn & ((1 << (9 * level)) - 1):
        return True
    if napot and (level != 0 or ppn & 0xF != 0x8):
        return True
    return False


class WalkModel:
    """Walks the page tables in `memory` (host address -> 64-bit word) for one request.

    `own` answers ownership lookups: own(ppn) -> (OwnEntry, granule, error).
    `read_error(addr)` tells which PTE reads return an error.
    Without an access type the walk is the walker's, independent of the access. With one, each
    leaf's permissions are checked as soon as the leaf is found, in the order of the privileged
    specification, and the status is the answer that request must get.
    """

    def __init__(self, memory, own, read_error=lambda addr: False):
        self.memory = memory
        self.own = own
        self.read_error = read_error

    def read_pte(self, addr):
        return self.memory.get(addr, 0)

    # G-stage translation of one guest physical address
    def g_translate(self, ctx, gpa, implicit, progress=None, access=None, hlvx=0):
        top = 3 if ctx.g_mode == G_SV48X4 else 2
        gpa_bits = 50 if ctx.g_mode == G_SV48X4 else 41
        if gpa >> gpa_bits:
            raise Fault(WALK_GUEST_FAULT, 1, top, gpa=gpa & ((1 << 50) - 1), implicit=implicit)
        table = ctx.g_root & ~3
        level = top
        while True:
            index_bits = 11 if level == top else 9
            index = (gpa >> (12 + 9 * level)) & ((1 << index_bits) - 1)
            addr = table * 4096 + index * 8
            table_ppn = (addr >> 12) & ((1 << PPN_BITS) - 1)
            if addr >> PA_BITS:
                raise Fault(WALK_ACCESS_FAULT, 1, level, gpa=gpa, implicit=implicit, table_ppn=table_ppn)
            entry, _, error = self.own(addr >> 12)
            if not own_table_ok(entry, CHECK_G_TABLE, ctx.enclave, error):
                raise Fault(WALK_ACCESS_FAULT, 1, level, gpa=gpa, implicit=implicit, own_denied=1,
                            table_ppn=table_ppn, own=entry)
            if self.read_error(addr):
                raise Fault(WALK_ACCESS_FAULT, 1, level, gpa=gpa, implicit=implicit, table_ppn=table_ppn)
            pte = self.read_pte(addr)
            if decode_reserved(pte, level, True, ctx.pbmte_g):
                raise Fault(WALK_GUEST_FAULT, 1, level, gpa=gpa, implicit=implicit)
            if not pte & (PTE_R | PTE_X):
                level -= 1
                table = pte_ppn(pte)
                if table >> PPN_BITS:
                    raise Fault(WALK_ACCESS_FAULT, 1, level, gpa=gpa, implicit=implicit,
                                table_ppn=table & ((1 << PPN_BITS) - 1))
                continue
            # VS-stage table reads are implicit loads at the G-stage, which MXR does not cover
            if implicit and not pte & PTE_R:
                raise Fault(WALK_GUEST_FAULT, 1, level, gpa=gpa, implicit=implicit)
            low = 9 * level if level else (4 if pte & PTE_N else 0)
            ppn = (pte_ppn(pte) & ~((1 << low) - 1)) | ((gpa >> 12) & ((1 << low) - 1))
            size = SIZE_64K if (level == 0 and pte & PTE_N) else level_size(level)
            leaf = dict(ppn=ppn, size=size, read=int(bool(pte & PTE_R)), write=int(bool(pte & PTE_W)),
                        execute=int(bool(pte & PTE_X)), dirty=int(bool(pte & PTE_D)), pbmt=pte_pbmt(pte))
            if progress is not None:
                progress["g"] = leaf
            if access is not None and not g_permits(leaf, access, hlvx, ctx):
                raise Fault(WALK_GUEST_FAULT, 1, level, gpa=gpa, implicit=implicit)
            if ppn >> PPN_BITS:
                raise Fault(WALK_ACCESS_FAULT, 1, level, gpa=gpa, implicit=implicit,
                            table_ppn=table & ((1 << PPN_BITS) - 1))
            return leaf

    def walk(self, ctx, vpn, access=None, hlvx=0):
        progress = {}
        try:
            return self._walk(ctx, vpn, progress, access, hlvx)
        except Fault as fault:
            # A fault keeps the stage fields of each leaf reached before it
            result = fault.result
            result.s1_leaf = int("s1" in progress)
            result.g_leaf = int("g" in progress)
            result.entry = dict(s1_bare=int(ctx.s1_mode == S1_BARE), g_bare=int(ctx.g_mode == G_BARE))
            if "s1" in progress:
                s1 = progress["s1"]
                result.entry.update(s1_size=s1["size"], s1_read=s1["read"], s1_write=s1["write"],
                                    s1_execute=s1["execute"], s1_user=s1["user"], s1_dirty=s1["dirty"])
            if "g" in progress:
                g = progress["g"]
                result.entry.update(g_read=g["read"], g_write=g["write"], g_execute=g["execute"],
                                    g_dirty=g["dirty"])
            if fault.own is not None:
                result.entry.update(owner=fault.own.owner, owned=fault.own.owned, own_state=fault.own.state)
            return result

    def _walk(self, ctx, vpn, progress, access, hlvx):
        virt_g = ctx.g_mode != G_BARE
        g_top = 3 if ctx.g_mode == G_SV48X4 else 2
        s1 = dict(size=SIZE_4K, level=0, read=1, write=1, execute=1, user=1, dirty=1, is_global=0,
                  pbmt=0)
        if not virt_g:
            progress["g"] = dict(size=SIZE_512G, read=1, write=1, execute=1, dirty=1, pbmt=0)
        if ctx.s1_mode == S1_BARE:
            progress["s1"] = s1
            gppn = vpn
        else:
            top = 3 if ctx.s1_mode == S1_SV48 else 2
            va_bits = 48 if ctx.s1_mode == S1_SV48 else 39
            # The request carries VA[49:12]; those bits above the mode's width must copy its top bit
            upper = vpn >> (va_bits - 1 - 12)
            if upper not in (0, (1 << (38 - (va_bits - 1 - 12))) - 1):
                raise Fault(WALK_PAGE_FAULT, 0, top)
            table = ctx.s1_root
            level = top
            is_global = 0
            while True:
                index = (vpn >> (9 * level)) & 0x1FF
                if virt_g:
                    pte_gpa = table * 4096 + index * 8
                    host = self.g_translate(ctx, pte_gpa, implicit=1)
                    host_ppn = host["ppn"]
                else:
                    if table >> PPN_BITS:
                        raise Fault(WALK_ACCESS_FAULT, 0, level, table_ppn=table & ((1 << PPN_BITS) - 1))
                    host_ppn = table
                entry, _, error = self.own(host_ppn)
                if not own_table_ok(entry, CHECK_S1_TABLE, ctx.enclave, error):
                    raise Fault(WALK_ACCESS_FAULT, 0, level, own_denied=1, table_ppn=host_ppn, own=entry)
                addr = host_ppn * 4096 + index * 8
                if self.read_error(addr):
                    raise Fault(WALK_ACCESS_FAULT, 0, level, table_ppn=host_ppn)
                pte = self.read_pte(addr)
                if decode_reserved(pte, level, False, ctx.pbmte_s1):
                    raise Fault(WALK_PAGE_FAULT, 0, level, table_ppn=host_ppn)
                if not pte & (PTE_R | PTE_X):
                    level -= 1
                    table = pte_ppn(pte)
                    is_global |= int(bool(pte & PTE_G))
                    continue
                low = 9 * level if level else (4 if pte & PTE_N else 0)
                gppn = (pte_ppn(pte) & ~((1 << low) - 1)) | (vpn & ((1 << low) - 1))
                s1 = dict(size=SIZE_64K if (level == 0 and pte & PTE_N) else level_size(level),
                          level=level, read=int(bool(pte & PTE_R)), write=int(bool(pte & PTE_W)),
                          execute=int(bool(pte & PTE_X)), user=int(bool(pte & PTE_U)),
                          dirty=int(bool(pte & PTE_D)), is_global=is_global | int(bool(pte & PTE_G)),
                          pbmt=pte_pbmt(pte))
                progress["s1"] = s1
                if access is not None and not s1_permits(s1, access, hlvx, ctx):
                    raise Fault(WALK_PAGE_FAULT, 0, level, table_ppn=host_ppn)
                break

        # Final guest physical page
        if virt_g:
            gpa_bits = 50 if ctx.g_mode == G_SV48X4 else 41
            if gppn >> (gpa_bits - 12):
                raise Fault(WALK_GUEST_FAULT, 1, g_top, gpa=(gppn << 12) & ((1 << 50) - 1))
            g = self.g_translate(ctx, gppn << 12, 0, progress, access, hlvx)
            ppn = g["ppn"]
        else:
            if gppn >> PPN_BITS:
                raise Fault(WALK_ACCESS_FAULT, 0, s1["level"], table_ppn=0)
            ppn = gppn
            g = dict(ppn=ppn, size=SIZE_512G, read=1, write=1, execute=1, dirty=1, pbmt=0)

        own_entry, granule, error = self.own(ppn)
        if error:
            own_entry = OwnEntry(owned=0, owner=own_entry.owner, state=own_entry.state, key=own_entry.key)
        limits = [SIZE_512G if ctx.s1_mode == S1_BARE else s1["size"],
                  SIZE_512G if not virt_g else g["size"],
                  [SIZE_4K, SIZE_2M, SIZE_512G][granule]]
        rights = own_rights(own_entry, ctx.enclave)
        if access is not None and not data_permits(rights, access):
            raise Fault(WALK_ACCESS_FAULT, 0, s1["level"])
        entry = dict(vpn=vpn, size=min(limits), s1_size=s1["size"], enclave=ctx.enclave, virt=ctx.virt,
                     s1_bare=int(ctx.s1_mode == S1_BARE), g_bare=int(not virt_g), asid=ctx.asid,
                     is_global=s1["is_global"], vmid=ctx.vmid, ppn=ppn,
                     s1_read=s1["read"], s1_write=s1["write"], s1_execute=s1["execute"],
                     s1_user=s1["user"], s1_dirty=s1["dirty"],
                     g_read=g["read"], g_write=g["write"], g_execute=g["execute"], g_dirty=g["dirty"],
                     pbmt=s1["pbmt"] if s1["pbmt"] else g["pbmt"],
                     owner=own_entry.owner, owned=own_entry.owned, own_state=own_entry.state,
                     rights_read=rights[0], rights_write=rights[1], rights_execute=rights[2],
                     key=own_entry.key)
        return Result(status=WALK_LEAF, level=s1["level"], gpa=(gppn << 12) & ((1 << 50) - 1), entry=entry)
