"""Expected values at the ports of the walker and the L2 TLB, for their unit testbenches."""

from dataclasses import dataclass, field

from .constants import (GPA_MASK, PAGE_BYTES, PTE_D, PTE_PBMT_SHIFT, PTE_R, PTE_U,
                        PTE_W, PTE_X, Access, FaultKind, GMode, Granule, PageSize, Priv,
                        S1Mode)
from .ownership import OwnConfig, rights
from .packing import TLB_ENTRY, pack
from .walk import Request, Walker

VPN_BITS = 38

# Entry fields that a walk result defines once each stage's leaf is reached
S1_LEAF_FIELDS = ("s1_size", "s1_read", "s1_write", "s1_execute", "s1_user", "s1_dirty")
G_LEAF_FIELDS = ("g_read", "g_write", "g_execute", "g_dirty")


def request_vaddr(ctx, vpn):
    """Virtual address of a walk request, which carries VA[49:12].

    A translated stage 1 sign-extends from bit 49 so that the walk sees the same
    canonical check as the full address; a bare stage 1 takes the page as it is.
    """
    vaddr = (vpn & ((1 << VPN_BITS) - 1)) << 12
    if S1Mode(ctx.s1_mode) != S1Mode.BARE and vaddr >> 49:
        vaddr |= ((1 << 64) - 1) ^ ((1 << 50) - 1)
    return vaddr


def _span_pages(size):
    return PAGE_BYTES[PageSize(size)] >> 12


# Walk results as the walker reports them
@dataclass
class WalkResult:
    """One walk's result in the layout of walk_result_t, independent of the access type.

    entry holds only the entry fields that the result defines: every field of a
    leaf; for a fault, the bare flags, the fields of each stage leaf reached
    before it, and the owner fields of a denied table page.
    """
    status: FaultKind = FaultKind.NONE
    implicit: int = 0
    own_denied: int = 0
    g_stage: int = 0
    level: int = 0
    gpa: int = 0
    table_ppn: int = 0
    s1_leaf: int = 1
    g_leaf: int = 1
    entry: dict = field(default_factory=dict)
    reason: str = ""

    @property
    def ok(self):
        return self.status == FaultKind.NONE

    def port_fields(self):
        """walk_result_t as a dict for packing, with undefined fields zero."""
        entry = dict(self.entry)
        entry["rights"] = {name: entry.pop(f"rights_{name}", 0)
                           for name in ("read", "write", "execute")}
        return dict(status=int(self.status), implicit=self.implicit, own_denied=self.own_denied,
                    g_stage=self.g_stage, level=self.level, gpa=self.gpa,
                    table_ppn=self.table_ppn, s1_leaf=self.s1_leaf, g_leaf=self.g_leaf,
                    entry=entry)

    def differences(self, seen):
        """Fields of a walk_result_t dict (as unpacked) that differ from this result."""
        if seen["status"] != self.status:
            return [f"status {FaultKind(seen['status']).name}, expected {self.status.name}"
                    f" ({self.reason})"]
        checks = [("level", self.level), ("s1_leaf", self.s1_leaf), ("g_leaf", self.g_leaf)]
        if self.ok:
            checks.append(("gpa", self.gpa))
        else:
            checks += [("implicit", self.implicit), ("g_stage", self.g_stage),
                       ("own_denied", self.own_denied)]
            if self.g_stage:
                checks.append(("gpa", self.gpa))
            if self.own_denied:
                checks.append(("table_ppn", self.table_ppn))
        wrong = [f"{name} {seen[name]:#x} expected {want:#x}"
                 for name, want in checks if seen[name] != want]
        flat = flatten_entry(seen["entry"])
        wrong += [f"entry.{name} {flat[name]:#x} expected {want:#x}"
                  for name, want in self.entry.items() if flat[name] != want]
        return wrong


def flatten_entry(entry):
    """tlb_entry_t dict with the rights struct as rights_read, rights_write, rights_execute."""
    flat = dict(entry)
    nested = flat.pop("rights", None)
    if isinstance(nested, dict):
        flat.update({f"rights_{name}": value for name, value in nested.items()})
    return flat


def walk_result(memory, ctx, vpn, own=None, own_config=None, version=None):
    """Result of the walker's walk of one request page, with no access type.

    own answers the ownership checks as own(pa) -> OwnAnswer, or the table in
    memory under own_config answers them. The result carries the permissions of
    both leaves and the requester's rights on the data page, from which each
    waiting request derives its own answer (see answer_kind).
    """
    walker = Walker(memory, own_config or OwnConfig(), version, own=own)
    outcome = walker.walk(ctx, request_vaddr(ctx, vpn))
    s1_bare = S1Mode(ctx.s1_mode) == S1Mode.BARE
    g_bare = not ctx.virt or GMode(ctx.g_mode) == GMode.BARE
    s1_leaf = outcome.leaves.get("s1")
    g_leaf = outcome.leaves.get("g")

    # Each stage's leaf fields, all set for a bare stage
    s1_fields = dict(s1_size=PageSize.SIZE_4K, s1_read=1, s1_write=1, s1_execute=1,
                     s1_user=1, s1_dirty=1)
    if s1_leaf is not None:
        pte, level, napot = s1_leaf
        s1_fields = dict(s1_size=_leaf_size(level, napot), s1_read=_bit(pte, PTE_R),
                         s1_write=_bit(pte, PTE_W), s1_execute=_bit(pte, PTE_X),
                         s1_user=_bit(pte, PTE_U), s1_dirty=_bit(pte, PTE_D))
    g_fields = dict(g_read=1, g_write=1, g_execute=1, g_dirty=1)
    if g_leaf is not None:
        pte = g_leaf[0]
        g_fields = dict(g_read=_bit(pte, PTE_R), g_write=_bit(pte, PTE_W),
                        g_execute=_bit(pte, PTE_X), g_dirty=_bit(pte, PTE_D))
    s1_reached = s1_bare or s1_leaf is not None
    g_reached = g_bare or g_leaf is not None
    s1_level = s1_leaf[1] if s1_leaf is not None else 0

    fault = outcome.fault
    if fault is not None:
        entry = dict(s1_bare=int(s1_bare), g_bare=int(g_bare))
        if s1_reached:
            entry.update(s1_fields)
        if g_reached:
            entry.update(g_fields)
        if fault.own_entry is not None:
            entry.update(owner=fault.own_entry.owner, owned=int(fault.own_entry.owned),
                         own_state=int(fault.own_entry.state))
        # A physical address beyond 40 bits is reported by the stage that produced it
        if fault.stage == "pa":
            g_stage = int(not g_bare)
            level = g_leaf[1] if not g_bare else s1_level
        else:
            g_stage = int(fault.stage == "g")
            level = fault.level
        gpa = fault.gpa if fault.gpa is not None else walker.g_address
        return WalkResult(
            status=fault.kind, implicit=int(fault.implicit),
            own_denied=int(fault.own_entry is not None), g_stage=g_stage, level=level,
            gpa=gpa & GPA_MASK if g_stage else 0,
            table_ppn=(fault.table >> 12) if fault.table is not None else 0,
            s1_leaf=int(s1_reached), g_leaf=int(g_reached), entry=entry, reason=fault.reason)

    answer = outcome.answer
    granted = rights(answer.entry, ctx.enclave)
    limits = [_granule_size(answer.granule)]
    if not s1_bare:
        limits.append(s1_fields["s1_size"])
    if not g_bare:
        limits.append(_leaf_size(g_leaf[1], g_leaf[2]))
    s1_pbmt = (s1_leaf[0] >> PTE_PBMT_SHIFT) & 3 if s1_leaf is not None else 0
    g_pbmt = (g_leaf[0] >> PTE_PBMT_SHIFT) & 3 if g_leaf is not None else 0
    entry = dict(
        vpn=vpn, size=min(limits), enclave=ctx.enclave, virt=int(ctx.virt),
        s1_bare=int(s1_bare), g_bare=int(g_bare), asid=ctx.asid,
        is_global=int(outcome.is_global), vmid=ctx.vmid, ppn=outcome.paddr >> 12,
        **s1_fields, **g_fields, pbmt=s1_pbmt or g_pbmt, owner=answer.entry.owner,
        owned=int(answer.entry.owned), own_state=int(answer.entry.state),
        rights_read=int(granted.read), rights_write=int(granted.write),
        rights_execute=int(granted.execute), key=answer.entry.key)
    return WalkResult(level=s1_level, gpa=outcome.gpa & GPA_MASK, entry=entry,
                      reason="translated")


def request_result(memory, ctx, vpn, access, hlvx=False, own=None, own_config=None,
                   version=None):
    """The reference Result of one request of the given access type in a walked page."""
    walker = Walker(memory, own_config or OwnConfig(), version, own=own)
    return walker.translate(ctx, Request(request_vaddr(ctx, vpn), Access(access), bool(hlvx)))


def _bit(pte, mask):
    return int(bool(pte & mask))


def _leaf_size(level, napot):
    if napot:
        return PageSize.SIZE_64K
    return (PageSize.SIZE_4K, PageSize.SIZE_2M, PageSize.SIZE_1G, PageSize.SIZE_512G)[level]


def _granule_size(granule):
    return {Granule.SIZE_4K: PageSize.SIZE_4K,
            Granule.SIZE_2M: PageSize.SIZE_2M}.get(Granule(granule), PageSize.SIZE_512G)


# Answers that a waiting request derives from a walk result
def stage1_allows(entry, access, hlvx, ctx):
    """Stage-1 leaf permission of one access. D clear fails a store, because A and D are
    never written."""
    access = Access(access)
    if access == Access.EXEC:
        allowed = entry["s1_execute"]
    elif access == Access.LOAD:
        allowed = entry["s1_execute"] if hlvx else (
            entry["s1_read"] or (ctx.mxr_s1 and entry["s1_execute"]))
    else:
        allowed = entry["s1_write"] and entry["s1_dirty"]
    if Priv(ctx.priv) == Priv.U:
        allowed = allowed and entry["s1_user"]
    elif entry["s1_user"]:
        allowed = allowed and ctx.sum and access != Access.EXEC
    return bool(allowed)


def gstage_allows(entry, access, hlvx, ctx):
    """G-stage leaf permission of one explicit access, always checked as a user access."""
    access = Access(access)
    if access == Access.EXEC:
        return bool(entry["g_execute"])
    if access == Access.LOAD:
        return bool(entry["g_execute"] if hlvx else (
            entry["g_read"] or (ctx.mxr_g and entry["g_execute"])))
    return bool(entry["g_write"] and entry["g_dirty"])


def data_allows(entry, access):
    access = Access(access)
    if access == Access.EXEC:
        return bool(entry["rights_execute"])
    if access == Access.LOAD:
        return bool(entry["rights_read"])
    return bool(entry["rights_write"])


def answer_kind(result, access, hlvx, ctx):
    """Fault kind (NONE for a translation) that one waiting request takes from a walk result.

    result is a walk_result_t dict as unpacked. A stage-1 permission failure is
    a page fault and comes first, then a G-stage one, then the walk's own
    fault, then the data page's rights, which the result only carries on a leaf.
    """
    entry = flatten_entry(result["entry"])
    hlvx = bool(hlvx) and Access(access) == Access.LOAD
    s1_ok = entry["s1_bare"] or stage1_allows(entry, access, hlvx, ctx)
    g_ok = entry["g_bare"] or gstage_allows(entry, access, hlvx, ctx)
    if result["s1_leaf"] and not s1_ok:
        return FaultKind.PAGE
    if result["g_leaf"] and not g_ok:
        return FaultKind.GUEST_PAGE
    if result["status"] != FaultKind.NONE:
        return FaultKind(result["status"])
    return FaultKind.NONE if data_allows(entry, access) else FaultKind.ACCESS


# Matching rules of cached entries
def entry_matches(entry, vpn, ctx):
    """A lookup of vpn in context ctx may use entry: page at the entry's own size, V, the
    VMID when V is set, the ASID unless the entry is global, the requesting enclave, and
    whether each stage was bare."""
    span = _span_pages(entry["size"])
    return (entry["vpn"] // span == vpn // span
            and entry["enclave"] == ctx.enclave
            and bool(entry["virt"]) == bool(ctx.virt)
            and bool(entry["s1_bare"]) == (S1Mode(ctx.s1_mode) == S1Mode.BARE)
            and bool(entry["g_bare"]) == (GMode(ctx.g_mode) == GMode.BARE)
            and (not ctx.virt or entry["vmid"] == ctx.vmid)
            and (entry["is_global"] or entry["asid"] == ctx.asid))


def inval_covers_entry(entry, inval):
    """An invalidation command (inval_t dict) must clear this entry.

    A G-stage command covers every entry with V set, of its VMID if given. Any
    other covers the entries of its V (and its VMID when V is set), at the entry's
    stage-1 leaf size when it has an address, and the non-global entries of its
    ASID when it has one.
    """
    vmid_hit = not inval["vmid_valid"] or entry["vmid"] == inval["vmid"]
    if inval["g_stage"]:
        return bool(entry["virt"]) and vmid_hit
    span = _span_pages(entry["s1_size"])
    address_hit = not inval["addr_valid"] or entry["vpn"] // span == inval["vpn"] // span
    asid_hit = not inval["asid_valid"] or (not entry["is_global"]
                                           and entry["asid"] == inval["asid"])
    return (bool(entry["virt"]) == bool(inval["virt"]) and (not inval["virt"] or vmid_hit)
            and address_hit and asid_hit)


def inval_covers_context(ctx, inval):
    """A walk, completion or refill of context ctx is made stale by the invalidation.

    The address is ignored, so a walk is covered by kind (ASID, VMID and V) alone.
    """
    vmid_hit = not inval["vmid_valid"] or ctx.vmid == inval["vmid"]
    if inval["g_stage"]:
        return bool(ctx.virt) and vmid_hit
    asid_hit = not inval["asid_valid"] or ctx.asid == inval["asid"]
    return bool(ctx.virt) == bool(inval["virt"]) and (not inval["virt"] or vmid_hit) and asid_hit


def bump_covers_entry(entry, enclave):
    """A bump of enclave clears every entry that it owns or requested."""
    return entry["owner"] == enclave or entry["enclave"] == enclave


def bump_covers_context(ctx, enclave):
    """A bump makes stale the walks whose requester it bumps, and a host bump none."""
    return enclave != 0 and ctx.enclave == enclave


class TlbView:
    """Entries that a TLB level may return, given its fills, invalidations and bumps.

    Every filled leaf may hit until an invalidation or bump covers it. An
    entry that nothing covered may also have been evicted, and one covered
    only in part may have been cleared more widely, so a lookup may miss
    whenever it likes; it may hit only one of the candidates.
    """

    def __init__(self):
        self.entries = {}

    @staticmethod
    def key(entry):
        return pack(TLB_ENTRY, entry)

    def fill(self, entry):
        self.entries[self.key(entry)] = entry

    def invalidate(self, inval):
        self.entries = {key: entry for key, entry in self.entries.items()
                        if not inval_covers_entry(entry, inval)}

    def bump(self, enclave):
        self.entries = {key: entry for key, entry in self.entries.items()
                        if not bump_covers_entry(entry, enclave)}

    def candidates(self, vpn, ctx):
        return [entry for entry in self.entries.values() if entry_matches(entry, vpn, ctx)]

    def check_hit(self, entry, vpn, ctx):
        """None when a lookup of vpn in ctx may return entry, else the reason it may not."""
        if not entry_matches(entry, vpn, ctx):
            return f"the entry does not match vpn {vpn:#x} in its context"
        if self.key(entry) not in self.entries:
            return "the entry was never filled, or a later invalidation or bump covers it"
        return None


class MissQueueView:
    """Walks that the L2's miss queue holds: a miss of the same page and whole context as a
    walk queued or in flight joins it, and a new walk needs one of the free places.

    Refused misses are served in the order of refusal. While one waits, a new miss that needs a
    walk is refused, and each place that frees is kept for the oldest, which is woken. The
    woken miss takes its place, or passes it on when it hits, joins a walk or is made stale.
    A finished walk's place frees at a time that the ports decide, so done counts the finished
    walks whose places may still be taken, and a place is taken as freed once the queue shows
    that it must be."""

    def __init__(self, depth=8):
        self.depth = depth
        self.walks = []
        self.done = 0
        self.refused = []
        self.kept = set()

    def open_walk(self, vpn, ctx):
        return next((walk for walk in self.walks
                     if walk.state in ("queued", "walking") and walk.key == (vpn, ctx)), None)

    def open_count(self):
        return sum(1 for walk in self.walks if walk.state in ("queued", "walking"))

    def occupied(self):
        return self.open_count() + len(self.kept) + self.done

    def _claim(self):
        """One more place is taken; a finished walk's place must have freed if none was left."""
        if self.open_count() + len(self.kept) >= self.depth:
            return f"{self.open_count()} walks open and {len(self.kept)} places kept"
        if self.occupied() >= self.depth:
            self.done -= 1
        return None

    def miss(self, vpn, ctx, slot):
        """A miss is queued; returns its walk and whether it joined one already open."""
        walk = self.open_walk(vpn, ctx)
        if walk is not None:
            walk.slots.add(slot)
            self.pass_on(slot)
            return walk, True
        if slot in self.kept:
            self.kept.remove(slot)
        elif self.refused:
            raise ValueError(f"a new walk for slot {slot} while {len(self.refused)} refused "
                             "misses wait")
        else:
            problem = self._claim()
            if problem is not None:
                raise ValueError(f"a new walk with {problem}")
        walk = QueuedWalk((vpn, ctx), vpn, ctx, {slot})
        self.walks.append(walk)
        return walk, False

    def may_refuse(self, vpn, ctx, slot=None):
        """None when a miss may be refused, else the reason it may not."""
        if self.open_walk(vpn, ctx) is not None:
            return "a walk of its page and context is open"
        if slot in self.kept:
            return "a place is kept for it"
        if self.refused:
            return None
        if self.occupied() < self.depth:
            return (f"only {self.open_count()} walks are open and {len(self.kept)} places "
                    "kept")
        return None

    def refuse(self, slot):
        self.refused.append(slot)

    def wake(self, slot):
        """A place is kept for slot; returns what is wrong with that, or None."""
        if not self.refused:
            return f"slot {slot} woken with no refused miss waiting"
        head = self.refused[0]
        if head != slot:
            return f"slot {slot} woken ahead of slot {head}, refused before it"
        problem = self._claim()
        self.refused.pop(0)
        self.kept.add(slot)
        return problem

    def pass_on(self, slot):
        """An answer to slot that takes no place passes on the place kept for it."""
        self.kept.discard(slot)

    def start(self, vpn, ctx, index):
        """A walk request leaves for the walkers; returns its walk and what is wrong with it."""
        walk = next((walk for walk in self.walks
                     if walk.state == "queued" and walk.key == (vpn, ctx)), None)
        if walk is None:
            return None, f"no queued miss asked for vpn {vpn:#x}"
        problem = None
        if any(other.index == index and other.state in ("walking", "done")
               for other in self.walks):
            problem = f"it reuses index {index}, which is still in flight"
        walk.state = "walking"
        walk.index = index
        return walk, problem

    def complete(self, index):
        walk = next((walk for walk in self.walks
                     if walk.index == index and walk.state == "walking"), None)
        if walk is not None:
            walk.state = "done"
            self.done += 1
        return walk

    def forwarded(self, walk):
        self.walks.remove(walk)

    def freed(self):
        self.done = max(0, self.done - 1)

    def reset(self):
        self.walks = []
        self.done = 0
        self.refused = []
        self.kept = set()


@dataclass(eq=False)
class QueuedWalk:
    key: tuple
    vpn: int
    ctx: object
    slots: set
    state: str = "queued"
    index: int | None = None
