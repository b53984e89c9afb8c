"""Top-level environment: the ring bench joined to the reference model, with the scoreboards."""

import warnings
from dataclasses import replace

import cocotb
from cocotb.triggers import Lock

from model import (Access, Allocator, CsrSelect, Fence, FenceKind, GMode, GuestSpace, HostSpace,
                   Model, OwnConfig, OwnershipTable, OwnState, PageSize, PageTable, PortContext,
                   Priv, RegionKind, Response, S1Mode, own_lookup, owned_by, pack_fence, rights,
                   satp_value)
from model import Request as ModelRequest

import tb_regs as regs
from tb_bench import Bench, as_int
from tb_types import NODES, RING_ACK, RING_COMMAND, RING_MSG

warnings.filterwarnings("ignore", category=DeprecationWarning)

# Physical memory plan, 40-bit addresses
OWN_BASE = 0x00_4000_0000
OWN_LIMIT = 0x7FFFF
OWN_TABLE_PAGES = 0x00_6000_0000
TABLE_REGIONS = 0x00_8000_0000
DATA_4K = 0x01_0000_0000
DATA_2M = 0x02_0000_0000
DATA_1G = 0x04_0000_0000
DATA_512G = 0x80_0000_0000
LOG_BASE = 0x00_7000_0000
GUEST_TABLES = 0x00_1000_0000
GUEST_DATA = 0x00_4000_0000
REGION = 1 << 21
PAGE_ENTRY_ARRAY = 512 * 2
TABLE_POINTER_MASK = ((1 << 40) - 1) & ~0xFFF

SIZE_BYTES = {PageSize.SIZE_4K: 1 << 12, PageSize.SIZE_64K: 1 << 16, PageSize.SIZE_2M: 1 << 21,
              PageSize.SIZE_1G: 1 << 30, PageSize.SIZE_512G: 1 << 39}
NEED = {Access.LOAD: "read", Access.STORE: "write", Access.AMO: "write", Access.EXEC: "execute"}


class PageOrder:
    """Answers to the misses of one port, page and translation context, in acceptance order.

    The context is the one the interface specification gives under Requests. Privilege,
    access type and HLVX are fields of the request, so requests that differ only in them
    share a group. An L1 hit is answered in the cycle after it is accepted and may pass an
    older miss, so only answers that came later are held to the order.
    """

    def __init__(self, bench):
        self.bench = bench
        self.waiting = {}

    @staticmethod
    def key(request, ctx):
        return request.node, request.port, request.vaddr >> 12, replace(ctx, priv=Priv.S)

    def accepted(self, request, ctx):
        request.order_key = self.key(request, ctx)
        self.waiting.setdefault(request.order_key, []).append(request)

    def answered(self, request):
        group = self.waiting.get(getattr(request, "order_key", None))
        if not group or request not in group:
            return
        older = group[:group.index(request)]
        group.remove(request)
        if not group:
            del self.waiting[request.order_key]
        if older and request.latency > 1:
            self.bench.fail(f"{request.describe()} answered before the older miss of its page "
                            f"and context on its port: {older[0].describe()}")

    def reset(self, node):
        self.waiting = {key: group for key, group in self.waiting.items() if key[0] != node}


class Space:
    """Page tables of one translation context, with their table pages owned as the walk needs."""

    def __init__(self, env, enclave, s1_mode, g_mode, asid=0, vmid=0, virt=None):
        self.env = env
        self.enclave = enclave
        self.s1_mode = S1Mode(s1_mode)
        self.g_mode = GMode(g_mode)
        self.asid = asid
        self.vmid = vmid
        self.virt = bool(virt) if virt is not None else self.g_mode != GMode.BARE
        self.gstage = None
        self.stage1 = None
        self.guest_tables = Allocator(GUEST_TABLES, 1 << 28)
        self.guest_next = GUEST_DATA
        if self.g_mode != GMode.BARE:
            self.gstage = PageTable(HostSpace(env.model.memory, env.table_allocator(0)), self.g_mode)
        if self.s1_mode != S1Mode.BARE:
            if self.gstage is not None:
                space = GuestSpace(self.gstage, env.table_allocator(enclave), self.guest_tables)
            else:
                space = HostSpace(env.model.memory, env.table_allocator(enclave))
            self.stage1 = PageTable(space, self.s1_mode)

    def csr_writes(self):
        """Context CSR writes that select this space."""
        writes = [(CsrSelect.ENCLAVE, self.enclave)]
        root = self.stage1.root_ppn if self.stage1 else 0
        if self.virt:
            writes.append((CsrSelect.VSATP, satp_value(self.s1_mode, self.asid, root)))
            g_root = self.gstage.root_ppn if self.gstage else 0
            hgatp = satp_value(self.g_mode, 0, g_root) | (self.vmid & 0x3FFF) << 44
            writes.append((CsrSelect.HGATP, hgatp))
        else:
            writes.append((CsrSelect.SATP, satp_value(self.s1_mode, self.asid, root)))
        return writes

    def map(self, va, pa, size=PageSize.SIZE_4K, perms="rwx", g_size=None, gpa=None, user=False,
            **fields):
        """Map va to pa through both stages; the G-stage leaf is g_size (the same size by default)."""
        size = PageSize(size)
        g_perms = fields.pop("g_perms", "rwx")
        g_fields = fields.pop("g_fields", {})
        if self.gstage is None:
            if self.stage1 is not None:
                self.stage1.map(va, pa, size, perms, user=user, **fields)
            return pa
        g_size = PageSize(g_size if g_size is not None else size)
        if self.stage1 is None:
            gpa = va
        elif gpa is None:
            span = max(SIZE_BYTES[size], SIZE_BYTES[g_size])
            gpa = (self.guest_next + span - 1) & ~(span - 1)
            self.guest_next = gpa + span
        if self.stage1 is not None:
            self.stage1.map(va, gpa, size, perms, user=user, **fields)
        span = SIZE_BYTES[g_size]
        g_fields.setdefault("user", True)
        self.gstage.map(gpa & ~(span - 1), pa & ~(span - 1), g_size, g_perms, **g_fields)
        return pa


class Env:
    """Bench, reference model and monitor operations of one test."""

    def __init__(self, dut, seed=1, name="test", own_enable=True):
        self.dut = dut
        self.bench = Bench(dut, seed, name)
        self.random = self.bench.random
        self.model = Model(instances=NODES)
        self.memory = self.model.memory
        self.table_pointers = {}
        self.memory.listeners.append(self._note_table_pointer)
        self.bench.memory.attach(self.memory)
        self.own = OwnershipTable(self.memory, Allocator(OWN_TABLE_PAGES, 1 << 28), OWN_LIMIT,
                                  base=OWN_BASE)
        self.own_enable = own_enable
        self.own_dirty = False
        self.region_next = TABLE_REGIONS
        self.region_allocators = {}
        self.data_next = {PageSize.SIZE_4K: DATA_4K, PageSize.SIZE_2M: DATA_2M,
                          PageSize.SIZE_1G: DATA_1G}
        self.own_registers = [dict.fromkeys((regs.OWN_BASE_LO, regs.OWN_BASE_HI, regs.OWN_LIMIT,
                                             regs.OWN_CTRL), 0) for _ in range(NODES)]
        self.shootdowns = [None] * NODES
        self.done_checks = []
        self.epoch_lock = Lock()
        self.touched = {0}
        self.orphans = []
        self.bump_writes = {}
        self.epoch_select = [0] * NODES
        self.parked_bumps = {}
        self.retired_at = {}
        self.measurements = []
        self.check_ownership = True
        self.translations = 0
        self.faults = 0
        self.key_floor = [0] * NODES
        self.read_keys = {}
        self.reads_checked = 0
        bench = self.bench
        self.order = PageOrder(bench)
        bench.memory.read_hooks.append(self._on_read)
        bench.cycle_hooks.append(self._on_cycle)
        bench.accept_hooks.append(self._on_accept)
        bench.response_hooks.append(self._on_response)
        bench.retire_hooks.append(self._on_retire)
        bench.csr_hooks.append(self._on_csr)
        bench.fence_hooks.append(self._on_fence)
        bench.apb_hooks.append(self._on_apb)
        bench.reset_hooks.append(self._on_reset)
        bench.sample_hooks.append(self._watch_ring)

    @property
    def sizes(self):
        """Unit sizes of the compiled design, known once the bench has started."""
        return self.bench.sizes

    # Set-up
    async def start(self, watchdog=20000, own=None):
        await self.bench.start(watchdog)
        await self.bench.reset_all()
        self.own_enable = self.own_enable if own is None else own
        if self.own_enable:
            await self.enable_ownership()

    def table_allocator(self, owner):
        """Allocator of table pages inside 2 MiB regions owned uniformly by one enclave."""
        allocator = self.region_allocators.get(owner)
        if allocator is None or allocator.next + (1 << 14) > allocator.limit:
            base = self.region_next
            self.region_next += REGION
            self.own.set_uniform(self.own.region_of(base), owned_by(owner, key=owner & 0x3F))
            allocator = Allocator(base, REGION)
            self.region_allocators[owner] = allocator
        return allocator

    def data(self, size=PageSize.SIZE_4K):
        """Fresh physical block of a page size, aligned to it."""
        size = PageSize(size)
        if size == PageSize.SIZE_512G:
            return DATA_512G
        pool = {PageSize.SIZE_64K: PageSize.SIZE_2M}.get(size, size)
        span = SIZE_BYTES[size]
        address = (self.data_next[pool] + span - 1) & ~(span - 1)
        self.data_next[pool] = address + span
        return address

    def space(self, enclave=0, s1_mode=S1Mode.SV39, g_mode=GMode.BARE, asid=1, vmid=1, virt=None):
        return Space(self, enclave, s1_mode, g_mode, asid, vmid, virt)

    def own_page(self, pa, size, owner, key=None, state=0, uniform=True):
        """Give the pages of [pa, pa+size) to an owner, with uniform regions unless told not to.

        The ownership cache may keep a word that a test rewrites, so a change is followed by a
        flush (a write to OWN_CTRL) before the next access that the environment makes.
        """
        entry = owned_by(owner, key=owner if key is None else key, state=state)
        if uniform:
            self.own.set_range(pa, max(size, 1 << 12), entry)
        else:
            for page in range(pa, pa + max(size, 1 << 12), 1 << 12):
                self.own.set_page(page, entry)
        self.own_dirty = True
        return entry

    def set_own_entry(self, pa, entry):
        self.own.set_page(pa, entry)
        self.own_dirty = True

    async def flush_ownership(self, nodes=range(NODES)):
        for node in nodes:
            if self.bench.reset_n[node]:
                await self.bench.monitors[node].write(regs.OWN_CTRL, int(self.own_enable))
        self.own_dirty = False

    async def select(self, node, space, sum_bit=False, mxr=False, pbmte=False):
        """Point a core at a space and wait until the writes have reached the block."""
        core = self.bench.cores[node]
        writes = list(space.csr_writes())
        status = (int(sum_bit) << 18) | (int(mxr) << 19)
        writes.append((CsrSelect.VSSTATUS if space.virt else CsrSelect.MSTATUS, status))
        if space.virt:
            writes.append((CsrSelect.MSTATUS, int(mxr) << 19))
        envcfg = int(pbmte) << 62
        writes.append((CsrSelect.MENVCFG, envcfg))
        writes.append((CsrSelect.HENVCFG, envcfg))
        event = None
        for select, data in writes:
            event = core.write_csr(select, data)
        await self.bench.wait_event(event, 100, f"context CSR writes of node {node}")
        await self.bench.cycles(1)

    async def write_csr(self, node, select, data):
        event = self.bench.cores[node].write_csr(select, data)
        await self.bench.wait_event(event, 100, f"CSR write of node {node}")

    # Monitor operations
    async def enable_ownership(self, nodes=range(NODES), enable=True):
        self.own_enable = enable
        self.own_dirty = False
        for node in nodes:
            monitor = self.bench.monitors[node]
            await monitor.write(regs.OWN_BASE_LO, OWN_BASE & 0xFFFFFFF8)
            await monitor.write(regs.OWN_BASE_HI, OWN_BASE >> 32)
            await monitor.write(regs.OWN_LIMIT, OWN_LIMIT)
            await monitor.write(regs.OWN_CTRL, int(enable))

    async def epoch_bump(self, node, enclave):
        return await self.bench.monitors[node].write(regs.EPOCH_BUMP, enclave)

    async def shootdown(self, node, enclave, scope_all=True, wait=True, limit=4000,
                        expect_error=False, retry=False):
        """Write SHOOTDOWN and, when asked, poll SD_STATUS until DONE.

        With retry the write is repeated while it is refused, as it is until the node's reset
        announcement has come back around the ring.
        """
        data = enclave | (regs.SHOOTDOWN_SCOPE_ALL if scope_all else 0)
        monitor = self.bench.monitors[node]
        write = await monitor.write(regs.SHOOTDOWN, data,
                                    expect_error=None if retry else expect_error)
        tries = 1
        while retry and write["error"]:
            if tries >= 64:
                self.bench.fail(f"node {node}: SHOOTDOWN refused {tries} times in a row")
            await self.bench.cycles(16)
            write = await monitor.write(regs.SHOOTDOWN, data, expect_error=None)
            tries += 1
        if not wait or write["error"]:
            return write
        return await self.wait_done(node, limit)

    async def wait_done(self, node, limit=4000, allow_timeout=False):
        """Poll SD_STATUS back to back until DONE (or TIMEOUT when allowed); returns the record."""
        record = self.shootdowns[node]
        monitor = self.bench.monitors[node]
        start = self.bench.cycle
        while True:
            transfer = await monitor.read_transfer(regs.SD_STATUS)
            status = transfer["data"] or 0
            if status & regs.SD_TIMEOUT_BIT:
                if allow_timeout:
                    record["status"] = "timeout"
                    await self.reconcile(record, transfer["cycle"])
                    return record
                self.bench.fail(f"node {node}: shootdown of enclave {record['enclave']} "
                                f"timed out (SD_STATUS {status:#x}, cycle {transfer['cycle']})")
            if status & regs.SD_DONE:
                record["status"] = "done"
                self.shootdown_ended(node, transfer["cycle"])
                await self.settle_epochs()
                return record
            if self.bench.cycle - start > limit:
                self.bench.fail(f"timeout: node {node} shootdown of enclave {record['enclave']}"
                                f" not DONE within {limit} cycles (SD_STATUS {status:#x})")

    async def timed_shootdown(self, node, enclave, limit=4000):
        """Shootdown with its latency from the SHOOTDOWN write to DONE.

        DONE is taken as the earlier of the SD_STATUS read that shows it and the rise of the
        interrupt with only the shootdown-done source enabled, both of which can only be late.
        """
        monitor = self.bench.monitors[node]
        await monitor.write(regs.IRQ_ENABLE, regs.IRQ_SHOOTDOWN_DONE)
        await monitor.write(regs.IRQ_STATUS, 0x1F)
        rises = len(self.bench.irq_rise[node])
        record = await self.shootdown(node, enclave, limit=limit)
        done = record["done_cycle"]
        later = [cycle for cycle in self.bench.irq_rise[node][rises:] if cycle > record["write_cycle"]]
        if later:
            done = min(done, later[0])
        record["latency"] = done - record["write_cycle"]
        await monitor.write(regs.IRQ_ENABLE, 0)
        await monitor.write(regs.IRQ_STATUS, 0x1F)
        return record

    async def reconcile(self, record, cycle):
        """After a timeout, keep the bumps that the epoch read-back shows and drop the others."""
        record["done_cycle"] = cycle
        enclave = record["enclave"]
        for index, handle in record["handles"]:
            if handle.end is not None or not self.bench.reset_n[index]:
                continue
            epoch, _, _ = await self.read_epoch(index, enclave)
            bumps = self.model.instances[index].bumps
            most = self.model.epoch_range(index, enclave)[1]
            if handle in bumps and epoch == most % 256:
                self.model.bump_end(index, handle, time=self.bench.cycle)
            elif handle in bumps:
                bumps.remove(handle)

    async def reconcile_orphans(self):
        """Settle the bumps of shootdowns whose initiator was reset before DONE."""
        while self.orphans:
            record = self.orphans.pop()
            await self.reconcile(record, self.bench.cycle)

    async def settle_epochs(self, nodes=range(NODES)):
        """Learn how many bumps crossing shootdowns took, once none of them waits.

        Two shootdowns of one enclave that wait at an instance together may share one bump,
        so the model knows only a range. The epoch read back must lie in it, and the model
        then takes that count.
        """
        async with self.epoch_lock:
            for node in nodes:
                for enclave in self.model.unsettled(node):
                    if not self.bench.reset_n[node]:
                        continue
                    bumps = self.model.instances[node].bumps
                    known = len(bumps)
                    epoch, _, _ = await self.read_epoch(node, enclave)
                    if bumps is not self.model.instances[node].bumps or len(bumps) != known:
                        continue
                    ok, why = self.model.settle(node, enclave, epoch)
                    if not ok:
                        self.bench.fail(f"node {node}: epoch after crossing shootdowns: {why}")
        for record in list(self.done_checks):
            self.check_done_record(record)
            if not self._waits_for_count(record):
                self.done_checks.remove(record)

    def _waits_for_count(self, record):
        return any(not bump.settled for index in record["check_nodes"]
                   for bump in self.model.instances[index].bumps
                   if bump.enclave == record["enclave"])

    async def read_epoch(self, node, enclave):
        """(epoch, current count, previous count) from EPOCH_VALUE."""
        monitor = self.bench.monitors[node]
        await monitor.write(regs.EPOCH_SELECT, enclave)
        value = await monitor.read(regs.EPOCH_VALUE) or 0
        return value & 0xFF, value >> 8 & 0xFF, value >> 16 & 0xFF

    async def bump_many(self, enclave, count, nodes=range(NODES)):
        """EPOCH_BUMP the enclave count times at every node, the nodes in parallel."""
        tasks = [cocotb.start_soon(self.bench.monitors[node].write_many(regs.EPOCH_BUMP, enclave,
                                                                        count))
                 for node in nodes]
        for task in tasks:
            await task

    def measure(self, name, measured, target, relation="<="):
        line = f"TARGET {name} measured={measured} target{relation}{target}"
        self.measurements.append((name, measured, target, relation))
        print(line, flush=True)
        ok = measured <= target if relation == "<=" else measured >= target
        return ok

    # Model bookkeeping
    def _on_cycle(self, cycle):
        self.model.now = cycle

    def _on_reset(self, node):
        # The instance and its core start over, so nothing it cached or counted survives.
        state = self.model.instances[node]
        self.model.instances[node] = type(state)()
        self.order.reset(node)
        self.model.fence(node, Fence(FenceKind.SFENCE_VMA, False), time=self.bench.cycle)
        self.model.fence(node, Fence(FenceKind.HFENCE_GVMA, True), time=self.bench.cycle)
        self.own_registers[node] = dict.fromkeys(self.own_registers[node], 0)
        self.epoch_select[node] = 0
        self.parked_bumps = {key: value for key, value in self.parked_bumps.items()
                             if key[0] != node}
        self._move_key_floor(node)
        for waiting in self.done_checks:
            waiting["check"] = [entry for entry in waiting["check"] if entry[0] != node]
            waiting["check_nodes"] = [index for index in waiting["check_nodes"] if index != node]
        record = self.shootdowns[node]
        if record is not None and record["done_cycle"] is None:
            record["handles"] = [(index, handle) for index, handle in record["handles"]
                                 if index != node]
            self.orphans.append(record)
        self.shootdowns[node] = None

    # Key index of every AXI read
    def _note_table_pointer(self, address, data):
        """Remember every word that could be a region descriptor pointing at a page-entry array."""
        value = int.from_bytes(data, "little")
        if value & 3 == RegionKind.TABLE:
            self.table_pointers.setdefault(value & TABLE_POINTER_MASK, []).append(
                (address, self.memory.version, value))

    def _move_key_floor(self, node):
        """Start a new window of ownership answers, after a reset or an ownership-register change.

        A key cached before the change, in the ownership cache or the stage-1 walk cache, must not
        reach a read after it, so the window of allowed keys restarts at the change.
        """
        self.key_floor[node] = self.memory.version
        self.read_keys = {key: value for key, value in self.read_keys.items() if key[0] != node}

    def _configs_since(self, node, floor):
        """Every ownership configuration of the node in force at some version from floor on."""
        configs = []
        for start, config in self.model.instances[node].own_configs:
            if start <= floor:
                configs = [config]
            else:
                configs.append(config)
        return configs

    def _table_read(self, node, address, floor):
        """True when the address was a word of the node's ownership table since floor."""
        for config in self._configs_since(node, floor):
            if not config.enable:
                continue
            if config.base <= address < config.base + 8 * config.limit:
                return True
            for descriptor, version, value in self.table_pointers.get(address & ~0xFFF, ()):
                if address & 0xFFF >= PAGE_ENTRY_ARRAY:
                    continue
                if not config.base <= descriptor < config.base + 8 * config.limit:
                    continue
                if version >= floor or self.memory.read64(descriptor, floor) == value:
                    return True
        return False

    def _page_keys(self, node, address, floor):
        """Keys of the page holding address that a read at this node may still carry.

        Only answers that let a table page be read count: owned, in any state but reserved.
        The monitor follows every change of an entry with a bump of the owner that it named,
        and once that bump has taken effect here no cache or walk of this node holds the old
        answer, so an answer naming an enclave counts only if it still stood when the last
        finished bump of that enclave began. Host bumps clear no walk cache and restart no
        walk, so an answer naming the host counts back to the floor.
        """
        cache_key = (node, address & ~0xFFF)
        cached = self.read_keys.get(cache_key)
        now = self.memory.version
        if cached is not None and cached[0] == floor:
            stretches, seen = cached[1], cached[2]
            start = seen + 1
        else:
            stretches, start = [], floor
        if start <= now:
            for _, newest, answer in self.model.own_entries(node, address, floor=start,
                                                            time=float("inf")):
                entry = answer.entry
                if entry.owned and entry.state != OwnState.RSVD and not answer.error:
                    stretches.append((newest, entry.owner, entry.key))
        self.read_keys[cache_key] = (floor, stretches, now)
        cuts = self.model.bump_cuts(node, self.bench.cycle)
        return {key for newest, owner, key in stretches
                if owner == 0 or newest >= cuts.get(owner, 0)}

    def _on_read(self, item):
        """A PTE read carries its table page's key index and an ownership-table read key 0."""
        node = item["node"]
        address = item["addr"]
        floor = self.key_floor[node]
        expected = set(self._page_keys(node, address, floor))
        if self._table_read(node, address, floor):
            expected.add(0)
        self.reads_checked += 1
        if item["key"] not in expected:
            allowed = ", ".join(str(key) for key in sorted(expected)) or "none, no entry lets it be read"
            self.bench.fail(f"node {node} AXI read of {address:#x} at cycle {item['cycle']} carries "
                            f"key index {item['key']}, expected {allowed}")

    def _on_csr(self, node, select, data):
        self.model.csr_write(node, select, data, time=self.bench.cycle)

    def _on_accept(self, request):
        ctx = self.model.context(request.node, bool(request.virt), Priv(request.priv))
        request.model_port = PortContext(request.node, ctx, request.accept_cycle)
        self.order.accepted(request, ctx)

    def _on_response(self, request):
        resp = request.resp
        response = Response(
            fault=bool(resp["fault"]), paddr=resp["paddr"], key=resp["key"], pbmt=resp["pbmt"],
            tag_enclave=resp["tag_enclave"], tag_epoch=resp["tag_epoch"], cause=resp["cause"],
            tval=resp["tval"], gpa_valid=bool(resp["gpa_valid"]), gpa=resp["gpa"],
            implicit=bool(resp["implicit"]), tag=resp["tag"])
        self.order.answered(request)
        query = ModelRequest(request.vaddr, Access(request.access), bool(request.hlvx))
        ok, why = self.model.check_response(request.model_port, query, response,
                                            time=request.resp_cycle)
        request.explanation = why
        self.touched.add(response.tag_enclave)
        if not ok:
            self.bench.fail(f"response rejected by the model: {request.describe()}: {why}")
        if response.fault:
            self.faults += 1
            return
        self.translations += 1
        if self.check_ownership:
            self._check_access(request, response)

    def _check_access(self, request, response):
        """Cache and encryption engine: the access must be allowed, with the page's own key."""
        node = request.node
        ctx = request.model_port.ctx
        need = NEED[Access(request.access)]
        bumps = self.model.instances[node].bumps
        floor = 0
        # A check that spans a bump of the requester or the owner is sent again
        for record in bumps:
            if (record.enclave in (ctx.enclave, response.tag_enclave) and record.end is not None
                    and record.end < request.resp_cycle):
                floor = max(floor, record.version)
        # The tag names an epoch, which began with a bump of the owner: the page must have
        # been allowed at some time since then.
        owner_bumps = [record for record in bumps
                       if record.enclave == response.tag_enclave and record.joined is None]
        count = max((k for k in range(len(owner_bumps) + 1) if k % 256 == response.tag_epoch),
                    default=0)
        if count:
            floor = max(floor, owner_bumps[count - 1].version)
        version = self.memory.version_at(self.model.now)
        seen = []
        for _ in range(256):
            if version < floor:
                break
            config = self.model.own_config(node, version)
            answer = own_lookup(self.memory, config, response.paddr, version)
            entry = answer.entry
            granted = getattr(rights(entry, ctx.enclave), need)
            if granted and entry.key == response.key and entry.owner == response.tag_enclave:
                return
            seen.append(f"v{version}: {entry}")
            oldest = self.model._own_config_change(node, version)
            for address in answer.reads:
                oldest = max(oldest, self.memory.last_change(address, version))
            version = oldest - 1
        self.bench.fail(
            f"ownership invariant: {request.describe()} grants {need} of {response.paddr:#x} "
            f"with key {response.key} to enclave {ctx.enclave}, but the table says "
            + ", ".join(seen[:4]))

    def _on_retire(self, request):
        resp = request.resp
        self.retired_at[(request.node, resp["tag_enclave"])] = request.retire_cycle
        if not self.model.retire(request.node, resp["tag_enclave"], resp["tag_epoch"],
                                 time=request.retire_cycle):
            self.bench.fail(f"retire token for {request.describe()} has no outstanding response")

    def _on_fence(self, node, fence, phase):
        if phase == "accept":
            fence["handle"] = self.model.fence_issue(node, fence["fence"], time=fence["accept_cycle"])
        else:
            self.model.fence_done(node, fence.get("handle"), time=fence["done_cycle"])

    def _on_apb(self, node, operation):
        address = operation["addr"]
        cycle = operation["cycle"]
        if operation["error"]:
            return
        if not operation["write"]:
            if address == regs.EPOCH_VALUE:
                self._parked_bump_seen(node, operation)
            return
        if address in self.own_registers[node]:
            self.own_registers[node][address] = operation["wdata"]
            values = self.own_registers[node]
            base = (values[regs.OWN_BASE_LO] & 0xFFFFFFF8) | (values[regs.OWN_BASE_HI] & 0xFF) << 32
            config = OwnConfig(bool(values[regs.OWN_CTRL] & 1), base,
                               values[regs.OWN_LIMIT] & 0x7FFFF)
            changed = config != self.model.own_config(node)
            self.model.set_own_config(node, config, time=cycle)
            if changed:
                self._move_key_floor(node)
        elif address == regs.EPOCH_SELECT:
            self.epoch_select[node] = operation["wdata"] & 0x3F
        elif address == regs.EPOCH_BUMP:
            enclave = operation["wdata"] & 0x3F
            self.touched.add(enclave)
            if (node, enclave) in self.parked_bumps:
                if operation.get("wait_states") == 0:
                    # Only a write that joins a parked bump completes without wait states
                    return
                # Joined the parked bump, or came after it took effect unseen
                handle = self.model.bump_begin(node, enclave, time=operation["issue_cycle"],
                                               shared=True)
                self.model.bump_end(node, handle, time=cycle + 1)
                return
            handle = self.model.bump_begin(node, enclave, time=operation["issue_cycle"])
            if self._may_park(node, enclave, operation["issue_cycle"]):
                # The write may have completed on a parked bump that takes effect later. It
                # stays open until an epoch read back shows that the bump has taken effect.
                low, high = self.model.epoch_range(node, enclave)
                starts = {(count - 1) % 256 for count in range(low, high + 1)}
                self.parked_bumps[(node, enclave)] = (handle, starts)
            else:
                self.model.bump_end(node, handle, time=cycle + 1)
        elif address == regs.SHOOTDOWN:
            enclave = operation["wdata"] & 0x3F
            self.touched.add(enclave)
            scope_all = bool(operation["wdata"] & regs.SHOOTDOWN_SCOPE_ALL)
            nodes = [index for index in range(NODES) if self.bench.reset_n[index]] \
                if scope_all else [node]
            handles = [(index, self.model.bump_begin(index, enclave, time=operation["issue_cycle"],
                                                     shared=True))
                       for index in nodes]
            self.shootdowns[node] = {"enclave": enclave, "nodes": nodes, "handles": handles,
                                     "write_cycle": cycle, "done_cycle": None, "initiator": node}

    def _may_park(self, node, enclave, issue_cycle):
        """Whether a bump just begun can go into epoch 0 or 128 with old accesses outstanding.

        Tokens reach the counters a cycle after they are sent, and a shootdown's bump can
        take effect just before, so recent tokens and running shootdowns count as old
        accesses too.
        """
        state = self.model.instances[node]
        low, high = self.model.epoch_range(node, enclave)
        if not any(count % 128 == 0 for count in range(low, high + 1)):
            return False
        current = (low - 1) % 256
        older = self.model.outstanding(node, enclave)
        if low == high:
            older -= state.outstanding[(enclave, current)]
        recent = self.retired_at.get((node, enclave), issue_cycle - 8) >= issue_cycle - 4
        running = any(record.shared and (record.end is None or not record.settled)
                      for record in state.bumps if record.enclave == enclave)
        return older > 0 or recent or running

    def _parked_bump_seen(self, node, operation):
        """Close a possibly parked EPOCH_BUMP once an epoch read back has moved past it.

        While the bump is parked no other bump of the enclave takes effect, so a moved epoch
        means it has. The counters then follow the tags of the accesses outstanding.
        """
        enclave = self.epoch_select[node]
        entry = self.parked_bumps.get((node, enclave))
        if entry is None or operation["data"] is None or operation["data"] & 0xFF in entry[1]:
            return
        handle, _ = entry
        del self.parked_bumps[(node, enclave)]
        state = self.model.instances[node]
        counters = state.counters
        epoch = counters.epoch[enclave]
        following = (epoch + 1) % 256
        older = self.model.outstanding(node, enclave) - state.outstanding[(enclave, epoch)] \
            - state.outstanding[(enclave, following)]
        counters.current[enclave] = state.outstanding[(enclave, epoch)]
        counters.previous[enclave] = older
        self.model.bump_end(node, handle, time=operation.get("setup_cycle", operation["cycle"] - 1))
        counters.current[enclave] = state.outstanding[(enclave, following)]
        counters.previous[enclave] = self.model.outstanding(node, enclave) \
            - counters.current[enclave]

    def shootdown_ended(self, node, cycle, check=True):
        """SD_STATUS showed the end: close the bumps and, for DONE, check nothing old is left."""
        record = self.shootdowns[node]
        if record is None or record["done_cycle"] is not None:
            return
        record["done_cycle"] = cycle
        for index, handle in record["handles"]:
            if handle.end is None:
                self.model.bump_end(index, handle, time=cycle)
        if check:
            self.done_snapshot(record, record["nodes"])

    def done_snapshot(self, record, nodes):
        """Keep the accesses of the enclave unretired at DONE and check their epochs.

        While crossing shootdowns leave the count of bumps open the check allows every epoch
        in the model's range, and it is made again once the count is known.
        """
        enclave = record["enclave"]
        record["check"] = [(index, request) for index in nodes
                           for request in self.bench.cores[index].unretired
                           if request.resp["tag_enclave"] == enclave]
        record["check_nodes"] = list(nodes)
        self.check_done_record(record)
        if self._waits_for_count(record):
            self.done_checks.append(record)

    def check_done_record(self, record):
        """Fail DONE on an access of an epoch that the shootdown's part at its instance retired.

        Later bumps of an instance can make the part's new epoch old before DONE, and their
        own waits cover the accesses of that epoch, so those may still be outstanding.
        """
        enclave = record["enclave"]
        cycle = record["done_cycle"]
        parts = dict(record["handles"])
        problems = []
        for index, request in record["check"]:
            handle = parts.get(index)
            tag = request.resp["tag_epoch"]
            if handle is None or handle not in self.model.instances[index].bumps:
                left = tag not in self.model.epochs_between(index, enclave, cycle + 1, cycle + 1)
            else:
                left = self.model.left_by_shootdown(index, handle, tag, cycle + 1,
                                                    answered=request.resp_cycle)
            if left:
                problems.append(request.describe())
        if problems:
            self.bench.fail(f"DONE of enclave {enclave} shootdown from node "
                            f"{record.get('initiator')} at cycle {cycle} with accesses of an "
                            f"epoch that it retired outstanding: " + "; ".join(problems[:4]))

    def _watch_ring(self, cycle):
        """Note when each shootdown's command reaches an instance and its acknowledgment leaves.

        The command is held by an instance from the cycle after it shows on the upstream
        neighbour's output, and by the initiator from the cycle after the write. An
        acknowledgment follows the part's bump.
        """
        running = [record for record in self.shootdowns
                   if record is not None and record["done_cycle"] is None]
        if not running:
            return
        for record in running:
            for index, handle in record["handles"]:
                if index == record["initiator"] and handle.arrived is None:
                    handle.arrived = record["write_cycle"] + 1
        value = as_int(self.dut.tb_ring_o.value)
        if value is None:
            return
        width = RING_MSG.width
        for node in range(NODES):
            message = RING_MSG.unpack(value >> (node * width) & ((1 << width) - 1))
            if message["kind"] not in (RING_COMMAND, RING_ACK):
                continue
            for record in running:
                if message["initiator"] != record["initiator"]:
                    continue
                for index, handle in record["handles"]:
                    if index == record["initiator"]:
                        continue
                    if (message["kind"] == RING_COMMAND and handle.arrived is None
                            and index == (node + 1) % NODES
                            and message["enclave"] == record["enclave"]
                            and cycle >= record["write_cycle"]):
                        handle.arrived = cycle + 1
                        record.setdefault("sequence", message["seq"])
                    elif (message["kind"] == RING_ACK and handle.acknowledged is None
                            and handle.arrived is not None and message["responder"] == node
                            and index == node and message["seq"] == record.get("sequence")):
                        handle.acknowledged = cycle

    # Requests
    def fence(self, node, kind, virt=False, addr=None, asid_or_vmid=None, vmid=0):
        fence = Fence(FenceKind(kind), bool(virt), addr, asid_or_vmid, vmid)
        return self.bench.cores[node].fence_model(fence, pack_fence(fence))

    async def fence_wait(self, node, kind, limit=3000, **kwargs):
        fence = self.fence(node, kind, **kwargs)
        await self.bench.wait_event(fence["done"], limit, f"node {node} fence {FenceKind(kind).name}")
        return fence

    async def access(self, node, port, vaddr, limit=3000, **kwargs):
        if self.own_dirty:
            await self.flush_ownership()
        core = self.bench.cores[node]
        request = core.request(port, vaddr, **kwargs)
        await self.bench.wait_request(request, limit)
        return request

    def expect(self, request, **fields):
        """Compare a response with values the test worked out from the model's tables."""
        resp = request.resp
        for name, value in fields.items():
            if name == "latency":
                seen = request.latency
            else:
                seen = resp[name]
            if seen != value:
                self.bench.fail(f"{request.describe()}: {name} is {seen}, expected {value}")

    async def finish(self, limit=4000):
        """Drain, then compare every touched enclave's epoch and counters with the model."""
        await self.bench.drain(limit)
        await self.reconcile_orphans()
        await self.settle_epochs()
        for node in range(NODES):
            if not self.bench.reset_n[node]:
                continue
            errors = await self.bench.monitors[node].read(regs.ERROR)
            if errors & regs.ERROR_UNDERFLOW:
                self.bench.fail(f"node {node}: ERROR reads {errors:#x}, a counter underflowed")
            for enclave in sorted(self.touched):
                epoch, current, previous = await self.read_epoch(node, enclave)
                expected = self.model.epoch(node, enclave)
                if (epoch, current, previous) != (expected, 0, 0):
                    self.bench.fail(
                        f"node {node}: enclave {enclave} reads epoch {epoch} with counts "
                        f"{current}/{previous} when idle, expected epoch {expected} and 0/0")
        await self.bench.finish(limit=limit)
        self.bench.log.info("%d AXI reads checked for their key index", self.reads_checked)
