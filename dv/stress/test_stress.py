"""Liveness and stress tests of four instances on one ring."""

from bisect import bisect_right

import cocotb

from stress_env import (FETCH, KB4, LOAD, MB2, NODES, STORE, StressEnv, SuperTraffic, Traffic,
                        ready_bits)

from model import OUTSTANDING_LIMIT, FenceKind, GMode, OwnState, PageSize, S1Mode

import tb_regs as regs

COUNT_CAP = 255
SUPERPAGE_ENTRIES = 64


async def begin(dut, seed, watchdog, name):
    env = StressEnv(dut, seed=seed, name=name)
    await env.start(watchdog)
    return env


def memory_settings(env, settings):
    for read, setting in zip(env.bench.reads, settings):
        read.latency = setting.get("latency", 40)
        read.jitter = setting.get("jitter", 0)
        read.stall = setting.get("stall", 0.0)


async def answered(env, requests, limit):
    for request in requests:
        await env.bench.wait_request(request, limit)
        env.require(request.resp is not None, f"no answer to {request.describe()}")


# Retried L2 misses in sets flagged for 64 KiB entries

NAPOT_BASE = 0x10_0000_0000
MISS_BASE = 0x20_0000_0000
SETS = range(1, 13)


@cocotb.test()
async def retried_misses_napot_sets(dut):
    env = await begin(dut, 401, 40000, "retried_misses_napot_sets")
    bench = env.bench
    # Latency 40, latency 200, and each with read address backpressure and jitter
    settings = [{"latency": 40}, {"latency": 200},
                {"latency": 40, "stall": 0.5, "jitter": 30},
                {"latency": 200, "stall": 0.3, "jitter": 60}]

    # A 64 KiB page in every set that the misses use. The 4 KiB probe reads set VPN[7:0]
    # and the 64 KiB probe set VPN[11:4], so VPN[11:0] = n * 0x111 puts a miss in set
    # n * 0x11 for both, the set that holds the 64 KiB page at VPN[11:0] = n * 0x110.
    spaces = []
    napot = []
    for node in range(NODES):
        space = env.space(0, S1Mode.SV39, GMode.BARE, asid=20 + node)
        pages = []
        for n in SETS:
            va = NAPOT_BASE + ((n * 0x110) << 12)
            pa = env.data(PageSize.SIZE_64K)
            env.own_page(pa & ~(MB2 - 1), MB2, 0, key=node + 1)
            space.map(va, pa, PageSize.SIZE_64K, "rwx")
            pages.append(va)
        spaces.append(space)
        napot.append(pages)
    await env.flush_ownership()
    for node in range(NODES):
        await env.select(node, spaces[node])
        for va in napot[node]:
            request = await env.access(node, LOAD, va + 0x18, priv=1)
            env.require(not request.fault, f"64 KiB page did not translate: {request.describe()}")

    # The 64 KiB entries sit in the L2: a fetch elsewhere in such a page reads no memory
    for node in range(NODES):
        read = bench.reads[node]
        before = len(read.log)
        request = await env.access(node, FETCH, napot[node][3] + 0x9040, priv=1)
        env.require(not request.fault and len(read.log) == before,
                    f"node {node}: fetch in a walked 64 KiB page read {len(read.log) - before} "
                    f"words, so no 64 KiB entry was installed: {request.describe()}")

    memory_settings(env, settings)
    finished = []
    for wave in range(3):
        # Uniform ownership in the first wave, page entries (two table reads) after it
        plans = []
        for node in range(NODES):
            block = env.data(PageSize.SIZE_2M)
            if wave == 0:
                env.own_page(block, MB2, 0, key=node + 1)
            pages = []
            for n in SETS:
                va = MISS_BASE + wave * 0x1000_0000 + ((n * 0x111) << 12)
                pa = block + n * KB4
                if wave:
                    env.own_page(pa, KB4, 0, key=node + 1, uniform=False)
                spaces[node].map(va, pa, PageSize.SIZE_4K, "rwx")
                pages.append(va)
            plans.append(pages)
        await env.flush_ownership()
        start = bench.cycle + 4
        first = {}
        rest = []
        for node in range(NODES):
            core = bench.cores[node]
            pages = plans[node]
            batch = [core.fetch(va + 0x40, at_cycle=start) for va in pages[:4]]
            batch += [core.load(va + 0x80, at_cycle=start) for va in pages[4:8]]
            batch += [core.store(va + 0xC0, at_cycle=start) for va in pages[8:]]
            first[node] = batch
            # Behind them: the same pages again, and lookups in the 64 KiB sets
            for index, va in enumerate(pages):
                port = (core.fetch, core.load, core.store)[index % 3]
                rest.append(port(va + 0x100 + 8 * index, at_cycle=start))
            for index, va in enumerate(napot[node][:6]):
                rest.append(core.fetch(va + ((index + 5) << 12), at_cycle=start))
        # In the last wave every walk goes stale twice while four misses are parked: a fence,
        # then a bump of the host that also flushes the walk and ownership caches
        if wave == 2:
            await bench.until(start + 30)
            for node in range(NODES):
                env.fence(node, FenceKind.SFENCE_VMA)
            env.counts["fences"] += NODES
            await bench.until(start + 90)
            bumps = [cocotb.start_soon(env.epoch_bump(node, 0)) for node in range(NODES)]
            for task in bumps:
                await task
            env.counts["bumps"] += NODES
        for node in range(NODES):
            await answered(env, first[node], 10000)
        await answered(env, rest, 10000)
        for node in range(NODES):
            batch = first[node]
            last_accept = max(request.accept_cycle for request in batch)
            first_answer = min(request.resp_cycle for request in batch)
            env.require(last_accept < first_answer,
                        f"wave {wave} node {node}: the twelve misses were not all held at once "
                        f"(last accepted {last_accept}, first answered {first_answer})")
            faults = [request.describe() for request in batch if request.fault]
            env.require(not faults, f"wave {wave} node {node}: misses faulted: {faults[:3]}")
            span = max(request.resp_cycle for request in batch) - start
            finished.append(span)
            bench.log.info("wave %d node %d (%s): twelve misses answered within %d cycles",
                           wave, node, settings[node], span)
    env.require(all(len(core.fences_done) == 1 for core in bench.cores),
                "scenario: the fence of the last wave did not complete at every instance")
    memory_settings(env, [{"latency": 40}] * NODES)
    await env.finish(miss_spans="/".join(str(span) for span in finished))


# Outstanding limit on every instance

@cocotb.test()
async def outstanding_limit_all_instances(dut):
    env = await begin(dut, 402, 30000, "outstanding_limit_all_instances")
    bench = env.bench
    sharer = 9
    plans = []
    for node in range(NODES):
        space = env.space(0, S1Mode.SV39, GMode.BARE, asid=30 + node)
        host, _ = env.enclave_pages(space, 0, 4, 0x30_0000_0000, key=node)
        shared_block = env.data(PageSize.SIZE_2M)
        env.own_page(shared_block, MB2, sharer, key=sharer, state=OwnState.SHARED_WRITE)
        shared = []
        for index in range(4):
            va = 0x31_0000_0000 + index * KB4
            space.map(va, shared_block + index * KB4, PageSize.SIZE_4K, "rwx")
            shared.append(va)
        cold_block = env.data(PageSize.SIZE_2M)
        env.own_page(cold_block, MB2, 0, key=node)
        cold = []
        for index in range(24):
            va = 0x32_0000_0000 + index * 5 * KB4
            space.map(va, cold_block + index * KB4, PageSize.SIZE_4K, "rwx")
            cold.append(va)
        plans.append((space, [va for va, _ in host], shared, cold))
    for node, (space, host, shared, _) in enumerate(plans):
        await env.select(node, space)
        await env.warm(node, host + shared, ports=(LOAD, STORE))
        await env.warm(node, host, ports=(FETCH,))
    await bench.drain()

    # Every response and token from here on, per instance
    resp_cycles = [[] for _ in range(NODES)]
    token_cycles = [[] for _ in range(NODES)]
    ready_problems = []
    peak = [0] * NODES

    def on_response(request):
        resp_cycles[request.node].append(request.resp_cycle)

    def on_retire(request):
        token_cycles[request.node].append(request.retire_cycle)

    def watch(cycle):
        for node in range(NODES):
            held = (bisect_right(resp_cycles[node], cycle)
                    - bisect_right(token_cycles[node], cycle))
            peak[node] = max(peak[node], held)
            # Ready needs fewer than the limit counted; a response may go uncounted for one
            # cycle and a token is applied a cycle after it arrives, so this is a lower bound
            counted = (bisect_right(resp_cycles[node], cycle - 2)
                       - bisect_right(token_cycles[node], cycle))
            if counted >= OUTSTANDING_LIMIT and any(ready_bits(bench, node)):
                ready_problems.append(f"node {node} cycle {cycle}: ready "
                                      f"{ready_bits(bench, node)} with {counted} counted")

    bench.response_hooks.append(on_response)
    bench.retire_hooks.append(on_retire)
    bench.sample_hooks.append(watch)

    # Every instance takes requests with no token returned, a third of them misses
    requests = [[] for _ in range(NODES)]
    start = bench.cycle + 2
    for node, (_, host, shared, cold) in enumerate(plans):
        core = bench.cores[node]
        core.hold_tokens()
        rng = env.random
        for index in range(110):
            for port in (FETCH, LOAD, STORE):
                choice = rng.random()
                if choice < 0.3:
                    va = rng.choice(cold)
                elif choice < 0.55 and port != FETCH:
                    va = rng.choice(shared)
                else:
                    va = rng.choice(host)
                requests[node].append(core.request(port, va + 8 * rng.randrange(512), priv=1,
                                                   at_cycle=start))

    def accepted(node):
        return sum(request.accept_cycle is not None for request in requests[node])

    # Wait until no port takes a request and every accepted one is answered
    still = 0
    previous = [accepted(node) for node in range(NODES)]
    while still < 150:
        await bench.cycles(10)
        now = [accepted(node) for node in range(NODES)]
        pending = sum(len(port.outstanding) for core in bench.cores for port in core.ports)
        still = still + 10 if now == previous and not pending else 0
        previous = now
        env.require(bench.cycle - start < 6000, "the ports never stalled at the limit")
    stall_cycle = bench.cycle
    for node in range(NODES):
        env.require(OUTSTANDING_LIMIT <= peak[node] <= COUNT_CAP,
                    f"node {node}: ports stopped with {peak[node]} unretired responses, "
                    f"expected at least {OUTSTANDING_LIMIT} and never more than {COUNT_CAP}")
        env.require(accepted(node) < len(requests[node]),
                    f"node {node}: every request was taken, so the limit was never met")
        counts = 0
        for enclave in (0, sharer):
            _, current, previous_count = await env.check_epoch(node, enclave, "at the limit")
            counts += current + previous_count
        held = len(bench.cores[node].unretired)
        env.require(counts == held, f"node {node}: EPOCH_VALUE counts {counts} with {held} "
                                    f"tokens held")

    # Ready stays low while nothing retires
    await bench.cycles(300)
    for node in range(NODES):
        env.require(accepted(node) == previous[node],
                    f"node {node}: {accepted(node) - previous[node]} requests taken at the limit")
    env.require(not ready_problems, "ready at the limit: " + "; ".join(ready_problems[:4]))

    # Fetch tokens alone bring every instance below the limit
    resumed = []
    for node in range(NODES):
        fetch_held = len(bench.cores[node].ports[FETCH].held)
        env.require(fetch_held > peak[node] - OUTSTANDING_LIMIT,
                    f"node {node}: only {fetch_held} fetch tokens held for {peak[node]} "
                    f"outstanding")
        env.release(node, predicate=lambda request: request.port == FETCH)
    release = bench.cycle + 1
    for node in range(NODES):
        needed = peak[node] - OUTSTANDING_LIMIT + 1
        limit = needed + 64
        await bench.wait_for(lambda node=node: accepted(node) > previous[node],
                             release + limit - bench.cycle, f"node {node} traffic after tokens")
        first = min(request.accept_cycle for request in requests[node]
                    if request.accept_cycle is not None and request.accept_cycle > stall_cycle)
        resumed.append(first - release)

    # Then the load and store tokens, three channels at once
    await bench.cycles(200)
    for node in range(NODES):
        env.release(node)
    for node in range(NODES):
        await answered(env, requests[node], 6000)
    env.require(not ready_problems, "ready at the limit: " + "; ".join(ready_problems[:4]))
    await env.check_no_errors(what="after the limit")
    await env.finish(peaks="/".join(map(str, peak)), resumed_after="/".join(map(str, resumed)))


# Random traffic with every kind of event

async def random_mix(dut, seed, settings, cycles=8000):
    env = await begin(dut, seed, cycles + 30000, f"random_mix_{seed}")
    memory_settings(env, settings)
    traffic = Traffic(env, gap=(1500, 2100))
    traffic.build()
    await traffic.start()
    await traffic.run(cycles)
    await env.bench.drain(limit=8000)
    env.require(env.translations > 200, f"only {env.translations} translations")
    env.require(env.counts["fences"] and env.counts["bumps"] + env.counts["shootdowns"],
                f"scenario: events {env.counts}")
    await env.check_no_errors(what="after random traffic")
    await env.finish()


@cocotb.test()
async def random_mix_seed_a(dut):
    await random_mix(dut, 403, [{"latency": 12, "jitter": 20}] * NODES)


@cocotb.test()
async def random_mix_seed_b(dut):
    await random_mix(dut, 404, [{"latency": 40, "jitter": 10, "stall": 0.3}] * NODES)


@cocotb.test()
async def random_mix_seed_c(dut):
    await random_mix(dut, 405, [{"latency": 5, "jitter": 60}, {"latency": 30},
                                {"latency": 12, "stall": 0.5}, {"latency": 60, "jitter": 5}])


# Reset of one instance in the middle of random traffic

@cocotb.test()
async def reset_mid_random_traffic(dut):
    env = await begin(dut, 406, 40000, "reset_mid_random_traffic")
    bench = env.bench
    rng = env.random
    memory_settings(env, [{"latency": 12, "jitter": 20}] * NODES)
    traffic = Traffic(env, gap=(1500, 2100))
    traffic.build()
    await traffic.start()
    runner = cocotb.start_soon(traffic.run(7000))
    problems = []
    resets = []
    for _ in range(3):
        await bench.cycles(rng.randint(900, 1400))
        node = rng.randrange(NODES)

        # A shootdown waiting for an instance in reset only times out, so none is running,
        # and the instance starts no event of its own; its requests keep coming until reset
        traffic.shootdowns_allowed = False
        traffic.holds_allowed = False
        traffic.quiet.add(node)
        await traffic.settle_tasks()
        await bench.cycles(20)
        answers = [sum(port.answered for port in core.ports) for core in bench.cores]
        caught = {}

        def frozen(node=node):
            traffic.paused.add(node)
            caught["in_flight"] = env.lost_in_reset[node]

        lost_before = env.lost_in_reset[node]
        release = await env.reset_instance(node, quiesce=rng.randint(2, 8),
                                           cycles=rng.randint(3, 9), on_reset=frozen)
        in_flight = caught["in_flight"] - lost_before

        # Bare translations, a fence and a register read in the first cycle after reset
        core = bench.cores[node]
        bare = env.data() + 0x2A8
        first = [core.fetch(bare, priv=1, at_cycle=release),
                 core.load(bare + 8, priv=1, at_cycle=release),
                 core.store(bare + 16, priv=1, at_cycle=release)]
        fence = env.fence(node, FenceKind.SFENCE_VMA)
        status = env.ports[node].issue(False, regs.SD_STATUS, at_cycle=release)
        await answered(env, first, 600)
        # Translation ready leaves a register that is low in reset, so a request presented
        # in the first cycle after it is taken in the second
        for request in first:
            if request.present_cycle != release or request.accept_cycle != release + 1:
                problems.append(f"node {node}: {request.describe()}, presented in "
                                f"{request.present_cycle}, but the first cycle after reset is "
                                f"{release} and the request is taken in the second")
            env.require(not request.fault and request.resp["paddr"] == request.vaddr
                        and request.resp["key"] == 0,
                        f"node {node}: bare access after reset answered {request.describe()}")
        await bench.wait_event(fence["done"], 600, f"node {node} fence after reset")
        if fence["accept_cycle"] != release:
            problems.append(f"node {node}: fence accepted at {fence['accept_cycle']}, first "
                            f"cycle after reset is {release}")
        await env.ports[node].wait(status, 600)
        env.require(status["data"] == 0, f"node {node}: SD_STATUS reads {status['data']} "
                                         f"after reset")

        # Back into its space once the announcement is home; the others never stopped
        await env.wait_announced([node])
        await env.enable_ownership([node])
        await traffic.enter(node, traffic.plans[node][0], wait=True)
        def moved():
            return [sum(port.answered for port in core.ports) - answers[index]
                    for index, core in enumerate(bench.cores)]

        # A cold nested walk after a shootdown takes over a thousand cycles at this latency
        await bench.wait_for(lambda: all(moved()[other] for other in range(NODES)
                                         if other != node),
                             3000, f"answers at the other instances across the reset of node "
                                   f"{node}")
        traffic.holds_allowed = True
        traffic.paused.discard(node)
        traffic.quiet.discard(node)
        traffic.shootdowns_allowed = True
        resets.append(f"{node}@{release}:{in_flight}")
        bench.log.info("node %d reset with %d requests in flight, released at %d", node,
                       in_flight, release)
    await runner
    await bench.drain(limit=8000)
    env.require(not problems, "requests in the first cycle after reset: " + "; ".join(problems))
    env.require(any(int(item.split(":")[1]) for item in resets),
                f"scenario: no reset found requests in flight ({resets})")

    # The ring still completes shootdowns from every instance
    for node in range(NODES):
        await env.shootdown(node, rng.choice([0, 5, 6]))
    await env.check_no_errors(what="after the resets")
    await env.finish(reset_points=",".join(resets))


# Fence bursts while nested walks are in flight

@cocotb.test()
async def fence_bursts_during_walks(dut):
    env = await begin(dut, 407, 30000, "fence_bursts_during_walks")
    bench = env.bench
    rng = env.random
    gap = (1600, 2000)
    bursts = [[] for _ in range(NODES)]
    spaces = []
    blocks = []
    for node in range(NODES):
        space = env.space(0, S1Mode.SV48, GMode.SV48X4, asid=40 + node, vmid=40 + node)
        block = env.data(PageSize.SIZE_2M)
        spare = env.data(PageSize.SIZE_2M)
        env.own_page(block, MB2, 0, key=node + 3)
        env.own_page(spare, MB2, 0, key=node + 3)
        spaces.append(space)
        blocks.append({"base": block, "next": 0, "pages": [], "spare": spare, "spares": 0})
    await env.flush_ownership()
    for node in range(NODES):
        await env.select(node, spaces[node])

    def fresh_page(node):
        """A page in a new 1 GiB region, so its walk needs new tables at both stages."""
        plan = blocks[node]
        index = plan["next"]
        plan["next"] += 1
        va = 0x10_0000_0000 + index * (1 << 30) + (index % 8) * KB4
        pa = plan["base"] + index * KB4
        spaces[node].map(va, pa, PageSize.SIZE_4K, "rwx")
        plan["pages"].append(va)
        return va

    requests = []
    running = {"on": True}

    async def stream(node, port):
        core = bench.cores[node]
        while running["on"]:
            if rng.random() < 0.7 or not blocks[node]["pages"]:
                va = fresh_page(node)
            else:
                va = rng.choice(blocks[node]["pages"])
            request = core.request(port, va + 8 * rng.randrange(512), priv=1, virt=1)
            requests.append(request)
            await bench.wait_request(request, 12000)

    async def fences(node):
        space = spaces[node]
        await bench.cycles(rng.randrange(200, 1200))
        while running["on"]:
            cycle = bench.cycle
            burst = []
            remapped = None
            if blocks[node]["pages"]:
                va = rng.choice(blocks[node]["pages"])
                pa = blocks[node]["spare"] + blocks[node]["spares"] * KB4
                blocks[node]["spares"] += 1
                space.map(va, pa, PageSize.SIZE_4K, "rwx")
                remapped = (va, pa)
                env.counts["remaps"] += 1
                burst.append(env.fence(node, FenceKind.HFENCE_VVMA, vmid=space.vmid))
            for _ in range(rng.randint(2, 5)):
                kind = rng.choice(list(FenceKind))
                operands = {"vmid": space.vmid}
                if kind in (FenceKind.SFENCE_VMA, FenceKind.SINVAL_VMA):
                    operands["virt"] = True
                if kind in (FenceKind.HFENCE_GVMA, FenceKind.HINVAL_GVMA):
                    operands["asid_or_vmid"] = rng.choice([space.vmid, None])
                burst.append(env.fence(node, kind, **operands))
            if rng.random() < 0.5:
                burst = [env.fence(node, FenceKind.W_INVAL)] + burst
                burst.append(env.fence(node, FenceKind.HINVAL_VVMA, vmid=space.vmid))
                burst.append(env.fence(node, FenceKind.INVAL_IR))
            env.counts["fences"] += len(burst)
            for fence in burst:
                await bench.wait_event(fence["done"], 3000, f"node {node} fence in a burst")
            bursts[node].append((cycle, bench.cycle))
            if remapped is not None:
                va, pa = remapped
                request = await env.access(node, LOAD, va + 0x30, priv=1, virt=1)
                env.require(not request.fault and request.resp["paddr"] >> 12 == pa >> 12,
                            f"node {node}: remapped page after the fences: {request.describe()}")
            resume = cycle + rng.randrange(*gap)
            while running["on"] and bench.cycle < resume:
                await bench.cycles(50)

    workers = [cocotb.start_soon(stream(node, port)) for node in range(NODES)
               for port in (FETCH, LOAD, STORE)]
    fencers = [cocotb.start_soon(fences(node)) for node in range(NODES)]
    await bench.cycles(9000)
    running["on"] = False
    for task in workers + fencers:
        await task
    await bench.drain(limit=12000)

    # Walks that a burst caught in flight, and they all finished
    caught = 0
    for request in requests:
        spans = bursts[request.node]
        if any(request.accept_cycle < begin_cycle < request.resp_cycle
               for begin_cycle, _ in spans):
            caught += 1
    longest = max(request.latency for request in requests)
    env.require(caught >= 8, f"scenario: only {caught} requests were in flight across a burst")
    env.require(all(len(spans) >= 3 for spans in bursts),
                f"scenario: bursts per node {[len(spans) for spans in bursts]}")
    await env.finish(bursts="/".join(str(len(spans)) for spans in bursts), caught=caught,
                     longest_latency=longest)


# Superpages past the capacity of the L2 superpage array

async def superpage_traffic(dut, seed, name, settings, layout, cycles, events=None,
                            unchecked=(NODES - 1,), **options):
    env = await begin(dut, seed, cycles + 30000, f"{name}_{seed}")
    # The last instance runs with the ownership check off, so that 1 GiB and 512 GiB leaves
    # are cached whole instead of as 2 MiB fragments
    env.unchecked = set(unchecked)
    memory_settings(env, settings)
    traffic = SuperTraffic(env, layout=layout, **options)
    traffic.build()
    await traffic.start()
    if events:
        runner = cocotb.start_soon(traffic.run(cycles))
        await traffic.events(cycles - 600, events)
        await runner
    else:
        await traffic.run(cycles)
    await env.bench.drain(limit=8000)
    env.bench.log.info("superpage traffic: %s", traffic.summary())
    traffic.check_judged()
    for node, seen in enumerate(traffic.superpages_seen):
        env.require(layout == "mixed" or len(seen) > SUPERPAGE_ENTRIES,
                    f"scenario: node {node} used {len(seen)} superpage fragments, not more "
                    f"than the {SUPERPAGE_ENTRIES} entries of the superpage array")
    supers = sum(traffic.answers(size, "l2") for size in (PageSize.SIZE_2M, PageSize.SIZE_1G,
                                                          PageSize.SIZE_512G))
    rewalks = traffic.answers(PageSize.SIZE_2M, "walk")
    env.require(supers >= 100 and rewalks >= 100,
                f"scenario: {supers} superpage answers hit in the L2 and {rewalks} walked")
    await env.check_no_errors(what="after superpage traffic")
    return env, traffic


async def superpage_churn(dut, seed, settings):
    env, traffic = await superpage_traffic(dut, seed, "superpage_churn", settings, "churn", 9000)
    for size in (PageSize.SIZE_1G, PageSize.SIZE_512G):
        env.require(traffic.answers(size), f"scenario: no answer from a {size.name} entry")
    await env.finish(**traffic.summary())


@cocotb.test()
async def superpage_churn_seed_a(dut):
    await superpage_churn(dut, 411, [{"latency": 12, "jitter": 16}] * NODES)


@cocotb.test()
async def superpage_churn_seed_b(dut):
    await superpage_churn(dut, 412, [{"latency": 30, "jitter": 10, "stall": 0.2},
                                     {"latency": 8}, {"latency": 20, "jitter": 40},
                                     {"latency": 12, "stall": 0.4}])


# Superpages remapped and handed over while their neighbours are in use

REMAP_EVENTS = {"swap": 0.4, "move": 0.3, "hand_off": 0.3}


async def superpage_remap(dut, seed, settings):
    env, traffic = await superpage_traffic(dut, seed, "superpage_remap", settings, "churn", 9000,
                                           events=REMAP_EVENTS, gap=(2500, 3500), sweep=0.25)
    for kind in REMAP_EVENTS:
        env.require(traffic.events_done[kind] >= 3,
                    f"scenario: only {traffic.events_done[kind]} {kind} events finished")
    await env.finish(**traffic.summary())


@cocotb.test()
async def superpage_remap_seed_a(dut):
    await superpage_remap(dut, 413, [{"latency": 12, "jitter": 16}] * NODES)


@cocotb.test()
async def superpage_remap_seed_b(dut):
    await superpage_remap(dut, 414, [{"latency": 25, "jitter": 30}, {"latency": 10},
                                     {"latency": 40, "stall": 0.3}, {"latency": 15, "jitter": 5}])


# Superpages beside 4 KiB and 64 KiB pages in one region

MIXED_EVENTS = {"swap": 0.4, "move": 0.2, "hand_off": 0.4}

# Cycles that take a superpage and a small page from the L2 together come almost only between
# host shootdowns, since each one clears every host-owned entry at all four instances, so their
# count swings widely with the seed and with any change of timing that reshuffles the events.
# A run of 9,000 cycles left seed_b with 15 such cycles once the L2's four-step superpage fill
# had reshuffled its events, and four of eight other seeds with its memory settings below 20.
# With 13,500 cycles every one of the nine reached at least 24.
MIXED_CYCLES = 13500


async def superpage_mixed_sizes(dut, seed, settings, aligned=0.7):
    env, traffic = await superpage_traffic(dut, seed, "superpage_mixed_sizes", settings, "mixed",
                                           MIXED_CYCLES, events=MIXED_EVENTS, unchecked=(),
                                           spaces_per_node=2, rate=0.4, aligned=aligned,
                                           gap=(2500, 3500))
    small = traffic.answers(PageSize.SIZE_4K, "l2") + traffic.answers(PageSize.SIZE_64K, "l2")
    env.require(small >= 100 and traffic.answers(PageSize.SIZE_64K),
                f"scenario: {small} 4 KiB and 64 KiB answers hit in the L2, "
                f"{traffic.answers(PageSize.SIZE_64K)} from 64 KiB entries")
    env.require(traffic.paired_l2_hits() >= 20,
                f"scenario: only {traffic.paired_l2_hits()} cycles took a superpage and a small "
                f"page that both hit in the L2")
    env.require(traffic.events_done["hand_off"] >= 3,
                f"scenario: only {traffic.events_done['hand_off']} hand-offs finished")
    await env.finish(**traffic.summary())


@cocotb.test()
async def superpage_mixed_sizes_seed_a(dut):
    await superpage_mixed_sizes(dut, 415, [{"latency": 12, "jitter": 16}] * NODES)


@cocotb.test()
async def superpage_mixed_sizes_seed_b(dut):
    await superpage_mixed_sizes(dut, 416, [{"latency": 30, "jitter": 20}, {"latency": 6},
                                           {"latency": 18, "stall": 0.3}, {"latency": 40}])


@cocotb.test()
async def superpage_mixed_sizes_dense_seed_a(dut):
    """The first seed with more of the requests issued on all three ports at once."""
    await superpage_mixed_sizes(dut, 415, [{"latency": 12, "jitter": 16}] * NODES, aligned=0.85)


# Three-cycle L2 lookups against ports, walk results and a full miss queue

def leaf_reads(bench, node, space, va, since=0):
    leaf = space.stage1.host_pte_address(va, 0) & ~7
    return sum(1 for item in bench.reads[node].log[since:] if item["addr"] & ~7 == leaf)


def by_cycle(requests):
    """Requests of one port in the order in which the bench must present them."""
    return sorted(requests, key=lambda item: item[0])


@cocotb.test()
async def l2_1_same_page_misses_in_hit_stream(dut):
    env = await begin(dut, 410, 60000, "l2_1_same_page_misses_in_hit_stream")
    bench = env.bench
    rounds = 16
    plans = []
    for node in range(NODES):
        space = env.space(0, S1Mode.SV39, GMode.BARE, asid=40 + node)
        hot, _ = env.enclave_pages(space, 0, 2, 0x34_0000_0000, key=node + 1)
        cold, _ = env.enclave_pages(space, 0, rounds + 2, 0x35_0000_0000, key=node + 1)
        second, _ = env.enclave_pages(space, 0, 2 * rounds, 0x36_0000_0000, key=node + 1)
        plans.append((space, [va for va, _ in hot], [va for va, _ in cold],
                      [va for va, _ in second]))
    await env.flush_ownership()

    # The L2 pages are walked through the fetch ports of all instances at once
    warming = []
    for node, (space, hot, cold, second) in enumerate(plans):
        await env.select(node, space)
        core = bench.cores[node]
        warming += [core.request(port, va, priv=1) for va in hot for port in (LOAD, STORE)]
        warming.append(core.load(cold[-1], priv=1))
        warming += [core.fetch(va, priv=1) for va in second]
    await answered(env, warming, 8000)
    memory_settings(env, [{"latency": 40}, {"latency": 40, "jitter": 12},
                          {"latency": 40, "stall": 0.3}, {"latency": 200}])
    lone = [bench.cores[node].load(plans[node][2][-2] + 0x10, priv=1) for node in range(NODES)]
    await answered(env, lone, 2000)
    walk_latency = [request.latency for request in lone]
    await bench.drain()
    bench.log.info("lone warm walks answered after %s cycles", walk_latency)

    # Every cycle a load and a store hit. A load and a store miss on one page, in one
    # cycle or a few apart, and the store waits on the load's slot. L2 hits of both data
    # ports are placed so that their answer cycles fall around the walk's answer.
    start = bench.cycle + 4
    span = 200
    pairs = []
    hits = []
    for node, (space, hot, cold, second) in enumerate(plans):
        core = bench.cores[node]
        items = {LOAD: [], STORE: []}
        for index in range(rounds):
            begin_cycle = start + index * span
            for step in range(span):
                items[LOAD].append((begin_cycle + step, hot[0] + 8 * (step % 64), "hit"))
                items[STORE].append((begin_cycle + step, hot[1] + 8 * (step % 64), "hit"))
            items[LOAD].append((begin_cycle + 2, cold[index] + 0x10, "pair"))
            items[STORE].append((begin_cycle + 2 + index % 4, cold[index] + 0x18, "pair"))
            reach = begin_cycle + 2 + walk_latency[node] - 3 + index % 9 - 4
            items[LOAD].append((reach, second[2 * index] + 0x20, "second"))
            items[STORE].append((reach + index % 2, second[2 * index + 1] + 0x28, "second"))
        for port, queued in items.items():
            for cycle, va, kind in by_cycle(queued):
                request = core.request(port, va, priv=1, at_cycle=cycle, note=kind)
                if kind == "pair":
                    pairs.append((node, cold.index(va & ~(KB4 - 1)), request))
                elif kind == "second":
                    hits.append(request)
    everything = [request for core in bench.cores for port in core.ports
                  for request in port.queue]
    await answered(env, everything, 20000)

    # One walk answers each pair, and L2 answers meet walk answers on one port
    problems = []
    for node, index, request in pairs:
        space, _, cold, _ = plans[node]
        walks = leaf_reads(bench, node, space, cold[index])
        if walks != 1:
            problems.append(f"node {node} round {index}: the pair's page was walked {walks} "
                            f"times: {request.describe()}")
    walk_answers = {(request.node, request.port, request.resp_cycle) for _, _, request in pairs}
    meetings = sum(1 for request in hits
                   if any((request.node, request.port, request.resp_cycle + delta) in walk_answers
                          for delta in (-2, -1, 1, 2)))
    bench.log.info("%d L2 answers within two cycles of a walk answer on their port", meetings)
    env.require(not problems, "; ".join(problems[:4]))
    env.require(meetings > 0, "no L2 answer came within two cycles of a walk answer on its "
                              "port, so the scenario was not reached")
    memory_settings(env, [{"latency": 40}] * NODES)
    await env.finish(meetings=meetings)


def distinct_pages_waiting(bench, node):
    """Pages of the instance's accepted and unanswered requests."""
    return len({request.vaddr >> 12 for port in bench.cores[node].ports
                for request in port.outstanding.values()})


QUEUE_ENTRIES = 8
FULL_BASE = 0x28_0000_0000


@cocotb.test()
async def l2_2_full_queue_napot_sets(dut):
    env = await begin(dut, 411, 150000, "l2_2_full_queue_napot_sets")
    bench = env.bench
    settings = [{"latency": 40}, {"latency": 200}, {"latency": 40, "stall": 0.3, "jitter": 20},
                {"latency": 200, "jitter": 40}]

    # A 64 KiB page in every set the misses use, as in retried_misses_napot_sets. Every
    # miss has VPN[11:4] = n * 0x11, so its lookup needs both probes.
    spaces = []
    misses = []
    per_port = 36
    for node in range(NODES):
        space = env.space(0, S1Mode.SV39, GMode.BARE, asid=50 + node)
        for n in SETS:
            va = NAPOT_BASE + ((n * 0x110) << 12)
            pa = env.data(PageSize.SIZE_64K)
            env.own_page(pa & ~(MB2 - 1), MB2, 0, key=node + 1)
            space.map(va, pa, PageSize.SIZE_64K, "rwx")
        block = env.data(PageSize.SIZE_2M)
        env.own_page(block, MB2, 0, key=node + 1)
        pages = []
        for index in range(3 * per_port):
            n = SETS[index % len(SETS)]
            high = 1 + index // len(SETS)
            va = FULL_BASE + (high << 24) + ((n * 0x110 + high % 16) << 12)
            space.map(va, block + index * KB4, PageSize.SIZE_4K, "rwx")
            pages.append(va)
        spaces.append(space)
        misses.append(pages)
    await env.flush_ownership()
    for node in range(NODES):
        await env.select(node, spaces[node])
        for n in SETS:
            request = await env.access(node, LOAD, NAPOT_BASE + ((n * 0x110) << 12) + 0x18,
                                       priv=1)
            env.require(not request.fault, f"64 KiB page did not translate: {request.describe()}")
    await bench.drain()

    # All three ports of every instance miss at once and keep missing. More than eight
    # pages waiting means that the miss queue is full and the rest are refused or wait.
    memory_settings(env, settings)
    full = [0] * NODES
    cycles = [0] * NODES

    def watch(cycle):
        for node in range(NODES):
            if any(port.outstanding or port.queue for port in bench.cores[node].ports):
                cycles[node] += 1
                full[node] += distinct_pages_waiting(bench, node) > QUEUE_ENTRIES

    bench.sample_hooks.append(watch)
    start = bench.cycle + 4
    requests = []
    for node in range(NODES):
        core = bench.cores[node]
        for index, va in enumerate(misses[node]):
            port = (FETCH, LOAD, STORE)[index % 3]
            requests.append(core.request(port, va + 0x40 + 8 * port, priv=1, at_cycle=start))
    await answered(env, requests, 60000)
    bench.sample_hooks.remove(watch)
    memory_settings(env, [{"latency": 40}] * NODES)

    problems = []
    shares = []
    for node in range(NODES):
        mine = [request for request in requests if request.node == node]
        worst = max(request.latency for request in mine)
        share = full[node] / max(cycles[node], 1)
        shares.append(f"{100 * share:.0f}%")
        bench.log.info("node %d (%s): %d misses, queue full in %.0f%% of %d cycles, worst "
                       "latency %d", node, settings[node], len(mine), 100 * share, cycles[node],
                       worst)
        faults = [request.describe() for request in mine if request.fault]
        if faults:
            problems.append(f"node {node}: misses faulted: {faults[:2]}")
        if share < 0.5:
            problems.append(f"node {node}: the miss queue was full in only {100 * share:.0f}% "
                            f"of the cycles, so the stream did not load it")
    env.require(not problems, "; ".join(problems))
    await env.finish(full_shares="/".join(shares))


@cocotb.test()
async def l2_4_kept_entry_passed_on_join(dut):
    env = await begin(dut, 412, 60000, "l2_4_kept_entry_passed_on_join")
    bench = env.bench
    node = 1
    core = bench.cores[node]
    read = bench.reads[node]
    space = env.space(0, S1Mode.SV39, GMode.BARE, asid=60)
    pages, _ = env.enclave_pages(space, 0, 8 + 2 + 24 + 2, 0x2C_0000_0000, key=3)
    vas = [va for va, _ in pages]
    fillers, page_p, page_q = vas[:8], vas[8], vas[9]
    bursts = [vas[10:22], vas[22:34]]
    await env.select(node, space)
    await env.warm(node, vas[-1:], ports=(LOAD,))
    lone = await env.access(node, LOAD, vas[-2] + 0x10, priv=1)
    await bench.drain()

    def leaf(va):
        return space.stage1.host_pte_address(va, 0) & ~7

    # Eight walks with their leaf reads held fill the miss queue. A fetch on P, a load on
    # P and a store on Q are then refused in that order.
    filler_leaves = {leaf(va) for va in fillers}
    held_leaves = filler_leaves | {leaf(page_p), leaf(page_q)}
    read.hold = lambda item: item["addr"] & ~7 in held_leaves
    filled = [core.request(FETCH if index < 3 else STORE, va + 0x10, priv=1)
              for index, va in enumerate(fillers)]
    await bench.wait_for(lambda: len(read.held) == 4 and all(
        request.accept_cycle is not None for request in filled), 1000,
        "eight walks accepted and four leaf reads held")
    await bench.cycles(20)
    start = bench.cycle + 2
    refused = [core.fetch(page_p + 0x20, priv=1, at_cycle=start),
               core.load(page_p + 0x28, priv=1, at_cycle=start + 1),
               core.store(page_q + 0x30, priv=1, at_cycle=start + 2)]
    await bench.cycles(40)
    env.require([request.accept_cycle for request in refused] == [start, start + 1, start + 2]
                and all(request.resp is None for request in refused),
                "the fetch, load and store were not accepted in consecutive cycles and left "
                "waiting: " + "; ".join(request.describe() for request in refused))

    # Free one entry at a time. The first goes to the fetch, which walks P. The second
    # goes to the load, which joins that walk and passes the entry on to the store.
    for step in range(3):
        waiting = [item for item in read.held if item["addr"] & ~7 in filler_leaves]
        env.require(waiting, f"step {step}: no filler walk's leaf read is held")
        target = waiting[0]
        read.release(lambda item, target=target: item is target)
        await bench.cycles(lone.latency + 40)
    read.hold = None
    read.release()
    await answered(env, filled + refused, 4000)
    walks = {name: sum(1 for item in read.log if item["addr"] & ~7 == leaf(va))
             for name, va in (("P", page_p), ("Q", page_q))}
    env.require(walks == {"P": 1, "Q": 1}, f"leaf reads of P and Q: {walks}, expected one each, "
                                           f"the load joining the fetch's walk")
    faults = [request.describe() for request in filled + refused if request.fault]
    env.require(not faults, f"faults: {faults[:2]}")

    # Back to an empty queue: a burst of twelve distinct misses is taken, eight walks and
    # four refused, and all are walked. With an entry still kept for the load, every miss
    # after it would be refused for good. The first burst holds its leaf reads, so that
    # four walkers are seen busy, and the second runs free and is timed.
    burst_leaves = {leaf(va) for va in bursts[0]}
    read.hold = lambda item: item["addr"] & ~7 in burst_leaves
    mark = len(read.log)
    first = [core.request((FETCH, LOAD, STORE)[index % 3], va + 0x40, priv=1)
             for index, va in enumerate(bursts[0])]
    await bench.cycles(lone.latency + 60)
    busy = len(read.held)
    read.hold = None
    read.release()
    await answered(env, first, 4000)
    env.require(busy == 4, f"{busy} leaf reads held with the first burst waiting, expected the "
                           f"four walkers busy")
    start = bench.cycle + 2
    second = [core.request((FETCH, LOAD, STORE)[index % 3], va + 0x40, priv=1, at_cycle=start)
              for index, va in enumerate(bursts[1])]
    await answered(env, second, 4000)
    span = max(request.resp_cycle for request in second) - start
    bound = 4 * lone.latency + 48
    walked = [sum(1 for item in read.log[mark:] if item["addr"] & ~7 == leaf(va))
              for va in bursts[0] + bursts[1]]
    env.require(all(count == 1 for count in walked),
                f"leaf reads of the burst pages {walked}, expected one each")
    env.require(span <= bound, f"the second burst of twelve misses took {span} cycles, more "
                               f"than {bound} for three rounds of four walks and the wake-ups")
    await env.finish(burst_cycles=span, lone_walk=lone.latency)
