"""Ring node tests: shootdowns, resets, quiesce, timeouts, bumps and fences on four nodes."""

import cocotb

from sdn_env import BUSY_W, NODES, SdnEnv

IDLE_TARGET = 48
TRAFFIC_TARGET = 8


async def started(dut, seed=1):
    env = SdnEnv(dut, seed)
    await env.start()
    await env.reset_all()
    await env.ready()
    return env


@cocotb.test()
async def first_shootdown(dut):
    """One shootdown from node 0 with nothing outstanding reaches done."""
    env = await started(dut)
    accepted, cycle = await env.shootdown(0, 5)
    assert accepted, "SHOOTDOWN refused on a quiet ring"
    outcome, visible, _ = await env.outcome(0)
    assert outcome == "done", outcome
    dut._log.info("done %d cycles after the accepted write", visible - cycle)
    await env.settle()


async def bump_to(env, enclave, epoch, nodes=range(NODES)):
    """EPOCH_BUMP the enclave at every node until its epoch is the given one."""
    for n in nodes:
        env.drive[n].readback = enclave

    def settled(n):
        epochs = env.model.nodes[n].epochs
        return env.drive[n].bump is None and not epochs.pending(enclave) and epochs.taken != enclave

    while True:
        behind = [n for n in nodes if env.model.nodes[n].epochs.epoch[enclave] != epoch]
        if not behind:
            return
        for n in behind:
            if settled(n):
                env.drive[n].bump = enclave
        await env.cycles(1)
        await env.until(lambda: all(settled(n) for n in nodes), 50, "bumps in effect")


async def reset_node(env, n, hold=6, quiesce=2):
    """Quiesce a node, reset it and release it."""
    env.drive[n].quiesce = 1
    await env.cycles(quiesce)
    env.set_up(n, False)
    await env.cycles(hold)
    env.set_up(n, True)
    await env.cycles(1)


@cocotb.test()
async def idle_target_across_wraps(dut):
    """A shootdown with nothing outstanding is done within 48 cycles of the APB write, across
    the bumps into epoch 128 and epoch 0, from every initiator."""
    env = await started(dut, seed=2)
    enclave = 9
    worst = 0
    for epoch, initiator in ((127, 0), (255, 1), (127 + 256 - 2, 2), (253, 3)):
        target = epoch % 256
        await bump_to(env, enclave, target)
        for n in range(NODES):
            wrap = (target + 1) % 128 == 0
            dut._log.info("node %d enclave %d at epoch %d, next bump wraps a half: %s",
                          n, enclave, target, wrap)
        accepted, cycle = await env.shootdown(initiator, enclave)
        assert accepted
        outcome, visible, _ = await env.outcome(initiator)
        assert outcome == "done", outcome
        # The APB write's setup phase is the cycle before the accepted access phase
        latency = visible - (cycle - 1)
        worst = max(worst, latency)
        dut._log.info("initiator %d, bump from epoch %d: SD_STATUS.done %d cycles after the APB write",
                      initiator, target, latency)
        assert latency <= IDLE_TARGET, f"idle shootdown took {latency} cycles"
        for n in range(NODES):
            assert env.model.nodes[n].epochs.epoch[enclave] == (target + 1) % 256
    dut._log.info("idle shootdown, worst of four: %d cycles (target %d)", worst, IDLE_TARGET)
    await env.settle()


@cocotb.test()
async def traffic_target(dut):
    """With accesses outstanding at every node, done comes within 8 cycles of the last token,
    whichever node retires last."""
    env = await started(dut, seed=3)
    enclave = 12
    worst = 0
    for initiator, last in ((0, 1), (0, 3), (2, 3), (1, 2), (3, 0), (0, 0)):
        for n in range(NODES):
            env.drive[n].readback = enclave
            env.translate(n, enclave, 0)
            env.translate(n, enclave, 1)
        await env.cycles(1)
        env.translate(last, enclave, 2)
        await env.cycles(3)
        accepted, cycle = await env.shootdown(initiator, enclave)
        assert accepted
        await env.cycles(40)
        assert env.model.status(initiator)[0] == 1, "done with accesses outstanding"
        for n in range(NODES):
            if n != last:
                await env.retire_all(n, spacing=2)
        await env.cycles(5)
        await env.retire_all(last, spacing=3)
        last_token = env.last_token
        outcome, visible, _ = await env.outcome(initiator)
        assert outcome == "done"
        latency = visible - last_token
        worst = max(worst, latency)
        dut._log.info("initiator %d, last token at node %d: SD_STATUS.done %d cycles after it",
                      initiator, last, latency)
        assert latency <= TRAFFIC_TARGET, f"done {latency} cycles after the last token"
    dut._log.info("shootdown with traffic, worst: %d cycles after the last token (target %d)",
                  worst, TRAFFIC_TARGET)
    await env.settle()


@cocotb.test()
async def crossing_shootdowns(dut):
    """Shootdowns from two or more initiators cross on the ring, of different enclaves and of
    one enclave, with accesses outstanding."""
    env = await started(dut, seed=4)
    for initiators, enclaves, skew in (((0, 2), (3, 4), 0), ((1, 2), (7, 7), 1), ((3, 0), (5, 5), 0),
                                       ((0, 1, 2, 3), (6, 6, 8, 6), 0), ((2, 3), (10, 10), 3)):
        for n in range(NODES):
            env.drive[n].readback = enclaves[0]
            for channel, enclave in enumerate(sorted(set(enclaves))[:3]):
                env.translate(n, enclave, channel)
        await env.cycles(2)
        for initiator, enclave in zip(initiators, enclaves):
            env.drive[initiator].shootdown = (enclave, True)
            if skew:
                await env.cycles(skew)
        await env.cycles(1)
        starts = [w for w in env.writes[-len(initiators):]]
        assert all(w[4] for w in starts), f"a crossing SHOOTDOWN was refused: {starts}"
        await env.cycles(30)
        for initiator in initiators:
            assert env.model.status(initiator)[0] == 1
        for n in range(NODES):
            await env.retire_all(n)
        for initiator in initiators:
            outcome, _, _ = await env.outcome(initiator)
            assert outcome == "done", f"initiator {initiator}: {outcome}"
        await env.cycles(10)
    await env.settle()


@cocotb.test()
async def reset_in_mid_shootdown(dut):
    """A node reset while it holds a command, a node reset as the command passes, and the
    initiator reset in mid-shootdown. The initiators time out, and the ring recovers."""
    env = await started(dut, seed=5)
    for n in range(NODES):
        env.drive[n].timeout = 300

    # Node 2 waits on an access and is reset before it acknowledges
    env.translate(2, 5)
    await env.cycles(2)
    accepted, _ = await env.shootdown(0, 5)
    assert accepted
    await env.cycles(20)
    await reset_node(env, 2)
    outcome, _, _ = await env.outcome(0)
    assert outcome == "timeout", outcome
    await env.ready()
    accepted, _ = await env.shootdown(0, 5)
    assert accepted
    assert (await env.outcome(0))[0] == "done"

    # Node 1 is in reset when the command reaches it
    env.drive[1].quiesce = 1
    await env.cycles(2)
    accepted, _ = await env.shootdown(0, 6)
    assert accepted
    env.set_up(1, False)
    await env.cycles(8)
    env.set_up(1, True)
    outcome, _, _ = await env.outcome(0)
    assert outcome == "timeout", outcome
    await env.ready()

    # The initiator itself is reset while its command and acknowledgments are out, and its
    # first shootdown afterwards reuses the sequence number
    for n in (1, 3):
        env.translate(n, 7)
    await env.cycles(2)
    accepted, _ = await env.shootdown(2, 7)
    assert accepted
    await env.cycles(12)
    await env.retire_all(3)
    await env.retire_all(1)
    await env.cycles(2)
    await reset_node(env, 2, hold=3)
    await env.ready()
    accepted, _ = await env.shootdown(2, 7)
    assert accepted
    assert (await env.outcome(2))[0] == "done"
    await env.settle()


@cocotb.test()
async def staggered_release(dut):
    """Node 0 leaves reset long before the others. Its first announcements are lost, SHOOTDOWN
    is refused until a copy comes home, and then node 0 can initiate."""
    env = SdnEnv(dut, seed=6)
    await env.start()
    for n in range(NODES):
        env.set_up(n, False)
    await env.cycles(3)
    env.set_up(0, True)
    for _ in range(30):
        accepted, _ = await env.shootdown(0, 3)
        assert not accepted, "SHOOTDOWN accepted before the announcement came home"
        await env.cycles(9)
    release = env.cycle
    for n in (1, 2, 3):
        env.set_up(n, True)
    accepted = False
    while not accepted:
        accepted, cycle = await env.shootdown(0, 3)
        assert cycle - release < 64 + 2 * NODES + 10, "announcement did not come home after the release"
    dut._log.info("node 0 accepted SHOOTDOWN %d cycles after the others left reset", cycle - release)
    assert (await env.outcome(0))[0] == "done"
    await env.settle()


@cocotb.test()
async def quiesce_before_reset(dut):
    """Nodes are quiesced and reset while commands and acknowledgments pass through them."""
    env = await started(dut, seed=7)
    for n in range(NODES):
        env.drive[n].timeout = 200
    for victim in (2, 1, 3):
        for n in range(NODES):
            env.translate(n, 11)
        await env.cycles(1)
        env.drive[0].shootdown = (11, True)
        env.drive[3 if victim != 3 else 1].shootdown = (13, True)
        await env.cycles(6)
        for n in range(NODES):
            if n != victim:
                await env.retire_all(n, spacing=0)
        await env.cycles(3)
        await reset_node(env, victim, hold=4, quiesce=3)
        for n in (0, 3 if victim != 3 else 1):
            outcome, _, _ = await env.outcome(n)
            dut._log.info("victim %d: initiator %d ends in %s", victim, n, outcome)
        await env.ready()
        accepted, _ = await env.shootdown(0, 11)
        assert accepted
        assert (await env.outcome(0))[0] == "done"
    await env.settle()


@cocotb.test()
async def shootdown_after_reset(dut):
    """SHOOTDOWN written in every cycle from the first after reset is refused until the
    announcement has come home, then accepted."""
    env = SdnEnv(dut, seed=8)
    await env.start()
    await env.cycles(2)
    for n in range(NODES):
        env.set_up(n, True)
    refused = 0
    while True:
        accepted, cycle = await env.shootdown(1, 2, scope_all=False)
        if accepted:
            break
        refused += 1
        assert refused < 40
    dut._log.info("refused %d times after reset", refused)
    assert (await env.outcome(1))[0] == "done"
    # A node reset alone refuses too, while the others run
    env.set_up(3, False)
    await env.cycles(2)
    env.set_up(3, True)
    refused = 0
    while not (await env.shootdown(3, 2))[0]:
        refused += 1
    assert refused > 0
    assert (await env.outcome(3))[0] == "done"
    await env.settle()


@cocotb.test()
async def timeout_path(dut):
    """SD_TIMEOUT expiry with an access never retired, SD_TIMEOUT 0 waiting without end, and
    short timeouts, which wait while the command is on the ring."""
    env = await started(dut, seed=9)
    env.drive[0].timeout = 100
    env.translate(3, 20)
    await env.cycles(2)
    accepted, cycle = await env.shootdown(0, 20)
    assert accepted
    outcome, visible, _ = await env.outcome(0)
    assert outcome == "timeout" and visible == cycle + 101, (outcome, visible - cycle)
    accepted, _ = await env.shootdown(0, 20)
    assert accepted
    await env.cycles(30)
    await env.retire_all(3)
    assert (await env.outcome(0))[0] == "done"

    env.drive[0].timeout = 0
    env.translate(2, 21)
    await env.cycles(2)
    accepted, _ = await env.shootdown(0, 21)
    assert accepted
    await env.cycles(1500)
    assert env.model.status(0) == (1, 0, 0)
    accepted, _ = await env.shootdown(0, 21)
    assert not accepted, "SHOOTDOWN accepted while one is busy"
    await env.retire_all(2)
    assert (await env.outcome(0))[0] == "done"

    # Short timeouts, each followed at once by the next SHOOTDOWN
    for timeout in (1, 2, 3, 5, 8, 1, 1):
        env.drive[0].timeout = timeout
        accepted, _ = await env.shootdown(0, 22)
        assert accepted
        outcome, visible, cycle = await env.outcome(0)
        dut._log.info("SD_TIMEOUT %d ends in %s %d cycles after the write", timeout, outcome,
                      visible - cycle)
    env.drive[0].timeout = 1
    accepted, _ = await env.shootdown(0, 22, scope_all=False)
    assert accepted
    await env.outcome(0)
    await env.settle()


@cocotb.test()
async def local_scope_and_bumps(dut):
    """Local shootdowns, EPOCH_BUMP at several nodes at once and in the middle of shootdowns."""
    env = await started(dut, seed=10)
    for n in range(NODES):
        env.drive[n].readback = 30
    env.translate(1, 30)
    await env.cycles(2)
    accepted, _ = await env.shootdown(1, 30, scope_all=False)
    assert accepted
    await env.cycles(20)
    assert env.model.status(1)[0] == 1
    await env.retire_all(1)
    assert (await env.outcome(1))[0] == "done"

    # EPOCH_BUMP beside commands of the same and other enclaves
    for round_ in range(6):
        enclave = 30 + round_ % 2
        for n in range(NODES):
            env.drive[n].bump = enclave if n % 2 else 31
        env.drive[round_ % NODES].shootdown = (enclave, True)
        await env.cycles(1)
        await env.until(lambda: all(d.bump is None for d in env.drive), 100, "EPOCH_BUMP taken")
        assert (await env.outcome(round_ % NODES))[0] == "done"
    await env.settle()


FENCE_KINDS = range(8)


@cocotb.test()
async def fences(dut):
    """Every fence kind with its operands, against an L2 that holds ready low and stays busy
    for a while after each command, alone and beside shootdowns."""
    env = await started(dut, seed=11)
    rng = env.rng
    for n in range(NODES):
        env.l2[n].ready_chance = 0.6
    for n in range(NODES):
        for kind in FENCE_KINDS:
            for virt in (0, 1):
                for addr_valid, id_valid in ((0, 0), (1, 0), (0, 1), (1, 1)):
                    env.fence(n, kind=kind, virt=virt, addr_valid=addr_valid,
                              addr=rng.getrandbits(64), id_valid=id_valid, id=rng.getrandbits(16),
                              vmid=rng.getrandbits(14))
    env.drive[0].shootdown = (4, True)
    await env.cycles(1)
    for n in range(NODES):
        await env.fences_idle(n)
    assert (await env.outcome(0))[0] == "done"
    total = sum(env.fence_done_count)
    assert total == NODES * 8 * 2 * 4, total
    # Back-to-back fences with the L2 always ready
    for n in range(NODES):
        env.l2[n].ready_chance = 1.0
        env.l2[n].longest = 2
        for _ in range(40):
            env.fence(n, kind=rng.randrange(8), virt=rng.getrandbits(1), addr_valid=rng.getrandbits(1),
                      addr=rng.getrandbits(64), id_valid=rng.getrandbits(1), id=rng.getrandbits(16),
                      vmid=rng.getrandbits(14))
    for n in range(NODES):
        await env.fences_idle(n)
    await env.settle()


async def random_run(dut, seed, cycles):
    env = await started(dut, seed=seed)
    rng = env.rng
    enclaves = (1, 2, 3)
    for n in range(NODES):
        env.drive[n].timeout = rng.choice((0, 150, 400, 1000))
        env.drive[n].readback = rng.choice(enclaves)
        env.l2[n].ready_chance = 0.7
    busy_until = [0] * NODES
    start = env.cycle
    while env.cycle - start < cycles:
        for n in range(NODES):
            drive = env.drive[n]
            node = env.model.nodes[n]
            if not drive.up or drive.quiesce:
                continue
            # Busy in bursts of up to 60 cycles, as checks and results on their way would be
            if drive.busy and env.cycle >= busy_until[n]:
                drive.busy = 0
            elif not drive.busy and rng.random() < 0.02:
                drive.busy = rng.randrange(1, 1 << BUSY_W)
                busy_until[n] = env.cycle + rng.randrange(1, 60)
            roll = rng.random()
            if roll < 0.03:
                drive.shootdown = (rng.choice(enclaves), rng.random() < 0.8)
            elif roll < 0.05 and drive.bump is None:
                drive.bump = rng.choice(enclaves)
            elif roll < 0.15:
                channel = rng.randrange(3)
                if drive.captures[channel] is None and len(env.outstanding[n]) < 20:
                    env.translate(n, rng.choice(enclaves), channel)
            elif roll < 0.28 and env.outstanding[n]:
                access = rng.choice(env.outstanding[n])
                if drive.tokens[access.channel] is None and access.cycle < env.cycle:
                    env.retire(access)
            elif roll < 0.30:
                env.fence(n, kind=rng.randrange(8), virt=rng.getrandbits(1),
                          addr_valid=rng.getrandbits(1), addr=rng.getrandbits(64),
                          id_valid=rng.getrandbits(1), id=rng.getrandbits(16), vmid=rng.getrandbits(14))
            elif roll < 0.302 and not any(d.quiesce or not d.up for d in env.drive):
                cocotb.start_soon(reset_node(env, n, hold=rng.randrange(1, 80), quiesce=rng.randrange(2, 5)))
        await env.cycles(1)
    # Drain everything and let the ring go quiet
    for n in range(NODES):
        env.drive[n].busy = 0
    await env.cycles(100)
    for n in range(NODES):
        await env.retire_all(n)
    await env.cycles(300)
    for n in range(NODES):
        await env.fences_idle(n)
    outcomes = [entry[2] for entry in env.model.completed]
    dut._log.info("seed %d: %d shootdowns done, %d timed out, %d EPOCH_BUMP, %d fences", seed,
                  outcomes.count("done"), outcomes.count("timeout"), len(env.bumps_done),
                  sum(env.fence_done_count))
    assert outcomes.count("done") > 10
    await env.settle(1200)


@cocotb.test()
async def random_traffic_1(dut):
    """Random shootdowns, bumps, accesses, fences and node resets, checked against the model."""
    await random_run(dut, 101, 6000)


@cocotb.test()
async def random_traffic_2(dut):
    """As random_traffic_1 with another seed."""
    await random_run(dut, 202, 6000)


@cocotb.test()
async def stale_acknowledgment(dut):
    """An acknowledgment of an old command that carries the current sequence number arrives
    before the current command comes home, and must not count. Node 2 still owes node 0 an
    acknowledgment from sixteen shootdowns back, because every later command was lost in
    node 1 while it was in reset."""
    env = await started(dut, seed=12)
    enclave = 40
    env.drive[0].timeout = 40
    env.translate(2, enclave)
    await env.cycles(2)
    accepted, _ = await env.shootdown(0, enclave)
    assert accepted
    assert (await env.outcome(0))[0] == "timeout"
    env.drive[1].quiesce = 1
    await env.cycles(2)
    env.set_up(1, False)
    for _ in range(15):
        accepted, _ = await env.shootdown(0, enclave)
        assert accepted
        assert (await env.outcome(0))[0] == "timeout"
    env.set_up(1, True)
    await env.ready()
    assert env.model.nodes[2].pending[0].seq == (env.model.nodes[0].seq + 1) % 16
    env.drive[0].timeout = 0
    # The old acknowledgment leaves node 2 just before the new command reaches it. A new
    # access at node 2 then holds the real acknowledgment back, so an early done shows.
    await env.retire_all(2, spacing=0)
    await env.cycles(1)
    env.translate(2, enclave)
    accepted, _ = await env.shootdown(0, enclave)
    assert accepted
    await env.cycles(40)
    assert env.model.status(0)[0] == 1
    await env.retire_all(2)
    assert (await env.outcome(0))[0] == "done"
    await env.settle()


@cocotb.test()
async def acknowledgment_beside_command(dut):
    """A node owes an acknowledgment in the cycle its own command is due: the acknowledgment
    goes first and the command follows."""
    env = await started(dut, seed=13)
    for delay in range(5):
        env.translate(0, 50)
        await env.cycles(2)
        accepted, _ = await env.shootdown(3, 50)
        assert accepted
        await env.cycles(20)
        await env.retire_all(0, spacing=0)
        await env.cycles(delay)
        accepted, _ = await env.shootdown(0, 51)
        assert accepted
        assert (await env.outcome(3))[0] == "done"
        assert (await env.outcome(0))[0] == "done"
    await env.settle()


@cocotb.test()
async def wrap_bump_parks(dut):
    """A bump into epoch 128 with an old access outstanding parks without holding the bump
    port, and its EPOCH_BUMP completes in the cycle after the bump is taken, with the parked
    bit set. A second EPOCH_BUMP of the enclave completes in its first cycle and joins it, a
    shootdown of another enclave passes it, and a shootdown of the parked enclave merges into
    it and completes only after the access retired and the parked bump took effect, which
    raises the epoch by one for all three."""
    env = await started(dut, seed=14)
    enclave, other = 44, 45
    await bump_to(env, enclave, 126, nodes=[0])
    env.translate(0, enclave)
    await env.cycles(2)
    await bump_to(env, enclave, 127, nodes=[0])
    epochs = env.model.nodes[0].epochs
    assert epochs.previous[enclave] == 1
    assert not int(dut.parked_o.value) & 1

    await env.epoch_bump(0, enclave, limit=6)
    assert env.bumps_parked and env.bumps_parked[-1][:2] == (0, enclave), \
        "EPOCH_BUMP into epoch 128 completed, but not on its parked bump"
    assert enclave in epochs.parked and epochs.epoch[enclave] == 127
    assert int(dut.parked_o.value) & 1, "parked bit clear while the bump is parked"

    presented = env.cycle + 1
    await env.epoch_bump(0, enclave, limit=3)
    assert env.bumps_parked[-1] == (0, enclave, presented), \
        f"second EPOCH_BUMP completed at {env.bumps_parked[-1]}, presented in cycle {presented}"

    accepted, _ = await env.shootdown(2, other)
    assert accepted
    outcome, visible, cycle = await env.outcome(2, limit=100)
    assert outcome == "done", outcome
    dut._log.info("shootdown of enclave %d done %d cycles after its write, beside the parked bump",
                  other, visible - cycle)
    accepted, _ = await env.shootdown(1, enclave)
    assert accepted
    await env.cycles(60)
    assert env.model.status(1)[0] == 1, "done while the parked bump waits"
    assert epochs.epoch[enclave] == 127 and enclave in epochs.parked
    assert int(dut.parked_o.value) & 1

    await env.retire_all(0)
    await env.until(lambda: epochs.epoch[enclave] == 128, 20, "parked bump into epoch 128")
    assert not int(dut.parked_o.value) & 1, "parked bit set after the bump took effect"
    assert (await env.outcome(1))[0] == "done"
    assert epochs.epoch[enclave] == 128, epochs.epoch[enclave]
    await env.settle()


@cocotb.test()
async def parked_bumps_drain_in_order(dut):
    """Shootdowns of three enclaves from three initiators park their bumps at one node, an
    EPOCH_BUMP of a fourth enclave passes them, EPOCH_BUMPs of the three complete at once and
    join them, and each parked bump takes effect once its own old access retires, whatever the
    order of the retirements, raising its epoch by one."""
    env = await started(dut, seed=16)
    enclaves = (50, 51, 52)
    for enclave in enclaves:
        await bump_to(env, enclave, 126, nodes=[2])
        env.translate(2, enclave)
        await env.cycles(2)
        await bump_to(env, enclave, 127, nodes=[2])
    epochs = env.model.nodes[2].epochs
    for initiator, enclave in zip((0, 1, 3), enclaves):
        env.drive[initiator].shootdown = (enclave, True)
    await env.cycles(1)
    assert all(write[4] for write in env.writes[-3:])
    await env.until(lambda: epochs.parked == set(enclaves), 40, "three parked bumps")
    await env.epoch_bump(2, 53, limit=20)
    assert epochs.epoch[53] == 1
    for enclave in enclaves:
        env.drive[2].readback = enclave
        await env.epoch_bump(2, enclave, limit=3)
        assert int(dut.parked_o.value) >> 2 & 1
    assert len(env.bumps_parked) == len(enclaves)
    for initiator, enclave in ((1, 51), (3, 52), (0, 50)):
        access = next(a for a in env.outstanding[2] if a.enclave == enclave)
        env.retire(access)
        await env.until(lambda: epochs.epoch[enclave] == 128, 20, f"parked bump of enclave {enclave}")
        assert all(epochs.epoch[e] == 127 for e in enclaves if e in epochs.parked)
        assert (await env.outcome(initiator, limit=40))[0] == "done"
    assert all(epochs.epoch[enclave] == 128 for enclave in enclaves)
    await env.settle()


@cocotb.test()
async def bump_waits_for_busy(dut):
    """A bump waits while any busy input of its node is high, holds new ownership checks off
    meanwhile, and takes effect once busy has been low for a cycle. EPOCH_BUMP completes when
    its bump takes effect, a bump of another enclave waits behind it, fences are done while it
    waits, and a shootdown is done only after the bump at every node has taken effect."""
    env = await started(dut, seed=15)
    enclave, second = 17, 18
    for bit in range(BUSY_W):
        node = bit % NODES
        epochs = env.model.nodes[node].epochs
        env.drive[node].busy = 1 << bit
        before = epochs.epoch[enclave]
        accepted, _ = await env.shootdown((node + 1) % NODES, enclave)
        assert accepted
        await env.cycles(80)
        assert epochs.epoch[enclave] == before, "bump took effect while busy"
        assert (int(dut.own_hold_o.value) >> node) & 1, "no hold while a bump waits"
        assert env.model.status((node + 1) % NODES)[0] == 1, "done while a bump waits"
        env.drive[node].busy = 0
        released = env.cycle + 1
        outcome, visible, _ = await env.outcome((node + 1) % NODES, limit=40)
        assert outcome == "done"
        dut._log.info("busy input %d of node %d: SD_STATUS.done %d cycles after it fell", bit, node,
                      visible - released)
        assert epochs.epoch[enclave] == (before + 1) % 256
        await env.cycles(2)
        assert not (int(dut.own_hold_o.value) >> node) & 1, "hold left high"

    # EPOCH_BUMP under busy, and a shootdown part of another enclave behind it. Fences go on
    # meanwhile.
    epochs = env.model.nodes[3].epochs
    env.drive[3].busy = 0b00100
    env.drive[3].bump = enclave
    accepted, _ = await env.shootdown(0, second)
    assert accepted
    for kind in (0, 1, 2, 7):
        env.fence(3, kind=kind, id_valid=1, id=5, vmid=3)
    await env.fences_idle(3, limit=30)
    await env.cycles(10)
    assert env.drive[3].bump == enclave, "EPOCH_BUMP completed before its bump took effect"
    assert epochs.waiting is not None and epochs.waiting[0] == enclave
    assert env.model.nodes[3].pending[0].bumped is None, "a second bump entered an occupied wait"
    before = (epochs.epoch[enclave], epochs.epoch[second])
    env.drive[3].busy = 0
    await env.until(lambda: env.drive[3].bump is None, 10, "EPOCH_BUMP")
    assert (await env.outcome(0, limit=30))[0] == "done"
    assert (epochs.epoch[enclave], epochs.epoch[second]) == ((before[0] + 1) % 256, (before[1] + 1) % 256)

    # Busy that drops for single cycles lets the bump through in one of them
    env.drive[1].busy = 0b00001
    accepted, _ = await env.shootdown(1, enclave, scope_all=False)
    assert accepted
    for _ in range(10):
        await env.cycles(7)
        env.drive[1].busy = 0
        await env.cycles(1)
        env.drive[1].busy = 0b10000
    env.drive[1].busy = 0
    assert (await env.outcome(1))[0] == "done"
    await env.settle()
