"""Cold walks counted at the memory, monitor hand-out loops and timing helpers."""

import sys
from pathlib import Path

import cocotb

TOP_BENCH = Path(__file__).resolve().parent.parent / "top"
if str(TOP_BENCH) not in sys.path:
    sys.path.insert(0, str(TOP_BENCH))

from model import Access, GMode, PageSize, Priv, S1Mode, owned_by, translate  # noqa: E402
from model import Request as ModelRequest  # noqa: E402

import tb_regs as regs  # noqa: E402
from tb_env import OWN_BASE, OWN_TABLE_PAGES, Env  # noqa: E402
from tb_types import NODES  # noqa: E402

FETCH, LOAD, STORE = 0, 1, 2
KB4 = 1 << 12
MB2 = 1 << 21
S1_LEVELS = {S1Mode.BARE: 0, S1Mode.SV39: 3, S1Mode.SV48: 4}
G_LEVELS = {GMode.BARE: 0, GMode.SV39X4: 3, GMode.SV48X4: 4}
MODES = [(s1, g) for s1 in (S1Mode.BARE, S1Mode.SV39, S1Mode.SV48)
         for g in (GMode.BARE, GMode.SV39X4, GMode.SV48X4)]
DEEPEST = (S1Mode.SV48, GMode.SV48X4)

# Guest physical pages of the Bare stage-1 walks, clear of the guest table pages
BARE_GUEST_DATA = 0x1_0000_0000


async def begin(dut, seed, watchdog=60000, latency=40):
    env = Env(dut, seed=seed, name=dut._name)
    await env.start(watchdog)
    set_latency(env, latency)
    return env


def require(env, condition, message):
    if not condition:
        env.bench.fail(message)


def set_latency(env, latency):
    for read in env.bench.reads:
        read.latency = latency


def report(env, name, measured, target=None, relation="<=", note=""):
    """Print one figure as a TARGET line; target None marks a figure with no specified target."""
    bound = f"target{relation}{target}" if target is not None else "target=none"
    line = f"TARGET {name} measured={measured} {bound}"
    if note:
        line += f" ({note})"
    print(line, flush=True)
    if target is None:
        return True
    return measured <= target if relation == "<=" else measured >= target


def cold_reads(s1_mode, g_mode):
    """PTE reads of a cold walk of a 4 KiB page; each stage-1 level needs its own G-stage walk."""
    s1 = S1_LEVELS[S1Mode(s1_mode)]
    g = G_LEVELS[GMode(g_mode)]
    return s1 * (g + 1) + g if g else s1


class ColdWalk:
    """One translation through page tables that no other request uses.

    Every table page of its space belongs to this walk alone, and its ASID and VMID are used
    nowhere else, so no walk cache can serve it. The PTE reads that an instance makes of these
    pages are therefore this walk's reads, and a walk that restarts reads at least one PTE twice.
    A restart that finds every level but the final G-stage leaf in the walk caches is not seen
    this way when stage 1 is Bare.
    """

    def __init__(self, env, node, enclave, s1_mode, g_mode, ident, access=Access.LOAD, virt=True):
        self.env = env
        self.virt = bool(virt)
        self.node = node
        self.enclave = enclave
        self.s1_mode = S1Mode(s1_mode)
        self.g_mode = GMode(g_mode)
        self.access = Access(access)
        self.space = env.space(enclave, s1_mode, g_mode, asid=ident, vmid=ident, virt=self.virt)
        self.pa = env.data()
        env.own_page(self.pa, KB4, enclave, key=enclave, uniform=False)
        if self.s1_mode == S1Mode.BARE:
            self.va = self.pa if self.g_mode == GMode.BARE else BARE_GUEST_DATA + ident * KB4
        else:
            self.va = 0x20_0000_0000 + ident * MB2 if self.s1_mode == S1Mode.SV48 \
                else 0x10_0000_0000 + ident * MB2
        self.space.map(self.va, self.pa, PageSize.SIZE_4K, "rwx")
        self.pages = set()
        for table in (self.space.stage1, self.space.gstage):
            if table is not None:
                self.pages |= table.host_pages()
        self.expected = cold_reads(self.s1_mode, self.g_mode)
        self.request = None
        self.mark = 0

    @property
    def name(self):
        return (f"{self.s1_mode.name}/{self.g_mode.name} V={int(self.virt)} enclave {self.enclave}"
                f" node {self.node}")

    def predict(self):
        ctx = self.env.model.context(self.node, self.virt, Priv.S)
        return translate(self.env.memory, ctx, ModelRequest(self.va + 0x40, self.access),
                         self.env.model.own_config(self.node))

    async def issue(self):
        """Select the space and queue the request; returns once it is queued."""
        await self.env.select(self.node, self.space)
        outcome = self.predict()
        require(self.env, outcome.ok and outcome.paddr == self.pa + 0x40,
                f"{self.name}: the model gives {outcome.describe()}")
        self.mark = len(self.env.bench.reads[self.node].log)
        port = {Access.LOAD: LOAD, Access.STORE: STORE, Access.EXEC: FETCH}[self.access]
        self.request = self.env.bench.cores[self.node].request(
            port, self.va + 0x40, priv=int(Priv.S), virt=int(self.virt), access=int(self.access))
        return self.request

    async def finish(self, limit):
        await self.env.bench.wait_request(self.request, limit)
        require(self.env, not self.request.fault and self.request.resp["paddr"] == self.pa + 0x40,
                f"{self.name}: {self.request.describe()}")
        return self.request

    def reads(self):
        log = self.env.bench.reads[self.node].log[self.mark:]
        return sum(1 for item in log if item["addr"] & ~(KB4 - 1) in self.pages)

    def restarted(self):
        return self.reads() > self.expected

    @property
    def latency(self):
        return self.request.resp_cycle - self.request.accept_cycle


def walk_limit(latency):
    """Cycle limit for one walk: a cold walk makes at most 24 PTE reads and 25 ownership checks."""
    return 150 * latency + 4000


class HandOut:
    """A monitor handing host pages to an enclave back to back, as the reclaim sequence goes."""

    def __init__(self, env, node, enclave, pages):
        self.env = env
        self.node = node
        self.enclave = enclave
        self.pages = pages
        self.bump_waits = []
        self.done_latencies = []

    async def run(self, count, done_limit=4000):
        env = self.env
        monitor = env.bench.monitors[self.node]
        for _ in range(count):
            if not self.pages:
                return
            page = self.pages.pop()
            # The entry is written as the monitor would, so the ownership cache is not flushed
            env.own.set_page(page, owned_by(self.enclave, key=self.enclave))
            async with env.epoch_lock:
                await monitor.write(regs.EPOCH_SELECT, 0)
                before = await monitor.read(regs.EPOCH_VALUE) & 0xFF
                bump = await monitor.write(regs.EPOCH_BUMP, 0)
                # The epoch read back shows when the bump took effect, whether or not the
                # write was held over the bump's wait
                while True:
                    read = await monitor.read_transfer(regs.EPOCH_VALUE)
                    if read["data"] & 0xFF != before:
                        break
                    if read["cycle"] - bump["issue_cycle"] > done_limit:
                        env.bench.fail(f"node {self.node}: the host epoch did not move within "
                                       f"{done_limit} cycles of EPOCH_BUMP")
                self.bump_waits.append(read["cycle"] - bump["issue_cycle"])
            record = await env.shootdown(self.node, 0, limit=done_limit)
            self.done_latencies.append(record["done_cycle"] - record["write_cycle"])


async def handout_storm(env, monitors, stop, round_size=6):
    """Hand pages out on every monitor at once until stopped.

    The monitors' shootdowns of the host cross on the ring, and a shared bump leaves the
    environment's epoch count open until an epoch read back settles it while none waits. The
    monitors therefore meet after every few hand-outs so that the count is settled.
    """
    while not stop["now"] and all(monitor.pages for monitor in monitors):
        rounds = [cocotb.start_soon(monitor.run(round_size)) for monitor in monitors]
        for task in rounds:
            await task
        await env.settle_epochs()


async def wait_epoch(env, node, enclave, epoch, limit):
    """Poll EPOCH_VALUE until the enclave's epoch reads the value; returns the cycle seen."""
    monitor = env.bench.monitors[node]
    start = env.bench.cycle
    async with env.epoch_lock:
        await monitor.write(regs.EPOCH_SELECT, enclave)
        while True:
            read = await monitor.read_transfer(regs.EPOCH_VALUE)
            if read["data"] & 0xFF == epoch:
                return read["cycle"]
            if read["cycle"] - start > limit:
                env.bench.fail(f"node {node}: enclave {enclave} epoch reads "
                               f"{read['data'] & 0xFF}, not {epoch}, {limit} cycles on")


def handout_pages(env, regions):
    """Host pages in regions of their own, their region descriptors already pointing to tables."""
    pages = []
    for _ in range(regions):
        block = env.data(PageSize.SIZE_2M)
        env.own.set_table(env.own.region_of(block), fill=owned_by(0))
        pages += [block + index * KB4 for index in range(512)]
    env.own_dirty = True
    return pages


def release_where(core, predicate, delay=0):
    """Return the held tokens of the requests that match, one a cycle from delay cycles on."""
    for port in core.ports:
        keep = []
        for request in port.held:
            if predicate(request):
                port.schedule_token(request, core.bench.cycle + 1 + delay)
            else:
                keep.append(request)
        port.held = keep
