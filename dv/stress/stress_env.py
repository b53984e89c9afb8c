"""Stress environment: request ledger, fair tag reuse and a random traffic generator."""

import sys
from pathlib import Path

DV = Path(__file__).resolve().parent.parent
for folder in ("top", "system"):
    if str(DV / folder) not in sys.path:
        sys.path.insert(0, str(DV / folder))

import cocotb  # noqa: E402

from model import (Access, FenceKind, GMode, OwnState, PageSize, Priv, S1Mode,  # noqa: E402
                   owned_by)

from system_env import FETCH, KB4, LOAD, MB2, STORE, SystemEnv  # noqa: E402
from tb_env import SIZE_BYTES  # noqa: E402
from tb_types import NODES, STATUS_READY, STATUS_WIDTH  # noqa: E402

__all__ = ["FETCH", "LOAD", "STORE", "KB4", "MB2", "NODES", "StressEnv", "Traffic",
           "ready_bits"]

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
                    if rng.random() < 0.004:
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
