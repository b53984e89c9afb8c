"""Drivers, L2 stand-in and scoreboard around four ring nodes, checked cycle by cycle against the model."""

import random
from collections import deque
from dataclasses import dataclass

from cocotb.clock import Clock
from cocotb.triggers import Event, FallingEdge, ReadOnly

from sdn_model import Message, ModelError, RingModel, fence_command, RING_EMPTY

NODES = 4
CHANNELS = 3
ENCLAVE_W = 6
EPOCH_W = 8
TAG_W = 14
RING_W = 16
STATUS_W = 3
READBACK_W = 24
BUSY_W = 5                      # ownership checker, walkers, L2, fetch TLB, data TLB
FENCE_W = 100
INVAL_W = 73
SD_TIMEOUT_RESET = 0x10000
CLOCK_PS = 12500


class Packed:
    """A packed struct, fields from the most significant down."""

    def __init__(self, fields):
        self.fields = []
        offset = sum(width for _, width in fields)
        self.width = offset
        for name, width in fields:
            offset -= width
            self.fields.append((name, offset, width))

    def pack(self, **values):
        word = 0
        for name, offset, width in self.fields:
            word |= (values.get(name, 0) & ((1 << width) - 1)) << offset
        return word

    def unpack(self, word):
        return {name: (word >> offset) & ((1 << width) - 1) for name, offset, width in self.fields}


FENCE_REQ = Packed([("kind", 3), ("virt", 1), ("addr_valid", 1), ("addr", 64), ("id_valid", 1),
                    ("id", 16), ("vmid", 14)])
INVAL = Packed([("virt", 1), ("g_stage", 1), ("addr_valid", 1), ("vpn", 38), ("asid_valid", 1),
                ("asid", 16), ("vmid_valid", 1), ("vmid", 14)])
READBACK = Packed([("epoch", 8), ("current", 8), ("previous", 8)])
assert FENCE_REQ.width == FENCE_W and INVAL.width == INVAL_W


def field(word, index, width):
    return (word >> (index * width)) & ((1 << width) - 1)


def known_field(value, index, width):
    """One node's slice of a vector whose other slices may hold unknown bits."""
    text = str(value)
    low = len(text) - (index + 1) * width
    return int(text[low:low + width], 2)


def put(word, index, width, value):
    mask = ((1 << width) - 1) << (index * width)
    return (word & ~mask) | ((value << (index * width)) & mask)


@dataclass
class Access:
    node: int
    enclave: int
    epoch: int
    channel: int
    cycle: int


@dataclass
class FenceRecord:
    request: dict
    command: dict
    pushed: int
    taken: int = None
    done_due: int = None
    done: int = None


class L2StandIn:
    """Ready and busy of the L2 as pgo_l2_sweep drives them: busy rises in the cycle after a
    command is taken, never for a command without address, ASID or VMID, and ready is low
    while busy."""

    def __init__(self, rng):
        self.rng = rng
        self.busy_until = -1
        self.ready_chance = 1.0
        self.longest = 6
        self.ready = 0
        self.busy = 0

    def drive(self, cycle):
        self.busy = int(cycle <= self.busy_until)
        self.ready = int(not self.busy and self.rng.random() < self.ready_chance)

    def take(self, cycle, command):
        flush = not (command["addr_valid"] or command["asid_valid"] or command["vmid_valid"])
        length = 0 if flush else self.rng.randint(1, self.longest)
        self.busy_until = cycle + length
        return cycle + length + 1


class NodeDrive:
    def __init__(self):
        self.up = 0
        self.quiesce = 0
        self.bump = None
        self.shootdown = None
        self.timeout = SD_TIMEOUT_RESET
        self.captures = [None] * CHANNELS
        self.tokens = [None] * CHANNELS
        self.fence = None
        self.fences = deque()
        self.readback = 0
        self.busy = 0


class SdnEnv:
    def __init__(self, dut, seed=1):
        self.dut = dut
        self.rng = random.Random(seed)
        self.model = RingModel(NODES)
        self.drive = [NodeDrive() for _ in range(NODES)]
        self.l2 = [L2StandIn(random.Random(seed * 17 + n)) for n in range(NODES)]
        self.cycle = -1
        self.error = None
        self.tick = Event()
        self.outstanding = [[] for _ in range(NODES)]
        self.fence_log = [deque() for _ in range(NODES)]
        self.fence_done_count = [0] * NODES
        self.last_fence_done = [-1] * NODES
        self.bumps_done = []
        self.bumps_parked = []
        self.writes = []
        self.last_token = None
        self.ring_log = []

    # Running

    async def start(self):
        self.dut.clk_i.value = 0
        self._drive()
        Clock(self.dut.clk_i, CLOCK_PS, unit="ps").start()
        import cocotb
        cocotb.start_soon(self._run())
        await self.cycles(1)

    async def _run(self):
        while True:
            await FallingEdge(self.dut.clk_i)
            self.cycle += 1
            for n in range(NODES):
                self.l2[n].drive(self.cycle)
            self._drive()
            await ReadOnly()
            if self.error is None:
                try:
                    self._sample()
                except ModelError as error:
                    self.error = error
                except AssertionError as error:
                    self.error = ModelError(f"cycle {self.cycle}: {error}")
            self.tick.set()
            self.tick.clear()

    async def cycles(self, count=1):
        for _ in range(count):
            await self.tick.wait()
            self.check()

    async def until(self, condition, limit, what):
        for _ in range(limit):
            if condition():
                return self.cycle
            await self.cycles(1)
        if condition():
            return self.cycle
        raise AssertionError(f"cycle {self.cycle}: {what} not within {limit} cycles")

    def check(self):
        if self.error is not None:
            raise self.error

    # Inputs of the next cycle

    def _drive(self):
        dut = self.dut
        words = dict(rst=0, quiesce=0, bump_valid=0, bump_enclave=0, shootdown_valid=0,
                     shootdown_enclave=0, shootdown_all=0, timeout=0, readback=0, capture_valid=0,
                     capture_enclave=0, retire_valid=0, retire_tag=0, fence_valid=0, fence_req=0,
                     inval_ready=0, inval_busy=0, epoch_busy=0)
        for n, drive in enumerate(self.drive):
            words["rst"] |= drive.up << n
            words["quiesce"] |= drive.quiesce << n
            if drive.bump is not None:
                words["bump_valid"] |= 1 << n
                words["bump_enclave"] = put(words["bump_enclave"], n, ENCLAVE_W, drive.bump)
            if drive.shootdown is not None:
                enclave, scope_all = drive.shootdown
                words["shootdown_valid"] |= 1 << n
                words["shootdown_enclave"] = put(words["shootdown_enclave"], n, ENCLAVE_W, enclave)
                words["shootdown_all"] |= int(scope_all) << n
            words["timeout"] = put(words["timeout"], n, 32, drive.timeout)
            words["readback"] = put(words["readback"], n, ENCLAVE_W, drive.readback)
            words["epoch_busy"] = put(words["epoch_busy"], n, BUSY_W, drive.busy)
            for c in range(CHANNELS):
                index = n * CHANNELS + c
                if drive.captures[c] is not None:
                    words["capture_valid"] |= 1 << index
                    words["capture_enclave"] = put(words["capture_enclave"], index, ENCLAVE_W,
                                                   drive.captures[c])
                if drive.tokens[c] is not None:
                    access = drive.tokens[c]
                    words["retire_valid"] |= 1 << index
                    words["retire_tag"] = put(words["retire_tag"], index, TAG_W,
                                              access.enclave << EPOCH_W | access.epoch)
            if drive.fence is None and drive.fences:
                drive.fence = drive.fences.popleft()
            if drive.fence is not None:
                words["fence_valid"] |= 1 << n
                words["fence_req"] = put(words["fence_req"], n, FENCE_W, FENCE_REQ.pack(**drive.fence))
            words["inval_ready"] |= self.l2[n].ready << n
            words["inval_busy"] |= self.l2[n].busy << n
        dut.rst_ni.value = words["rst"]
        dut.ring_quiesce_i.value = words["quiesce"]
        dut.bump_valid_i.value = words["bump_valid"]
        dut.bump_enclave_i.value = words["bump_enclave"]
        dut.shootdown_valid_i.value = words["shootdown_valid"]
        dut.shootdown_enclave_i.value = words["shootdown_enclave"]
        dut.shootdown_all_i.value = words["shootdown_all"]
        dut.timeout_i.value = words["timeout"]
        dut.readback_enclave_i.value = words["readback"]
        dut.capture_valid_i.value = words["capture_valid"]
        dut.capture_enclave_i.value = words["capture_enclave"]
        dut.retire_valid_i.value = words["retire_valid"]
        dut.retire_tag_i.value = words["retire_tag"]
        dut.fence_valid_i.value = words["fence_valid"]
        dut.fence_req_i.value = words["fence_req"]
        dut.inval_ready_i.value = words["inval_ready"]
        dut.inval_busy_i.value = words["inval_busy"]
        dut.epoch_busy_i.value = words["epoch_busy"]

    # Outputs of this cycle

    def _sample(self):
        dut = self.dut
        cycle = self.cycle
        ring = int(dut.ring_o.value)
        status = int(dut.status_o.value)
        accept = int(dut.shootdown_accept_o.value)
        bump_ready = int(dut.bump_ready_o.value)
        sdn_valid = int(dut.sdn_bump_valid_o.value)
        sdn_enclave = int(dut.sdn_bump_enclave_o.value)
        sdn_ready = int(dut.sdn_bump_ready_o.value)
        broadcast = int(dut.epoch_bump_valid_o.value)
        broadcast_enclave = int(dut.epoch_bump_enclave_o.value)
        capture_epoch = int(dut.capture_epoch_o.value)
        readback = int(dut.readback_o.value)
        parked = int(dut.parked_o.value)
        underflow = int(dut.underflow_o.value)
        hold = int(dut.own_hold_o.value)

        obs = []
        messages = []
        for n, drive in enumerate(self.drive):
            node = self.model.nodes[n]
            message = Message.unpack(field(ring, n, RING_W))
            messages.append(message)
            state = field(status, n, STATUS_W)
            write = None
            if drive.shootdown is not None:
                enclave, scope_all = drive.shootdown
                write = (enclave, scope_all, drive.timeout, (accept >> n) & 1)
                self.writes.append((n, cycle, enclave, scope_all, (accept >> n) & 1))
            elif (accept >> n) & 1:
                raise ModelError(f"cycle {cycle}: node {n} accepts a SHOOTDOWN that was not written")
            taken = None
            if (sdn_valid >> n) & 1 and (sdn_ready >> n) & 1 and drive.up:
                taken = field(sdn_enclave, n, ENCLAVE_W)

            # The epoch unit's state at the start of this cycle against the model
            if drive.up and node.up:
                expected_broadcast = node.epochs.taken
                got = field(broadcast_enclave, n, ENCLAVE_W) if (broadcast >> n) & 1 else None
                if got != expected_broadcast:
                    raise ModelError(f"cycle {cycle}: node {n} broadcasts bump {got}, "
                                     f"expected {expected_broadcast}")
                values = READBACK.unpack(field(readback, n, READBACK_W))
                enclave = drive.readback
                expected = dict(epoch=node.epochs.epoch[enclave], current=node.epochs.current[enclave],
                                previous=node.epochs.previous[enclave])
                if values != expected:
                    raise ModelError(f"cycle {cycle}: node {n} enclave {enclave} epoch and counters "
                                     f"{values}, expected {expected}")
                if (parked >> n) & 1 != (enclave in node.epochs.parked):
                    raise ModelError(f"cycle {cycle}: node {n} enclave {enclave} parked bit "
                                     f"{(parked >> n) & 1}, model parked {sorted(node.epochs.parked)}")
            if (underflow >> n) & 1:
                raise ModelError(f"cycle {cycle}: node {n} reports a counter underflow")

            obs.append(dict(
                up=drive.up, quiesce=drive.quiesce, ring=message, write=write,
                status=((state >> 2) & 1, (state >> 1) & 1, state & 1), taken=taken,
                requested=(sdn_valid >> n) & 1, hold=(hold >> n) & 1, busy=drive.busy != 0,
                captures=[e for e in drive.captures if e is not None],
                tokens=[(a.enclave, a.epoch) for a in drive.tokens if a is not None]))

        parked_before = [set(node.epochs.parked) for node in self.model.nodes]
        tags = self.model.step(obs)
        self.ring_log.append(messages)

        for n, drive in enumerate(self.drive):
            # Captures carry the epoch that the model expects
            expected = iter(tags[n])
            for c in range(CHANNELS):
                if drive.captures[c] is None:
                    continue
                epoch = field(capture_epoch, n * CHANNELS + c, EPOCH_W)
                want = next(expected)
                if epoch != want:
                    raise ModelError(f"cycle {cycle}: node {n} capture of enclave {drive.captures[c]} "
                                     f"has epoch {epoch}, expected {want}")
                self.outstanding[n].append(Access(n, drive.captures[c], epoch, c, cycle))
                drive.captures[c] = None
            for c in range(CHANNELS):
                if drive.tokens[c] is not None:
                    self.last_token = cycle
                    drive.tokens[c] = None

            # Monitor handshakes
            drive.shootdown = None
            # EPOCH_BUMP completes when its bump is broadcast, and at once while the enclave
            # has a parked bump
            parked_here = drive.bump is not None and drive.bump in parked_before[n]
            if parked_here and not (bump_ready >> n) & 1:
                raise ModelError(f"cycle {cycle}: node {n} EPOCH_BUMP of enclave {drive.bump} held "
                                 "while its enclave has a parked bump")
            if drive.bump is not None and (bump_ready >> n) & 1:
                if self.model.nodes[n].epochs.broadcast != drive.bump and not parked_here:
                    raise ModelError(f"cycle {cycle}: node {n} EPOCH_BUMP of enclave {drive.bump} "
                                     "completes outside the broadcast of a bump of its enclave")
                self.bumps_done.append((n, drive.bump, cycle))
                if parked_here:
                    self.bumps_parked.append((n, drive.bump, cycle))
                drive.bump = None
            elif (bump_ready >> n) & 1:
                raise ModelError(f"cycle {cycle}: node {n} EPOCH_BUMP ready with no request")

            self._fences(n, cycle)

    def _fences(self, n, cycle):
        dut = self.dut
        drive = self.drive[n]
        log = self.fence_log[n]
        ready = (int(dut.fence_ready_o.value) >> n) & 1
        done = (int(dut.fence_done_o.value) >> n) & 1
        valid = (int(dut.inval_valid_o.value) >> n) & 1
        if not drive.up:
            if ready or done or valid:
                raise ModelError(f"cycle {cycle}: node {n} fence port active in reset")
            log.clear()
            drive.fence = None
            return
        if valid and self.l2[n].ready:
            command = INVAL.unpack(known_field(dut.inval_o.value, n, INVAL_W))
            waiting = [record for record in log if record.done is None]
            head = waiting[0] if waiting else None
            if head is None or head.command is None or head.taken is not None:
                raise ModelError(f"cycle {cycle}: node {n} sends invalidation {command} for no fence")
            if command != head.command:
                raise ModelError(f"cycle {cycle}: node {n} invalidation {command} for fence "
                                 f"{head.request}, expected {head.command}")
            head.taken = cycle
            head.done_due = self.l2[n].take(cycle, command)
        if done:
            waiting = [record for record in log if record.done is None]
            if not waiting:
                raise ModelError(f"cycle {cycle}: node {n} fence done with no fence waiting")
            head = waiting[0]
            if head.command is not None and head.done_due != cycle:
                raise ModelError(f"cycle {cycle}: node {n} fence {head.request} done, expected in cycle "
                                 f"{head.done_due} (taken in {head.taken})")
            if head.command is None and not (head.pushed < cycle and self.last_fence_done[n] < cycle):
                raise ModelError(f"cycle {cycle}: node {n} fence {head.request} done out of order")
            head.done = cycle
            self.last_fence_done[n] = cycle
            self.fence_done_count[n] += 1
        else:
            waiting = [record for record in log if record.done is None]
            if waiting and waiting[0].done_due == cycle:
                raise ModelError(f"cycle {cycle}: node {n} fence {waiting[0].request} not done with "
                                 "the L2 idle after its command")
        if drive.fence is not None and ready:
            request = drive.fence
            log.append(FenceRecord(request, fence_command(request), cycle))
            drive.fence = None

    # Stimulus

    def set_up(self, n, up):
        self.drive[n].up = int(up)
        if not up:
            self.drive[n].quiesce = 0
            self.drive[n].bump = None
            self.drive[n].fence = None
            self.drive[n].fences.clear()
            self.outstanding[n].clear()

    async def reset_all(self, cycles=3):
        for n in range(NODES):
            self.set_up(n, False)
        await self.cycles(cycles)
        for n in range(NODES):
            self.set_up(n, True)
        await self.cycles(1)

    async def ready(self, limit=400, nodes=range(NODES)):
        """Wait until every node's announcement has come home."""
        return await self.until(lambda: all(self.model.nodes[n].announce == "home" for n in nodes),
                                limit, "announcements home")

    async def shootdown(self, n, enclave, scope_all=True):
        """Write SHOOTDOWN in the next cycle; returns (accepted, cycle)."""
        self.drive[n].shootdown = (enclave, scope_all)
        await self.cycles(1)
        _, cycle, _, _, accepted = self.writes[-1]
        return bool(accepted), cycle

    async def outcome(self, n, limit=2000):
        """Wait for the outcome of node n's shootdown; returns (outcome, visible cycle, accept cycle)."""
        node = self.model.nodes[n]
        start = node.shootdown
        await self.until(lambda: node.shootdown is start and node.outcome_cycle is not None
                         and self.cycle >= node.outcome_cycle, limit, f"node {n} shootdown outcome")
        return ("done" if node.done else "timeout"), node.outcome_cycle, start.accepted

    async def epoch_bump(self, n, enclave, limit=2000):
        self.drive[n].bump = enclave
        await self.until(lambda: self.drive[n].bump is None, limit, f"node {n} EPOCH_BUMP {enclave}")

    def translate(self, n, enclave, channel=0):
        self.drive[n].captures[channel] = enclave

    def retire(self, access):
        self.drive[access.node].tokens[access.channel] = access
        self.outstanding[access.node].remove(access)

    async def retire_all(self, n, enclave=None, spacing=1):
        for access in [a for a in self.outstanding[n] if enclave is None or a.enclave == enclave]:
            while self.drive[n].tokens[access.channel] is not None:
                await self.cycles(1)
            self.retire(access)
            await self.cycles(spacing)

    def fence(self, n, **request):
        full = dict(kind=0, virt=0, addr_valid=0, addr=0, id_valid=0, id=0, vmid=0)
        full.update(request)
        self.drive[n].fences.append(full)

    async def fences_idle(self, n, limit=2000):
        await self.until(lambda: not self.drive[n].fences and self.drive[n].fence is None
                         and all(r.done is not None for r in self.fence_log[n]), limit,
                         f"node {n} fences done")

    async def settle(self, cycles=40):
        """Let the ring go quiet, then check that nothing is left half done."""
        await self.cycles(cycles)
        for n, node in enumerate(self.model.nodes):
            if self.drive[n].bump is not None:
                raise AssertionError(f"node {n} EPOCH_BUMP never taken")
            if node.up and node.pending and not self.outstanding[n]:
                raise AssertionError(f"node {n} never finished the command of {sorted(node.pending)}")
            if node.up and node.ack_owed:
                raise AssertionError(f"node {n} never sent its acknowledgment to {sorted(node.ack_owed)}")
            if any(word.kind != RING_EMPTY for word in self.ring_log[-1]):
                raise AssertionError("ring not quiet")
        self.check()
