"""Shootdown ring, epoch counters and fence commands as the interface specification states them."""

from dataclasses import dataclass, field
from itertools import count

RING_EMPTY, RING_COMMAND, RING_ACK, RING_ANNOUNCE = range(4)
KIND_NAMES = {RING_EMPTY: "empty", RING_COMMAND: "command", RING_ACK: "ack", RING_ANNOUNCE: "announce"}

ENCLAVES = 64
EPOCHS = 256
SEQS = 16
ANNOUNCE_INTERVAL = 64

# Fence kinds
SFENCE_VMA, HFENCE_VVMA, HFENCE_GVMA, SINVAL_VMA, HINVAL_VVMA, HINVAL_GVMA, W_INVAL, INVAL_IR = range(8)
VPN_BITS = 38
VMID_BITS = 14


class ModelError(AssertionError):
    pass


@dataclass(frozen=True)
class Message:
    kind: int
    initiator: int = 0
    responder: int = 0
    seq: int = 0
    enclave: int = 0

    # ring_msg_t: kind[15:14] initiator[13:12] responder[11:10] seq[9:6] enclave[5:0]
    @classmethod
    def unpack(cls, word):
        return cls((word >> 14) & 3, (word >> 12) & 3, (word >> 10) & 3, (word >> 6) & 15, word & 63)

    def __str__(self):
        if self.kind == RING_EMPTY:
            return "empty"
        return (f"{KIND_NAMES[self.kind]}(initiator {self.initiator}, responder {self.responder}, "
                f"seq {self.seq}, enclave {self.enclave})")


@dataclass
class Flight:
    """A message on the ring with what the model knows of its origin."""
    message: Message
    sent: int
    command_id: int = None      # the command that an acknowledgment answers, or the command itself


# Epochs

class EpochModel:
    """Epochs, counters and the bump wait of one instance, as the specification orders them
    within a cycle.

    A bump request taken at the port merges into a bump of its enclave that is already
    pending, parks if it would enter epoch 0 or 128 while the previous counter is not empty
    (or the enclave was broadcast in the cycle before), or else enters the one-entry wait.
    The wait is offered first to the lowest parked enclave whose previous counter has
    drained. The hold is registered: it is high in the cycle after one in which a bump waits
    (at the start of the cycle or from its end) or the ring node presents a bump, and in the
    cycle after that one. A waiting bump fires in a cycle in which it has waited
    since an earlier cycle, the hold is high, no busy input is high and no bump is broadcast,
    and it is broadcast in the next cycle, at whose end the epoch and counters change. A
    response's tag is the epoch as it stood in the cycle before its capture. Tokens are
    applied one cycle after they arrive, after the counter move and before the captures.
    """

    def __init__(self):
        self.epoch = [0] * ENCLAVES
        self.current = [0] * ENCLAVES
        self.previous = [0] * ENCLAVES
        self.taken = None           # enclave fired in the last cycle, broadcast in this one
        self.broadcast = None       # enclave broadcast in the last cycle
        self.tokens = []            # tokens of the last cycle
        self.waiting = None         # (enclave, cycle it entered the wait)
        self.parked = set()
        self.hold = 0               # expected hold in this cycle
        self.requested = False      # the ring node presented a bump in the last cycle
        self.cycle = 0

    def tag_epoch(self, enclave):
        if self.broadcast == enclave:
            return (self.epoch[enclave] - 1) % EPOCHS
        return self.epoch[enclave]

    def pending(self, enclave):
        return enclave in self.parked or (self.waiting is not None and self.waiting[0] == enclave)

    def drained(self, enclave, captures):
        """The drained flag of this cycle, before the end-of-cycle update."""
        if self.previous[enclave] != 0 or self.taken == enclave or self.pending(enclave):
            return False
        after = self.epoch[enclave] + (1 if self.taken == enclave else 0)
        return not any(e == enclave and self.tag_epoch(e) != after % EPOCHS for e in captures)

    def half_way(self, enclave):
        return (self.epoch[enclave] + 1) % (EPOCHS // 2) == 0

    def bump(self, accepted, requested, hold, busy):
        """The bump wait of this cycle. accepted: enclave taken at the port or None; requested:
        the ring node presents a bump; hold: the hold seen; busy: any busy input high.
        Returns the enclave that fires, or None. Raises ModelError on an illegal step."""
        if hold != self.hold:
            raise ModelError(f"hold {hold}, expected {self.hold}")
        eligible = sorted(e for e in self.parked if self.previous[e] == 0)
        waited = self.waiting is not None
        entered = None
        if self.waiting is None and eligible:
            entered = eligible[0]
            self.parked.discard(entered)
        if accepted is not None:
            if self.pending(accepted) or entered == accepted:
                pass
            elif self.taken == accepted:
                raise ModelError(f"bump of enclave {accepted} taken in its own broadcast cycle")
            elif self.half_way(accepted) and (self.previous[accepted] != 0 or self.broadcast == accepted):
                self.parked.add(accepted)
            elif self.waiting is not None or entered is not None:
                raise ModelError(f"bump of enclave {accepted} taken while the wait is occupied or "
                                 "a drained parked bump is due")
            else:
                entered = accepted
        fired = None
        if self.waiting is not None and self.waiting[1] < self.cycle and hold and not busy \
                and self.taken is None:
            fired = self.waiting[0]
            if self.half_way(fired) and self.previous[fired] != 0:
                raise ModelError(f"bump of enclave {fired} into epoch {(self.epoch[fired] + 1) % EPOCHS} "
                                 "fires with old accesses outstanding")
            self.waiting = None
        if entered is not None:
            self.waiting = (entered, self.cycle)
        self.hold = int(waited or entered is not None or bool(requested) or self.requested)
        self.requested = bool(requested)
        return fired

    def step(self, fired, captures, tokens):
        """Advance one cycle. fired: enclave whose bump fires in this cycle, or None."""
        tags = [self.tag_epoch(e) for e in captures]
        moving = self.taken
        if moving is not None:
            self.epoch[moving] = (self.epoch[moving] + 1) % EPOCHS
            self.previous[moving] += self.current[moving]
            self.current[moving] = 0
        for enclave, epoch in self.tokens:
            counter = self.current if epoch == self.epoch[enclave] else self.previous
            if counter[enclave] == 0:
                raise ModelError(f"token of enclave {enclave} epoch {epoch} takes a counter below zero")
            counter[enclave] -= 1
        for enclave, tag in zip(captures, tags):
            counter = self.current if tag == self.epoch[enclave] else self.previous
            counter[enclave] += 1
        self.broadcast = moving
        self.taken = fired
        self.tokens = list(tokens)
        self.cycle += 1
        return tags


# Ring nodes

@dataclass
class Part:
    """A command that reached a node, or the local part of a shootdown started there."""
    enclave: int
    since: int                  # arrival or accept cycle
    seq: int = 0
    command_id: int = None
    attached: bool = False      # a bump of its enclave was taken after it arrived
    bumped: int = None          # broadcast cycle of the bump that served it
    complete: int = None


@dataclass
class Shootdown:
    enclave: int
    scope_all: bool
    seq: int
    accepted: int
    timeout: int
    command_id: int
    own: Part = None
    command: str = "due"        # due, out, home, lost
    sent: int = None
    home: int = None
    acked: dict = field(default_factory=dict)
    complete: int = None
    expired: int = None


@dataclass
class Node:
    index: int
    up: bool = False
    running: bool = False
    announce: str = "none"      # none, due, out, home
    announce_sent: int = None
    announce_home: int = None
    seq: int = 0
    pending: dict = field(default_factory=dict)      # initiator -> Part
    ack_owed: dict = field(default_factory=dict)     # initiator -> (seq, command_id, cycle)
    shootdown: Shootdown = None
    done: bool = False
    timed_out: bool = False
    outcome_cycle: int = None   # cycle from which done or timeout reads 1
    epochs: EpochModel = field(default_factory=EpochModel)


class RingModel:
    """The four nodes and the messages between them."""

    def __init__(self, nodes=4):
        self.count = nodes
        self.nodes = [Node(n) for n in range(nodes)]
        self.inputs = [None] * nodes        # Flight in each node's input register
        self.outputs = [None] * nodes       # Flight on each ring output in the last cycle
        self.command_ids = count(1)
        self.cycle = -1
        self.log = []
        self.completed = []                 # (node, Shootdown, outcome, cycle)

    def fail(self, text):
        raise ModelError(f"cycle {self.cycle}: {text}")

    # Expected SD_STATUS of a node in the current cycle
    def status(self, n):
        node = self.nodes[n]
        if not node.up:
            return (0, 0, 0)
        sd = node.shootdown
        busy = sd is not None and sd.accepted < self.cycle and (node.outcome_cycle is None
                                                                or self.cycle < node.outcome_cycle)
        done = node.done and node.outcome_cycle is not None and self.cycle >= node.outcome_cycle
        timed_out = node.timed_out and node.outcome_cycle is not None and self.cycle >= node.outcome_cycle
        return (int(busy), int(done), int(timed_out))

    def accepts(self, n):
        """Whether a SHOOTDOWN written at node n in this cycle is accepted."""
        node = self.nodes[n]
        return (node.running and node.announce == "home" and node.announce_home < self.cycle
                and not self.status(n)[0])

    def step(self, obs):
        """One cycle. obs[n] holds what node n showed in this cycle:
        up, quiesce, ring (Message), write (None or (enclave, scope_all, timeout, accepted)),
        status ((busy, done, timeout)), taken (enclave of a bump taken at the epoch unit's
        port, or None), requested (a bump presented there), hold (the hold to the ownership
        checker), busy (any busy input of the bump wait), captures (enclaves), tokens
        ((enclave, epoch)).
        Returns, per node, the epochs that the captures must carry."""
        self.cycle += 1
        c = self.cycle
        previous_outputs = self.outputs
        self.outputs = [None] * self.count

        # Resets, and the input registers
        for n, node in enumerate(self.nodes):
            was_up = node.up
            node.up = obs[n]["up"]
            if not node.up:
                self._reset(node)
                self.inputs[n] = None
                continue
            node.running = was_up
            upstream = previous_outputs[(n - 1) % self.count]
            self.inputs[n] = upstream if (was_up and upstream is not None) else None
            if not was_up:
                node.announce = "due"

        # Bumps and drains, with the counters as they stand in this cycle
        tags = []
        for n, node in enumerate(self.nodes):
            if not node.up:
                tags.append([])
                continue
            self._drains(node, obs[n]["captures"])
            taken = obs[n]["taken"]
            if taken is not None:
                self._attach(node, taken)
            try:
                fired = node.epochs.bump(taken, obs[n]["requested"], obs[n]["hold"], obs[n]["busy"])
            except ModelError as error:
                self.fail(f"node {n}: {error}")
            if fired is not None:
                self._serve(node, fired)
            tags.append(node.epochs.step(fired, obs[n]["captures"], obs[n]["tokens"]))

        # Ring outputs
        for n, node in enumerate(self.nodes):
            out = obs[n]["ring"]
            if not node.up or not node.running:
                if out.kind != RING_EMPTY:
                    self.fail(f"node {n} sends {out} while in reset or in its first cycle")
                continue
            self._ring(node, self.inputs[n], out, obs[n]["quiesce"])

        # One command per initiator on the ring
        for initiator in range(self.count):
            commands = [f for f in self.outputs if f is not None and f.message.kind == RING_COMMAND
                        and f.message.initiator == initiator]
            if len(commands) > 1:
                self.fail(f"{len(commands)} commands of initiator {initiator} on the ring")

        # SD_STATUS, monitor writes and the outcome of the shootdowns
        for n, node in enumerate(self.nodes):
            expected = self.status(n)
            if tuple(obs[n]["status"]) != expected:
                self.fail(f"node {n} SD_STATUS busy/done/timeout {tuple(obs[n]['status'])}, "
                          f"expected {expected}")
            write = obs[n]["write"]
            if node.up and write is not None:
                enclave, scope_all, timeout, accepted = write
                if bool(accepted) != self.accepts(n):
                    self.fail(f"node {n} {'accepted' if accepted else 'refused'} a SHOOTDOWN, expected "
                              f"{'acceptance' if self.accepts(n) else 'refusal'}")
                if accepted:
                    self._monitor(node, (enclave, scope_all, timeout))
            if node.up:
                self._finish(node)
        return tags

    def _reset(self, node):
        node.__dict__.update(Node(node.index).__dict__)

    def _parts(self, node):
        parts = list(node.pending.values())
        if node.shootdown is not None and node.shootdown.own is not None:
            parts.append(node.shootdown.own)
        return parts

    def _attach(self, node, enclave):
        # A bump taken at the port, or merged into one pending, serves every part of its
        # enclave that arrived before it was taken.
        for part in self._parts(node):
            if part.enclave == enclave and part.bumped is None and part.since < self.cycle:
                part.attached = True

    def _serve(self, node, enclave):
        # The bump fires now and is broadcast in the next cycle
        for part in self._parts(node):
            if part.enclave == enclave and part.bumped is None and part.attached:
                part.bumped = self.cycle + 1

    def _drains(self, node, captures):
        for initiator, part in list(node.pending.items()):
            if part.bumped is not None and part.bumped < self.cycle and part.complete is None \
                    and node.epochs.drained(part.enclave, captures):
                part.complete = self.cycle
                node.ack_owed[initiator] = (part.seq, part.command_id, self.cycle)
                del node.pending[initiator]
        sd = node.shootdown
        if sd is not None and sd.own is not None:
            own = sd.own
            if own.bumped is not None and own.bumped < self.cycle and own.complete is None \
                    and node.epochs.drained(own.enclave, captures):
                own.complete = self.cycle

    def _ring(self, node, flight, out, quiesce):
        n = node.index
        passing = flight is not None and flight.message.initiator != n
        if passing:
            message = flight.message
            if message.kind == RING_COMMAND:
                node.pending[message.initiator] = Part(message.enclave, self.cycle, message.seq,
                                                       flight.command_id)
                node.ack_owed.pop(message.initiator, None)
            elif message.kind == RING_ANNOUNCE:
                node.pending.pop(message.initiator, None)
                node.ack_owed.pop(message.initiator, None)
            if quiesce:
                if out.kind != RING_EMPTY:
                    self.fail(f"node {n} sends {out} while quiescing")
                return
            if out != message:
                self.fail(f"node {n} overwrote {message} with {out}")
            self.outputs[n] = flight
            return

        if flight is not None:
            self._consume(node, flight)
        if out.kind == RING_EMPTY:
            return
        if quiesce:
            self.fail(f"node {n} sends {out} while quiescing")
        self.outputs[n] = self._insert(node, out)

    def _consume(self, node, flight):
        message = flight.message
        sd = node.shootdown
        if message.kind == RING_ANNOUNCE:
            if node.announce == "out":
                node.announce = "home"
                node.announce_home = self.cycle
        elif message.kind == RING_COMMAND:
            if sd is not None and sd.command == "out" and flight.command_id == sd.command_id:
                sd.command = "home"
                sd.home = self.cycle
        elif message.kind == RING_ACK:
            current = sd is not None and sd.scope_all and sd.complete is None and sd.expired is None
            if current and message.seq == sd.seq and sd.command == "home" and sd.home < self.cycle:
                if flight.command_id != sd.command_id:
                    self.fail(f"node {node.index} can count {message}, which answers an older command")
                if message.responder in sd.acked:
                    self.fail(f"node {node.index} receives a second acknowledgment {message}")
                sd.acked[message.responder] = self.cycle

    def _insert(self, node, out):
        n = node.index
        c = self.cycle
        announce_due = node.announce == "due" or (
            node.announce == "out" and c - node.announce_sent >= ANNOUNCE_INTERVAL)
        if out.kind == RING_ANNOUNCE and out.initiator == n:
            if not announce_due:
                self.fail(f"node {n} sends an announcement that is not due")
            node.announce = "out"
            node.announce_sent = c
            return Flight(out, c)
        if announce_due:
            self.fail(f"node {n} sends {out} ahead of its due announcement")
        if out.kind == RING_ACK and out.responder == n:
            owed = node.ack_owed.get(out.initiator)
            if owed is None or owed[0] != out.seq:
                self.fail(f"node {n} sends {out}, which it does not owe")
            del node.ack_owed[out.initiator]
            return Flight(out, c, owed[1])
        if out.kind == RING_COMMAND and out.initiator == n:
            sd = node.shootdown
            if sd is None or not sd.scope_all or sd.command != "due" or sd.complete is not None \
                    or sd.expired is not None:
                self.fail(f"node {n} sends {out} with no command due")
            if (out.seq, out.enclave) != (sd.seq, sd.enclave):
                self.fail(f"node {n} sends {out}, expected seq {sd.seq} enclave {sd.enclave}")
            late = [i for i, owed in node.ack_owed.items() if owed[2] < c]
            if late:
                self.fail(f"node {n} sends its command ahead of an acknowledgment to {late[0]}")
            sd.command = "out"
            sd.sent = c
            return Flight(out, c, sd.command_id)
        self.fail(f"node {n} inserts {out}, which is not its own message")

    def _monitor(self, node, accept):
        if accept is None:
            return
        enclave, scope_all, timeout = accept
        if scope_all:
            node.seq = (node.seq + 1) % SEQS
        sd = Shootdown(enclave, bool(scope_all), node.seq, self.cycle, timeout, next(self.command_ids))
        sd.own = Part(enclave, self.cycle)
        if not scope_all:
            sd.command = "none"
        node.shootdown = sd
        node.done = False
        node.timed_out = False
        node.outcome_cycle = None

    def _on_ring(self, sd, c):
        # A command is home or lost one trip after it was sent
        return sd.sent is not None and sd.sent <= c <= sd.sent + self.count

    def _finish(self, node):
        sd = node.shootdown
        c = self.cycle
        if sd is None or sd.complete is not None or sd.expired is not None or sd.accepted >= c:
            return
        if sd.command == "out" and c > sd.sent + self.count:
            sd.command = "lost"
        others = set(range(self.count)) - {node.index}
        complete = sd.own.complete is not None and (
            not sd.scope_all or (sd.command == "home" and set(sd.acked) >= others))
        if complete:
            sd.complete = c
            node.done = True
            node.outcome_cycle = c + 1
            self.completed.append((node.index, sd, "done", c + 1))
        elif sd.timeout and c >= sd.accepted + sd.timeout and not self._on_ring(sd, c):
            sd.expired = c
            node.timed_out = True
            node.outcome_cycle = c + 1
            self.completed.append((node.index, sd, "timeout", c + 1))


# Fences

def fence_command(request):
    """The invalidation command of a fence_req_t (as a dict) as a dict of inval_t fields, or None."""
    kind, virt, addr_valid, addr = request["kind"], request["virt"], request["addr_valid"], request["addr"]
    id_valid, ident, vmid = request["id_valid"], request["id"], request["vmid"]
    vpn = (addr >> 12) & ((1 << VPN_BITS) - 1) if addr_valid else 0
    if kind in (SFENCE_VMA, SINVAL_VMA, HFENCE_VVMA, HINVAL_VVMA):
        guest = bool(virt) or kind in (HFENCE_VVMA, HINVAL_VVMA)
        return dict(virt=int(guest), g_stage=0, addr_valid=addr_valid, vpn=vpn,
                    asid_valid=id_valid, asid=ident if id_valid else 0,
                    vmid_valid=int(guest), vmid=vmid if guest else 0)
    if kind in (HFENCE_GVMA, HINVAL_GVMA):
        return dict(virt=1, g_stage=1, addr_valid=0, vpn=0, asid_valid=0, asid=0,
                    vmid_valid=id_valid, vmid=(ident & ((1 << VMID_BITS) - 1)) if id_valid else 0)
    return None
