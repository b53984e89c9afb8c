"""Two-stage translation of one request under the privileged specification and ownership rules."""

from dataclasses import dataclass, field

from .constants import (GPA_MASK, LEVEL_SIZE, PA_BITS, PAGE_BYTES, PTE_A, PTE_D, PTE_G, PTE_N,
                        PTE_PBMT_SHIFT, PTE_PPN_MASK, PTE_PPN_SHIFT, PTE_R,
                        PTE_RESERVED_SHIFT, PTE_U, PTE_V, PTE_W, PTE_X, ROOT_PPN_MASK,
                        ASID_MASK, VMID_MASK, ENVCFG_PBMTE_BIT, MSTATUS_MXR_BIT,
                        MSTATUS_SUM_BIT, SATP_MODE_BARE, SATP_MODE_SV39, SATP_MODE_SV48,
                        Access, CheckKind, CsrSelect, FaultKind, GMode, Granule, PageSize,
                        Pbmt, Priv, S1Mode, fault_cause)
from .ownership import own_lookup, rights, table_ok

S1_LEVELS = {S1Mode.SV39: 3, S1Mode.SV48: 4}
G_LEVELS = {GMode.SV39X4: 3, GMode.SV48X4: 4}


@dataclass(frozen=True)
class Context:
    """Translation context of one request, as captured when the port accepts it."""
    enclave: int = 0
    virt: bool = False
    priv: Priv = Priv.S
    s1_mode: S1Mode = S1Mode.BARE
    asid: int = 0
    s1_root: int = 0
    g_mode: GMode = GMode.BARE
    vmid: int = 0
    g_root: int = 0
    sum: bool = False
    mxr_s1: bool = False
    mxr_g: bool = False
    pbmte_s1: bool = False
    pbmte_g: bool = False


@dataclass
class Csrs:
    """Legal copies of the context CSRs, written as the core port writes them."""
    satp_mode: S1Mode = S1Mode.BARE
    satp_asid: int = 0
    satp_ppn: int = 0
    vsatp_mode: S1Mode = S1Mode.BARE
    vsatp_asid: int = 0
    vsatp_ppn: int = 0
    hgatp_mode: GMode = GMode.BARE
    hgatp_vmid: int = 0
    hgatp_ppn: int = 0
    mstatus_sum: bool = False
    mstatus_mxr: bool = False
    vsstatus_sum: bool = False
    vsstatus_mxr: bool = False
    menvcfg_pbmte: bool = False
    henvcfg_pbmte: bool = False
    enclave: int = 0

    _SATP_MODES = {SATP_MODE_BARE: 0, SATP_MODE_SV39: 1, SATP_MODE_SV48: 2}

    def write(self, select, data):
        """Apply one CSR write; a satp or vsatp write of an unsupported MODE is dropped whole."""
        select = CsrSelect(select)
        mode = data >> 60
        if select == CsrSelect.HGATP:
            # hgatp fields are WARL: an unsupported MODE keeps the old mode, the rest is written
            if mode in self._SATP_MODES:
                self.hgatp_mode = GMode(self._SATP_MODES[mode])
            self.hgatp_vmid = data >> 44 & VMID_MASK
            self.hgatp_ppn = data & ROOT_PPN_MASK & ~0x3
        elif select in (CsrSelect.SATP, CsrSelect.VSATP):
            if mode not in self._SATP_MODES:
                return False
            ppn = data & ROOT_PPN_MASK
            code = self._SATP_MODES[mode]
            if select == CsrSelect.SATP:
                self.satp_mode, self.satp_asid = S1Mode(code), data >> 44 & ASID_MASK
                self.satp_ppn = ppn
            else:
                self.vsatp_mode, self.vsatp_asid = S1Mode(code), data >> 44 & ASID_MASK
                self.vsatp_ppn = ppn
        elif select == CsrSelect.MSTATUS:
            self.mstatus_sum = bool(data >> MSTATUS_SUM_BIT & 1)
            self.mstatus_mxr = bool(data >> MSTATUS_MXR_BIT & 1)
        elif select == CsrSelect.VSSTATUS:
            self.vsstatus_sum = bool(data >> MSTATUS_SUM_BIT & 1)
            self.vsstatus_mxr = bool(data >> MSTATUS_MXR_BIT & 1)
        elif select == CsrSelect.MENVCFG:
            self.menvcfg_pbmte = bool(data >> ENVCFG_PBMTE_BIT & 1)
        elif select == CsrSelect.HENVCFG:
            self.henvcfg_pbmte = bool(data >> ENVCFG_PBMTE_BIT & 1)
        else:
            self.enclave = data & 0x3F
        return True

    def context(self, virt, priv):
        virt = bool(virt)
        return Context(
            enclave=self.enclave, virt=virt, priv=Priv(priv),
            s1_mode=self.vsatp_mode if virt else self.satp_mode,
            asid=self.vsatp_asid if virt else self.satp_asid,
            s1_root=self.vsatp_ppn if virt else self.satp_ppn,
            g_mode=self.hgatp_mode if virt else GMode.BARE,
            vmid=self.hgatp_vmid if virt else 0,
            g_root=self.hgatp_ppn if virt else 0,
            sum=self.vsstatus_sum if virt else self.mstatus_sum,
            mxr_s1=self.mstatus_mxr or (virt and self.vsstatus_mxr),
            mxr_g=self.mstatus_mxr,
            pbmte_s1=(self.henvcfg_pbmte and self.menvcfg_pbmte) if virt else self.menvcfg_pbmte,
            pbmte_g=self.menvcfg_pbmte)


def satp_value(mode, asid_or_vmid, ppn):
    """satp, vsatp or hgatp value for a mode (S1Mode or GMode), an ASID or VMID and a root PPN."""
    code = (SATP_MODE_BARE, SATP_MODE_SV39, SATP_MODE_SV48)[int(mode)]
    mask = VMID_MASK if isinstance(mode, GMode) else ASID_MASK
    return code << 60 | (asid_or_vmid & mask) << 44 | (ppn & ROOT_PPN_MASK)


@dataclass(frozen=True)
class Request:
    vaddr: int
    access: Access = Access.LOAD
    hlvx: bool = False


@dataclass(frozen=True)
class Result:
    """Outcome of one request: a translation or a fault, with what the walk saw."""
    fault: FaultKind = FaultKind.NONE
    cause: int = 0
    tval: int = 0
    gpa: int | None = None
    implicit: bool = False
    paddr: int = 0
    key: int = 0
    pbmt: Pbmt = Pbmt.PMA
    owner: int | None = None
    stage: str = ""
    level: int | None = None
    reason: str = ""
    s1_size: PageSize = PageSize.SIZE_4K
    g_size: PageSize | None = None
    granule: Granule = Granule.ANY
    size: PageSize = PageSize.SIZE_4K
    is_global: bool = False
    guest_page: int | None = None
    reads: frozenset = field(default=frozenset(), compare=False, repr=False)

    @property
    def ok(self):
        return self.fault == FaultKind.NONE

    def fragment(self, vaddr):
        """(virtual base, physical base, bytes) of the installed fragment holding vaddr."""
        span = PAGE_BYTES[self.size]
        return vaddr & ~(span - 1), self.paddr & ~(span - 1), span

    def describe(self):
        if self.ok:
            return (f"pa {self.paddr:#x} key {self.key} pbmt {Pbmt(self.pbmt).name}"
                    f" owner {self.owner} size {self.size.name}")
        text = f"cause {self.cause} tval {self.tval:#x}"
        if self.gpa is not None:
            text += f" gpa {self.gpa:#x}{' implicit' if self.implicit else ''}"
        return f"{text} ({self.stage} level {self.level}: {self.reason})"


class _Fault(Exception):
    def __init__(self, kind, stage, level, reason, gpa=None, implicit=False, owner=None,
                 table=None, own_entry=None):
        super().__init__(reason)
        self.kind = kind
        self.stage = stage
        self.level = level
        self.reason = reason
        self.gpa = gpa
        self.implicit = implicit
        self.owner = owner
        self.table = table
        self.own_entry = own_entry


@dataclass
class Walk:
    """What one walk found before any permission of the access was checked.

    fault is set when the walk itself failed; leaves holds the stage-1 leaf
    ("s1": pte, level, napot) and the final G-stage leaf ("g": pte, level,
    napot) that it reached, and answer the data page's ownership answer.
    """
    fault: _Fault | None = None
    paddr: int = 0
    gpa: int = 0
    pbmt: Pbmt = Pbmt.PMA
    s1_size: PageSize = PageSize.SIZE_4K
    g_size: PageSize | None = None
    is_global: bool = False
    answer: object = None
    leaves: dict = field(default_factory=dict)


def _size_of(level, napot):
    return PageSize.SIZE_64K if napot else LEVEL_SIZE[level]


def _smallest(*sizes):
    return min(size for size in sizes if size is not None)


class Walker:
    """Runs the two-stage walk of one request on the memory as it stood at one version.

    Every word read is recorded so that the checker can tell for which range
    of versions the same outcome holds.
    """

    def __init__(self, memory, own_config, version=None, napot_index=None, own=None):
        self.memory = memory
        self.own_config = own_config
        self.own_source = own
        self.access = Access.LOAD
        self.leaves = {}
        self.g_address = 0
        self.version = version
        self.reads = set()
        self.error_pages = set()
        self.napot_index = napot_index or {}
        self.napot_seen = []

    # Memory and ownership
    def _read(self, address, stage, level, implicit):
        self.reads.add(address & ~7)
        self.error_pages.add(address & ~0xFFF)
        if self.memory.read_error(address, self.version):
            raise _Fault(FaultKind.ACCESS, stage, level, f"bus error reading PTE at {address:#x}",
                         implicit=implicit)
        return self.memory.read64(address, self.version)

    def _own(self, pa):
        if self.own_source is not None:
            answer = self.own_source(pa)
        else:
            answer = own_lookup(self.memory, self.own_config, pa, self.version)
        for address in answer.reads:
            self.reads.add(address)
            self.error_pages.add(address & ~0xFFF)
        return answer

    def _check_width(self, pa, stage, level, what, implicit=False):
        if pa >> PA_BITS:
            raise _Fault(FaultKind.ACCESS, stage, level, f"{what} {pa:#x} is wider than 40 bits",
                         implicit=implicit)

    def _check_table(self, pa, kind, enclave, stage, level, implicit):
        answer = self._own(pa)
        if not table_ok(answer.entry, kind, enclave):
            needed = "the host" if kind == CheckKind.G_TABLE else f"enclave {enclave}"
            error = ", read error" if answer.error else ""
            raise _Fault(FaultKind.ACCESS, stage, level,
                         f"table page {pa:#x} ({answer.entry}{error}) is not owned by {needed}",
                         implicit=implicit, owner=answer.entry.owner, table=pa,
                         own_entry=answer.entry)

    # One radix stage
    def _radix(self, stage, levels, root, address, index_bits_top, pbmte, kind, fault_kind,
               translate_table, gpa_for_fault, implicit):
        """Walk one stage; returns (leaf pte, level, napot, global) or raises _Fault."""
        table = root
        is_global = False
        for level in range(levels - 1, -1, -1):
            bits = 9 + (index_bits_top if level == levels - 1 else 0)
            index = (address >> (12 + 9 * level)) & ((1 << bits) - 1)
            if level == 0:
                index = self.napot_index.get((stage, table, index & ~0xF), index)
            entry = table + 8 * index
            host = translate_table(entry, level)
            if level == 0:
                self.napot_seen.append((stage, table, index, host - 8 * index))
            self._check_width(host, stage, level, "PTE address", implicit)
            self._check_table(host, kind, self._enclave, stage, level, implicit)
            pte = self._read(host, stage, level, implicit)

            def fail(reason, level=level):
                raise _Fault(fault_kind, stage, level, reason, gpa=gpa_for_fault(entry),
                             implicit=implicit)

            if not pte & PTE_V:
                fail(f"PTE {pte:#x} at {host:#x} is not valid")
            if not pte & PTE_R and pte & PTE_W:
                fail(f"PTE {pte:#x} is writable but not readable")
            if (pte >> PTE_RESERVED_SHIFT) & 0x7F:
                fail(f"PTE {pte:#x} sets reserved bits 60:54")
            pbmt = (pte >> PTE_PBMT_SHIFT) & 3
            ppn = (pte >> PTE_PPN_SHIFT) & PTE_PPN_MASK
            napot = bool(pte & PTE_N)
            if stage == "s1":
                is_global = is_global or bool(pte & PTE_G)
            if pte & (PTE_R | PTE_X):
                if pbmt and not pbmte:
                    fail(f"PTE {pte:#x} sets PBMT with PBMTE clear")
                if pbmt == Pbmt.RSVD:
                    fail(f"PTE {pte:#x} uses the reserved PBMT value")
                if napot and (level != 0 or ppn & 0xF != 0x8):
                    fail(f"PTE {pte:#x} has a reserved NAPOT encoding")
                if level and ppn & ((1 << (9 * level)) - 1):
                    fail(f"PTE {pte:#x} is a misaligned superpage")
                return pte, level, napot, is_global, entry
            if pbmt or napot or pte & (PTE_A | PTE_D | PTE_U):
                fail(f"non-leaf PTE {pte:#x} sets reserved A, D, U, N or PBMT bits")
            if level == 0:
                fail(f"PTE {pte:#x} points to a table below level 0")
            table = ppn << 12
        raise AssertionError("unreachable")

    @staticmethod
    def _leaf_address(pte, level, napot, address):
        ppn = (pte >> PTE_PPN_SHIFT) & PTE_PPN_MASK
        span = (1 << 16) if napot else (1 << (12 + 9 * level))
        return ((ppn << 12) & ~(span - 1)) | (address & (span - 1))

    # G-stage
    def _gstage(self, gpa, access, hlvx, implicit, report_gpa):
        """Host address of a guest physical address: (pa, size, pbmt) or raises _Fault."""
        ctx = self.ctx
        self.g_address = report_gpa
        if ctx.g_mode == GMode.BARE:
            return gpa, None, Pbmt.PMA
        levels = G_LEVELS[ctx.g_mode]
        width = 12 + 9 * levels + 2
        if gpa >> width:
            raise _Fault(FaultKind.GUEST_PAGE, "g", levels - 1,
                         f"guest physical address {gpa:#x} is wider than {width} bits",
                         gpa=report_gpa, implicit=implicit)
        root = (ctx.g_root & ~3) << 12

        def table_address(entry, level):
            return entry

        pte, level, napot, _, _ = self._radix(
            "g", levels, root, gpa, 2, ctx.pbmte_g, CheckKind.G_TABLE, FaultKind.GUEST_PAGE,
            table_address, lambda entry: report_gpa, implicit)

        def fail(reason):
            raise _Fault(FaultKind.GUEST_PAGE, "g", level, reason, gpa=report_gpa, implicit=implicit)

        if not pte & PTE_U:
            fail(f"G-stage leaf {pte:#x} is not a user page")
        # MXR covers explicit loads only, never a VS table read
        if implicit:
            allowed = pte & PTE_R
        elif access is None:
            allowed = True
        elif access == Access.EXEC:
            allowed = pte & PTE_X
        elif access == Access.LOAD:
            allowed = pte & PTE_X if hlvx else (pte & PTE_R or (ctx.mxr_g and pte & PTE_X))
        else:
            allowed = pte & PTE_W
        if not allowed:
            what = "an implicit read" if implicit else Access(access).name.lower()
            fail(f"G-stage leaf {pte:#x} does not allow {what}")
        if not pte & PTE_A:
            fail(f"G-stage leaf {pte:#x} has A clear")
        if access in (Access.STORE, Access.AMO) and not pte & PTE_D:
            fail(f"G-stage leaf {pte:#x} has D clear")
        pa = self._leaf_address(pte, level, napot, gpa)
        if implicit:
            # A table page beyond 40 bits is found by its G-stage translation
            self._check_width(pa, "g", level, "table page address", implicit=True)
        else:
            self.leaves["g"] = (pte, level, napot)
        return pa, _size_of(level, napot), Pbmt((pte >> PTE_PBMT_SHIFT) & 3)

    # Stage 1
    def _stage1(self, va, access, hlvx):
        ctx = self.ctx
        levels = S1_LEVELS[ctx.s1_mode]
        width = 12 + 9 * levels
        top = va >> (width - 1)
        if top not in (0, (1 << (65 - width)) - 1):
            raise _Fault(FaultKind.PAGE, "s1", levels - 1,
                         f"virtual address {va:#x} is not sign-extended from bit {width - 1}")
        root = (ctx.s1_root & ROOT_PPN_MASK) << 12

        def table_address(entry, level):
            if not ctx.virt:
                return entry
            pa, _, _ = self._gstage(entry, Access.LOAD, False, True, entry)
            return pa

        pte, level, napot, is_global, _ = self._radix(
            "s1", levels, root, va, 0, ctx.pbmte_s1, CheckKind.S1_TABLE, FaultKind.PAGE,
            table_address, lambda entry: None, False)

        def fail(reason):
            raise _Fault(FaultKind.PAGE, "s1", level, reason)

        if access is None:
            # The walk alone: only A is checked, the rest is left to each waiting request
            if not pte & PTE_A:
                fail(f"leaf {pte:#x} has A clear")
            self.leaves["s1"] = (pte, level, napot)
            address = self._leaf_address(pte, level, napot, va)
            return address, _size_of(level, napot), Pbmt((pte >> PTE_PBMT_SHIFT) & 3), is_global

        user = bool(pte & PTE_U)
        if ctx.priv == Priv.U and not user:
            fail(f"leaf {pte:#x} is a supervisor page and the access is from U")
        if ctx.priv == Priv.S and user:
            if access == Access.EXEC:
                fail(f"leaf {pte:#x} is a user page and S cannot execute it")
            if not ctx.sum:
                fail(f"leaf {pte:#x} is a user page and SUM is clear")
        if access == Access.EXEC:
            allowed = pte & PTE_X
        elif access == Access.LOAD:
            allowed = pte & PTE_X if hlvx else (pte & PTE_R or (ctx.mxr_s1 and pte & PTE_X))
        else:
            allowed = pte & PTE_W
        if not allowed:
            fail(f"leaf {pte:#x} does not allow {Access(access).name.lower()}")
        if not pte & PTE_A:
            fail(f"leaf {pte:#x} has A clear")
        if access in (Access.STORE, Access.AMO) and not pte & PTE_D:
            fail(f"leaf {pte:#x} has D clear")
        address = self._leaf_address(pte, level, napot, va)
        return address, _size_of(level, napot), Pbmt((pte >> PTE_PBMT_SHIFT) & 3), is_global

    # Whole request
    def walk(self, ctx, va, access=None, hlvx=False):
        """Run the walk; with no access type, leaf permissions and the data page's rights are
        left unchecked, as a walker reports its result."""
        self.ctx = ctx
        self._enclave = ctx.enclave
        self.access = access
        self.leaves = {}
        outcome = Walk(leaves=self.leaves)
        try:
            if ctx.s1_mode == S1Mode.BARE:
                address = va
            else:
                address, outcome.s1_size, outcome.pbmt, outcome.is_global = self._stage1(
                    va, access, hlvx)
                if not ctx.pbmte_s1:
                    outcome.pbmt = Pbmt.PMA
            outcome.gpa = address
            if ctx.virt:
                pa, outcome.g_size, g_pbmt = self._gstage(address, access, hlvx, False, address)
                if ctx.s1_mode == S1Mode.BARE or outcome.pbmt == Pbmt.PMA:
                    outcome.pbmt = g_pbmt
            else:
                pa = address
            outcome.paddr = pa
            self._check_width(pa, "pa", None, "physical address")
            outcome.answer = answer = self._own(pa)
            if access is None:
                return outcome
            granted = rights(answer.entry, ctx.enclave)
            allowed = {Access.EXEC: granted.execute, Access.LOAD: granted.read}.get(access, granted.write)
            if not allowed:
                raise _Fault(FaultKind.ACCESS, "own", None,
                             f"data page {pa:#x} ({answer.entry}{', read error' if answer.error else ''})"
                             f" denies {access.name.lower()} to enclave {ctx.enclave}",
                             owner=answer.entry.owner if answer.entry.owned else None)
        except _Fault as fault:
            outcome.fault = fault
        return outcome

    def translate(self, ctx, request):
        va = request.vaddr
        access = Access(request.access)
        hlvx = bool(request.hlvx) and access == Access.LOAD
        outcome = self.walk(ctx, va, access, hlvx)
        fault = outcome.fault
        if fault is not None:
            return Result(
                fault=fault.kind, cause=int(fault_cause(fault.kind, access)), tval=va,
                gpa=(fault.gpa & GPA_MASK) if fault.kind == FaultKind.GUEST_PAGE else None,
                implicit=fault.implicit, owner=fault.owner, stage=fault.stage, level=fault.level,
                reason=fault.reason, reads=self._trace())
        answer = outcome.answer
        # A bare stage has no leaf, so it does not limit the installed size
        s1_limit = outcome.s1_size if ctx.s1_mode != S1Mode.BARE else None
        size = _smallest(s1_limit, outcome.g_size, _granule_size(answer.granule),
                         PageSize.SIZE_512G)
        return Result(
            paddr=outcome.paddr, key=answer.entry.key, pbmt=outcome.pbmt,
            owner=answer.entry.owner, stage="leaf", s1_size=outcome.s1_size,
            g_size=outcome.g_size, granule=answer.granule, size=size,
            is_global=outcome.is_global, guest_page=outcome.gpa >> 12 if ctx.virt else None,
            reason="translated", reads=self._trace())

    def _trace(self):
        return frozenset(self.reads) | frozenset(("error", page) for page in self.error_pages)


def _granule_size(granule):
    return {Granule.SIZE_4K: PageSize.SIZE_4K, Granule.SIZE_2M: PageSize.SIZE_2M}.get(granule)


def translate(memory, ctx, request, own_config=None, version=None, own=None):
    """Expected outcome of one request on the memory at a version (the latest by default).

    own, when given, answers ownership lookups as own(pa) -> OwnAnswer in place of the
    table in memory, for a testbench that plays the ownership checker itself.
    """
    from .ownership import OwnConfig
    walker = Walker(memory, own_config or OwnConfig(), version, own=own)
    return walker.translate(ctx, request)


def translations(memory, ctx, request, own_config=None, version=None, limit=64):
    """Every outcome that the specification allows for one request at one version.

    Returns (results, reads). Beyond the outcome of the walk itself, a NAPOT
    leaf may be cached from any PTE of its naturally aligned group, so each
    valid NAPOT sibling in a level-0 group that the walk visits gives another
    allowed outcome when it translates. reads holds every word consulted.
    """
    from .ownership import OwnConfig
    own_config = own_config or OwnConfig()
    results = []
    reads = set()
    queue = [{}]
    explored = set()
    while queue and len(explored) < limit:
        forced = queue.pop(0)
        key = frozenset(forced.items())
        if key in explored:
            continue
        explored.add(key)
        walker = Walker(memory, own_config, version, forced)
        result = walker.translate(ctx, request)
        reads |= result.reads
        if (not forced or result.ok) and result not in results:
            results.append(result)
        for stage, table, index, host_table in walker.napot_seen:
            group = (stage, table, index & ~0xF)
            if group in forced:
                continue
            for sibling in range(index & ~0xF, (index & ~0xF) + 16):
                if sibling == index:
                    continue
                address = host_table + 8 * sibling
                reads.add(address)
                pte = memory.read64(address, version)
                if pte & PTE_V and pte & PTE_N and pte & (PTE_R | PTE_X):
                    queue.append({**forced, group: sibling})
    return results, frozenset(reads)
