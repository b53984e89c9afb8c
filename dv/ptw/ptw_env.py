"""Walker testbench: memory and page-table builder, ownership and read responders, walk driver."""

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, Timer

from model import Access, Context, FaultKind, GMode, Granule, Memory, OwnEntry, OwnState, PageSize, Priv, S1Mode
from model import packing
from model.constants import PTE_A, PTE_D, PTE_N, PTE_PBMT_SHIFT, PTE_PPN_SHIFT, PTE_R, PTE_U, PTE_V, PTE_W, PTE_X
from model.ownership import OwnAnswer
from model.units import answer_kind, bump_covers_context, inval_covers_context, request_result, walk_result

# Requests that the L1 may have waiting on a walk: (access type, hlvx)
ACCESSES = [(Access.LOAD, 0), (Access.STORE, 0), (Access.EXEC, 0), (Access.LOAD, 1)]

MQ_DEPTH = 8
CLOCK_PS = 12500


def make_pte(ppn, flags, pbmt=0, napot=False, reserved=0):
    """PTE from a page number and its low flag bits."""
    return ((PTE_N if napot else 0) | (pbmt << PTE_PBMT_SHIFT) | (reserved << 54)
            | (ppn << PTE_PPN_SHIFT) | flags) & ((1 << 64) - 1)


def pte_ppn(pte):
    return (pte >> PTE_PPN_SHIFT) & ((1 << 44) - 1)


def size_pages(size):
    return [1, 16, 1 << 9, 1 << 18, 1 << 27][size]


def size_level(size):
    return {0: 0, 1: 0, 2: 1, 3: 2, 4: 3}[size]


def value_of(handle):
    value = handle.value
    text = str(value)
    if not set(text) <= {"0", "1"}:
        raise AssertionError(f"{handle._name} is not resolvable: {text}")
    return int(text, 2)


class PageMemory(Memory):
    """The reference model's memory with a page allocator counted in page numbers."""

    def __init__(self, first_ppn=0x100):
        super().__init__()
        self.next_ppn = first_ppn

    def alloc(self, pages=1, align=1):
        ppn = (self.next_ppn + align - 1) // align * align
        self.next_ppn = ppn + pages
        return ppn

    def write(self, addr, value):
        self.write64(addr, value)

    def get(self, addr):
        return self.read64(addr)


class Ownership:
    """Ownership checker stand-in: explicit pages, else a rule by 2 MiB region."""

    def __init__(self, enclave):
        self.enclave = enclave
        self.pages = {}
        self.errors = set()

    def default(self, ppn):
        region = ppn >> 9
        granule = [Granule.ANY, Granule.SIZE_2M, Granule.SIZE_4K][region % 3]
        key = (region * 5 + (ppn * 3 if granule == Granule.SIZE_4K else 0)) % 64
        owner, state = self.enclave, OwnState.PRIVATE
        selector = (region + (ppn if granule == Granule.SIZE_4K else 0)) % 11
        if selector == 3:
            owner, state = (self.enclave + 1) % 64, OwnState.SHARED_READ
        elif selector == 5:
            owner, state = (self.enclave + 2) % 64, OwnState.SHARED_WRITE
        elif selector == 7:
            owner, state = 0, OwnState.PRIVATE
        return OwnEntry(owned=True, owner=owner, state=state, key=key), granule

    def page(self, ppn):
        """The answer for one page: an entry with owned clear when the check errs."""
        entry, granule = self.pages.get(ppn) or self.default(ppn)
        error = ppn in self.errors
        if error:
            entry = OwnEntry(owned=False, owner=entry.owner, state=entry.state, key=entry.key)
        return OwnAnswer(entry, granule, error)

    def __call__(self, pa):
        return self.page(pa >> 12)

    def set_page(self, ppn, owner, key=None, state=OwnState.PRIVATE, granule=Granule.SIZE_4K, owned=1):
        self.pages[ppn] = (OwnEntry(owned=bool(owned), owner=owner, state=OwnState(state),
                                    key=(ppn * 7) % 64 if key is None else key), Granule(granule))


class GStage:
    """G-stage page tables in host memory."""

    def __init__(self, memory, ownership, mode):
        self.memory = memory
        self.ownership = ownership
        self.mode = mode
        self.top = 3 if mode == GMode.SV48X4 else 2
        self.root = memory.alloc(4, 4)
        for page in range(4):
            ownership.set_page(self.root + page, 0)

    def slot(self, gppn, level):
        if level == self.top:
            index = (gppn >> (9 * level)) & 0x7FF
            return (self.root + (index >> 9)) * 4096 + (index & 0x1FF) * 8
        return None

    def map(self, gppn, hppn, size, flags=PTE_V | PTE_R | PTE_W | PTE_X | PTE_U | PTE_A | PTE_D,
            pbmt=0):
        """Install a leaf; False when another mapping is in the way."""
        leaf_level = size_level(size)
        gppn &= ~(size_pages(size) - 1)
        level = self.top
        table = self.root
        while True:
            index_bits = 11 if level == self.top else 9
            index = (gppn >> (9 * level)) & ((1 << index_bits) - 1)
            addr = table * 4096 + index * 8
            pte = self.memory.get(addr)
            if level == leaf_level:
                if pte & PTE_V:
                    return False
                napot = size == PageSize.SIZE_64K
                ppn = (hppn & ~0xF) | 0x8 if napot else hppn
                for j in range(16 if napot else 1):
                    self.memory.write(addr + 8 * j, make_pte(ppn, flags, pbmt=pbmt, napot=napot))
                return True
            if pte & PTE_V:
                if pte & (PTE_R | PTE_X):
                    return False
                table = (pte >> 10) & ((1 << 44) - 1)
            else:
                new = self.memory.alloc()
                self.ownership.set_page(new, 0)
                self.memory.write(addr, make_pte(new, PTE_V))
                table = new
            level -= 1

    def ensure_page(self, gppn):
        """Map one guest page with a 4 KiB leaf to a new host page, or return its host page."""
        host = self.translate(gppn)
        if host is not None:
            return host
        hppn = self.memory.alloc()
        if not self.map(gppn, hppn, PageSize.SIZE_4K):
            raise AssertionError(f"guest page {gppn:#x} cannot be mapped")
        return hppn

    def path(self, gppn):
        """(level, host address) of every PTE that a walk of gppn reads, root first."""
        steps = []
        level = self.top
        table = self.root
        while True:
            index_bits = 11 if level == self.top else 9
            index = (gppn >> (9 * level)) & ((1 << index_bits) - 1)
            addr = table * 4096 + index * 8
            steps.append((level, addr))
            pte = self.memory.get(addr)
            if not pte & PTE_V or pte & (PTE_R | PTE_X) or level == 0:
                return steps
            table = (pte >> 10) & ((1 << 44) - 1)
            level -= 1

    def translate(self, gppn):
        level = self.top
        table = self.root
        while True:
            index_bits = 11 if level == self.top else 9
            index = (gppn >> (9 * level)) & ((1 << index_bits) - 1)
            pte = self.memory.get(table * 4096 + index * 8)
            if not pte & PTE_V:
                return None
            ppn = (pte >> 10) & ((1 << 44) - 1)
            if pte & (PTE_R | PTE_X):
                low = 9 * level
                return (ppn & ~((1 << low) - 1)) | (gppn & ((1 << low) - 1))
            table = ppn
            level -= 1


class S1Stage:
    """Stage-1 page tables, in guest pages when a G-stage is given."""

    def __init__(self, memory, ownership, mode, enclave, gstage=None, guest_first=0x40000):
        self.memory = memory
        self.ownership = ownership
        self.mode = mode
        self.enclave = enclave
        self.gstage = gstage
        self.top = 3 if mode == S1Mode.SV48 else 2
        self.next_guest = guest_first
        self.host_of = {}
        self.root = self.new_table()

    def new_table(self):
        if self.gstage is None:
            page = self.memory.alloc()
            host = page
        else:
            page = self.next_guest
            self.next_guest += 1
            host = self.gstage.ensure_page(page)
        self.host_of[page] = host
        self.ownership.set_page(host, self.enclave)
        return page

    def pte_addr(self, table, index):
        return self.host_of[table] * 4096 + index * 8

    def map(self, vpn, gppn, size, flags=PTE_V | PTE_R | PTE_W | PTE_X | PTE_U | PTE_A | PTE_D,
            pbmt=0, pointer_flags=PTE_V):
        leaf_level = size_level(size)
        vpn &= ~(size_pages(size) - 1)
        level = self.top
        table = self.root
        while True:
            index = (vpn >> (9 * level)) & 0x1FF
            addr = self.pte_addr(table, index)
            pte = self.memory.get(addr)
            if level == leaf_level:
                if pte & PTE_V:
                    return None
                napot = size == PageSize.SIZE_64K
                ppn = (gppn & ~0xF) | 0x8 if napot else gppn
                for j in range(16 if napot else 1):
                    self.memory.write(addr + 8 * j, make_pte(ppn, flags, pbmt=pbmt, napot=napot))
                return addr
            if pte & PTE_V:
                if pte & (PTE_R | PTE_X):
                    return None
                table = (pte >> 10) & ((1 << 44) - 1)
                if table not in self.host_of:
                    return None
            else:
                new = self.new_table()
                self.memory.write(addr, make_pte(new, pointer_flags))
                table = new
            level -= 1

    def path(self, vpn):
        """(level, host address, table guest page) of every PTE that a walk of vpn reads."""
        steps = []
        level = self.top
        table = self.root
        while True:
            index = (vpn >> (9 * level)) & 0x1FF
            addr = self.pte_addr(table, index)
            steps.append((level, addr, table))
            pte = self.memory.get(addr)
            if not pte & PTE_V or pte & (PTE_R | PTE_X) or level == 0:
                return steps
            table = (pte >> 10) & ((1 << 44) - 1)
            level -= 1

    def leaf_addr(self, vpn):
        """Host address of the PTE that ends the walk of vpn, and its level."""
        level = self.top
        table = self.root
        while True:
            index = (vpn >> (9 * level)) & 0x1FF
            addr = self.pte_addr(table, index)
            pte = self.memory.get(addr)
            if not pte & PTE_V or pte & (PTE_R | PTE_X) or level == 0:
                return addr, level
            table = (pte >> 10) & ((1 << 44) - 1)
            level -= 1


class PtwEnv:
    """Drives pgo_ptw_tb cycle by cycle from one loop: inputs at the falling edge, sampling after."""

    def __init__(self, dut, seed=1, enclave=1):
        self.dut = dut
        self.rng = random.Random(seed)
        self.memory = PageMemory()
        self.ownership = Ownership(enclave)
        self.read_latency = 40
        self.read_jitter = 0
        self.own_latency = 40
        self.own_jitter = 0
        self.read_ready_chance = 1.0
        self.own_ready_chance = 1.0
        self.cycle = 0
        self.queue = deque()
        self.in_flight = {}
        self.free_indices = list(range(MQ_DEPTH))
        self.read_pending = []
        self.own_pending = []
        self.read_tags = set()
        self.own_tags = set()
        self.responses = []
        self.errors = []
        self.events = {}
        self.compare = True
        self.reads = 0
        self.read_addresses = []
        self.checks = 0
        self.stale_events = {}
        self.current_req = None
        self.running = False
        self.in_reset = False
        self.hold = False
        self.check_hooks = []
        self.check_log = []
        self.read_log = []
        self.busy_log = None

    # Setup
    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk_i, CLOCK_PS, unit="ps").start())
        for name in ("l2_ptw_walk_valid_i", "own_ptw_req_ready_i", "own_ptw_resp_valid_i",
                     "axi_ptw_read_ready_i", "axi_ptw_resp_valid_i", "epoch_bump_valid_i",
                     "sdn_inval_valid_i", "l2_sdn_inval_ready_i", "epoch_hold_i"):
            getattr(dut, name).value = 0
        for name in ("l2_ptw_walk_req_i", "own_ptw_resp_i", "axi_ptw_resp_i", "epoch_bump_i",
                     "sdn_inval_i"):
            getattr(dut, name).value = 0
        for handle, layout in ((dut.l2_ptw_walk_req_i, packing.WALK_REQ),
                               (dut.ptw_l2_walk_resp_o, packing.WALK_RESP),
                               (dut.ptw_own_req_o, packing.OWN_REQ), (dut.own_ptw_resp_i, packing.OWN_RESP),
                               (dut.ptw_axi_read_o, packing.READ_REQ), (dut.axi_ptw_resp_i, packing.READ_RESP),
                               (dut.sdn_inval_i, packing.INVAL)):
            assert len(handle) == packing.width(layout), f"{handle._name}: {len(handle)} bits"
        dut.rst_ni.value = 0
        await Timer(3 * CLOCK_PS, unit="ps")
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        self.running = True
        cocotb.start_soon(self.loop())

    def context(self, **fields):
        """A model Context of the bench's enclave, supervisor, with PBMTE set at both stages."""
        values = dict(enclave=self.ownership.enclave, priv=Priv.S, s1_mode=S1Mode.SV39,
                      pbmte_s1=True, pbmte_g=True)
        values.update(fields)
        values["s1_mode"] = S1Mode(values["s1_mode"])
        values["g_mode"] = GMode(values.get("g_mode", GMode.BARE))
        values["priv"] = Priv(values["priv"])
        return Context(**values)

    def expected(self, ctx, vpn):
        """The reference model's result of one walk on the memory and ownership as they are now."""
        return walk_result(self.memory, ctx, vpn, own=self.ownership)

    async def reset(self, cycles=3):
        """Reset in mid-traffic: everything in flight is dropped on both sides."""
        dut = self.dut
        await FallingEdge(dut.clk_i)
        self.in_reset = True
        dut.rst_ni.value = 0
        for _ in range(cycles):
            await ReadOnly()
            for name in ("ptw_l2_walk_ready_o", "ptw_l2_walk_valid_o", "ptw_own_req_valid_o",
                         "ptw_axi_read_valid_o"):
                if value_of(getattr(dut, name)):
                    self.errors.append(f"cycle {self.cycle}: {name} high in reset")
            await FallingEdge(dut.clk_i)
        self.queue.extendleft(reversed([(ctx, vpn) for ctx, vpn, _ in self.in_flight.values()]))
        if self.current_req is not None:
            self.queue.appendleft(self.current_req[1:])
        self.current_req = None
        self.in_flight.clear()
        self.free_indices = list(range(MQ_DEPTH))
        self.read_pending.clear()
        self.own_pending.clear()
        self.read_tags.clear()
        self.own_tags.clear()
        dut.rst_ni.value = 1
        self.in_reset = False

    # Walks
    def submit(self, ctx, vpn):
        self.queue.append((ctx, vpn))

    def schedule(self, cycle, action):
        self.events.setdefault(cycle, []).append(action)

    async def drain(self, limit=200000):
        start = self.cycle
        while self.queue or self.in_flight or self.current_req is not None:
            await FallingEdge(self.dut.clk_i)
            if self.cycle - start > limit:
                raise AssertionError(f"walks did not finish in {limit} cycles: {len(self.in_flight)} in flight")
        for _ in range(4):
            await FallingEdge(self.dut.clk_i)
        assert not self.read_pending and not self.own_pending, "answers left over after the last walk"

    def check_errors(self):
        if self.errors:
            for line in self.errors[:10]:
                self.dut._log.error(line)
            raise AssertionError(f"{len(self.errors)} mismatches, first: {self.errors[0]}")

    # Per-cycle loop
    async def loop(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk_i)
            self.cycle += 1
            if self.in_reset:
                for name in ("l2_ptw_walk_valid_i", "own_ptw_resp_valid_i", "axi_ptw_resp_valid_i",
                             "epoch_bump_valid_i", "sdn_inval_valid_i"):
                    getattr(dut, name).value = 0
                continue
            stale = False
            bump = False
            inval = None
            for action in self.events.pop(self.cycle, []):
                kind = action[0]
                if kind == "bump":
                    bump = True
                elif kind == "inval":
                    inval = action[1]
                elif kind == "call":
                    action[1]()

            # Walk request
            if self.current_req is None and self.queue and self.free_indices:
                ctx, vpn = self.queue.popleft()
                index = self.free_indices.pop(0)
                self.current_req = (index, ctx, vpn)
            if self.current_req is not None:
                index, ctx, vpn = self.current_req
                dut.l2_ptw_walk_valid_i.value = 1
                dut.l2_ptw_walk_req_i.value = packing.pack(packing.WALK_REQ, index=index, vpn=vpn,
                                                           ctx=ctx)
            else:
                dut.l2_ptw_walk_valid_i.value = 0

            # Answers due in this cycle, one of each kind
            self.read_pending.sort(key=lambda item: item[0])
            if self.read_pending and self.read_pending[0][0] <= self.cycle:
                _, tag, data, error = self.read_pending.pop(0)
                dut.axi_ptw_resp_valid_i.value = 1
                dut.axi_ptw_resp_i.value = packing.pack(packing.READ_RESP, tag=tag, data=data, error=error)
                self.read_tags.discard(tag)
            else:
                dut.axi_ptw_resp_valid_i.value = 0
            self.own_pending.sort(key=lambda item: item[0])
            if self.own_pending and self.own_pending[0][0] <= self.cycle:
                _, tag, answer = self.own_pending.pop(0)
                entry = answer.entry
                dut.own_ptw_resp_valid_i.value = 1
                dut.own_ptw_resp_i.value = packing.pack(packing.OWN_RESP, tag=tag, entry=dict(
                    owned=entry.owned, owner=entry.owner, state=entry.state, key=entry.key),
                    granule=answer.granule, error=answer.error)
                self.own_tags.discard(tag)
                for check in reversed(self.check_log):
                    if check["tag"] == tag and check["answer"] is None:
                        check["answer"] = self.cycle
                        break
            else:
                dut.own_ptw_resp_valid_i.value = 0

            # While a bump waits the ownership checker takes no new check
            dut.epoch_hold_i.value = int(self.hold)
            read_ready = int(self.rng.random() < self.read_ready_chance)
            own_ready = int(self.rng.random() < self.own_ready_chance and not self.hold)
            dut.axi_ptw_read_ready_i.value = read_ready
            dut.own_ptw_req_ready_i.value = own_ready

            # Bump and invalidation
            dut.epoch_bump_valid_i.value = int(bump)
            dut.epoch_bump_i.value = self.ownership.enclave
            inval_ready = 1
            dut.sdn_inval_valid_i.value = int(inval is not None)
            dut.sdn_inval_i.value = packing.pack(packing.INVAL, inval or {})
            dut.l2_sdn_inval_ready_i.value = inval_ready
            events = []
            if bump:
                events.append(("bump", self.ownership.enclave))
            if inval is not None:
                events.append(("inval", {name: inval.get(name, 0) for name, _ in packing.INVAL}))
            if events:
                self.stale_events[self.cycle] = events

            await ReadOnly()
            if self.busy_log is not None:
                self.busy_log[self.cycle] = value_of(dut.u_ptw.ptw_epoch_busy_o)

            # Handshakes at the coming edge
            if self.current_req is not None and value_of(dut.ptw_l2_walk_ready_o):
                index, ctx, vpn = self.current_req
                self.in_flight[index] = (ctx, vpn, self.cycle)
                self.current_req = None
            if value_of(dut.ptw_axi_read_valid_o) and read_ready:
                request = packing.unpack(packing.READ_REQ, value_of(dut.ptw_axi_read_o))
                tag = request["tag"]
                if tag in self.read_tags:
                    self.errors.append(f"cycle {self.cycle}: read tag {tag} reused while outstanding")
                self.read_tags.add(tag)
                addr = request["addr"]
                due = self.cycle + self.read_latency + self.rng.randint(0, self.read_jitter)
                self.read_pending.append((due, tag, self.memory.get(addr), int(self.memory.read_error(addr))))
                self.reads += 1
                self.read_addresses.append(addr)
                self.read_log.append((addr, self.cycle, due))
                if addr & 7:
                    self.errors.append(f"cycle {self.cycle}: unaligned PTE read {addr:#x}")
                # A table page is read with the key index of its ownership entry
                key = self.ownership(addr).entry.key
                if request["key"] != key:
                    self.errors.append(f"cycle {self.cycle}: read of {addr:#x} with key {request['key']},"
                                       f" its page has key {key}")
            if value_of(dut.ptw_own_req_valid_o) and own_ready:
                request = packing.unpack(packing.OWN_REQ, value_of(dut.ptw_own_req_o))
                tag = request["tag"]
                if tag in self.own_tags:
                    self.errors.append(f"cycle {self.cycle}: ownership tag {tag} reused while outstanding")
                self.own_tags.add(tag)
                due = self.cycle + self.own_latency + self.rng.randint(0, self.own_jitter)
                self.own_pending.append((due, tag, self.ownership.page(request["ppn"])))
                self.checks += 1
                check = dict(tag=tag, ppn=request["ppn"], cycle=self.cycle, answer=None)
                self.check_log.append(check)
                for hook in self.check_hooks:
                    hook(check)
            if value_of(dut.ptw_l2_walk_valid_o):
                self.collect(packing.unpack(packing.WALK_RESP, value_of(dut.ptw_l2_walk_resp_o)))

    def stale_cause(self, ctx, cycle):
        """The bump or invalidation of a cycle that makes a walk of ctx stale, if any."""
        for kind, value in self.stale_events.get(cycle, []):
            if kind == "bump" and bump_covers_context(ctx, value):
                return f"bump of enclave {value}"
            if kind == "inval" and inval_covers_context(ctx, value):
                return f"invalidation {value}"
        return None

    def collect(self, response):
        index = response["index"]
        if index not in self.in_flight:
            self.errors.append(f"cycle {self.cycle}: answer for index {index} with no walk")
            return
        ctx, vpn, start = self.in_flight.pop(index)
        self.free_indices.append(index)
        result = response["result"]
        self.responses.append((self.cycle, ctx, vpn, result, start))
        cause = self.stale_cause(ctx, self.cycle)
        if cause is not None:
            self.errors.append(f"cycle {self.cycle}: walk of vpn {vpn:#x} answered in the cycle of a {cause}")
        if self.compare:
            expected = self.expected(ctx, vpn)
            problems = expected.differences(result) + self.answer_mismatch(ctx, vpn, result)
            if problems:
                self.errors.append(f"cycle {self.cycle} vpn {vpn:#x} modes {ctx.s1_mode.name}/{ctx.g_mode.name}: "
                                   + ", ".join(problems))

    def answer_mismatch(self, ctx, vpn, result):
        """The L1's answer from the result, for each access type, against the model's answer to
        that request."""
        wrong = []
        for access, hlvx in ACCESSES:
            got = answer_kind(result, access, hlvx, ctx)
            want = request_result(self.memory, ctx, vpn, access, hlvx, own=self.ownership)
            name = "hlvx" if hlvx else access.name.lower()
            if got != want.fault:
                wrong.append(f"{name} answered {got.name}, expected {want.fault.name} ({want.reason})")
            elif got == FaultKind.GUEST_PAGE and (result["gpa"], result["implicit"]) != (want.gpa, want.implicit):
                wrong.append(f"{name} guest fault at gpa {result['gpa']:#x} implicit {result['implicit']},"
                             f" expected {want.gpa:#x} implicit {int(want.implicit)}")
        return wrong

    def summary(self):
        counts = {}
        for _, _, _, result, _ in self.responses:
            if result["status"] == FaultKind.NONE:
                key = ("leaf", PageSize(result["entry"]["s1_size"]).name, PageSize(result["entry"]["size"]).name)
            else:
                key = (FaultKind(result["status"]).name,)
            counts[key] = counts.get(key, 0) + 1
        return counts
