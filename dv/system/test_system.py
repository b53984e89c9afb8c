"""Shootdowns, epochs, retire tokens, fences, resets, the ring and the monitor registers."""

import cocotb

from model import (Access, CsrSelect, FaultKind, FenceKind, GMode, OwnState, PageSize, S1Mode,
                   owned_by, satp_value, table_pte)

from system_env import FETCH, KB4, LOAD, MB2, PORT_ACCESS, STORE, SystemEnv

import tb_regs as regs
from tb_types import NODES, RING_ANNOUNCE, RING_COMMAND

SCOPE_ALL = regs.SHOOTDOWN_SCOPE_ALL
IDLE_TARGET = 48
PARK_WAIT_STATES = 2
TRAFFIC_TARGET = 8
VA_BASE = 0x10_0000_0000


async def begin(dut, seed, watchdog=20000, own=True):
    env = SystemEnv(dut, seed=seed, name=dut._name)
    await env.start(watchdog, own=own)
    return env


async def enclave_space(env, enclave, asid, pages=6, nodes=range(NODES), va_base=VA_BASE):
    """An Sv39 space of one enclave on the listed instances, with its pages owned by it."""
    space = env.space(enclave, S1Mode.SV39, GMode.BARE, asid=asid)
    mapped, block = env.enclave_pages(space, enclave, pages, va_base)
    for node in nodes:
        await env.select(node, space)
    return space, mapped, block


def tagged(enclave):
    return lambda request: request.resp["tag_enclave"] == enclave


def last_retire(requests):
    cycles = [request.retire_cycle for request in requests]
    return None if None in cycles else max(cycles)


async def epoch_word(env, node, enclave):
    """EPOCH_VALUE of an enclave: (epoch, current, previous, parked)."""
    port = env.ports[node]
    await port.write(regs.EPOCH_SELECT, enclave)
    value = await port.read(regs.EPOCH_VALUE)
    return value & 0xFF, value >> 8 & 0xFF, value >> 16 & 0xFF, bool(value & regs.EPOCH_VALUE_PARKED)


async def wait_epoch_moved(env, node, enclave, epoch, limit):
    """Poll EPOCH_VALUE until the epoch leaves the given value; returns the setup cycle of
    that read, which must show the parked bit clear."""
    port = env.ports[node]
    await port.write(regs.EPOCH_SELECT, enclave)
    start = env.bench.cycle
    while env.bench.cycle - start < limit:
        read = await port.read_transfer(regs.EPOCH_VALUE)
        value = read["data"]
        if value & 0xFF != epoch:
            env.require(not value & regs.EPOCH_VALUE_PARKED,
                        f"node {node}: enclave {enclave} reads epoch {value & 0xFF} with the "
                        f"parked bit set")
            return read["setup_cycle"]
    env.bench.fail(f"node {node}: enclave {enclave} still at epoch {epoch} after {limit} cycles")


# Targets

@cocotb.test()
async def idle_shootdown_target(dut):
    env = await begin(dut, 201, watchdog=20000)
    bench = env.bench
    ok = True
    latencies = []
    for node in range(NODES):
        write, record, done = await env.timed_shootdown(node, 10 + node)
        latency = done - write["cycle"]
        latencies.append(latency)
        ok &= env.measure(f"idle_shootdown_from_node{node}", latency, IDLE_TARGET)
        status = await env.sd_status(node)
        env.require(status == regs.SD_DONE,
                    f"node {node}: SD_STATUS reads {status:#x} after DONE, expected done alone")
        for other in range(NODES):
            await env.check_epoch(other, 10 + node, "after an idle shootdown")

    # Epoch wrap: every instance at epoch 255, then one shootdown takes all four to 0
    enclave = 33
    space, pages, block = await enclave_space(env, enclave, asid=33, pages=2, nodes=[2])
    bumps = [[env.ports[node].issue(True, regs.EPOCH_BUMP, enclave) for _ in range(255)]
             for node in range(NODES)]
    for node in range(NODES):
        await env.ports[node].wait(bumps[node][-1], limit=6000)
        env.require(all(not operation["error"] for operation in bumps[node]),
                    f"node {node}: an EPOCH_BUMP write answered PSLVERR")
        seen = await env.check_epoch(node, enclave, "after 255 bumps")
        env.require(seen[0] == 255, f"node {node}: epoch of enclave {enclave} is {seen[0]}, not 255")

    # An entry cached just before the wrap must not hit after it
    va, old_pa = pages[0]
    before = await env.access(2, LOAD, va, priv=1)
    again = await env.access(2, LOAD, va + 8, priv=1)
    env.require(not before.fault and again.latency == 1,
                f"scenario: the page was not cached before the wrap ({again.describe()})")
    new_pa = block + 0x10_0000
    space.map(va, new_pa, PageSize.SIZE_4K, "rwx")
    await bench.drain()
    write, record, done = await env.timed_shootdown(2, enclave)
    latency = done - write["cycle"]
    ok &= env.measure("idle_shootdown_epoch_wrap", latency, IDLE_TARGET)
    for node in range(NODES):
        seen = await env.check_epoch(node, enclave, "after the wrap")
        env.require(seen[0] == 0, f"node {node}: epoch of enclave {enclave} is {seen[0]} after "
                                  f"the wrap, expected 0")
    after = await env.access(2, LOAD, va + 16, priv=1)
    env.require(not after.fault and after.resp["paddr"] == new_pa + 16,
                f"an entry cached before the epoch wrap answered after it: {after.describe()}")
    env.require(ok, f"idle shootdown target missed: {latencies} and wrap {latency} cycles")
    await env.finish()


@cocotb.test()
async def traffic_shootdown_target(dut):
    env = await begin(dut, 202, watchdog=30000)
    bench = env.bench
    enclave = 12
    space, pages, _ = await enclave_space(env, enclave, asid=12, pages=4)
    vas = [va for va, _ in pages]
    for node in range(NODES):
        await env.warm(node, vas)
    await bench.drain()

    cases = [("one_instance", (1,), 0, (0,)), ("three_instances", (1, 2, 3), 0, (0, 10, 25)),
             ("initiator_and_one", (0, 2), 3, (30, 0))]
    ok = True
    results = {}
    for name, holders, initiator, delays in cases:
        if env.irq_lag[initiator] is None:
            await env.calibrate_irq(initiator)
        env.hold(holders)
        for node in holders:
            await env.traffic(node, vas, 7)
        for node in holders:
            env.require(env.model.outstanding(node, enclave) > 0,
                        f"scenario: nothing of enclave {enclave} outstanding at node {node}")
        await env.arm_irq(initiator)
        write = await env.shootdown(initiator, enclave, wait=False)
        status = await env.sd_status(initiator)
        env.require(status == regs.SD_BUSY, f"node {initiator}: SD_STATUS {status:#x} right after "
                                            f"an accepted SHOOTDOWN, expected busy alone")
        await bench.cycles(150)
        refused = await env.ports[initiator].write(regs.SHOOTDOWN, enclave | SCOPE_ALL,
                                                   expect_error=True)
        status = await env.sd_status(initiator)
        env.require(status == regs.SD_BUSY and env.irq_after(initiator, write["cycle"]) is None,
                    f"{name}: shootdown from node {initiator} not busy alone ({status:#x}) while "
                    f"tokens are held; refused write at cycle {refused['cycle']}")
        released = []
        for node, delay in zip(holders, delays):
            released += env.release(node, delay=delay)
        record = await env.wait_done(initiator, limit=3000)
        done = await env.done_cycle(initiator, record)
        rise = env.irq_after(initiator, write["cycle"])
        last = last_retire(released)
        env.require(last is not None and last < done,
                    f"{name}: DONE at cycle {done} before the last held token ({last})")
        results[name] = done - last
        bench.log.info("%s: last token at %d, last busy read at %d, DONE read at %d, interrupt "
                       "at %s, DONE taken as %d", name, last, record["busy_read"],
                       record["done_cycle"], rise, done)
        ok &= env.measure(f"traffic_shootdown_{name}", done - last, TRAFFIC_TARGET)
        for node in range(NODES):
            await env.check_epoch(node, enclave, f"after {name}")
    await env.check_no_errors(what="after shootdowns with traffic")
    env.require(ok, f"shootdown-with-traffic target missed: {results}")
    await env.finish()


# Reclaim sequence

@cocotb.test()
async def reclaim_every_initiator(dut):
    env = await begin(dut, 203, watchdog=40000)
    bench = env.bench
    enclave, new_owner = 5, 7
    space, pages, block = await enclave_space(env, enclave, asid=5, pages=8)
    vas = [va for va, _ in pages]
    for core in bench.cores:
        for port in core.ports:
            port.retire_delay = (20, 90)
    for initiator in range(NODES):
        va, pa = pages[initiator]
        for node in range(NODES):
            await env.traffic(node, [va] + vas[4:], 9)
        env.require(sum(len(core.unretired) for core in bench.cores) > 0,
                    "scenario: no access outstanding when the reclaim starts")

        env.own.set_page(pa, owned_by(new_owner, key=new_owner))
        await env.epoch_bump(initiator, enclave)
        record = await env.shootdown(initiator, enclave, limit=4000)
        bench.log.info("reclaim from node %d: DONE %d cycles after the SHOOTDOWN write", initiator,
                       record["done_cycle"] - record["write_cycle"])

        for node in range(NODES):
            seen = await env.check_epoch(node, enclave, f"after the reclaim from node {initiator}")
            env.require(seen[2] == 0, f"node {node}: previous counter of enclave {enclave} is "
                                      f"{seen[2]} after DONE")
        for node in range(NODES):
            for port in (FETCH, LOAD, STORE):
                outcome = env.expected(node, va, PORT_ACCESS[port])
                env.require(outcome.fault == FaultKind.ACCESS,
                            f"scenario: the model does not deny the reclaimed page: "
                            f"{outcome.describe()}")
                request = await env.access(node, port, va + 0x40, priv=1)
                env.require(request.fault and request.resp["cause"] == outcome.cause,
                            f"reclaimed page still reachable after DONE: {request.describe()}")
    await env.check_no_errors(what="after the reclaims")
    await env.finish()


# Epoch wrap with accesses outstanding

@cocotb.test()
async def epoch_wrap_outstanding(dut):
    env = await begin(dut, 204, watchdog=30000)
    bench = env.bench
    node, enclave = 1, 9
    port = env.ports[node]
    space, pages, _ = await enclave_space(env, enclave, asid=9, pages=3, nodes=[node])
    vas = [va for va, _ in pages]
    await env.warm(node, vas)
    await bench.drain()

    # The bumps into epoch 128 and into epoch 0 wait for the previous counter
    for target in (128, 0):
        epoch = env.model.instances[node].counters.epoch[enclave]
        count = (target - 2 - epoch) % 256
        bumps = [port.issue(True, regs.EPOCH_BUMP, enclave) for _ in range(count)]
        if bumps:
            await port.wait(bumps[-1], limit=3000)
        seen = await env.check_epoch(node, enclave, f"after {count} bumps")
        env.require(seen[0] == (target - 2) % 256, f"epoch is {seen[0]} after {count} bumps")

        env.hold([node])
        first = await env.traffic(node, vas, 6)
        await env.epoch_bump(node, enclave)
        await bench.cycles(4)
        second = await env.traffic(node, vas, 5)
        env.require(all(request.resp["tag_epoch"] == (target - 2) % 256 for request in first)
                    and all(request.resp["tag_epoch"] == (target - 1) % 256
                            for request in second),
                    "scenario: accesses not tagged with the two epochs before the bump: "
                    + "; ".join(request.describe() for request in first + second))
        await env.check_epoch(node, enclave, f"at epoch {(target - 1) % 256} with both counters")

        # The bump into epoch 0 or 128 parks, and its write is not held
        write = await port.write(regs.EPOCH_BUMP, enclave, limit=40)
        env.require(write["wait_states"] == PARK_WAIT_STATES,
                    f"the EPOCH_BUMP into epoch {target} took {write['wait_states']} wait states "
                    f"with {len(first)} accesses of epoch {(target - 2) % 256} outstanding, "
                    f"expected {PARK_WAIT_STATES}")
        await bench.cycles(150)
        seen = await epoch_word(env, node, enclave)
        env.require(seen == ((target - 1) % 256, len(second), len(first), True),
                    f"EPOCH_VALUE while the bump into epoch {target} is parked is {seen}")
        released = env.release(node, lambda request: request in first)
        moved = await wait_epoch_moved(env, node, enclave, (target - 1) % 256, 400)
        last = last_retire(released)
        env.require(last is not None and moved > last,
                    f"the bump into epoch {target} took effect by cycle {moved}, before the last "
                    f"token of epoch {(target - 2) % 256} at cycle {last}")
        bench.log.info("bump into epoch %d seen %d cycles after the last old token",
                       target, moved - last)
        seen = await env.check_epoch(node, enclave, f"after the bump into epoch {target}")
        env.require(seen == (target, 0, len(second)),
                    f"EPOCH_VALUE after the bump into epoch {target} is {seen}")
        env.release(node)
        await bench.drain()
        await env.check_epoch(node, enclave, f"after epoch {target} drained")
    await env.check_no_errors(what="after the epoch wrap")
    await env.finish()


# A parked bump does not hold the monitor

async def park_bump(env, node, enclave, asid, va_base):
    """Take the enclave to epoch 127 with accesses of epoch 126 held in its previous counter
    and accesses of epoch 127 held in its current one; returns both lists."""
    bench = env.bench
    port = env.ports[node]
    space, pages, _ = await enclave_space(env, enclave, asid=asid, pages=3, nodes=[node],
                                          va_base=va_base)
    vas = [va for va, _ in pages]
    await env.warm(node, vas)
    await bench.drain()
    count = (126 - env.model.instances[node].counters.epoch[enclave]) % 256
    bumps = [port.issue(True, regs.EPOCH_BUMP, enclave) for _ in range(count)]
    if bumps:
        await port.wait(bumps[-1], limit=3000)
    env.hold([node])
    old = await env.traffic(node, vas, 4)
    await env.epoch_bump(node, enclave)
    await bench.cycles(4)
    new = await env.traffic(node, vas, 3)
    env.require(all(request.resp["tag_epoch"] == 126 for request in old)
                and all(request.resp["tag_epoch"] == 127 for request in new),
                "scenario: accesses not tagged with epochs 126 and 127: "
                + "; ".join(request.describe() for request in old + new))
    return old, new


@cocotb.test()
async def parked_bump_frees_apb(dut):
    """The monitor's core holds an access of enclave 12 whose token it sends only once the
    EPOCH_BUMP into epoch 128 has completed, as a younger access behind the APB store would.
    The write completes, the parked bit reads 1, another EPOCH_BUMP of the enclave joins the
    parked bump without wait states, and after the token the bump takes effect once."""
    env = await begin(dut, 230, watchdog=30000)
    bench = env.bench
    node, enclave = 2, 12
    port = env.ports[node]
    old, new = await park_bump(env, node, enclave, asid=12, va_base=VA_BASE)

    write = port.issue(True, regs.EPOCH_BUMP, enclave)
    completed = await port.finished(write, 200)
    env.require(completed, "EPOCH_BUMP into epoch 128 still held after 200 cycles while the "
                           "accesses that its bump waits for wait for the write")
    env.require(write["wait_states"] == PARK_WAIT_STATES and not write["error"],
                f"EPOCH_BUMP into epoch 128 took {write['wait_states']} wait states, "
                f"PSLVERR {write['error']}, expected {PARK_WAIT_STATES} and no error")
    seen = await epoch_word(env, node, enclave)
    env.require(seen == (127, len(new), len(old), True),
                f"EPOCH_VALUE after the write is {seen}, expected epoch 127, counts "
                f"{len(new)}/{len(old)} and the parked bit")
    status = await env.sd_status(node)
    env.require(status == 0, f"SD_STATUS reads {status:#x} with no shootdown written")

    joined = await port.write(regs.EPOCH_BUMP, enclave, limit=40)
    env.require(joined["wait_states"] == 0,
                f"EPOCH_BUMP of the parked enclave took {joined['wait_states']} wait states")
    await bench.cycles(100)
    seen = await epoch_word(env, node, enclave)
    env.require(seen == (127, len(new), len(old), True),
                f"EPOCH_VALUE 100 cycles after the second write is {seen}")

    released = env.release(node, lambda request: request in old)
    moved = await wait_epoch_moved(env, node, enclave, 127, 400)
    last = last_retire(released)
    env.require(last is not None and moved > last,
                f"the parked bump took effect by cycle {moved}, the last old token came at {last}")
    seen = await env.check_epoch(node, enclave, "after the parked bump took effect")
    env.require(seen == (128, 0, len(new)),
                f"EPOCH_VALUE after the parked bump is {seen}, expected epoch 128 once, "
                f"counts 0/{len(new)}")
    env.release(node)
    await bench.drain()
    await env.check_no_errors(nodes=[node], what="after the parked bump")
    await env.finish()


@cocotb.test()
async def parked_bump_lets_other_bump_pass(dut):
    """While a bump of enclave 14 is parked, an EPOCH_BUMP of enclave 15 at the same node is
    held only for its own bump and has taken effect when it completes, and enclave 14 stays
    parked until its old accesses retire."""
    env = await begin(dut, 231, watchdog=30000)
    bench = env.bench
    node, enclave, other = 3, 14, 15
    port = env.ports[node]
    old, new = await park_bump(env, node, enclave, asid=14, va_base=VA_BASE)
    other_space, other_pages, _ = await enclave_space(env, other, asid=15, pages=2, nodes=[node],
                                                      va_base=VA_BASE + 0x100_0000)
    other_vas = [va for va, _ in other_pages]

    write = await port.write(regs.EPOCH_BUMP, enclave, limit=40)
    env.require(write["wait_states"] == PARK_WAIT_STATES,
                f"EPOCH_BUMP into epoch 128 took {write['wait_states']} wait states")
    before = env.model.instances[node].counters.epoch[other]
    for round_index in range(3):
        await port.write(regs.EPOCH_BUMP, other, limit=400)
        seen = await epoch_word(env, node, other)
        env.require(seen == ((before + 1 + round_index) % 256, 0, 0, False),
                    f"EPOCH_VALUE of enclave {other} after its bump {round_index} is {seen}")
        parked = await epoch_word(env, node, enclave)
        env.require(parked == (127, len(new), len(old), True),
                    f"EPOCH_VALUE of enclave {enclave} is {parked} while it should be parked")
    await env.select(node, other_space)
    later = await env.traffic(node, other_vas, 3)
    env.require(all(request.resp["tag_epoch"] == (before + 3) % 256 for request in later),
                "accesses of the bumped enclave not tagged with its new epoch: "
                + "; ".join(request.describe() for request in later))

    env.release(node, lambda request: request in old)
    await wait_epoch_moved(env, node, enclave, 127, 400)
    seen = await env.check_epoch(node, enclave, "after the parked bump took effect")
    env.require(seen == (128, 0, len(new)), f"EPOCH_VALUE of enclave {enclave} is {seen}")
    env.release(node)
    await bench.drain()
    await env.check_epoch(node, other, "after its bumps")
    await env.finish()


# Crossing shootdowns while hfence.gvma sweeps

@cocotb.test()
async def crossing_shootdowns_during_gvma(dut):
    env = await begin(dut, 205, watchdog=40000)
    bench = env.bench
    guest = env.space(0, S1Mode.SV39, GMode.SV39X4, asid=2, vmid=3, virt=True)
    pages, block = env.enclave_pages(guest, 0, 10, 0x4000_0000, key=2)
    vas = [va for va, _ in pages]
    for node in range(NODES):
        await env.select(node, guest)
        await env.warm(node, vas, virt=True, ports=(LOAD,))
    await bench.drain()

    rounds = [("different_enclaves", (14, 15), 0), ("same_enclave", (16, 16), 0),
              ("same_enclave_offset", (17, 17), 1)]
    problems = []
    for index, (name, enclaves, offset) in enumerate(rounds):
        va, _ = pages[index]
        gpa = guest.stage1.lookup(va) & ~(KB4 - 1)
        new_pa = block + 0x10_0000 + index * KB4
        guest.gstage.map(gpa, new_pa, PageSize.SIZE_4K, "rwx", user=True)
        for node in (0, 2):
            await env.arm_irq(node)
        before = [{enclave: env.model.epoch(node, enclave) for enclave in enclaves}
                  for node in range(NODES)]
        start = bench.cycle + 2
        fences = [env.fence(node, FenceKind.HFENCE_GVMA, asid_or_vmid=3) for node in range(NODES)]
        writes = [env.ports[0].issue(True, regs.SHOOTDOWN, enclaves[0] | SCOPE_ALL, at_cycle=start),
                  env.ports[2].issue(True, regs.SHOOTDOWN, enclaves[1] | SCOPE_ALL,
                                     at_cycle=start + offset)]
        for node, operation in zip((0, 2), writes):
            await env.ports[node].wait(operation)
            env.require(not operation["error"], f"{name}: SHOOTDOWN at node {node} refused")
        for node in (0, 2):
            await env.wait_done(node, limit=3000)
        for node, fence in enumerate(fences):
            await bench.wait_event(fence["done"], 3000, f"node {node} hfence.gvma done")
        overlap = [fence["done_cycle"] > writes[0]["cycle"] for fence in fences]
        bench.log.info("%s: fences done at %s, shootdowns written at %s and %s, overlap %s", name,
                       [fence["done_cycle"] for fence in fences], writes[0]["cycle"],
                       writes[1]["cycle"], overlap)
        for node in range(NODES):
            request = await env.access(node, LOAD, va + 0x80, priv=1, virt=1)
            env.require(not request.fault and request.resp["paddr"] == new_pa + 0x80,
                        f"{name}: translation from before hfence.gvma returned after its done: "
                        f"{request.describe()}")
            # Shootdowns of one enclave that wait together may share a bump
            for enclave in set(enclaves):
                seen = await env.epoch_value(node, enclave)
                counters = env.model.instances[node].counters
                wanted = (counters.epoch[enclave], 0, 0)
                rise = (seen[0] - before[node][enclave]) % 256
                most = enclaves.count(enclave)
                if seen != wanted or not 1 <= rise <= most:
                    problems.append(f"{name}: node {node} enclave {enclave} EPOCH_VALUE {seen}, "
                                    f"expected {wanted} and a rise of 1 to {most}")
    for node in range(NODES):
        env.require(len(env.fence_done_cycles[node]) == len(rounds),
                    f"node {node}: {len(env.fence_done_cycles[node])} fence done pulses for "
                    f"{len(rounds)} fences")
    await env.check_no_errors(what="after crossing shootdowns")
    env.require(not problems, "; ".join(problems))
    await env.finish()


# DR-4

@cocotb.test()
async def dr4_crossing_same_enclave(dut):
    env = await begin(dut, 206, watchdog=40000)
    bench = env.bench
    problems = []
    for offset in (0, 1, 3):
        enclave = 20 + offset
        space, pages, _ = await enclave_space(env, enclave, asid=enclave, pages=4,
                                              va_base=VA_BASE + offset * 0x100_0000)
        vas = [va for va, _ in pages]
        for node in range(NODES):
            await env.warm(node, vas)
        await bench.drain()
        env.hold(range(NODES))
        for node in range(NODES):
            await env.traffic(node, vas, 5)
        before = [env.model.epoch(node, enclave) for node in range(NODES)]
        start = bench.cycle + 2
        writes = [env.ports[0].issue(True, regs.SHOOTDOWN, enclave | SCOPE_ALL, at_cycle=start),
                  env.ports[2].issue(True, regs.SHOOTDOWN, enclave | SCOPE_ALL,
                                     at_cycle=start + offset)]
        for node, operation in zip((0, 2), writes):
            await env.ports[node].wait(operation)
        await bench.cycles(200)
        for node in (0, 2):
            status = await env.sd_status(node)
            env.require(status == regs.SD_BUSY,
                        f"offset {offset}: shootdown from node {node} reads {status:#x} while "
                        f"every token of the old epochs is held")
        # One bump may serve both shootdowns at a node, so the epoch rises by one or two
        for node in range(NODES):
            seen = await env.epoch_value(node, enclave)
            wanted = (0, env.model.outstanding(node, enclave))
            env.require(seen[1:] == wanted,
                        f"offset {offset}: node {node} counters {seen[1:]} with both shootdowns "
                        f"waiting, expected {wanted}")
            low, high = env.model.epoch_range(node, enclave)
            allowed = sorted({count % 256 for count in range(low, high + 1)})
            rise = (seen[0] - before[node]) % 256
            if seen[0] not in allowed or not 1 <= rise <= 2:
                problems.append(f"offset {offset}: node {node} epoch of enclave {enclave} is "
                                f"{seen[0]} after two shootdowns, expected one of {allowed}")
        for node in range(NODES):
            env.release(node, delay=3 * node)
        for node in (0, 2):
            await env.wait_done(node, limit=3000)
        for node in range(NODES):
            seen = await env.epoch_value(node, enclave)
            env.require(seen[1:] == (0, 0), f"node {node}: counters {seen[1:]} after DONE")
        await env.check_no_errors(what=f"after crossing shootdowns, offset {offset}")
    env.require(not problems, "; ".join(problems))
    await env.finish()


@cocotb.test()
async def dr4_bump_then_shootdown(dut):
    env = await begin(dut, 207, watchdog=30000)
    bench = env.bench
    enclave = 21
    space, pages, _ = await enclave_space(env, enclave, asid=21, pages=4)
    vas = [va for va, _ in pages]
    for node in (0, 2):
        await env.warm(node, vas)
    await bench.drain()

    await env.calibrate_irq(0)
    env.hold([0, 2])
    old = {node: await env.traffic(node, vas, 6) for node in (0, 2)}
    await env.epoch_bump(0, enclave)
    await bench.cycles(4)
    new = await env.traffic(0, vas, 5)
    await env.check_epoch(0, enclave, "after EPOCH_BUMP with accesses outstanding")
    await env.arm_irq(0)
    write = await env.shootdown(0, enclave, wait=False)

    released = env.release(2) + env.release(0, lambda request: request in old[0])
    await bench.cycles(120)
    status = await env.sd_status(0)
    env.require(status == regs.SD_BUSY,
                f"SD_STATUS {status:#x} with the accesses made between EPOCH_BUMP and SHOOTDOWN "
                f"still outstanding")
    seen = await env.epoch_value(0, enclave)
    wanted = (env.model.epoch(0, enclave), 0, env.model.outstanding(0, enclave))
    env.require(seen == wanted and wanted[2] == len(new),
                f"EPOCH_VALUE {seen} while the shootdown waits, expected {wanted}")

    released = env.release(0)
    record = await env.wait_done(0, limit=3000)
    done = await env.done_cycle(0, record)
    last = last_retire(released)
    env.require(len(released) == len(new) and last is not None and last < done,
                f"DONE at {done}, last held token at {last}")
    ok = env.measure("traffic_shootdown_after_epoch_bump", done - last, TRAFFIC_TARGET)
    for node in range(NODES):
        await env.check_epoch(node, enclave, "after DONE")
    await env.check_no_errors(what="after EPOCH_BUMP then SHOOTDOWN")
    env.require(ok, f"DONE came {done - last} cycles after the last token")
    await env.finish()


@cocotb.test()
async def dr4_outstanding_limit(dut):
    env = await begin(dut, 208, watchdog=20000)
    bench = env.bench
    node = 3
    space = env.space(0, S1Mode.SV39, GMode.BARE, asid=8)
    pages, _ = env.enclave_pages(space, 0, 4, VA_BASE)
    vas = [va for va, _ in pages]
    await env.select(node, space)
    await env.warm(node, vas)
    await bench.drain()

    env.hold([node])
    core = bench.cores[node]
    requests = [core.request(index % 3, vas[index % 4] + 8 * (index % 64), priv=1)
                for index in range(300)]
    progress = -1
    while True:
        await bench.cycles(60)
        answered = sum(request.resp is not None for request in requests)
        if answered == progress:
            break
        progress = answered
    outstanding = env.model.outstanding(node)
    limit = 235

    # Ready in cycle a follows the total as it stood at the end of cycle a-2, which holds
    # the responses of cycles up to a-2, because a response is counted in the cycle the
    # core sees it and ready leaves a register. Every token is held, so none of them has
    # retired.
    answered = [request for request in requests if request.resp is not None]
    counted = sorted(request.resp_cycle for request in answered)
    over = []
    for request in answered:
        seen = sum(1 for cycle in counted if cycle <= request.accept_cycle - 2)
        if seen >= limit:
            over.append((request.accept_cycle, seen))
    env.require(not over, f"requests accepted with {limit} or more responses outstanding, as "
                          f"(accept cycle, outstanding): {over[:6]}")
    env.require(limit <= outstanding <= 255,
                f"the ports stopped with {outstanding} accesses outstanding, expected the limit "
                f"of {limit} to be reached and 255 never passed")
    bench.log.info("ports stopped with %d accesses outstanding", outstanding)
    seen = await env.check_epoch(node, 0, "at the outstanding limit")
    env.require(seen[1] == outstanding, f"EPOCH_VALUE current counter {seen[1]}")
    env.release(node)
    for request in requests:
        await bench.wait_request(request, 3000)
    await bench.drain()
    await env.check_epoch(node, 0, "after the limit drained")
    await env.check_no_errors(what="after the outstanding limit")
    await env.finish()


# DR-6

@cocotb.test()
async def dr6_reset_mid_shootdown(dut):
    env = await begin(dut, 209, watchdog=40000)
    bench = env.bench
    enclave = 22
    timeout = 1500
    space, pages, _ = await enclave_space(env, enclave, asid=22, pages=4)
    vas = [va for va, _ in pages]
    for node in range(NODES):
        await env.warm(node, vas)
    await bench.drain()
    await env.ports[0].write(regs.SD_TIMEOUT, timeout)
    env.require(await env.ports[0].read(regs.SD_TIMEOUT) == timeout, "SD_TIMEOUT did not take")

    # Held in reset past the timeout
    env.hold([2])
    await env.traffic(2, vas, 6)
    await env.arm_irq(0)
    write = await env.shootdown(0, enclave, wait=False)
    await bench.cycles(60)
    bench.quiesce[2] = 1
    await bench.cycles(8)
    bench.assert_reset(2)
    status, cycle = await env.poll_finished(0, timeout + 200)
    rise = env.irq_after(0, write["cycle"])
    seen = cycle if rise is None else min(rise, cycle)
    env.require(status == regs.SD_TIMEOUT_BIT,
                f"SD_STATUS reads {status:#x} after an instance stayed in reset, expected timeout "
                f"alone")
    elapsed = seen - write["cycle"]
    bench.log.info("shootdown timed out %d cycles after the write (SD_TIMEOUT %d)", elapsed,
                   timeout)
    env.require(timeout <= elapsed <= timeout + 4,
                f"timeout reported {elapsed} cycles after the SHOOTDOWN write, SD_TIMEOUT {timeout}")
    env.settle_shootdown(0)
    bench.release_reset(2)
    await env.wait_announced([2])
    await env.select(2, space)
    await env.enable_ownership([2])
    for node in range(NODES):
        await env.check_epoch(node, enclave, "after the timeout")
    await env.shootdown_when_accepted(0, enclave)
    status = await env.sd_status(0)
    env.require(status == regs.SD_BUSY, f"SD_STATUS {status:#x} after the next SHOOTDOWN")
    await env.wait_done(0, limit=2000)

    # A short reset while the shootdown waits for the instance
    env.hold([2])
    await env.traffic(2, vas, 6)
    write = await env.shootdown(0, enclave, wait=False)
    await bench.cycles(40)
    await bench.reset_node(2, cycles=4, quiesce=8)
    status, cycle = await env.poll_finished(0, timeout + 200)
    env.require(status in (regs.SD_DONE, regs.SD_TIMEOUT_BIT),
                f"SD_STATUS reads {status:#x} after the reset, expected done or timeout alone")
    if status == regs.SD_DONE:
        env.done_seen(0, cycle)
    else:
        env.require(cycle - write["cycle"] >= timeout,
                    f"timeout reported {cycle - write['cycle']} cycles after the write")
        env.settle_shootdown(0)
    bench.log.info("short reset in mid-shootdown ended with SD_STATUS %#x", status)
    await env.wait_announced([2])
    await env.select(2, space)
    await env.enable_ownership([2])
    await env.warm(2, vas)
    await bench.drain()
    write, record, done = await env.timed_shootdown(0, enclave)
    env.measure("idle_shootdown_after_instance_reset", done - write["cycle"], IDLE_TARGET)
    for node in range(NODES):
        await env.check_epoch(node, enclave, "after the instance came back")
    await env.check_no_errors(what="after resets in mid-shootdown")
    await env.finish()


@cocotb.test()
async def dr6_reset_with_outstanding(dut):
    env = await begin(dut, 210, watchdog=20000)
    bench = env.bench
    enclave = 23
    space, pages, _ = await enclave_space(env, enclave, asid=23, pages=4)
    vas = [va for va, _ in pages]
    for node in range(NODES):
        await env.warm(node, vas)
    await bench.drain()
    env.hold([1])
    await env.traffic(1, vas, 8)
    seen = await env.check_epoch(1, enclave, "with accesses outstanding")
    env.require(seen[1] == 8, f"scenario: current counter {seen[1]}, expected 8")

    await bench.reset_node(1, cycles=6, quiesce=8)
    await bench.cycles(4)
    for checked in (enclave, 0):
        seen = await env.check_epoch(1, checked, "after the reset")
        env.require(seen == (0, 0, 0), f"node 1 enclave {checked}: EPOCH_VALUE {seen} after reset")
    await env.wait_announced([1])
    write, record, done = await env.timed_shootdown(0, enclave)
    ok = env.measure("idle_shootdown_after_reset_with_outstanding", done - write["cycle"],
                     IDLE_TARGET)
    await env.check_no_errors(what="after a reset with accesses outstanding")
    await env.select(1, space)
    await env.enable_ownership([1])
    await env.traffic(1, vas, 6)
    await bench.drain()
    await env.check_no_errors(what="after the reset instance's tokens")
    env.require(ok, "idle shootdown after a reset missed its target")
    await env.finish()


@cocotb.test()
async def dr6_shootdown_first_cycle(dut):
    env = await begin(dut, 211, watchdog=20000, own=False)
    bench = env.bench
    problems = []

    async def refused_then_taken(node, first, release):
        answered = await env.ports[node].finished(first, 200)
        env.require(first["setup_cycle"] == release,
                    f"scenario: SHOOTDOWN setup at cycle {first['setup_cycle']}, reset released "
                    f"at {release}")
        if not answered:
            problems.append(f"node {node}: no PREADY for a SHOOTDOWN write whose setup phase is "
                            f"the first cycle after reset (cycle {release}), withdrawn after 200 "
                            f"cycles")
        else:
            env.require(first["error"] == 1,
                        f"node {node}: SHOOTDOWN in the first cycle after reset was accepted")
        attempts = await env.shootdown_when_accepted(node, 24 + node)
        home = env.ring.returned(node, RING_ANNOUNCE, since=release)
        env.require(home, f"node {node}: SHOOTDOWN accepted before its announcement came home")
        taken = attempts[-1]["cycle"]
        early = [attempt["cycle"] for attempt in attempts[:-1] if attempt["cycle"] > home[0] + 2]
        env.require(taken >= home[0] and not early,
                    f"node {node}: announcement home at {home[0]}, SHOOTDOWN taken at {taken}, "
                    f"refused at {early}")
        bench.log.info("node %d: announcement home %d cycles after release, SHOOTDOWN taken %d "
                       "cycles after it", node, home[0] - release, taken - home[0])
        return taken

    # One instance at a time, the others running
    for node in (0, 2):
        await bench.reset_node(node, cycles=4, quiesce=8)
        release = bench.cycle + 1
        first = env.ports[node].issue(True, regs.SHOOTDOWN, (24 + node) | SCOPE_ALL,
                                      expect_error=None)
        await refused_then_taken(node, first, release)
        await env.wait_done(node, limit=2000)

    # All four at once
    for node in range(NODES):
        bench.quiesce[node] = 1
    await bench.cycles(4)
    for node in range(NODES):
        bench.assert_reset(node)
    await bench.cycles(6)
    for node in range(NODES):
        bench.release_reset(node)
    release = bench.cycle + 1
    firsts = [env.ports[node].issue(True, regs.SHOOTDOWN, (24 + node) | SCOPE_ALL,
                                    expect_error=None) for node in range(NODES)]
    for node in range(NODES):
        await refused_then_taken(node, firsts[node], release)
    for node in range(NODES):
        await env.wait_done(node, limit=3000)
    await env.finish()
    env.require(not problems, "; ".join(problems))


@cocotb.test()
async def dr6_staggered_release(dut):
    env = SystemEnv(dut, seed=212, name=dut._name)
    bench = env.bench
    await bench.start(20000)
    await bench.cycles(6)
    bench.release_reset(0)
    release = bench.cycle + 1
    port = env.ports[0]
    for _ in range(8):
        await port.write(regs.SHOOTDOWN, 30 | SCOPE_ALL, expect_error=True)
        await bench.cycles(40)
    sends = env.ring.seen(0, RING_ANNOUNCE, initiator=0, since=release)
    gaps = [later - earlier for earlier, later in zip(sends, sends[1:])]
    bench.log.info("node 0 announcements at %s while the others are in reset", sends)
    env.require(len(sends) >= 4 and all(gap == 64 for gap in gaps),
                f"node 0 sent its announcement at cycles {sends} (gaps {gaps}) while its "
                f"neighbours were in reset, expected a copy every 64 cycles")
    env.require(not env.ring.returned(0, RING_ANNOUNCE, since=release),
                "node 0's announcement came home through instances in reset")

    for node in (1, 2, 3):
        bench.release_reset(node)
    others = bench.cycle + 1
    attempts = await env.shootdown_when_accepted(0, 30, limit=400)
    taken = attempts[-1]["cycle"]
    home = env.ring.returned(0, RING_ANNOUNCE, since=others)
    env.require(home and home[0] <= taken,
                f"node 0 SHOOTDOWN taken at {taken}, its announcement home at {home[:1]}")
    bench.log.info("node 0 SHOOTDOWN taken %d cycles after the others left reset", taken - others)
    env.require(taken - others <= 64 + 24,
                f"node 0 needed {taken - others} cycles after its neighbours left reset")
    await env.wait_done(0, limit=2000)
    for node in (1, 2, 3):
        await env.shootdown_when_accepted(node, 30 + node)
        await env.wait_done(node, limit=2000)
    await env.finish()


@cocotb.test()
async def dr6_quiesce_before_reset(dut):
    env = await begin(dut, 213, watchdog=40000, own=False)
    bench = env.bench
    timeout = 600
    for node in (0, 1):
        await env.ports[node].write(regs.SD_TIMEOUT, timeout)
    outcomes = {0: [], 1: []}
    running = {"on": True}

    async def initiator(node, enclave):
        while running["on"]:
            attempts = await env.shootdown_when_accepted(node, enclave, limit=2000)
            status, cycle = await env.poll_finished(node, timeout + 200)
            if status == regs.SD_DONE:
                env.done_seen(node, cycle)
            elif status == regs.SD_TIMEOUT_BIT:
                env.settle_shootdown(node)
            else:
                env.bench.fail(f"node {node}: SD_STATUS {status:#x} when busy cleared")
            outcomes[node].append((attempts[-1]["cycle"], cycle, status))

    tasks = [cocotb.start_soon(initiator(0, 25)), cocotb.start_soon(initiator(1, 26))]
    await bench.cycles(200)
    quiesce = bench.cycle + 1
    passing = [cycle for cycle, node, _ in env.ring.messages if node == 2 and cycle < quiesce]
    env.require(passing, "scenario: no ring traffic through node 2 before the quiesce")
    bench.quiesce[2] = 1
    await bench.cycles(30)
    bench.assert_reset(2)
    await bench.cycles(40)
    bench.release_reset(2)
    back = bench.cycle + 1
    await env.wait_announced([2])
    await bench.cycles(timeout + 400)
    running["on"] = False
    for task in tasks:
        await task
    for node in (0, 1):
        finished = [outcome for outcome in outcomes[node] if outcome[0] > back]
        env.require(any(status == regs.SD_DONE for _, _, status in finished),
                    f"node {node}: no shootdown completed after node 2 came back: {outcomes[node]}")
        bench.log.info("node %d shootdowns (written, ended, status): %s", node, outcomes[node])
    await env.check_no_errors(what="after the quiesced reset")
    await env.finish()


@cocotb.test()
async def dr6_stale_ack_after_initiator_reset(dut):
    env = await begin(dut, 214, watchdog=30000)
    bench = env.bench
    old_enclave, new_enclave = 27, 28
    space_old, pages_old, _ = await enclave_space(env, old_enclave, asid=27, pages=2, nodes=[3])
    space_new, pages_new, _ = await enclave_space(env, new_enclave, asid=28, pages=2, nodes=[3],
                                                  va_base=VA_BASE + 0x100_0000)
    await env.ports[0].write(regs.SD_TIMEOUT, 4000)
    await bench.reset_node(0, cycles=4, quiesce=8)
    await env.wait_announced([0])
    await env.enable_ownership([0])

    env.hold([3])
    await env.select(3, space_old)
    await env.traffic(3, [va for va, _ in pages_old], 6)
    await env.select(3, space_new)
    await env.traffic(3, [va for va, _ in pages_new], 6)
    old = await env.shootdown(0, old_enclave, wait=False)
    await bench.cycles(80)
    env.settle_shootdown(0)
    await bench.reset_node(0, cycles=4, quiesce=8)
    await env.shootdown_when_accepted(0, new_enclave)
    env.release(3, tagged(old_enclave))
    await bench.cycles(300)
    commands = [(cycle, message["seq"], message["enclave"])
                for cycle, node, message in env.ring.messages
                if node == 0 and message["kind"] == RING_COMMAND and message["initiator"] == 0
                and cycle >= old["cycle"]]
    bench.log.info("node 0 commands (cycle, seq, enclave): %s", commands)
    status = await env.sd_status(0)
    env.require(status == regs.SD_BUSY,
                f"SD_STATUS {status:#x}: the shootdown of enclave {new_enclave} finished while "
                f"node 3 still holds accesses of its old epoch")
    env.release(3)
    await env.wait_done(0, limit=2000)
    await env.check_no_errors(what="after the stale acknowledgment case")
    await env.finish()


# Walk across a shootdown

@cocotb.test()
async def stale_walk_across_shootdown(dut):
    env = await begin(dut, 215, watchdog=30000)
    bench = env.bench
    enclave, node = 5, 0
    space, pages, block = await enclave_space(env, enclave, asid=5, pages=4, nodes=range(NODES))
    await env.warm(node, [pages[0][0]])
    await bench.drain()

    def hold_once(address):
        state = {"fired": False}

        def predicate(item):
            if not state["fired"] and item["addr"] == address:
                state["fired"] = True
                return True
            return False
        return predicate

    async def reclaim_across(va, held_address, change, what):
        reads = bench.reads[node]
        reads.hold = hold_once(held_address)
        request = bench.cores[node].load(va, priv=1)
        await bench.wait_for(lambda: reads.held, 2000, f"the held read of {held_address:#x}")
        change()
        await env.epoch_bump(node, enclave)
        await env.shootdown(node, enclave, limit=3000)
        env.require(request.resp is None, f"{what}: answered before its read was released: "
                                          f"{request.describe()}")
        reads.hold = None
        reads.release()
        await bench.wait_request(request, 3000)
        outcome = env.expected(node, va, Access.LOAD)
        count = sum(1 for item in reads.log if item["addr"] == held_address)
        bench.log.info("%s: %s after %d reads of %#x; the model gives %s", what,
                       request.describe(), count, held_address, outcome.describe())
        if outcome.ok:
            good = not request.fault and request.resp["paddr"] == outcome.paddr \
                and request.resp["key"] == outcome.key
        else:
            good = request.fault and request.resp["cause"] == outcome.cause
        env.require(good, f"{what}: the walk held across the shootdown answered "
                          f"{request.describe()}, the tables now give {outcome.describe()}")
        if not request.fault:
            epoch = env.model.epoch(node, request.resp["tag_enclave"])
            env.require(request.resp["tag_epoch"] == epoch,
                        f"{what}: epoch tag {request.resp['tag_epoch']}, current epoch {epoch}")
        return request

    # Leaf PTE read held, then the page remapped
    va = pages[1][0]
    pte = space.stage1.host_pte_address(va, 0)
    new_pa = block + 0x8_0000
    await reclaim_across(va, pte, lambda: space.stage1.map(va, new_pa, PageSize.SIZE_4K, "rwx"),
                         "PTE read held")

    # Ownership word of the data page held, then the page given away. A bump does not wait for
    # the check in progress, so the local EPOCH_BUMP and the shootdown finish with the read held.
    initiator = 2
    data_block = env.data(PageSize.SIZE_2M)
    data_pa = data_block + 0x5000
    env.own_page(data_pa, KB4, enclave, uniform=False)
    va = pages[3][0] + 0x10_0000
    space.map(va, data_pa, PageSize.SIZE_4K, "rwx")
    await env.flush_ownership()
    old_epoch = env.model.epoch(node, enclave)
    env.require(env.expected(node, va, Access.LOAD).ok, "the page is not mapped for the enclave")
    word = env.own.page_entry_address(data_pa) & ~7
    reads = bench.reads[node]
    reads.hold = hold_once(word)
    request = bench.cores[node].load(va, priv=1)
    await bench.wait_for(lambda: reads.held, 2000, f"the held read of {word:#x}")
    env.own.set_page(data_pa, owned_by(7, key=7))
    denied = env.expected(node, va, Access.LOAD)
    env.require(not denied.ok, f"the page given away still translates: {denied.describe()}")
    await env.epoch_bump(node, enclave)
    await env.shootdown(initiator, enclave, limit=400)
    env.require(request.resp is None, f"answered with its read held: {request.describe()}")

    # The old word ends a check that names the bumped enclave, so the check is sent again and
    # the load is denied
    reads.hold = None
    reads.release()
    await bench.wait_request(request, 3000)
    count = sum(1 for item in reads.log if item["addr"] == word)
    bench.log.info("ownership read held: %s after %d reads of the word", request.describe(), count)
    env.require(request.fault and request.resp["cause"] == denied.cause,
                f"ownership read held: {request.describe()}, the model denies with cause "
                f"{denied.cause}")

    # The EPOCH_BUMP and the shootdown's part may have been taken as one bump at the node of
    # the held read, so its epoch comes from the model once DONE has settled the count.
    for other in range(NODES):
        request = await env.access(other, LOAD, va + 8, priv=1)
        env.require(request.fault, f"node {other}: reclaimed page granted after DONE: "
                                   f"{request.describe()}")
        epoch = env.model.epoch(other, enclave)
        env.require(request.epoch_tag == (enclave, epoch),
                    f"node {other}: reclaimed page after DONE: {request.describe()}, the model "
                    f"has epoch {epoch}")
    env.require(env.model.epoch(node, enclave) != old_epoch,
                f"node {node}: enclave {enclave} still at epoch {old_epoch} after the reclaim")
    await env.finish()


# Fences

@cocotb.test()
async def fence_kinds(dut):
    env = await begin(dut, 216, watchdog=60000)
    bench = env.bench
    node = 1
    host = env.space(0, S1Mode.SV39, GMode.BARE, asid=1)
    guest = env.space(0, S1Mode.SV39, GMode.SV39X4, asid=2, vmid=3, virt=True)
    host_pages, host_block = env.enclave_pages(host, 0, 40, VA_BASE, key=1)
    guest_pages, guest_block = env.enclave_pages(guest, 0, 40, 0x4000_0000, key=2)
    global_va = VA_BASE + 0x40_0000
    global_pa = host_block + 0x10_0000
    host.map(global_va, global_pa, PageSize.SIZE_4K, "rwx", glob=True)
    spare = {"host": host_block + 0x18_0000, "guest": guest_block + 0x18_0000}
    cursor = {"host": 0, "guest": 0}

    # Guest pages that a VS-stage leaf can be pointed at later, so that only that leaf changes
    guest_spare = []
    for index in range(16):
        gpa = 0x7000_0000 + index * KB4
        pa = guest_block + 0x14_0000 + index * KB4
        guest.gstage.map(gpa, pa, PageSize.SIZE_4K, "rwx", user=True)
        guest_spare.append((gpa, pa))

    def take(kind, count):
        pool = host_pages if kind == "host" else guest_pages
        chosen = pool[cursor[kind]:cursor[kind] + count]
        cursor[kind] += count
        return [va for va, _ in chosen]

    def fresh(kind):
        spare[kind] += KB4
        return spare[kind]

    async def cached(space, vas):
        virt = int(space.virt)
        await env.select(node, space)
        for va in vas:
            await env.access(node, LOAD, va, priv=1, virt=virt)
            again = await env.access(node, LOAD, va + 8, priv=1, virt=virt)
            env.require(not again.fault and again.latency == 1,
                        f"scenario: {va:#x} is not an L1 hit before the fence: {again.describe()}")

    def remap_s1(space, va, kind):
        if space.virt:
            gpa, pa = guest_spare.pop()
            space.stage1.map(va, gpa, PageSize.SIZE_4K, "rwx")
            return pa
        pa = fresh(kind)
        space.stage1.map(va, pa, PageSize.SIZE_4K, "rwx")
        return pa

    def remap_g(space, va):
        pa = fresh("guest")
        gpa = space.stage1.lookup(va) & ~(KB4 - 1)
        space.gstage.map(gpa, pa, PageSize.SIZE_4K, "rwx", user=True)
        return pa

    async def covered(space, va, pa, what):
        virt = int(space.virt)
        outcome = env.expected(node, va, Access.LOAD, virt=bool(virt))
        env.require(outcome.ok and outcome.paddr == pa, f"scenario {what}: model gives "
                                                        f"{outcome.describe()}")
        request = await env.access(node, LOAD, va + 0x30, priv=1, virt=virt)
        env.require(not request.fault and request.resp["paddr"] == pa + 0x30,
                    f"{what}: a covered translation from before the fence came back after its "
                    f"done: {request.describe()}")

    async def uncovered(space, va, what):
        request = await env.access(node, LOAD, va + 0x38, priv=1, virt=int(space.virt))
        bench.log.info("%s, page outside the fence: %s", what, request.describe())

    async def fence(kind, what, **operands):
        record = await env.fence_wait(node, kind, **operands)
        bench.log.info("%s: accepted %d, done %d", what, record["accept_cycle"],
                       record["done_cycle"])
        return record

    # sfence.vma, V=0
    cases = [("sfence.vma", {}, True, True),
             ("sfence.vma addr", {"addr": "target"}, False, False),
             ("sfence.vma asid", {"asid_or_vmid": 1}, False, True),
             ("sfence.vma addr asid", {"addr": "target", "asid_or_vmid": 1}, False, False)]
    for what, operands, covers_global, covers_other in cases:
        target, other = take("host", 2)
        await cached(host, [target, other, global_va])
        pa = remap_s1(host, target, "host")
        other_pa = remap_s1(host, other, "host")
        global_pa = remap_s1(host, global_va, "host")
        values = {key: (target if value == "target" else value) for key, value in operands.items()}
        await fence(FenceKind.SFENCE_VMA, what, virt=False, **values)
        await covered(host, target, pa, what)
        if covers_global:
            await covered(host, global_va, global_pa, what + " (global page)")
        else:
            await uncovered(host, global_va, what + " (global page)")
        if covers_other:
            await covered(host, other, other_pa, what + " (second page)")
        else:
            await uncovered(host, other, what)

    # VS-stage fences: sfence.vma with V set, hfence.vvma
    vs_cases = [("sfence.vma in VS mode", FenceKind.SFENCE_VMA, {"virt": True, "vmid": 3}),
                ("hfence.vvma", FenceKind.HFENCE_VVMA, {"vmid": 3}),
                ("hfence.vvma addr", FenceKind.HFENCE_VVMA, {"vmid": 3, "addr": "target"}),
                ("hfence.vvma asid", FenceKind.HFENCE_VVMA, {"vmid": 3, "asid_or_vmid": 2}),
                ("hfence.vvma addr asid", FenceKind.HFENCE_VVMA,
                 {"vmid": 3, "addr": "target", "asid_or_vmid": 2})]
    for what, kind, operands in vs_cases:
        target, other = take("guest", 2)
        await cached(guest, [target, other])
        pa = remap_s1(guest, target, "guest")
        values = {key: (target if value == "target" else value) for key, value in operands.items()}
        await fence(kind, what, **values)
        await covered(guest, target, pa, what)
        await uncovered(guest, other, what)

    # G-stage fences
    for what, operands in (("hfence.gvma", {}), ("hfence.gvma vmid", {"asid_or_vmid": 3})):
        target, other = take("guest", 2)
        await cached(guest, [target, other])
        pa = remap_g(guest, target)
        other_pa = remap_g(guest, other)
        await fence(FenceKind.HFENCE_GVMA, what, **operands)
        await covered(guest, target, pa, what)
        await covered(guest, other, other_pa, what + " (second page)")

    # Svinval forms between sfence.w.inval and sfence.inval.ir
    svinval = [("sinval.vma", FenceKind.SINVAL_VMA, host, {"addr": "target"}),
               ("hinval.vvma", FenceKind.HINVAL_VVMA, guest, {"vmid": 3, "addr": "target"}),
               ("hinval.gvma", FenceKind.HINVAL_GVMA, guest, {"asid_or_vmid": 3})]
    for what, kind, space, operands in svinval:
        label = "host" if space is host else "guest"
        target, = take(label, 1)
        await cached(space, [target])
        if kind == FenceKind.HINVAL_GVMA:
            pa = remap_g(space, target)
        else:
            pa = remap_s1(space, target, label)
        values = {key: (target if value == "target" else value) for key, value in operands.items()}
        records = [env.fence(node, FenceKind.W_INVAL), env.fence(node, kind, **values),
                   env.fence(node, FenceKind.INVAL_IR)]
        for record in records:
            await bench.wait_event(record["done"], 3000, f"{what} sequence done")
        cycles = [record["done_cycle"] for record in records]
        env.require(cycles == sorted(cycles) and len(set(cycles)) == 3,
                    f"{what}: done pulses at {cycles}, expected three in order")
        await covered(space, target, pa, what)

    # Every kind back to back
    before = len(env.fence_done_cycles[node])
    burst = [env.fence(node, FenceKind.SFENCE_VMA), env.fence(node, FenceKind.HFENCE_VVMA, vmid=3),
             env.fence(node, FenceKind.HFENCE_GVMA, asid_or_vmid=3),
             env.fence(node, FenceKind.SINVAL_VMA, addr=VA_BASE),
             env.fence(node, FenceKind.HINVAL_VVMA, vmid=3),
             env.fence(node, FenceKind.HINVAL_GVMA), env.fence(node, FenceKind.W_INVAL),
             env.fence(node, FenceKind.INVAL_IR), env.fence(node, FenceKind.SFENCE_VMA, addr=VA_BASE,
                                                             asid_or_vmid=1)]
    for record in burst:
        await bench.wait_event(record["done"], 4000, "fence burst done")
    await bench.cycles(200)
    accepted = [record["accept_cycle"] for record in burst]
    done = [record["done_cycle"] for record in burst]
    bench.log.info("fence burst accepted at %s, done at %s", accepted, done)
    env.require(len(env.fence_done_cycles[node]) - before == len(burst),
                f"{len(env.fence_done_cycles[node]) - before} done pulses for {len(burst)} fences")
    env.require(done == sorted(done) and len(set(done)) == len(done),
                f"done pulses out of order or merged: {done}")
    await env.finish()


# Monitor registers

UNMAPPED = sorted(set(range(0, 0x100, 4)) - set(regs.REGISTERS)) + [0x100, 0x3FC, 0x800, 0xFFC]
RESET_VALUE = {regs.ID: regs.ID_VALUE, regs.SD_TIMEOUT: regs.SD_TIMEOUT_RESET}


@cocotb.test()
async def apb_registers(dut):
    env = await begin(dut, 217, watchdog=40000, own=False)
    bench = env.bench

    # Reset values, before any instance writes a register
    for node in range(NODES):
        port = env.ports[node]
        for address, (access, _) in sorted(regs.REGISTERS.items()):
            if access == "WO":
                await port.read(address)
                continue
            wanted = node | NODES << 8 if address == regs.NODE else RESET_VALUE.get(address, 0)
            seen = await port.read(address)
            env.require(seen == wanted, f"node {node}: {address:#05x} resets to {seen:#x}, "
                                        f"expected {wanted:#x}")

    for node in range(NODES):
        port = env.ports[node]

        # Read-write registers
        for address, mask in sorted(regs.RW_MASKS.items()):
            original = await port.read(address)
            for pattern in (0xFFFFFFFF, 0xA5A5A5A5, 0x5A5A5A5A, 0):
                await port.write(address, pattern)
                seen = await port.read(address)
                env.require(seen == pattern & mask, f"node {node}: {address:#05x} written "
                                                    f"{pattern:#x} reads {seen:#x}")
            await port.write(address, original, strb=0, prot=7)
            env.require(await port.read(address) == original,
                        f"node {node}: a write with PSTRB 0 did not write {address:#05x} whole")

        # Read-only registers refuse writes and keep their value
        for address, (access, _) in sorted(regs.REGISTERS.items()):
            if access != "RO":
                continue
            before = await port.read(address)
            await port.write(address, ~before & 0xFFFFFFFF, expect_error=True)
            env.require(await port.read(address) == before,
                        f"node {node}: a refused write changed {address:#05x}")

        # Unmapped offsets answer PSLVERR both ways and change nothing
        snapshot = {address: await port.read(address) for address in sorted(regs.RW_MASKS)}
        for address in UNMAPPED:
            await port.read(address, expect_error=True)
            await port.write(address, 0xFFFFFFFF, expect_error=True)
        for address, before in snapshot.items():
            seen = await port.read(address)
            env.require(seen == before, f"node {node}: {address:#05x} reads {seen:#x} after "
                                        f"writes to unmapped offsets, {before:#x} before")

        # Interrupt status, enable and irq_o
        await port.write(regs.SHOOTDOWN, 3)
        status, _ = await env.poll_finished(node, 500)
        env.require(status == regs.SD_DONE, f"node {node}: local shootdown ends with {status:#x}")
        env.done_seen(node, bench.cycle)
        for other in range(NODES):
            await env.check_epoch(other, 3, "after a local shootdown")
        irq_status = await port.read(regs.IRQ_STATUS)
        env.require(irq_status == regs.IRQ_SHOOTDOWN_DONE,
                    f"node {node}: IRQ_STATUS {irq_status:#x} after a shootdown")
        env.require(not bench.irq[node], f"node {node}: irq_o high with every enable clear")
        await port.write(regs.IRQ_ENABLE, regs.IRQ_SHOOTDOWN_DONE)
        await bench.cycles(2)
        env.require(bench.irq[node], f"node {node}: irq_o low with shootdown done enabled")
        await port.write(regs.IRQ_STATUS, 0)
        env.require(await port.read(regs.IRQ_STATUS) == regs.IRQ_SHOOTDOWN_DONE,
                    f"node {node}: writing 0 to IRQ_STATUS cleared a bit")
        await port.write(regs.IRQ_STATUS, regs.IRQ_SHOOTDOWN_DONE)
        await bench.cycles(2)
        env.require(await port.read(regs.IRQ_STATUS) == 0 and not bench.irq[node],
                    f"node {node}: IRQ_STATUS done bit or irq_o did not clear")
        env.require(await env.sd_status(node) == regs.SD_DONE,
                    f"node {node}: clearing the interrupt changed SD_STATUS")

        await port.write(regs.IRQ_ENABLE, regs.IRQ_LOG_NOT_EMPTY)
        await port.write(regs.LOG_TAIL, 3)
        await bench.cycles(2)
        irq_status = await port.read(regs.IRQ_STATUS)
        env.require(irq_status == regs.IRQ_LOG_NOT_EMPTY and bench.irq[node],
                    f"node {node}: LOG_TAIL 3 with LOG_HEAD 0 gives IRQ_STATUS {irq_status:#x} "
                    f"and irq_o {bench.irq[node]}")
        await port.write(regs.IRQ_STATUS, regs.IRQ_LOG_NOT_EMPTY)
        env.require(await port.read(regs.IRQ_STATUS) == regs.IRQ_LOG_NOT_EMPTY,
                    f"node {node}: a write cleared the level log-not-empty bit")
        await port.write(regs.LOG_TAIL, 0)
        await bench.cycles(2)
        env.require(await port.read(regs.IRQ_STATUS) == 0 and not bench.irq[node],
                    f"node {node}: log-not-empty did not follow LOG_TAIL back to LOG_HEAD")
        await port.write(regs.IRQ_ENABLE, 0)

        # ERROR is write-one-to-clear and holds nothing here
        await port.write(regs.ERROR, 0xFFFFFFFF)
        env.require(await port.read(regs.ERROR) == 0, f"node {node}: ERROR set by a write")

        # EPOCH_BUMP and the read-back
        await port.write(regs.EPOCH_BUMP, 40 + node)
        await env.check_epoch(node, 40 + node, "after EPOCH_BUMP")
        for other in range(NODES):
            if other != node:
                await env.check_epoch(other, 40 + node, "at another instance")
    await env.finish()


@cocotb.test()
async def apb_first_cycle_after_reset(dut):
    env = await begin(dut, 218, watchdog=20000, own=False)
    bench = env.bench
    problems = []
    for node in range(NODES):
        await env.ports[node].write(regs.SD_TIMEOUT, 0x1234)
        bench.quiesce[node] = 1
        await bench.cycles(4)
        bench.assert_reset(node)
        # A transfer in reset gets no PREADY, and the requester withdraws it
        held = env.ports[node].issue(False, regs.NODE)
        await bench.cycles(8)
        env.require(not held["event"].is_set() and env.ports[node].phase == "access",
                    f"node {node}: APB answered in reset")
        env.ports[node].abort()
        bench.release_reset(node)
        release = bench.cycle + 1
        first = env.ports[node].issue(False, regs.SD_TIMEOUT)
        if not await env.ports[node].finished(first, 200):
            problems.append(f"node {node}: no PREADY for a read of SD_TIMEOUT whose setup phase "
                            f"is the first cycle after reset (cycle {release})")
        elif first["setup_cycle"] != release or first["cycle"] != release + 1 \
                or first["data"] != regs.SD_TIMEOUT_RESET:
            problems.append(f"node {node}: first transfer after reset set up at "
                            f"{first['setup_cycle']}, done at {first['cycle']}, data "
                            f"{first['data']:#x}; reset released at {release}")
        write = env.ports[node].issue(True, regs.EPOCH_SELECT, 17)
        readback = env.ports[node].issue(False, regs.EPOCH_SELECT)
        identity = env.ports[node].issue(False, regs.ID)
        for operation in (write, readback, identity):
            await env.ports[node].wait(operation)
        env.require(readback["data"] == 17 and identity["data"] == regs.ID_VALUE,
                    f"node {node}: registers after reset read {readback['data']:#x} and "
                    f"{identity['data']:#x}")
    await env.finish()
    env.require(not problems, "; ".join(problems))


# Reset of each instance in mid-traffic

@cocotb.test()
async def reset_each_instance_mid_traffic(dut):
    env = await begin(dut, 219, watchdog=60000)
    bench = env.bench
    spaces = []
    for node in range(NODES):
        enclave = 50 + node
        space, pages, _ = await enclave_space(env, enclave, asid=50 + node, pages=6, nodes=[node],
                                              va_base=VA_BASE + node * 0x100_0000)
        spaces.append((space, [va for va, _ in pages]))
    running = {"on": True, "paused": set()}
    answered = [0] * NODES

    async def traffic(node):
        core = bench.cores[node]
        while running["on"]:
            if node in running["paused"] or not bench.reset_n[node]:
                await bench.cycles(5)
                continue
            generation = env.resets[node]
            vas = spaces[node][1]
            burst = [core.request(env.random.randrange(3), env.random.choice(vas) +
                                  8 * env.random.randrange(512), priv=1)
                     for _ in range(env.random.randint(1, 6))]
            await bench.wait_for(lambda: env.resets[node] != generation or
                                 all(request.resp is not None for request in burst),
                                 3000, f"node {node} traffic burst")
            answered[node] += sum(request.resp is not None for request in burst)

    tasks = [cocotb.start_soon(traffic(node)) for node in range(NODES)]
    problems = []
    await bench.cycles(300)
    for node in range(NODES):
        before = list(answered)
        running["paused"].add(node)
        await bench.cycles(3)
        bench.quiesce[node] = 1
        await bench.cycles(4)
        bench.assert_reset(node)
        await bench.cycles(7)
        bench.release_reset(node)
        release = bench.cycle + 1
        core = bench.cores[node]
        bare = env.data(PageSize.SIZE_4K) + 0x128
        first = [core.load(bare, priv=1), core.store(bare + 8, priv=1),
                 core.fetch(bare + 16, priv=1)]
        fence = env.fence(node, FenceKind.SFENCE_VMA)
        # Translation ready leaves a register that is low in reset, so a request presented
        # in the first cycle after it is taken in the second
        for request in first:
            await bench.wait_request(request, 500)
            if request.present_cycle != release or request.accept_cycle != release + 1:
                problems.append(f"node {node}: {request.describe()}, presented in "
                                f"{request.present_cycle}, but the first cycle after reset is "
                                f"{release} and the request is taken in the second")
            env.require(not request.fault and request.resp["paddr"] == request.vaddr,
                        f"node {node}: bare access after reset answered {request.describe()}")
        await bench.wait_event(fence["done"], 500, f"node {node} fence after reset")
        if fence["accept_cycle"] != release:
            problems.append(f"node {node}: fence accepted at {fence['accept_cycle']}, but the "
                            f"first cycle after reset is {release}")
        await env.wait_announced([node])
        await env.enable_ownership([node])
        await env.select(node, spaces[node][0])
        running["paused"].discard(node)
        await bench.cycles(250)
        moved = [answered[other] - before[other] for other in range(NODES)]
        env.require(all(moved[other] > 0 for other in range(NODES) if other != node),
                    f"reset of node {node}: the other instances stalled, answered {moved}")
    running["on"] = False
    for task in tasks:
        await task
    await env.check_no_errors(what="after the resets")
    await env.finish(limit=6000)
    env.require(not problems, "requests in the first cycle after reset: " + "; ".join(problems))


# Random shootdowns from every instance under traffic

@cocotb.test()
async def ring_random_shootdowns(dut):
    env = await begin(dut, 221, watchdog=80000)
    bench = env.bench
    rng = env.random
    enclaves = (60, 61)
    vas = {}
    for index, enclave in enumerate(enclaves):
        nodes = (2 * index, 2 * index + 1)
        space, pages, _ = await enclave_space(env, enclave, asid=enclave, pages=4, nodes=nodes,
                                              va_base=VA_BASE + index * 0x100_0000)
        for node in nodes:
            vas[node] = [va for va, _ in pages]
    for node in range(NODES):
        bench.reads[node].latency = 10
        await env.warm(node, vas[node])
        for port in bench.cores[node].ports:
            port.retire_delay = (5, 70)
    running = {"on": True}
    outcomes = []

    async def traffic(node):
        core = bench.cores[node]
        while running["on"]:
            burst = [core.request(rng.randrange(3), rng.choice(vas[node]) + 8 * rng.randrange(512),
                                  priv=1) for _ in range(rng.randint(1, 5))]
            for request in burst:
                await bench.wait_request(request, 6000)
            await bench.cycles(rng.randint(0, 20))

    async def initiator(node, count):
        for _ in range(count):
            await bench.cycles(rng.randint(300, 700))
            enclave = rng.choice(enclaves)
            waiting = sum(1 for core in bench.cores for request in core.unretired
                          if request.resp["tag_enclave"] == enclave)
            attempts = await env.shootdown_when_accepted(node, enclave, limit=50)
            env.require(len(attempts) == 1, f"node {node}: SHOOTDOWN refused while idle")
            record = await env.wait_done(node, limit=4000)
            outcomes.append((record["done_cycle"] - record["write_cycle"], waiting))

    workers = [cocotb.start_soon(traffic(node)) for node in range(NODES)]
    initiators = [cocotb.start_soon(initiator(node, 5)) for node in range(NODES)]
    for task in initiators:
        await task
    running["on"] = False
    for task in workers:
        await task
    answered = len(bench.responses)
    bench.log.info("%d shootdowns as (DONE after the write, accesses of the enclave outstanding "
                   "at the write): %s; %d responses", len(outcomes), outcomes, answered)
    env.require(sum(1 for _, waiting in outcomes if waiting) >= len(outcomes) // 2,
                "scenario: most shootdowns had no access of their enclave to wait for")
    await env.check_no_errors(what="after random shootdowns")
    await env.finish(limit=6000)


# Underflow of a bogus token

@cocotb.test()
async def dr4_underflow(dut):
    env = await begin(dut, 220, watchdog=20000)
    bench = env.bench
    node, enclave = 2, 44
    port = env.ports[node]
    space, pages, _ = await enclave_space(env, enclave, asid=44, pages=2, nodes=[node])
    vas = [va for va, _ in pages]
    await env.warm(node, vas)
    await bench.drain()
    await env.epoch_bump(node, enclave)
    await bench.cycles(4)
    env.hold([node])
    await env.traffic(node, vas, 3, ports=(LOAD,))
    before = await env.check_epoch(node, enclave, "before the bogus token")
    env.require(before[1] == 3 and before[2] == 0, f"scenario: EPOCH_VALUE {before}")
    await port.write(regs.IRQ_ENABLE, regs.IRQ_UNDERFLOW)

    # The epoch checker asserts that no token is ever dropped, which this test does on purpose
    env.deposit(dut.u_system_assert_ctrl.underflow_allowed, 1)
    await bench.cycles(2)
    token = env.inject_token(node, 1, enclave, (before[0] - 1) & 0xFF)
    await bench.wait_event(token["event"], 50, "bogus token driven")
    await bench.cycles(3)
    error = await port.read(regs.ERROR)
    status = await port.read(regs.IRQ_STATUS)
    env.require(error == regs.ERROR_UNDERFLOW and status & regs.IRQ_UNDERFLOW and bench.irq[node],
                f"bogus token: ERROR {error:#x}, IRQ_STATUS {status:#x}, irq_o {bench.irq[node]}")
    after = await env.check_epoch(node, enclave, "after the bogus token")
    env.require(after == before, f"a dropped token changed EPOCH_VALUE from {before} to {after}")
    for other in range(NODES):
        if other != node:
            await env.check_no_errors([other], "at an instance that saw no bogus token")

    await port.write(regs.ERROR, regs.ERROR_UNDERFLOW)
    await port.write(regs.IRQ_STATUS, regs.IRQ_UNDERFLOW)
    await bench.cycles(2)
    env.require(await port.read(regs.ERROR) == 0 and not bench.irq[node],
                "ERROR or irq_o did not clear")
    token = env.inject_token(node, 0, 45, 0)
    await bench.wait_event(token["event"], 50, "bogus token driven")
    await bench.cycles(3)
    env.require(await port.read(regs.ERROR) == regs.ERROR_UNDERFLOW,
                "a token of an enclave with nothing outstanding did not set ERROR")
    seen = await env.epoch_value(node, 45)
    env.require(seen == (0, 0, 0), f"enclave 45 EPOCH_VALUE {seen} after its bogus token")
    await port.write(regs.ERROR, regs.ERROR_UNDERFLOW)
    await port.write(regs.IRQ_STATUS, regs.IRQ_UNDERFLOW)
    env.deposit(dut.u_system_assert_ctrl.underflow_allowed, 0)
    env.release(node)
    await bench.drain()
    await env.check_epoch(node, enclave, "after the real tokens")
    await env.finish()


# Ownership cache past its size, and a region with an invalid descriptor

OWN_CACHE_WORDS = 64


def agrees(request, outcome):
    """A response gives what the model's tables give for its request."""
    if outcome.ok:
        return not request.fault and request.resp["paddr"] == outcome.paddr \
            and request.resp["key"] == outcome.key
    return request.fault and request.resp["cause"] == outcome.cause


@cocotb.test()
async def array_page_reused_after_reclaim(dut):
    """A check reads its descriptor, a shootdown marks it before its word read, and the array
    page is reused once DONE reads 1, so the word that it then reads gives the page to the
    requester. The check must be discarded and the load denied."""
    env = await begin(dut, 231, watchdog=30000)
    bench = env.bench
    requester, owner, node, initiator = 3, 5, 0, 2
    space, pages, block = await enclave_space(env, requester, asid=3, pages=2)
    await bench.drain()

    # Page p of region R is enclave 5's, shared-read, in R's array X
    region_block = env.data(PageSize.SIZE_2M)
    page = region_block + 0x7000
    env.own.set_page(page, owned_by(owner, key=owner, state=OwnState.SHARED_READ))
    region = env.own.region_of(page)
    array = env.own.tables[region]
    va = pages[1][0] + 0x20_0000
    space.map(va, page, PageSize.SIZE_4K, "rwx")
    await env.flush_ownership()
    old = env.expected(node, va, Access.LOAD)
    env.require(old.ok and old.key == owner, f"the shared page does not translate: {old.describe()}")

    # Once the descriptor read that points to X has been taken, the memory takes no read address
    # at this node, so the check's word read waits at the port until after the reuse
    reads = bench.reads[node]
    descriptor = env.own.descriptor_address(region)
    taken = []

    def stall_after_descriptor(item):
        if item["node"] == node and item["addr"] == descriptor:
            taken.append(bench.cycle)
            reads.stall = 1.0

    reads.memory.read_hooks.append(stall_after_descriptor)
    request = bench.cores[node].load(va, priv=1)
    await bench.wait_for(lambda: taken, 2000, f"the read of R's descriptor at {descriptor:#x}")
    await bench.cycles(100)
    reads.memory.read_hooks.remove(stall_after_descriptor)

    # R becomes uniform to the host, enclave 5 is shot down, and X is then reused as the array of
    # a region whose pages were free, with p's slot now giving its page to enclave 3
    env.own.set_uniform(region, owned_by(0, key=0))
    record = await env.shootdown(initiator, owner, limit=3000)
    other = env.own.region_of(env.data(PageSize.SIZE_2M))
    env.own.set_table(other, table=array)
    env.own.memory.write16(array + 2 * ((page >> 12) & 511),
                           owned_by(requester, key=requester).encode())
    denied = env.expected(node, va, Access.LOAD)
    env.require(not denied.ok, f"the page given to the host still translates: {denied.describe()}")

    # The word, read only now, names enclave 3, which was never bumped
    env.require(request.resp is None, f"answered with the reads stalled: {request.describe()}")
    bench.log.info("descriptor read at cycle %d, DONE at cycle %d, reads taken again from cycle %d",
                   taken[0], record["done_cycle"], bench.cycle)
    reads.stall = 0.0
    await bench.wait_request(request, 3000)
    bench.log.info("check across the array reuse: %s; the model gives %s", request.describe(),
                   denied.describe())
    env.require(request.fault and request.resp["cause"] == denied.cause,
                f"check across the array reuse: {request.describe()}, the model denies with "
                f"cause {denied.cause}")
    await env.finish()


@cocotb.test()
async def own_cache_wrap_and_invalid_region(dut):
    env = await begin(dut, 222, watchdog=60000)
    bench = env.bench
    node = 1
    reads = bench.reads[node]
    reads.latency = 12
    reads.jitter = 24
    space = env.space(0, S1Mode.SV39, GMode.BARE, asid=4)

    # One uniform region per superpage, each with its own key, so that a word taken from the
    # wrong cache entry shows in the key
    regions = OWN_CACHE_WORDS + 8
    pages = []
    for index in range(regions):
        block = env.data(PageSize.SIZE_2M)
        env.own_page(block, MB2, 0, key=index % 64)
        va = VA_BASE + index * MB2
        space.map(va, block, PageSize.SIZE_2M, "rwx")
        pages.append((va, block))

    # A region below OWN_LIMIT whose descriptor was never written reads as invalid
    loose = env.data(PageSize.SIZE_2M)
    loose_va = VA_BASE + regions * MB2
    space.map(loose_va, loose, PageSize.SIZE_2M, "rwx")
    await env.flush_ownership()
    await env.select(node, space)

    # Every superpage in one burst, with no flush until the last answer, and more of them on
    # the load and store ports than the data TLB holds
    core = bench.cores[node]
    first = [core.request((LOAD, STORE, FETCH, LOAD)[index % 4], va + 0x40, priv=1)
             for index, (va, _) in enumerate(pages)]
    for request in first:
        await bench.wait_request(request, 6000)
    wrong = []
    for request in first:
        outcome = env.expected(node, request.vaddr, PORT_ACCESS[request.port])
        env.require(outcome.ok, f"scenario: the model denies {request.vaddr:#x}: "
                                f"{outcome.describe()}")
        if not agrees(request, outcome):
            wrong.append(f"{request.describe()}, the model gives {outcome.describe()}")
    env.require(not wrong, f"{len(wrong)} of {len(first)} superpages answered wrongly with "
                           f"{regions} ownership words read: " + "; ".join(wrong[:4]))

    # By now the earliest words have been replaced, and their regions must still check right
    fence = await env.fence_wait(node, FenceKind.SFENCE_VMA)
    bench.log.info("sfence.vma done at %d before the second pass", fence["done_cycle"])
    second = [core.request(LOAD, va + 0x1_2340, priv=1) for va, _ in pages[:16]]
    for request in second:
        await bench.wait_request(request, 4000)
        outcome = env.expected(node, request.vaddr, Access.LOAD)
        env.require(agrees(request, outcome),
                    f"second pass: {request.describe()}, the model gives {outcome.describe()}")

    for port in (FETCH, LOAD, STORE):
        outcome = env.expected(node, loose_va + 0x80, PORT_ACCESS[port])
        env.require(outcome.fault == FaultKind.ACCESS,
                    f"scenario: the model grants a page of an invalid region: "
                    f"{outcome.describe()}")
        request = await env.access(node, port, loose_va + 0x80, priv=1)
        env.require(agrees(request, outcome),
                    f"page of a region with an invalid descriptor: {request.describe()}, "
                    f"expected cause {outcome.cause}")
    await env.finish()


# Context CSR writes with an unsupported MODE

SATP_MODE_SV57 = 10
SATP_MODE_SV64 = 11


@cocotb.test()
async def csr_unsupported_modes(dut):
    env = await begin(dut, 223, watchdog=30000)
    node = 2
    host = env.space(0, S1Mode.SV39, GMode.BARE, asid=6)
    host_pages, _ = env.enclave_pages(host, 0, 4, VA_BASE, key=3)
    guest = env.space(0, S1Mode.SV39, GMode.SV39X4, asid=7, vmid=3, virt=True)
    guest_pages, _ = env.enclave_pages(guest, 0, 4, 0x4000_0000, key=5)

    async def translated(va, virt, what):
        outcome = env.expected(node, va, Access.LOAD, virt=virt)
        env.require(outcome.ok, f"scenario {what}: the model gives {outcome.describe()}")
        request = await env.access(node, LOAD, va, priv=1, virt=int(virt))
        env.require(agrees(request, outcome),
                    f"{what}: {request.describe()}, the model gives {outcome.describe()}")
        return request

    # satp: the write is dropped whole, so the old root, ASID and mode stay
    await env.select(node, host)
    await translated(host_pages[0][0] + 0x10, False, "before the satp writes")
    for mode in (SATP_MODE_SV57, SATP_MODE_SV64):
        await env.write_csr(node, CsrSelect.SATP, mode << 60 | 9 << 44)
    ctx = env.model.context(node, False, 1)
    env.require(ctx.s1_mode == S1Mode.SV39 and ctx.asid == 6
                and ctx.s1_root == host.stage1.root_ppn,
                f"scenario: the model took a satp write of an unsupported MODE ({ctx})")
    await translated(host_pages[1][0] + 0x18, False, "after satp writes of MODE 10 and 11")

    # vsatp: dropped whole as well
    await env.select(node, guest)
    await translated(guest_pages[0][0] + 0x20, True, "before the vsatp write")
    await env.write_csr(node, CsrSelect.VSATP, SATP_MODE_SV57 << 60 | 11 << 44)
    await translated(guest_pages[1][0] + 0x28, True, "after a vsatp write of MODE 10")

    # hgatp: WARL, so the mode stays Sv39x4 while VMID and PPN are written, PPN[1:0] as zero
    root = guest.gstage.root_ppn
    await env.write_csr(node, CsrSelect.HGATP, SATP_MODE_SV57 << 60 | 5 << 44 | root | 3)
    ctx = env.model.context(node, True, 1)
    env.require(ctx.g_mode == GMode.SV39X4 and ctx.vmid == 5 and ctx.g_root == root,
                f"scenario: the model's hgatp after the write is {ctx}")
    va = guest_pages[2][0] + 0x30
    gpa = guest.stage1.lookup(va)
    request = await translated(va, True, "after an hgatp write of MODE 10")
    env.require(request.resp["paddr"] != gpa,
                f"the hgatp write of MODE 10 left the G-stage Bare: {request.describe()}")
    await env.fence_wait(node, FenceKind.HFENCE_GVMA, asid_or_vmid=5)
    await translated(guest_pages[3][0] + 0x38, True, "after hfence.gvma of the new VMID")
    await env.finish()


# Requests that share a walk which ends past the G-stage leaf

@cocotb.test()
async def shared_walk_past_gstage_leaf(dut):
    env = await begin(dut, 224, watchdog=30000)
    bench = env.bench
    node = 0
    core = bench.cores[node]
    guest = env.space(0, S1Mode.SV39, GMode.SV39X4, asid=2, vmid=4, virt=True)
    await env.select(node, guest)

    # The G-stage leaf allows reads alone and points past the 40-bit physical space, so a
    # load ends in an access fault and a fetch or store sharing its walk in a guest-page fault
    wide = 1 << 40
    cases = []
    for index, g_perms in enumerate(("r", "rx", "rw")):
        va = 0x5000_0000 + index * KB4
        guest.map(va, wide + index * KB4, PageSize.SIZE_4K, "rwx", g_perms=g_perms)
        cases.append((va, g_perms))
    await env.flush_ownership()

    problems = []
    for va, g_perms in cases:
        start = bench.cycle + 2
        requests = [core.request(port, va + 8 * port, priv=1, virt=1, at_cycle=start)
                    for port in (FETCH, LOAD, STORE)]
        for request in requests:
            await bench.wait_request(request, 3000)
        accepted = {request.accept_cycle for request in requests}
        env.require(len(accepted) == 1, f"scenario: the three requests were accepted at "
                                        f"{sorted(accepted)}, not in one cycle")
        kinds = []
        for request in requests:
            outcome = env.expected(node, request.vaddr, PORT_ACCESS[request.port], virt=True)
            kinds.append(outcome.fault)
            if not agrees(request, outcome):
                problems.append(f"G-stage leaf {g_perms}: {request.describe()}, the model "
                                f"gives {outcome.describe()}")
        env.require(FaultKind.GUEST_PAGE in kinds and FaultKind.ACCESS in kinds,
                    f"scenario: G-stage leaf {g_perms} gives fault kinds {kinds}")
    env.require(not problems, "; ".join(problems))
    await env.finish()


# Violation log overflow count

OVERFLOW_MAX = 0xFFFF


@cocotb.test()
async def log_overflow_saturates(dut):
    env = await begin(dut, 225, watchdog=400000)
    bench = env.bench
    node = 3
    port = env.ports[node]
    bench.reads[node].latency = 1
    core = bench.cores[node]

    # LOG_SIZE 1 leaves the ring full for good (LOG_HEAD + 1 wraps to LOG_TAIL), so every
    # record is dropped and counted
    log_base = 0x7100_0000
    await port.write(regs.LOG_BASE_LO, log_base & 0xFFFFFFE0)
    await port.write(regs.LOG_BASE_HI, log_base >> 32)
    await port.write(regs.LOG_SIZE, 1)
    await port.write(regs.LOG_TAIL, 0)
    space = env.space(0, S1Mode.SV39, GMode.BARE, asid=5)
    block = env.data(PageSize.SIZE_2M)
    env.own_page(block, MB2, 12, key=12)
    vas = []
    for index in range(8):
        va = VA_BASE + 0x20_0000 + index * KB4
        space.map(va, block + index * KB4, PageSize.SIZE_4K, "rwx")
        vas.append(va)
    await env.select(node, space)
    await env.flush_ownership()
    for request_port in (FETCH, LOAD, STORE):
        outcome = env.expected(node, vas[0], PORT_ACCESS[request_port])
        env.require(outcome.fault == FaultKind.ACCESS,
                    f"scenario: the model does not deny the page: {outcome.describe()}")
    writes_before = sum(1 for write in bench.memory.writes if write[0] == node)
    denied = 0

    async def deny(count):
        nonlocal denied
        issued = 0
        while issued < count:
            burst = min(96, count - issued)
            requests = [core.request(index % 3, vas[index % 8] + 8 * (index % 64), priv=1)
                        for index in range(issued, issued + burst)]
            for request in requests:
                await bench.wait_request(request, 4000)
            wrong = [request for request in requests
                     if not agrees(request, env.expected(node, request.vaddr,
                                                         PORT_ACCESS[request.port]))]
            env.require(not wrong, f"{len(wrong)} requests to a denied page answered wrongly, "
                                   f"the first {wrong[0].describe() if wrong else ''}")
            issued += burst
            denied += burst
            if denied % 8192 < burst:
                bench.log.info("%d denials at cycle %d", denied, bench.cycle)
        await bench.cycles(16)

    async def overflow():
        return await port.read(regs.LOG_OVERFLOW)

    await deny(960)
    seen = await overflow()
    env.require(seen == denied, f"LOG_OVERFLOW {seen} after {denied} denials with the ring full")

    # Counting all 65,535 drops took ten minutes of simulation, so the count register of node 3
    # is preloaded to 960 short of 0xFFFE instead. The test still counts every drop from zero
    # and across the preload, and checks the stop at 0xFFFF and that the count stays there.
    preload = OVERFLOW_MAX - 1 - 960
    env.deposit(dut.g_node[node].u_mmu.u_fault.overflow_q, preload)
    await bench.cycles(2)
    seen = await overflow()
    env.require(seen == preload, f"LOG_OVERFLOW {seen} after the preload of {preload:#x}")
    await deny(960)
    seen = await overflow()
    env.require(seen == OVERFLOW_MAX - 1, f"LOG_OVERFLOW {seen} after 960 denials from {preload:#x}")
    await deny(3)
    seen = await overflow()
    env.require(seen == OVERFLOW_MAX, f"LOG_OVERFLOW {seen} after {denied} denials, expected "
                                      f"it to stop at {OVERFLOW_MAX:#x}")
    await deny(96)
    seen = await overflow()
    env.require(seen == OVERFLOW_MAX, f"LOG_OVERFLOW {seen} after {denied} denials, expected "
                                      f"it to stay at {OVERFLOW_MAX:#x}")

    head = await port.read(regs.LOG_HEAD)
    status = await port.read(regs.IRQ_STATUS)
    written = sum(1 for write in bench.memory.writes if write[0] == node) - writes_before
    env.require(head == 0 and not status & regs.IRQ_LOG_NOT_EMPTY and written == 0,
                f"with the ring full: LOG_HEAD {head}, IRQ_STATUS {status:#x}, {written} log "
                f"beats written")
    await env.finish()


# Walk faults spread over every walker

@cocotb.test()
async def walk_faults_on_every_walker(dut):
    env = await begin(dut, 226, watchdog=60000)
    bench = env.bench
    node = 2
    core = bench.cores[node]
    copies = 4
    wide = 1 << 40
    wide_gpa = 1 << 42

    # Host Sv39: a non-canonical address, a leaf past 40 bits, a pointer past 40 bits and a
    # leaf table page that answers reads with SLVERR, each in its own 2 MiB so no two share
    # a walk or a table page
    host = env.space(0, S1Mode.SV39, GMode.BARE, asid=3)
    host_cases = []
    for index in range(copies):
        host_cases.append(("non-canonical", 0x80_0000_0000 + index * MB2, False, index))
        va = VA_BASE + index * MB2
        host.map(va, wide + index * KB4, PageSize.SIZE_4K, "rwx")
        host_cases.append(("leaf past 40 bits", va, False, index))
        va = VA_BASE + 0x100_0000 + index * MB2
        host.stage1.set_pte(va, 1, table_pte(wide + index * KB4))
        host_cases.append(("pointer past 40 bits", va, False, index))
        va = VA_BASE + 0x200_0000 + index * MB2
        pa = env.data()
        env.own_page(pa, KB4, 0)
        host.map(va, pa, PageSize.SIZE_4K, "rwx")
        bench.memory.set_error(host.stage1.host_pte_address(va, 0))
        host_cases.append(("leaf PTE read error", va, False, index))

    # Guest Sv39 over Sv39x4: a leaf and a pointer to guest physical addresses past 41 bits
    guest = env.space(0, S1Mode.SV39, GMode.SV39X4, asid=2, vmid=6, virt=True)
    guest_cases = []
    for index in range(copies):
        va = 0x4000_0000 + index * MB2
        guest.stage1.map(va, wide_gpa + index * KB4, PageSize.SIZE_4K, "rwx")
        guest_cases.append(("guest leaf past 41 bits", va, True, index))
        va = 0x6000_0000 + index * MB2
        guest.stage1.set_pte(va, 1, table_pte(wide_gpa + index * KB4))
        guest_cases.append(("guest pointer past 41 bits", va, True, index))

    # Guest contexts with a Bare VS stage
    g_only = env.space(0, S1Mode.BARE, GMode.SV39X4, asid=0, vmid=7, virt=True)
    both_bare = env.space(0, S1Mode.BARE, GMode.BARE, asid=0, vmid=8, virt=True)
    g_only_cases = [("G-stage input past 41 bits", wide_gpa + index * MB2, True, index)
                    for index in range(copies)]
    bare_cases = [("Bare address past 40 bits", wide + index * MB2, True, index)
                  for index in range(copies)]
    root_cases = [("hgatp root past 40 bits", 0x2000_0000 + index * MB2, True, index)
                  for index in range(copies)]
    await env.flush_ownership()

    expected_kind = {"non-canonical": FaultKind.PAGE, "leaf past 40 bits": FaultKind.ACCESS,
                     "pointer past 40 bits": FaultKind.ACCESS,
                     "leaf PTE read error": FaultKind.ACCESS,
                     "guest leaf past 41 bits": FaultKind.GUEST_PAGE,
                     "guest pointer past 41 bits": FaultKind.GUEST_PAGE,
                     "G-stage input past 41 bits": FaultKind.GUEST_PAGE,
                     "Bare address past 40 bits": FaultKind.ACCESS,
                     "hgatp root past 40 bits": FaultKind.ACCESS}
    problems = []

    # Walks go to the lowest idle walker. The leaf PTE reads of a few blocker walks are held,
    # so that each faulting walk of a round runs on the walker above them.
    reads = bench.reads[node]
    blockers = []
    for index in range(3 * copies * 4):
        va = VA_BASE + 0x400_0000 + index * KB4
        pa = env.data()
        env.own_page(pa, KB4, 0)
        host.map(va, pa, PageSize.SIZE_4K, "rwx")
        blockers.append((va, host.stage1.host_pte_address(va, 0)))
    await env.flush_ownership()
    held_addresses = set()
    reads.hold = lambda item: item["addr"] in held_addresses

    async def burst(cases, what):
        for walker in range(copies):
            taken = [blockers.pop() for _ in range(walker)]
            held_addresses.update(address & ~7 for _, address in taken)
            blocking = [core.request(LOAD, va + 0x10, priv=1) for va, _ in taken]
            await bench.wait_for(lambda walker=walker: len(reads.held) == walker, 2000,
                                 f"{walker} blocker walks held at their leaf PTE read")
            chosen = [case for case in cases if case[3] == walker]
            for index, (name, va, virt, _) in enumerate(chosen):
                port = (LOAD, STORE, FETCH)[index % 3]
                outcome = env.expected(node, va + 0x48, PORT_ACCESS[port], virt=virt)
                env.require(outcome.fault == expected_kind[name],
                            f"scenario {what}: the model gives {outcome.describe()} for {name}")
                request = core.request(port, va + 0x48, priv=1, virt=int(virt))
                await bench.wait_request(request, 4000)
                if not agrees(request, outcome):
                    problems.append(f"{what}, {name} beside {walker} blocked walks: "
                                    f"{request.describe()}, the model gives "
                                    f"{outcome.describe()}")
            held_addresses.clear()
            reads.release()
            for request in blocking:
                await bench.wait_request(request, 2000)
                outcome = env.expected(node, request.vaddr, Access.LOAD)
                env.require(agrees(request, outcome),
                            f"blocker walk: {request.describe()}, the model gives "
                            f"{outcome.describe()}")
        bench.log.info("%s: faulting walks on every walker done by cycle %d", what, bench.cycle)

    await env.select(node, host)
    await env.select(node, guest)
    await burst(host_cases + guest_cases, "Sv39 host and guest")
    await env.select(node, g_only)
    await burst(host_cases + g_only_cases, "Bare VS stage over Sv39x4")
    await env.select(node, both_bare)
    await burst(host_cases + bare_cases, "both stages Bare")
    await env.write_csr(node, CsrSelect.HGATP, satp_value(GMode.SV39X4, 9, wide >> 12))
    await bench.cycles(1)
    await burst(host_cases + root_cases, "hgatp root past 40 bits")
    env.require(not problems, f"{len(problems)} faulting walks answered wrongly: "
                              + "; ".join(problems[:4]))
    await env.finish()


# Ownership checks across bumps

def own_words(env, pa):
    """Addresses of the region descriptor and the page-entry word that a check of pa reads."""
    return env.own.descriptor_address(env.own.region_of(pa)), env.own.page_entry_address(pa) & ~7


def reads_of(env, node, addresses, since=0):
    return [item for item in env.bench.reads[node].log[since:] if item["addr"] & ~7 in addresses]


def bump_wait_states(latency, resent):
    """Most wait states of an EPOCH_BUMP that finds no bump ahead of it, with that many checks
    sent again in progress: the specification's bump wait plus two."""
    if resent == 0:
        return 32 + 2
    if resent <= 4:
        return 3 * (latency + 16) + 32 + 2
    return (2 + (resent + 1) // 2) * (latency + 16) + 32 + 2


async def check_across_shootdown(env, own, vas, requester, ident, ok):
    """The case of the L2-5 finding, with the walk of the requester at instance 1.

    The data page is shared by enclave 5 with the requester and made private to enclave 5
    just before SHOOTDOWN enc=5, so the walk of another requester ends in a denial and that
    of enclave 5 itself is restarted and translates under the new epoch.
    """
    bench = env.bench
    enclave, checker, initiator = 5, 1, 0
    space = own if requester == enclave else env.space(requester, S1Mode.SV39, GMode.BARE,
                                                       asid=requester)
    data_pa = env.data(PageSize.SIZE_2M) + 0x3000
    env.own_page(data_pa, KB4, enclave, key=enclave, state=OwnState.SHARED_READ, uniform=False)
    va = VA_BASE + (ident + 1) * MB2
    space.map(va, data_pa, PageSize.SIZE_4K, "rwx")
    await env.arm_irq(initiator)
    await env.flush_ownership()

    # Accesses of enclave 5 outstanding at the checking instance, then a cold data-page check
    await env.select(checker, own)
    env.hold([checker])
    held = await env.traffic(checker, vas, 6)
    bench.cores[checker].hold_tokens(False)
    await env.select(checker, space)
    descriptor, word = own_words(env, data_pa)
    mark = len(bench.reads[checker].log)
    request = bench.cores[checker].load(va + 0x18, priv=1)
    start = await bench.wait_for(lambda: reads_of(env, checker, {descriptor}, mark), 2000,
                                 "the descriptor read of the data page's check")

    # SHOOTDOWN in the next cycle. The held tokens come back five cycles after the write or,
    # if the checking instance has not bumped by then, once it has, because only tokens that
    # retire after the bump are waited for.
    env.own.set_page(data_pa, owned_by(enclave, enclave))
    epoch = env.model.epoch(checker, enclave)
    write = env.ports[initiator].issue(True, regs.SHOOTDOWN, enclave | SCOPE_ALL,
                                       at_cycle=start + 1)
    bumped = await wait_epoch_moved(env, checker, enclave, epoch, 400)
    released = env.release(checker, lambda item: item in held,
                           delay=max(0, start + 6 - bench.cycle - 1))
    first_read = reads_of(env, checker, {descriptor}, mark)[0]
    waited = first_read.get("resp_cycle") is not None and bumped > first_read["resp_cycle"]
    await env.ports[initiator].wait(write)
    record = await env.wait_done(initiator, limit=3000)
    done = await env.done_cycle(initiator, record)
    last = last_retire(released)
    env.require(len(released) == len(held) and last is not None and last < done,
                f"DONE at cycle {done}, the last of {len(released)} held tokens at {last}")
    check_reads = reads_of(env, checker, {descriptor, word}, mark)
    bench.log.info("requester %d: check reads at %s, SHOOTDOWN written at %d, bump seen at "
                   "instance %d by %d, last token at %d, DONE at %d", requester,
                   [(item["cycle"], item.get("resp_cycle")) for item in check_reads],
                   write["cycle"], checker, bumped, last, done)
    ok &= env.measure(f"l2_5_requester{requester}_idle_from_write", done - write["cycle"],
                      IDLE_TARGET)
    ok &= env.measure(f"l2_5_requester{requester}_after_last_token", done - last,
                      TRAFFIC_TARGET)
    env.require(not waited, f"instance {checker} bumped by cycle {bumped}, after the check's "
                            f"descriptor read returned at {first_read.get('resp_cycle')}, so "
                            f"the bump waited for memory")

    # The walk answers from the entry as it stands after the bump
    await bench.wait_request(request, 3000)
    outcome = env.expected(checker, va + 0x18, Access.LOAD)
    epoch = env.model.epoch(checker, requester)
    if outcome.ok:
        good = not request.fault and request.resp["paddr"] == outcome.paddr
    else:
        good = request.fault and request.resp["cause"] == outcome.cause
    env.require(good and request.epoch_tag == (requester, epoch),
                f"the walk whose check spanned the shootdown answered {request.describe()}, "
                f"expected {outcome.describe()} under epoch {epoch} of enclave {requester}")
    return ok


@cocotb.test()
async def l2_5_check_across_shootdown(dut):
    env = await begin(dut, 231, watchdog=30000)
    own, pages, _ = await enclave_space(env, 5, asid=5, pages=4, nodes=[1])
    vas = [va for va, _ in pages]
    await env.calibrate_irq(0)
    ok = True
    for ident, requester in enumerate((7, 5)):
        ok = await check_across_shootdown(env, own, vas, requester, ident, ok)
    env.require(ok, "a shootdown target was missed with a data-page check in progress")
    await env.finish()


async def bumps_in_one_check(env, node, latency, ident, owner, bumped):
    """A host load of a page that owner shares, with two EPOCH_BUMPs of bumped within its check.

    When bumped is the owner, the page has an entry in a word of page entries, the first bump
    comes while the check reads its descriptor and the second once the check has been sent
    again. Otherwise the region is uniform, so the check reads its descriptor alone, and both
    bumps come while that read is in flight. Returns the two writes, the request and the
    check's reads.
    """
    bench = env.bench
    named = bumped == owner
    space = env.space(0, S1Mode.SV39, GMode.BARE, asid=40 + ident)
    block = env.data(PageSize.SIZE_2M)
    data_pa = block + 0x5000
    if named:
        env.own_page(data_pa, KB4, owner, key=owner, state=OwnState.SHARED_READ, uniform=False)
    else:
        env.own_page(block, MB2, owner, key=owner, state=OwnState.SHARED_READ)
    va = VA_BASE + ident * MB2
    space.map(va, data_pa, PageSize.SIZE_4K, "rwx")
    await env.select(node, space)
    await env.flush_ownership()
    descriptor = env.own.descriptor_address(env.own.region_of(data_pa))
    words = set(own_words(env, data_pa)) if named else {descriptor}
    mark = len(bench.reads[node].log)
    request = bench.cores[node].load(va + 0x28, priv=1)

    start = await bench.wait_for(lambda: reads_of(env, node, words, mark), 40 * latency,
                                 "the first read of the data page's check")
    first = env.ports[node].issue(True, regs.EPOCH_BUMP, bumped, at_cycle=start + 1)
    await env.ports[node].wait(first)
    if named:
        again = await bench.wait_for(lambda: len(reads_of(env, node, words, mark)) >= 3,
                                     4 * latency + 400,
                                     "the check sent again after the first bump of its owner")
    else:
        again = bench.cycle
    second = env.ports[node].issue(True, regs.EPOCH_BUMP, bumped, at_cycle=again + 1)
    await env.ports[node].wait(second, limit=8 * latency + 400)
    await bench.wait_request(request, 8 * latency + 400)
    await bench.cycles(4 * latency)
    reads = [(item["cycle"], item.get("resp_cycle")) for item in reads_of(env, node, words, mark)]
    bench.log.info("latency %d, owner %d, bumps of %d: check reads %s, bumps %d..%d and %d..%d, "
                   "answer at %d", latency, owner, bumped, reads, first["setup_cycle"],
                   first["cycle"], second["setup_cycle"], second["cycle"], request.resp_cycle)
    expected = data_pa + 0x28
    env.require(not request.fault and request.resp["paddr"] == expected
                and request.resp["key"] == owner,
                f"the load of a page shared by enclave {owner} answered {request.describe()}, "
                f"expected {expected:#x} with key {owner}")
    return first, second, request, reads


@cocotb.test()
async def two_bumps_in_one_check(dut):
    env = await begin(dut, 232, watchdog=60000)
    bench = env.bench
    node, owner, other = 0, 7, 9
    ok = True
    for ident, latency in enumerate((40, 200)):
        for read in bench.reads:
            read.latency = latency

        # The first bump names the entry's owner, so the second waits for the check sent again
        first, second, request, reads = await bumps_in_one_check(env, node, latency, 2 * ident,
                                                                 owner, owner)
        ok &= env.measure(f"first_bump_wait_states_latency{latency}", first["wait_states"],
                          bump_wait_states(latency, 0))
        ok &= env.measure(f"second_bump_wait_states_latency{latency}", second["wait_states"],
                          bump_wait_states(latency, 1))
        env.require(reads[0][1] is None or first["cycle"] < reads[0][1],
                    f"latency {latency}: the first bump took effect at cycle {first['cycle']}, "
                    f"after the check's first read returned at {reads[0][1]}")
        env.require(request.resp_cycle < second["cycle"],
                    f"latency {latency}: the second bump took effect at cycle {second['cycle']}, "
                    f"before the answer of the check sent again at {request.resp_cycle}")

        # Bumps of an enclave that the check of a uniform region does not name: neither
        # waits, and the check stands
        first, second, request, reads = await bumps_in_one_check(env, node, latency,
                                                                 2 * ident + 1, owner, other)
        ok &= env.measure(f"unnamed_bumps_wait_states_latency{latency}",
                          max(first["wait_states"], second["wait_states"]),
                          bump_wait_states(latency, 0))
        env.require(len(reads) == 1 and second["cycle"] < reads[0][1],
                    f"latency {latency}: bumps of enclave {other} within a check of a page of "
                    f"enclave {owner} gave the descriptor reads {reads}, expected one, still "
                    f"in flight when the second bump took effect at {second['cycle']}")
    env.require(ok, "a bump within an ownership check waited past the specification's bound")
    await env.finish()


def resend_reads(reads):
    """The reads of a check sent again, from a page's reads of (descriptor, issue, data).

    A first pass never reads its descriptor after its word, so a descriptor read that follows
    a word read of the same page starts the check sent again.
    """
    for index, (descriptor, _, _) in enumerate(reads):
        if descriptor and any(not earlier for earlier, _, _ in reads[:index]):
            return reads[index:]
    return []


async def checks_sent_again(env, node, latency, ident, count, owner, bumped):
    """Host loads of count pages that owner shares, each in a region of its own with page
    entries, whose checks are discarded by an EPOCH_BUMP of owner while they read their
    descriptors, and a second EPOCH_BUMP, of bumped, while the checks sent again are in
    progress. Returns the two bumps and each page's reads as (descriptor, issue cycle, data
    cycle).
    """
    bench = env.bench
    reads = bench.reads[node]
    space = env.space(0, S1Mode.SV39, GMode.BARE, asid=48 + ident)
    pages = []
    for index in range(count):
        pa = env.data(PageSize.SIZE_2M) + 0x3000 + index * 0x1000
        env.own_page(pa, KB4, owner, key=owner, state=OwnState.SHARED_READ, uniform=False)
        va = VA_BASE + (64 + ident * count + index) * MB2
        space.map(va, pa, PageSize.SIZE_4K, "rw")
        pages.append((va, pa, own_words(env, pa)))
    await env.select(node, space)
    await env.flush_ownership()

    def page_reads(since):
        return [[(address == words[0], item["cycle"], item.get("resp_cycle"))
                 for item in reads.log[since:] for address in [item["addr"] & ~7]
                 if address in words]
                for _, _, words in pages]

    mark = len(reads.log)
    requests = [bench.cores[node].load(va + 0x40, priv=1) for va, _, _ in pages]

    # First bump once every check is reading its descriptor
    start = await bench.wait_for(lambda: all(page_reads(mark)), 40 * latency,
                                 "the descriptor reads of the loads' checks")
    first = env.ports[node].issue(True, regs.EPOCH_BUMP, owner, at_cycle=start + 1)
    await env.ports[node].wait(first)

    # Second bump once every discarded check has started again, or once at least two have
    # and the first of them is about to get its descriptor
    def restarted():
        starts = sorted(resent[0][1] for resent in map(resend_reads, page_reads(mark)) if resent)
        return len(starts) == count or (len(starts) >= 2
                                        and bench.cycle >= starts[0] + latency - 8)

    again = await bench.wait_for(restarted, 8 * latency + 400, "two checks sent again")
    second = env.ports[node].issue(True, regs.EPOCH_BUMP, bumped, at_cycle=again + 1)
    await env.ports[node].wait(second, limit=8 * latency + 400)
    for request in requests:
        await bench.wait_request(request, 8 * latency + 400)
    await bench.cycles(4 * latency)
    timeline = page_reads(mark)
    bench.log.info("latency %d, %d loads: bumps %d..%d and %d..%d, check reads %s, answers %s",
                   latency, count, first["setup_cycle"], first["cycle"], second["setup_cycle"],
                   second["cycle"], timeline, [request.resp_cycle for request in requests])
    for request, (va, pa, _) in zip(requests, pages):
        env.require(not request.fault and request.resp["paddr"] == pa + 0x40
                    and request.resp["key"] == owner,
                    f"the load of a page shared by enclave {owner} answered "
                    f"{request.describe()}, expected {pa + 0x40:#x} with key {owner}")
    return first, second, timeline


@cocotb.test()
async def bump_wait_with_checks_sent_again(dut):
    env = await begin(dut, 236, watchdog=60000)
    bench = env.bench
    node, owner, other, count = 0, 7, 9, 4
    ok = True
    cases = [(latency, bumped) for latency in (40, 200) for bumped in (owner, other)]
    for ident, (latency, bumped) in enumerate(cases):
        for read in bench.reads:
            read.latency = latency
        first, second, timeline = await checks_sent_again(env, node, latency, ident, count,
                                                           owner, bumped)
        name = f"latency{latency}" + ("" if bumped == owner else "_other_enclave")
        ok &= env.measure(f"resent_first_bump_wait_states_{name}", first["wait_states"],
                          bump_wait_states(latency, 0))
        env.require(all(reads[0][2] > first["cycle"] for reads in timeline),
                    f"{name}: the first bump took effect at cycle {first['cycle']}, after a "
                    f"check's descriptor had returned: {timeline}")

        # Checks sent again in progress when the second bump entered its wait: started by its
        # setup cycle and not yet given their descriptor three cycles after it
        setup = second["setup_cycle"]
        resent = [reads for reads in map(resend_reads, timeline)
                  if reads and reads[0][1] <= setup and reads[0][2] > setup + 3]
        ok &= env.measure(f"resent_checks_at_second_bump_{name}", len(resent), 2, ">=")
        ok &= env.measure(f"resent_second_bump_wait_states_{name}", second["wait_states"],
                          bump_wait_states(latency, len(resent)))
        env.require(all(reads[-1][2] < second["cycle"] for reads in resent),
                    f"{name}: the second bump took effect at cycle {second['cycle']}, before "
                    f"the reads of the checks sent again had returned: {resent}")
    env.require(ok, "a bump with checks sent again in progress waited past the specification's "
                    "bound, or the checks sent again at once were fewer than two")
    await env.finish()


@cocotb.test()
async def done_stream(dut):
    env = await begin(dut, 233, watchdog=40000)
    bench = env.bench
    enclave, initiator, holders = 5, 0, (1, 2)
    space, pages, _ = await enclave_space(env, enclave, asid=5, pages=4)
    vas = [va for va, _ in pages]
    for node in holders:
        await env.warm(node, vas)
    await bench.drain()
    await env.calibrate_irq(initiator)
    ok = True
    for count in (16, 64):
        env.hold(holders)
        held = []
        for node in holders:
            held += await env.traffic(node, vas, 6)
        await env.arm_irq(initiator)
        write = await env.shootdown(initiator, enclave, wait=False)

        # EPOCH_BUMPs of the enclave back to back on every monitor port
        streams = [[env.ports[node].issue(True, regs.EPOCH_BUMP, enclave) for _ in range(count)]
                   for node in range(NODES)]
        await bench.cycles(10)
        released = []
        for node in holders:
            released += env.release(node)
        for node, stream in enumerate(streams):
            await env.ports[node].wait(stream[-1], limit=40 * count + 2000)
        record = await env.wait_done(initiator, limit=3000)
        done = await env.done_cycle(initiator, record)
        last = last_retire(released)
        stream_end = max(stream[-1]["cycle"] for stream in streams)
        env.require(len(released) == len(held) and last is not None and last < done,
                    f"{count} bumps: DONE at cycle {done}, the last held token at {last}")
        bench.log.info("%d bumps on every port up to cycle %d, SHOOTDOWN at %d, last token at "
                       "%d, DONE at %d", count, stream_end, write["cycle"], last, done)
        # DONE within 48 cycles of the last EPOCH_BUMP, or 8 of the last token if that is later
        if last + TRAFFIC_TARGET > stream_end + IDLE_TARGET:
            ok &= env.measure(f"done_stream{count}_after_last_token", done - last,
                              TRAFFIC_TARGET)
        else:
            ok &= env.measure(f"done_stream{count}_after_last_bump", done - stream_end,
                              IDLE_TARGET)
        for node in range(NODES):
            await env.check_epoch(node, enclave, f"after a stream of {count} bumps")
    env.require(ok, "DONE came late once a stream of EPOCH_BUMPs stopped")
    await env.finish()


@cocotb.test()
async def pointer_descriptor_across_bump(dut):
    env = await begin(dut, 234, watchdog=30000)
    bench = env.bench
    node, initiator, requester, owner = 1, 0, 3, 5
    space = env.space(requester, S1Mode.SV39, GMode.BARE, asid=3)
    await env.select(node, space)

    # Page p of region R is shared by enclave 5 through R's array of page entries
    region_base = env.data(PageSize.SIZE_2M)
    pa = region_base + 0x7000
    env.own.set_page(pa, owned_by(owner, owner, OwnState.SHARED_READ))
    region = env.own.region_of(pa)
    array = env.own.tables[region]
    other_base = env.data(PageSize.SIZE_2M)
    va = VA_BASE + 0x40_0000
    space.map(va, pa, PageSize.SIZE_4K, "rw")
    await env.flush_ownership()

    # The check of p reads R's descriptor, and its word read is kept from the bus until the end
    reads = bench.reads[node]
    descriptor = env.own.descriptor_address(region)
    mark = len(reads.log)
    request = bench.cores[node].load(va + 0x20, priv=1)
    await bench.wait_for(lambda: reads_of(env, node, {descriptor}, mark), 2000,
                         "the descriptor read of the check of p")
    reads.stall = 1.0
    await bench.wait_for(lambda: reads_of(env, node, {descriptor}, mark)[0].get("resp_cycle"),
                         2000, "the descriptor of R")

    # R becomes uniform to the host and enclave 5 is shot down. R's array is then reused for
    # region Z, whose pages were free, with p's slot giving Z's page to the requester.
    env.own.set_uniform(region, owned_by(0, 0))
    await env.shootdown(initiator, owner, limit=400)
    env.own.set_table(env.own.region_of(other_base), table=array)
    env.own.set_page(other_base + (pa - region_base), owned_by(requester, requester))
    env.require(request.resp is None, f"answered while its word read was held back: "
                                      f"{request.describe()}")
    outcome = env.expected(node, va + 0x20, Access.LOAD)
    reads.stall = 0.0
    await bench.wait_request(request, 2000)
    env.require(request.fault and request.resp["cause"] == outcome.cause,
                f"a check that read R's descriptor before the bump and the reused array after it "
                f"answered {request.describe()}, the table gives {outcome.describe()}")
    await env.finish()


@cocotb.test()
async def word_read_in_broadcast_cycle(dut):
    env = await begin(dut, 235, watchdog=40000)
    bench = env.bench
    node, requester, owner = 1, 8, 5
    port = env.ports[node]
    reads = bench.reads[node]
    space = env.space(requester, S1Mode.SV39, GMode.BARE, asid=8)
    await env.select(node, space)

    # Cycles from the setup of an EPOCH_BUMP to its broadcast with nothing to wait for
    bump = await port.write(regs.EPOCH_BUMP, owner)
    broadcast = bump["cycle"] - bump["setup_cycle"]

    # The word of a page of enclave 5 arrives around the broadcast of the bump that reclaims it
    arrivals = []
    for index, offset in enumerate(range(-3, 4)):
        pa = env.data(PageSize.SIZE_2M) + 0x9000
        env.own_page(pa, KB4, owner, key=owner, state=OwnState.SHARED_WRITE, uniform=False)
        va = VA_BASE + index * MB2
        space.map(va, pa, PageSize.SIZE_4K, "rw")
        await env.flush_ownership()
        word = env.own.page_entry_address(pa) & ~7
        reads.hold = lambda item, word=word: item["addr"] == word
        request = bench.cores[node].load(va + 0x30, priv=1)
        await bench.wait_for(lambda: reads.held, 2000, "the word read of the page")
        reads.hold = None
        env.own.set_page(pa, owned_by(0, 0))
        setup = bench.cycle + 12
        bump = port.issue(True, regs.EPOCH_BUMP, owner, at_cycle=setup)
        latency = reads.latency
        await bench.until(setup + broadcast + offset - 4)
        reads.latency = 4
        reads.release()
        reads.latency = latency
        await port.wait(bump)
        await bench.wait_request(request, 2000)
        held = [item for item in reads.log if item["addr"] == word][0]
        arrivals.append(held["resp_cycle"] - bump["cycle"])
        broadcast = bump["cycle"] - bump["setup_cycle"]
        env.require(request.fault or request.resp_cycle <= bump["cycle"],
                    f"data arriving {arrivals[-1]} cycles after the broadcast: "
                    f"{request.describe()} after the bump, the page was reclaimed")

        # A later check of the page must not find the old word in the ownership cache
        again = await env.access(node, LOAD, va + 0x38, priv=1)
        env.require(again.fault, f"data arriving {arrivals[-1]} cycles after the broadcast: a "
                                 f"later load answered {again.describe()}, the page was reclaimed")
    bench.log.info("word data arrived at %s cycles from the broadcast", arrivals)
    env.require(0 in arrivals, f"no word arrived in the broadcast cycle: {arrivals}")
    await env.finish()
