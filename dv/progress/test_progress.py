"""Walk progress under bumps, shootdowns and fences of other contexts, on four instances."""

from itertools import count

import cocotb

from model import FREE, FenceKind, OwnState, owned_by

from progress_env import (DEEPEST, FETCH, KB4, LOAD, MB2, MODES, NODES, STORE, ColdWalk, GMode,
                          HandOut, PageSize, S1Mode, begin, handout_pages, handout_storm, regs,
                          release_where, report, require, set_latency, wait_epoch, walk_limit)

HANDOUT_ENCLAVE = 9
OTHER_ASID = 7
OTHER_VMID = 9


async def run_walks(walks, limit):
    """Walk the list one after another on its node."""
    for walk in walks:
        await walk.issue()
        await walk.finish(limit)
        walk.env.bench.log.info("%s answered after %d cycles", walk.name, walk.latency)


def check_no_restart(env, walks, what):
    restarted = [f"{walk.name} read {walk.reads()} PTEs, a cold walk reads {walk.expected}"
                 for walk in walks if walk.restarted()]
    require(env, not restarted, f"{what}: {len(restarted)} of {len(walks)} walks read a PTE "
                                f"twice, so they restarted: " + "; ".join(restarted[:4]))


async def arm_done_irq(env, node):
    """Enable only the shootdown-done interrupt; returns a mark for done_cycle."""
    monitor = env.bench.monitors[node]
    await monitor.write(regs.IRQ_ENABLE, regs.IRQ_SHOOTDOWN_DONE)
    await monitor.write(regs.IRQ_STATUS, 0x1F)
    return len(env.bench.irq_rise[node])


async def done_cycle(env, node, record, mark, after):
    """DONE as the earlier of the SD_STATUS read and the interrupt's rise, which are both late."""
    done = record["done_cycle"]
    later = [cycle for cycle in env.bench.irq_rise[node][mark:] if cycle > after]
    if later:
        done = min(done, later[0])
    await env.bench.monitors[node].write(regs.IRQ_ENABLE, 0)
    return done


# Host hand-out storm

async def storm_test(dut, seed, latency, plan):
    env = await begin(dut, seed, watchdog=400 * latency + 40000)
    ident = count(100)
    walks = {node: [ColdWalk(env, node, (0, 3)[index % 2], s1_mode, g_mode, next(ident))
                    for index, (s1_mode, g_mode) in enumerate(plan(node))]
             for node in range(NODES)}
    regions = 2 + latency // 100
    monitors = [HandOut(env, node, HANDOUT_ENCLAVE, handout_pages(env, regions))
                for node in (0, 1)]
    await env.flush_ownership()
    set_latency(env, latency)

    stop = {"now": False}
    storm = cocotb.start_soon(handout_storm(env, monitors, stop))
    await env.bench.cycles(40)
    runners = [cocotb.start_soon(run_walks(walks[node], walk_limit(latency)))
               for node in range(NODES)]
    for runner in runners:
        await runner
    stop["now"] = True
    await storm

    every = [walk for node in range(NODES) for walk in walks[node]]
    handouts = sum(len(monitor.done_latencies) for monitor in monitors)
    dut._log.info("%d walks finished during %d hand-outs", len(every), handouts)
    for monitor in monitors:
        require(env, monitor.pages and len(monitor.done_latencies) >= 4,
                f"node {monitor.node} handed out {len(monitor.done_latencies)} pages and "
                f"{'kept on' if monitor.pages else 'ran out of pages'} while the walks ran")
    worst = max(every, key=lambda walk: walk.latency)
    report(env, f"handout_storm_worst_walk_latency{latency}", worst.latency,
           note=f"{worst.name}, accepted to answered, every walk finished")
    report(env, f"handout_storm_worst_bump_wait_latency{latency}",
           max(wait for monitor in monitors for wait in monitor.bump_waits),
           note="EPOCH_BUMP host, from queueing the write to the first EPOCH_VALUE read that "
                "shows the epoch moved")
    report(env, f"handout_storm_worst_done_latency{latency}",
           max(done for monitor in monitors for done in monitor.done_latencies),
           note="SHOOTDOWN host write to the SD_STATUS read that shows DONE, host accesses "
                "outstanding and walks running")
    check_no_restart(env, every, "host hand-out storm")
    await env.finish()


@cocotb.test()
async def handout_storm_latency40(dut):
    await storm_test(dut, 701, 40, lambda node: MODES[node:] + MODES[:node])


@cocotb.test()
async def handout_storm_latency200(dut):
    # Every combination runs somewhere, and every node runs the deepest walk
    def plan(node):
        chosen = [MODES[index] for index in range(node, len(MODES), NODES)]
        return chosen + ([DEEPEST] if DEEPEST not in chosen else [])

    await storm_test(dut, 702, 200, plan)


# Fences of other contexts

async def fence_stream(env, node, stop, latencies, period=50):
    kinds = [dict(kind=FenceKind.SFENCE_VMA, virt=False, asid_or_vmid=OTHER_ASID),
             dict(kind=FenceKind.HFENCE_GVMA, virt=False, asid_or_vmid=OTHER_VMID)]
    issued = 0
    while not stop["now"]:
        start = env.bench.cycle
        fence = await env.fence_wait(node, limit=2000, **kinds[issued % len(kinds)])
        latencies.append(fence["done_cycle"] - fence["accept_cycle"])
        issued += 1
        await env.bench.until(start + period)


async def covered_walk(env, node, walk, fence, new_pa):
    """Hold the walk's stage-1 leaf read, remap the page, fence it and let the read go."""
    read = env.bench.reads[node]
    leaf = walk.space.stage1.host_pte_address(walk.va, 0)
    read.hold = lambda item: item["addr"] == leaf
    request = await walk.issue()
    await env.bench.wait_for(lambda: read.held, walk_limit(40), f"{walk.name}: the leaf PTE read")
    read.hold = None
    walk.space.map(walk.va, new_pa, PageSize.SIZE_4K, "rwx")
    record = env.fence(node, **fence)
    # The fence need not wait for the stale walk, but the read is let go in any case
    start = env.bench.cycle
    while not record["done"].is_set() and env.bench.cycle - start < 300:
        await env.bench.cycles(1)
    read.release()
    await env.bench.wait_event(record["done"], 2000, f"node {node} covering fence")
    await env.bench.wait_request(request, walk_limit(40))
    require(env, not request.fault and request.resp["paddr"] == new_pa + 0x40,
            f"{walk.name}: a walk made stale by a covering fence answered {request.describe()}, "
            f"expected the new page {new_pa + 0x40:#x}")
    leaf_reads = sum(1 for item in read.log[walk.mark:] if item["addr"] == leaf)
    require(env, leaf_reads >= 2 and walk.restarted(),
            f"{walk.name}: read its leaf PTE {leaf_reads} times and {walk.reads()} PTEs in all, "
            f"so it did not restart after the covering fence")


@cocotb.test()
async def other_context_fences(dut):
    env = await begin(dut, 703, watchdog=80000)
    ident = count(100)
    plan = [(S1Mode.SV39, GMode.BARE, False), (S1Mode.SV48, GMode.BARE, False),
            (S1Mode.SV39, GMode.SV39X4, True), (S1Mode.SV48, GMode.SV48X4, True)]
    walks = {node: [ColdWalk(env, node, 0, s1_mode, g_mode, next(ident), virt=virt)
                    for s1_mode, g_mode, virt in plan[node:] + plan[:node]]
             for node in range(NODES)}
    await env.flush_ownership()
    stop = {"now": False}
    fence_latencies = [[] for _ in range(NODES)]
    streams = [cocotb.start_soon(fence_stream(env, node, stop, fence_latencies[node]))
               for node in range(NODES)]
    await env.bench.cycles(20)
    runners = [cocotb.start_soon(run_walks(walks[node], walk_limit(40))) for node in range(NODES)]
    for runner in runners:
        await runner
    stop["now"] = True
    for stream in streams:
        await stream

    every = [walk for node in range(NODES) for walk in walks[node]]
    fences = sum(len(latencies) for latencies in fence_latencies)
    require(env, all(len(latencies) >= 4 for latencies in fence_latencies),
            f"fences done per node {[len(latencies) for latencies in fence_latencies]}")
    worst = max(every, key=lambda walk: walk.latency)
    report(env, "other_fences_worst_walk_latency40", worst.latency,
           note=f"{worst.name}, {fences} fences of other contexts")
    report(env, "other_fences_worst_fence_done",
           max(max(latencies) for latencies in fence_latencies),
           note="fence accepted to done, walks of other contexts running")
    check_no_restart(env, every, "fences of other contexts")

    # A covering fence restarts the walk, which returns the new mapping
    host = ColdWalk(env, 1, 0, S1Mode.SV39, GMode.BARE, next(ident), virt=False)
    guest = ColdWalk(env, 2, 0, S1Mode.SV39, GMode.SV39X4, next(ident))
    moved = [env.data(), env.data()]
    for pa in moved:
        env.own_page(pa, KB4, 0, key=0, uniform=False)
    await env.flush_ownership()
    await covered_walk(env, 1, host, dict(kind=FenceKind.SFENCE_VMA, virt=False,
                                          asid_or_vmid=host.space.asid), moved[0])
    await covered_walk(env, 2, guest, dict(kind=FenceKind.HFENCE_VVMA, virt=False,
                                           asid_or_vmid=guest.space.asid,
                                           vmid=guest.space.vmid), moved[1])
    await env.finish()


# A bump of the requester with walks of the host in flight

@cocotb.test()
async def enclave_bump_spares_host_walks(dut):
    env = await begin(dut, 704, watchdog=80000)
    enclave = 5
    ident = count(100)
    own_walk = ColdWalk(env, 0, enclave, S1Mode.SV39, GMode.BARE, next(ident), virt=False)
    host_walks = [ColdWalk(env, 0, 0, S1Mode.SV48, GMode.BARE, next(ident), virt=False),
                  ColdWalk(env, 0, 0, S1Mode.SV48, GMode.SV48X4, next(ident))]
    host_walks += [ColdWalk(env, node, 0, *DEEPEST, next(ident)) for node in range(1, NODES)]
    new_pa = env.data()
    env.own_page(new_pa, KB4, enclave, key=enclave, uniform=False)
    await env.flush_ownership()
    set_latency(env, 200)

    read = env.bench.reads[0]
    leaf = own_walk.space.stage1.host_pte_address(own_walk.va, 0)
    read.hold = lambda item: item["addr"] == leaf
    own_request = await own_walk.issue()
    await env.bench.wait_for(lambda: read.held, walk_limit(200), "the enclave walk's leaf read")
    read.hold = None
    for walk in host_walks:
        await walk.issue()
    await env.bench.cycles(400)

    # Reclaim the enclave's page while its walk waits for the leaf
    env.own.set_page(own_walk.pa, FREE)
    own_walk.space.map(own_walk.va, new_pa, PageSize.SIZE_4K, "rwx")
    bump = await env.epoch_bump(0, enclave)
    record = await env.shootdown(2, enclave, limit=walk_limit(200))
    read.release()
    bumped = bump["cycle"]

    await env.bench.wait_request(own_request, walk_limit(200))
    require(env, not own_request.fault and own_request.resp["paddr"] == new_pa + 0x40,
            f"the enclave walk begun before the bump answered {own_request.describe()}, "
            f"expected the new page {new_pa + 0x40:#x}")
    leaf_reads = sum(1 for item in read.log[own_walk.mark:] if item["addr"] == leaf)
    require(env, leaf_reads >= 2, f"the enclave walk read its leaf PTE {leaf_reads} times, so "
                                  f"its fill was not dropped")
    for walk in host_walks:
        await walk.finish(walk_limit(200))
    across = [walk for walk in host_walks
              if walk.request.accept_cycle < bumped < walk.request.resp_cycle]
    require(env, len(across) >= NODES,
            f"only {len(across)} host walks were in flight across the bump at cycle {bumped}")
    check_no_restart(env, host_walks, "host walks across a bump of enclave 5")
    report(env, "enclave_bump_with_walks_done_latency",
           record["done_cycle"] - record["write_cycle"],
           note="SHOOTDOWN enclave 5 write to DONE, host walks running at 200-cycle latency")
    await env.finish()


# Shootdown targets with walks of other contexts in flight

async def walks_in_flight(env, ident):
    """A deep host walk on every node, begun and held at a PTE read."""
    walks = [ColdWalk(env, node, 0, *DEEPEST, next(ident)) for node in range(NODES)]
    await env.flush_ownership()
    for walk in walks:
        read = env.bench.reads[walk.node]
        read.hold = lambda item, pages=walk.pages: item["addr"] & ~(KB4 - 1) in pages
        await walk.issue()
    await env.bench.wait_for(lambda: all(env.bench.reads[node].held for node in range(NODES)),
                             walk_limit(40), "a held PTE read on every node")
    return walks


async def let_go(env, walks):
    for walk in walks:
        read = env.bench.reads[walk.node]
        read.hold = None
        read.release()
    for walk in walks:
        await walk.finish(walk_limit(40))


def enclave_translations(env, enclave, count_per_node, va_base):
    space = env.space(enclave, S1Mode.SV39, GMode.BARE, asid=enclave)
    vas = []
    for index in range(count_per_node):
        pa = env.data()
        env.own_page(pa, KB4, enclave, key=enclave, uniform=False)
        va = va_base + index * KB4
        space.map(va, pa, PageSize.SIZE_4K, "rwx")
        vas.append(va)
    return space, vas


async def hold_translations(env, space, vas, nodes=range(NODES)):
    """Translations of the space on the nodes with their tokens held; returns the requests."""
    held = []
    for node in nodes:
        await env.select(node, space)
        env.bench.cores[node].hold_tokens()
        for va in vas:
            request = await env.access(node, LOAD, va + 8)
            require(env, not request.fault, f"expected a translation: {request.describe()}")
            held.append(request)
    return held


def uniform_page(env, walk, owner, state=OwnState.PRIVATE):
    """Move the walk's data page into a region that owner owns uniformly, and return the
    address of the region's descriptor."""
    block = env.data(PageSize.SIZE_2M)
    env.own_page(block, MB2, owner, key=owner, state=state)
    walk.pa = block + 0x3000
    walk.space.map(walk.va, walk.pa, PageSize.SIZE_4K, "rwx")
    return env.own.descriptor_address(env.own.region_of(walk.pa))


async def checks_in_progress(env, ident, enclave, latency):
    """A host walk on every node whose data-page check waits for a read.

    On the even nodes the data page is shared by the enclave that the caller bumps, through a
    word of page entries whose read is held, so the check is sent again. On the odd nodes the
    page lies in a region owned uniformly by the host, whose descriptor read is held, so the
    check names no bumped enclave and stands.
    """
    walks = [ColdWalk(env, node, 0, S1Mode.SV39, GMode.BARE, next(ident), virt=False)
             for node in range(NODES)]
    for walk in walks:
        if walk.node % 2 == 0:
            env.own_page(walk.pa, KB4, enclave, key=enclave, state=OwnState.SHARED_READ,
                         uniform=False)
            walk.word = env.own.page_entry_address(walk.pa) & ~7
        else:
            walk.word = uniform_page(env, walk, 0)
    await env.flush_ownership()
    for walk in walks:
        env.bench.reads[walk.node].hold = lambda item, word=walk.word: item["addr"] & ~7 == word
        await walk.issue()
    await env.bench.wait_for(lambda: all(env.bench.reads[walk.node].held for walk in walks),
                             walk_limit(latency), "a held page-entry read on every node")
    for walk in walks:
        env.bench.reads[walk.node].hold = None
    return walks


def release_checks(env, walks):
    for walk in walks:
        env.bench.reads[walk.node].release()


async def finish_checks(env, walks, latency):
    for walk in walks:
        await walk.finish(walk_limit(latency))
    return [sum(1 for item in env.bench.reads[walk.node].log[walk.mark:]
                if item["addr"] & ~7 == walk.word) for walk in walks]


@cocotb.test()
async def shootdown_targets_with_walks(dut):
    env = await begin(dut, 705, watchdog=200000)
    ident = count(100)
    ok = True
    for initiator in range(NODES):
        walks = await walks_in_flight(env, ident)
        record = await env.timed_shootdown(initiator, 7)
        ok &= report(env, f"shootdown_idle_walks_held_node{initiator}", record["latency"], 48,
                     note="walks of the host in flight on every node, each held at a PTE read")
        await let_go(env, walks)

    # Across an epoch wrap
    await env.bump_many(20, 255)
    for node in range(NODES):
        epoch, _, _ = await env.read_epoch(node, 20)
        require(env, epoch == 255, f"node {node}: enclave 20 epoch {epoch} after 255 bumps")
    walks = await walks_in_flight(env, ident)
    record = await env.timed_shootdown(3, 20)
    ok &= report(env, "shootdown_idle_epoch_wrap_walks_held", record["latency"], 48,
                 note="walks of the host held at a PTE read on every node")
    await let_go(env, walks)
    for node in range(NODES):
        epoch, current, previous = await env.read_epoch(node, 20)
        require(env, (epoch, current, previous) == (0, 0, 0),
                f"node {node}: enclave 20 reads epoch {epoch} counts {current}/{previous} "
                f"after the wrap")

    # Ownership checks in progress on every node, the held reads let go as SHOOTDOWN is written
    for latency in (40, 200):
        set_latency(env, latency)
        for initiator in range(NODES):
            walks = await checks_in_progress(env, ident, 7, latency)
            mark = await arm_done_irq(env, initiator)
            release_checks(env, walks)
            await env.shootdown(initiator, 7, wait=False)
            record = await env.wait_done(initiator)
            done = await done_cycle(env, initiator, record, mark, record["write_cycle"])
            ok &= report(env, f"shootdown_idle_checks_latency{latency}_node{initiator}",
                         done - record["write_cycle"], 48,
                         note="a data-page check of the host in progress on every node, "
                              "naming enclave 7 on nodes 0 and 2")
            reads = await finish_checks(env, walks, latency)
            env.bench.log.info("page-entry reads of the checks per node: %s", reads)

        # Accesses outstanding, tokens returned while the checks still wait for their reads
        for initiator in range(NODES):
            enclave = 10 + initiator
            base = 0x5_0000_0000 + initiator * (1 << 30) + (latency // 200) * (1 << 34)
            space, vas = enclave_translations(env, enclave, 3, base)
            held = await hold_translations(env, space, vas)
            for core in env.bench.cores:
                core.hold_tokens(False)
            walks = await checks_in_progress(env, ident, enclave, latency)
            monitor = env.bench.monitors[initiator]
            mark = await arm_done_irq(env, initiator)
            await env.shootdown(initiator, enclave, wait=False)
            await env.bench.cycles(300)
            status = await monitor.read(regs.SD_STATUS)
            require(env, not status & regs.SD_DONE,
                    f"node {initiator}: DONE with {len(held)} accesses of enclave {enclave} "
                    f"outstanding")
            for offset, node in enumerate((1, 2, 3, 0)):
                release_where(env.bench.cores[(node + initiator) % NODES],
                              lambda request, enclave=enclave:
                              request.resp["tag_enclave"] == enclave and request in held,
                              delay=offset * 5)
            release_checks(env, walks)
            record = await env.wait_done(initiator)
            last = max(request.retire_cycle for request in held)
            done = await done_cycle(env, initiator, record, mark, last)
            require(env, done > last, f"node {initiator}: DONE at cycle {done}, before the last "
                                      f"token at {last}")
            ok &= report(env, f"shootdown_after_last_token_checks_latency{latency}_node{initiator}",
                         done - last, 8,
                         note=f"a data-page check of the host in progress on every node, naming "
                              f"enclave {enclave} on nodes 0 and 2")
            for node in range(NODES):
                env.bench.cores[node].release_tokens()
            await finish_checks(env, walks, latency)
    require(env, ok, "a shootdown target was missed with walks or ownership checks in progress")
    await env.finish()


# A check in progress across a shootdown: sent again when it names the bumped enclave

@cocotb.test()
async def check_across_shootdown_sent_again_or_stands(dut):
    env = await begin(dut, 709, watchdog=60000)
    ident = count(100)
    enclave, other, node, initiator = 5, 6, 0, 1
    shared = OwnState.SHARED_READ
    # What the check reads, the page's owner before the shootdown, its entry after it, and
    # whether the check is sent again. A check that read a descriptor pointing to a word of
    # page entries before the bump and has not had the word is sent again whatever it names.
    cases = [("reclaimed from enclave 5", "word", enclave, FREE, True),
             ("handed from enclave 5 to enclave 6", "word", enclave,
              owned_by(other, other, shared), True),
             ("shared by enclave 6 through a word of page entries", "word", other, None, True),
             ("in a region reclaimed from enclave 5", "uniform", enclave, FREE, True),
             ("in a region shared by enclave 6", "uniform", other, None, False)]
    for latency in (40, 200):
        set_latency(env, latency)
        for index, (what, kind, owner, new_entry, resent) in enumerate(cases):
            walk = ColdWalk(env, node, 0, S1Mode.SV39, GMode.BARE, next(ident), virt=False)
            if kind == "word":
                env.own_page(walk.pa, KB4, owner, key=owner, state=shared, uniform=False)
                address = env.own.page_entry_address(walk.pa) & ~7
            else:
                address = uniform_page(env, walk, owner, shared)
            await env.flush_ownership()
            read = env.bench.reads[node]
            read.hold = lambda item, address=address: item["addr"] & ~7 == address
            request = await walk.issue()
            await env.bench.wait_for(lambda: read.held, walk_limit(latency),
                                     f"{what}: the held read of the page's ownership")
            read.hold = None

            # The monitor changes the entry and shoots enclave 5 down while the read is held
            if new_entry is not None and kind == "word":
                env.own.set_page(walk.pa, new_entry)
            elif new_entry is not None:
                env.own.set_uniform(env.own.region_of(walk.pa), new_entry)
            outcome = walk.predict()
            record = await env.shootdown(initiator, enclave, limit=400)
            require(env, request.resp is None,
                    f"{what}: answered while its check waited for memory: {request.describe()}")
            read.release()
            await env.bench.wait_request(request, walk_limit(latency))

            reads = sum(1 for item in read.log[walk.mark:] if item["addr"] & ~7 == address)
            report(env, f"check_across_shootdown_done_latency{latency}_case{index}",
                   record["done_cycle"] - record["write_cycle"],
                   note=f"{what}, SHOOTDOWN write to the SD_STATUS read of DONE, the check's "
                        f"read held")
            if outcome.ok:
                good = (not request.fault and request.resp["paddr"] == outcome.paddr
                        and request.resp["key"] == outcome.key
                        and request.resp["tag_enclave"] == outcome.owner)
            else:
                good = request.fault and request.resp["cause"] == outcome.cause
            require(env, good, f"{what}: the walk answered {request.describe()}, the table now "
                               f"gives {outcome.describe()}")
            require(env, reads == (2 if resent else 1),
                    f"{what}: the held ownership word was read {reads} times, expected "
                    f"{'a second read for the check sent again' if resent else 'one read'}")
            require(env, not walk.restarted(),
                    f"{what}: the host walk read {walk.reads()} PTEs, a cold walk reads "
                    f"{walk.expected}")
    await env.finish()


# A bump parked at the epoch wrap does not hold up other enclaves

@cocotb.test()
async def parked_wrap_lets_others_pass(dut):
    env = await begin(dut, 706, watchdog=60000)
    parked, other, node = 5, 6, 0
    ok = True
    space, vas = enclave_translations(env, parked, 3, 0x5_0000_0000)
    other_space, other_vas = enclave_translations(env, other, 3, 0x6_0000_0000)
    await env.bump_many(parked, 126, nodes=[node])

    # Accesses of epoch 126 outstanding, then a bump to 127 moves them to the previous counter
    held = await hold_translations(env, space, vas, nodes=[node])
    await env.epoch_bump(node, parked)
    epoch, current, previous = await env.read_epoch(node, parked)
    require(env, (epoch, previous) == (127, len(held)),
            f"node {node}: enclave {parked} reads epoch {epoch} counts {current}/{previous}")

    # The shootdown's bump into epoch 128 waits at this node
    parked_mark = await arm_done_irq(env, node)
    await env.shootdown(node, parked, wait=False)
    await env.bench.cycles(60)
    status = await env.bench.monitors[node].read(regs.SD_STATUS)
    require(env, not status & regs.SD_DONE,
            f"node {node}: DONE with {len(held)} accesses of enclave {parked} outstanding")

    # Enclave 6 meanwhile: a bump at the same node, an idle shootdown and one with traffic
    bump = await env.epoch_bump(node, other)
    seen = await wait_epoch(env, node, other, 1, 2000)
    report(env, "parked_wrap_other_bump_wait", seen - bump["issue_cycle"],
           note="EPOCH_BUMP enclave 6 queued to its epoch read back moved, at the node where "
                "enclave 5 waits at its wrap")
    epoch, _, _ = await env.read_epoch(node, parked)
    require(env, epoch == 127, f"node {node}: enclave {parked} reads epoch {epoch} while its "
                               f"bump into 128 should wait")
    record = await env.timed_shootdown(1, other)
    ok &= report(env, "parked_wrap_other_shootdown_idle", record["latency"], 48,
                 note="enclave 6 idle, enclave 5 parked at its wrap on node 0")

    other_held = await hold_translations(env, other_space, other_vas, nodes=[node])
    monitor = env.bench.monitors[1]
    mark = await arm_done_irq(env, 1)
    await env.shootdown(1, other, wait=False)
    await env.bench.cycles(40)
    status = await monitor.read(regs.SD_STATUS)
    require(env, not status & regs.SD_DONE,
            f"DONE with {len(other_held)} accesses of enclave {other} outstanding")
    release_where(env.bench.cores[node],
                  lambda request: request.resp["tag_enclave"] == other)
    record = await env.wait_done(1)
    last = max(request.retire_cycle for request in other_held)
    done = await done_cycle(env, 1, record, mark, last)
    ok &= report(env, "parked_wrap_other_shootdown_after_last_token", done - last, 8,
                 note="enclave 6 accesses outstanding, enclave 5 parked at its wrap on node 0")
    status = await env.bench.monitors[node].read(regs.SD_STATUS)
    require(env, not status & regs.SD_DONE,
            f"node {node}: enclave {parked} DONE while its accesses are outstanding")

    # The parked shootdown ends after the last token of the old epoch
    env.bench.cores[node].release_tokens()
    record = await env.wait_done(node)
    last = max(request.retire_cycle for request in held)
    done = await done_cycle(env, node, record, parked_mark, last)
    ok &= report(env, "parked_wrap_shootdown_after_last_token", done - last, 8,
                 note="enclave 5 accesses of epoch 126 outstanding")
    epoch, current, previous = await env.read_epoch(node, parked)
    require(env, (epoch, current, previous) == (128, 0, 0),
            f"node {node}: enclave {parked} reads epoch {epoch} counts {current}/{previous}")
    require(env, ok, "a shootdown target was missed while another enclave waited at its wrap")
    await env.finish()


# An L2 fill waiting for an SRAM port when a bump or a fence arrives

KB64 = 1 << 16
PRESSURE_PAGES = 128
PRESSURE_VA = 0x10_0000_0000
VICTIM_VA = PRESSURE_VA + PRESSURE_PAGES * KB64


def pressure_space(env, enclave):
    """64 KiB pages in uniformly owned 2 MiB blocks, one to each 64 KiB probe set.

    Every lookup of these pages finds its set flagged for 64 KiB entries and reads both SRAM
    ports, so one lookup a cycle leaves no port for a fill.
    """
    space = env.space(enclave, S1Mode.SV39, GMode.BARE, asid=enclave)
    vas = []
    per_block = MB2 // KB64
    for block_index in range(PRESSURE_PAGES // per_block):
        block = env.data(PageSize.SIZE_2M)
        env.own_page(block, MB2, enclave, key=enclave)
        for index in range(per_block):
            va = PRESSURE_VA + (block_index * per_block + index) * KB64
            space.map(va, block + index * KB64, PageSize.SIZE_64K, "rwx")
            vas.append(va)
    return space, vas


def victim_page(env, space, enclave, index, owner=None, state=OwnState.PRIVATE):
    """A 4 KiB page of its own ownership word, so that its data-page check reads memory."""
    pa = env.data()
    for _ in range(3):
        env.data()
    owner = enclave if owner is None else owner
    env.own_page(pa, KB4, owner, key=owner, state=state, uniform=False)
    va = VICTIM_VA + index * KB4
    space.map(va, pa, PageSize.SIZE_4K, "rwx")
    return va, pa


class Pressure:
    """Requests on all three ports to more 64 KiB pages than an L1 holds, in turn.

    The load and store ports take one half of the pages each and the fetch port all of them, so
    nearly every request misses its L1 and hits the L2.
    """

    def __init__(self, env, node, vas):
        self.env = env
        self.core = env.bench.cores[node]
        half = len(vas) // 2
        self.streams = [(FETCH, vas[half // 2:] + vas[:half // 2]), (LOAD, vas[:half]),
                        (STORE, vas[half:])]
        self.requests = []
        self.stop = False

    async def run(self):
        positions = [0] * len(self.streams)
        issue = {FETCH: self.core.fetch, LOAD: self.core.load, STORE: self.core.store}
        while not self.stop:
            for index, (port, vas) in enumerate(self.streams):
                if len(self.core.ports[port].queue) < 2:
                    va = vas[positions[index] % len(vas)] + 8 * (positions[index] % 8)
                    positions[index] += 1
                    self.requests.append(issue[port](va, priv=1))
            await self.env.bench.cycles(1)

    def missed_between(self, first, last):
        """(requests accepted in [first, last], of which answered later than the next cycle)."""
        window = [request for request in self.requests
                  if request.accept_cycle is not None and first <= request.accept_cycle <= last]
        missed = [request for request in window
                  if request.resp is None or request.latency > 1]
        return len(window), len(missed)


async def warm_pressure(env, node, vas):
    """Every 64 KiB page into the L2, since each bump of their enclave clears them."""
    requests = [env.bench.cores[node].load(va, priv=1) for va in vas]
    for request in requests:
        await env.bench.wait_request(request, walk_limit(40))
        require(env, not request.fault, f"warm-up: {request.describe()}")
    await env.bench.drain()


async def hold_check(env, node, pa, request_va):
    """Load request_va and hold the read of pa's ownership word; returns the request."""
    read = env.bench.reads[node]
    word = env.own.page_entry_address(pa) & ~7
    read.hold = lambda item: item["addr"] == word
    request = env.bench.cores[node].load(request_va, priv=1)
    await env.bench.wait_for(lambda: read.held, walk_limit(40),
                             f"the ownership-word read of the page at {pa:#x}")
    read.hold = None
    return request


def hold_again(env, node, pa):
    """Let the held read of pa's ownership word go and hold the next one.

    Returns a function that lists the reads of the word from the one let go on."""
    read = env.bench.reads[node]
    word = env.own.page_entry_address(pa) & ~7
    mark = max(index for index, item in enumerate(read.log) if item["addr"] == word)
    read.hold = lambda item: item["addr"] == word
    read.release()
    return lambda: [item for item in read.log[mark:] if item["addr"] == word]


def check_pressure(env, pressure, first, last, what):
    accepted, missed = pressure.missed_between(first, last)
    report(env, f"waiting_fill_lookups_{what}", missed,
           note=f"requests accepted from cycle {first} to {last} that missed their L1, "
                f"of {accepted}")
    require(env, accepted and 2 * missed >= accepted,
            f"{what}: only {missed} of {accepted} requests from cycle {first} to {last} missed "
            f"their L1, so the SRAM ports were not kept busy")


@cocotb.test()
async def waiting_fill_dropped_by_bump_and_fence(dut):
    env = await begin(dut, 708, watchdog=60000)
    bench = env.bench
    node, enclave, sharer = 0, 5, 6
    space, vas = pressure_space(env, enclave)
    reclaimed_va, reclaimed_pa = victim_page(env, space, enclave, 0, owner=sharer,
                                             state=OwnState.SHARED_READ)
    remapped_va, old_pa = victim_page(env, space, enclave, 1)
    new_pa = env.data()
    env.own_page(new_pa, KB4, enclave, key=enclave, uniform=False)
    await env.flush_ownership()
    await env.select(node, space)

    await warm_pressure(env, node, vas)

    # Reclaim of a page that enclave 6 shares with the walk's requester. A first bump of 6
    # while the check reads the page's word sends the check again. The page is then freed and
    # 6 bumped again while the check sent again reads the old word, so that bump waits for the
    # check's answer and meets its fill.
    victim = await hold_check(env, node, reclaimed_pa, reclaimed_va + 0x10)
    await env.epoch_bump(node, sharer)
    resent = hold_again(env, node, reclaimed_pa)
    await bench.wait_for(lambda: bench.reads[node].held, walk_limit(40),
                         "the page-entry read of the check sent again")
    bench.reads[node].hold = None
    require(env, victim.resp is None and len(resent()) == 2,
            f"the check was not sent again after the first bump of enclave {sharer}: "
            f"{len(resent())} reads of the page's word, {victim.describe()}")
    env.own.set_page(reclaimed_pa, FREE)
    bump = cocotb.start_soon(env.epoch_bump(node, sharer))
    pressure = Pressure(env, node, vas)
    driver = cocotb.start_soon(pressure.run())
    await bench.cycles(40)
    bench.reads[node].release()
    await bench.wait_request(victim, walk_limit(40))
    operation = await bump
    pressure.stop = True
    await driver
    require(env, not victim.fault and victim.resp["paddr"] == reclaimed_pa + 0x10,
            f"the load checked before the reclaim answered {victim.describe()}, expected "
            f"{reclaimed_pa + 0x10:#x}")
    require(env, operation["cycle"] > victim.resp_cycle,
            f"EPOCH_BUMP completed at cycle {operation['cycle']}, before the load checked "
            f"ahead of it was answered at cycle {victim.resp_cycle}")
    check_pressure(env, pressure, victim.resp_cycle - 4, operation["cycle"], "bump")
    await env.shootdown(node, sharer)
    after = await env.access(node, LOAD, reclaimed_va + 0x10)
    require(env, after.fault and after.resp["cause"] == 5,
            f"after DONE the reclaimed page answered {after.describe()}, expected a load "
            f"access fault")

    # Remap: the PTE moves to a new page while the walk checks the data page, and a fence of
    # the address follows the answer while its fill waits
    await warm_pressure(env, node, vas)
    victim = await hold_check(env, node, old_pa, remapped_va + 0x10)
    space.map(remapped_va, new_pa, PageSize.SIZE_4K, "rwx")
    fences = []

    def fence_on_answer(request):
        if request is victim:
            fences.append(env.fence(node, FenceKind.SFENCE_VMA, addr=remapped_va,
                                    asid_or_vmid=enclave))

    bench.cores[node].ports[LOAD].on_response.append(fence_on_answer)
    pressure = Pressure(env, node, vas)
    driver = cocotb.start_soon(pressure.run())
    await bench.cycles(40)
    bench.reads[node].release()
    await bench.wait_request(victim, walk_limit(40))
    await bench.wait_event(fences[0]["done"], 3000, "the address fence")
    pressure.stop = True
    await driver
    bench.cores[node].ports[LOAD].on_response.remove(fence_on_answer)
    require(env, not victim.fault and victim.resp["paddr"] == old_pa + 0x10,
            f"the load walked before the remap answered {victim.describe()}, expected "
            f"{old_pa + 0x10:#x}")
    check_pressure(env, pressure, victim.resp_cycle - 4, fences[0]["accept_cycle"], "fence")
    after = await env.access(node, LOAD, remapped_va + 0x10)
    require(env, not after.fault and after.resp["paddr"] == new_pa + 0x10,
            f"after the fence the remapped page answered {after.describe()}, expected "
            f"{new_pa + 0x10:#x}")
    await env.finish()
