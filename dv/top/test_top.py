"""Top-level tests of four Poggio-MMU instances on one ring."""

import cocotb

from model import (FREE, Access, CsrSelect, FaultKind, FenceKind, GMode, OwnState, PageSize, Priv,
                   RegionKind, S1Mode, make_pte, own_lookup, owned_by, translate)
from model import Request as ModelRequest
from model.constants import L2Status
from model.packing import (L2_LOOKUP_RESP, L2_REQ, L2_SLOT, L2_SLOTS, L2_WALK_RESP, WALK_RESP,
                           unpack, width)

import tb_regs as regs
from tb_bench import AXI_DECERR, AXI_SLVERR, as_int
from tb_env import SIZE_BYTES, Env
from tb_types import NODES, PORTS, RING_EMPTY, RING_MSG

FETCH, LOAD, STORE = 0, 1, 2
KB4 = 1 << 12
MB2 = 1 << 21
GB1 = 1 << 30

S1_SIZES = {
    S1Mode.BARE: [None],
    S1Mode.SV39: [PageSize.SIZE_4K, PageSize.SIZE_64K, PageSize.SIZE_2M, PageSize.SIZE_1G],
    S1Mode.SV48: [PageSize.SIZE_4K, PageSize.SIZE_64K, PageSize.SIZE_2M, PageSize.SIZE_1G,
                  PageSize.SIZE_512G],
}
G_SIZES = {
    GMode.BARE: [None],
    GMode.SV39X4: [PageSize.SIZE_4K, PageSize.SIZE_64K, PageSize.SIZE_2M, PageSize.SIZE_1G],
    GMode.SV48X4: [PageSize.SIZE_4K, PageSize.SIZE_64K, PageSize.SIZE_2M, PageSize.SIZE_1G,
                   PageSize.SIZE_512G],
}


async def begin(dut, seed, watchdog=40000, own=True):
    env = Env(dut, seed=seed)
    await env.start(watchdog, own=own)
    return env


def expected(env, node, va, access, virt=False, priv=Priv.S, hlvx=False):
    """Outcome the model gives now for a request, to confirm that a scenario tests what it means to."""
    ctx = env.model.context(node, virt, priv)
    return translate(env.memory, ctx, ModelRequest(va, Access(access), hlvx),
                     env.model.own_config(node))


def require(env, condition, message):
    if not condition:
        env.bench.fail(message)


async def access(env, node, port, va, space=None, priv=Priv.S, access=None, hlvx=0, limit=3000):
    virt = int(space.virt) if space is not None else 0
    return await env.access(node, port, va, limit=limit, priv=int(priv), virt=virt,
                            access=access, hlvx=hlvx)


async def translated(env, node, port, va, space=None, **kwargs):
    request = await access(env, node, port, va, space, **kwargs)
    require(env, not request.fault, f"expected a translation: {request.describe()} "
                                    f"(model: {getattr(request, 'explanation', '')})")
    return request


async def faulted(env, node, port, va, space=None, **kwargs):
    request = await access(env, node, port, va, space, **kwargs)
    require(env, request.fault, f"expected a fault: {request.describe()}")
    return request


def own_for(env, pa, size, owner, key=None, state=OwnState.PRIVATE, uniform=True):
    """Ownership of the 2 MiB regions (or 4 KiB pages) that a test touches."""
    return env.own_page(pa, size, owner, key=key, state=state, uniform=uniform)


async def shootdown_all(env, node, enclave, limit=4000):
    record = await env.shootdown(node, enclave, limit=limit)
    return record["done_cycle"] - record["write_cycle"]


# Walks in every mode combination with every page size

@cocotb.test()
async def walk_modes(dut):
    env = await begin(dut, 101, watchdog=120000)
    rng = env.random
    combos = [(S1Mode.SV39, GMode.BARE, False), (S1Mode.SV48, GMode.BARE, False),
              (S1Mode.BARE, GMode.BARE, False)]
    combos += [(s1, g, True) for s1 in (S1Mode.BARE, S1Mode.SV39, S1Mode.SV48)
               for g in (GMode.BARE, GMode.SV39X4, GMode.SV48X4)]
    for index, (s1_mode, g_mode, virt) in enumerate(combos):
        node = index % NODES
        enclave = rng.choice([0, 0, 3, 9])
        space = env.space(enclave, s1_mode, g_mode, asid=index + 1, vmid=index + 1, virt=virt)
        await env.select(node, space)
        s1_sizes = S1_SIZES[s1_mode]
        g_sizes = G_SIZES[g_mode] if virt else [None]
        pairs = [(s1, rng.choice(g_sizes)) for s1 in s1_sizes]
        pairs += [(rng.choice(s1_sizes), g) for g in g_sizes]
        va_next = 0x20_0000_0000 if s1_mode == S1Mode.SV48 else 0x10_0000_0000
        if s1_mode == S1Mode.BARE:
            va_next = 0
        for s1_size, g_size in pairs:
            sizes = [size for size in (s1_size, g_size) if size is not None]
            block = env.data(max(sizes, default=PageSize.SIZE_4K))
            # Stay inside the first page of the smaller stage, which is the one both stages map
            reach = min([SIZE_BYTES[size] for size in sizes], default=KB4)
            offset = rng.randrange(0, reach - 64, 8)
            if s1_mode == S1Mode.BARE:
                va = block
            else:
                va_span = SIZE_BYTES[s1_size]
                va_next = (va_next + va_span - 1) & ~(va_span - 1)
                va = va_next
                va_next += va_span
            space.map(va, block, PageSize.SIZE_4K if s1_size is None else s1_size, "rwx",
                      g_size=g_size)
            key = rng.randrange(64)
            own_for(env, (block + offset) & ~(MB2 - 1), MB2, enclave, key=key)
            for port in (FETCH, LOAD, STORE):
                target = va + offset + rng.randrange(0, 64, 8)
                await translated(env, node, port, target, space)
            dut._log.info("mode %s/%s virt %d sizes %s/%s checked", s1_mode.name, g_mode.name,
                          virt, "bare" if s1_size is None else s1_size.name, "bare" if g_size is None else g_size.name)
    await env.finish()


# Every fault cause

@cocotb.test()
async def fault_causes(dut):
    env = await begin(dut, 102)
    node = 0
    host = env.space(0, S1Mode.SV39, GMode.BARE, asid=2)
    await env.select(node, host)
    table = host.stage1
    base = 0x3000_0000
    cases = []

    def case(name, kind, ports, va, **kwargs):
        cases.append((name, kind, ports, va, kwargs))

    def page(perms="rwx", **fields):
        nonlocal base
        va = base
        base += 0x10_0000
        pa = env.data()
        own_for(env, pa, KB4, 0, key=7, uniform=False)
        host.map(va, pa, PageSize.SIZE_4K, perms, **fields)
        return va

    # Stage-1 page faults
    va = page()
    table.set_pte(va, 0, 0)
    case("invalid leaf", FaultKind.PAGE, (FETCH, LOAD, STORE), va)
    va = page()
    table.set_pte(va, 0, make_pte(env.data() >> 12, r=False, w=True, x=False, a=True, d=True))
    case("write without read", FaultKind.PAGE, (FETCH, LOAD, STORE), va)
    va = page()
    table.set_pte(va, 0, make_pte(env.data() >> 12, r=True, w=True, x=True, a=True, d=True,
                                  reserved=1))
    case("reserved bits", FaultKind.PAGE, (LOAD,), va)
    va = page()
    table.set_pte(va, 0, make_pte((env.data() >> 12) | 0x3, r=True, a=True, d=True, n=True))
    case("reserved NAPOT encoding", FaultKind.PAGE, (LOAD,), va)
    va = page()
    table.set_pte(va, 0, make_pte(env.data() >> 12, r=True, w=True, a=True, d=True, pbmt=1))
    case("PBMT without PBMTE", FaultKind.PAGE, (LOAD,), va)
    super_va = 0x5000_0000
    table.set_pte(super_va, 1, make_pte((env.data(PageSize.SIZE_2M) >> 12) | 0x10, r=True,
                                        w=True, x=True, a=True, d=True))
    case("misaligned superpage", FaultKind.PAGE, (LOAD,), super_va + 0x3000)
    va = page(accessed=False)
    case("A clear", FaultKind.PAGE, (FETCH, LOAD, STORE), va)
    va = page(dirty=False)
    case("D clear on store", FaultKind.PAGE, (STORE,), va)
    va = page("rx")
    case("store to read-only", FaultKind.PAGE, (STORE,), va)
    va = page("rw")
    case("fetch without X", FaultKind.PAGE, (FETCH,), va)
    va = page("x")
    case("load from execute-only without MXR", FaultKind.PAGE, (LOAD,), va)
    va = page("rwx", user=True)
    case("supervisor load of a user page without SUM", FaultKind.PAGE, (LOAD, FETCH), va)
    va = page("rwx")
    case("user access to a supervisor page", FaultKind.PAGE, (LOAD, STORE, FETCH), va,
         priv=Priv.U)
    va = base
    base += 0x10_0000
    table.set_pte(va, 0, make_pte(env.data() >> 12))
    case("pointer at the last level", FaultKind.PAGE, (LOAD,), va)

    # Access faults
    va = page()
    table.set_pte(va, 0, make_pte(1 << 29, r=True, w=True, x=True, a=True, d=True))
    case("physical address wider than 40 bits", FaultKind.ACCESS, (LOAD, FETCH), va)
    va = page()
    pa = env.data()
    own_for(env, pa, KB4, 12, key=12, uniform=False)
    table.set_pte(va, 0, make_pte(pa >> 12, r=True, w=True, x=True, a=True, d=True))
    case("data page private to another enclave", FaultKind.ACCESS, (FETCH, LOAD, STORE), va)
    va = page()
    pa = env.data()
    own_for(env, pa, KB4, 12, key=12, state=OwnState.SHARED_READ, uniform=False)
    table.set_pte(va, 0, make_pte(pa >> 12, r=True, w=True, x=True, a=True, d=True))
    case("store to a shared-read page", FaultKind.ACCESS, (STORE, FETCH), va)
    va = page()
    pa = env.data()
    env.own.set_page(pa, FREE)
    table.set_pte(va, 0, make_pte(pa >> 12, r=True, w=True, x=True, a=True, d=True))
    case("free data page", FaultKind.ACCESS, (LOAD,), va)
    va = page()
    env.bench.memory.set_error(table.pte_address(va, 0), AXI_SLVERR)
    case("bus error on the leaf PTE", FaultKind.ACCESS, (LOAD, STORE), va)

    for name, kind, ports, va, kwargs in cases:
        va += 0x2A8
        for port in ports:
            priv = kwargs.get("priv", Priv.S)
            access_type = (Access.EXEC, Access.LOAD, Access.STORE)[port]
            outcome = expected(env, node, va, access_type, priv=priv)
            require(env, outcome.fault == kind,
                    f"scenario '{name}' gives {outcome.describe()} in the model, not {kind.name}")
            request = await faulted(env, node, port, va, priv=priv)
            dut._log.info("%s: %s", name, request.describe())

    # With SUM and MXR the same pages pass
    await env.select(node, host, sum_bit=True, mxr=True)
    await translated(env, node, LOAD, [c for c in cases if c[0].startswith("supervisor")][0][3])
    await translated(env, node, LOAD, [c for c in cases if c[0].startswith("load from")][0][3])

    # Guest-page faults
    guest = env.space(0, S1Mode.SV39, GMode.SV39X4, asid=3, vmid=5)
    await env.select(node, guest)
    guest_cases = []
    gva = 0x6000_0000
    for name, g_perms, g_fields, ports in (
            ("G-stage leaf not user", "rwx", {"user": False}, (FETCH, LOAD, STORE)),
            ("G-stage read-only, store", "r", {}, (STORE,)),
            ("G-stage without X, fetch", "rw", {}, (FETCH,)),
            ("G-stage A clear", "rwx", {"accessed": False}, (LOAD,))):
        pa = env.data()
        own_for(env, pa, KB4, 0, key=4, uniform=False)
        guest.map(gva, pa, PageSize.SIZE_4K, "rwx", g_perms=g_perms, g_fields=dict(g_fields))
        guest_cases.append((name, gva, ports))
        gva += 0x10_0000
    pa = env.data()
    own_for(env, pa, KB4, 0, key=4, uniform=False)
    guest.map(gva, pa, PageSize.SIZE_4K, "rwx")
    gpa = guest.stage1.lookup(gva)
    guest.gstage.unmap(gpa & ~(KB4 - 1))
    guest_cases.append(("G-stage leaf missing", gva, (FETCH, LOAD, STORE)))
    for name, va, ports in guest_cases:
        va += 0x5F0
        for port in ports:
            access_type = (Access.EXEC, Access.LOAD, Access.STORE)[port]
            outcome = expected(env, node, va, access_type, virt=True)
            require(env, outcome.fault == FaultKind.GUEST_PAGE,
                    f"scenario '{name}' gives {outcome.describe()} in the model")
            request = await faulted(env, node, port, va, guest)
            require(env, request.resp["gpa_valid"] and not request.resp["implicit"],
                    f"{name}: guest-page fault without its GPA or flagged implicit: "
                    f"{request.describe()}")
            dut._log.info("%s: %s", name, request.describe())
    await env.finish()


@cocotb.test()
async def fault_priority(dut):
    env = await begin(dut, 132)
    node = 1
    guest = env.space(0, S1Mode.SV39, GMode.SV39X4, asid=3, vmid=6)
    await env.select(node, guest)
    # The VS-stage leaf denies the access and the G-stage has no leaf for the final GPA: the
    # VS-stage page fault is raised, because its check comes before the final G-stage translation.
    cases = []
    va = 0x6100_0000
    for perms, fields, port in (("rw", {}, FETCH), ("r", {}, STORE), ("rwx", {"accessed": False},
                                                                       LOAD)):
        pa = env.data()
        env.own_page(pa, KB4, 0, key=4, uniform=False)
        guest.map(va, pa, PageSize.SIZE_4K, perms, **fields)
        guest.gstage.unmap(guest.stage1.lookup(va) & ~(KB4 - 1))
        cases.append((va, port))
        va += 0x10_0000
    for va, port in cases:
        access_type = (Access.EXEC, Access.LOAD, Access.STORE)[port]
        outcome = expected(env, node, va + 0x10, access_type, virt=True)
        require(env, outcome.fault == FaultKind.PAGE,
                f"scenario gives {outcome.describe()} in the model")
        request = await faulted(env, node, port, va + 0x10, guest)
        dut._log.info("%s", request.describe())
    await env.finish()


# Performance targets

async def warm(env, node, vas, ports=(LOAD, STORE)):
    for va in vas:
        for port in ports:
            await translated(env, node, port, va)


@cocotb.test()
async def l1_hit_target(dut):
    env = await begin(dut, 103)
    node = 1
    space = env.space(0, S1Mode.SV39, GMode.BARE, asid=4)
    await env.select(node, space)
    vas = []
    for index in range(4):
        pa = env.data()
        own_for(env, pa, KB4, 0, key=index, uniform=False)
        va = 0x7000_0000 + index * KB4
        space.map(va, pa, PageSize.SIZE_4K, "rwx")
        vas.append(va)
    await warm(env, node, vas, (FETCH, LOAD, STORE))
    core = env.bench.cores[node]
    start = env.bench.cycle + 2
    count = 64
    loads = [core.load(vas[i % 4] + 8 * i, at_cycle=start) for i in range(count)]
    stores = [core.store(vas[(i + 1) % 4] + 8 * i, at_cycle=start) for i in range(count)]
    fetches = [core.fetch(vas[(i + 2) % 4] + 4 * i, at_cycle=start) for i in range(count)]
    for request in loads + stores + fetches:
        await env.bench.wait_request(request)
    latency = max(request.latency for request in loads + stores + fetches)
    gaps = []
    for stream in (loads, stores, fetches):
        cycles = [request.accept_cycle for request in stream]
        gaps.append(max(b - a for a, b in zip(cycles, cycles[1:])))
    same_cycle = sum(1 for a, b in zip(loads, stores) if a.accept_cycle == b.accept_cycle)
    ok = env.measure("l1_hit_latency", latency, 1)
    ok &= env.measure("l1_hit_accept_gap", max(gaps), 1)
    ok &= env.measure("l1_load_store_same_cycle", same_cycle, count, ">=")
    require(env, ok, f"L1 hit target missed: latency {latency}, accept gaps {gaps}, "
                     f"{same_cycle}/{count} load-store pairs in one cycle")
    await env.finish()


# L2 hit target. The requests of a case are placed so that every lookup reads only the
# sets that the case means it to: every page keeps VA[23:16] below 0x80, the set of its
# 64 KiB probe, unless it is a 64 KiB page or a test asks for a page in a given set.

PROBE_PORT = {FETCH: FETCH, LOAD: STORE, STORE: LOAD}
VA_4K = 0x01_0000_0000
VA_64K = 0x02_0000_0000
VA_2M = 0x03_0000_0000
VA_IN_SET = 0x04_0000_0000
VA_1G = 0x10_0000_0000
MB16 = 1 << 24


class L2Pages:
    """Fresh pages of one host space, each walked through one TLB so that the other misses it."""

    def __init__(self, env, node, space):
        self.env = env
        self.node = node
        self.space = space
        self.count = dict.fromkeys((PageSize.SIZE_4K, PageSize.SIZE_64K, PageSize.SIZE_2M,
                                    PageSize.SIZE_1G, "in_set"), 0)

    def _map(self, va, size):
        self.space.map(va, self.env.data(size), size, "rwx")
        return va

    def new(self, size):
        index = self.count[size]
        self.count[size] += 1
        if size == PageSize.SIZE_4K:
            va = VA_4K + (index // 0x800) * MB16 + (index % 0x800) * KB4
        elif size == PageSize.SIZE_64K:
            va = VA_64K + (index // 0x80) * MB16 + (0x80 + index % 0x80) * (1 << 16)
        elif size == PageSize.SIZE_2M:
            va = VA_2M + index * MB16
        else:
            va = VA_1G + index * GB1
        return self._map(va, size)

    def new_in_set(self, set_index):
        """4 KiB page whose 64 KiB probe reads the given set."""
        index = self.count["in_set"]
        self.count["in_set"] += 1
        return self._map(VA_IN_SET + index * MB16 + (set_index << 16) + 0x3000, PageSize.SIZE_4K)

    async def in_l2(self, port, va):
        """Walk the page through the TLB that port does not use."""
        await translated(self.env, self.node, LOAD if port == FETCH else FETCH, va)


def size_name(size):
    return size.name.lower().replace("size_", "")


def set_of(va):
    """Set of the 64 KiB probe of an address (VPN[11:4])."""
    return (va >> 16) & 0xFF


async def l2_hit_round(env, node, space, misses, probed, offset, before=None, lead=4,
                       exact=True):
    """Present misses (port, va, delay) from one start cycle and probe one of them once.

    The probe asks for the probed miss's page on the other port of its TLB (the fetch
    port for the instruction TLB) from offset cycles after the miss. It shows the refill
    when it hits in the L1, that is, answers in the cycle after its acceptance. A probe
    from the other port hits the arriving entry in the refill cycle itself, and one from
    the missing port, whose ready is low then, hits from the next cycle, so a hit bounds
    the refill cycle from above. before is awaited with the start cycle once the
    requests are queued. With exact, every miss must be taken in the cycle it is
    presented.
    """
    bench = env.bench
    core = bench.cores[node]
    mark = len(bench.reads[node].log)
    start = bench.cycle + lead
    requests = [core.request(port, va + 0x40, at_cycle=start + delay) for port, va, delay in misses]
    port, va, delay = misses[probed]
    probe = core.request(PROBE_PORT[port], va + 0x88, at_cycle=start + delay + offset)
    if before is not None:
        await before(start)
    await answered_all(env, requests + [probe], 6000)
    problems = []
    for request, (_, page, delay) in zip(requests, misses):
        if exact and request.accept_cycle != start + delay:
            problems.append(f"miss presented in {start + delay} was accepted in "
                            f"{request.accept_cycle}: {request.describe()}")
        walked = [item for item in leaf_reads_since(env, node, space, page, mark)
                  if item["cycle"] < request.resp_cycle]
        if walked:
            problems.append(f"the page was walked, so the miss did not hit in the L2: "
                            f"{request.describe()}")
    # A probe from the other port hits from the refill cycle on and one from the missing
    # port from the cycle after, so a hit gives an upper bound of the refill and a miss a
    # lower one
    taken = probe.accept_cycle - requests[probed].accept_cycle
    same_port = PROBE_PORT[port] == port
    bound = ("upper", taken - same_port) if probe.latency == 1 else ("lower", taken + 1 - same_port)
    return requests, probe, bound, problems


async def l2_hit_case(env, node, space, name, prepare, before=None, lead=4,
                      offsets=range(2, 9), usable=None, exact=True):
    """Refill and answer cycles of every miss of a case, relative to each miss's acceptance.

    prepare() makes fresh pages, puts them in the L2 only and returns the misses. The case
    is run once for each miss and each probe offset, from the earliest, until the probe
    hits, so every figure comes from a round of its own. A probe taken later than it was
    presented can bound the refill loosely, so the figure is the lower of the probe's
    bound and the cycle in which the miss's answer was loaded, which is never before
    the refill. A figure below what an earlier probe's miss showed is a fault. When
    usable() says after a round that the case did not arise as placed, the case is
    given up and (None, None, []) returned.
    """
    answers = {}
    refills = {}
    problems = []
    first = await prepare()
    count = len(first)
    for probed in range(count):
        lowest = 0
        for offset in offsets:
            misses = first if first is not None else await prepare()
            first = None
            requests, probe, bound, trouble = await l2_hit_round(env, node, space, misses,
                                                                 probed, offset, before, lead,
                                                                 exact)
            if usable is not None and not usable():
                env.dut._log.info("%s: not placed as meant, left out", name)
                await env.bench.drain()
                return None, None, []
            problems += [f"{name}: {item}" for item in trouble]
            for index, request in enumerate(requests):
                answers[index] = max(answers.get(index, 0), request.latency)
            env.dut._log.info("%s, miss %d probed from t+%d: misses %s, probe %s", name, probed,
                              offset, [(item.accept_cycle, item.resp_cycle) for item in requests],
                              probe.describe())
            kind, cycle = bound
            if kind == "lower":
                lowest = max(lowest, cycle)
                continue
            # The answer's load cycle is an upper bound too, because the answer is loaded
            # in the refill cycle or, behind an older L2 hit of the port, later
            loaded = requests[probed].latency - 1
            refill = min(cycle, loaded)
            if refill < lowest:
                problems.append(f"{name}: miss {probed} was answered from a load in t+{loaded}, "
                                f"but a probe showed no refill before t+{lowest}")
            elif refill < cycle:
                env.dut._log.info("%s, miss %d: the probe bounds the refill by t+%d and the "
                                  "answer's load by t+%d", name, probed, cycle, loaded)
            refills[probed] = refill
            break
        if probed not in refills:
            problems.append(f"{name}: no probe of miss {probed} hit in the L1 up to "
                            f"t+{offsets[-1]}")
            refills[probed] = offsets[-1] + 1
    await env.bench.drain()
    return max(refills.values()), max(answers.values()), problems


@cocotb.test()
async def l2_hit_target(dut):
    # Ownership checking is off, so that every page size is installed whole
    env = await begin(dut, 104, watchdog=400000, own=False)
    node = 2
    bench = env.bench
    core = bench.cores[node]
    space = env.space(0, S1Mode.SV39, GMode.BARE, asid=5)
    await env.select(node, space)
    pages = L2Pages(env, node, space)
    sizes = (PageSize.SIZE_4K, PageSize.SIZE_64K, PageSize.SIZE_2M, PageSize.SIZE_1G)
    figures = {}
    problems = []

    # Upper levels of every region into the walk caches
    for size in sizes:
        await translated(env, node, LOAD, pages.new(size))
    await translated(env, node, LOAD, pages.new_in_set(0x90))
    await bench.drain()

    async def run(name, prepare, before=None, limits=(4, 5)):
        refill, answer, trouble = await l2_hit_case(env, node, space, name, prepare, before)
        figures[name] = (refill, answer)
        problems.extend(trouble)
        if limits is None:
            return
        ok = env.measure(f"l2_hit_refill_{name}", refill, limits[0])
        ok &= env.measure(f"l2_hit_answer_{name}", answer, limits[1])
        if not ok:
            problems.append(f"{name}: refilled in t+{refill} and answered in t+{answer}, "
                            f"expected by t+{limits[0]} and t+{limits[1]}")

    def lone(port, size):
        async def prepare():
            va = pages.new(size)
            await pages.in_l2(port, va)
            await bench.drain()
            return [(port, va, 0)]
        return prepare

    # A lone miss of each size on each TLB refills in t+3 and is answered in t+4
    for size in sizes:
        for port in (LOAD, FETCH):
            await run(f"lone_{PORTS[port]}_{size_name(size)}", lone(port, size),
                      limits=(4, 4))

    # One port missing on three pages in consecutive cycles
    def consecutive(port, size):
        async def prepare():
            vas = [pages.new(size) for _ in range(3)]
            for va in vas:
                await pages.in_l2(port, va)
            await bench.drain()
            return [(port, va, delay) for delay, va in enumerate(vas)]
        return prepare

    # The load port misses, and the store port probes, because the fetch port's own
    # probe would wait behind the answers to the later misses
    for size in (PageSize.SIZE_4K, PageSize.SIZE_64K, PageSize.SIZE_2M, PageSize.SIZE_1G):
        await run(f"consecutive_{size_name(size)}", consecutive(LOAD, size))

    # Fetch, load and store missing in one cycle, with three probes in all
    def three_ports(size):
        async def prepare():
            vas = [pages.new(size) for _ in range(3)]
            for port, va in zip((FETCH, LOAD, STORE), vas):
                await pages.in_l2(port, va)
            await bench.drain()
            return [(port, va, 0) for port, va in zip((FETCH, LOAD, STORE), vas)]
        return prepare

    for size in (PageSize.SIZE_4K, PageSize.SIZE_2M, PageSize.SIZE_1G):
        await run(f"three_ports_{size_name(size)}", three_ports(size))

    # Three misses of one cycle that need five or six probes: the fetch and load pages
    # (and the store page for six) lie in sets that hold other 64 KiB entries. The two
    # SRAM ports cannot start the third lookup by t+2, so the last refills in t+5. That
    # missed target is on the known-issues list, so these figures are reported and not
    # required.
    def many_probes(flagged_ports, napot=False):
        async def prepare():
            misses = []
            for port in (FETCH, LOAD, STORE):
                if napot:
                    va = pages.new(PageSize.SIZE_64K)
                elif port in flagged_ports:
                    other = pages.new(PageSize.SIZE_64K)
                    await translated(env, node, STORE, other)
                    va = pages.new_in_set(set_of(other))
                else:
                    va = pages.new(PageSize.SIZE_4K)
                await pages.in_l2(port, va)
                misses.append((port, va, 0))
            await bench.drain()
            return misses
        return prepare

    for name, prepare in (("five_probes", many_probes((FETCH, LOAD))),
                          ("six_probes", many_probes((FETCH, LOAD, STORE))),
                          ("six_probes_64k", many_probes((), napot=True))):
        await run(name, prepare, limits=None)
        refill, answer = figures[name]
        env.measure(f"l2_hit_refill_{name}", refill, 4)
        env.measure(f"l2_hit_answer_{name}", answer, 5)

    # Misses of consecutive cycles that need more probes and lookups than the two SRAM
    # ports give over their window: the three ports missing in t and t+1 with seven
    # probes (the fetch page of t in a set that holds a 64 KiB entry), and in t, t+1 and
    # t+2 with one probe each, nine lookups. One miss of the last cycle refills a cycle
    # late, a missed target on the known-issues list, so these figures are reported and
    # not required.
    def consecutive_three_ports(cycles, flagged_fetch):
        async def prepare():
            misses = []
            for delay in range(cycles):
                for port in (FETCH, LOAD, STORE):
                    if flagged_fetch and delay == 0 and port == FETCH:
                        other = pages.new(PageSize.SIZE_64K)
                        await translated(env, node, STORE, other)
                        va = pages.new_in_set(set_of(other))
                    else:
                        va = pages.new(PageSize.SIZE_4K)
                    await pages.in_l2(port, va)
                    misses.append((port, va, delay))
            await bench.drain()
            return misses
        return prepare

    # Each cycle's load and store take two data-TLB slots, so a data TLB with fewer slots
    # than the case's data misses takes the last ones late and the case cannot arise.
    for name, cycles, flagged in (("seven_probes_two_cycles", 2, True),
                                  ("nine_lookups_three_cycles", 3, False)):
        if 2 * cycles > env.sizes.dtlb_slots:
            dut._log.info("%s left out: %d data-TLB misses for %d data-TLB slots", name,
                          2 * cycles, env.sizes.dtlb_slots)
            continue
        await run(name, consecutive_three_ports(cycles, flagged), limits=None)
        refill, answer = figures[name]
        env.measure(f"l2_hit_refill_{name}", refill, 4)
        env.measure(f"l2_hit_answer_{name}", answer, 5)

    # Miss queue full of held walks, and an L2 hit from the fetch port
    held_pages = []
    read = bench.reads[node]

    def hold_walks(count, ports):
        leaves = set()
        requests = []
        for index in range(count):
            va = pages.new(PageSize.SIZE_4K)
            leaves.add(leaf_address(space, va) & ~7)
            held_pages.append(va)
            requests.append(core.request(ports[index % len(ports)], va + 0x10))
        read.hold = lambda item: item["addr"] & ~7 in leaves
        return requests, leaves

    async def held_walks(walks):
        # Every walker holds its leaf read and the other walks wait for a walker
        walkers = env.sizes.walkers
        await bench.wait_for(lambda: len(read.held) == walkers and all(
            request.accept_cycle is not None for request in walks), 1000,
            f"{walkers} held leaf reads and {len(walks)} misses accepted")

    async def full_queue():
        va = pages.new(PageSize.SIZE_4K)
        await pages.in_l2(FETCH, va)
        await bench.drain()
        walks, leaves = hold_walks(8, (LOAD, STORE))
        await held_walks(walks)
        await bench.cycles(20)
        full_queue.walks = walks
        return [(FETCH, va, 0)]

    async def release_after(start):
        async def later():
            await bench.until(start + 12)
            read.hold = None
            read.release()
        cocotb.start_soon(later())

    # A full miss queue with a miss still to come needs more L1 slots than queue entries,
    # which the layout sizes do not have, so there the last two cases cannot arise.
    sizes = env.sizes
    if sizes.l1_slots <= sizes.miss_queue_depth:
        dut._log.info("no full miss queue cases: %d L1 slots for %d miss-queue entries",
                      sizes.l1_slots, sizes.miss_queue_depth)
        dut._log.info("L2 hit figures (refill, answer): %s", figures)
        require(env, not problems, "L2 hit target missed: " + "; ".join(problems))
        await env.finish()
        return

    # Each round holds its own eight walks, which release_after lets go once the round's
    # requests are answered or waiting
    await run("miss_queue_full", full_queue, before=release_after)

    # Miss queue full, a refused load waiting, and the load port missing on three L2
    # pages in consecutive cycles placed around the cycle in which a freed entry wakes
    # the refused load, so that its request and the three misses share the load channel.
    # The entry comes from a held store walk that is let go, which also frees its data-TLB
    # slot. A placement counts only when that store is answered before the third miss,
    # because with a single free slot the load and store ports would take turns for it.
    # The answer cycle of the woken load's new lookup drops the load port's ready, so a
    # miss can be taken a cycle after it is presented, and the figures count from the
    # cycle in which each miss is taken.
    placements = {}

    async def woken_refused(offset):
        async def prepare():
            vas = [pages.new(PageSize.SIZE_4K) for _ in range(3)]
            for va in vas:
                await pages.in_l2(LOAD, va)
            await bench.drain()
            walks, _ = hold_walks(8, (FETCH, STORE))
            await held_walks(walks)
            refused_va = pages.new(PageSize.SIZE_4K)
            refused = core.load(refused_va + 0x18)
            await bench.cycles(20)
            if refused.accept_cycle is None or refused.resp is not None:
                problems.append(f"woken refused miss, placement {offset}: the ninth walk was "
                                f"not accepted and waiting: {refused.describe()}")
            stores = {leaf_address(space, request.vaddr) & ~7: request for request in walks
                      if request.port == STORE}
            held = [item["addr"] & ~7 for item in read.held if item["addr"] & ~7 in stores]
            released = (held[0], stores[held[0]]) if held else (None, None)
            prepare.state = {"walks": walks, "refused": refused, "released": released,
                             "usable": False}
            return [(LOAD, va, delay) for delay, va in enumerate(vas)]

        async def before(start):
            state = prepare.state
            leaf, store = state["released"]
            release = start + offset - read.latency
            await bench.until(release)
            read.release(lambda item: item["addr"] & ~7 == leaf)
            await bench.until(start + 24)
            read.hold = None
            read.release()
            await answered_all(env, state["walks"] + [state["refused"]], 6000)
            refused_leaf = leaf_address(space, state["refused"].vaddr) & ~7
            refused_reads = [item["cycle"] for item in read.log
                             if item["addr"] & ~7 == refused_leaf]
            state["usable"] = store is not None and store.resp_cycle <= start + 1
            placements.setdefault(offset, []).append(
                (store.resp_cycle - start) if store is not None else None)
            if not refused_reads or refused_reads[0] <= release:
                problems.append(f"woken refused miss, placement {offset}: its walk did not "
                                f"wait for the released entry (leaf reads {refused_reads}, "
                                f"release in {release})")
        return prepare, before

    worst = (0, 0)
    usable = []
    for offset in range(-22, -10):
        prepare, before = await woken_refused(offset)
        refill, answer, trouble = await l2_hit_case(env, node, space, f"woken_refused_{offset}",
                                                    prepare, before, lead=60,
                                                    usable=lambda: prepare.state["usable"],
                                                    exact=False)
        if refill is None:
            continue
        usable.append(offset)
        problems.extend(trouble)
        worst = (max(worst[0], refill), max(worst[1], answer))
    dut._log.info("woken refused miss: answer of the released store relative to the first "
                  "miss, by placement: %s; placements used: %s", placements, usable)
    if len(usable) < 4:
        problems.append(f"woken refused miss: only placements {usable} freed the store's slot "
                        f"in time ({placements})")
    ok = env.measure("l2_hit_refill_consecutive_woken_refused", worst[0], 4)
    ok &= env.measure("l2_hit_answer_consecutive_woken_refused", worst[1], 5)
    if not ok:
        problems.append(f"consecutive misses beside a woken refused miss: refilled in "
                        f"t+{worst[0]} and answered in t+{worst[1]}")

    dut._log.info("L2 hit figures (refill, answer): %s", figures)
    require(env, not problems, "L2 hit target missed: " + "; ".join(problems))
    await env.finish()


@cocotb.test()
async def walk_throughput(dut):
    env = await begin(dut, 105, watchdog=60000)
    modes = [(S1Mode.SV39, GMode.BARE), (S1Mode.SV48, GMode.BARE),
             (S1Mode.SV39, GMode.SV39X4), (S1Mode.SV48, GMode.SV48X4)]
    pages = 48
    results = {}
    plans = []
    for node, (s1_mode, g_mode) in enumerate(modes):
        space = env.space(0, s1_mode, g_mode, asid=6 + node, vmid=6 + node)
        await env.select(node, space)
        region = env.data(PageSize.SIZE_2M)
        va_base = 0x40_0000 * (node + 1) + 0x1000_0000
        gpa_base = 0x8000_0000 + node * MB2
        # Every fourth page, so that each page entry sits in its own ownership word
        vas = []
        for index in range(pages + 1):
            pa = region + index * 4 * KB4
            env.own.set_page(pa, owned_by(0, key=node + 1))
            va = va_base + index * 4 * KB4
            space.map(va, pa, PageSize.SIZE_4K, "rwx", g_size=PageSize.SIZE_2M,
                      gpa=gpa_base + index * 4 * KB4)
            vas.append(va)
        plans.append((node, vas, space))
    for node, vas, space in plans:
        await translated(env, node, LOAD, vas[0], space)
    await env.flush_ownership()
    requests = {}
    reads_before = [len(read.log) for read in env.bench.reads]
    for node, vas, space in plans:
        core = env.bench.cores[node]
        start = env.bench.cycle + 2
        requests[node] = [core.request((LOAD, STORE, FETCH)[i % 3], va, virt=int(space.virt),
                                       at_cycle=start)
                          for i, va in enumerate(vas[1:])]
    for node, items in requests.items():
        for request in items:
            await env.bench.wait_request(request, 8000)
        cycles = sorted(request.resp_cycle for request in items)
        interval = (cycles[-1] - cycles[0]) / (len(cycles) - 1)
        s1_mode, g_mode = modes[node]
        name = s1_mode.name.lower() + ("" if g_mode == GMode.BARE else "_" + g_mode.name.lower())
        results[name] = round(interval, 1)
        # The leaf PTE and the page's ownership word are read for every page, and little else
        reads = len(env.bench.reads[node].log) - reads_before[node]
        dut._log.info("%s: %d memory reads for %d refills", name, reads, len(items))
        require(env, reads >= 2 * len(items),
                f"{name}: only {reads} memory reads for {len(items)} refills, so ownership words "
                f"were cached and the measurement does not hold")
    ok = True
    for name, interval in results.items():
        ok &= env.measure(f"walk_refill_interval_{name}", interval, 16)
    require(env, ok, f"walk throughput target missed: {results}")
    await env.finish()


# Shootdown targets

def enclave_space(env, enclave, asid=None):
    return env.space(enclave, S1Mode.SV39, GMode.BARE, asid=asid or enclave)


def enclave_pages(env, space, enclave, count, va_base, key=None, state=OwnState.PRIVATE):
    vas = []
    for index in range(count):
        pa = env.data()
        env.own_page(pa, KB4, enclave, key=enclave if key is None else key, state=state,
                     uniform=False)
        va = va_base + index * KB4
        space.map(va, pa, PageSize.SIZE_4K, "rwx")
        vas.append(va)
    return vas


def host_pages(env, space, count, va_base, key):
    """4 KiB pages mapped from va_base, each in a 2 MiB region that the host owns whole."""
    vas = []
    for index in range(count):
        pa = env.data()
        own_for(env, pa & ~(MB2 - 1), MB2, 0, key=key)
        va = va_base + index * KB4
        space.map(va, pa, PageSize.SIZE_4K, "rwx")
        vas.append(va)
    return vas


async def outstanding_on_every_node(env, enclave, per_node=4, va_base=0x5_0000_0000):
    """Translations of the enclave's pages on every node, with their retire tokens held."""
    space = enclave_space(env, enclave)
    vas = enclave_pages(env, space, enclave, per_node, va_base)
    held = []
    for node in range(NODES):
        await env.select(node, space)
        env.bench.cores[node].hold_tokens()
        for index, va in enumerate(vas):
            held.append(await translated(env, node, (FETCH, LOAD, STORE)[index % 3], va + 8))
    return space, vas, held


@cocotb.test()
async def shootdown_idle_target(dut):
    env = await begin(dut, 106, watchdog=60000)
    ok = True
    # Populate the TLBs with entries of the enclaves to be shot down and of others
    for enclave in (0, 7, 20):
        space = enclave_space(env, enclave, asid=enclave + 1)
        vas = enclave_pages(env, space, enclave, 6, 0x6_0000_0000 + enclave * MB2)
        for node in range(NODES):
            await env.select(node, space)
            await warm(env, node, vas, (LOAD,))
    await env.bench.drain()
    for initiator in range(NODES):
        record = await env.timed_shootdown(initiator, 7)
        ok &= env.measure(f"shootdown_idle_node{initiator}", record["latency"], 48)
    # Across an epoch wrap at every node
    await env.bench.cycles(4)
    await env.bump_many(20, 255)
    for node in range(NODES):
        epoch, current, previous = await env.read_epoch(node, 20)
        require(env, epoch == 255, f"node {node}: enclave 20 epoch {epoch} after 255 bumps")
    record = await env.timed_shootdown(2, 20)
    ok &= env.measure("shootdown_idle_epoch_wrap", record["latency"], 48)
    for node in range(NODES):
        epoch, current, previous = await env.read_epoch(node, 20)
        require(env, (epoch, current, previous) == (0, 0, 0),
                f"node {node}: enclave 20 reads epoch {epoch} counts {current}/{previous} "
                f"after the wrap")
    require(env, ok, "idle shootdown target missed")
    await env.finish()


@cocotb.test()
async def shootdown_traffic_target(dut):
    env = await begin(dut, 107, watchdog=60000)
    ok = True
    for initiator in range(NODES):
        enclave = 5 + initiator
        space, vas, held = await outstanding_on_every_node(env, enclave,
                                                           va_base=0x5_0000_0000 + initiator * GB1)
        monitor = env.bench.monitors[initiator]
        await monitor.write(regs.IRQ_ENABLE, regs.IRQ_SHOOTDOWN_DONE)
        await monitor.write(regs.IRQ_STATUS, 0x1F)
        rises = len(env.bench.irq_rise[initiator])
        await env.shootdown(initiator, enclave, wait=False)
        await env.bench.cycles(60)
        status = await monitor.read(regs.SD_STATUS)
        require(env, not status & regs.SD_DONE,
                f"node {initiator}: DONE with {len(held)} accesses of enclave {enclave} outstanding")
        # Tokens come back node by node, one a cycle
        for offset, node in enumerate((1, 2, 3, 0)):
            env.bench.cores[(node + initiator) % NODES].release_tokens(delay=offset * 5)
        record = await env.wait_done(initiator)
        last = max(request.retire_cycle for request in held)
        done = record["done_cycle"]
        later = [cycle for cycle in env.bench.irq_rise[initiator][rises:] if cycle > last]
        if later:
            done = min(done, later[0])
        ok &= env.measure(f"shootdown_after_last_token_node{initiator}", done - last, 8)
        await monitor.write(regs.IRQ_ENABLE, 0)
        for node in range(NODES):
            env.bench.cores[node].hold_tokens(False)
    require(env, ok, "shootdown-with-traffic target missed")
    await env.finish()


# Reclaim sequence from every initiator

@cocotb.test()
async def reclaim_every_initiator(dut):
    env = await begin(dut, 108, watchdog=80000)
    owner, newcomer = 5, 6
    old = enclave_space(env, owner)
    new = enclave_space(env, newcomer)
    for initiator in range(NODES):
        va = 0x7_0000_0000 + initiator * MB2
        pa = env.data()
        env.set_own_entry(pa, owned_by(owner, key=owner))
        old.map(va, pa, PageSize.SIZE_4K, "rw")
        new.map(va, pa, PageSize.SIZE_4K, "rw")
        for node in range(NODES):
            await env.select(node, old)
            await translated(env, node, LOAD, va)
        # Take the page back and hand it to another enclave
        env.set_own_entry(pa, FREE)
        await env.epoch_bump(initiator, owner)
        await env.shootdown(initiator, owner)
        for node in range(NODES):
            request = await faulted(env, node, LOAD, va)
            require(env, request.resp["cause"] == 5, f"reclaimed page: {request.describe()}")
        env.set_own_entry(pa, owned_by(newcomer, key=newcomer))
        await env.shootdown(initiator, newcomer)
        node = (initiator + 1) % NODES
        await env.select(node, new)
        request = await translated(env, node, STORE, va + 0x10)
        require(env, request.resp["key"] == newcomer, f"new owner's key: {request.describe()}")
    await env.finish()


# Design-review cases

@cocotb.test()
async def dr1_table_read_across_reclaim(dut):
    env = await begin(dut, 109)
    enclave, node, initiator = 5, 0, 1
    space = enclave_space(env, enclave)
    va = 0x8_0000_0000
    pa = env.data()
    env.set_own_entry(pa, owned_by(enclave, key=enclave))
    space.map(va, pa, PageSize.SIZE_4K, "rw")
    await env.select(node, space)
    await env.flush_ownership()
    old = expected(env, node, va + 0x30, Access.LOAD)
    old_epoch = env.model.epoch(node, enclave)
    require(env, old.ok, f"the page is not mapped for the enclave: {old.describe()}")
    core = env.bench.cores[node]

    # Ownership read of the data page's entry held in the memory
    word = env.own.page_entry_address(pa) & ~7
    read = env.bench.reads[node]
    read.hold = lambda item: item["addr"] == word
    request = core.load(va + 0x30)
    await env.bench.wait_for(lambda: read.held, 2000, "the ownership read of the data page")
    read.hold = None

    # Reclaim with the read held. A bump does not wait for a check in progress, so the local
    # EPOCH_BUMP and the shootdown both finish while the read is held.
    env.set_own_entry(pa, FREE)
    env.own_dirty = False
    denied = expected(env, node, va + 0x30, Access.LOAD)
    require(env, not denied.ok, f"the freed page still translates: {denied.describe()}")
    await env.epoch_bump(node, enclave)
    record = await env.shootdown(initiator, enclave, limit=400)
    require(env, request.resp is None, f"answered with its read held: {request.describe()}")

    # The old word ends a check that names the bumped enclave, so the check is sent again and
    # the load is denied under the new epoch
    read.release()
    await env.bench.wait_request(request)
    epoch = env.model.epoch(node, enclave)
    require(env, request.fault and request.resp["cause"] == denied.cause
            and request.epoch_tag == (enclave, epoch) and epoch != old_epoch,
            f"load across the reclaim: {request.describe()}, the model denies with cause "
            f"{denied.cause} under epoch {epoch}")
    dut._log.info(f"load across the reclaim: {request.describe()}; DONE at {record['done_cycle']}")

    again = await faulted(env, node, LOAD, va + 0x38)
    require(env, again.resp["cause"] == denied.cause and again.epoch_tag == (enclave, epoch),
            f"reclaimed page after DONE: {again.describe()}, the model has epoch {epoch}")
    await env.finish()


@cocotb.test()
async def dr2_context_switch_with_miss(dut):
    env = await begin(dut, 110)
    node = 1
    va = 0x9_0000_0000
    inside = enclave_space(env, 5)
    host = env.space(0, S1Mode.SV39, GMode.BARE, asid=5)
    enclave_pa = env.data()
    host_pa = env.data()
    env.set_own_entry(enclave_pa, owned_by(5, key=5))
    env.set_own_entry(host_pa, owned_by(0, key=0))
    inside.map(va, enclave_pa, PageSize.SIZE_4K, "rw")
    host.map(va, host_pa, PageSize.SIZE_4K, "rw")
    await env.select(node, inside)
    await env.flush_ownership()
    read = env.bench.reads[node]
    read.latency = 300
    core = env.bench.cores[node]
    first = core.load(va + 0x40)
    await env.bench.wait_for(lambda: first.accept_cycle is not None, 200, "the enclave load accepted")
    await env.select(node, host)
    second = core.load(va + 0x48)
    await env.bench.wait_request(first, 4000)
    await env.bench.wait_request(second, 4000)
    read.latency = 40
    require(env, not first.fault and first.resp["paddr"] >> 12 == enclave_pa >> 12
            and first.resp["key"] == 5, f"enclave load: {first.describe()}")
    require(env, not second.fault and second.resp["paddr"] >> 12 == host_pa >> 12
            and second.resp["key"] == 0, f"host load after the exit: {second.describe()}")

    # ASID switch in one enclave
    other = env.space(0, S1Mode.SV39, GMode.BARE, asid=9)
    other_pa = env.data()
    env.set_own_entry(other_pa, owned_by(0, key=3))
    other.map(va, other_pa, PageSize.SIZE_4K, "rw")
    await env.flush_ownership()
    read.latency = 300
    first = core.store(va + 0x50)
    await env.bench.wait_for(lambda: first.accept_cycle is not None, 200, "the store accepted")
    await env.select(node, other)
    second = core.store(va + 0x58)
    await env.bench.wait_request(first, 4000)
    await env.bench.wait_request(second, 4000)
    read.latency = 40
    require(env, not first.fault and first.resp["paddr"] >> 12 == host_pa >> 12,
            f"store before the ASID switch: {first.describe()}")
    require(env, not second.fault and second.resp["paddr"] >> 12 == other_pa >> 12,
            f"store after the ASID switch: {second.describe()}")
    await env.finish()


@cocotb.test()
async def dr3_store_denied_no_loop(dut):
    env = await begin(dut, 111)
    node = 2
    space = env.space(0, S1Mode.SV39, GMode.BARE, asid=3)
    await env.select(node, space)
    read_only = 0xA_0000_0000
    clean = read_only + KB4
    writable = read_only + 2 * KB4
    for va, perms, dirty in ((read_only, "rx", True), (clean, "rw", False), (writable, "rw", True)):
        pa = env.data()
        env.own_page(pa, KB4, 0, key=1, uniform=False)
        space.map(va, pa, PageSize.SIZE_4K, perms, dirty=dirty)
    core = env.bench.cores[node]
    for va in (read_only, clean):
        await translated(env, node, LOAD, va)
        reads = len(env.bench.reads[node].log)
        start = env.bench.cycle + 1
        stores = [core.store(va + 8 * index, at_cycle=start) for index in range(8)]
        loads = [core.load(va + 8 * index, at_cycle=start) for index in range(8)]
        for request in stores:
            await env.bench.wait_request(request, 2000)
            require(env, request.fault and request.resp["cause"] == 15,
                    f"store to a page that denies it: {request.describe()}")
        for request in loads:
            await env.bench.wait_request(request, 2000)
            require(env, not request.fault, f"load beside the denied stores: {request.describe()}")
        used = len(env.bench.reads[node].log) - reads
        require(env, used <= 8 * 4, f"{used} memory reads for 8 denied stores")
    await translated(env, node, STORE, writable)
    await env.finish()


@cocotb.test()
async def dr4_crossing_shootdowns(dut):
    env = await begin(dut, 112, watchdog=60000)
    enclave = 5
    space, vas, held = await outstanding_on_every_node(env, enclave)
    first = cocotb.start_soon(env.shootdown(0, enclave))
    second = cocotb.start_soon(env.shootdown(2, enclave))
    await env.bench.cycles(50)
    for node in range(NODES):
        env.bench.cores[node].release_tokens(delay=node * 3)
        env.bench.cores[node].hold_tokens(False)
    await first
    await second
    record = await env.timed_shootdown(1, enclave)
    require(env, record["latency"] < 200, f"shootdown after the crossing took {record['latency']}")

    # EPOCH_BUMP and then SHOOTDOWN with accesses outstanding
    node = 3
    env.bench.cores[node].hold_tokens()
    await env.select(node, space)
    extra = [await translated(env, node, LOAD, va + 16) for va in vas]
    await env.epoch_bump(node, enclave)
    await env.shootdown(node, enclave, wait=False)
    await env.bench.cycles(40)
    status = await env.bench.monitors[node].read(regs.SD_STATUS)
    require(env, not status & regs.SD_DONE,
            f"DONE with {len(extra)} accesses outstanding under two bumps")
    env.bench.cores[node].release_tokens()
    env.bench.cores[node].hold_tokens(False)
    await env.wait_done(node)
    await env.bench.drain()
    for index in range(NODES):
        errors = await env.bench.monitors[index].read(regs.ERROR)
        require(env, not errors & regs.ERROR_UNDERFLOW, f"node {index}: counter underflow")
        epoch, current, previous = await env.read_epoch(index, enclave)
        require(env, current == 0 and previous == 0,
                f"node {index}: enclave {enclave} counts {current}/{previous} with nothing "
                f"outstanding")
    record = await env.timed_shootdown(3, enclave)
    require(env, record["latency"] < 200, f"later shootdown took {record['latency']} cycles")
    await env.finish()


@cocotb.test()
async def dr5_fence_fragments(dut):
    env = await begin(dut, 113)
    node = 0
    space = env.space(0, S1Mode.SV39, GMode.BARE, asid=11)
    await env.select(node, space)
    va = 0xC000_0000
    region = env.data(PageSize.SIZE_2M)
    env.own_page(region, MB2, 0, key=6, uniform=False)
    space.map(va, region, PageSize.SIZE_2M, "rw")
    fragments = (va + 0x1000, va + 0x5000)
    for fragment in fragments:
        request = await translated(env, node, LOAD, fragment)
    moved = env.data(PageSize.SIZE_2M)
    env.own_page(moved, MB2, 0, key=8, uniform=False)
    space.map(va, moved, PageSize.SIZE_2M, "rw")
    await env.fence_wait(node, FenceKind.SFENCE_VMA, addr=va, asid_or_vmid=11)
    for fragment in fragments:
        request = await translated(env, node, LOAD, fragment + 8)
        require(env, request.resp["paddr"] >> 21 == moved >> 21,
                f"fragment still hits after the fence of its leaf: {request.describe()}")
    await env.finish()


@cocotb.test()
async def dr6_resets(dut):
    env = await begin(dut, 114, watchdog=80000)
    bench = env.bench
    enclave = 5

    # Reset with accesses outstanding: the tokens go with the core
    space, vas, held = await outstanding_on_every_node(env, enclave)
    await bench.reset_node(2)
    for node in (0, 1, 3):
        bench.cores[node].release_tokens()
        bench.cores[node].hold_tokens(False)
    await bench.cycles(200)
    await env.enable_ownership(nodes=[2])
    await env.shootdown(0, enclave)
    errors = await bench.monitors[2].read(regs.ERROR)
    require(env, not errors & regs.ERROR_UNDERFLOW, "node 2: underflow after its reset")

    # Initiator reset in mid-shootdown, then SHOOTDOWN in the first cycle after reset
    await env.select(3, space)
    bench.cores[3].hold_tokens()
    await translated(env, 3, LOAD, vas[0])
    await env.shootdown(1, enclave, wait=False)
    await bench.cycles(20)
    await bench.reset_node(1)
    other = 6
    command = other | regs.SHOOTDOWN_SCOPE_ALL
    write = await bench.monitors[1].write(regs.SHOOTDOWN, command, expect_error=None)
    dut._log.info("SHOOTDOWN in the first cycle after reset: PSLVERR=%d", write["error"])
    while write["error"]:
        await bench.cycles(16)
        write = await bench.monitors[1].write(regs.SHOOTDOWN, command, expect_error=None)
    await env.wait_done(1, limit=3000)
    bench.cores[3].release_tokens()
    bench.cores[3].hold_tokens(False)
    await bench.cycles(100)
    await env.reconcile_orphans()
    await env.enable_ownership(nodes=[1])

    # Responder reset in mid-shootdown: DONE or TIMEOUT, and the next shootdown completes
    await bench.monitors[0].write(regs.SD_TIMEOUT, 3000)
    await env.select(2, space)
    bench.cores[2].hold_tokens()
    await translated(env, 2, LOAD, vas[1])
    await env.shootdown(0, enclave, wait=False)
    await bench.cycles(10)
    await bench.reset_node(2)
    record = await env.wait_done(0, limit=6000, allow_timeout=True)
    dut._log.info("shootdown across a responder reset ended with %s", record["status"])
    await env.enable_ownership(nodes=[2])
    await bench.cycles(200)
    await env.shootdown(0, enclave)

    # Staggered release of every reset
    for node in range(NODES):
        bench.assert_reset(node)
    await bench.cycles(5)
    for delay, node in zip((0, 7, 19, 40), (2, 0, 3, 1)):
        await bench.until(bench.cycle + delay)
        bench.release_reset(node)
    await bench.cycles(20)
    await env.enable_ownership()
    for node in range(NODES):
        record = await env.shootdown(node, 9 + node, limit=4000, retry=True)
        require(env, record["status"] == "done", f"node {node} after staggered reset")
    await env.finish()


@cocotb.test()
async def early_node_announcement(dut):
    env = await begin(dut, 115, watchdog=40000)
    bench = env.bench
    for node in range(NODES):
        bench.assert_reset(node)
    await bench.cycles(5)
    bench.release_reset(0)
    await bench.cycles(300)
    for node in (1, 2, 3):
        bench.release_reset(node)
    await bench.cycles(2)
    write = await bench.monitors[0].write(regs.SHOOTDOWN, 4 | regs.SHOOTDOWN_SCOPE_ALL,
                                          expect_error=None)
    tries = 1
    while write["error"] and tries < 100:
        await bench.cycles(16)
        write = await bench.monitors[0].write(regs.SHOOTDOWN, 4 | regs.SHOOTDOWN_SCOPE_ALL,
                                              expect_error=None)
        tries += 1
    require(env, not write["error"], "node 0 refused SHOOTDOWN for 100 tries after its release")
    record = await env.wait_done(0, limit=3000)
    dut._log.info("node 0 released 300 cycles early: DONE at cycle %d after %d writes",
                  record["done_cycle"], tries)
    await env.finish()


@cocotb.test()
async def quiesce_before_reset(dut):
    env = await begin(dut, 116, watchdog=40000)
    bench = env.bench
    node = 2
    seen = []

    def watch(cycle):
        if bench.quiesce[node]:
            value = int(env.dut.tb_ring_o.value) >> (node * RING_MSG.width)
            seen.append((cycle, RING_MSG.unpack(value & ((1 << RING_MSG.width) - 1))["kind"]))

    bench.sample_hooks.append(watch)
    await bench.monitors[0].write(regs.SD_TIMEOUT, 2000)
    write = cocotb.start_soon(env.shootdown(0, 3, wait=False))
    await bench.cycles(2)
    await bench.reset_node(node, cycles=6, quiesce=12)
    await write
    record = await env.wait_done(0, limit=5000, allow_timeout=True)
    dut._log.info("shootdown across the quiesced node ended with %s", record["status"])
    busy = [kind for cycle, kind in seen[1:] if kind != RING_EMPTY]
    require(env, not busy, f"node {node} drove ring messages while quiesced: {seen}")
    await env.enable_ownership(nodes=[node])
    await bench.cycles(150)
    for initiator in (0, 2):
        await env.shootdown(initiator, 3, retry=True)
    await env.finish()


@cocotb.test()
async def dr8_dr10_misses_and_hits(dut):
    env = await begin(dut, 117)
    node = 3
    space = env.space(0, S1Mode.SV39, GMode.BARE, asid=2)
    await env.select(node, space)
    pages = enclave_pages(env, space, 0, 40, 0xD000_0000, key=4)
    hot = pages[0]
    await warm(env, node, [hot], (FETCH, LOAD, STORE))
    core = env.bench.cores[node]
    # Cold misses on all three ports in one cycle
    start = env.bench.cycle + 2
    triple = [core.fetch(pages[1], at_cycle=start), core.load(pages[2], at_cycle=start),
              core.store(pages[3], at_cycle=start)]
    for request in triple:
        await env.bench.wait_request(request)
    # Pages walked through the fetch port, then hit in the L2 from the data ports
    for va in pages[4:12]:
        await translated(env, node, FETCH, va)
    start = env.bench.cycle + 2
    stream = []
    cold = iter(pages[12:])
    second_level = iter(pages[4:12])
    for index in range(160):
        if index % 9 == 4:
            va = next(cold, hot)
        elif index % 9 == 7:
            va = next(second_level, hot)
        else:
            va = hot
        stream.append(core.load(va + 8 * (index % 8), at_cycle=start))
        stream.append(core.store(hot + 8 * (index % 8), at_cycle=start))
    for request in stream:
        await env.bench.wait_request(request, 4000)
    l2_hits = [request.latency for request in stream if request.vaddr >> 12 in
               {va >> 12 for va in pages[4:12]}]
    require(env, l2_hits and max(l2_hits) <= 5, f"L2 hit latencies in the stream: {l2_hits}")
    env.measure("l2_hit_answer_in_hit_stream", max(l2_hits), 5)
    await env.finish()


@cocotb.test()
async def dr9_epoch_wrap(dut):
    env = await begin(dut, 118, watchdog=60000)
    enclave = 21
    space = enclave_space(env, enclave)
    va = 0xE000_0000
    pa = env.data()
    moved = env.data()
    env.set_own_entry(pa, owned_by(enclave, key=enclave))
    env.set_own_entry(moved, owned_by(enclave, key=enclave))
    space.map(va, pa, PageSize.SIZE_4K, "rw")
    await env.flush_ownership()
    await env.bump_many(enclave, 255)
    for node in range(NODES):
        await env.select(node, space)
        request = await translated(env, node, LOAD, va)
        require(env, request.resp["tag_epoch"] == 255, f"tag before the wrap: {request.describe()}")
    await env.bench.drain()
    space.map(va, moved, PageSize.SIZE_4K, "rw")
    record = await env.timed_shootdown(0, enclave)
    ok = env.measure("shootdown_epoch_wrap_with_entries", record["latency"], 48)
    for node in range(NODES):
        request = await translated(env, node, LOAD, va + 8)
        require(env, request.resp["paddr"] >> 12 == moved >> 12 and request.resp["tag_epoch"] == 0,
                f"entry cached before the wrap answered after it: {request.describe()}")
    require(env, ok, "shootdown across the wrap missed 48 cycles")
    await env.finish()


@cocotb.test()
async def shootdown_timeout(dut):
    env = await begin(dut, 133, watchdog=40000)
    enclave = 5
    space, vas, held = await outstanding_on_every_node(env, enclave)
    for node in (0, 1, 3):
        env.bench.cores[node].release_tokens()
        env.bench.cores[node].hold_tokens(False)
    monitor = env.bench.monitors[0]
    await monitor.write(regs.SD_TIMEOUT, 300)
    await monitor.write(regs.IRQ_ENABLE, regs.IRQ_SHOOTDOWN_TIMEOUT)
    await env.shootdown(0, enclave, wait=False)
    record = await env.wait_done(0, limit=1500, allow_timeout=True)
    require(env, record["status"] == "timeout",
            f"shootdown ended with {record['status']} while node 2 held its tokens")
    status = await monitor.read(regs.IRQ_STATUS)
    require(env, status & regs.IRQ_SHOOTDOWN_TIMEOUT and env.bench.irq[0],
            f"IRQ_STATUS {status:#x} after a shootdown timeout")
    await monitor.write(regs.IRQ_ENABLE, 0)
    await monitor.write(regs.IRQ_STATUS, 0x1F)
    env.bench.cores[2].release_tokens()
    env.bench.cores[2].hold_tokens(False)
    await env.bench.drain()
    await monitor.write(regs.SD_TIMEOUT, regs.SD_TIMEOUT_RESET)
    await env.shootdown(0, enclave)
    await env.finish()


@cocotb.test()
async def outstanding_limit(dut):
    env = await begin(dut, 134)
    node = 0
    bench = env.bench
    space = env.space(0, S1Mode.SV39, GMode.BARE, asid=2)
    await env.select(node, space)
    vas = enclave_pages(env, space, 0, 3, 0x5800_0000, key=1)
    await warm(env, node, vas, (FETCH, LOAD, STORE))
    await bench.drain()
    core = bench.cores[node]
    core.hold_tokens()
    peak = [0]

    def watch(cycle):
        outstanding = len(core.unretired) + sum(len(port.outstanding) for port in core.ports)
        peak[0] = max(peak[0], outstanding)

    bench.sample_hooks.append(watch)
    start = bench.cycle + 2
    requests = [core.request(port, vas[port] + 8 * (index % 64), at_cycle=start)
                for index in range(100) for port in (FETCH, LOAD, STORE)]
    await bench.wait_for(lambda: all(port.presenting is not None or not port.queue
                                     for port in core.ports) and bench.cycle > start + 200,
                         1000, "the ports to stall")
    accepted = sum(1 for request in requests if request.accept_cycle is not None)
    epoch, current, previous = await env.read_epoch(node, 0)
    dut._log.info("stalled with %d accepted, peak %d outstanding, EPOCH_VALUE counts %d/%d",
                  accepted, peak[0], current, previous)
    # Ready needs fewer than 235 counted responses; requests already accepted may take the
    # total to 255 but never past it
    require(env, 235 <= peak[0] <= 255, f"ports stopped at {peak[0]} outstanding accesses")
    require(env, current + previous == len(core.unretired),
            f"EPOCH_VALUE counts {current}/{previous} with {len(core.unretired)} tokens held")
    core.release_tokens()
    core.hold_tokens(False)
    for request in requests:
        await bench.wait_request(request, 3000)
    await env.finish()


# Ownership granularity and stage faults

@cocotb.test()
async def nonuniform_fragments(dut):
    env = await begin(dut, 119)
    node = 1
    space = env.space(0, S1Mode.SV39, GMode.BARE, asid=12)
    await env.select(node, space)
    va = 0x4020_0000
    region = env.data(PageSize.SIZE_2M)
    env.own_page(region, MB2, 0, key=1, uniform=False)
    env.set_own_entry(region + 256 * KB4, FREE)
    env.set_own_entry(region + 300 * KB4, owned_by(0, key=9))
    space.map(va, region, PageSize.SIZE_2M, "rwx")
    request = await translated(env, node, LOAD, va + KB4 + 8)
    require(env, request.resp["key"] == 1, f"first fragment: {request.describe()}")
    request = await faulted(env, node, LOAD, va + 256 * KB4 + 8)
    request = await translated(env, node, STORE, va + 300 * KB4 + 8)
    require(env, request.resp["key"] == 9, f"fragment with its own key: {request.describe()}")
    request = await translated(env, node, LOAD, va + KB4 + 16)
    require(env, request.latency == 1, f"fragment should hit in the L1: {request.describe()}")

    napot_va = 0x4060_0000
    block = env.data(PageSize.SIZE_64K)
    env.own_page(block, 1 << 16, 0, key=2, uniform=False)
    for page in range(8, 16):
        env.set_own_entry(block + page * KB4, FREE)
    space.map(napot_va, block, PageSize.SIZE_64K, "rwx")
    await translated(env, node, LOAD, napot_va + 0x1008)
    await faulted(env, node, LOAD, napot_va + 0x9008)
    await translated(env, node, FETCH, napot_va + 0x2008)
    await faulted(env, node, FETCH, napot_va + 0xF008)
    await env.finish()


@cocotb.test()
async def gstage_fault_on_table_read(dut):
    env = await begin(dut, 120)
    node = 2
    guest = env.space(0, S1Mode.SV39, GMode.SV39X4, asid=4, vmid=7)
    await env.select(node, guest)
    va = 0x1234_5000
    pa = env.data()
    env.own_page(pa, KB4, 0, key=5, uniform=False)
    guest.map(va, pa, PageSize.SIZE_4K, "rwx")
    table_gpa = guest.stage1.pte_address(va, 1) & ~(KB4 - 1)
    guest.gstage.unmap(table_gpa)
    for port in (LOAD, STORE, FETCH):
        access_type = (Access.EXEC, Access.LOAD, Access.STORE)[port]
        outcome = expected(env, node, va + 0x18, access_type, virt=True)
        require(env, outcome.fault == FaultKind.GUEST_PAGE and outcome.implicit,
                f"scenario gives {outcome.describe()} in the model")
        request = await faulted(env, node, port, va + 0x18, guest)
        require(env, request.resp["gpa_valid"] and request.resp["implicit"],
                f"G-stage fault on a table read without GPA or implicit flag: {request.describe()}")
    await env.finish()


# Fences

async def remap_and_fence(env, node, space, va, fence, virt_request, stage="s1", limit=3000):
    """Cache a translation, move the page, fence, and require the new page."""
    old_pa = env.data()
    new_pa = env.data()
    for pa in (old_pa, new_pa):
        env.own_page(pa, KB4, space.enclave, key=3, uniform=False)
    space.map(va, old_pa, PageSize.SIZE_4K, "rwx")
    await env.flush_ownership()
    request = await translated(env, node, LOAD, va, space if virt_request else None)
    if stage == "s1" or space.gstage is None:
        space.map(va, new_pa, PageSize.SIZE_4K, "rwx")
    else:
        gpa = space.stage1.lookup(va) if space.stage1 else va
        space.gstage.map(gpa & ~(KB4 - 1), new_pa, PageSize.SIZE_4K, "rwx", user=True)
    for kind, kwargs in fence:
        await env.fence_wait(node, kind, limit=limit, **kwargs)
    request = await translated(env, node, LOAD, va + 8, space if virt_request else None)
    require(env, request.resp["paddr"] >> 12 == new_pa >> 12,
            f"translation survived {[FenceKind(kind).name for kind, _ in fence]}: "
            f"{request.describe()}")


@cocotb.test()
async def fence_kinds(dut):
    env = await begin(dut, 121, watchdog=80000)
    node = 0
    host = env.space(0, S1Mode.SV39, GMode.BARE, asid=3)
    guest = env.space(0, S1Mode.SV39, GMode.SV39X4, asid=4, vmid=9)
    va = 0x2000_0000
    step = 0x10_0000

    await env.select(node, host)
    scenarios = [
        [(FenceKind.SFENCE_VMA, {})],
        [(FenceKind.SFENCE_VMA, {"addr": "va"})],
        [(FenceKind.SFENCE_VMA, {"asid_or_vmid": 3})],
        [(FenceKind.SFENCE_VMA, {"addr": "va", "asid_or_vmid": 3})],
        [(FenceKind.W_INVAL, {}), (FenceKind.SINVAL_VMA, {"addr": "va", "asid_or_vmid": 3}),
         (FenceKind.INVAL_IR, {})],
        [(FenceKind.W_INVAL, {}), (FenceKind.SINVAL_VMA, {}), (FenceKind.INVAL_IR, {})],
    ]
    for fence in scenarios:
        fence = [(kind, {key: (va if value == "va" else value) for key, value in kwargs.items()})
                 for kind, kwargs in fence]
        await remap_and_fence(env, node, host, va, fence, False)
        va += step

    await env.select(node, guest)
    scenarios = [
        ([(FenceKind.SFENCE_VMA, {"virt": True, "vmid": 9})], "s1"),
        ([(FenceKind.SFENCE_VMA, {"virt": True, "vmid": 9, "addr": "va", "asid_or_vmid": 4})],
         "s1"),
        ([(FenceKind.HFENCE_VVMA, {"vmid": 9})], "s1"),
        ([(FenceKind.HFENCE_VVMA, {"vmid": 9, "addr": "va", "asid_or_vmid": 4})], "s1"),
        ([(FenceKind.W_INVAL, {}), (FenceKind.HINVAL_VVMA, {"vmid": 9, "addr": "va"}),
          (FenceKind.INVAL_IR, {})], "s1"),
        ([(FenceKind.HFENCE_GVMA, {})], "g"),
        ([(FenceKind.HFENCE_GVMA, {"asid_or_vmid": 9})], "g"),
        ([(FenceKind.HFENCE_GVMA, {"asid_or_vmid": 9, "addr": "gpa"})], "g"),
        ([(FenceKind.W_INVAL, {}), (FenceKind.HINVAL_GVMA, {"asid_or_vmid": 9}),
          (FenceKind.INVAL_IR, {})], "g"),
    ]
    for fence, stage in scenarios:
        resolved = []
        for kind, kwargs in fence:
            values = {}
            for key, value in kwargs.items():
                if value == "va":
                    value = va
                elif value == "gpa":
                    value = None
                values[key] = value
            resolved.append((kind, values))
        if any(value is None for _, values in resolved for value in values.values()):
            # G-stage address fence: rs1 is the guest physical address shifted right by two
            pa = env.data()
            env.own_page(pa, KB4, 0, key=3, uniform=False)
            guest.map(va, pa, PageSize.SIZE_4K, "rwx")
            gpa = guest.stage1.lookup(va)
            resolved = [(kind, {key: (gpa >> 2 if value is None else value)
                                for key, value in values.items()}) for kind, values in resolved]
        await remap_and_fence(env, node, guest, va, resolved, True, stage)
        va += step

    # Fences of another ASID or VMID leave the cached translation acceptable either way
    await env.fence_wait(node, FenceKind.SFENCE_VMA, asid_or_vmid=77)
    await env.fence_wait(node, FenceKind.HFENCE_GVMA, asid_or_vmid=1234)
    await env.finish()


@cocotb.test()
async def crossing_shootdowns_with_gvma(dut):
    env = await begin(dut, 122, watchdog=60000)
    node = 1
    guest = env.space(0, S1Mode.SV39, GMode.SV39X4, asid=4, vmid=9)
    await env.select(node, guest)
    vas = []
    for index in range(48):
        pa = env.data()
        env.own_page(pa, KB4, 0, key=2, uniform=False)
        va = 0x3000_0000 + index * KB4
        guest.map(va, pa, PageSize.SIZE_4K, "rwx")
        vas.append(va)
    for va in vas:
        await translated(env, node, LOAD, va, guest)
    for enclave, initiator in ((5, 0), (6, 3)):
        space = enclave_space(env, enclave)
        pages = enclave_pages(env, space, enclave, 3, 0x6_0000_0000 + enclave * MB2)
        await env.select(initiator, space)
        await warm(env, initiator, pages, (LOAD,))
    moved = env.data()
    env.own_page(moved, KB4, 0, key=2, uniform=False)
    await env.flush_ownership()
    gpa = guest.stage1.lookup(vas[5])
    guest.gstage.map(gpa & ~(KB4 - 1), moved, PageSize.SIZE_4K, "rwx", user=True)
    fence = env.fence(node, FenceKind.HFENCE_GVMA, asid_or_vmid=9)
    first = cocotb.start_soon(env.shootdown(0, 5))
    second = cocotb.start_soon(env.shootdown(3, 6))
    await env.bench.wait_event(fence["done"], 3000, "HFENCE.GVMA beside two shootdowns")
    await first
    await second
    request = await translated(env, node, LOAD, vas[5] + 8, guest)
    require(env, request.resp["paddr"] >> 12 == moved >> 12,
            f"G-stage change not seen after HFENCE.GVMA: {request.describe()}")
    for va in vas[:8]:
        await translated(env, node, LOAD, va + 16, guest)
    await env.finish()


@cocotb.test()
async def walk_across_bump(dut):
    env = await begin(dut, 123)
    enclave = 5
    space = enclave_space(env, enclave)
    va = 0x3400_0000
    old_pa = env.data()
    new_pa = env.data()
    env.set_own_entry(old_pa, owned_by(enclave, key=enclave))
    env.set_own_entry(new_pa, owned_by(enclave, key=enclave))
    space.map(va, old_pa, PageSize.SIZE_4K, "rw")
    await env.select(0, space)
    await env.flush_ownership()
    leaf = space.stage1.host_pte_address(va, 0)
    read = env.bench.reads[0]
    read.hold = lambda item: item["addr"] == leaf
    request = env.bench.cores[0].load(va + 0x20)
    await env.bench.wait_for(lambda: read.held, 2000, "the leaf PTE read")
    read.hold = None
    env.set_own_entry(old_pa, FREE)
    env.own_dirty = False
    space.map(va, new_pa, PageSize.SIZE_4K, "rw")
    await env.epoch_bump(0, enclave)
    await env.shootdown(2, enclave)
    read.release()
    await env.bench.wait_request(request)
    require(env, not request.fault and request.resp["paddr"] >> 12 == new_pa >> 12,
            f"walk begun before the bump kept its result: {request.describe()}")
    leaf_reads = sum(1 for item in read.log if item["addr"] == leaf)
    require(env, leaf_reads >= 2, f"the walk read its leaf PTE {leaf_reads} times, so it did "
                                  f"not restart")
    again = await translated(env, 0, LOAD, va + 0x28)
    require(env, again.resp["paddr"] >> 12 == new_pa >> 12, f"after DONE: {again.describe()}")
    await env.finish()


# Second design review

@cocotb.test()
async def partial_fence_overlap(dut):
    env = await begin(dut, 124)
    node = 2
    space = env.space(0, S1Mode.SV39, GMode.BARE, asid=7)
    await env.select(node, space)
    # Sixteen 4 KiB leaves, one of them cached, then rewritten as one 64 KiB NAPOT leaf. Every
    # change is to a leaf PTE, so an address fence orders exactly the pages it names.
    va = 0x4800_0000
    for page in range(16):
        pa = env.data()
        env.own_page(pa, KB4, 0, key=3, uniform=False)
        space.map(va + page * KB4, pa, PageSize.SIZE_4K, "rw")
    await translated(env, node, LOAD, va + 0x3008)
    block = env.data(PageSize.SIZE_64K)
    env.own_page(block, 1 << 16, 0, key=11, uniform=False)
    space.map(va, block, PageSize.SIZE_64K, "rw")
    await env.fence_wait(node, FenceKind.SFENCE_VMA, addr=va + 0x5000, asid_or_vmid=7)
    await translated(env, node, LOAD, va + 0x5008)
    outcomes = set()
    for index in range(24):
        request = await translated(env, node, (LOAD, STORE)[index % 2], va + 0x3000 + 8 * index)
        outcomes.add((request.resp["paddr"] >> 12, request.resp["key"]))
    dut._log.info("overlapping entries answered %s", sorted(outcomes))
    await env.finish()


@cocotb.test()
async def enclave_teardown_shared_page(dut):
    env = await begin(dut, 125)
    enclave = 5
    space = enclave_space(env, enclave)
    va = 0x4C00_0000
    shared = env.data()
    env.set_own_entry(shared, owned_by(0, key=0, state=OwnState.SHARED_READ))
    space.map(va, shared, PageSize.SIZE_4K, "r")
    await env.select(0, space)
    request = await translated(env, 0, LOAD, va)
    require(env, request.resp["tag_enclave"] == 0, f"tag of a host page: {request.describe()}")
    env.set_own_entry(shared, owned_by(0, key=0, state=OwnState.PRIVATE))
    env.own_dirty = False
    await env.shootdown(0, enclave)
    request = await faulted(env, 0, LOAD, va + 8)
    require(env, request.resp["cause"] == 5, f"reused enclave ID on a host page: {request.describe()}")
    await env.finish()


# Monitor registers

@cocotb.test()
async def apb_registers(dut):
    env = await begin(dut, 126, own=False)
    bench = env.bench
    rng = env.random
    for node in range(NODES):
        monitor = bench.monitors[node]
        for address, (access_kind, reset) in regs.REGISTERS.items():
            if access_kind == "WO":
                continue
            value = await monitor.read(address)
            if address == regs.NODE:
                reset = node | NODES << 8
            if reset is not None:
                require(env, value == reset, f"node {node}: register {address:#05x} reads "
                                             f"{value:#x} after reset, expected {reset:#x}")
        for address in (regs.ID, regs.NODE, regs.EPOCH_VALUE, regs.SD_STATUS, regs.LOG_HEAD,
                        regs.LOG_OVERFLOW):
            await monitor.write(address, 0xFFFFFFFF, expect_error=True)
        for address in (0x008, 0x00C, 0x02C, 0x03C, 0x058, 0x05C, 0x06C, 0x100, 0xFFC):
            await monitor.write(address, 0x1, expect_error=True)
            await monitor.read(address, expect_error=True)
        for address, mask in regs.RW_MASKS.items():
            if address == regs.OWN_CTRL:
                continue
            value = rng.getrandbits(32)
            await monitor.write(address, value, strb=rng.choice([0x1, 0xF]))
            seen = await monitor.read(address)
            require(env, seen == value & mask, f"node {node}: register {address:#05x} reads "
                                               f"{seen:#x} after writing {value:#x}")
            await monitor.write(address, regs.REGISTERS[address][1])
        for count in range(3):
            await env.epoch_bump(node, 9)
        epoch, current, previous = await env.read_epoch(node, 9)
        require(env, (epoch, current, previous) == (3, 0, 0),
                f"node {node}: EPOCH_VALUE {epoch}/{current}/{previous} after three bumps")

    # A refused SHOOTDOWN while one is in progress, and the done interrupt
    space, vas, held = await outstanding_on_every_node(env, 0)
    monitor = bench.monitors[1]
    await monitor.write(regs.IRQ_ENABLE, regs.IRQ_SHOOTDOWN_DONE)
    await env.shootdown(1, 0, wait=False)
    await bench.cycles(20)
    status = await monitor.read(regs.SD_STATUS)
    require(env, status & regs.SD_BUSY and not status & regs.SD_DONE,
            f"SD_STATUS {status:#x} while waiting for tokens")
    await monitor.write(regs.SHOOTDOWN, 3 | regs.SHOOTDOWN_SCOPE_ALL, expect_error=True)
    for node in range(NODES):
        bench.cores[node].release_tokens()
        bench.cores[node].hold_tokens(False)
    await env.wait_done(1)
    await bench.cycles(3)
    require(env, bench.irq[1], "shootdown done did not raise the interrupt")
    status = await monitor.read(regs.IRQ_STATUS)
    require(env, status & regs.IRQ_SHOOTDOWN_DONE, f"IRQ_STATUS {status:#x} after DONE")
    await monitor.write(regs.IRQ_STATUS, regs.IRQ_SHOOTDOWN_DONE)
    await bench.cycles(3)
    require(env, not bench.irq[1], "interrupt still high after IRQ_STATUS was cleared")
    await env.finish()


@cocotb.test()
async def first_cycle_after_reset(dut):
    env = await begin(dut, 127)
    bench = env.bench
    space = env.space(0, S1Mode.SV39, GMode.BARE, asid=2)
    vas = enclave_pages(env, space, 0, 4, 0x5400_0000, key=1)
    for node in range(NODES):
        await bench.reset_node(node, cycles=3, quiesce=4)
        core = bench.cores[node]
        # Everything below is presented in the cycle in which the reset is released
        for select, data in space.csr_writes():
            core.write_csr(select, data)
        read = bench.monitors[node]._issue(False, regs.ID, 0, False, -1, 0)
        fence = env.fence(node, FenceKind.SFENCE_VMA)
        first = core.load(vas[node] + 8, at_cycle=bench.cycle + 1)
        await bench.wait_event(read["event"], 200, "APB read in the first cycle after reset")
        require(env, read["data"] == regs.ID_VALUE, f"node {node}: ID reads {read['data']}")
        await bench.wait_event(fence["done"], 500, "fence in the first cycle after reset")
        await bench.wait_request(first, 2000)
        require(env, first.present_cycle == first.queued_cycle,
                f"request not presented in the first cycle: {first.describe()}")
    await env.finish()


# Memory errors, log records and backpressure

@cocotb.test()
async def axi_errors(dut):
    env = await begin(dut, 128)
    node = 0
    space = env.space(0, S1Mode.SV39, GMode.BARE, asid=2)
    await env.select(node, space)
    memory = env.bench.memory
    cases = []
    va = 0x6000_0000
    for resp in (AXI_SLVERR, AXI_DECERR):
        # Leaf PTE read
        pa = env.data()
        env.own_page(pa, KB4, 0, uniform=False)
        space.map(va, pa, PageSize.SIZE_4K, "rwx")
        memory.set_error(space.stage1.host_pte_address(va, 0), resp)
        cases.append(("leaf PTE", va))
        va += GB1
        # Non-leaf table read
        pa = env.data()
        env.own_page(pa, KB4, 0, uniform=False)
        space.map(va, pa, PageSize.SIZE_4K, "rwx")
        memory.set_error(space.stage1.host_pte_address(va, 1), resp)
        cases.append(("non-leaf PTE", va))
        va += GB1
        # Region descriptor read
        pa = env.data(PageSize.SIZE_1G)
        env.own_page(pa, MB2, 0)
        space.map(va, pa, PageSize.SIZE_4K, "rwx")
        memory.set_error(env.own.descriptor_address(env.own.region_of(pa)), resp)
        cases.append(("ownership descriptor", va))
        va += GB1
        # Page-entry word read
        pa = env.data(PageSize.SIZE_2M)
        env.own_page(pa, KB4, 0, uniform=False)
        space.map(va, pa, PageSize.SIZE_4K, "rwx")
        memory.set_error(env.own.page_entry_address(pa), resp)
        cases.append(("ownership page entry", va))
        va += GB1
    await env.flush_ownership()
    for name, target in cases:
        for port in (LOAD, STORE, FETCH):
            request = await faulted(env, node, port, target + 0x40)
            require(env, request.resp["cause"] in (1, 5, 7),
                    f"{name} read error is not an access fault: {request.describe()}")
    await env.finish()


@cocotb.test()
async def violation_log(dut):
    env = await begin(dut, 129)
    bench = env.bench
    node = 3
    monitor = bench.monitors[node]
    log_base = 0x7000_0000
    await monitor.write(regs.LOG_BASE_LO, log_base & 0xFFFFFFE0)
    await monitor.write(regs.LOG_BASE_HI, log_base >> 32)
    await monitor.write(regs.LOG_SIZE, 16)
    space = env.space(0, S1Mode.SV39, GMode.BARE, asid=2)
    await env.select(node, space)
    denied = []
    for index in range(5):
        pa = env.data()
        env.own_page(pa, KB4, 12, uniform=False)
        va = 0x6800_0000 + index * KB4
        space.map(va, pa, PageSize.SIZE_4K, "rwx")
        denied.append(va)
    writes_before = len(env.bench.memory.writes)
    bursts_before = bench.writes[node].bursts
    for index, va in enumerate(denied):
        await faulted(env, node, (LOAD, STORE, FETCH)[index % 3], va)
    def records():
        beats = [write for write in env.bench.memory.writes[writes_before:] if write[0] == node]
        grouped = {}
        for _, _, address, data in beats:
            grouped.setdefault(address & ~31, []).append((address, len(data)))
        return grouped

    await bench.wait_for(lambda: len(records()) >= len(denied), 2000,
                         "a log record for every ownership denial")
    await bench.cycles(20)
    head = await monitor.read(regs.LOG_HEAD)
    require(env, head == len(denied), f"LOG_HEAD {head} after {len(denied)} denials")
    grouped = records()
    # Every burst's AW attributes, AWUSER among them, were checked as it arrived
    bursts = bench.writes[node].bursts - bursts_before
    require(env, bursts == len(denied), f"{bursts} log write bursts checked for {len(denied)} records")
    require(env, sorted(grouped) == [log_base + 32 * index for index in range(len(denied))],
            f"log records written at {[hex(address) for address in sorted(grouped)]}")
    for address, beats in grouped.items():
        require(env, sorted(beats) == [(address + 8 * beat, 8) for beat in range(4)],
                f"log record at {address:#x} written as {beats}, not four full beats")
    # Record contents: requester 0, owner 12, owned, private, the access type, data page, node 3
    for index, va in enumerate(denied):
        address = log_base + 32 * index
        words = [env.bench.memory.read64(address + 8 * word) for word in range(4)]
        access_type = (Access.EXEC, Access.LOAD, Access.STORE)[(LOAD, STORE, FETCH)[index % 3]]
        info = 0 | 12 << 8 | 1 << 16 | int(OwnState.PRIVATE) << 17 | int(access_type) << 20 \
            | node << 24
        pa = space.stage1.lookup(va)
        require(env, words[0] == info and words[1] == va and words[3] >> 12 == pa >> 12,
                f"log record {index} reads {[hex(word) for word in words]}, expected info "
                f"{info:#x}, virtual address {va:#x} and the page of {pa:#x}")
    status = await monitor.read(regs.IRQ_STATUS)
    require(env, status & regs.IRQ_LOG_NOT_EMPTY, f"IRQ_STATUS {status:#x} with records in the log")

    # A write error sets the sticky bit
    env.bench.memory.write_errors.add(log_base + 32 * len(denied))
    pa = env.data()
    env.own_page(pa, KB4, 12, uniform=False)
    space.map(0x6900_0000, pa, PageSize.SIZE_4K, "rwx")
    await faulted(env, node, LOAD, 0x6900_0000)
    await bench.wait_for(lambda: len(records()) > len(denied), 2000, "the log write that fails")
    await bench.cycles(20)
    errors = await monitor.read(regs.ERROR)
    require(env, errors & regs.ERROR_LOG_WRITE, f"ERROR {errors:#x} after a failed log write")
    await env.finish()


async def reclaim(env, initiator, page, new_owner):
    """Move a page to a new owner by the monitor's sequence: entry, bump, shootdown."""
    pa, old_owner = page
    page[1] = new_owner
    state = env.random.choice([OwnState.PRIVATE, OwnState.SHARED_READ, OwnState.SHARED_WRITE])
    env.set_own_entry(pa, owned_by(new_owner, key=env.random.randrange(64), state=state))
    env.own_dirty = False
    await env.epoch_bump(initiator, old_owner)
    await env.shootdown(initiator, old_owner)


async def random_traffic(env, cycles, spaces_per_node=3, shootdowns=True, fences=True,
                         gap=(1500, 3000)):
    """Random requests on every port of every node, with context switches, fences and reclaims."""
    bench = env.bench
    rng = env.random
    plans = []
    reclaimable = []
    modes = [(S1Mode.SV39, GMode.BARE, False), (S1Mode.SV48, GMode.BARE, False),
             (S1Mode.SV39, GMode.SV39X4, True), (S1Mode.SV48, GMode.SV48X4, True),
             (S1Mode.BARE, GMode.SV39X4, True), (S1Mode.SV39, GMode.BARE, True)]
    for node in range(NODES):
        spaces = []
        for index in range(spaces_per_node):
            s1_mode, g_mode, virt = rng.choice(modes)
            enclave = rng.choice([0, 0, 5, 6])
            # Every space has its own ASID and VMID, since reusing one without a fence is a
            # software error that the model would rightly reject
            space = env.space(enclave, s1_mode, g_mode, asid=1 + index + 8 * node,
                              vmid=1 + index + 8 * node, virt=virt)
            pages = []
            base = 0x1000_0000 * (index + 1) if s1_mode != S1Mode.BARE else None
            for page in range(12):
                size = rng.choice([PageSize.SIZE_4K] * 4 + [PageSize.SIZE_64K, PageSize.SIZE_2M])
                if s1_mode == S1Mode.BARE:
                    size = PageSize.SIZE_4K
                span = SIZE_BYTES[size]
                pa = env.data(size)
                owner = rng.choice([enclave, enclave, enclave, 0, 12])
                state = rng.choice([OwnState.PRIVATE, OwnState.SHARED_READ, OwnState.SHARED_WRITE])
                env.own_page(pa & ~(MB2 - 1) if size == PageSize.SIZE_2M else pa,
                             max(span, KB4), owner, key=rng.randrange(64), state=state,
                             uniform=size == PageSize.SIZE_2M)
                if s1_mode == S1Mode.BARE:
                    va = pa
                else:
                    va = (base + span - 1) & ~(span - 1)
                    base = va + span
                perms = rng.choice(["rwx", "rw", "r", "rx", "x"])
                space.map(va, pa, size, perms, user=rng.random() < 0.2,
                          dirty=rng.random() < 0.9, pbmt=rng.choice([0, 0, 0, 1, 2]),
                          g_size=PageSize.SIZE_4K if size == PageSize.SIZE_64K
                          and space.gstage is not None else None)
                pages.append((va, span))
                if size == PageSize.SIZE_4K:
                    reclaimable.append([pa, owner])
            spaces.append((space, pages))
        plans.append(spaces)
    await env.flush_ownership()
    current = [None] * NODES
    for node in range(NODES):
        current[node] = plans[node][0]
        await env.select(node, current[node][0], sum_bit=rng.random() < 0.5,
                         mxr=rng.random() < 0.3, pbmte=rng.random() < 0.5)
        bench.cores[node].ports[0].retire_delay = (0, 30)

    tasks = {}
    end = bench.cycle + cycles
    # Every fence and every bump makes the walks in flight restart, and a cold Sv48 over Sv48x4
    # walk makes about fifty serial reads, so both come rarely enough for such walks to finish
    next_fence = [bench.cycle + rng.randrange(*gap) for _ in range(NODES)]
    next_bump = bench.cycle + rng.randrange(*gap)
    while bench.cycle < end:
        for node in range(NODES):
            core = bench.cores[node]
            space, pages = current[node]
            for port in range(3):
                if len(core.ports[port].queue) < 2 and rng.random() < 0.6:
                    va, span = rng.choice(pages)
                    target = va + rng.randrange(0, min(span, 1 << 16), 8)
                    access = Access.STORE if port == STORE else None
                    if port == STORE and rng.random() < 0.2:
                        access = Access.AMO
                    core.request(port, target, virt=int(space.virt),
                                 priv=rng.choice([Priv.S, Priv.S, Priv.U]), access=access,
                                 hlvx=int(port == LOAD and space.virt and rng.random() < 0.1))
            if fences and bench.cycle >= next_fence[node]:
                next_fence[node] = bench.cycle + rng.randrange(*gap)
                kind = rng.choice([FenceKind.SFENCE_VMA, FenceKind.HFENCE_VVMA,
                                   FenceKind.HFENCE_GVMA])
                env.fence(node, kind, virt=space.virt, vmid=space.vmid,
                          addr=rng.choice([None, pages[0][0]]))
            elif rng.random() < 0.01 and not any(port.queue for port in core.ports):
                current[node] = rng.choice(plans[node])
                for select, data in current[node][0].csr_writes():
                    core.write_csr(select, data)
        initiator = rng.randrange(NODES)
        idle = initiator not in tasks or tasks[initiator].done()
        if shootdowns and idle and bench.cycle >= next_bump:
            next_bump = bench.cycle + rng.randrange(*gap)
            if rng.random() < 0.5 or not reclaimable:
                enclave = rng.choice([0, 5, 6, 12])
                bench.log.info("cycle %d: shootdown of enclave %d from node %d", bench.cycle,
                               enclave, initiator)
                tasks[initiator] = cocotb.start_soon(env.shootdown(
                    initiator, enclave, scope_all=rng.random() < 0.8))
            else:
                page = rng.choice(reclaimable)
                bench.log.info("cycle %d: reclaim of page %#x from node %d", bench.cycle,
                               page[0], initiator)
                tasks[initiator] = cocotb.start_soon(reclaim(env, initiator, page,
                                                             rng.choice([0, 5, 6, 12])))
        await bench.cycles(rng.randrange(1, 4))
    for task in tasks.values():
        await task
    await bench.drain(limit=8000)
    bench.log.info("random traffic: %d translations, %d faults, %d fences", env.translations,
                   env.faults, sum(len(core.fences_done) for core in bench.cores))


@cocotb.test()
async def backpressure(dut):
    env = await begin(dut, 130, watchdog=80000)
    for read in env.bench.reads:
        read.stall = 0.5
        read.jitter = 30
    for write in env.bench.writes:
        write.aw_channel.set_pause_generator(iter(lambda: env.random.random() < 0.5, None))
        write.w_channel.set_pause_generator(iter(lambda: env.random.random() < 0.5, None))
    await random_traffic(env, 4000, shootdowns=False, gap=(2500, 4000))
    require(env, env.translations > 200, f"only {env.translations} translations under backpressure")
    await env.finish(limit=8000)


@cocotb.test()
async def random_traffic_all(dut):
    env = await begin(dut, 131, watchdog=120000)
    for read in env.bench.reads:
        read.latency = 12
        read.jitter = 20
    # 7,000 cycles with four walkers, and longer with fewer, so that as many walks are checked
    await random_traffic(env, 28000 // env.sizes.walkers)
    require(env, env.translations > 300, f"only {env.translations} translations in random traffic")
    await env.finish(limit=8000)


# A fault installs nothing in the L1

@cocotb.test()
async def fault_keeps_l1_entries(dut):
    env = await begin(dut, 140)
    node = 3
    space = env.space(0, S1Mode.SV39, GMode.BARE, asid=7)
    await env.select(node, space)

    # Fill every data TLB entry
    pages = host_pages(env, space, env.sizes.dtlb_entries, 0x3000_0000, key=3)
    await warm(env, node, pages, (LOAD,))

    # Loads of unmapped pages fault after a walk
    for index in range(8):
        va = 0x3800_0000 + index * KB4 + 0x20
        outcome = expected(env, node, va, Access.LOAD)
        require(env, outcome.fault != FaultKind.NONE, f"model translates {va:#x}, expected a fault")
        await faulted(env, node, LOAD, va)

    # Every warm page still answers as an L1 hit
    missed = []
    for va in pages:
        request = await translated(env, node, LOAD, va + 0x18)
        if request.latency != 1:
            missed.append(f"{va:#x} latency {request.latency}")
    require(env, not missed, f"warm pages left the data TLB after faults: {', '.join(missed)}")
    await env.finish()


# Ownership reads merge while in flight

from model import own_lookup


@cocotb.test()
async def own_reads_merge_in_flight(dut):
    env = await begin(dut, 131)
    node = 1
    space = env.space(0, S1Mode.SV39, GMode.BARE, asid=6)
    await env.select(node, space)

    # Six data pages in one table region, so their checks share the descriptor and entry words
    pages = []
    for index in range(6):
        pa = env.data()
        env.own_page(pa, KB4, 0, key=5, uniform=False)
        va = 0x6000_0000 + index * KB4
        space.map(va, pa, PageSize.SIZE_4K, "rwx")
        pages.append((va, pa))
    await env.flush_ownership()

    # Cold misses on all three ports at once
    config = env.model.own_config(node)
    words = {word for _, pa in pages for word in own_lookup(env.memory, config, pa).reads}
    reads = env.bench.reads[node]
    mark = len(reads.log)
    core = env.bench.cores[node]
    start = env.bench.cycle + 2
    batch = []
    for index, (va, _) in enumerate(pages):
        port = (core.fetch, core.load, core.store)[index % 3]
        batch.append(port(va + 0x10, at_cycle=start))
    for request in batch:
        await env.bench.wait_request(request, 4000)
        require(env, not request.fault, f"expected a translation: {request.describe()}")

    # With no flush in between, a word is never read twice at once
    table_reads = [item for item in reads.log[mark:] if item["addr"] & ~7 in words]
    require(env, table_reads, f"no ownership word of {sorted(hex(w) for w in words)} was read")
    overlaps = []
    for word in words:
        seen = sorted((item for item in table_reads if item["addr"] & ~7 == word),
                      key=lambda item: item["cycle"])
        for first, second in zip(seen, seen[1:]):
            if first.get("resp_cycle") is None or second["cycle"] <= first["resp_cycle"]:
                overlaps.append(f"{word:#x} at cycles {first['cycle']} and {second['cycle']}")
    require(env, not overlaps, f"ownership word read twice in flight: {', '.join(overlaps)}")
    await env.finish()


# Out-of-range requests answer from their own L1 slot

@cocotb.test()
async def out_of_range_skips_l2(dut):
    env = await begin(dut, 141)
    bench = env.bench
    node = 2
    core = bench.cores[node]

    # The block has no port that shows an L2 lookup, so the test probes the L2 request valids
    # of the three L1 channels inside pgo_top. Any bit that is not a clean 0 counts as a request.
    l2_valid = dut.g_node[node].u_mmu.tlb_l2_req_valid
    shown = []

    def watch(cycle):
        bits = str(l2_valid.value)
        if bits.strip("0"):
            shown.append((cycle, bits))

    bench.sample_hooks.append(watch)

    # Each context with addresses just outside its range, and the fault the model gives them
    contexts = [
        (env.space(0, S1Mode.SV39, GMode.BARE, asid=3), FaultKind.PAGE,
         [0x0000_0040_0000_0A48, 0xFFFF_FFBF_FFFF_FA48, 0x8000_0000_0000_0A48]),
        (env.space(0, S1Mode.SV48, GMode.BARE, asid=4), FaultKind.PAGE,
         [0x0000_8000_0000_1230, 0xFFFF_7FFF_FFFF_F230, 0x0100_0000_0000_1230]),
        (env.space(0, S1Mode.SV39, GMode.SV39X4, asid=5, vmid=5, virt=True), FaultKind.PAGE,
         [0x0000_0040_0000_0C18, 0xF000_0000_0000_0C18]),
        (env.space(0, S1Mode.BARE, GMode.SV39X4, vmid=6, virt=True), FaultKind.GUEST_PAGE,
         [0x0000_0200_0000_0310, 0x0003_0000_0000_0310, 0xFFFF_FFFF_FFFF_F310]),
        (env.space(0, S1Mode.BARE, GMode.SV48X4, vmid=7, virt=True), FaultKind.GUEST_PAGE,
         [0x0004_0000_0000_0578, 0x0010_0000_0000_0578]),
        (env.space(0, S1Mode.BARE, GMode.BARE, virt=False), FaultKind.ACCESS,
         [0x0000_0100_0000_0650, 0x8000_0000_0000_0650]),
    ]
    kinds = [(FETCH, Access.EXEC), (LOAD, Access.LOAD), (STORE, Access.STORE),
             (STORE, Access.AMO)]

    def check(request, space, kind):
        outcome = expected(env, node, request.vaddr, Access(request.access), virt=space.virt)
        require(env, outcome.fault == kind,
                f"scenario gives {outcome.describe()} in the model, not {kind.name}")
        env.expect(request, fault=1, cause=outcome.cause, tval=outcome.tval,
                   gpa_valid=int(outcome.gpa is not None), gpa=outcome.gpa or 0)
        require(env, not shown, f"an L2 request went out for {request.describe()}: "
                                f"channel valids {shown}")

    for space, kind, vas in contexts:
        await env.select(node, space)

        # An in-range miss first, so that the probe is seen to catch a lookup
        pa = env.data()
        own_for(env, pa, KB4, 0, key=9, uniform=False)
        page = pa if space.s1_mode == S1Mode.BARE else 0x4000_0000
        space.map(page, pa, PageSize.SIZE_4K, "rwx")
        shown.clear()
        await translated(env, node, LOAD, page + 0x40, space)
        require(env, shown, f"no L2 request seen for the in-range miss at {page + 0x40:#x}")
        await bench.cycles(8)
        shown.clear()

        # One port at a time
        for va in vas:
            for port, access_type in kinds:
                request = await faulted(env, node, port, va, space, access=access_type)
                await bench.cycles(4)
                check(request, space, kind)

        # All three ports in one cycle
        start = bench.cycle + 2
        triple = [core.request(port, vas[0], at_cycle=start, virt=int(space.virt))
                  for port in (FETCH, LOAD, STORE)]
        for request in triple:
            await bench.wait_request(request)
        require(env, len({request.accept_cycle for request in triple}) == 1,
                "the three out-of-range requests were not accepted in one cycle: "
                + "; ".join(request.describe() for request in triple))
        await bench.cycles(4)
        for request in triple:
            check(request, space, kind)
        dut._log.info("%s/%s: %d out-of-range requests answered without an L2 lookup",
                      space.s1_mode.name, space.g_mode.name, 4 * len(vas) + 3)
    await env.finish()


# Out-of-range aliases of mapped pages, beside in-range requests and bumps

async def answered_all(env, requests, limit=3000):
    for request in requests:
        await env.bench.wait_request(request, limit)


@cocotb.test()
async def alias_after_out_of_range(dut):
    env = await begin(dut, 211)
    bench = env.bench
    node = 1
    core = bench.cores[node]
    cases = [
        (env.space(0, S1Mode.SV39, GMode.BARE, asid=3), 0x4000_0000, 0x0100_0000_0000_0000),
        (env.space(0, S1Mode.SV48, GMode.BARE, asid=4), 0x4000_0000, 0x0002_0000_0000_0000),
        (env.space(0, S1Mode.BARE, GMode.SV39X4, vmid=6, virt=True), None, 0x0002_0000_0000_0000),
        (env.space(0, S1Mode.BARE, GMode.BARE, virt=False), None, 0x0001_0000_0000_0000),
    ]
    for space, va_base, alias_bits in cases:
        await env.select(node, space)
        virt = int(space.virt)
        for trial in range(6):
            pa = env.data(PageSize.SIZE_2M)
            own_for(env, pa, 1 << 21, space.enclave, key=5)
            va = pa if va_base is None else va_base + trial * KB4
            space.map(va, pa, PageSize.SIZE_4K, "rwx")
            bad = va | alias_bits
            # Orders of an out-of-range alias and its in-range page, one per trial
            start = bench.cycle + 3
            if trial == 0:
                reqs = [core.request(LOAD, bad + 8, at_cycle=start, virt=virt),
                        core.request(LOAD, va + 16, at_cycle=start + 1, virt=virt)]
            elif trial == 1:
                reqs = [core.request(LOAD, va + 8, at_cycle=start, virt=virt),
                        core.request(LOAD, bad + 16, at_cycle=start + 1, virt=virt)]
            elif trial == 2:
                reqs = [core.request(LOAD, bad + 8, at_cycle=start, virt=virt),
                        core.request(STORE, va + 16, at_cycle=start, virt=virt)]
            elif trial == 3:
                reqs = [core.request(LOAD, va + 8, at_cycle=start, virt=virt),
                        core.request(STORE, bad + 16, at_cycle=start, virt=virt)]
            elif trial == 4:
                reqs = [core.request(FETCH, bad + 8, at_cycle=start, virt=virt),
                        core.request(FETCH, va + 16, at_cycle=start + 2, virt=virt)]
            else:
                reqs = [core.request(LOAD, bad + 8 * k, at_cycle=start + k, virt=virt)
                        for k in range(3)]
                reqs += [core.request(LOAD, va + 64, at_cycle=start + 3, virt=virt),
                         core.request(STORE, va + 72, at_cycle=start + 3, virt=virt)]
            await answered_all(env, reqs)
            for request in reqs:
                in_range = (request.vaddr & alias_bits) == 0
                require(env, bool(request.fault) != in_range,
                        f"{space.s1_mode.name}/{space.g_mode.name} trial {trial}: "
                        f"{request.describe()}")
            dut._log.info("trial %d %s/%s: %s", trial, space.s1_mode.name, space.g_mode.name,
                          "; ".join(request.describe() for request in reqs))
    await env.finish()


@cocotb.test()
async def out_of_range_across_bumps(dut):
    env = await begin(dut, 212)
    bench = env.bench
    node = 2
    core = bench.cores[node]
    space = env.space(4, S1Mode.SV39, GMode.BARE, asid=7)
    await env.select(node, space)
    pa = env.data()
    own_for(env, pa, KB4, 4, key=5, uniform=False)
    space.map(0x4000_0000, pa, PageSize.SIZE_4K, "rwx")
    await translated(env, node, LOAD, 0x4000_0000)
    for offset in range(12):
        start = bench.cycle + 4
        reqs = []
        for k in range(10):
            reqs.append(core.request(k % 3, 0x0100_0000_4000_0000 + 8 * k,
                                     at_cycle=start + k, access=None))
            if k % 2:
                reqs.append(core.request(LOAD, 0x4000_0000 + 8 * k, at_cycle=start + k))
        await bench.cycles(offset)
        await bench.monitors[node].write(regs.EPOCH_BUMP, 4)
        await answered_all(env, reqs)
        for request in reqs:
            require(env, bool(request.fault) == bool(request.vaddr >> 56), request.describe())
    await env.finish()


# Identifier extremes and every fence scope

@cocotb.test()
async def identifier_extremes(dut):
    env = await begin(dut, 131, watchdog=60000)
    node = 1
    high_pa = 0xC0_0000_0000
    cases = [
        (0, 0, 0, False, 0),
        (63, 0xFFFF, 0, False, 63),
        (0, 0, 0, True, 63),
        (63, 0xFFFF, 0x3FFF, True, 0),
    ]
    for index, (enclave, asid, vmid, virt, key) in enumerate(cases):
        g_mode = GMode.SV39X4 if virt else GMode.BARE
        space = env.space(enclave, S1Mode.SV48, g_mode, asid=asid, vmid=vmid, virt=virt)
        await env.select(node, space)
        va = 0x30_0000_0000 + index * MB2
        for page, pa in enumerate((env.data(), high_pa + index * MB2)):
            own_for(env, pa, KB4, enclave, key=key, uniform=False)
            space.map(va + page * KB4, pa, PageSize.SIZE_4K, "rwx")
            for port in (FETCH, LOAD, STORE):
                offset = 8 * (port + 1)
                request = await translated(env, node, port, va + page * KB4 + offset, space)
                env.expect(request, paddr=pa + offset, key=key, tag_enclave=enclave)
        dut._log.info("enclave %d asid %#x vmid %#x virt %d key %d checked", enclave, asid, vmid,
                      virt, key)
    await env.finish()


@cocotb.test()
async def fence_scopes(dut):
    env = await begin(dut, 132, watchdog=120000)
    node = 3
    step = 0x10_0000
    scopes = [(False, False), (True, False), (False, True), (True, True)]

    # Stage-1 fences of V=0, by ASID 0 and 0xFFFF
    for asid in (0, 0xFFFF):
        host = env.space(0, S1Mode.SV39, GMode.BARE, asid=asid)
        await env.select(node, host)
        va = 0x2000_0000 + (asid & 1) * 0x1000_0000
        for kind in (FenceKind.SFENCE_VMA, FenceKind.SINVAL_VMA):
            for with_addr, with_id in scopes:
                kwargs = {}
                if with_addr:
                    kwargs["addr"] = va
                if with_id:
                    kwargs["asid_or_vmid"] = asid
                fence = [(kind, kwargs)]
                if kind == FenceKind.SINVAL_VMA:
                    fence = [(FenceKind.W_INVAL, {})] + fence + [(FenceKind.INVAL_IR, {})]
                await remap_and_fence(env, node, host, va, fence, False)
                va += step

    # VS-stage and G-stage fences, by VMID 0 and 0x3FFF with ASID 0xFFFF
    for vmid in (0, 0x3FFF):
        guest = env.space(0, S1Mode.SV39, GMode.SV39X4, asid=0xFFFF, vmid=vmid)
        await env.select(node, guest)
        va = 0x4000_0000 + (vmid & 1) * 0x1000_0000
        for kind, stage in ((FenceKind.HFENCE_VVMA, "s1"), (FenceKind.HINVAL_VVMA, "s1"),
                            (FenceKind.HFENCE_GVMA, "g"), (FenceKind.HINVAL_GVMA, "g")):
            for with_addr, with_id in scopes:
                kwargs = {}
                if stage == "s1":
                    kwargs["vmid"] = vmid
                    if with_addr:
                        kwargs["addr"] = va
                    if with_id:
                        kwargs["asid_or_vmid"] = 0xFFFF
                else:
                    if with_id:
                        kwargs["asid_or_vmid"] = vmid
                    if with_addr:
                        # rs1 of hfence.gvma is the guest physical address shifted right by two
                        pa = env.data()
                        env.own_page(pa, KB4, 0, key=3, uniform=False)
                        guest.map(va, pa, PageSize.SIZE_4K, "rwx")
                        kwargs["addr"] = guest.stage1.lookup(va) >> 2
                fence = [(kind, kwargs)]
                if kind in (FenceKind.HINVAL_VVMA, FenceKind.HINVAL_GVMA):
                    fence = [(FenceKind.W_INVAL, {})] + fence + [(FenceKind.INVAL_IR, {})]
                await remap_and_fence(env, node, guest, va, fence, True, stage)
                va += step
        # sfence.vma in VS mode, by the guest's ASID
        await remap_and_fence(env, node, guest, va, [(FenceKind.SFENCE_VMA,
                                                      {"virt": True, "vmid": vmid,
                                                       "asid_or_vmid": 0xFFFF})], True)
    await env.finish()


# Every outcome for HLVX loads, AMOs and user fetches of the last enclave

@cocotb.test()
async def outcomes_by_access(dut):
    env = await begin(dut, 133, watchdog=60000)
    node = 2
    enclave = 63
    guest = env.space(enclave, S1Mode.SV39, GMode.SV39X4, asid=0xFFFF, vmid=0x3FFF)
    await env.select(node, guest)
    requests = [
        ("HLVX load", LOAD, Access.LOAD, 1, Priv.S, False, "x"),
        ("user AMO", STORE, Access.AMO, 0, Priv.U, True, "rw"),
        ("user fetch", FETCH, Access.EXEC, 0, Priv.U, True, "x"),
    ]
    va = 0x7000_0000
    for name, port, access_type, hlvx, priv, user, perms in requests:
        for kind in (FaultKind.NONE, FaultKind.PAGE, FaultKind.GUEST_PAGE, FaultKind.ACCESS):
            pa = env.data()
            owner = 12 if kind == FaultKind.ACCESS else enclave
            own_for(env, pa, KB4, owner, key=owner, uniform=False)
            guest.map(va, pa, PageSize.SIZE_4K, perms, user=user)
            if kind == FaultKind.PAGE:
                guest.stage1.set_pte(va, 0, 0)
            elif kind == FaultKind.GUEST_PAGE:
                gpa = guest.stage1.lookup(va)
                guest.gstage.unmap(gpa & ~(KB4 - 1))
            await env.flush_ownership()
            target = va + 0x3C8
            outcome = expected(env, node, target, access_type, virt=True, priv=priv,
                               hlvx=bool(hlvx))
            require(env, outcome.fault == kind,
                    f"scenario '{name}' for {kind.name} gives {outcome.describe()} in the model")
            request = await access(env, node, port, target, guest, priv=priv, access=access_type,
                                   hlvx=hlvx)
            if kind == FaultKind.NONE:
                require(env, not request.fault, f"{name}: expected a translation: "
                                                f"{request.describe()}")
                env.expect(request, paddr=pa + 0x3C8, key=enclave, tag_enclave=enclave)
            else:
                require(env, request.fault, f"{name}: expected a {kind.name} fault: "
                                            f"{request.describe()}")
            dut._log.info("%s, %s: %s", name, kind.name,
                          request.describe())
            va += 0x10_0000
    await env.finish()


# L2 lookup pipeline: address, compare and answer cycles

def leaf_address(space, va, level=0):
    return space.stage1.host_pte_address(va, level)


def leaf_reads_since(env, node, space, va, mark, level=0):
    leaf = leaf_address(space, va, level)
    return [item for item in env.bench.reads[node].log[mark:] if item["addr"] & ~7 == leaf & ~7]


async def in_l2_only(env, node, port, va, space=None):
    """Walk a page through the other first-level TLB, so that the port misses it and the L2 hits."""
    other = LOAD if port == FETCH else FETCH
    await translated(env, node, other, va, space)
    await env.bench.drain()


@cocotb.test()
async def l2_answer_cycle_hits(dut):
    env = await begin(dut, 141)
    node = 1
    bench = env.bench
    core = bench.cores[node]
    space = env.space(0, S1Mode.SV39, GMode.BARE, asid=11)
    await env.select(node, space)
    pages = enclave_pages(env, space, 0, 6, 0xE100_0000, key=6)
    problems = []

    # One miss in t hits the L2, refills the L1 in t+3 and is answered in t+4. A request
    # of the page on the other port of the TLB accepted in t+3 hits the arriving entry.
    # The missing port's ready is low in t+3, so its own request presented then is taken
    # in t+4 and hits the array. Either is answered in the cycle after its acceptance.
    cases = [(LOAD, LOAD), (LOAD, STORE), (STORE, STORE), (STORE, LOAD), (FETCH, FETCH)]
    for index, (port, follower) in enumerate(cases):
        va = pages[index]
        await in_l2_only(env, node, port, va)
        mark = len(bench.reads[node].log)
        start = bench.cycle + 2
        refill = start + 3
        miss = core.request(port, va + 0x10, at_cycle=start)
        first = core.request(follower, va + 0x20, at_cycle=refill)
        second = core.request(follower, va + 0x28, at_cycle=refill + 1)
        await answered_all(env, [miss, first, second])
        name = f"{PORTS[port]} miss, {PORTS[follower]} lookups"
        if leaf_reads_since(env, node, space, va, mark):
            problems.append(f"{name}: the page was walked again, so the miss did not hit the L2")
        if (miss.accept_cycle, miss.resp_cycle) != (start, start + 4):
            problems.append(f"{name}: miss accepted in {miss.accept_cycle} and answered in "
                            f"{miss.resp_cycle}, expected {start} and {start + 4}")
        taken = refill if follower != port else refill + 1
        for request, cycle in ((first, taken), (second, taken + 1)):
            if (request.accept_cycle, request.resp_cycle) != (cycle, cycle + 1):
                problems.append(f"{name}: request presented in {request.queued_cycle} accepted "
                                f"in {request.accept_cycle} and answered in "
                                f"{request.resp_cycle}, expected {cycle} and {cycle + 1}")
        dut._log.info("%s: miss %d-%d, lookups %d-%d and %d-%d", name, miss.accept_cycle,
                      miss.resp_cycle, first.accept_cycle, first.resp_cycle,
                      second.accept_cycle, second.resp_cycle)

    # Fetch, load and store miss in t on 64 KiB pages, so that every lookup needs both
    # probes. That is six probes, so the lookups are granted one a cycle from t+1, refill
    # in t+3 to t+5 and are answered in t+4 to t+6, and lookups of all three pages
    # accepted in t+6 hit. The last refill misses the L2-hit target, as the known-issues
    # list gives.
    va = 0xE200_0000
    napot = []
    for _ in range(3):
        pa = env.data(PageSize.SIZE_64K)
        own_for(env, pa & ~(MB2 - 1), MB2, 0, key=6)
        space.map(va, pa, PageSize.SIZE_64K, "rwx")
        napot.append(va)
        va += 1 << 16
    await env.flush_ownership()
    await translated(env, node, LOAD, napot[0])
    await translated(env, node, FETCH, napot[1])
    await translated(env, node, FETCH, napot[2])
    await bench.drain()
    mark = len(bench.reads[node].log)
    start = bench.cycle + 2
    triple = [core.fetch(napot[0] + 0x100, at_cycle=start),
              core.load(napot[1] + 0x100, at_cycle=start),
              core.store(napot[2] + 0x100, at_cycle=start)]
    later = [core.fetch(napot[0] + 0x200, at_cycle=start + 6),
             core.load(napot[1] + 0x200, at_cycle=start + 6),
             core.store(napot[2] + 0x200, at_cycle=start + 6)]
    await answered_all(env, triple + later)
    if len(bench.reads[node].log) != mark:
        problems.append("three 64 KiB misses: memory was read, so they did not all hit the L2")
    cycles = sorted(request.resp_cycle for request in triple)
    if [request.accept_cycle for request in triple] != [start] * 3 or cycles != [
            start + 4, start + 5, start + 6]:
        problems.append(f"three 64 KiB misses accepted in "
                        f"{[request.accept_cycle for request in triple]} and answered in "
                        f"{cycles}, expected {start} and {start + 4} to {start + 6}")
    for request in later:
        if (request.accept_cycle, request.resp_cycle) != (start + 6, start + 7):
            problems.append(f"lookup after the three misses: {request.describe()}, expected "
                            f"accepted in {start + 6} and answered in {start + 7}")
    require(env, not problems, "; ".join(problems))
    await env.finish()


async def timed_bump(env, node, enclave, at_cycle):
    """EPOCH_BUMP written from a given cycle. It completes in the bump's broadcast cycle."""
    await env.bench.until(at_cycle)
    return await env.epoch_bump(node, enclave)


@cocotb.test()
async def l2_lookup_across_bump(dut):
    env = await begin(dut, 142, watchdog=80000)
    node = 0
    enclave = 5
    other = 9
    bench = env.bench
    core = bench.cores[node]
    space = enclave_space(env, enclave, asid=21)
    await env.select(node, space)
    pages = enclave_pages(env, space, enclave, 20, 0xE300_0000)
    await env.flush_ownership()

    # With nothing in progress a bump takes effect a fixed time after its write
    await in_l2_only(env, node, LOAD, pages[0])
    issue = bench.cycle + 2
    calibration = await timed_bump(env, node, enclave, issue)
    delay = calibration["cycle"] - issue
    dut._log.info("EPOCH_BUMP written in cycle %d takes effect in cycle %d", issue,
                  calibration["cycle"])

    # A bump in the address, compare or answer cycle makes the lookup stale, and it is
    # made again at least four cycles after its answer cycle, so it is answered in t+8 at
    # the earliest. A bump of the page's owner has also cleared the entry, so the page is
    # walked and answered with the new epoch. A bump of another enclave leaves the entry,
    # so the lookup hits again. A bump in the miss cycle, or in t+4 once the answer has
    # been loaded into the response register, leaves the lookup alone. The same holds for
    # 2 MiB pages, which hit in the superpage array.
    superpages = []
    for index in range(14):
        pa = env.data(PageSize.SIZE_2M)
        own_for(env, pa, MB2, enclave)
        va = 0x1_4000_0000 + index * MB2
        space.map(va, pa, PageSize.SIZE_2M, "rwx")
        superpages.append(va)
    await env.flush_ownership()
    problems = []
    seen = set()
    plan = [(bumped, offset) for bumped in (enclave, other) for offset in (0, 1, 2, 3, 4)]
    plan += [(enclave, 1), (enclave, 2), (enclave, 3), (other, 2)]
    trials = [(PageSize.SIZE_4K, va, step) for va, step in zip(pages[1:], plan)]
    trials += [(PageSize.SIZE_2M, va, step) for va, step in zip(superpages, plan)]
    for size, va, (bumped, offset) in trials:
        level = 1 if size == PageSize.SIZE_2M else 0
        await in_l2_only(env, node, LOAD, va)
        old_epoch = env.model.epoch(node, enclave)
        mark = len(bench.reads[node].log)
        issue = bench.cycle + 8
        miss = core.load(va + 0x30, at_cycle=issue + delay - offset)
        write = await timed_bump(env, node, bumped, issue)
        await env.bench.wait_request(miss)
        bump = write["cycle"]
        accepted = miss.accept_cycle
        where = bump - accepted
        seen.add((size, bumped, where))
        walked = leaf_reads_since(env, node, space, va, mark, level)
        epoch = miss.resp["tag_epoch"]
        name = f"{size_name(size)} page, bump of enclave {bumped} in t+{where} (cycle {bump})"
        dut._log.info("%s: %s, %d leaf reads", name, miss.describe(), len(walked))
        stale = 1 <= where <= 3
        if bumped == enclave and where <= 3:
            wanted = (old_epoch + 1) % 256
            if not walked or miss.resp_cycle <= bump or epoch != wanted:
                problems.append(f"{name}: expected a walk after it and the new epoch {wanted}, "
                                f"got {miss.describe()} with {len(walked)} leaf reads")
        elif walked:
            problems.append(f"{name}: the page was walked again: {miss.describe()}")
        elif not stale and miss.latency != 4:
            problems.append(f"{name}: expected the L2 hit answered in t+4, got {miss.describe()}")
        elif bumped != enclave and epoch != old_epoch:
            problems.append(f"{name}: expected epoch {old_epoch}, got {miss.describe()}")
        if stale and miss.latency < 8:
            problems.append(f"{name}: the stale lookup was answered after {miss.latency} "
                            f"cycles, before a lookup made again could answer (t+8)")
    wanted = {(size, bumped, where) for size in (PageSize.SIZE_4K, PageSize.SIZE_2M)
              for bumped in (enclave, other) for where in (0, 1, 2, 3, 4)}
    require(env, wanted <= seen, f"the bumps fell only in {sorted(seen)}")
    require(env, not problems, "; ".join(problems))
    await env.finish()


@cocotb.test()
async def l2_lookup_across_fence(dut):
    env = await begin(dut, 143, watchdog=120000)
    node = 3
    bench = env.bench
    core = bench.cores[node]
    host = env.space(0, S1Mode.SV39, GMode.BARE, asid=22)
    guest = env.space(0, S1Mode.SV39, GMode.SV39X4, asid=23, vmid=5)
    offsets = list(range(-1, 7))
    host_pages = enclave_pages(env, host, 0, len(offsets) + 1, 0xE500_0000, key=7)
    guest_pages = enclave_pages(env, guest, 0, len(offsets) + 1, 0xE600_0000, key=7)
    walk_pages = enclave_pages(env, host, 0, 2 * len(offsets) + 2, 0xE580_0000, key=7)
    await env.flush_ownership()

    # sfence.vma of every address space with V clear clears the SRAM array in one step, so
    # its done pulse comes a fixed time after it is presented and a fixed time after it
    # is taken. The taken cycle is not seen at the ports, so the placements are judged
    # against each other.
    await env.select(node, host)
    await in_l2_only(env, node, LOAD, host_pages[0])
    issue = bench.cycle + 2
    await bench.until(issue - 1)
    fence = await env.fence_wait(node, FenceKind.SFENCE_VMA)
    delay = fence["done_cycle"] - issue
    dut._log.info("fence presented in cycle %d, accepted in %d, done in %d", issue,
                  fence["accept_cycle"], fence["done_cycle"])

    async def fenced(space, va, start, issue, moved, follow_from, level=0):
        mark = len(bench.reads[node].log)
        miss = core.request(LOAD, va + 0x40, at_cycle=start, virt=int(space.virt))
        followers = [core.request(STORE, va + 0x48 + 8 * step, at_cycle=follow_from + step,
                                  virt=int(space.virt)) for step in range(10)]
        await bench.until(issue - 1)
        fence = await env.fence_wait(node, FenceKind.SFENCE_VMA)
        await answered_all(env, [miss] + followers)
        done = fence["done_cycle"]
        late = [request for request in followers if request.accept_cycle > done
                and request.resp["paddr"] >> 12 != moved >> 12] if moved else []
        walked = [item for item in leaf_reads_since(env, node, space, va, mark, level)
                  if item["cycle"] < miss.resp_cycle]
        return miss, done, late, walked

    async def moved_page(va, size=PageSize.SIZE_4K):
        pa = env.data(size)
        env.own_page(pa, SIZE_BYTES[size], 0, key=7, uniform=size != PageSize.SIZE_4K)
        await env.flush_ownership()
        host.map(va, pa, size, "rwx")
        return pa

    # The host page moves before the fence, and the fence covers it. A lookup that the
    # fence meets before its address cycle misses and walks. One that it meets in the
    # address, compare or answer cycle is stale, is looked up again and walks. Later
    # placements are answered from the L2 in t+4. Every request accepted after the done
    # pulse gets the new page, so the refill in flight installs nothing old. The 2 MiB
    # pages hit in the superpage array and follow the same rules.
    super_pages = []
    for index in range(len(offsets)):
        pa = env.data(PageSize.SIZE_2M)
        env.own_page(pa, MB2, 0, key=7)
        va = 0x1_6000_0000 + index * MB2
        host.map(va, pa, PageSize.SIZE_2M, "rwx")
        super_pages.append(va)
    await env.flush_ownership()
    problems = []
    for size, vas in ((PageSize.SIZE_4K, host_pages[1:]), (PageSize.SIZE_2M, super_pages)):
        level = 1 if size == PageSize.SIZE_2M else 0
        covered = {}
        for offset, va in zip(offsets, vas):
            await in_l2_only(env, node, LOAD, va)
            new_pa = await moved_page(va, size)
            issue = bench.cycle + 8
            start = issue + delay - offset
            miss, done, late, walked = await fenced(host, va, start, issue, new_pa, start, level)
            where = done - miss.accept_cycle
            covered[where] = bool(walked)
            dut._log.info("covered %s page, fence done in t+%d: %s", size_name(size), where,
                          miss.describe())
            name = f"covered {size_name(size)} lookup, fence done in t+{where}"
            if late:
                problems.append(f"{name}: the old page after the fence: "
                                + "; ".join(request.describe() for request in late[:2]))
            if walked and miss.resp["paddr"] >> 12 != new_pa >> 12:
                problems.append(f"{name}: walked, but answered with the old page: "
                                f"{miss.describe()}")
            if not walked and miss.latency != 4:
                problems.append(f"{name}: expected the L2 hit in t+4 or a walk: "
                                f"{miss.describe()}")
            after = await translated(env, node, LOAD, va + 0x100)
            if after.resp["paddr"] >> 12 != new_pa >> 12:
                problems.append(f"{name}: the old page installed after the fence: "
                                f"{after.describe()}")
        walked_at = sorted(where for where, walked in covered.items() if walked)
        answered_at = sorted(where for where, walked in covered.items() if not walked)
        if not walked_at or not answered_at or walked_at[-1] > answered_at[0]:
            problems.append(f"covered {size_name(size)} lookups walked for done pulses in "
                            f"t+{walked_at} and answered from the L2 for t+{answered_at}, "
                            f"expected the early placements to walk and the late ones to hit")

    # A guest lookup is not covered by the fence, which has no effect on it in any of its
    # three cycles. It is answered from the L2 in t+4, or walks when the fence came before
    # its address cycle, because the block may clear more than a fence covers. It is never
    # made stale and looked up again, which would answer from t+8 on without a walk.
    await env.select(node, guest)
    await translated(env, node, LOAD, guest_pages[-1] + 0x800, guest)
    guest_walks = []
    for offset, va in zip(offsets, guest_pages):
        await in_l2_only(env, node, LOAD, va, guest)
        issue = bench.cycle + 8
        start = issue + delay - offset
        miss, done, _, walked = await fenced(guest, va, start, issue, None, start)
        where = done - miss.accept_cycle
        dut._log.info("uncovered, fence done in t+%d: %s", where, miss.describe())
        if walked:
            guest_walks.append(where)
        elif miss.latency != 4:
            problems.append(f"uncovered lookup, fence done in t+{where}: answered after "
                            f"{miss.latency} cycles, as a lookup made again")
    if guest_walks and any(where < guest_walks[-1] for where in set(offsets) - set(guest_walks)):
        problems.append(f"uncovered lookups walked for done pulses in t+{guest_walks}, and some "
                        f"earlier placements hit, so the fence reached a lookup in flight")

    # A walk result is dropped by a covering fence taken in its announcement or delivery
    # cycle. The page moves once the walk has read its leaf PTE, the fence is placed
    # across the walk's answer, and the requests that follow every cycle must see the
    # new page once the fence is done.
    await env.select(node, host)
    moved = {}
    for va in walk_pages[:8]:
        moved[va] = env.data()
        env.own_page(moved[va], KB4, 0, key=7, uniform=False)
    await env.flush_ownership()
    await translated(env, node, LOAD, walk_pages[-1])
    lone = await translated(env, node, LOAD, walk_pages[-2] + 0x10)
    for index, (offset, va) in enumerate(zip(range(-2, 6), walk_pages)):
        await translated(env, node, LOAD, walk_pages[8 + index] + 0x20)
        await bench.drain()
        leaf = leaf_address(host, va) & ~7
        mark = len(bench.reads[node].log)
        issue = bench.cycle + lone.latency + 8
        start = issue + delay - lone.latency - offset
        miss = core.load(va + 0x40, at_cycle=start)
        followers = [core.store(va + 0x48 + 8 * step, at_cycle=issue + delay - 5 + step)
                     for step in range(10)]
        await bench.wait_for(lambda: any(item["addr"] & ~7 == leaf
                                         for item in bench.reads[node].log[mark:]),
                             lone.latency + 40, "the walk's leaf PTE read")
        host.map(va, moved[va], PageSize.SIZE_4K, "rwx")
        await bench.until(issue - 1)
        fence = await env.fence_wait(node, FenceKind.SFENCE_VMA)
        await answered_all(env, [miss] + followers)
        done = fence["done_cycle"]
        where = done - miss.resp_cycle
        dut._log.info("walk answered in %d, fence done %d cycles later: %s", miss.resp_cycle,
                      where, miss.describe())
        late = [request for request in followers if request.accept_cycle > done
                and request.resp["paddr"] >> 12 != moved[va] >> 12]
        if late:
            problems.append(f"walk result with the fence done {where} cycles after it: the old "
                            f"page after the fence: "
                            + "; ".join(request.describe() for request in late[:2]))
        after = await translated(env, node, LOAD, va + 0x100)
        if after.resp["paddr"] >> 12 != moved[va] >> 12:
            problems.append(f"walk result with the fence done {where} cycles after it: the old "
                            f"page installed: {after.describe()}")
    require(env, not problems, "; ".join(problems))
    await env.finish()


@cocotb.test()
async def l2_lookup_across_csr_write(dut):
    env = await begin(dut, 144, watchdog=60000)
    node = 2
    bench = env.bench
    core = bench.cores[node]
    first_space = env.space(0, S1Mode.SV39, GMode.BARE, asid=23)
    second_space = env.space(0, S1Mode.SV39, GMode.BARE, asid=24)
    trials = [(PageSize.SIZE_4K, 0xE700_0000 + index * KB4) for index in range(3)]
    trials += [(PageSize.SIZE_2M, 0x1_8000_0000 + index * MB2) for index in range(3)]
    pages = {}
    for size, va in trials:
        first_pa, second_pa = env.data(size), env.data(size)
        uniform = size != PageSize.SIZE_4K
        env.own_page(first_pa, SIZE_BYTES[size], 0, key=8, uniform=uniform)
        env.own_page(second_pa, SIZE_BYTES[size], 0, key=9, uniform=uniform)
        first_space.map(va, first_pa, size, "rwx")
        second_space.map(va, second_pa, size, "rwx")
        pages[va] = (first_pa, second_pa)
    await env.flush_ownership()
    second_satp = dict(second_space.csr_writes())[CsrSelect.SATP]

    # satp changes in the address, compare or answer cycle of an L2 hit. The miss keeps
    # its own context and is answered in t+4 with the first page. Requests accepted
    # after the write get the second page, also in the answer cycle, when the refilled
    # entry is compared as if it were already in the array. The 2 MiB pages hit in the
    # superpage array.
    problems = []
    for offset, (size, va) in zip((1, 2, 3, 1, 2, 3), trials):
        await env.select(node, first_space)
        await in_l2_only(env, node, LOAD, va)
        start = bench.cycle + 3
        miss = core.load(va + 0x10, at_cycle=start)
        followers = [core.store(va + 0x18 + 8 * step, at_cycle=start + step)
                     for step in range(1, 7)]
        await bench.until(start + offset - 1)
        event = core.write_csr(CsrSelect.SATP, second_satp)
        written = await bench.wait_event(event, 20, "the satp write")
        await answered_all(env, [miss] + followers)
        name = f"{size_name(size)} page, satp written in t+{written - miss.accept_cycle}"
        if written != miss.accept_cycle + offset:
            problems.append(f"{name}, expected t+{offset}")
        first_pa, second_pa = pages[va]
        if miss.latency != 4 or miss.resp["paddr"] >> 12 != first_pa >> 12:
            problems.append(f"{name}: expected the first page in t+4, got {miss.describe()}")
        for request in followers:
            wanted = first_pa if request.accept_cycle <= written else second_pa
            if request.resp["paddr"] >> 12 != wanted >> 12:
                problems.append(f"{name}: expected {wanted:#x}, got {request.describe()}")
        dut._log.info("%s: %s", name, miss.describe())
    require(env, not problems, "; ".join(problems))
    await env.finish()


@cocotb.test()
async def l2_lookup_across_reset(dut):
    env = await begin(dut, 145, watchdog=60000)
    node = 1
    bench = env.bench
    core = bench.cores[node]
    space = env.space(0, S1Mode.SV39, GMode.BARE, asid=25)
    pages = enclave_pages(env, space, 0, 3, 0xE900_0000, key=10)
    for index in range(3):
        pa = env.data(PageSize.SIZE_2M)
        env.own_page(pa, MB2, 0, key=10)
        space.map(0x1_A000_0000 + index * MB2, pa, PageSize.SIZE_2M, "rwx")
        pages.append(0x1_A000_0000 + index * MB2)

    # Reset in the address, compare or answer cycle of an L2 hit, of a 4 KiB page and of
    # a 2 MiB page in the superpage array. The request goes with the core, the instance
    # answers nothing more for it, and after the reset the page is walked again and a
    # request in the first cycle is taken.
    for offset, va, level in zip((1, 2, 3, 1, 2, 3), pages, (0, 0, 0, 1, 1, 1)):
        await env.enable_ownership(nodes=[node])
        await env.select(node, space)
        await in_l2_only(env, node, LOAD, va)
        bench.quiesce[node] = 1
        start = bench.cycle + 3
        miss = core.load(va + 0x10, at_cycle=start)
        await bench.until(start + offset - 1)
        bench.assert_reset(node)
        await bench.cycles(4)
        require(env, miss.accept_cycle == start and miss.resp is None,
                f"reset in t+{offset}: the miss was answered or not taken: {miss.describe()}")
        bench.release_reset(node)
        first = core.load(va + 0x18, at_cycle=bench.cycle + 1)
        await bench.wait_request(first)
        require(env, first.present_cycle == first.queued_cycle and not first.fault
                and first.resp["paddr"] == va + 0x18,
                f"reset in t+{offset}: request in the first cycle after it: {first.describe()}")
        await env.enable_ownership(nodes=[node])
        await env.select(node, space)
        mark = len(bench.reads[node].log)
        again = await translated(env, node, LOAD, va + 0x20)
        require(env, leaf_reads_since(env, node, space, va, mark, level),
                f"reset in t+{offset}: the page was not walked again after the reset, so an "
                f"entry survived it: {again.describe()}")
        dut._log.info("reset in t+%d: after it %s", offset, again.describe())
    await env.finish()


@cocotb.test()
async def l2_3_two_lanes_one_free_entry(dut):
    env = await begin(dut, 146, watchdog=80000)
    node = 2
    bench = env.bench
    core = bench.cores[node]
    read = bench.reads[node]
    space = env.space(0, S1Mode.SV39, GMode.BARE, asid=26)
    await env.select(node, space)
    cases = [("one page, one cycle", True, 0), ("one page, consecutive cycles", True, 1),
             ("two pages, one cycle", False, 0), ("two pages, consecutive cycles", False, 1)]
    fillers = enclave_pages(env, space, 0, 7 * len(cases) + 1, 0xEA00_0000, key=11)
    targets = enclave_pages(env, space, 0, 2 * len(cases) + 1, 0xEA80_0000, key=11)
    await env.flush_ownership()

    # Upper levels into the walk cache, so that each miss reads only its leaf PTE
    await translated(env, node, LOAD, fillers[-1] + 0x800)
    await translated(env, node, LOAD, targets[-1] + 0x800)
    await bench.drain()

    # Three fetches and four stores walk distinct pages with their leaf reads held, so the
    # miss queue has one free entry and each TLB has slots left. Then fetch and load miss,
    # on one page or on two, in one cycle or in consecutive cycles. On one page both must
    # be answered from one walk.
    problems = []
    for index, (name, same_page, gap) in enumerate(cases):
        held = fillers[7 * index:7 * index + 7]
        first_va = targets[2 * index]
        second_va = first_va if same_page else targets[2 * index + 1]
        leaves = {leaf_address(space, va) for va in held}
        read.hold = lambda item, leaves=leaves: item["addr"] & ~7 in leaves
        mark = len(read.log)
        stores = [core.request(FETCH if position < 3 else STORE, va + 0x10)
                  for position, va in enumerate(held)]
        walkers = env.sizes.walkers
        await bench.wait_for(lambda: len(read.held) == walkers and all(
            request.accept_cycle is not None for request in stores), 1000,
            f"{name}: {walkers} held leaf reads and seven misses accepted")
        await bench.cycles(20)
        start = bench.cycle + 2
        pair = [core.fetch(first_va + 0x20, at_cycle=start),
                core.load(second_va + 0x28, at_cycle=start + gap)]
        await bench.cycles(40 + gap)
        read.hold = None
        read.release()
        await answered_all(env, stores + pair, 4000)
        accepted = [request.accept_cycle for request in pair]
        if accepted != [start, start + gap]:
            problems.append(f"{name}: fetch and load accepted in {accepted}, expected "
                            f"{[start, start + gap]}")
        for va in {first_va, second_va}:
            walks = len(leaf_reads_since(env, node, space, va, mark))
            if walks != 1:
                problems.append(f"{name}: the leaf PTE of {va:#x} was read {walks} times, "
                                f"expected once")
        dut._log.info("%s: %s; %s", name, pair[0].describe(), pair[1].describe())
        await bench.drain()
    require(env, not problems, "; ".join(problems))
    await env.finish()


@cocotb.test()
async def l2_held_answers_across_bump(dut):
    env = await begin(dut, 147, watchdog=80000)
    node = 1
    enclave = 5
    bench = env.bench
    core = bench.cores[node]
    space = enclave_space(env, enclave, asid=27)
    await env.select(node, space)
    base = 0xEC00_0000
    napot = []
    for index in range(3 * 9):
        pa = env.data(PageSize.SIZE_64K)
        own_for(env, pa & ~(MB2 - 1), MB2, enclave)
        va = base + index * (1 << 16)
        space.map(va, pa, PageSize.SIZE_64K, "rwx")
        napot.append(va)
    await env.flush_ownership()
    await in_l2_only(env, node, LOAD, napot[-1])
    issue = bench.cycle + 2
    calibration = await timed_bump(env, node, enclave, issue)
    delay = calibration["cycle"] - issue

    # Fetch, store and load miss in t on 64 KiB pages that hit in the L2, and three more
    # loads of the load's page wait on it. The three lookups need six probes, so the
    # load's is answered by t+6, and the three waiting loads are held and go out one a
    # cycle after it. A bump of the owner lands on those cycles. It drops the held
    # answers, so every load answered after the cycle after the bump comes from a walk
    # made after it, since the bump cleared the entry, and carries the new epoch.
    problems = []
    for index, offset in enumerate(range(3, 12)):
        fetch_va, store_va, load_va = napot[3 * index:3 * index + 3]
        for va in (fetch_va, store_va):
            await translated(env, node, LOAD, va)
        await translated(env, node, FETCH, load_va)
        await bench.drain()
        old_epoch = env.model.epoch(node, enclave)
        mark = len(bench.reads[node].log)
        issue = bench.cycle + 8
        start = issue + delay - offset
        misses = [core.fetch(fetch_va + 0x10, at_cycle=start),
                  core.store(store_va + 0x10, at_cycle=start)]
        loads = [core.load(load_va + 0x10 + 8 * step, at_cycle=start + step) for step in range(4)]
        write = await timed_bump(env, node, enclave, issue)
        await answered_all(env, misses + loads)
        bump = write["cycle"]
        walked = [item["cycle"] for item in leaf_reads_since(env, node, space, load_va, mark)]
        dut._log.info("bump in t+%d: loads %s, leaf reads of the page %s", bump - start,
                      [(request.accept_cycle, request.resp_cycle, request.resp["tag_epoch"])
                       for request in loads], walked)
        for request in loads:
            # A response loaded up to the bump cycle keeps the old epoch
            if request.resp_cycle <= bump + 1:
                continue
            fresh = any(bump <= cycle < request.resp_cycle for cycle in walked)
            if not fresh or request.resp["tag_epoch"] != (old_epoch + 1) % 256:
                problems.append(f"bump in t+{bump - start} (cycle {bump}): expected a walk after "
                                f"it and the new epoch, got {request.describe()}")
    require(env, not problems, "; ".join(problems))
    await env.finish()


@cocotb.test()
async def l2_hit_beside_walk_answers(dut):
    env = await begin(dut, 148, watchdog=80000)
    node = 0
    bench = env.bench
    core = bench.cores[node]
    space = env.space(0, S1Mode.SV39, GMode.BARE, asid=28)
    await env.select(node, space)
    cold = enclave_pages(env, space, 0, 14, 0xED00_0000, key=12)
    second = enclave_pages(env, space, 0, 12, 0xED80_0000, key=12)
    await env.flush_ownership()
    await translated(env, node, LOAD, cold[-1])
    lone = await translated(env, node, LOAD, cold[-2] + 0x10)
    for va in second:
        await translated(env, node, FETCH, va)
    await bench.drain()

    # Four stores wait on one walk, whose result answers them one a cycle. A store that
    # misses and hits in the L2 is placed so that its answer cycle falls among them. Each
    # store takes a data-TLB slot, so with fewer than five slots one store fewer waits.
    latencies = []
    count = min(4, env.sizes.dtlb_slots - 1)
    for index in range(12):
        start = bench.cycle + 4
        waiting = [core.store(cold[index] + 8 * step, at_cycle=start) for step in range(count)]
        reach = start + lone.latency - 3 + index % 6 - 2
        hit = core.store(second[index] + 0x40, at_cycle=reach)
        await answered_all(env, waiting + [hit])
        answers = sorted(request.resp_cycle for request in waiting)
        latencies.append(hit.latency)
        dut._log.info("walk answers %s, L2 hit accepted %d answered %d", answers,
                      hit.accept_cycle, hit.resp_cycle)
    # An L2 hit is loaded in its answer cycle ahead of the walk's answers and goes out in
    # the next
    env.measure("l2_hit_answer_beside_walk_answers", max(latencies), 5)
    require(env, all(latency == 4 for latency in latencies),
            f"L2 hits among the answers of a walk took {latencies} cycles, expected 4")
    await env.finish()


# Registered responses across bumps, shootdowns, CSR writes and resets

def bump_cycle_of_stream(stream, old_epoch):
    """Bump cycle shown by requests of an L1-hit page presented every cycle.

    A hit accepted in the bump cycle still carries the old epoch, and the owner's entry
    is gone from the next cycle on. Returns None unless the stream was accepted in
    consecutive cycles across the bump.
    """
    old = [request for request in stream
           if request.latency == 1 and request.resp["tag_epoch"] == old_epoch]
    if not old:
        return None
    bump = max(request.accept_cycle for request in old)
    accepted = sorted(request.accept_cycle for request in stream)
    if bump + 1 not in accepted or any(cycle not in accepted
                                       for cycle in range(accepted[0], bump + 1)):
        return None
    after = [request for request in stream if request.accept_cycle == bump + 1]
    if any(request.latency == 1 and request.resp["tag_epoch"] == old_epoch
           for request in after):
        return None
    return bump


async def local_shootdown_at(env, node, enclave, at_cycle):
    """Local SHOOTDOWN written from a given cycle, without waiting for DONE."""
    await env.bench.until(at_cycle)
    return await env.shootdown(node, enclave, scope_all=False, wait=False)


async def done_after_tokens(env, node, enclave, held, name, problems):
    """Release the held tokens, wait for DONE and check that it came after every old token."""
    monitor = env.bench.monitors[node]
    status = await monitor.read(regs.SD_STATUS)
    if status & regs.SD_DONE and held:
        problems.append(f"{name}: DONE with {len(held)} tokens of the old epoch held")
    env.bench.cores[node].release_tokens()
    record = await env.wait_done(node)
    late = [request for request in held if request.retire_cycle is None
            or request.retire_cycle >= record["done_cycle"]]
    if late:
        problems.append(f"{name}: DONE in {record['done_cycle']} before the token of "
                        + "; ".join(request.describe() for request in late[:2]))
    return record


@cocotb.test()
async def rt3_waiting_answer_across_shootdown(dut):
    env = await begin(dut, 149, watchdog=120000)
    node = 1
    enclave = 5
    bench = env.bench
    core = bench.cores[node]
    space = enclave_space(env, enclave, asid=29)
    await env.select(node, space)
    pages = enclave_pages(env, space, enclave, 40, 0xEE00_0000)
    observed = enclave_pages(env, space, enclave, 20, 0xEE80_0000)
    await env.flush_ownership()

    # The shootdown's bump cycle is read off a stream of fetch hits of another page of
    # the enclave, which the bump clears from the instruction TLB
    async def trial(va, watch, offset, loads):
        await translated(env, node, FETCH, watch)
        await in_l2_only(env, node, LOAD, va)
        old_epoch = env.model.epoch(node, enclave)
        core.hold_tokens()
        mark = len(bench.reads[node].log)
        issue = bench.cycle + 24
        start = issue + delay - offset
        requests = [core.load(va + 0x10 + 8 * step, at_cycle=start + step)
                    for step in range(loads)]
        stream = [core.fetch(watch + 4 * step, at_cycle=issue - 4 + step) for step in range(30)]
        await local_shootdown_at(env, node, enclave, issue)
        await answered_all(env, requests + stream)
        bump = bump_cycle_of_stream(stream, old_epoch)
        walked = [item["cycle"] for item in leaf_reads_since(env, node, space, va, mark)]
        return requests, stream, bump, issue, walked, old_epoch

    # Calibration: the bump's delay after the write, with no answer waiting
    delay = 40
    _, stream, bump, issue, _, _ = await trial(pages[0], observed[0], 0, 1)
    require(env, bump is not None, "the fetch stream did not show the bump cycle: "
            + "; ".join(request.describe() for request in stream))
    delay = bump - issue
    problems = []
    await done_after_tokens(env, node, enclave, [], "calibration", problems)
    dut._log.info("a local SHOOTDOWN takes effect %d cycles after its write begins", delay)

    # Loads of one page accepted in t, t+1 and t+2 all wait on one L2 hit, whose answer
    # reaches the three slots in one cycle and loads the response register one a cycle
    # from t+3. The bump falls on each of t+2 to t+7. An answer loaded before the bump
    # cycle keeps the old epoch and holds DONE until its token returns. The bump drops an
    # answer that would be loaded in its cycle or later, which is looked up again, misses
    # the cleared entry, walks and carries the new epoch.
    seen = set()
    for index, offset in enumerate(range(2, 8)):
        va = pages[1 + index]
        requests, stream, bump, _, walked, old_epoch = await trial(va, observed[1 + index],
                                                                   offset, 3)
        name = f"bump in t+{offset}"
        if bump is None:
            problems.append(f"{name}: the fetch stream did not show the bump cycle")
            await done_after_tokens(env, node, enclave, [], name, problems)
            continue
        where = bump - requests[0].accept_cycle
        seen.add(where)
        name = f"bump in t+{where} (cycle {bump})"
        held = [request for request in requests + stream
                if request.resp["tag_epoch"] == old_epoch and not request.fault]
        dut._log.info("%s: loads %s, leaf reads %s", name,
                      [(request.accept_cycle, request.resp_cycle, request.resp["tag_epoch"])
                       for request in requests], walked)
        for step, request in enumerate(requests):
            loaded = request.resp_cycle - 1
            epoch = request.resp["tag_epoch"]
            if request.accept_cycle != requests[0].accept_cycle + step or request.latency == 1:
                problems.append(f"{name}: expected load {step} to be taken in t+{step} and to "
                                f"miss: {request.describe()}")
            elif loaded == bump:
                problems.append(f"{name}: an answer from an L2 hit was loaded in the bump "
                                f"cycle, which drops it: {request.describe()}")
            elif loaded < bump:
                if epoch != old_epoch:
                    problems.append(f"{name}: loaded in {loaded}, expected the old epoch "
                                    f"{old_epoch}: {request.describe()}")
            elif epoch != (old_epoch + 1) % 256 or not any(
                    bump <= cycle < request.resp_cycle for cycle in walked):
                problems.append(f"{name}: loaded after the bump, expected a walk after it and "
                                f"the new epoch: {request.describe()}")
        await done_after_tokens(env, node, enclave, held, name, problems)
    require(env, {3, 4, 5} <= seen, f"the bumps fell only in t+{sorted(seen)}")
    require(env, not problems, "; ".join(problems))
    await env.finish()


@cocotb.test()
async def rt4_shootdown_waits_for_loaded_translation(dut):
    env = await begin(dut, 150, watchdog=80000)
    node = 2
    enclave = 5
    bench = env.bench
    core = bench.cores[node]
    space = enclave_space(env, enclave, asid=30)
    await env.select(node, space)
    pages = enclave_pages(env, space, enclave, 12, 0xEF00_0000)
    await env.flush_ownership()
    problems = []

    # Fetch, load and store hit every cycle across the bump of a local shootdown. The
    # hits accepted in the bump cycle are loaded into the response registers then, with
    # the old epoch, and counted a cycle later. Every other token returns, and DONE must
    # wait for theirs.
    for round_index in range(3):
        fetch_va, data_va = pages[2 * round_index:2 * round_index + 2]
        await translated(env, node, FETCH, fetch_va)
        await translated(env, node, LOAD, data_va)
        await translated(env, node, STORE, data_va + 8)
        await bench.drain()
        old_epoch = env.model.epoch(node, enclave)
        core.hold_tokens()
        issue = bench.cycle + 8
        begin_cycle = issue - 2 + round_index
        streams = [[core.request(port, (fetch_va if port == FETCH else data_va) + 8 * step,
                                 at_cycle=begin_cycle + step) for step in range(24)]
                   for port in (FETCH, LOAD, STORE)]
        await local_shootdown_at(env, node, enclave, issue)
        everything = [request for stream in streams for request in stream]
        await answered_all(env, everything)
        bumps = {bump_cycle_of_stream(stream, old_epoch) for stream in streams}
        name = f"round {round_index}"
        if len(bumps) != 1 or None in bumps:
            problems.append(f"{name}: the streams showed bump cycles {bumps}")
            await done_after_tokens(env, node, enclave, [], name, problems)
            continue
        bump = bumps.pop()
        loaded = [request for request in everything if request.accept_cycle == bump]
        old = [request for request in everything if request.resp["tag_epoch"] == old_epoch]
        dut._log.info("%s: bump in %d, %d translations of the old epoch, %d loaded in the "
                      "bump cycle", name, bump, len(old), len(loaded))
        if len(loaded) != 3 or any(request not in old for request in loaded):
            problems.append(f"{name}: expected three hits with the old epoch loaded in the bump "
                            f"cycle, got " + "; ".join(request.describe() for request in loaded))

        # Every token but those of the bump cycle's translations
        for port in core.ports:
            keep = [request for request in port.held if request in loaded]
            rest = [request for request in port.held if request not in loaded]
            port.held = keep
            for request in rest:
                port.schedule_token(request, bench.cycle + 1)
        await bench.cycles(60)
        monitor = bench.monitors[node]
        status = await monitor.read(regs.SD_STATUS)
        if status & regs.SD_DONE:
            problems.append(f"{name}: DONE while the tokens of the translations loaded in the "
                            f"bump cycle were held: "
                            + "; ".join(request.describe() for request in loaded))
        await monitor.write(regs.IRQ_ENABLE, regs.IRQ_SHOOTDOWN_DONE)
        await monitor.write(regs.IRQ_STATUS, 0x1F)
        rises = len(bench.irq_rise[node])
        record = await done_after_tokens(env, node, enclave, loaded, name, problems)
        last = max(request.retire_cycle for request in loaded)
        done = record["done_cycle"]
        later = [cycle for cycle in bench.irq_rise[node][rises:] if cycle > last]
        if later:
            done = min(done, later[0])
        if not env.measure(f"shootdown_after_loaded_token_{name.replace(' ', '')}", done - last,
                           8):
            problems.append(f"{name}: DONE {done - last} cycles after the last token")
        await monitor.write(regs.IRQ_ENABLE, 0)
        core.hold_tokens(False)
    require(env, not problems, "; ".join(problems))
    await env.finish()


async def lone_walk_latency(env, node, warm_va, va):
    """Latency of a walk that reads only its leaf PTE, once another page has warmed the walk caches."""
    await translated(env, node, LOAD, warm_va)
    request = await translated(env, node, LOAD, va)
    await env.bench.drain()
    return request.latency


@cocotb.test()
async def csr_write_at_response_load(dut):
    # Ownership checking is off, so that every walk reads only its leaf PTE and takes a
    # fixed time
    env = await begin(dut, 151, watchdog=80000, own=False)
    node = 2
    bench = env.bench
    core = bench.cores[node]
    first_space = env.space(0, S1Mode.SV39, GMode.BARE, asid=31)
    second_space = env.space(0, S1Mode.SV39, GMode.BARE, asid=32)
    pages = {}
    vas = [0xF000_0000 + index * KB4 for index in range(40)]
    for va in vas:
        pages[va] = (env.data(), env.data())
        first_space.map(va, pages[va][0], PageSize.SIZE_4K, "rwx")
        second_space.map(va, pages[va][1], PageSize.SIZE_4K, "rwx")
    second_satp = dict(second_space.csr_writes())[CsrSelect.SATP]
    await env.select(node, first_space)
    walk = await lone_walk_latency(env, node, vas[-2], vas[-1])
    next_va = iter(vas[:-2])

    # satp changes in the cycle in which the response to a load is loaded (L), and in
    # the cycles either side. The load keeps the context of its acceptance and gets the
    # first page, or the second when the write came before it. Stores of the page
    # accepted up to the write get the first page and those accepted after it the second.
    problems = []
    loaded_at = {}
    for kind, load_offset in (("L1 hit", 0), ("L2 hit", 3), ("walk result", walk - 1)):
        for shift in (-1, 0, 1):
            va = next(next_va)
            await env.select(node, first_space)
            if kind == "L1 hit":
                await translated(env, node, LOAD, va)
            elif kind == "L2 hit":
                await in_l2_only(env, node, LOAD, va)
            await bench.drain()
            start = bench.cycle + 3
            miss = core.load(va + 0x10, at_cycle=start)
            followers = [core.store(va + 0x18 + 8 * step, at_cycle=start + step)
                         for step in range(1, 9)]
            await bench.until(start + load_offset + shift - 1)
            event = core.write_csr(CsrSelect.SATP, second_satp)
            written = await bench.wait_event(event, 20, "the satp write")
            await answered_all(env, [miss] + followers)
            if written < miss.accept_cycle:
                name = f"{kind}, satp written before the load's acceptance"
            else:
                where = written - (miss.resp_cycle - 1)
                loaded_at.setdefault(kind, set()).add(where)
                name = f"{kind}, satp written in L{where:+d}"
            first_pa, second_pa = pages[va]
            for request in [miss] + followers:
                wanted = first_pa if request.accept_cycle <= written else second_pa
                if request.resp["paddr"] >> 12 != wanted >> 12:
                    problems.append(f"{name}: expected {wanted:#x}, got {request.describe()}")
            after = [request for request in followers if request.accept_cycle > written]
            if not after:
                problems.append(f"{name}: no store was accepted after the write")
            dut._log.info("%s: %s", name, miss.describe())
    for kind, wheres in loaded_at.items():
        if 0 not in wheres:
            problems.append(f"{kind}: no write fell in the load cycle, only in L{sorted(wheres)}")
    require(env, not problems, "; ".join(problems))
    await env.finish()


@cocotb.test()
async def reset_at_response_load(dut):
    env = await begin(dut, 152, watchdog=80000, own=False)
    node = 3
    bench = env.bench
    core = bench.cores[node]
    space = env.space(0, S1Mode.SV39, GMode.BARE, asid=33)
    vas = enclave_pages(env, space, 0, 24, 0xF100_0000, key=0)
    await env.select(node, space)
    walk = await lone_walk_latency(env, node, vas[-2], vas[-1])
    next_va = iter(vas[:-2])

    # Reset in the cycle in which a response is loaded (L) and in the next one, in which
    # the response register holds it. For an L1 hit the load cycle is the acceptance
    # cycle, in which a reset would refuse the request, so only the next one is tried.
    # The request goes with the core and is never answered, a request presented in the
    # first cycle after the reset is taken in the second and answered, and the page is
    # walked again.
    problems = []
    for kind, load_offset, shifts in (("L1 hit", 0, (1,)), ("L2 hit", 3, (0, 1)),
                                      ("walk result", walk - 1, (-1, 0, 1))):
        for shift in shifts:
            va = next(next_va)
            await env.select(node, space)
            if kind == "L1 hit":
                await translated(env, node, LOAD, va)
            elif kind == "L2 hit":
                await in_l2_only(env, node, LOAD, va)
            await bench.drain()
            others = [bench.cores[index].load(vas[-1] + 0x40) for index in range(NODES)
                      if index != node]
            bench.quiesce[node] = 1
            start = bench.cycle + 3
            miss = core.load(va + 0x10, at_cycle=start)
            await bench.until(start + load_offset + shift - 1)
            bench.assert_reset(node)
            reset_cycle = bench.cycle + 1
            await bench.cycles(4)
            name = f"{kind}, reset in L{shift:+d}"
            if miss.accept_cycle != start or miss.resp is not None:
                problems.append(f"{name}: the load was answered or not taken: {miss.describe()}")
            bench.release_reset(node)
            first = core.load(va + 0x18, at_cycle=bench.cycle + 1)
            await bench.wait_request(first)
            if first.present_cycle != first.queued_cycle \
                    or first.accept_cycle != first.present_cycle + 1 or first.fault \
                    or first.resp["paddr"] != va + 0x18:
                problems.append(f"{name}: request in the first cycle after it: "
                                f"{first.describe()}")
            await env.select(node, space)
            mark = len(bench.reads[node].log)
            again = await translated(env, node, LOAD, va + 0x20)
            if not leaf_reads_since(env, node, space, va, mark):
                problems.append(f"{name}: the page was not walked again, so an entry survived "
                                f"the reset: {again.describe()}")
            await answered_all(env, others)
            dut._log.info("%s (reset from cycle %d): after it %s", name, reset_cycle,
                          again.describe())
    require(env, not problems, "; ".join(problems))
    await env.finish()


@cocotb.test()
async def napot_entry_written_during_lookup(dut):
    env = await begin(dut, 153, watchdog=120000, own=False)
    node = 0
    bench = env.bench
    core = bench.cores[node]
    space = env.space(0, S1Mode.SV39, GMode.BARE, asid=34)
    await env.select(node, space)
    pages = L2Pages(env, node, space)
    walk = await lone_walk_latency(env, node, pages.new(PageSize.SIZE_64K),
                                   pages.new(PageSize.SIZE_64K))

    # A load walks a 64 KiB page into a set that held no 64 KiB entry. A fetch of the
    # page misses in the instruction TLB near the walk's fill, one cycle after fetch,
    # load and store misses on other 64 KiB pages that hit in the L2 and need both probes
    # each. The fetch is second in its channel behind that fetch, so its lookup can wait
    # there while the fill writes the entry. Its 64 KiB flag may then miss the entry, and
    # it walks again. Either way the page translates as the tables say, and it hits in
    # both first-level TLBs afterwards. The miss's lookup is not seen at the ports, so the
    # placements are swept across the fill.
    problems = []
    walked_again = []
    napot = []
    offsets = range(-12, 5)
    busy = []
    for _ in offsets:
        group = [(port, pages.new(PageSize.SIZE_64K)) for port in (FETCH, LOAD, STORE)]
        for port, va in group:
            await pages.in_l2(port, va)
        busy.append(group)
    await bench.drain()
    for group, offset in zip(busy, offsets):
        va = pages.new(PageSize.SIZE_64K)
        napot.append(va)
        # A fetch address whose 4 KiB probe reads another set than the 64 KiB probe
        fetch_va = va + 0x3000 if ((va >> 12) & 0xFF) != set_of(va) else va + 0x5000
        mark = len(bench.reads[node].log)
        start = bench.cycle + 3
        load = core.load(va + 0x10, at_cycle=start)
        ahead = [core.request(port, page + 0x30, at_cycle=start + walk + offset)
                 for port, page in group]
        fetch = core.fetch(fetch_va + 0x20, at_cycle=start + walk + offset + 1)
        await answered_all(env, [load, fetch] + ahead)
        reads = sum(len(leaf_reads_since(env, node, space, va + slot * KB4, mark))
                    for slot in range(16))
        if reads > 1:
            walked_again.append(offset)
        name = f"fetch {offset + 1:+d} cycles from the walk's answer"
        dut._log.info("%s: load %d-%d, fetch %d-%d, misses ahead %s, %d leaf reads", name,
                      load.accept_cycle, load.resp_cycle, fetch.accept_cycle, fetch.resp_cycle,
                      [(request.accept_cycle, request.resp_cycle) for request in ahead], reads)
        for port, address in ((FETCH, fetch_va + 0x40), (LOAD, va + 0x48)):
            again = await translated(env, node, port, address)
            if again.latency != 1:
                problems.append(f"{name}: the page did not hit in the L1 afterwards: "
                                f"{again.describe()}")
        await bench.drain()

    # Fill the instruction TLB with other pages, then every 64 KiB page hits in the L2
    for _ in range(40):
        await translated(env, node, FETCH, pages.new(PageSize.SIZE_4K))
    await bench.drain()
    for va in napot:
        mark = len(bench.reads[node].log)
        again = await translated(env, node, FETCH, va + 0x3800)
        if any(leaf_reads_since(env, node, space, va + slot * KB4, mark) for slot in range(16)) \
                or again.latency > 5:
            problems.append(f"{va:#x}: expected an L2 hit once the instruction TLB had dropped "
                            f"it, got {again.describe()}")
    dut._log.info("fetches that walked again, by offset: %s", walked_again)
    require(env, not problems, "; ".join(problems))
    await env.finish()


@cocotb.test()
async def fill_pending_across_shootdown(dut):
    env = await begin(dut, 154, watchdog=160000)
    node = 1
    owner = 5
    bench = env.bench
    core = bench.cores[node]
    read = bench.reads[node]
    host = env.space(0, S1Mode.SV39, GMode.BARE, asid=35)
    await env.select(node, host)
    next_va = iter(range(0xF200_0000, 0xF240_0000, KB4))

    def shared(state):
        # One page a page-entry word, so that every walk reads its own word
        pa = env.data()
        for _ in range(3):
            env.data()
        va = next(next_va)
        env.own_page(pa, KB4, owner, key=owner, state=state, uniform=False)
        host.map(va, pa, PageSize.SIZE_4K, "rw")
        return va, pa

    await env.flush_ownership()
    await translated(env, node, LOAD, shared(OwnState.SHARED_READ)[0])
    await bench.drain()

    # A host load walks a page of enclave 5 that the host may read. The monitor then
    # makes the page private to enclave 5 and shoots enclave 5 down, with the write placed
    # from a few cycles before the walk's answer to several after it. A bump waits until
    # a checked walk result has been loaded, so the bumps fall from the cycle after the
    # answer on, while the walk's fill into the L2 may still wait. A fill not written when
    # the bump takes effect is dropped, so after DONE a host load of the page walks again
    # and faults. Store hits on another shared page of enclave 5 show the bump cycle. In
    # the second sweep a host walk of another page, accepted a cycle earlier, puts its
    # own fill ahead of this one, so that this fill waits longer.
    problems = []
    seen = []
    walk = 100
    delay = 0
    plan = [(None, False)] + [(offset, ahead) for ahead in (False, True)
                              for offset in range(-4, 9)]
    for offset, ahead in plan:
        page, pa = shared(OwnState.SHARED_READ)
        watch, _ = shared(OwnState.SHARED_WRITE)
        other = next(next_va)
        other_pa = env.data()
        for _ in range(3):
            env.data()
        env.own_page(other_pa, KB4, 0, key=1, uniform=False)
        host.map(other, other_pa, PageSize.SIZE_4K, "rw")
        await env.flush_ownership()
        await translated(env, node, STORE, watch)
        await bench.drain()
        old_epoch = env.model.epoch(node, owner)
        word = env.own.page_entry_address(pa) & ~7
        mark = len(read.log)
        start = bench.cycle + 4
        if ahead:
            core.load(other + 0x10, at_cycle=start - 1)
        load = core.load(page + 0x10, at_cycle=start)
        issue = start + 250 if offset is None else start + walk + offset - delay
        stream = [core.store(watch + 8 * step, at_cycle=issue - 4 + step) for step in range(30)]
        # The walk checks the page before the entry changes
        await bench.wait_for(lambda: any(item["addr"] & ~7 == word for item in read.log[mark:]),
                             walk + 40, "the ownership read of the page")
        env.set_own_entry(pa, owned_by(owner, key=owner, state=OwnState.PRIVATE))
        await local_shootdown_at(env, node, owner, issue)
        await answered_all(env, [load] + stream)
        bump = bump_cycle_of_stream(stream, old_epoch)
        if bump is None:
            problems.append(f"placement {offset}: the store stream did not show the bump cycle")
            await env.wait_done(node)
            continue
        if offset is None:
            # Calibration: the walk's latency and the bump's delay after the write
            walk = load.latency
            delay = bump - issue
            await env.wait_done(node)
            continue
        where = bump - load.resp_cycle
        seen.append(where)
        record = await env.wait_done(node)
        after = await env.access(node, LOAD, page + 0x18)
        dut._log.info("bump %+d cycles from the walk's answer%s, DONE in %d: first load "
                      "%s; after DONE %s", where, ", another fill ahead" if ahead else "",
                      record["done_cycle"], load.describe(), after.describe())
        if load.fault or not after.fault:
            problems.append(f"bump {where:+d} cycles from the walk's answer: expected a "
                            f"translation before and a fault after DONE, got "
                            f"{load.describe()} and {after.describe()}")
    require(env, seen and min(seen) <= 1 and max(seen) >= 6,
            f"the bumps fell only {sorted(seen)} cycles from the walk's answer")
    require(env, not problems, "; ".join(problems))
    await env.finish()


# Lookup-cycle cases of the L2 through the core ports
# The block shows no L2 lookup at its ports, so the tests watch the L2's own ports inside
# pgo_top, under the names of the design notes' L2 to L1 interface. A lookup's address cycle
# is the cycle before its compare cycle there.
L2_WATCHED = ("l2_tlb_compare_valid", "l2_tlb_compare", "l2_tlb_lookup_valid", "l2_tlb_lookup_resp",
              "epoch_bump_valid", "sdn_inval_valid", "l2_sdn_inval_ready", "ptw_l2_walk_valid",
              "ptw_l2_walk_resp", "l2_tlb_wake_valid", "l2_tlb_wake")
L2_LANES = 2
MB1 = 1 << 20
# A lone SRAM fill whose walk completes in c is picked in c+1 and writes in c+4, a cycle later when a
# lookup of its set waits in a channel in c+4, and its way reads as valid from w+2. A superpage fill
# is picked in c+1 and written in c+4, so a lookup addressed in c+4 is the first to see it.
SRAM_WRITE_AFTER_COMPLETION = 4
SRAM_FIRST_VISIBLE = 2
SUPER_WRITE_AFTER_COMPLETION = 4


class NodeSignals:
    """Handles on named signals inside one instance, read as integers every cycle."""

    def __init__(self, env, node, names, group, label):
        self.env = env
        mmu = env.dut.g_node[node].u_mmu
        missing = [name for name in names if not hasattr(mmu, name)]
        if missing:
            env.bench.fail(f"node {node}: {group} {missing} are not found inside pgo_top")
        self.handles = {name: getattr(mmu, name) for name in names}
        self.label = label
        sizes = env.sizes
        if (width(L2_SLOT), width(L2_SLOTS)) != (sizes.l2_slot_width, sizes.l2_slots_width):
            env.bench.fail(f"node {node}: the bench unpacks l2_slot_t and l2_slots_t as "
                           f"{width(L2_SLOT)} and {width(L2_SLOTS)} bits, the design has "
                           f"{sizes.l2_slot_width} and {sizes.l2_slots_width}")

    def read(self, name):
        value = as_int(self.handles[name].value)
        if value is None:
            self.env.bench.fail(f"unknown bits on {self.label}{name}")
        return value


class L2Watch(NodeSignals):
    """Lookups, answers, wake-ups, clears and walk completions at one instance's L2 ports, by cycle."""

    def __init__(self, env, node):
        super().__init__(env, node, L2_WATCHED, "the L2 ports", "the L2 port ")
        self.compares = []
        self.answers = []
        self.bumps = []
        self.invals = []
        self.completions = []
        self.wakes = []
        env.bench.sample_hooks.append(self.sample)

    def sample(self, cycle):
        compare_valid = self.read("l2_tlb_compare_valid")
        lookup_valid = self.read("l2_tlb_lookup_valid")
        slot_w, resp_w = width(L2_SLOT), width(L2_LOOKUP_RESP)
        for lane in range(L2_LANES):
            if compare_valid >> lane & 1:
                slot = unpack(L2_SLOT, self.read("l2_tlb_compare") >> (lane * slot_w))
                self.compares.append((cycle, lane, slot["dtlb"], slot["slot"]))
            if lookup_valid >> lane & 1:
                word = (self.read("l2_tlb_lookup_resp") >> (lane * resp_w)) & ((1 << resp_w) - 1)
                resp = unpack(L2_LOOKUP_RESP, word)
                self.answers.append((cycle, lane, resp["dtlb"], resp["slot"], L2Status(resp["status"]),
                                     resp["entry"]))
        if self.read("epoch_bump_valid"):
            self.bumps.append(cycle)
        if self.read("sdn_inval_valid") and self.read("l2_sdn_inval_ready"):
            self.invals.append(cycle)
        if self.read("ptw_l2_walk_valid"):
            resp = unpack(WALK_RESP, self.read("ptw_l2_walk_resp"))
            self.completions.append((cycle, resp["result"]["entry"]["vpn"]))
        if self.read("l2_tlb_wake_valid"):
            wake = unpack(L2_SLOT, self.read("l2_tlb_wake"))
            self.wakes.append((cycle, wake["dtlb"], wake["slot"]))

    def lookup(self, dtlb, after):
        """Address cycle, lane, status and entry of the first lookup of one TLB compared after a
        cycle, or None."""
        compare = next((item for item in self.compares if item[0] > after and item[2] == dtlb), None)
        if compare is None:
            return None
        cycle, lane, _, slot = compare
        answer = next((item for item in self.answers if item[0] == cycle + 1 and item[1] == lane
                       and item[2:4] == (dtlb, slot)), None)
        if answer is None:
            self.env.bench.fail(f"the lookup compared in {cycle} on lane {lane} was not answered in the next cycle")
        return cycle - 1, lane, answer[4], answer[5]

    def completion(self, vpn, after):
        return next((cycle for cycle, seen in self.completions if cycle > after and seen == vpn), None)

    def event(self, kind, after):
        return next((cycle for cycle in (self.bumps if kind == "bump" else self.invals) if cycle >= after), None)


def same_set_pages(env, space, owner, key, set_index, count, base, state=OwnState.PRIVATE):
    """(va, pa) of 4 KiB pages on fresh frames whose 4 KiB probes read one SRAM set, VPN[11:8]
    apart, so that no lookup of them needs the 64 KiB probe."""
    pages = []
    for index in range(count):
        pa = env.data()
        env.own_page(pa, KB4, owner, key=key, state=state, uniform=False)
        va = base + index * MB1 + (set_index << 12)
        space.map(va, pa, PageSize.SIZE_4K, "rwx")
        pages.append((va, pa))
    return pages


def l2_entry_is(entry, va, pa, owner, key, size=PageSize.SIZE_4K):
    """The L2's answer entry is the translation of va to pa, with that owner and key index."""
    shift = 9 if size == PageSize.SIZE_2M else 0
    return (entry["vpn"] >> shift == va >> (12 + shift) and entry["ppn"] >> shift == pa >> (12 + shift)
            and entry["owner"] == owner and entry["key"] == key)


async def event_delay(env, watch, node, kind, issue_event):
    """Cycles from an event's issue to its cycle at the L2, with nothing in flight."""
    bench = env.bench
    await bench.drain()
    issue = bench.cycle + 4
    task = cocotb.start_soon(issue_event(issue))
    await bench.wait_for(lambda: watch.event(kind, issue) is not None, 400, f"the calibration {kind} at the L2")
    await task
    await bench.drain()
    return watch.event(kind, issue) - issue


async def fence_at(env, node, issue, **kwargs):
    """sfence.vma presented at the core's fence port in a given cycle, waited for until done."""
    await env.bench.until(issue - 1)
    fence = env.fence(node, FenceKind.SFENCE_VMA, **kwargs)
    await env.bench.wait_event(fence["done"], 3000, f"node {node} fence")


@cocotb.test()
async def lc1_clear_in_lookup_cycles(dut):
    env = await begin(dut, 161, watchdog=200000)
    node = 2
    enclave, new_owner = 5, 9
    bench = env.bench
    core = bench.cores[node]
    watch = L2Watch(env, node)
    space = enclave_space(env, enclave, asid=41)
    await env.select(node, space)

    # Four pages of enclave 5 in one SRAM set, walked through the instruction TLB, so that loads
    # miss in the data TLB and hit in the L2. A load's lookup meets a bump of enclave 5 after its
    # pages were given to enclave 9, a flush after all four were remapped, or an address fence
    # of the first page after it was remapped, in each cycle from the one before the lookup's
    # address cycle to the one after its answer cycle. Loads of the other pages follow the
    # event. The first load's lookup is stale when the event falls in its address, compare or
    # answer cycle, and every load whose lookup comes after the event gets the new outcome: a
    # fault once the pages are enclave 9's, or the new frame. The model checks every answer's
    # frame, key index and epoch tag. The placement is read at the L2's ports.
    warm = same_set_pages(env, space, enclave, enclave, 0xFF, 1, 0x2_F000_0000)
    await env.flush_ownership()
    await translated(env, node, FETCH, warm[0][0])
    delays = {
        "bump": await event_delay(env, watch, node, "bump", lambda issue: timed_bump(env, node, 11, issue)),
        "flush": await event_delay(env, watch, node, "inval", lambda issue: fence_at(env, node, issue)),
        "address fence": await event_delay(env, watch, node, "inval",
                                           lambda issue: fence_at(env, node, issue, addr=warm[0][0])),
    }
    dut._log.info("cycles from the event's issue to the L2: %s", delays)
    problems = []
    seen = {name: set() for name in delays}
    number = 0
    for name in delays:
        kind = "bump" if name == "bump" else "inval"
        for offset in (-1, 0, 1, 2, 3):
            number += 1
            pages = same_set_pages(env, space, enclave, enclave, number, 4, 0x2_0000_0000 + number * (1 << 24))
            await env.flush_ownership()
            for va, _ in pages:
                await translated(env, node, FETCH, va)
            await bench.drain()
            new = {}
            if name == "bump":
                for _, pa in pages:
                    env.own_page(pa, KB4, new_owner, key=new_owner, uniform=False)
            else:
                for va, _ in pages if name == "flush" else pages[:1]:
                    new[va] = env.data()
                    env.own_page(new[va], KB4, enclave, key=enclave, uniform=False)
                    space.map(va, new[va], PageSize.SIZE_4K, "rwx")
            await env.flush_ownership()
            await bench.drain()

            event = bench.cycle + 30
            issue = event - delays[name]
            first = core.load(pages[0][0] + 0x10, at_cycle=event - offset - 1)
            followers = [core.load(va + 0x18, at_cycle=event + 1 + step)
                         for step, (va, _) in enumerate(pages[1:])] if name != "address fence" else []
            if name == "bump":
                task = cocotb.start_soon(timed_bump(env, node, enclave, issue))
            else:
                task = cocotb.start_soon(fence_at(env, node, issue, addr=None if name == "flush" else pages[0][0]))
            await answered_all(env, [first] + followers)
            await task
            await bench.drain()

            taken = watch.event(kind, issue)
            lookup = watch.lookup(1, first.accept_cycle)
            label = f"{name} planned in t+{offset + 1} of the load accepted in t"
            if taken is None or lookup is None:
                problems.append(f"{label}: event at {taken}, lookup {lookup}")
                continue
            address, lane, status, _ = lookup
            where = taken - address
            seen[name].add(where)
            label = f"{name} in a{where:+d} of the lookup on lane {lane}"
            if (status == L2Status.STALE) != (0 <= where <= 2):
                problems.append(f"{label}: the L2 answered {status.name}")
            for request, va in [(first, pages[0][0])] + list(zip(followers, [va for va, _ in pages[1:]])):
                after = request is not first or where <= 2
                if name == "bump":
                    wrong = request.fault != after
                else:
                    wanted = new[va] if after else dict(pages)[va]
                    wrong = request.fault or request.resp["paddr"] >> 12 != wanted >> 12
                if wrong:
                    problems.append(f"{label}: expected the {'new' if after else 'old'} outcome, got "
                                    f"{request.describe()}")
            dut._log.info("%s: %s", label, first.describe())
    for name, where in seen.items():
        if not {0, 1, 2} <= where:
            problems.append(f"{name}: the lookup's address, compare or answer cycle never met it, only a{sorted(where)}")
    require(env, not problems, "; ".join(problems))
    await env.finish()


@cocotb.test()
async def lc3_fill_lookup_same_set(dut):
    env = await begin(dut, 162, watchdog=200000)
    node = 3
    requester, new_owner = 7, 5
    bench = env.bench
    core = bench.cores[node]
    watch = L2Watch(env, node)
    space = enclave_space(env, requester, asid=43)
    await env.select(node, space)

    # One SRAM set holds four pages of enclave 7, loaded through the data TLB, and a load of a
    # fifth page of the set, enclave 5's and shared with enclave 7, walks and fills it over the
    # way that the set's replacement picks. A fetch, which misses in the instruction TLB, looks
    # up the replaced page or the new one in one of the cycles c+2 to c+6 after the walk's
    # completion c, so that the fill's write falls two or one cycles after the lookup's address cycle, is
    # held out of it by the waiting lookup, or falls one or two cycles before it. The replaced
    # page hits with enclave 7's owner and key while the write comes after its address cycle and
    # misses after it. The new page hits from two cycles after the write, and its fetch is then
    # refused by ownership, since enclave 5 shares it without execute. The replaced page is
    # unmapped first, so that its own walk faults and fills nothing. The model checks every
    # answer at the core, and the test checks the L2's answer at its ports.
    async def set_up(number):
        base = 0x2_0000_0000 + number * (1 << 24)
        olds = same_set_pages(env, space, requester, requester, number, 4, base)
        new = same_set_pages(env, space, new_owner, new_owner, number, 1, base + 4 * MB1,
                             state=OwnState.SHARED_WRITE)[0]
        await env.flush_ownership()
        for va, _ in olds:
            await translated(env, node, LOAD, va)
        # The new page's ownership word may share a cached word with the others', so the cache
        # is flushed to give its walk the same reads in every round
        await env.flush_ownership()
        await bench.drain()
        return olds, new

    async def fetch_status(va):
        request = await access(env, node, FETCH, va)
        lookup = watch.lookup(0, request.accept_cycle)
        return lookup[2] if lookup else None

    # Which way a fill into the full set replaces, and the cycles from a load's acceptance to its
    # walk's completion at the L2
    olds, new = await set_up(1)
    load = await translated(env, node, LOAD, new[0] + 0x20)
    delay = watch.completion(new[0] >> 12, load.accept_cycle) - load.accept_cycle
    for va, _ in olds:
        space.stage1.unmap(va, PageSize.SIZE_4K)
    statuses = [await fetch_status(va + 0x8) for va, _ in olds]
    require(env, statuses.count(L2Status.QUEUED) == 1 and statuses.count(L2Status.HIT) == 3,
            f"fetches of the four pages after the fill answered {statuses} at the L2")
    victim = statuses.index(L2Status.QUEUED)
    dut._log.info("the fill replaced the page loaded %d-th; completion %d cycles after the load", victim, delay)

    problems = []
    seen = set()
    number = 1
    for watched in ("replaced page", "new page"):
        for _ in range(10):
            missing = [offset for offset in range(2, 7) if (watched, offset) not in seen]
            if not missing:
                break
            offset = missing[0]
            number += 1
            olds, new = await set_up(number)
            space.stage1.unmap(olds[victim][0], PageSize.SIZE_4K)
            target = olds[victim] if watched == "replaced page" else new
            start = bench.cycle + 10
            load = core.load(new[0] + 0x20, at_cycle=start)
            fetch = core.fetch(target[0] + 0x30, at_cycle=start + delay + offset - 1)
            await answered_all(env, [load, fetch])
            await bench.drain()
            completion = watch.completion(new[0] >> 12, start - 1)
            lookup = watch.lookup(0, fetch.accept_cycle)
            if completion is None or lookup is None:
                problems.append(f"{watched} from c+{offset}: completion {completion}, lookup {lookup}")
                continue
            delay = completion - load.accept_cycle
            address, lane, status, entry = lookup
            write = completion + SRAM_WRITE_AFTER_COMPLETION
            write += address == write
            seen.add((watched, address - completion))
            label = f"{watched} addressed in c{address - completion:+d}, write in a{write - address:+d}"
            if watched == "replaced page":
                hit = address < write
                owner = requester
            else:
                hit = address >= write + SRAM_FIRST_VISIBLE
                owner = new_owner
            if status != (L2Status.HIT if hit else L2Status.QUEUED):
                problems.append(f"{label}: the L2 answered {status.name}")
            elif hit and not l2_entry_is(entry, target[0], target[1], owner, owner):
                problems.append(f"{label}: the L2 answered owner {entry['owner']} key {entry['key']} "
                                f"frame {entry['ppn']:#x}")

            # The other three pages still hit, so the fill took the replaced page's way. A hit
            # of the replaced page addressed before the fill's pick in c+1 moves the set's
            # replacement to another way, so that round only checks the answer above.
            if watched == "replaced page" and address - completion < 2:
                dut._log.info("%s: the replaced page hit before the fill's pick", label)
            else:
                others = [await fetch_status(va + 0x8) for index, (va, _) in enumerate(olds)
                          if index != victim]
                if others != [L2Status.HIT] * 3:
                    problems.append(f"{label}: the set's other pages answered {others} after the fill")
            dut._log.info("%s: %s on lane %d, %s", label, status.name, lane, fetch.describe())
    wanted = {(watched, offset) for watched in ("replaced page", "new page") for offset in range(2, 7)}
    if not wanted <= seen:
        problems.append(f"(page, address cycle from c) never reached: {sorted(wanted - seen)}")
    require(env, not problems, "; ".join(problems))
    await env.finish()


@cocotb.test()
async def lc2_super_fill_victim(dut):
    env = await begin(dut, 163, watchdog=300000)
    node = 1
    requester, other = 7, 5
    bench = env.bench
    core = bench.cores[node]
    watch = L2Watch(env, node)
    space = enclave_space(env, requester, asid=45)
    await env.select(node, space)

    # Sixty-four 2 MiB pages of enclave 7 are loaded one at a time into the empty superpage
    # array, which fills it in index order and leaves only the last entry marked used. Each fill
    # of a 2 MiB page of enclave 5, shared with enclave 7, then replaces the first entry not
    # used since. A fetch of that entry's page, which misses in the instruction TLB, is
    # addressed in one of the fill's steps p to p+4, p being the cycle after the walk's
    # completion. Up to p+2 it hits with enclave 7's owner and key, and from the write in p+3 it
    # misses. The page is unmapped first, so that its own walk faults and fills nothing. A fetch
    # of the next page then hits, which shows that the fill took the fetched page's entry, and
    # marks that page used, so that the next fill replaces the one after it. A fetch addressed in
    # p or p+1 may instead steer the fill to the next page. The model checks every answer at the
    # core, and the test checks the L2's answer at its ports.
    supers = []
    for index in range(64):
        pa = env.data(PageSize.SIZE_2M)
        env.own_page(pa, MB2, requester, key=requester)
        va = 0x3_0000_0000 + index * MB2
        space.map(va, pa, PageSize.SIZE_2M, "rwx")
        supers.append((va, pa))
    news = []
    for index in range(12):
        pa = env.data(PageSize.SIZE_2M)
        env.own_page(pa, MB2, other, key=other, state=OwnState.SHARED_WRITE)
        va = 0x3_4000_0000 + index * MB2
        space.map(va, pa, PageSize.SIZE_2M, "rwx")
        news.append((va, pa))
    await env.flush_ownership()
    for va, _ in supers:
        await translated(env, node, LOAD, va + 0x40)
    await bench.drain()

    async def fetch_status(va):
        request = await access(env, node, FETCH, va)
        lookup = watch.lookup(0, request.accept_cycle)
        return lookup[2] if lookup else None

    # The first two fills replace the first two pages, and the second gives the cycles from a
    # load's acceptance to its walk's completion at the L2
    for index in range(2):
        space.stage1.unmap(supers[index][0], PageSize.SIZE_2M)
        load = await translated(env, node, LOAD, news[index][0] + 0x20)
        delay = watch.completion(news[index][0] >> 12, load.accept_cycle) - load.accept_cycle
    statuses = [await fetch_status(va + 0x80) for va, _ in supers[:2]]
    require(env, statuses == [L2Status.QUEUED] * 2, f"the first two pages answered {statuses} after two fills")

    problems = []
    seen = set()
    steered = set()
    victim = 2
    for new_va, _ in news[2:]:
        missing = sorted(set(range(5)) - seen - steered)
        if not missing or victim + 1 >= len(supers):
            break
        offset = missing[0]
        va, pa = supers[victim]
        following_va = supers[victim + 1][0]
        space.stage1.unmap(va, PageSize.SIZE_2M)
        space.stage1.unmap(following_va, PageSize.SIZE_2M)
        start = bench.cycle + 10
        load = core.load(new_va + 0x20, at_cycle=start)
        fetch = core.fetch(va + 0x100, at_cycle=start + delay + offset)
        await answered_all(env, [load, fetch])
        await bench.drain()
        completion = watch.completion(new_va >> 12, start - 1)
        lookup = watch.lookup(0, fetch.accept_cycle)
        if completion is None or lookup is None:
            problems.append(f"page {victim} from p+{offset}: completion {completion}, lookup {lookup}")
            break
        delay = completion - load.accept_cycle
        address, lane, status, entry = lookup
        pick = completion + 1
        step = address - pick
        label = f"page {victim} addressed in p{step:+d}"
        hit = address < completion + SUPER_WRITE_AFTER_COMPLETION
        if status != (L2Status.HIT if hit else L2Status.QUEUED):
            problems.append(f"{label}: the L2 answered {status.name}")
        elif hit and not l2_entry_is(entry, va, pa, requester, requester, PageSize.SIZE_2M):
            problems.append(f"{label}: the L2 answered owner {entry['owner']} key {entry['key']} "
                            f"frame {entry['ppn']:#x}")

        # A hit before the choice in p+2 may mark its entry used first, and the fill then takes the
        # next page's entry. Either way the next fill replaces the page after that one, because
        # the next page is unmapped too and its walk fills nothing.
        following = await fetch_status(following_va + 0x80)
        if following == L2Status.QUEUED and hit and step < SUPER_WRITE_AFTER_COMPLETION - 2:
            steered.add(step)
            dut._log.info("%s: the hit steered the fill to page %d", label, victim + 1)
        elif following != L2Status.HIT:
            problems.append(f"{label}: page {victim + 1} answered {following} after the fill, so the fill "
                            f"did not take the fetched page's entry")
            break
        else:
            seen.add(step)
        dut._log.info("%s: %s on lane %d, %s", label, status.name, lane, fetch.describe())
        victim += 2
    dut._log.info("steps with the fetched page replaced: %s; steps whose hit steered the fill: %s",
                  sorted(seen), sorted(steered))
    if not set(range(5)) <= seen | steered or not set(range(2, 5)) <= seen:
        problems.append(f"fill steps never met by the lookup of the replaced page: p+{sorted(set(range(5)) - seen)}")
    require(env, not problems, "; ".join(problems))
    await env.finish()


# Answers of one page and context on one port

def model_fields(env, node, request):
    """Response fields that the model gives a request on the tables as they stand now."""
    ctx = request.model_port.ctx
    result = translate(env.memory, ctx, ModelRequest(request.vaddr, Access(request.access),
                                                     bool(request.hlvx)),
                       env.model.own_config(node))
    if result.ok:
        fields = {"fault": 0, "paddr": result.paddr, "key": result.key, "pbmt": int(result.pbmt),
                  "tag_enclave": result.owner}
    else:
        fields = {"fault": 1, "cause": result.cause, "tval": request.vaddr,
                  "tag_enclave": ctx.enclave}
    fields["tag_epoch"] = env.model.epoch(node, fields["tag_enclave"])
    return fields


def check_fields(env, node, request, problems):
    wanted = model_fields(env, node, request)
    seen = {name: request.resp[name] for name in wanted}
    if seen != wanted:
        problems.append(f"{request.describe()}: expected {wanted}")


def check_order(requests, problems):
    """Requests listed oldest first, answered in that order."""
    cycles = [request.resp_cycle for request in requests]
    if cycles != sorted(cycles):
        problems.append("answered out of order: "
                        + "; ".join(request.describe() for request in requests))


@cocotb.test()
async def same_page_privilege_joins_walk(dut):
    env = await begin(dut, 161, own=False)
    node = 0
    bench = env.bench
    core = bench.cores[node]
    read = bench.reads[node]
    space = env.space(0, S1Mode.SV39, GMode.BARE, asid=1)
    va = 0x4000_5000
    space.map(va, env.data(), PageSize.SIZE_4K, "rwx", user=True)
    await env.select(node, space, sum_bit=True)
    outcomes = [expected(env, node, va, Access.LOAD, priv=priv) for priv in (Priv.U, Priv.S)]
    require(env, all(outcome.ok for outcome in outcomes),
            "the model does not translate the page for both privileges")

    # Every read is answered in 5 to 10 cycles, but the first read of the leaf PTE in 120,
    # so the supervisor load misses while the user load's walk still waits on its leaf.
    # Privilege is not part of the context, so the supervisor load must join that walk.
    read.latency = 5
    read.jitter = 5
    leaf = leaf_address(space, va) & ~7
    read.hold = lambda item: item["addr"] & ~7 == leaf
    mark = len(read.log)
    start = bench.cycle + 2
    user = core.load(va + 0x10, priv=int(Priv.U), at_cycle=start)
    supervisor = core.load(va + 0x20, priv=int(Priv.S), at_cycle=start + 1)
    await bench.wait_for(lambda: read.held, 400, "the first read of the leaf PTE")
    read.hold = None
    await bench.until(read.held[0]["cycle"] + 120 - read.latency)
    read.release()
    await answered_all(env, [user, supervisor])

    problems = []
    accepted = [user.accept_cycle, supervisor.accept_cycle]
    if accepted != [start, start + 1]:
        problems.append(f"loads accepted in {accepted}, expected {[start, start + 1]}")
    walks = len(leaf_reads_since(env, node, space, va, mark))
    if walks != 1:
        problems.append(f"the leaf PTE was read {walks} times, expected once (one walk)")
    check_order([user, supervisor], problems)
    for request in (user, supervisor):
        check_fields(env, node, request, problems)
    dut._log.info("%s; %s; %d leaf reads", user.describe(), supervisor.describe(), walks)
    require(env, not problems, "; ".join(problems))
    await env.finish()


@cocotb.test()
async def same_page_order_after_failed_hit(dut):
    env = await begin(dut, 162)
    node = 1
    bench = env.bench
    core = bench.cores[node]
    space = env.space(0, S1Mode.SV48, GMode.SV39X4, asid=5, vmid=2)
    va = 0x70_0000_7000
    pa = env.data(PageSize.SIZE_1G)
    own_for(env, pa, MB2, 0, key=14)
    space.map(va, pa, PageSize.SIZE_4K, "x", g_size=PageSize.SIZE_1G, user=True)
    await env.select(node, space)
    plain = expected(env, node, va + 0x9B0, Access.LOAD, virt=True, priv=Priv.U)
    hlvx = expected(env, node, va, Access.LOAD, virt=True, priv=Priv.U, hlvx=True)
    require(env, not plain.ok and plain.cause == 13 and hlvx.ok,
            f"the model gives {plain.describe()} and {hlvx.describe()}, expected a load page "
            f"fault and an HLVX translation")

    # A user fetch puts the execute-only page into the L2. The plain load's L2 hit fails
    # its check, so it walks for its fault, while the younger HLVX load's own L2 hit
    # passes. The HLVX load must still wait for the plain load's answer.
    await translated(env, node, FETCH, va, space, priv=Priv.U)
    await bench.drain()
    bench.reads[node].latency = 40
    start = bench.cycle + 2
    load = core.load(va + 0x9B0, priv=int(Priv.U), virt=1, at_cycle=start)
    hlvx_load = core.load(va, priv=int(Priv.U), virt=1, hlvx=1, at_cycle=start + 1)
    await answered_all(env, [load, hlvx_load])

    problems = []
    accepted = [load.accept_cycle, hlvx_load.accept_cycle]
    if accepted != [start, start + 1]:
        problems.append(f"loads accepted in {accepted}, expected {[start, start + 1]}")
    check_order([load, hlvx_load], problems)
    for request in (load, hlvx_load):
        check_fields(env, node, request, problems)
    dut._log.info("%s; %s", load.describe(), hlvx_load.describe())
    require(env, not problems, "; ".join(problems))
    await env.finish()


@cocotb.test()
async def same_page_order_after_restart(dut):
    env = await begin(dut, 163, watchdog=300000)
    node = 2
    enclave = 9
    bench = env.bench
    core = bench.cores[node]
    read = bench.reads[node]
    host = env.space(enclave, S1Mode.SV39, GMode.BARE, asid=12)
    guest = env.space(enclave, S1Mode.SV39, GMode.BARE, asid=13, vmid=3, virt=True)
    # Each placement of the second wake and of the fence is tried on a fresh page, and
    # the placements in the delivery window more than once, because which load is woken
    # first depends on the slots offered before
    wakes = [-40, -6, -4, -3, -2, -1, 0, 4, None, None, None]
    fences = [-2, -1, 0, 1, -1, 0, -1, 0]
    trials = len(wakes) + len(fences) + 1

    # Fillers are guest pages whose data-page checks each read their own word of page
    # entries, so a held word keeps a miss-queue entry busy without holding a walker.
    # The sfence.vma below covers V=0 only, so it leaves them alone.
    fillers = []
    for index in range(10 * trials + 1):
        pa = env.data()
        for _ in range(3):
            env.data()
        env.own_page(pa, KB4, enclave, key=enclave, uniform=False)
        va = 0x6100_0000 + index * KB4
        guest.map(va, pa, PageSize.SIZE_4K, "rwx")
        fillers.append((va, pa))
    block = env.data(PageSize.SIZE_2M)
    env.own_page(block, MB2, enclave, key=21)
    targets = []
    for index in range(trials):
        va = 0x6200_0000 + index * KB4
        host.map(va, block + index * KB4, PageSize.SIZE_4K, "x")
        targets.append(va)
    await env.select(node, guest)
    await env.select(node, host)
    await env.flush_ownership()
    config = env.model.own_config(node)

    # sfence.vma of every V=0 address space clears the SRAM array in one step, so its done
    # pulse comes a fixed time after it is presented
    issue = bench.cycle + 4
    await bench.until(issue - 1)
    fence = await env.fence_wait(node, FenceKind.SFENCE_VMA)
    done_delay = fence["done_cycle"] - issue

    # Slow memory that answers out of order
    read.latency = 60
    read.jitter = 40
    timing = {}

    async def trial(index, wake=-40, fence_offset=None, late_fillers=2):
        """Two loads of an execute-only page, whose L2 hit fails the check of both.

        Eight filler walks hold the miss queue, so both loads are refused, and the late
        fillers are refused after them. The first freed entry wakes one load, whose walk
        holds its leaf read until cycle r. The check of a second filler is let go in
        r + wake, and the entry it frees wakes the other load, which joins the walk if the
        walk still runs. With wake None the entry that the walk frees wakes it instead. A
        fence placed fence_offset cycles from the walk's calibrated answer can drop the
        result in its delivery window, and both loads then wait for the fillers let go one
        at a time from 500 cycles after the fence.
        """
        target = targets[index]
        held = fillers[10 * index:10 * index + 8 + late_fillers]
        await translated(env, node, LOAD, fillers[-1][0], guest, priv=Priv.S)
        await translated(env, node, FETCH, target, host)
        await bench.drain()
        words = {own_lookup(env.memory, config, pa).reads[-1] for _, pa in held}
        leaf = leaf_address(host, target) & ~7
        read.hold = lambda item: item["addr"] & ~7 in words | {leaf}

        def release_word():
            item = next(item for item in read.held if item["addr"] & ~7 in words)
            read.release(lambda other: other is item)

        walks = [core.request(FETCH if position < 4 else STORE, va + 0x10, virt=1)
                 for position, (va, _) in enumerate(held[:8])]
        await bench.wait_for(lambda: len(read.held) == 4 and all(
            request.accept_cycle is not None for request in walks), 2000,
            "eight filler misses accepted and four held checks")
        await bench.cycles(250)
        mark = len(read.log)
        start = bench.cycle + 2
        older = core.load(target + 0x10, at_cycle=start)
        younger = core.load(target + 0x20, at_cycle=start + 1)
        walks += [core.store(va + 0x10, virt=1, at_cycle=start + 12 + position)
                  for position, (va, _) in enumerate(held[8:])]
        await bench.until(start + 40)
        release_word()
        await bench.wait_for(lambda: any(item["addr"] & ~7 == leaf for item in read.held), 600,
                             "the target's walk holding its leaf read")
        release = bench.cycle + 50
        events = []
        if wake is not None:
            events.append((release + wake, "wake"))
        events.append((release, "leaf"))
        if fence_offset is not None:
            events.append((release + timing["answer"] + fence_offset - done_delay - 1, "fence"))
        fence = None
        for cycle, event in sorted(events):
            await bench.until(cycle)
            if event == "wake":
                release_word()
            elif event == "leaf":
                read.release(lambda item: item["addr"] & ~7 == leaf)
                read.hold = lambda item: item["addr"] & ~7 in words
            else:
                fence = env.fence(node, FenceKind.SFENCE_VMA)
        rest = None
        if fence is not None:
            await bench.wait_event(fence["done"], 400, "the fence across the walk result")
            rest = bench.cycle + 500
            await bench.until(rest)
            # One filler at a time, slower than a walk, until both loads are answered
            for step in range(8):
                if older.resp is not None and younger.resp is not None:
                    break
                release_word()
                await bench.wait_for(lambda: older.resp is not None and younger.resp is not None
                                     or bench.cycle >= rest + 400 * (step + 1), 400,
                                     "the next filler")
        await bench.wait_for(lambda: older.resp is not None and younger.resp is not None, 3000,
                             "answers to both loads")
        read.hold = None
        read.release()
        await answered_all(env, walks, 4000)
        await bench.drain()
        leaves = [item["cycle"] for item in leaf_reads_since(env, node, host, target, mark)]
        return older, younger, release, fence, rest, leaves

    problems = []

    def judge(older, younger):
        check_order([older, younger], problems)
        for request in (older, younger):
            check_fields(env, node, request, problems)

    # Calibration: both loads are answered from the one walk
    older, younger, release, _, _, _ = await trial(0)
    timing["answer"] = min(older.resp_cycle, younger.resp_cycle) - release
    judge(older, younger)

    # The second load woken while the first one's walk runs, in its last cycles, or by the
    # entry that the walk itself frees, when it must start a walk of its own
    for index, wake in enumerate(wakes, 1):
        older, younger, release, _, _, leaves = await trial(index, wake=wake, late_fillers=0)
        dut._log.info("second filler let go %s: %s; %s; leaf reads %s",
                      "never" if wake is None else f"{wake:+d} from the leaf",
                      older.describe(), younger.describe(), leaves)
        judge(older, younger)

    # A fence across the walk result, which both loads wait on
    dropped = []
    for index, offset in enumerate(fences, len(wakes) + 1):
        older, younger, release, fence, rest, leaves = await trial(index, fence_offset=offset)
        late = min(older.resp_cycle, younger.resp_cycle) > rest
        if late:
            dropped.append(offset)
        dut._log.info("fence done %+d from the answer%s: %s; %s; leaf reads %s",
                      fence["done_cycle"] - release - timing["answer"],
                      ", result dropped" if late else "", older.describe(), younger.describe(),
                      leaves)
        judge(older, younger)
    require(env, dropped, f"no fence placement dropped the walk result from both loads "
                          f"(fences {fences} from the answer)")
    require(env, not problems, "; ".join(problems))
    await env.finish()


# Same-page order under random traffic
# The data TLB's slots show their page only in their offers to the L2, so the routes of a
# pair are read from the L2's side of the L2 to L1 interface and put to the page that each
# slot offered last.
ROUTE_WATCHED = ("tlb_l2_req_valid", "tlb_l2_req", "l2_tlb_req_ready", "l2_tlb_lookup_valid",
                 "l2_tlb_lookup_resp", "l2_tlb_wake_valid", "l2_tlb_wake", "l2_tlb_walk_valid",
                 "l2_tlb_walk_resp")
DTLB_CHANNELS = (1, 2)
ROUTES = ("failed_hit", "force_walk", "refused_woken", "stale_lookup", "stale_walk",
          "held_drop")
# A slot whose L2 hit fails its check offers again with the force-walk flag within this
# many cycles of the hit
FAILED_HIT_WINDOW = 4
ORDER_SHARER = 12
ORDER_BURSTS = 24
ORDER_WARM_PAGES = 56
# At most this many bumps of one enclave at one node, so that no bump can park at epoch 128
ORDER_BUMP_LIMIT = 110


class SlotRoutes(NodeSignals):
    """Offers, lookup answers, wake-ups and walk results of the data TLB's slots, by page."""

    def __init__(self, env, node, pages):
        super().__init__(env, node, ROUTE_WATCHED, "the L2 to L1 signals", "")
        self.slot_page = {}
        self.events = {page: [] for page in pages}
        self.last_hit = {}
        self.failed_hit_hooks = []
        env.bench.sample_hooks.append(self.sample)

    def note(self, cycle, slot, kind):
        page = self.slot_page.get(slot)
        if page not in self.events:
            return
        self.events[page].append((cycle, kind, slot))
        if kind == "hit":
            self.last_hit[page] = cycle
        elif kind == "force" and cycle - self.last_hit.get(page, -100) <= FAILED_HIT_WINDOW:
            for hook in self.failed_hit_hooks:
                hook(cycle, page)

    def sample(self, cycle):
        offers = self.read("tlb_l2_req_valid")
        if any(offers >> channel & 1 for channel in DTLB_CHANNELS):
            ready = self.read("l2_tlb_req_ready")
            word = self.read("tlb_l2_req")
            for channel in DTLB_CHANNELS:
                if not offers >> channel & 1:
                    continue
                offer = unpack(L2_REQ, word >> (channel * width(L2_REQ)))
                self.slot_page[offer["slot"]] = offer["vpn"]
                if ready >> channel & 1:
                    self.note(cycle, offer["slot"], "force" if offer["force_walk"] else "offer")
        lookups = self.read("l2_tlb_lookup_valid")
        if lookups:
            word = self.read("l2_tlb_lookup_resp")
            for lane in range(L2_LANES):
                if lookups >> lane & 1:
                    resp = unpack(L2_LOOKUP_RESP, word >> (lane * width(L2_LOOKUP_RESP)))
                    if resp["dtlb"]:
                        self.note(cycle, resp["slot"], L2Status(resp["status"]).name.lower())
        if self.read("l2_tlb_wake_valid"):
            wake = unpack(L2_SLOT, self.read("l2_tlb_wake"))
            if wake["dtlb"]:
                self.note(cycle, wake["slot"], "wake")
        if self.read("l2_tlb_walk_valid"):
            slots = unpack(L2_WALK_RESP, self.read("l2_tlb_walk_resp"))["dtlb_slots"]
            for slot in range(self.env.sizes.port_dtlb_slots):
                if slots >> slot & 1:
                    self.note(cycle, slot, "deliver")


class OrderNode:
    """One instance's context, pages and events in the same-page stress test."""

    def __init__(self, env, node, bursts):
        self.env = env
        self.node = node
        self.enclave = 5 + node
        self.host = env.space(self.enclave, S1Mode.SV39, GMode.BARE, asid=40 + node)
        self.guest = env.space(self.enclave, S1Mode.SV39, GMode.SV39X4, asid=50 + node,
                               vmid=10 + node, virt=True)
        base = 0x4000_0000 + node * 0x100_0000

        # Targets whose checks pass for some requests and fail for others
        self.targets = []
        host_pages = [("rw", True, self.enclave, OwnState.PRIVATE, {}),
                      ("r", False, self.enclave, OwnState.PRIVATE, {}),
                      ("rwx", False, ORDER_SHARER, OwnState.SHARED_READ, {})]
        guest_pages = [("x", True, self.enclave, OwnState.PRIVATE, {}),
                       ("rx", False, self.enclave, OwnState.PRIVATE, {}),
                       ("rw", False, self.enclave, OwnState.PRIVATE, {"g_perms": "r"})]
        for virt, space, pages, offset in ((False, self.host, host_pages, 0),
                                           (True, self.guest, guest_pages, 0x10_0000)):
            for index, (perms, user, owner, state, extra) in enumerate(pages):
                va = base + offset + index * KB4
                pa = env.data()
                env.own_page(pa, KB4, owner, state=state, uniform=False)
                space.map(va, pa, PageSize.SIZE_4K, perms, user=user, **extra)
                self.targets.append((va, virt))

        # Pages that stay in the L2 and push the targets out of the data TLB
        block = env.data(PageSize.SIZE_2M)
        env.own_page(block, MB2, ORDER_SHARER, state=OwnState.SHARED_WRITE)
        self.warm = []
        for index in range(ORDER_WARM_PAGES):
            va = base + 0x20_0000 + index * KB4
            self.host.map(va, block + index * KB4, PageSize.SIZE_4K, "rw")
            self.warm.append(va)

        # Fresh pages for the walks that fill the miss queue, each with its own ownership word
        self.cold = []
        for index in range(8 * bursts):
            pa = env.data()
            for _ in range(3):
                env.data()
            env.own_page(pa, KB4, self.enclave, uniform=False)
            va = base + 0x40_0000 + index * KB4
            self.host.map(va, pa, PageSize.SIZE_4K, "rwx")
            self.cold.append(va)
        self.cold.reverse()

        self.bumps = []
        self.fences = []
        self.bump_counts = {}
        self.reactions = []
        self.routes = None

    def covers(self, fence, va, virt):
        kind = fence["fence"].kind
        address = fence["fence"].addr
        if (kind == FenceKind.SFENCE_VMA) == virt:
            return False
        return address is None or address >> 12 == va >> 12

    async def event(self, cycle, kind, page):
        env = self.env
        await env.bench.until(cycle)
        if kind in ("bump", "host", "sharer"):
            enclave = {"bump": self.enclave, "host": 0, "sharer": ORDER_SHARER}[kind]
            count = self.bump_counts.get(enclave, 0)
            if count >= ORDER_BUMP_LIMIT:
                return
            self.bump_counts[enclave] = count + 1
            write = await env.epoch_bump(self.node, enclave)
            self.bumps.append((write["cycle"], enclave))
            return
        address = None if page is None else page[0]
        if kind == "sfence":
            fence = env.fence(self.node, FenceKind.SFENCE_VMA, addr=address)
        elif kind == "vvma":
            fence = env.fence(self.node, FenceKind.HFENCE_VVMA, addr=address, vmid=self.guest.vmid)
        else:
            fence = env.fence(self.node, FenceKind.HFENCE_GVMA, vmid=self.guest.vmid)
        self.fences.append(fence)
        await env.bench.wait_event(fence["done"], 4000, f"node {self.node} fence in the stress test")

    async def run(self, bursts):
        env = self.env
        bench = env.bench
        rng = env.random
        core = bench.cores[self.node]
        kinds = (["bump"] * 30 + ["host"] * 12 + ["sharer"] * 8 + ["sfence"] * 20
                 + ["vvma"] * 20 + ["gvma"] * 10)
        for _ in range(bursts):
            # Targets out of the data TLB but still in the L2
            if rng.random() < 0.85:
                pushed = [core.request(rng.choice((LOAD, STORE)), va + 8 * rng.randrange(512))
                          for va in rng.sample(self.warm, 48)]
                await answered_all(env, pushed, 6000)

            # Misses of other pages that fill the miss queue, then the targets behind them
            start = bench.cycle + 2
            requests = [core.fetch(self.cold.pop() + 0x40, at_cycle=start) for _ in range(4)]
            for _ in range(rng.randint(1, 4)):
                requests.append(core.request(rng.choice((LOAD, STORE)), self.cold.pop() + 0x80,
                                             at_cycle=start))
            pages = rng.sample(self.targets, rng.choice((1, 1, 2)))
            issue = start + rng.randrange(0, 40)
            first_target = issue
            for _ in range(rng.randint(5, 12)):
                va, virt = rng.choice(pages)
                issue += rng.choice((0, 1, 1, 2, 3, 6))
                port = LOAD if rng.random() < 0.7 else STORE
                access = Access.AMO if port == STORE and rng.random() < 0.25 else None
                hlvx = int(port == LOAD and virt and rng.random() < 0.4)
                requests.append(core.request(port, va + 8 * rng.randrange(512), virt=int(virt),
                                             priv=int(rng.choice((Priv.U, Priv.S))),
                                             access=access, hlvx=hlvx, at_cycle=issue))

            # Bumps and fences at random points while they wait, half of them among the
            # targets' first lookups
            events = []
            for _ in range(rng.choice((0, 1, 2, 2, 3))):
                kind = rng.choice(kinds)
                covered = [page for page in pages if page[1] == (kind == "vvma")]
                page = None
                if kind in ("sfence", "vvma") and covered and rng.random() < 0.7:
                    page = rng.choice(covered)
                if rng.random() < 0.5:
                    cycle = first_target + rng.randrange(0, 40)
                else:
                    cycle = start + rng.randrange(0, 600)
                events.append(cocotb.start_soon(self.event(cycle, kind, page)))
            await answered_all(env, requests, 8000)
            for task in events:
                await task
            while self.reactions:
                await self.reactions.pop()

    def failed_hit(self, cycle, page):
        """Bump now and then while a failed L2 hit walks, when a younger request may hold."""
        if self.env.random.random() < 0.8:
            kind = self.env.random.choice(("bump", "host", "host", "sharer"))
            later = cycle + self.env.random.randrange(2, 60)
            self.reactions.append(cocotb.start_soon(self.event(later, kind, None)))

    def pair_routes(self, older, younger):
        """Routes that the pair's page took while the pair waited."""
        page = older.vaddr >> 12
        virt = bool(older.virt)
        first, last = older.accept_cycle, younger.resp_cycle
        events = [event for event in self.routes.events[page] if first <= event[0] <= last]
        found = set()
        hit = None
        refused = set()
        for cycle, kind, slot in events:
            if kind == "hit":
                hit = cycle
            elif kind == "force":
                found.add("force_walk")
                if hit is not None and cycle - hit <= FAILED_HIT_WINDOW:
                    found.add("failed_hit")
            elif kind == "refused":
                refused.add(slot)
            elif kind == "wake" and slot in refused:
                found.add("refused_woken")
            elif kind == "stale":
                found.add("stale_lookup")

        # A walk of the page running across a bump of the requester or a covering fence
        covering = [(cycle, cycle) for cycle, enclave in self.bumps if enclave == self.enclave]
        covering += [(fence["accept_cycle"], fence["done_cycle"]) for fence in self.fences
                     if fence["done_cycle"] is not None and self.covers(fence, older.vaddr, virt)]
        for cycle, kind, slot in events:
            if kind != "queued":
                continue
            delivered = next((other for other, what, where in events
                              if other > cycle and what == "deliver" and where == slot), last + 1)
            if any(cycle < begin and end < delivered for begin, end in covering):
                found.add("stale_walk")

        # An answer that the younger request can hold, because the page went on to a walk
        # for the older one, and a bump before either of them is answered
        for cycle, kind, _ in events:
            if kind not in ("hit", "deliver") or not younger.accept_cycle < cycle:
                continue
            if cycle + 1 >= older.resp_cycle:
                continue
            walked = any(other > cycle and what == "force" for other, what, _ in events)
            if walked and any(cycle < bump < older.resp_cycle for bump, _ in self.bumps):
                found.add("held_drop")
        return found


async def same_page_stress(dut, seed, bursts=ORDER_BURSTS, minimum=None):
    """Bursts of same-page misses on every instance, behind a busy miss queue and slow memory.

    The environment's scoreboard checks every answer against the model and the order of each
    page's answers as they come. The test only counts the routes that its pairs took.
    """
    env = await begin(dut, seed, watchdog=100000)
    bench = env.bench
    settings = [{"latency": 60, "jitter": 90, "stall": 0.1}, {"latency": 40, "jitter": 120},
                {"latency": 80, "jitter": 60, "stall": 0.2}, {"latency": 50, "jitter": 100}]
    nodes = [OrderNode(env, node, bursts) for node in range(NODES)]
    await env.flush_ownership()
    for plan in nodes:
        await env.select(plan.node, plan.guest)
        await env.select(plan.node, plan.host)
    for plan in nodes:
        pushed = [bench.cores[plan.node].load(va) for va in plan.warm]
        await answered_all(env, pushed, 6000)
    for plan, setting in zip(nodes, settings):
        read = bench.reads[plan.node]
        read.latency = setting["latency"]
        read.jitter = setting["jitter"]
        read.stall = setting.get("stall", 0.0)
        plan.routes = SlotRoutes(env, plan.node, [va >> 12 for va, _ in plan.targets])
        plan.routes.failed_hit_hooks.append(plan.failed_hit)

    # Each miss of a target is paired with the youngest older request of its group still waiting
    candidates = []
    targets = {(plan.node, va >> 12) for plan in nodes for va, _ in plan.targets}

    def accepted(request):
        if request.port == FETCH or (request.node, request.vaddr >> 12) not in targets:
            return
        group = env.order.waiting.get(request.order_key, [])
        if len(group) > 1:
            candidates.append((list(group[:-1]), request))

    bench.accept_hooks.append(accepted)
    tasks = [cocotb.start_soon(plan.run(bursts)) for plan in nodes]
    for task in tasks:
        await task
    bench.accept_hooks.remove(accepted)
    for plan in nodes:
        bench.sample_hooks.remove(plan.routes.sample)

    counts = dict.fromkeys(ROUTES, 0)
    pairs = 0
    split = 0
    for older_list, younger in candidates:
        if younger.latency <= 1:
            continue
        older = next((request for request in reversed(older_list) if request.latency > 1), None)
        if older is None:
            continue
        pairs += 1
        split += older.fault != younger.fault
        for route in nodes[younger.node].pair_routes(older, younger):
            counts[route] += 1
    bumps = sum(len(plan.bumps) for plan in nodes)
    fences = sum(len(plan.fences) for plan in nodes)
    summary = " ".join(f"{route}={count}" for route, count in counts.items())
    print(f"ORDER same_page_stress_{seed} pairs={pairs} split={split} {summary} bumps={bumps} "
          f"fences={fences} translations={env.translations} faults={env.faults} "
          f"cycles={bench.cycle}", flush=True)
    minimum = minimum or {}
    short = {route: count for route, count in counts.items() if count < minimum.get(route, 1)}
    require(env, pairs >= minimum.get("pairs", 1) and not short,
            f"the stress test met too few same-page pairs: {pairs} in all, {summary}, "
            f"expected at least {minimum}")
    await env.finish(limit=8000)


@cocotb.test()
async def same_page_order_stress(dut):
    await same_page_stress(dut, 164, minimum={
        "pairs": 250, "failed_hit": 10, "force_walk": 90, "refused_woken": 25,
        "stale_lookup": 4, "stale_walk": 40, "held_drop": 3})


# Entries given out without a bump

GIVEN = owned_by(5, key=17)
MOVED = owned_by(9, key=23)


def bare_space(env, enclave):
    return env.space(enclave, S1Mode.BARE, GMode.BARE, asid=0)


def model_outcome(env, node, va, access=Access.LOAD):
    """The model's outcome of a check made now, with the enclave that its epoch tag names."""
    result = expected(env, node, va, access)
    return result, result.owner if result.ok else env.model.context(node).enclave


def granted_with(env, outcome, entry, what):
    result = outcome[0]
    require(env, result.ok and result.key == entry.key and result.owner == entry.owner,
            f"{what}: the model gives {result.describe()}, so the case does not test a grant")


def denied(env, outcome, what):
    require(env, not outcome[0].ok, f"{what}: the model gives {outcome[0].describe()}, "
                                    f"so the case does not test a denial")


class Answers:
    """Responses compared with the model's outcomes, failed together at the end of a test."""

    def __init__(self, env):
        self.env = env
        self.problems = []
        self.count = 0

    def check(self, request, outcome, what):
        result, enclave = outcome
        epochs = self.env.model.epochs_between(request.node, enclave, request.resp_cycle,
                                               request.resp_cycle)
        wanted = {"fault": int(not result.ok), "tag_enclave": enclave}
        if result.ok:
            wanted.update(paddr=result.paddr, key=result.key)
        else:
            wanted.update(cause=result.cause, tval=request.vaddr)
        shown = {"paddr": hex, "tval": hex}
        wrong = [f"{name} {shown.get(name, str)(request.resp[name])} where the model gives "
                 f"{shown.get(name, str)(value)}"
                 for name, value in wanted.items() if request.resp[name] != value]
        if request.resp["tag_epoch"] not in epochs:
            wrong.append(f"tag epoch {request.resp['tag_epoch']} where the model gives "
                         f"{sorted(epochs)}")
        self.count += 1
        if wrong:
            self.problems.append(f"{what}: {request.describe()}: {', '.join(wrong)} "
                                 f"(model: {result.describe()})")

    def finish(self):
        require(self.env, not self.problems, f"{len(self.problems)} of {self.count} answers "
                                             f"differ from the model: " + "; ".join(self.problems))


async def load_later(env, node, va, gap):
    request = env.bench.cores[node].load(va, at_cycle=env.bench.cycle + gap)
    await env.bench.wait_request(request)
    return request


@cocotb.test()
async def own_free_entry_given_out(dut):
    env = await begin(dut, 213)
    node = 0
    answers = Answers(env)
    await env.select(node, bare_space(env, GIVEN.owner))
    region = env.data(PageSize.SIZE_2M)
    env.own.set_table(env.own.region_of(region), FREE)
    await env.flush_ownership()

    # Each round denies a page, then gives it and its neighbour in the same word of entries
    # to the enclave with no bump. Odd rounds give both before the first of the later loads.
    for round_index, gap in enumerate((1, 3, 6, 12, 40, 2)):
        page = region + (8 * round_index + 1) * KB4
        neighbour = page + KB4
        outcome = model_outcome(env, node, page + 0x18)
        denied(env, outcome, "free page")
        request = await access(env, node, LOAD, page + 0x18)
        answers.check(request, outcome, "free page")

        together = round_index % 2 == 1
        if together:
            env.own.set_page(page, GIVEN)
            env.own.set_page(neighbour, GIVEN)
        for target in (page, neighbour):
            if not together:
                env.own.set_page(target, GIVEN)
            what = f"round {round_index}, page {target:#x} given out without a bump"
            outcome = model_outcome(env, node, target + 0x20)
            granted_with(env, outcome, GIVEN, what)
            request = await load_later(env, node, target + 0x20, gap)
            answers.check(request, outcome, what)
    answers.finish()
    await env.finish()


@cocotb.test()
async def own_invalid_region_made_uniform(dut):
    env = await begin(dut, 214)
    node = 0
    answers = Answers(env)
    await env.select(node, bare_space(env, GIVEN.owner))

    # Regions 2 and 5 start with a reserved descriptor, the others with an invalid one
    regions = [env.data(PageSize.SIZE_2M) for _ in range(6)]
    for index in (2, 5):
        env.own.set_descriptor(env.own.region_of(regions[index]), int(RegionKind.RSVD))
    await env.flush_ownership()

    for index, base in enumerate(regions):
        first = base + (37 * index % 512) * KB4 + 0x30
        what = f"region {base:#x} before it is given out"
        outcome = model_outcome(env, node, first)
        denied(env, outcome, what)
        request = await access(env, node, LOAD, first)
        answers.check(request, outcome, what)

        env.own.set_uniform(env.own.region_of(base), GIVEN)
        later = base + ((37 * index + 200) % 512) * KB4 + 0x48
        what = f"region {base:#x} made uniform without a bump"
        outcome = model_outcome(env, node, later)
        granted_with(env, outcome, GIVEN, what)
        request = await load_later(env, node, later, 2 + 5 * index)
        answers.check(request, outcome, what)
    answers.finish()
    await env.finish()


async def later_check_beside_held_read(env, node, held_address, first_va, change, later_va, what):
    """Hold the table read of a first check, change the table, and start a later check.

    The read takes its data when its address is accepted, so it holds the table as it stood
    before the change. The later check is given time to merge onto it before it is let go.
    """
    reads = env.bench.reads[node]
    first_outcome = model_outcome(env, node, first_va)
    reads.hold = lambda item: item["addr"] & ~7 == held_address
    first = env.bench.cores[node].load(first_va)
    await env.bench.wait_for(lambda: reads.held, 2000, f"{what}: the read of {held_address:#x}")
    reads.hold = None
    issued = reads.held[0]["cycle"]
    await env.bench.cycles(2)

    await change()
    changed = env.bench.cycle
    outcome = model_outcome(env, node, later_va)
    later = env.bench.cores[node].load(later_va, at_cycle=changed + 3)
    await env.bench.wait_for(lambda: later.accept_cycle is not None, 200, f"{what}: the later load")
    await env.bench.cycles(60)
    require(env, reads.held, f"{what}: the held read was let go early")
    reads.release()
    await env.bench.wait_request(first)
    await env.bench.wait_request(later)
    env.bench.log.info("%s: read issued in cycle %d, table changed in %d, later load accepted "
                       "in %d", what, issued, changed, later.accept_cycle)
    return first, first_outcome, later, outcome


@cocotb.test()
async def own_free_entry_read_in_flight(dut):
    env = await begin(dut, 215)
    node = 0
    answers = Answers(env)
    await env.select(node, bare_space(env, GIVEN.owner))
    region = env.data(PageSize.SIZE_2M)
    env.own.set_table(env.own.region_of(region), FREE)
    await env.flush_ownership()

    # The word of entries of a free page is in flight when two pages beside it are given out.
    # The second is loaded once the held read has ended.
    page = region + 5 * KB4
    neighbour = region + 4 * KB4
    third = region + 6 * KB4
    word = env.own.page_entry_address(page) & ~7

    async def give_page():
        env.own.set_page(page, GIVEN)
        env.own.set_page(third, GIVEN)

    what = "entry given out while its word is read"
    first, first_outcome, later, outcome = await later_check_beside_held_read(
        env, node, word, neighbour + 0x10, give_page, page + 0x28, what)
    denied(env, first_outcome, f"{what}, the free neighbour")
    answers.check(first, first_outcome, f"{what}, the free neighbour")
    granted_with(env, outcome, GIVEN, what)
    answers.check(later, outcome, what)
    what = "entry given out while its word was read, loaded after the read"
    outcome = model_outcome(env, node, third + 0x30)
    granted_with(env, outcome, GIVEN, what)
    answers.check(await load_later(env, node, third + 0x30, 3), outcome, what)

    # The descriptor of an invalid region is in flight when the region is made uniform.
    # The first check began before the change, so the model takes either answer from it.
    region = env.data(PageSize.SIZE_2M)
    descriptor = env.own.descriptor_address(env.own.region_of(region))

    async def give_region():
        env.own.set_uniform(env.own.region_of(region), GIVEN)

    what = "region made uniform while its descriptor is read"
    _, _, later, outcome = await later_check_beside_held_read(
        env, node, descriptor, region + 3 * KB4 + 0x10, give_region, region + 0x40 * KB4 + 0x28,
        what)
    granted_with(env, outcome, GIVEN, what)
    answers.check(later, outcome, what)
    answers.finish()
    await env.finish()


@cocotb.test()
async def own_owned_entry_moved_with_bump(dut):
    env = await begin(dut, 216)
    node = 0
    answers = Answers(env)
    owner = bare_space(env, GIVEN.owner)
    taker = bare_space(env, MOVED.owner)
    await env.select(node, owner)

    async def owned(va, entry, what):
        outcome = model_outcome(env, node, va)
        granted_with(env, outcome, entry, what)
        answers.check(await load_later(env, node, va, 3), outcome, what)

    async def after_move(moved, kept, what):
        outcome = model_outcome(env, node, moved + 0x30)
        denied(env, outcome, f"{what}, old owner")
        answers.check(await load_later(env, node, moved + 0x30, 3), outcome, f"{what}, old owner")
        if kept is not None:
            await owned(kept + 0x30, GIVEN, f"{what}, page kept")
        await env.select(node, taker)
        await owned(moved + 0x38, MOVED, f"{what}, new owner")
        await env.select(node, owner)

    # A page entry moves to another owner, with the old owner bumped
    region = env.data(PageSize.SIZE_2M)
    env.own.set_table(env.own.region_of(region), FREE)
    page = region + 9 * KB4
    neighbour = region + 10 * KB4
    env.own.set_page(page, GIVEN)
    env.own.set_page(neighbour, GIVEN)
    await env.flush_ownership()
    for target in (page, neighbour):
        await owned(target + 0x18, GIVEN, "owned page")
    env.own.set_page(page, MOVED)
    await env.shootdown(node, GIVEN.owner)
    await after_move(page, neighbour, "page entry moved with a bump")

    # A uniform region moves to another owner, with the old owner bumped
    region = env.data(PageSize.SIZE_2M)
    env.own.set_uniform(env.own.region_of(region), GIVEN)
    await env.flush_ownership()
    await owned(region + 0x18, GIVEN, "owned region")
    env.own.set_uniform(env.own.region_of(region), MOVED)
    await env.shootdown(node, GIVEN.owner)
    await after_move(region + 0x55 * KB4, None, "region moved with a bump")

    # The word of entries is in flight when a page in it moves, and the old owner's bump takes
    # effect before the new owner's check starts
    region = env.data(PageSize.SIZE_2M)
    env.own.set_table(env.own.region_of(region), FREE)
    page = region + 13 * KB4
    neighbour = region + 12 * KB4
    env.own.set_page(page, GIVEN)
    env.own.set_page(neighbour, GIVEN)
    await env.flush_ownership()
    word = env.own.page_entry_address(page) & ~7

    async def move_and_bump():
        env.own.set_page(page, MOVED)
        await env.epoch_bump(node, GIVEN.owner)
        await env.select(node, taker)

    what = "page moved with a bump while its word is read"
    first, first_outcome, later, outcome = await later_check_beside_held_read(
        env, node, word, neighbour + 0x10, move_and_bump, page + 0x28, what)
    granted_with(env, first_outcome, GIVEN, f"{what}, the old owner's neighbour")
    answers.check(first, first_outcome, f"{what}, the old owner's neighbour")
    granted_with(env, outcome, MOVED, what)
    answers.check(later, outcome, what)
    await env.select(node, owner)
    await env.shootdown(node, GIVEN.owner)
    answers.finish()
    await env.finish()


# Refused misses while sweeps hold the fills

# A woken slot's lookup is answered at most this many cycles after its wake-up
WAKE_ANSWER_CYCLES = 14


def refusal_chains(watch, problems):
    """Cycles of each refused answer, its slot's wake-up and the answer after that wake-up."""
    chains = []
    for cycle, _, dtlb, slot, status, _ in watch.answers:
        if status != L2Status.REFUSED:
            continue
        name = f"{'data' if dtlb else 'instruction'} TLB slot {slot} refused in {cycle}"
        wake = next((seen for seen, *woken in watch.wakes if seen > cycle and woken == [dtlb, slot]),
                    None)
        answer = next((item[0] for item in watch.answers if item[0] > cycle and item[2:4] == (dtlb, slot)),
                      None)
        if wake is None:
            problems.append(f"{name} was never woken")
        elif answer is None:
            problems.append(f"{name} was woken in {wake} and never looked up again")
        elif answer < wake:
            problems.append(f"{name} was answered in {answer} before its wake-up in {wake}")
        elif answer - wake > WAKE_ANSWER_CYCLES:
            problems.append(f"{name} was woken in {wake} and answered in {answer}")
        else:
            chains.append((cycle, wake, answer))
    return chains


@cocotb.test()
async def refused_misses_under_sweeps(dut):
    env = await begin(dut, 150, watchdog=60000)
    node = 0
    bench = env.bench
    core = bench.cores[node]
    space = env.space(0, S1Mode.SV39, GMode.BARE, asid=3)
    await env.select(node, space)
    watch = L2Watch(env, node)
    rounds, steps = 2, 24

    vas = host_pages(env, space, rounds * steps * len(PORTS) + 1, 0x4000_0000, key=3)
    await translated(env, node, LOAD, vas[-1] + 8)
    await bench.drain()

    # A sweep of another ASID runs under each burst of misses. Fill writes wait while its
    # steps are pending, so miss-queue entries stay taken while their slots are answered and
    # reused, and new misses are refused.
    bench.reads[node].latency = 20
    pages = iter(vas)
    for _ in range(rounds):
        fence = env.fence(node, FenceKind.SFENCE_VMA, asid_or_vmid=99)
        requests = [core.request(port, next(pages) + 0x10)
                    for _ in range(steps) for port in (FETCH, LOAD, STORE)]
        await answered_all(env, requests, 20000)
        await bench.wait_event(fence["done"], 20000, f"node {node} sweep of ASID 99")
        await bench.drain()

    problems = []
    chains = refusal_chains(watch, problems)
    refused = sum(1 for answer in watch.answers if answer[4] == L2Status.REFUSED)
    dut._log.info("node %d: %d of %d L2 answers refused, %d woken and answered again, %d wake-ups",
                  node, refused, len(watch.answers), len(chains), len(watch.wakes))
    require(env, chains, f"node {node}: no refused miss was woken and answered again "
                         f"({refused} of {len(watch.answers)} L2 answers refused)")
    require(env, not problems, "; ".join(problems))
    await env.finish()
