"""Stress environment: request ledger, fair tag reuse and a random traffic generator."""

import re
import sys
from collections import Counter, deque
from pathlib import Path

DV = Path(__file__).resolve().parent.parent
for folder in ("top", "system"):
    if str(DV / folder) not in sys.path:
        sys.path.insert(0, str(DV / folder))

import cocotb  # noqa: E402

from model import (Access, FenceKind, GMode, OwnState, PageSize, Priv, S1Mode,  # noqa: E402
                   owned_by, translate)
from model import Request as ModelRequest  # noqa: E402

from system_env import FETCH, KB4, LOAD, MB2, STORE, SystemEnv  # noqa: E402
from tb_env import SIZE_BYTES  # noqa: E402
import tb_regs as regs  # noqa: E402
from tb_types import NODES, STATUS_READY, STATUS_WIDTH  # noqa: E402

__all__ = ["FETCH", "LOAD", "STORE", "KB4", "MB2", "NODES", "StressEnv", "SuperTraffic",
           "Traffic", "ready_bits"]

ALL_FENCES = list(FenceKind)
SINVAL_FORMS = (FenceKind.SINVAL_VMA, FenceKind.HINVAL_VVMA, FenceKind.HINVAL_GVMA)


def ready_bits(bench, node):
    """Ready of the fetch, load and store ports as sampled in this cycle."""
    bits = (bench.status >> (node * STATUS_WIDTH)) & ((1 << STATUS_WIDTH) - 1)
    return [bits >> STATUS_READY[index] & 1 for index in range(3)]


class StressEnv(SystemEnv):
    """System environment that also proves every accepted request is answered exactly once."""

    def __init__(self, dut, seed, name):
        super().__init__(dut, seed=seed, name=name)
        self.test_name = name
        self.freed = {}
        self.lost_in_reset = [0] * NODES
        self.answered_requests = set()
        self.unchecked = set()
        self.counts = {"fences": 0, "bumps": 0, "shootdowns": 0, "resets": 0, "switches": 0,
                       "remaps": 0, "holds": 0, "own_writes": 0}
        for core in self.bench.cores:
            for port in core.ports:
                port.free_tag = self._oldest_tag(port)
                port.on_response.append(self._answered(port))

    # Tags are reused oldest first, so that a second response to a tag finds no request
    # waiting on it and is reported, instead of answering a later request with that tag.
    def _oldest_tag(self, port):
        def choose():
            used = set(port.outstanding)
            free = [tag for tag in range(64) if tag not in used]
            if not free:
                return None
            return min(free, key=lambda tag: (self.freed.get((id(port), tag), -1),
                                              self.random.random()))
        return choose

    def _answered(self, port):
        def hook(request):
            self.freed[(id(port), request.tag)] = self.bench.cycle
            if id(request) in self.answered_requests:
                self.bench.fail(f"second response to {request.describe()}")
            self.answered_requests.add(id(request))
            if request.resp_cycle <= request.accept_cycle:
                self.bench.fail(f"response in the cycle of acceptance: {request.describe()}")
        return hook

    async def flush_ownership(self, nodes=range(NODES)):
        """Rewrite OWN_CTRL, leaving the check off at the instances listed in unchecked."""
        for node in nodes:
            if self.bench.reset_n[node]:
                enable = self.own_enable and node not in self.unchecked
                await self.bench.monitors[node].write(regs.OWN_CTRL, int(enable))
        self.own_dirty = False

    # Resets
    async def reset_instance(self, node, quiesce=2, cycles=4, on_reset=None):
        """Quiesce the ring node for quiesce cycles, then reset the instance with its core.

        Returns the first cycle out of reset.
        """
        bench = self.bench
        if quiesce < 2:
            raise ValueError("the ring must be quiesced for at least two cycles before a reset")
        self.counts["resets"] += 1
        bench.quiesce[node] = 1
        await bench.cycles(quiesce)
        self.lost_in_reset[node] += sum(len(port.outstanding) for port in bench.cores[node].ports)
        bench.assert_reset(node)
        if on_reset is not None:
            on_reset()
        await bench.cycles(cycles)
        bench.release_reset(node)
        return bench.cycle + 1

    # End of test
    def check_exactly_once(self):
        problems = []
        for node, core in enumerate(self.bench.cores):
            accepted = sum(port.accepted for port in core.ports)
            answered = sum(port.answered for port in core.ports)
            if accepted != answered + self.lost_in_reset[node]:
                problems.append(f"node {node}: {accepted} requests accepted, {answered} answered, "
                                f"{self.lost_in_reset[node]} dropped by a reset")
        self.require(not problems, "requests lost or answered twice: " + "; ".join(problems))

    async def fences_finished(self, limit=4000):
        def idle():
            return all(not core.fence_queue and core.fence_presenting is None
                       and not core.fences_pending for core in self.bench.cores)
        await self.bench.wait_for(idle, limit, "every fence done")

    async def finish(self, limit=8000, **extra):
        await self.fences_finished()
        await super().finish(limit=limit)
        self.check_exactly_once()
        self.report(**extra)

    def report(self, **extra):
        bench = self.bench
        accepted = sum(port.accepted for core in bench.cores for port in core.ports)
        fields = {"cycles": bench.cycle, "accepted": accepted, "translations": self.translations,
                  "faults": self.faults,
                  "fences_done": sum(len(core.fences_done) for core in bench.cores),
                  "axi_reads": sum(read.requests for read in bench.reads)}
        fields.update(self.counts)
        fields.update(extra)
        line = " ".join(f"{key}={value}" for key, value in fields.items())
        print(f"STRESS {self.test_name} {line}", flush=True)


class Traffic:
    """Random requests on every instance, with fences, bumps, shootdowns and context switches.

    Events that make walks stale (fences, bumps and shootdowns) come in rounds at least gap
    cycles apart, because a walk only finishes between two of them.
    """

    MODES = [(S1Mode.SV39, GMode.BARE, False), (S1Mode.SV48, GMode.BARE, False),
             (S1Mode.SV39, GMode.SV39X4, True), (S1Mode.SV48, GMode.SV48X4, True),
             (S1Mode.BARE, GMode.SV39X4, True), (S1Mode.SV39, GMode.BARE, True)]

    def __init__(self, env, enclaves=(0, 0, 5, 6), spaces_per_node=3, pages=10,
                 gap=(1500, 2100), rate=0.5):
        self.env = env
        self.bench = env.bench
        self.random = env.random
        self.enclaves = enclaves
        self.spaces_per_node = spaces_per_node
        self.page_count = pages
        self.gap = gap
        self.rate = rate
        self.plans = []
        self.current = [None] * NODES
        self.spares = []
        self.reclaimable = []
        self.next_round = 0
        self.tasks = {}
        self.paused = set()
        self.quiet = set()
        self.switching = set()
        self.pinned = set()
        self.holds_allowed = True
        self.shootdowns_allowed = True
        self.running = False

    # Set-up
    def build(self):
        env = self.env
        rng = self.random
        for node in range(NODES):
            spaces = []
            for index in range(self.spaces_per_node):
                s1_mode, g_mode, virt = rng.choice(self.MODES)
                enclave = rng.choice(self.enclaves)
                # Each space has its own ASID and VMID, since reusing one without a fence is a
                # software error that the model would rightly reject
                ident = 1 + index + 8 * node
                space = env.space(enclave, s1_mode, g_mode, asid=ident, vmid=ident, virt=virt)
                pages = []
                base = 0x1000_0000 * (index + 1) if s1_mode != S1Mode.BARE else None
                for _ in range(self.page_count):
                    size = rng.choice([PageSize.SIZE_4K] * 4 + [PageSize.SIZE_64K,
                                                                  PageSize.SIZE_2M])
                    if s1_mode == S1Mode.BARE:
                        size = PageSize.SIZE_4K
                    span = SIZE_BYTES[size]
                    pa = env.data(size)
                    owner = rng.choice([enclave] * 6 + [0, 12])
                    state = rng.choice([OwnState.PRIVATE, OwnState.SHARED_READ,
                                        OwnState.SHARED_WRITE])
                    env.own_page(pa & ~(MB2 - 1) if size == PageSize.SIZE_2M else pa,
                                 max(span, KB4), owner, key=rng.randrange(64), state=state,
                                 uniform=size == PageSize.SIZE_2M)
                    if s1_mode == S1Mode.BARE:
                        va = pa
                    else:
                        va = (base + span - 1) & ~(span - 1)
                        base = va + span
                    perms = rng.choice(["rwx"] * 4 + ["rw", "r", "rx", "x"])
                    space.map(va, pa, size, perms, user=rng.random() < 0.1,
                              dirty=rng.random() < 0.95, pbmt=rng.choice([0] * 6 + [1, 2]),
                              g_size=PageSize.SIZE_4K if size == PageSize.SIZE_64K
                              and space.gstage is not None else None)
                    pages.append({"va": va, "span": span, "size": size, "owner": owner})
                    if size == PageSize.SIZE_4K:
                        self.reclaimable.append([pa, owner])
                # Spare pages, owned before traffic starts, to remap leaves onto
                spares = []
                if space.stage1 is not None:
                    for _ in range(4):
                        pa = env.data()
                        env.own_page(pa, KB4, enclave, key=rng.randrange(64), uniform=False)
                        spares.append(pa)
                spaces.append({"space": space, "pages": pages, "spares": spares})
            self.plans.append(spaces)

    async def start(self):
        env = self.env
        await env.flush_ownership()
        for node in range(NODES):
            await self.enter(node, self.plans[node][0], wait=True)
            for port in self.bench.cores[node].ports:
                port.retire_delay = self.random.choice([(0, 3), (1, 30), (5, 80)])
        self.next_round = self.bench.cycle + self.random.randrange(100, 400)

    async def enter(self, node, plan, wait=False):
        """Point a core at a space, with random SUM, MXR and PBMTE."""
        rng = self.random
        self.current[node] = plan
        if wait:
            await self.env.select(node, plan["space"], sum_bit=rng.random() < 0.5,
                                  mxr=rng.random() < 0.3, pbmte=rng.random() < 0.7)
            return
        core = self.bench.cores[node]
        for select, data in plan["space"].csr_writes():
            core.write_csr(select, data)
        self.env.counts["switches"] += 1

    # Requests
    def issue(self, node):
        core = self.bench.cores[node]
        rng = self.random
        plan = self.current[node]
        space = plan["space"]
        for port in range(3):
            if len(core.ports[port].queue) >= 2 or rng.random() >= self.rate:
                continue
            page = rng.choice(plan["pages"])
            target = page["va"] + rng.randrange(0, min(page["span"], 1 << 16), 8)
            access = Access.STORE if port == STORE else None
            if port == STORE and rng.random() < 0.2:
                access = Access.AMO
            core.request(port, target, virt=int(space.virt),
                         priv=Priv.U if rng.random() < 0.1 else Priv.S, access=access,
                         hlvx=int(port == LOAD and space.virt and rng.random() < 0.1))

    # Events
    def fence_burst(self, node):
        """One to four fences of any kind back to back, sometimes after a remap they cover."""
        env = self.env
        rng = self.random
        plan = self.current[node]
        space = plan["space"]
        page = rng.choice(plan["pages"])["va"]
        burst = []
        if plan["spares"] and rng.random() < 0.4:
            burst = self.remap(plan)
        for _ in range(rng.randint(1, 4)):
            kind = rng.choice(ALL_FENCES)
            if kind in SINVAL_FORMS:
                burst.append(FenceKind.W_INVAL)
                burst.append(kind)
                burst.append(FenceKind.INVAL_IR)
            else:
                burst.append(kind)
        for kind in burst:
            operands = {"vmid": space.vmid}
            if kind in (FenceKind.SFENCE_VMA, FenceKind.SINVAL_VMA):
                operands["virt"] = space.virt
            if kind in (FenceKind.HFENCE_GVMA, FenceKind.HINVAL_GVMA):
                if rng.random() < 0.5:
                    operands["asid_or_vmid"] = rng.choice([space.vmid, space.vmid + 100])
                if rng.random() < 0.3:
                    operands["addr"] = page >> 2
            elif kind not in (FenceKind.W_INVAL, FenceKind.INVAL_IR):
                if rng.random() < 0.4:
                    operands["addr"] = page
                if rng.random() < 0.4:
                    operands["asid_or_vmid"] = rng.choice([space.asid, space.asid + 100])
            env.fence(node, kind, **operands)
        env.counts["fences"] += len(burst)
        return burst

    def remap(self, plan):
        """Move a 4 KiB leaf onto a spare page; returns the fence that covers it."""
        space = plan["space"]
        pages = [page for page in plan["pages"] if page["size"] == PageSize.SIZE_4K]
        if not pages:
            return []
        page = self.random.choice(pages)
        pa = plan["spares"].pop()
        space.map(page["va"], pa, PageSize.SIZE_4K, "rwx")
        self.env.counts["remaps"] += 1
        if space.virt:
            return [FenceKind.HFENCE_VVMA]
        return [FenceKind.SFENCE_VMA]

    async def reclaim(self, initiator):
        """Move a page to a new owner by the monitor's sequence: entry, bump, shootdown."""
        env = self.env
        rng = self.random
        page = rng.choice(self.reclaimable)
        pa, old_owner = page
        page[1] = rng.choice([0, 5, 6, 12])
        state = rng.choice([OwnState.PRIVATE, OwnState.SHARED_READ, OwnState.SHARED_WRITE])
        env.set_own_entry(pa, owned_by(page[1], key=rng.randrange(64), state=state))
        env.own_dirty = False
        await env.epoch_bump(initiator, old_owner)
        env.counts["bumps"] += 1
        await env.shootdown(initiator, old_owner)
        env.counts["shootdowns"] += 1

    async def own_write(self, node):
        """Rewrite OWN_CTRL, which flushes the ownership cache and restarts checks in flight."""
        await self.env.flush_ownership([node])
        self.env.counts["own_writes"] += 1

    async def bump(self, node, enclave):
        await self.env.epoch_bump(node, enclave)
        self.env.counts["bumps"] += 1

    async def shootdown(self, node, enclave, scope_all):
        await self.env.shootdown(node, enclave, scope_all=scope_all)
        self.env.counts["shootdowns"] += 1

    async def hold_then_release(self, node, cycles):
        core = self.bench.cores[node]
        core.hold_tokens()
        self.env.counts["holds"] += 1
        end = self.bench.cycle + cycles
        while self.holds_allowed and self.bench.cycle < end:
            await self.bench.cycles(10)
        if self.bench.reset_n[node]:
            core.release_tokens()
        core.hold_tokens(False)

    def idle(self, node):
        task = self.tasks.get(node)
        return task is None or task.done()

    def local_event(self, node):
        """Fences, a bump or a local shootdown at one instance."""
        rng = self.random
        kinds = ["fences", "fences", "bump", "local", "own_write"]
        kind = rng.choice(kinds if self.idle(node) else ["fences"])
        enclave = rng.choice([0, 5, 6, 12])
        if kind == "fences":
            self.fence_burst(node)
        elif kind == "own_write":
            self.tasks[node] = cocotb.start_soon(self.own_write(node))
        elif kind == "bump":
            self.tasks[node] = cocotb.start_soon(self.bump(node, enclave))
        else:
            self.tasks[node] = cocotb.start_soon(self.shootdown(node, enclave, False))
        return f"node {node} {kind} ({enclave})"

    def round(self):
        """One event at every instance: local ones, or one or two shootdowns with fences beside."""
        rng = self.random
        nodes = [node for node in range(NODES)
                 if node not in self.quiet and node not in self.paused]
        everyone = self.shootdowns_allowed and len(nodes) == NODES
        kind = rng.choices(["local", "global", "crossing"], [0.55, 0.3, 0.15] if everyone
                           else [1, 0, 0])[0]
        notes = []
        initiators = []
        if kind == "global":
            initiators = [rng.randrange(NODES)]
        elif kind == "crossing":
            initiators = rng.sample(range(NODES), 2)
        # Crossing shootdowns name different enclaves
        enclaves = rng.sample([0, 5, 6, 12], 2)
        for index, node in enumerate(initiators):
            if index == 0 and rng.random() < 0.4 and self.reclaimable:
                self.tasks[node] = cocotb.start_soon(self.reclaim(node))
                notes.append(f"node {node} reclaim")
            else:
                self.tasks[node] = cocotb.start_soon(self.shootdown(node, enclaves[index], True))
                notes.append(f"node {node} shootdown ({enclaves[index]})")
        for node in nodes:
            if node in initiators:
                continue
            if kind == "local" and rng.random() < 0.85:
                notes.append(self.local_event(node))
            elif kind != "local" and rng.random() < 0.5:
                self.fence_burst(node)
                notes.append(f"node {node} fences")
        self.bench.log.info("cycle %d: %s round: %s", self.bench.cycle, kind, ", ".join(notes))

    async def settle_tasks(self, nodes=range(NODES)):
        for node in nodes:
            task = self.tasks.get(node)
            if task is not None:
                await task

    async def run(self, cycles, events=True, holds=True):
        bench = self.bench
        rng = self.random
        end = bench.cycle + cycles
        holders = {}
        self.running = True
        while bench.cycle < end:
            # A round waits for the events of the last one, so the spacing only grows
            if (events and bench.cycle >= self.next_round
                    and all(self.idle(node) for node in range(NODES))):
                self.round()
                self.next_round = bench.cycle + rng.randrange(*self.gap)
            for node in range(NODES):
                if node in self.paused or not bench.reset_n[node]:
                    continue
                core = bench.cores[node]
                # A context switch waits until the port queues are empty
                if node in self.switching:
                    if not any(port.queue or port.presenting for port in core.ports):
                        self.switching.discard(node)
                        await self.enter(node, rng.choice(self.plans[node]))
                else:
                    self.issue(node)
                    if rng.random() < 0.004 and node not in self.pinned:
                        self.switching.add(node)
                if (holds and self.holds_allowed and rng.random() < 0.0015
                        and (node not in holders or holders[node].done())):
                    holders[node] = cocotb.start_soon(
                        self.hold_then_release(node, rng.randint(50, 400)))
            await bench.cycles(rng.randrange(1, 4))
        self.running = False
        for task in holders.values():
            await task
        await self.settle_tasks()


GB1 = 1 << 30

# One virtual layout for every space, so that spaces differ only in their context
VA_MIXED = 0x06_0000_0000
VA_2M = 0x08_0000_0000
VA_EXCHANGE = 0x0C_0000_0000
VA_1G = 0x10_0000_0000
VA_512G = 0x2000_0000_0000

HOST_MODES = [(S1Mode.SV39, GMode.BARE, False), (S1Mode.SV48, GMode.BARE, False)]
GUEST_MODES = [(S1Mode.SV39, GMode.SV39X4, True), (S1Mode.SV48, GMode.SV48X4, True),
               (S1Mode.SV39, GMode.SV48X4, True)]

# An L1 miss that hits in the L2 is answered within five cycles, and a walk takes longer
L2_LATENCY = 6


def agrees(request, outcome):
    """A response gives exactly what the tables give now."""
    if outcome.ok:
        return (not request.fault and request.resp["paddr"] == outcome.paddr
                and request.resp["key"] == outcome.key and request.resp["pbmt"] == outcome.pbmt)
    return request.fault and request.resp["cause"] == outcome.cause


class SuperTraffic(Traffic):
    """Traffic over more superpages than the L2 superpage array holds, with remaps and hand-offs.

    The churn layout maps 2 MiB and 1 GiB stage-1 leaves over G-stage leaves of either size.
    The mixed layout also puts 4 KiB and 64 KiB pages, and 2 MiB leaves that are cached as
    4 KiB fragments, between the 2 MiB leaves of one region.
    """

    def __init__(self, env, layout="churn", enclaves=(0, 5, 6), spaces_per_node=3,
                 gap=(1800, 2600), rate=0.6, aligned=0.3, sweep=0.0):
        super().__init__(env, enclaves=enclaves, spaces_per_node=spaces_per_node, gap=gap,
                         rate=rate)
        self.layout = layout
        self.aligned = aligned
        self.sweep = sweep
        self.focus = [[] for _ in range(NODES)]
        self.census = Counter()
        self.superpages_seen = [set() for _ in range(NODES)]
        self.unjudged = []
        self.l2_hits = {}
        self.confirmed = 0
        self.events_done = Counter()
        self.cursor = {}
        self.beyond_l1 = [deque(maxlen=400) for _ in range(NODES)]

    # Set-up
    def build(self):
        env = self.env
        rng = self.random
        for node in range(NODES):
            checked = node not in env.unchecked
            enclaves = [0, rng.choice(self.enclaves[1:]), rng.choice(self.enclaves)]
            rng.shuffle(enclaves)
            spaces = []
            for index in range(self.spaces_per_node):
                if index == 0:
                    s1_mode, g_mode, virt = HOST_MODES[1] if not checked else rng.choice(HOST_MODES)
                elif index == 1:
                    s1_mode, g_mode, virt = rng.choice(GUEST_MODES)
                else:
                    s1_mode, g_mode, virt = rng.choice(HOST_MODES + GUEST_MODES)
                enclave = enclaves[index % 3] if checked else 0
                ident = 1 + index + 8 * node
                space = env.space(enclave, s1_mode, g_mode, asid=ident, vmid=ident, virt=virt)
                plan = {"space": space, "pages": [], "spares": [], "node": node,
                        "checked": checked, "window": None, "ident": ident}
                if self.layout == "mixed":
                    self._mixed_pages(plan)
                else:
                    self._churn_pages(plan)
                spaces.append(plan)
            self.plans.append(spaces)
        if self.layout != "mixed":
            self._exchange_pages()
        for core in self.bench.cores:
            for port in core.ports:
                port.on_response.append(self._count)

    def _owner(self, plan):
        """Mostly the requester itself, sometimes another enclave that shares the page."""
        rng = self.random
        enclave = plan["space"].enclave
        if rng.random() < 0.85:
            return enclave, OwnState.PRIVATE
        other = rng.choice([owner for owner in (0, 5, 6, 12) if owner != enclave])
        return other, rng.choice([OwnState.SHARED_READ, OwnState.SHARED_WRITE])

    def _block(self, plan, pa, span, uniform=True):
        owner, state = self._owner(plan) if plan["checked"] else (0, OwnState.PRIVATE)
        block = {"pa": pa, "span": span, "owner": owner, "uniform": uniform, "busy": False}
        if plan["checked"]:
            self.env.own_page(pa, span, owner, key=self.random.randrange(64), state=state,
                              uniform=uniform)
        return block

    def _gpa(self, space, span):
        gpa = (space.guest_next + span - 1) & ~(span - 1)
        space.guest_next = gpa + span
        return gpa

    def _fields(self):
        rng = self.random
        return {"dirty": rng.random() < 0.97, "pbmt": rng.choice([0] * 8 + [1, 2])}

    def _page(self, plan, va, s1_size, g_size, offsets, shape):
        """A stage-1 leaf with a block of its own behind every touched fragment."""
        env = self.env
        space = plan["space"]
        s1_span = SIZE_BYTES[s1_size]
        fields = self._fields()
        page = {"va": va, "s1_size": s1_size, "g_size": g_size, "shape": shape, "plan": plan,
                "fields": fields, "fragments": [], "moves": [], "busy": False, "reach": MB2}
        if space.gstage is None:
            pa = env.data(s1_size)
            space.stage1.map(va, pa, s1_size, "rwx", **fields)
            page["target"] = pa
            page["fragments"] = [(offset, self._block(plan, pa + offset, MB2))
                                 for offset in offsets]
        elif g_size == PageSize.SIZE_1G and s1_size == PageSize.SIZE_2M:
            # Stage-1 2 MiB leaves share one G-stage 1 GiB leaf
            window = plan["window"]
            if window is None or window["next"] >= GB1:
                base = self._gpa(space, GB1)
                window = {"gpa": base, "pa": env.data(PageSize.SIZE_1G), "next": 0}
                space.gstage.map(base, window["pa"], PageSize.SIZE_1G, "rwx", user=True)
                plan["window"] = window
            gpa = window["gpa"] + window["next"]
            pa = window["pa"] + window["next"]
            window["next"] += MB2
            space.stage1.map(va, gpa, s1_size, "rwx", **fields)
            page["target"] = gpa
            page["fragments"] = [(0, self._block(plan, pa, MB2))]
        else:
            g_span = SIZE_BYTES[g_size]
            gpa = self._gpa(space, max(s1_span, g_span))
            space.stage1.map(va, gpa, s1_size, "rwx", **fields)
            page["target"] = gpa
            if g_span >= s1_span:
                pa = env.data(g_size)
                space.gstage.map(gpa, pa, g_size, "rwx", user=True)
                page["fragments"] = [(offset, self._block(plan, pa + offset, MB2))
                                 for offset in offsets]
                if g_size == PageSize.SIZE_2M:
                    page["moves"] = [0]
            else:
                for offset in offsets:
                    pa = env.data(g_size)
                    space.gstage.map(gpa + offset, pa, g_size, "rwx", user=True)
                    page["fragments"].append((offset, self._block(plan, pa, MB2)))
                page["moves"] = list(offsets)
        plan["pages"].append(page)
        return page

    def _small(self, plan, va, size):
        """A 4 KiB page owned by its page entry, or a 64 KiB page in a uniform region of its own."""
        env = self.env
        space = plan["space"]
        span = SIZE_BYTES[size]
        fields = self._fields()
        if size == PageSize.SIZE_64K:
            pa = env.data(PageSize.SIZE_2M)
            block = self._block(plan, pa, MB2)
        else:
            pa = env.data(size)
            block = self._block(plan, pa, span, uniform=False)
        space.map(va, pa, size, "rwx", **fields)
        page = {"va": va, "s1_size": size, "g_size": size, "shape": "small", "plan": plan,
                "fields": fields, "fragments": [(0, block)], "moves": [], "busy": False,
                "reach": span, "target": pa}
        plan["pages"].append(page)
        return page

    def _split(self, plan, va):
        """A 2 MiB leaf that is cached as 4 KiB fragments: page entries, or G-stage 4 KiB leaves."""
        env = self.env
        rng = self.random
        space = plan["space"]
        offsets = sorted(rng.sample(range(0, MB2, KB4), 4))
        fields = self._fields()
        page = {"va": va, "s1_size": PageSize.SIZE_2M, "g_size": None, "shape": "split",
                "plan": plan, "fields": fields, "fragments": [], "moves": [], "busy": False,
                "reach": KB4}
        if space.gstage is not None and rng.random() < 0.5:
            gpa = self._gpa(space, MB2)
            space.stage1.map(va, gpa, PageSize.SIZE_2M, "rwx", **fields)
            for offset in offsets:
                pa = env.data()
                space.gstage.map(gpa + offset, pa, PageSize.SIZE_4K, "rwx", user=True)
                page["fragments"].append((offset, self._block(plan, pa, KB4, uniform=False)))
            page["g_size"] = PageSize.SIZE_4K
            page["target"] = gpa
        else:
            pa = env.data(PageSize.SIZE_2M)
            space.map(va, pa, PageSize.SIZE_2M, "rwx", **fields)
            page["fragments"] = [(offset, self._block(plan, pa + offset, KB4, uniform=False))
                             for offset in offsets]
            page["target"] = pa
        plan["pages"].append(page)
        return page

    def _pairs(self, plan, base, s1_size, count, offsets):
        """count leaves from base, made in pairs of one shape so that a remap can swap them."""
        rng = self.random
        space = plan["space"]
        span = SIZE_BYTES[s1_size]
        for index in range(0, count, 2):
            # The first pair of a guest has G-stage 2 MiB leaves, which a move can repoint
            if space.gstage is None:
                g_size = None
            elif index == 0:
                g_size = PageSize.SIZE_2M
            else:
                g_size = rng.choice([PageSize.SIZE_2M, PageSize.SIZE_1G])
            shape = (s1_size, g_size)
            for member in range(2):
                self._page(plan, base + (index + member) * span, s1_size, g_size, offsets, shape)

    def _churn_pages(self, plan):
        rng = self.random
        space = plan["space"]
        if plan["checked"]:
            giant, fragments, large = 4, 12, 20
        else:
            giant, fragments, large = 8, 4, 40
        offsets = sorted(rng.sample(range(0, GB1, MB2), fragments))
        self._pairs(plan, VA_1G, PageSize.SIZE_1G, giant, offsets)
        self._pairs(plan, VA_2M, PageSize.SIZE_2M, large, [0])
        if not plan["checked"] and space.s1_mode == S1Mode.SV48 and space.gstage is None:
            huge = 1 << 39
            page = self._page(plan, VA_512G + plan["ident"] * huge, PageSize.SIZE_512G, None,
                              [rng.randrange(0, huge, MB2) for _ in range(4)], "huge")
            page["reach"] = MB2

    def _mixed_pages(self, plan):
        rng = self.random
        space = plan["space"]
        for slot in range(16):
            va = VA_MIXED + slot * MB2
            kind = rng.choices(["super", "split", "small"], [0.4, 0.2, 0.4])[0]
            if kind == "super":
                g_size = None if space.gstage is None else rng.choice([PageSize.SIZE_2M,
                                                                       PageSize.SIZE_1G])
                self._page(plan, va, PageSize.SIZE_2M, g_size, [0], (PageSize.SIZE_2M, g_size))
            elif kind == "split":
                self._split(plan, va)
            else:
                groups = rng.sample(range(32), 5)
                self._small(plan, va + groups[0] * 16 * KB4, PageSize.SIZE_64K)
                for group in groups[1:]:
                    self._small(plan, va + (group * 16 + rng.randrange(16)) * KB4,
                                PageSize.SIZE_4K)
        self._pairs(plan, VA_1G, PageSize.SIZE_1G, 4, sorted(rng.sample(range(0, GB1, MB2), 6)))

    def _exchange_pages(self):
        """2 MiB blocks mapped by two enclaves on two instances, for the monitor to hand over."""
        env = self.env
        rng = self.random
        plans = [plan for spaces in self.plans for plan in spaces
                 if plan["checked"] and plan["space"].enclave]
        for index in range(4):
            first = rng.choice(plans)
            others = [plan for plan in plans if plan["node"] != first["node"]
                      and plan["space"].enclave != first["space"].enclave]
            if not others:
                others = [plan for spaces in self.plans for plan in spaces if plan["checked"]
                          and plan["node"] != first["node"] and not plan["space"].enclave]
            second = rng.choice(others)
            pa = env.data(PageSize.SIZE_2M)
            owner = first["space"].enclave
            env.own_page(pa, MB2, owner, key=rng.randrange(64))
            block = {"pa": pa, "span": MB2, "owner": owner, "uniform": True, "busy": False}
            va = VA_EXCHANGE + index * MB2
            for plan in (first, second):
                space = plan["space"]
                fields = self._fields()
                if space.gstage is None:
                    space.stage1.map(va, pa, PageSize.SIZE_2M, "rwx", **fields)
                    target = pa
                else:
                    target = self._gpa(space, MB2)
                    space.stage1.map(va, target, PageSize.SIZE_2M, "rwx", **fields)
                    space.gstage.map(target, pa, PageSize.SIZE_2M, "rwx", user=True)
                plan["pages"].append({"va": va, "s1_size": PageSize.SIZE_2M, "g_size": None,
                                      "shape": "exchange", "plan": plan, "fields": fields,
                                      "fragments": [(0, block)], "moves": [], "busy": False,
                                      "reach": MB2, "target": target})

    # Requests
    def address(self, page, offset=None):
        rng = self.random
        if offset is None:
            offset, _ = rng.choice(page["fragments"])
        return page["va"] + offset + rng.randrange(0, page["reach"], 8)

    def pick(self, node, plan, kind=None):
        rng = self.random
        if self.focus[node] and rng.random() < 0.5:
            return rng.choice(self.focus[node])
        pages = plan["pages"]
        if kind is not None:
            chosen = [page for page in pages if (page["shape"] in ("small", "split")) == kind]
            pages = chosen or pages
        return rng.choice(pages)

    def issue(self, node):
        """Every port at once now and then, otherwise each port at the set rate."""
        core = self.bench.cores[node]
        rng = self.random
        plan = self.current[node]
        space = plan["space"]
        together = rng.random() < self.aligned and not any(
            port.queue or port.presenting for port in core.ports)
        at_cycle = self.bench.cycle + 1 if together else None
        # In the mixed layout one of the ports issued together goes to a small page, and
        # otherwise they sometimes share one fragment, so that a fill meets the others' lookups
        small_port = rng.randrange(3) if self.layout == "mixed" and together else None
        shared = None
        if together and small_port is None and rng.random() < 0.3:
            page = self.pick(node, plan)
            shared = (page, rng.choice(page["fragments"]))
        for port in range(3):
            if len(core.ports[port].queue) >= 2:
                continue
            if not together and rng.random() >= self.rate:
                continue
            if shared is not None:
                page, (offset, _) = shared
            else:
                kind = None if small_port is None else port == small_port
                page, offset = (self.aim(node, plan, port, kind, together)
                                or self.pick_fragment(node, plan, kind))
            target = self.address(page, offset)
            access = Access.STORE if port == STORE else None
            if port == STORE and rng.random() < 0.1:
                access = Access.AMO
            request = core.request(port, target, virt=int(space.virt),
                                   priv=Priv.U if rng.random() < 0.05 else Priv.S, access=access,
                                   hlvx=int(port == LOAD and space.virt and rng.random() < 0.05),
                                   at_cycle=at_cycle)
            request.aim = (plan, page, offset, port)

    def pick_fragment(self, node, plan, kind):
        page = self.pick(node, plan, kind)
        offset, _ = self.random.choice(page["fragments"])
        return page, offset

    def aim(self, node, plan, port, kind, together):
        """Steer some requests to the scenario. In the mixed layout, requests issued together go to
        pages that the other L1 missed on not long ago: the walk or L2 hit that answered it left
        the page in the L2 and in that L1 only, so this port's L1 misses and the L2 hits.
        Otherwise a share of the requests (sweep) goes through every superpage fragment of the
        space in turn, so that each instance uses more fragments than the superpage array holds."""
        rng = self.random
        if self.focus[node]:
            return None
        if self.layout == "mixed":
            if not together:
                return None
            now = self.bench.cycle
            fetch = port == FETCH
            history = self.beyond_l1[node]
            candidates = [index for index, (cycle, owner, page, _, other) in enumerate(history)
                          if owner is plan and not page["busy"] and (other == FETCH) != fetch
                          and 20 <= now - cycle <= 3000
                          and (kind is None or (page["shape"] in ("small", "split")) == kind)]
            if not candidates:
                return None
            # Each miss is aimed at once, since the aimed request puts the page into this L1 too
            index = rng.choice(candidates)
            _, _, page, offset, _ = history[index]
            del history[index]
            return page, offset
        if not self.sweep or rng.random() >= self.sweep:
            return None
        fragments = [(page, offset) for page in plan["pages"] if page["s1_size"] >= PageSize.SIZE_2M
                     and not page["busy"] for offset, _ in page["fragments"]]
        if not fragments:
            return None
        turn = self.cursor.get(id(plan), 0)
        self.cursor[id(plan)] = turn + 1
        return fragments[turn % len(fragments)]

    def remap(self, plan):
        # Remaps here are events of their own, each fenced and confirmed
        return []

    # Answers
    def _count(self, request):
        why = getattr(request, "explanation", None)
        if why is None or not why.startswith("matches"):
            self.unjudged.append(request.describe())
            return
        if request.fault:
            self.census["fault"] += 1
            return
        size = PageSize[re.search(r" size (SIZE_\w+)", why).group(1)]
        latency = request.latency
        level = "l1" if latency <= 1 else "l2" if latency <= L2_LATENCY else "walk"
        self.census[(size.name, level)] += 1
        if level != "l1" and hasattr(request, "aim"):
            self.beyond_l1[request.node].append((self.bench.cycle, *request.aim))
        if level == "l2":
            kinds = self.l2_hits.setdefault((request.node, request.accept_cycle), set())
            kinds.add(size >= PageSize.SIZE_2M)
        if size >= PageSize.SIZE_2M:
            ctx = request.model_port.ctx
            self.superpages_seen[request.node].add((ctx.enclave, ctx.virt, ctx.asid, ctx.vmid,
                                              request.vaddr // SIZE_BYTES[size]))

    def answers(self, size=None, level=None):
        return sum(count for key, count in self.census.items() if key != "fault"
                   and (size is None or key[0] == size.name)
                   and (level is None or key[1] == level))

    def paired_l2_hits(self):
        """Cycles in which one instance took a superpage and a small page that hit in the L2."""
        return sum(1 for kinds in self.l2_hits.values() if len(kinds) == 2)

    def summary(self):
        sizes = "/".join(f"{self.answers(size)}" for size in PageSize)
        levels = "/".join(f"{self.answers(level=level)}" for level in ("l1", "l2", "walk"))
        supers = sum(self.answers(size, "l2") for size in PageSize
                     if size >= PageSize.SIZE_2M)
        return {"answers_4k_64k_2m_1g_512g": sizes, "answers_l1_l2_walk": levels,
                "superpage_l2_hits": supers, "faults_judged": self.census["fault"],
                "superpages_per_node": "/".join(str(len(seen)) for seen in self.superpages_seen),
                "paired_l2_hits": self.paired_l2_hits(),
                "confirmed": self.confirmed,
                "events": ",".join(f"{key}={value}" for key, value in
                                   sorted(self.events_done.items()))}

    def check_judged(self):
        """Every answer was judged by the model, and the counts agree with the ports."""
        env = self.env
        answered = sum(port.answered for core in self.bench.cores for port in core.ports)
        judged = sum(self.census.values())
        env.require(not self.unjudged, f"answers the model did not judge: {self.unjudged[:3]}")
        env.require(judged == answered and env.translations + env.faults == answered,
                    f"{answered} answers, {judged} counted and "
                    f"{env.translations + env.faults} judged")

    # Strict checks after an event
    async def confirm(self, node, page, fragments=None, what=""):
        """A fetch, a load and a store to the page must give exactly what its tables give now."""
        env = self.env
        bench = self.bench
        rng = self.random
        core = bench.cores[node]
        space = page["plan"]["space"]
        requests = []
        for port in (FETCH, LOAD, STORE):
            offset, _ = rng.choice(fragments or page["fragments"])
            requests.append(core.request(port, self.address(page, offset), priv=1,
                                         virt=int(space.virt)))
        for request in requests:
            await bench.wait_request(request, 6000)
        for request in requests:
            ctx = request.model_port.ctx
            same = (ctx.virt == space.virt and ctx.asid == space.asid
                    and ctx.enclave == space.enclave and (not ctx.virt or ctx.vmid == space.vmid))
            env.require(same,
                        f"scenario: {what} confirmed in another context: {request.describe()}")
            outcome = translate(env.memory, ctx, ModelRequest(request.vaddr,
                                                              Access(request.access)),
                                env.model.own_config(node))
            env.require(agrees(request, outcome),
                        f"{what}: {request.describe()}, the tables now give {outcome.describe()}")
            self.confirmed += 1

    def neighbours(self, page):
        plan = page["plan"]
        span = SIZE_BYTES[page["s1_size"]]
        return [other for other in plan["pages"] if abs(other["va"] - page["va"]) <= 2 * span
                and other["s1_size"] >= PageSize.SIZE_2M]

    async def pin(self, node):
        """Keep the instance in its space, and let CSR writes already queued land."""
        self.pinned.add(node)
        # The traffic loop can mark the instance for a switch after the event picked it and
        # before this runs, and the switch then waits for empty port queues. Wait for it, or
        # the event would confirm its pages in the space that the switch leaves.
        while node in self.switching:
            await self.bench.cycles(1)
        await self.bench.cycles(8)
        return self.current[node]

    def release_pages(self, node, pages):
        for page in pages:
            page["busy"] = False
        self.focus[node] = []
        self.pinned.discard(node)

    # Events
    async def swap(self, node):
        """Swap the stage-1 leaves of two superpages of one shape, fence them and confirm."""
        env = self.env
        rng = self.random
        plan = await self.pin(node)
        space = plan["space"]
        shapes = {}
        for page in plan["pages"]:
            if not page["busy"] and isinstance(page["shape"], tuple):
                shapes.setdefault(page["shape"], []).append(page)
        shapes = [pages for pages in shapes.values() if len(pages) >= 2]
        if not shapes:
            self.release_pages(node, [])
            return
        first, second = rng.sample(rng.choice(shapes), 2)
        pages = [first, second]
        for page in pages:
            page["busy"] = True
        self.focus[node] = self.neighbours(first) + self.neighbours(second)
        await self.bench.cycles(rng.randrange(20, 80))

        for page, other in ((first, second), (second, first)):
            space.stage1.map(page["va"], other["target"], page["s1_size"], "rwx", **page["fields"])
        first["target"], second["target"] = second["target"], first["target"]
        first["fragments"], second["fragments"] = second["fragments"], first["fragments"]

        # Address fences fall anywhere in the leaf, so they must match at its size
        fences = []
        svinval = rng.random() < 0.2
        if svinval:
            fences.append(env.fence(node, FenceKind.W_INVAL))
        addressed = rng.random() < 0.75
        for page in pages if addressed else [None]:
            operands = {"vmid": space.vmid}
            if page is not None:
                operands["addr"] = page["va"] + rng.randrange(0, SIZE_BYTES[page["s1_size"]], KB4)
            if page is None or rng.random() < 0.5:
                operands["asid_or_vmid"] = space.asid
            if space.virt:
                kind = rng.choice([FenceKind.HFENCE_VVMA, FenceKind.SFENCE_VMA])
                operands["virt"] = True
                if svinval:
                    kind = FenceKind.HINVAL_VVMA if kind == FenceKind.HFENCE_VVMA else \
                        FenceKind.SINVAL_VMA
            else:
                kind = FenceKind.SINVAL_VMA if svinval else FenceKind.SFENCE_VMA
            fences.append(env.fence(node, kind, **operands))
        if svinval:
            fences.append(env.fence(node, FenceKind.INVAL_IR))
        env.counts["fences"] += len(fences)
        env.counts["remaps"] += 2
        for fence in fences:
            await self.bench.wait_event(fence["done"], 4000, f"node {node} fence after a swap")
        for page in pages:
            await self.confirm(node, page, what=f"node {node} swapped {page['s1_size'].name} "
                                                f"leaf at {page['va']:#x}")
        self.events_done["swap"] += 1
        self.release_pages(node, pages)

    async def move(self, node):
        """Point one G-stage 2 MiB leaf at a new block, fence its guest address and confirm."""
        env = self.env
        rng = self.random
        plan = await self.pin(node)
        space = plan["space"]
        pages = [page for page in plan["pages"] if page["moves"] and not page["busy"]]
        if space.gstage is None or not pages:
            self.release_pages(node, [])
            return
        page = rng.choice(pages)
        page["busy"] = True
        self.focus[node] = self.neighbours(page)
        await self.bench.cycles(rng.randrange(20, 80))

        offset = rng.choice(page["moves"])
        gpa = page["target"] + offset
        pa = env.data(PageSize.SIZE_2M)
        index = next(position for position, (fragment, _) in enumerate(page["fragments"])
                     if fragment == offset)

        # The new block is owned, and the ownership caches flushed, before the leaf points at it
        block = self._block(plan, pa, MB2)
        await env.flush_ownership()
        space.gstage.map(gpa, pa, PageSize.SIZE_2M, "rwx", user=True)
        page["fragments"][index] = (offset, block)
        operands = {"vmid": space.vmid, "addr": (gpa + rng.randrange(0, MB2, KB4)) >> 2}
        if rng.random() < 0.5:
            operands["asid_or_vmid"] = space.vmid
        fence = env.fence(node, FenceKind.HFENCE_GVMA, **operands)
        env.counts["fences"] += 1
        env.counts["remaps"] += 1
        await self.bench.wait_event(fence["done"], 4000, f"node {node} hfence.gvma after a move")
        await self.confirm(node, page, [page["fragments"][index]],
                           what=f"node {node} G-stage leaf of {gpa:#x} moved to {pa:#x}")
        self.events_done["move"] += 1
        self.release_pages(node, [page])

    async def hand_off(self, node, initiator):
        """Give one block to another owner with the monitor's sequence and confirm at node."""
        env = self.env
        rng = self.random
        plan = await self.pin(node)
        space = plan["space"]
        choices = [(page, fragment) for page in plan["pages"] if not page["busy"]
                   for fragment in page["fragments"] if not fragment[1]["busy"]]
        if not choices:
            self.release_pages(node, [])
            return
        page, (offset, block) = rng.choice(choices)
        page["busy"] = block["busy"] = True
        self.focus[node] = self.neighbours(page) if page["s1_size"] >= PageSize.SIZE_2M else []
        old = block["owner"]
        if old == space.enclave:
            new = rng.choice([owner for owner in (0, 5, 6, 12) if owner != old])
        else:
            new = space.enclave
        state = rng.choice([OwnState.PRIVATE, OwnState.SHARED_READ, OwnState.SHARED_WRITE])
        entry = owned_by(new, key=rng.randrange(64), state=state)
        await self.bench.cycles(rng.randrange(20, 80))

        # A whole region stays uniform or becomes a table of page entries, which moves its
        # pages from the superpage array to the SRAM array and back
        if block["span"] == MB2:
            region = env.own.region_of(block["pa"])
            block["uniform"] = rng.random() < 0.65
            if block["uniform"]:
                env.own.set_uniform(region, entry)
            else:
                env.own.set_table(region, fill=entry)
        else:
            for address in range(block["pa"], block["pa"] + block["span"], KB4):
                env.own.set_page(address, entry)
        block["owner"] = new
        env.own_dirty = False
        await env.epoch_bump(initiator, old)
        await env.shootdown(initiator, old)
        env.counts["bumps"] += 1
        env.counts["shootdowns"] += 1
        await self.confirm(node, page, [(offset, block)],
                           what=f"node {node} block {block['pa']:#x} handed from {old} to {new}")
        self.events_done["hand_off"] += 1
        block["busy"] = False
        self.release_pages(node, [page])

    def fits(self, node, kind):
        """The space that the instance is in has pages for that kind of event."""
        plan = self.current[node]
        if kind == "move":
            return any(page["moves"] for page in plan["pages"])
        if kind == "hand_off":
            return plan["checked"]
        return True

    async def events(self, cycles, weights, gap=(100, 300), parallel=3):
        """Start remaps and hand-offs at instances that are free, at most parallel at once."""
        bench = self.bench
        rng = self.random
        end = bench.cycle + cycles
        running = []
        while bench.cycle < end:
            await bench.cycles(rng.randrange(*gap))
            running = [task for task in running if not task.done()]
            if len(running) >= parallel:
                continue
            kind = rng.choices(list(weights), list(weights.values()))[0]
            nodes = [node for node in range(NODES) if node not in self.pinned
                     and node not in self.switching and node not in self.paused
                     and self.fits(node, kind)]
            if not nodes:
                continue
            node = rng.choice(nodes)
            if kind == "hand_off":
                initiators = [index for index in range(NODES) if self.idle(index)
                              and index not in self.paused]
                if not initiators:
                    continue
                initiator = rng.choice(initiators)
                task = cocotb.start_soon(self.hand_off(node, initiator))
                self.tasks[initiator] = task
            else:
                task = cocotb.start_soon(getattr(self, kind)(node))
            running.append(task)
        for task in running:
            await task
