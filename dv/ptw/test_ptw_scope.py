"""Walker tests against the reference model: fences and bumps restart only the walks they cover,
and a table-page denial reports the guest physical address that the violation log needs."""

from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, Timer

from model import (Access, Allocator, GMode, GuestSpace, HostSpace, Memory, OwnershipTable,
                   PageSize, PageTable, Priv, Request, S1Mode, own_lookup, owned_by, packing,
                   translate)
from model.walk import Context

CLOCK_PS = 12500
WALK_LEAF = 0
WALK_ACCESS_FAULT = 3
REGION = 1 << 21

# Address plan: stage-1 tables and data owned by the requester, G-stage tables by the host
S1_TABLES = 0x8000_0000
G_TABLES = 0x8400_0000
DATA = 0x8800_0000
GUEST_TABLES = 0x1000_0000
OWN_TABLE = 0x8C00_0000
OWN_LIMIT = 0x8E00_0000 >> 21

LEVELS = {S1Mode.SV39: 3, S1Mode.SV48: 4, GMode.SV39X4: 3, GMode.SV48X4: 4}


def value_of(handle):
    text = str(handle.value)
    if not set(text) <= {"0", "1"}:
        raise AssertionError(f"{handle._name} is not resolvable: {text}")
    return int(text, 2)


def cold_reads(s1_mode, g_mode):
    """PTE reads of a walk that finds nothing in the walk caches: every stage-1 level, and with a
    G-stage every level of it for each stage-1 table page and for the final guest page."""
    s1_levels = LEVELS.get(s1_mode, 0)
    if g_mode == GMode.BARE:
        return s1_levels
    return s1_levels + (s1_levels + 1) * LEVELS[g_mode]


class Space:
    """One address space of one requester, its tables built in the model's memory."""

    def __init__(self, bench, enclave, s1_mode, g_mode=GMode.BARE, asid=0, vmid=0):
        self.bench = bench
        virt = g_mode != GMode.BARE
        self.gstage = None
        if virt:
            self.gstage = PageTable(HostSpace(bench.memory, bench.g_tables), g_mode)
            table_space = GuestSpace(self.gstage, bench.s1_tables, bench.guest_tables)
        else:
            table_space = HostSpace(bench.memory, bench.s1_tables)
        self.stage1 = PageTable(table_space, s1_mode)
        self.ctx = Context(enclave=enclave, virt=virt, priv=Priv.S, s1_mode=s1_mode, asid=asid,
                           s1_root=self.stage1.root_ppn, g_mode=g_mode, vmid=vmid if virt else 0,
                           g_root=self.gstage.root_ppn if virt else 0)

    def map(self, va, guest=None):
        """Map one 4 KiB page at va to a new data page; returns its host address."""
        pa = self.bench.data.alloc()
        if self.gstage is None:
            self.stage1.map(va, pa, PageSize.SIZE_4K, "rw")
            return pa
        self.gstage.map(guest, pa, PageSize.SIZE_4K, "rw", user=True)
        self.stage1.map(va, guest, PageSize.SIZE_4K, "rw")
        return pa

    def expected(self, va):
        return translate(self.bench.memory, self.ctx, Request(va, Access.LOAD),
                         self.bench.own.config())


class ScopeBench:
    """Drives pgo_ptw_tb one walk at a time, answering reads and checks from the model's memory."""

    def __init__(self, dut, read_latency=24, own_latency=16):
        self.dut = dut
        self.memory = Memory()
        self.s1_tables = Allocator(S1_TABLES, 0x400_0000)
        self.g_tables = Allocator(G_TABLES, 0x400_0000)
        self.data = Allocator(DATA, 0x400_0000)
        self.guest_tables = Allocator(GUEST_TABLES, 0x400_0000)
        self.own = OwnershipTable(self.memory, Allocator(OWN_TABLE + 0x10_0000, 0x100_0000),
                                  OWN_LIMIT, base=OWN_TABLE)
        self.own.set_range(G_TABLES, 0x400_0000, owned_by(0, key=3))
        self.read_latency = read_latency
        self.own_latency = own_latency
        self.cycle = 0
        self.reads = []
        self.read_answers = deque()
        self.own_answers = deque()
        self.responses = []
        self.request = None
        self.events = {}
        self.timed = {}
        self.injected = []

    def give(self, enclave, key):
        """Stage-1 tables and data pages to the requester enclave."""
        self.own.set_range(S1_TABLES, 0x400_0000, owned_by(enclave, key=key))
        self.own.set_range(DATA, 0x400_0000, owned_by(enclave, key=key + 1))

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk_i, CLOCK_PS, unit="ps").start())
        for name in ("l2_ptw_walk_valid_i", "own_ptw_req_ready_i", "own_ptw_resp_valid_i",
                     "axi_ptw_read_ready_i", "axi_ptw_resp_valid_i", "epoch_bump_valid_i",
                     "sdn_inval_valid_i", "l2_sdn_inval_ready_i", "l2_ptw_walk_req_i",
                     "own_ptw_resp_i", "axi_ptw_resp_i", "epoch_bump_i", "sdn_inval_i",
                     "epoch_hold_i"):
            getattr(dut, name).value = 0
        dut.rst_ni.value = 0
        await Timer(3 * CLOCK_PS, unit="ps")
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        cocotb.start_soon(self.loop())

    def at_read(self, number, action):
        """Run action in the cycle of the walk's read handshake with this number (from 1)."""
        self.events[number] = action

    def after(self, cycles, action):
        self.timed.setdefault(self.cycle + cycles, []).append(action)

    async def walk(self, space, va, index=0, limit=20000):
        """One walk from request to answer; returns the result and the PTE reads it made."""
        self.reads = []
        first = len(self.responses)
        self.request = packing.pack(packing.WALK_REQ, dict(index=index, vpn=va >> 12,
                                                           ctx=context_fields(space.ctx)))
        for _ in range(limit):
            await FallingEdge(self.dut.clk_i)
            if len(self.responses) > first:
                break
        else:
            raise AssertionError(f"walk of {va:#x} not answered in {limit} cycles")
        assert len(self.responses) == first + 1, "more than one answer to one walk"
        response = self.responses[first]
        assert response["index"] == index, f"answer for index {response['index']}"
        self.events.clear()
        return response["result"], len(self.reads)

    async def loop(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk_i)
            self.cycle += 1
            dut.l2_ptw_walk_valid_i.value = int(self.request is not None)
            if self.request is not None:
                dut.l2_ptw_walk_req_i.value = self.request

            # Answers due now, one of each kind a cycle
            if self.read_answers and self.read_answers[0][0] <= self.cycle:
                _, word = self.read_answers.popleft()
                dut.axi_ptw_resp_valid_i.value = 1
                dut.axi_ptw_resp_i.value = word
            else:
                dut.axi_ptw_resp_valid_i.value = 0
            if self.own_answers and self.own_answers[0][0] <= self.cycle:
                _, word = self.own_answers.popleft()
                dut.own_ptw_resp_valid_i.value = 1
                dut.own_ptw_resp_i.value = word
            else:
                dut.own_ptw_resp_valid_i.value = 0
            dut.axi_ptw_read_ready_i.value = 1
            dut.own_ptw_req_ready_i.value = 1
            dut.l2_sdn_inval_ready_i.value = 1

            # A fence or bump asked for in the previous cycle or for this one
            for action in self.timed.pop(self.cycle, []):
                action()
            bump, inval = None, None
            for kind, value in self.injected:
                if kind == "bump":
                    bump = value
                else:
                    inval = value
            self.injected = []
            dut.epoch_bump_valid_i.value = int(bump is not None)
            dut.epoch_bump_i.value = packing.pack(packing.BUMP, dict(enclave=bump or 0))
            dut.sdn_inval_valid_i.value = int(inval is not None)
            dut.sdn_inval_i.value = packing.pack(packing.INVAL, inval or {})

            await ReadOnly()
            if self.request is not None and value_of(dut.ptw_l2_walk_ready_o):
                self.request = None
            if value_of(dut.ptw_axi_read_valid_o):
                read = packing.unpack(packing.READ_REQ, value_of(dut.ptw_axi_read_o))
                self.reads.append(read["addr"])
                data = self.memory.read64(read["addr"])
                self.read_answers.append((self.cycle + self.read_latency, packing.pack(
                    packing.READ_RESP, dict(tag=read["tag"], data=data, error=0))))
                action = self.events.pop(len(self.reads), None)
                if action:
                    action()
            if value_of(dut.ptw_own_req_valid_o):
                check = packing.unpack(packing.OWN_REQ, value_of(dut.ptw_own_req_o))
                answer = own_lookup(self.memory, self.own.config(), check["ppn"] << 12)
                entry = answer.entry
                self.own_answers.append((self.cycle + self.own_latency, packing.pack(
                    packing.OWN_RESP, dict(tag=check["tag"], granule=int(answer.granule),
                                         error=int(answer.error),
                                         entry=dict(owned=int(entry.owned), owner=entry.owner,
                                                    state=int(entry.state), key=entry.key)))))
            if value_of(dut.ptw_l2_walk_valid_o):
                self.responses.append(packing.unpack(packing.WALK_RESP,
                                                   value_of(dut.ptw_l2_walk_resp_o)))

    def inject(self, kind, value):
        """A bump (enclave) or invalidation (fields) in the cycle after this one."""
        self.injected.append((kind, value))


def context_fields(ctx):
    return dict(enclave=ctx.enclave, virt=int(ctx.virt), priv=int(ctx.priv),
                s1_mode=int(ctx.s1_mode), asid=ctx.asid, s1_root=ctx.s1_root,
                g_mode=int(ctx.g_mode), vmid=ctx.vmid, g_root=ctx.g_root, sum=int(ctx.sum),
                mxr_s1=int(ctx.mxr_s1), mxr_g=int(ctx.mxr_g), pbmte_s1=int(ctx.pbmte_s1),
                pbmte_g=int(ctx.pbmte_g))


def mismatch(result, expected):
    """Difference between a walk result and the model's translation of a load."""
    if not expected.ok:
        return f"the model faults ({expected.describe()})"
    entry = result["entry"]
    got = (result["status"], entry["ppn"], entry["key"], entry["owner"])
    want = (WALK_LEAF, expected.paddr >> 12, expected.key, expected.owner)
    if got != want:
        return f"status, page, key, owner {got}, the model gives {want}"
    return ""


async def begin(dut, enclave):
    bench = ScopeBench(dut)
    bench.give(enclave, key=20)
    await bench.start()
    return bench


async def check_walk(bench, space, va, reads_wanted, name, action=None, at_read=2):
    """Walk va with an action at one of its reads; compare with the model and count reads."""
    if action is not None:
        bench.at_read(at_read, action)
    result, reads = await bench.walk(space, va)
    problems = []
    wrong = mismatch(result, space.expected(va))
    if wrong:
        problems.append(f"{name}: {wrong}")
    if reads_wanted is not None and reads != reads_wanted:
        problems.append(f"{name}: {reads} PTE reads, a walk that runs on makes {reads_wanted}")
    bench.dut._log.info(f"{name}: {reads} PTE reads, page {result['entry']['ppn']:#x}")
    return problems, reads


@cocotb.test()
async def fence_of_other_context_keeps_walk(dut):
    """sfence.vma of another ASID, hfence.vvma and hfence.gvma of another VMID, and a fence of
    the other virtualization mode, each in mid-walk, leave the walk running: it makes exactly the
    reads of a cold walk and returns the model's translation."""
    bench = await begin(dut, enclave=5)
    problems = []
    plans = [
        ("sfence.vma of another ASID", S1Mode.SV39, GMode.BARE,
         lambda ctx: dict(virt=0, asid_valid=1, asid=ctx.asid ^ 1)),
        ("sfence.vma of a guest", S1Mode.SV48, GMode.BARE,
         lambda ctx: dict(virt=1, vmid_valid=1, vmid=7, asid_valid=1, asid=ctx.asid)),
        ("hfence.vvma of another VMID", S1Mode.SV39, GMode.SV39X4,
         lambda ctx: dict(virt=1, vmid_valid=1, vmid=ctx.vmid ^ 1)),
        ("hfence.gvma of another VMID", S1Mode.SV48, GMode.SV48X4,
         lambda ctx: dict(g_stage=1, vmid_valid=1, vmid=ctx.vmid ^ 1)),
        ("sfence.vma of the host", S1Mode.SV39, GMode.SV39X4,
         lambda ctx: dict(virt=0)),
    ]
    for number, (name, s1_mode, g_mode, fence) in enumerate(plans):
        space = Space(bench, 5, s1_mode, g_mode, asid=0x100 + number, vmid=0x10 + number)
        va = 0x4000_0000 + number * 0x20_0000
        space.map(va, guest=0x2000_0000 + number * 0x10_0000)
        inval = fence(space.ctx)
        found, _ = await check_walk(bench, space, va, cold_reads(s1_mode, g_mode), name,
                                    lambda inval=inval: bench.inject("inval", inval), at_read=2)
        problems += found
    assert not problems, "; ".join(problems)


@cocotb.test()
async def covering_fence_restarts_walk(dut):
    """A covering fence in mid-walk restarts the walk from the root: it reads more than a cold
    walk, and the leaf written at the fence is the one it returns."""
    bench = await begin(dut, enclave=6)
    problems = []
    plans = [
        ("sfence.vma of the ASID", S1Mode.SV39, GMode.BARE,
         lambda ctx: dict(virt=0, asid_valid=1, asid=ctx.asid)),
        ("sfence.vma of every ASID", S1Mode.SV48, GMode.BARE, lambda ctx: dict(virt=0)),
        ("hfence.vvma of the VMID", S1Mode.SV39, GMode.SV39X4,
         lambda ctx: dict(virt=1, vmid_valid=1, vmid=ctx.vmid)),
        ("hfence.gvma of the VMID", S1Mode.SV39, GMode.SV48X4,
         lambda ctx: dict(g_stage=1, vmid_valid=1, vmid=ctx.vmid)),
    ]
    for number, (name, s1_mode, g_mode, fence) in enumerate(plans):
        space = Space(bench, 6, s1_mode, g_mode, asid=0x200 + number, vmid=0x20 + number)
        va = 0x5000_0000 + number * 0x20_0000
        guest = 0x3000_0000 + number * 0x10_0000
        space.map(va, guest=guest)
        inval = fence(space.ctx)

        def remap(space=space, va=va, guest=guest, inval=inval):
            # The leaf that the fence covers moves to another page, then the fence is taken
            pa = bench.data.alloc()
            if inval.get("g_stage"):
                space.gstage.map(guest, pa, PageSize.SIZE_4K, "rw", user=True)
            elif space.gstage is None:
                space.stage1.map(va, pa, PageSize.SIZE_4K, "rw")
            else:
                moved = guest + 0x8_0000
                space.gstage.map(moved, pa, PageSize.SIZE_4K, "rw", user=True)
                space.stage1.map(va, moved, PageSize.SIZE_4K, "rw")
            bench.inject("inval", inval)

        found, reads = await check_walk(bench, space, va, None, name, remap, at_read=2)
        problems += found
        if reads <= cold_reads(s1_mode, g_mode):
            problems.append(f"{name}: {reads} PTE reads, the walk was not restarted")
    assert not problems, "; ".join(problems)


@cocotb.test()
async def host_bump_restarts_nothing(dut):
    """A host bump in mid-walk restarts neither a host walk nor an enclave walk, stage-1 and
    G-stage alike. It clears the host's stage-1 walk-cache entries, so a second host walk of the
    same table reads every stage-1 level again through the G-stage cache, which keeps its
    entries, while a second enclave walk reads the leaf level only."""
    bench = await begin(dut, enclave=0)
    problems = []
    for number, (enclave, s1_mode, g_mode) in enumerate(((0, S1Mode.SV39, GMode.BARE),
                                                         (0, S1Mode.SV39, GMode.SV39X4),
                                                         (9, S1Mode.SV48, GMode.BARE))):
        bench.give(enclave, key=30)
        space = Space(bench, enclave, s1_mode, g_mode, asid=0x300 + number, vmid=0x30 + number)
        va = 0x6000_0000 + number * 0x20_0000
        guest = 0x3800_0000 + number * 0x10_0000
        space.map(va, guest=guest)
        space.map(va + 0x1000, guest=guest + 0x1000)
        name = f"host bump, requester {enclave}, {s1_mode.name}/{g_mode.name}"
        found, _ = await check_walk(bench, space, va, cold_reads(s1_mode, g_mode), name,
                                    lambda: bench.inject("bump", 0), at_read=2)
        problems += found

        # A host bump drops the host's stage-1 pointers and keeps the G-stage leaves of the tables
        bench.inject("bump", 0)
        final_gstage = LEVELS[g_mode] if g_mode != GMode.BARE else 0
        warm = (LEVELS[s1_mode] if enclave == 0 else 1) + final_gstage
        found, _ = await check_walk(bench, space, va + 0x1000, warm, f"{name}, warm")
        problems += found
    assert not problems, "; ".join(problems)


@cocotb.test()
async def requester_bump_restarts_walk(dut):
    """A bump of the requester enclave, after the walk read its leaf and while its data page is
    checked, restarts the walk, and the restarted walk returns the mapping written at the bump.
    A bump of another enclave leaves a walk running."""
    bench = await begin(dut, enclave=11)
    problems = []
    for number, (s1_mode, g_mode) in enumerate(((S1Mode.SV39, GMode.BARE),
                                                (S1Mode.SV39, GMode.SV39X4))):
        space = Space(bench, 11, s1_mode, g_mode, asid=0x400 + number, vmid=0x40 + number)
        va = 0x7000_0000 + number * 0x20_0000
        guest = 0x3C00_0000 + number * 0x10_0000
        space.map(va, guest=guest)
        space.map(va + 0x1000, guest=guest + 0x1000)
        name = f"bump of another enclave, {s1_mode.name}/{g_mode.name}"
        found, _ = await check_walk(bench, space, va + 0x1000, cold_reads(s1_mode, g_mode), name,
                                    lambda: bench.inject("bump", 12), at_read=2)
        problems += found

        def remap(space=space, va=va, guest=guest):
            # The stage-1 leaf moves to another page, then the requester is bumped
            pa = bench.data.alloc()
            if space.gstage is None:
                space.stage1.map(va, pa, PageSize.SIZE_4K, "rw")
            else:
                moved = guest + 0x8_0000
                space.gstage.map(moved, pa, PageSize.SIZE_4K, "rw", user=True)
                space.stage1.map(va, moved, PageSize.SIZE_4K, "rw")
            bench.inject("bump", 11)

        # The walk caches are warm, so the leaf is the walk's last read: the stage-1 leaf without
        # a G-stage, else the G-stage leaf of the final guest page. The bump comes once the leaf
        # is back, while the data page is checked.
        last = 1 + (LEVELS[g_mode] if g_mode != GMode.BARE else 0)
        old = space.expected(va)
        name = f"bump of the requester, {s1_mode.name}/{g_mode.name}"
        bench.at_read(last, lambda remap=remap: bench.after(bench.read_latency + 8, remap))
        result, reads = await bench.walk(space, va, index=1)
        expected = space.expected(va)
        wrong = mismatch(result, expected)
        if wrong:
            problems.append(f"{name}: {wrong}")
        if expected.paddr == old.paddr:
            problems.append(f"{name}: the remap left the model's translation unchanged")
        if reads <= last:
            problems.append(f"{name}: {reads} PTE reads, the walk was not restarted")
        dut._log.info(f"{name}: {reads} PTE reads, page {result['entry']['ppn']:#x}, "
                      f"first mapping {old.paddr >> 12:#x}")
    assert not problems, "; ".join(problems)


@cocotb.test()
async def table_page_denial_address(dut):
    """A denied stage-1 table page reports the guest physical address of the PTE about to be
    read, with V=0 its physical address. A denied G-stage table page reports the guest physical
    address that its G-stage walk translates: the PTE's for a stage-1 table page, the access's
    page for the final translation. The addresses come from the model's tables."""
    bench = await begin(dut, enclave=5)
    problems = []
    for number, (name, g_mode, denied, stage, level) in enumerate((
        ("stage-1 table, V=0", GMode.BARE, "s1", "s1", 1),
        ("stage-1 table, V=1", GMode.SV39X4, "s1", "s1", 0),
        ("G-stage table of a stage-1 table", GMode.SV39X4, "g_table", "g", 2),
        ("G-stage table of the final page", GMode.SV48X4, "g_final", "g", None),
    )):
        space = Space(bench, 5, S1Mode.SV39, g_mode, asid=0x500 + number, vmid=0x50 + number)
        # Every table index of the address is non-zero, so the PTE offset shows in the address
        va = 0x2_4A5B_6000 + number * 0x4000_0000
        guest = 0x7000_0000 + number * 0x40_0000
        space.map(va, guest=guest)
        if denied == "s1":
            want_gpa = space.stage1.pte_address(va, level, create=False)
            table = want_gpa & ~0xFFF
            host = table if space.gstage is None else space.gstage.lookup(table)
            bench.own.set_page(host, owned_by(7, key=7))
        elif denied == "g_table":
            # The G-stage leaf table of the stage-1 root page, so the first G-stage walk is denied
            want_gpa = space.stage1.pte_address(va, level, create=False)
            table = space.gstage.pte_address(want_gpa, 0, create=False) & ~0xFFF
            bench.own.set_page(table, owned_by(5, key=5))
        else:
            want_gpa = guest
            table = space.gstage.pte_address(guest, 0, create=False) & ~0xFFF
            bench.own.set_page(table, owned_by(5, key=5))
        expected = space.expected(va)
        result, _ = await bench.walk(space, va)
        got = (result["status"], result["own_denied"], result["g_stage"], result["implicit"],
               result["gpa"])
        want = (WALK_ACCESS_FAULT, 1, int(expected.stage == "g"), int(expected.implicit),
                want_gpa)
        dut._log.info(f"{name}: status, own_denied, g_stage, implicit, gpa "
                      f"{got[:4]} {got[4]:#x}, the model denies at stage {expected.stage}")
        if expected.ok or expected.stage != stage:
            problems.append(f"{name}: the model gives {expected.describe()}")
        if got != want:
            problems.append(f"{name}: {got}, expected {want}")
    assert not problems, "; ".join(problems)


@cocotb.test()
async def gvma_moves_guest_table(dut):
    """The host moves a VS-stage table page to another host page with a changed PTE and fences
    with hfence.gvma of the VMID. The stage-1 walk cache held the old host page of that table, so
    the next walk must not use it: it returns the model's translation through the moved table.
    A host bump in its place would leave the stale pointer, which the architecture allows only
    because the host always fences a G-stage change."""
    bench = await begin(dut, enclave=4)
    problems = []
    for number, (s1_mode, g_mode) in enumerate(((S1Mode.SV39, GMode.SV39X4),
                                                (S1Mode.SV48, GMode.SV48X4))):
        space = Space(bench, 4, s1_mode, g_mode, asid=0x600 + number, vmid=0x60 + number)
        va = 0x1_2345_6000 + number * 0x4000_0000
        guest = 0x6000_0000 + number * 0x40_0000
        space.map(va, guest=guest)
        space.map(va + 0x1000, guest=guest + 0x1000)
        name = f"{s1_mode.name}/{g_mode.name}"
        found, _ = await check_walk(bench, space, va, None, f"{name}, first walk")
        problems += found

        # Copy the leaf table to a new host page, point the second page elsewhere in the copy
        table = space.stage1.pte_address(va, 0, create=False) & ~0xFFF
        old_host = space.gstage.lookup(table)
        new_host = bench.s1_tables.alloc()
        for offset in range(0, 4096, 8):
            bench.memory.write64(new_host + offset, bench.memory.read64(old_host + offset))
        moved = guest + 0x8_0000
        space.gstage.map(moved, bench.data.alloc(), PageSize.SIZE_4K, "rw", user=True)
        entry = new_host + (space.stage1.pte_address(va + 0x1000, 0, create=False) & 0xFFF)
        bench.memory.write64(entry, space.stage1.get_pte(va + 0x1000, 0) & ~(((1 << 44) - 1) << 10)
                             | (moved >> 12) << 10)
        space.gstage.map(table, new_host, PageSize.SIZE_4K, "rw", user=True)
        bench.inject("inval", dict(g_stage=1, vmid_valid=1, vmid=space.ctx.vmid))
        for _ in range(4):
            await FallingEdge(dut.clk_i)

        expected = space.expected(va + 0x1000)
        found, _ = await check_walk(bench, space, va + 0x1000, None, f"{name}, after the move")
        problems += found
        if expected.paddr == space.gstage.lookup(guest + 0x1000):
            problems.append(f"{name}: the move left the model's translation unchanged")
    assert not problems, "; ".join(problems)
