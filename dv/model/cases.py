"""Walk cases built from their JSON descriptions (dv/tests/cases/walks)."""

import json
from dataclasses import dataclass, field
from pathlib import Path

from .constants import Access, CsrSelect, GMode, PageSize, Priv, S1Mode
from .memory import Allocator
from .pagetable import GuestSpace, HostSpace, PageTable, make_pte, pte_fields, table_pte
from .walk import Csrs, Request, satp_value

S1_MODES = {"bare": S1Mode.BARE, "sv39": S1Mode.SV39, "sv48": S1Mode.SV48}
G_MODES = {"bare": GMode.BARE, "sv39x4": GMode.SV39X4, "sv48x4": GMode.SV48X4}
SIZES = {"4K": PageSize.SIZE_4K, "64K": PageSize.SIZE_64K, "2M": PageSize.SIZE_2M,
         "1G": PageSize.SIZE_1G, "512G": PageSize.SIZE_512G}
ACCESSES = {"load": Access.LOAD, "store": Access.STORE, "amo": Access.AMO, "exec": Access.EXEC}
PRIVS = {"U": Priv.U, "S": Priv.S}
CSR_ORDER = (CsrSelect.SATP, CsrSelect.VSATP, CsrSelect.HGATP, CsrSelect.MSTATUS,
             CsrSelect.VSSTATUS, CsrSelect.MENVCFG, CsrSelect.HENVCFG)


def number(value):
    return int(value, 0) if isinstance(value, str) else int(value)


def load_cases(paths):
    """Every case of the given files, each named 'file stem/case name'."""
    cases = []
    for path in paths:
        data = json.loads(Path(path).read_text())
        for case in data["cases"]:
            case = dict(case)
            case["name"] = f"{Path(path).stem}/{case['name']}"
            cases.append(case)
    return cases


def case_files(folder=None):
    folder = Path(folder) if folder else Path(__file__).resolve().parents[1] / "tests/cases/walks"
    return sorted(folder.glob("*.json"))


@dataclass
class CaseAccess:
    """One access of a case: the CSR writes it needs, its context and its request."""
    case: str
    index: int
    spec: dict
    csr_writes: list
    ctx: object
    request: Request
    priv: Priv = Priv.S
    virt: bool = False

    def csr_value(self, select):
        return dict(self.csr_writes)[select]


@dataclass
class CaseTables:
    stage1: PageTable | None = None
    gstage: PageTable | None = None
    accesses: list = field(default_factory=list)

    def host_pages(self):
        pages = set()
        for table in (self.stage1, self.gstage):
            if table is not None:
                pages |= table.host_pages()
        return pages


class CaseBuilder:
    """Builds the tables of each case on one memory, each case with its own roots.

    Host tables come from the host allocator. VS-stage tables of a case with a
    G-stage get guest physical addresses from guest_pool, backed by host pages.
    """

    def __init__(self, memory, host_allocator, guest_pool=(0x1_0000_0000, 0x0100_0000)):
        self.memory = memory
        self.host = host_allocator
        self.host_space = HostSpace(memory, host_allocator)
        self.guest_pool = guest_pool

    def build(self, case):
        name = case["name"]
        virt = bool(case.get("virt", False))
        s1_mode = S1_MODES[case.get("stage1", "bare")]
        g_mode = G_MODES[case.get("gstage", "bare")]
        if g_mode != GMode.BARE and not virt:
            raise ValueError(f"{name}: a G-stage needs virt")
        tables = CaseTables()
        space = self.host_space
        if g_mode != GMode.BARE:
            tables.gstage = PageTable(self.host_space, g_mode)
            space = GuestSpace(tables.gstage, self.host, Allocator(*self.guest_pool))
        if s1_mode != S1Mode.BARE:
            tables.stage1 = PageTable(space, s1_mode)
        for entry in case.get("maps", []):
            self._apply(name, tables, entry)

        s1_value = g_value = 0
        if tables.stage1 is not None:
            s1_value = satp_value(s1_mode, number(case.get("asid", 1)), tables.stage1.root_ppn)
        if tables.gstage is not None:
            g_value = satp_value(g_mode, number(case.get("vmid", 1)), tables.gstage.root_ppn)
        for index, spec in enumerate(case.get("accesses", [])):
            csr = {**case.get("csr", {}), **spec.get("csr", {})}
            values = {
                CsrSelect.SATP: 0 if virt else s1_value,
                CsrSelect.VSATP: s1_value if virt else 0,
                CsrSelect.HGATP: g_value if virt else 0,
                CsrSelect.MSTATUS: int(csr.get("sum", 0)) << 18 | int(csr.get("mxr", 0)) << 19,
                CsrSelect.VSSTATUS: int(csr.get("vsum", 0)) << 18 | int(csr.get("vmxr", 0)) << 19,
                CsrSelect.MENVCFG: int(csr.get("pbmte", 0)) << 62,
                CsrSelect.HENVCFG: int(csr.get("vpbmte", 0)) << 62,
            }
            if values[CsrSelect.HENVCFG] and not values[CsrSelect.MENVCFG]:
                raise ValueError(f"{name}: henvcfg.PBMTE needs menvcfg.PBMTE")
            csrs = Csrs()
            writes = [(select, values[select]) for select in CSR_ORDER]
            for select, value in writes:
                csrs.write(select, value)
            priv = PRIVS[spec.get("priv", "S")]
            request = Request(number(spec["va"]), ACCESSES[spec.get("access", "load")],
                              bool(spec.get("hlvx", False)))
            tables.accesses.append(CaseAccess(name, index, spec, writes, csrs.context(virt, priv),
                                              request, priv, virt))
        return tables

    def _apply(self, name, tables, entry):
        stage = entry.get("stage", "s1")
        table = tables.stage1 if stage == "s1" else tables.gstage
        if table is None:
            raise ValueError(f"{name}: no {stage} table for {entry}")
        if "s1_table" in entry:
            va, level = (number(item) for item in entry["s1_table"])
            address = tables.stage1.pte_address(va, level) & ~0xFFF
        else:
            address = number(entry["va"])
        if entry.get("unmap"):
            table.unmap(address, SIZES[entry.get("size", "4K")])
        elif "pte" in entry:
            fields = dict(entry["pte"])
            if "pa" in fields:
                fields["ppn"] = number(fields.pop("pa")) >> 12
            fields = {key: number(value) for key, value in fields.items()}
            table.set_pte(address, number(entry["level"]), make_pte(**fields))
        elif "pointer" in entry:
            level = number(entry["level"])
            current = table.get_pte(address, level)
            if current is None:
                raise ValueError(f"{name}: no pointer at level {level} for {address:#x}")
            extra = {key: number(value) for key, value in entry["pointer"].items()}
            target = extra.pop("pa", pte_fields(current)["ppn"] << 12)
            table.set_pte(address, level, table_pte(target, **extra))
        else:
            if "pa" in entry:
                pa = number(entry["pa"])
            elif "s1_table" in entry:
                pa = tables.stage1.space.backing[address]
            else:
                raise ValueError(f"{name}: mapping without a target: {entry}")
            table.map(address, pa, SIZES[entry.get("size", "4K")], entry.get("perms", "rwx"),
                      user=bool(entry.get("user", stage == "g")),
                      glob=bool(entry.get("global", False)),
                      accessed=bool(entry.get("a", True)), dirty=bool(entry.get("d", True)),
                      pbmt=number(entry.get("pbmt", 0)))
