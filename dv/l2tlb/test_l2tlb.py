"""Second-level TLB testbench: the bench plays both L1s, the walkers, the epoch unit and the fence sequencer."""

import hashlib
import random
from dataclasses import dataclass

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from model import Context, FaultKind, PageSize
from model.constants import MISS_QUEUE_DEPTH, L2Status
from model.packing import (INVAL, L2_LOOKUP_RESP, L2_REQ, L2_SLOT, L2_SLOTS, L2_WALK_RESP, TLB_ENTRY,
                           WALK_REQ, WALK_RESP, WALK_RESULT, pack, unpack, width)
from model.units import (MissQueueView, QueuedWalk, TlbView, bump_covers_entry, entry_matches,
                         inval_covers_context, inval_covers_entry)

ITLB_SLOTS = 4
DTLB_SLOTS = 8
REQ_W = width(L2_REQ)
LOOKUP_W = width(L2_LOOKUP_RESP)
SLOT_W = width(L2_SLOT)
# L2 hit target: an L1 miss in cycle t is offered to the L2 in t and refills the L1 at the end
# of its answer cycle, by t+4.
HIT_LATENCY = 4
# Three misses of one cycle that need five or six probes refill in t+5, a missed target.
PROBE_BOUND_LATENCY = 5
# A lone lookup offered in t has its address cycle in t+1 and its answer in t+3.
LONE_LATENCY = 3
# A channel register holds up to this many requests and is ready while it holds fewer.
CHANNEL_DEPTH = 2
# A woken slot's lookup has its answer cycle at most this many cycles after the wake-up.
WAKE_BOUND = 14
# A request is granted at most this many cycles after it is taken into its channel, and at most
# OLDEST_BOUND cycles after the one in which it becomes the oldest of its channel.
GRANT_BOUND = 7
OLDEST_BOUND = 3


def make_ctx(enclave, virt, asid, vmid=0, s1_mode=1, g_mode=0, priv=0):
    return Context(enclave=enclave, virt=virt, priv=priv, s1_mode=s1_mode, asid=asid,
                   s1_root=0x1000 + asid, g_mode=g_mode if virt else 0,
                   vmid=vmid if virt else 0, g_root=0x2000 + vmid if virt else 0, sum=0,
                   mxr_s1=0, mxr_g=0, pbmte_s1=0, pbmte_g=0)


CONTEXTS = [
    make_ctx(1, 0, 5),
    make_ctx(2, 1, 7, vmid=3, g_mode=1),
    make_ctx(1, 0, 9),
    make_ctx(0, 0, 0, s1_mode=0),
    make_ctx(3, 1, 7, vmid=4, g_mode=1),
]


def context_key(ctx):
    """Fields of a context as plain integers, the key of its generated mappings."""
    return tuple(sorted((name, int(value)) for name, value in vars(ctx).items()))


SIZE_PAGES = {PageSize.SIZE_4K: 1, PageSize.SIZE_64K: 16, PageSize.SIZE_2M: 1 << 9,
              PageSize.SIZE_1G: 1 << 18, PageSize.SIZE_512G: 1 << 27}


def _hash(*parts):
    digest = hashlib.sha256(repr(parts).encode()).digest()
    return int.from_bytes(digest[:8], "little")


class PageTables:
    """Walker stand-in: each context maps every page, with sizes and faults drawn from a hash."""

    def __init__(self, seed, large_share=0.25, fault_share=0.05):
        self.seed = seed
        self.large_share = large_share
        self.fault_share = fault_share
        self.forced = {}
        self.owners = {}
        self.revision = {}
        self.fault_all = False

    def page_key(self, ctx, vpn):
        size, _ = self.layout(ctx, vpn)
        return (context_key(ctx), vpn & ~(SIZE_PAGES[size] - 1))

    def remap(self, ctx, vpn):
        """The page of vpn gets a new translation (frame, permissions, owner, key) with the same
        global bit, as after a PTE write."""
        key = self.page_key(ctx, vpn)
        revision, flip_global = self.revision.get(key, (0, False))
        self.revision[key] = (revision + 1, flip_global)

    def invert_global(self, ctx, vpn):
        """The current translation of the page of vpn takes the opposite global bit."""
        key = self.page_key(ctx, vpn)
        revision, flip_global = self.revision.get(key, (0, False))
        self.revision[key] = (revision, not flip_global)

    def force_owner(self, ctx, vpn, owner):
        """The page of vpn is owned by the given enclave from its next walk on."""
        self.owners[self.page_key(ctx, vpn)] = owner

    def force_size(self, ctx, vpn, size, s1_size):
        self.forced[(context_key(ctx), vpn >> 9)] = (size, s1_size)

    def layout(self, ctx, vpn):
        key = (context_key(ctx), vpn >> 9)
        if key in self.forced:
            return self.forced[key]
        draw = _hash(self.seed, "size", key) % 1000
        if draw < 1000 * self.large_share * 0.4:
            return PageSize.SIZE_64K, PageSize.SIZE_64K
        if draw < 1000 * self.large_share * 0.7:
            return PageSize.SIZE_2M, PageSize.SIZE_2M
        if draw < 1000 * self.large_share * 0.85:
            return PageSize.SIZE_4K, PageSize.SIZE_2M
        if draw < 1000 * self.large_share:
            return PageSize.SIZE_1G, PageSize.SIZE_1G
        return PageSize.SIZE_4K, PageSize.SIZE_4K

    def walk(self, vpn, ctx):
        size, s1_size = self.layout(ctx, vpn)
        mask = SIZE_PAGES[size] - 1
        page = vpn & ~mask
        revision, flip_global = self.revision.get((context_key(ctx), page), (0, False))
        h = _hash(self.seed, "page", context_key(ctx), page, *([revision] if revision else []))
        first = _hash(self.seed, "page", context_key(ctx), page)
        fault = self.fault_all or ((h % 1000) < 1000 * self.fault_share and ctx.enclave != 0)
        entry = {
            "vpn": vpn, "size": size, "s1_size": s1_size, "enclave": ctx.enclave,
            "virt": int(ctx.virt), "s1_bare": int(ctx.s1_mode == 0),
            "g_bare": int(ctx.g_mode == 0), "asid": ctx.asid,
            "is_global": int((first >> 12) % 8 == 0) ^ int(flip_global), "vmid": ctx.vmid,
            "ppn": ((h >> 16) & ((1 << 28) - 1)) & ~mask, "s1_read": 1, "s1_write": (h >> 44) & 1,
            "s1_execute": (h >> 45) & 1, "s1_user": (h >> 46) & 1, "s1_dirty": 1, "g_read": 1,
            "g_write": 1, "g_execute": 1, "g_dirty": 1, "pbmt": 0,
            "owner": self.owners.get((context_key(ctx), page), [0, ctx.enclave, 3][(h >> 48) % 3]),
            "owned": 1, "own_state": 0,
            "rights": {"read": 1, "write": 1, "execute": 1}, "key": (h >> 52) & 0x3F,
        }
        if fault:
            return {"status": FaultKind.PAGE, "level": 2, "gpa": 0, "table_ppn": 0,
                    "implicit": 0, "own_denied": 0, "g_stage": 0, "s1_leaf": 0, "g_leaf": 0,
                    "entry": entry}
        return {"status": FaultKind.NONE, "level": 0, "gpa": vpn << 12 & ((1 << 50) - 1),
                "table_ppn": 0, "implicit": 0, "own_denied": 0, "g_stage": 0, "s1_leaf": 1,
                "g_leaf": 1, "entry": entry}


def field_bits(handle, low, bits):
    """An integer from bits [low +: bits] of a signal; X or Z there is an error."""
    text = str(handle.value)
    top = len(text) - low
    part = text[top - bits:top]
    if any(c not in "01" for c in part):
        raise ValueError(f"{handle._name}[{low}+:{bits}] is not known: {part}")
    return int(part, 2)


class Slot:
    def __init__(self, dtlb, index):
        self.dtlb = dtlb
        self.index = index
        self.state = "idle"      # idle, send, sent, waiting, parked
        self.woken = None        # cycle of the wake-up that the current request answers
        self.vpn = 0
        self.ctx = None
        self.force = False
        self.channel = None      # channel the request must use, or any of its L1's
        self.grant_channel = None
        self.first_valid = None  # cycle in which the current request was first offered
        self.accept_cycle = None
        self.address_cycle = None
        self.lane = None
        self.answers = []        # (cycle, kind, latency, entry or result)

    @property
    def key(self):
        return (self.dtlb, self.index)


@dataclass
class Lookup:
    grant: int
    channel: int
    lane: int
    slot: tuple
    vpn: int
    ctx: object
    kind: str
    entry: dict = None
    taken: int = None


class Harness:
    def __init__(self, dut, seed, tables=None):
        self.dut = dut
        self.rng = random.Random(seed)
        self.tables = tables or PageTables(seed)
        self.cycle = 0
        self.itlb = [Slot(0, i) for i in range(ITLB_SLOTS)]
        self.dtlb = [Slot(1, i) for i in range(DTLB_SLOTS)]
        self.channel_slot = [None, None, None]
        self.mq = MissQueueView(MISS_QUEUE_DEPTH)
        self.view = TlbView()
        self.walk_pending = []          # [due cycle, index, result]
        self.walk_ready_share = 1.0
        self.walk_delay = (4, 30)
        self.walker_hold = False
        self.announce_expect = None
        self.forward_expect = None
        self.stale_cycles = {}          # cycle: the invalidation taken then, or None for a bump
        self.prev_walk = None
        self.bump_next = None
        self.inval_pending = None
        self.inval_taken_cycle = None
        self.busy_cycles = 0
        self.wakes = 0
        self.wake_log = []
        self.errors = []
        self.counts = {"hit": 0, "queued": 0, "full": 0, "walks": 0, "merge": 0, "stale": 0, "dropped": 0,
                       "bump": 0, "inval": 0, "completion": 0}
        self.max_latency = 0
        self.trace = []
        self.completion_cycles = []
        self.bump_cycles = []
        self.inval_cycles = []
        self.full_cycles = [0, 0, 0]    # cycles in which a channel held two requests
        self.back_to_back = [0, 0, 0]   # requests taken in the cycle after another of the channel
        self.last_take = [None, None, None]
        self.last_grant = [None, None, None]   # (address cycle, take cycle) of each channel's last grant
        self.waiting_cycles = set()            # cycles that began with a request in some channel
        self.epoch_busy_cycles = set()         # cycles in which no bump may take effect
        self.bump_after_results = False        # hold a bump, as the epoch unit does, while a walk result is in flight
        self.grant_cycles = set()
        self.release_pending = False
        self.released_in = None

    # Scenario interface
    def slot(self, dtlb, index):
        return (self.dtlb if dtlb else self.itlb)[index]

    def request(self, dtlb, index, vpn, ctx, force=False, channel=None):
        slot = self.slot(dtlb, index)
        assert slot.state == "idle", f"slot {slot.key} is busy"
        slot.vpn, slot.ctx, slot.force, slot.channel = vpn, ctx, force, channel
        slot.state = "send"
        slot.first_valid = None
        slot.woken = None

    def idle(self):
        return all(s.state == "idle" for s in self.itlb + self.dtlb)

    def fail(self, message):
        self.errors.append(f"cycle {self.cycle}: {message}")
        self.dut._log.error("cycle %d: %s", self.cycle, message)

    async def reset(self, start_clock=True, release_in_step=False):
        """Hold reset for three clock edges. With release_in_step the next step releases it, so
        that a request offered then is offered in the first cycle after the reset."""
        if start_clock:
            cocotb.start_soon(Clock(self.dut.clk_i, 10, unit="ns").start())
        else:
            await FallingEdge(self.dut.clk_i)
        dut = self.dut
        dut.rst_ni.value = 0
        dut.tlb_l2_req_valid_i.value = 0
        dut.tlb_l2_req_i.value = 0
        dut.ptw_l2_walk_ready_i.value = 0
        dut.ptw_l2_walk_valid_i.value = 0
        dut.ptw_l2_walk_resp_i.value = 0
        dut.epoch_bump_valid_i.value = 0
        dut.epoch_bump_i.value = 0
        dut.sdn_inval_valid_i.value = 0
        dut.sdn_inval_i.value = 0
        for _ in range(3):
            await RisingEdge(dut.clk_i)
        if release_in_step:
            self.release_pending = True
            return
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1

    async def run(self, cycles, until=None):
        for _ in range(cycles):
            await self.step()
            if until is not None and until():
                return True
        return until is None

    async def settle(self, limit=3000):
        done = await self.run(limit, until=lambda: self.idle() and not self.walk_pending
                              and self.inval_pending is None and self.mq.open_count() == 0)
        if not done:
            busy = [(s.key, s.state) for s in self.itlb + self.dtlb if s.state != "idle"]
            walks = [(walk.vpn, walk.state, walk.index, sorted(walk.slots)) for walk in self.mq.walks]
            for name in ("tlb_l2_req_valid_i", "l2_tlb_req_ready_o"):
                self.dut._log.info("%s = %s", name, getattr(self.dut, name).value)
            raise AssertionError(f"traffic did not drain: slots {busy} walks {walks} "
                                 f"pending {len(self.walk_pending)} errors {self.errors[:3]}")

    # One clock cycle: drive at the falling edge, sample once settled
    async def step(self):
        dut = self.dut
        await FallingEdge(dut.clk_i)
        self.cycle += 1
        if self.release_pending:
            dut.rst_ni.value = 1
            self.release_pending = False
            self.released_in = self.cycle

        # Channels: itlb slots on channel 0, dtlb slots on channels 1 and 2, woken slots first
        for channel in range(3):
            if self.channel_slot[channel] is None:
                pool = self.itlb if channel == 0 else self.dtlb
                ready = [slot for slot in pool if slot.state == "send" and slot not in self.channel_slot
                         and slot.channel in (None, channel)]
                ready.sort(key=lambda slot: slot.woken is None)
                if ready:
                    self.channel_slot[channel] = ready[0]
        valid = 0
        payload = 0
        for channel, slot in enumerate(self.channel_slot):
            if slot is not None:
                valid |= 1 << channel
                if slot.first_valid is None:
                    slot.first_valid = self.cycle
                word = pack(L2_REQ, {"dtlb": slot.dtlb, "slot": slot.index, "vpn": slot.vpn,
                                         "ctx": slot.ctx, "force_walk": int(slot.force)})
                payload |= word << (channel * REQ_W)
        dut.tlb_l2_req_valid_i.value = valid
        dut.tlb_l2_req_i.value = payload

        # Bump and invalidation
        bump = self.bump_next
        self.bump_next = None
        if bump is not None and self.bump_after_results and self.results_in_flight():
            self.bump_next, bump = bump, None
        dut.epoch_bump_valid_i.value = int(bump is not None)
        dut.epoch_bump_i.value = bump or 0
        dut.sdn_inval_valid_i.value = int(self.inval_pending is not None)
        dut.sdn_inval_i.value = pack(INVAL, self.inval_pending) if self.inval_pending else 0

        # Walker: ready, and one completion a cycle, never with a bump or an invalidation offered
        walk_ready = int(self.rng.random() < self.walk_ready_share and not self.walker_hold)
        dut.ptw_l2_walk_ready_i.value = walk_ready
        completion = None
        if bump is None and self.inval_pending is None and not self.walker_hold:
            due = [item for item in self.walk_pending if item[0] <= self.cycle]
            if due:
                completion = due[0]
                self.walk_pending.remove(completion)
        dut.ptw_l2_walk_valid_i.value = int(completion is not None)
        dut.ptw_l2_walk_resp_i.value = (pack(WALK_RESP, {"index": completion[1], "result": completion[2]})
                                        if completion else 0)

        await ReadOnly()
        self.sample(valid, bump, completion, walk_ready)

    def sample(self, valid, bump, completion, walk_ready):
        dut = self.dut
        ready = int(dut.l2_tlb_req_ready_o.value)
        inval_ready = int(dut.l2_sdn_inval_ready_o.value)
        busy = int(dut.l2_sdn_inval_busy_o.value)
        if int(dut.l2_epoch_busy_o.value):
            self.epoch_busy_cycles.add(self.cycle)
            if bump is not None and self.bump_after_results:
                self.fail("bump offered while the L2 holds a walk result")
        inval_taken = self.inval_pending is not None and inval_ready
        stale = bump is not None or inval_taken
        if stale:
            self.counts["stale"] += 1
            self.stale_cycles[self.cycle] = None if bump is not None else self.inval_pending
        if busy and inval_ready:
            self.fail("invalidation ready while busy")
        self.busy_cycles += busy

        # Wake-ups, seen before this cycle's answers, which the woken slots are not among
        if int(dut.l2_tlb_wake_valid_o.value):
            key = unpack(L2_SLOT, int(dut.l2_tlb_wake_o.value))
            self.check_wake(key)

        # Lookups in their compare cycle
        compare_valid = int(dut.l2_tlb_compare_valid_o.value)
        for lane in range(2):
            if compare_valid >> lane & 1:
                key = unpack(L2_SLOT, field_bits(dut.l2_tlb_compare_o, lane * SLOT_W, SLOT_W))
                self.check_compare(key, lane)

        # Lookup answers, two cycles after their address cycle
        lane_valid = int(dut.l2_tlb_lookup_valid_o.value)
        for lane in range(2):
            if lane_valid >> lane & 1:
                resp = unpack(L2_LOOKUP_RESP, field_bits(dut.l2_tlb_lookup_resp_o, lane * LOOKUP_W, LOOKUP_W))
                self.check_answer(resp, lane)

        # Walk results: announced in the cycle after the completion, given in the cycle after that
        announce_valid = int(dut.l2_tlb_announce_valid_o.value)
        walk_valid = int(dut.l2_tlb_walk_valid_o.value)
        if self.forward_expect is not None:
            entry, result = self.forward_expect
            self.forward_expect = None
            if not walk_valid:
                self.fail("walk result not given in the cycle after its announcement")
            else:
                resp = unpack(L2_WALK_RESP, int(dut.l2_tlb_walk_resp_o.value))
                self.check_forward(resp, entry, result, stale)
        elif walk_valid:
            self.fail("walk result given without an announcement")
        if self.announce_expect is not None:
            entry, result = self.announce_expect
            self.announce_expect = None
            if not announce_valid:
                self.fail("walk completion not announced in the next cycle")
            else:
                masks = unpack(L2_SLOTS, int(dut.l2_tlb_announce_o.value))
                self.check_masks(masks, entry, "announcement")
                self.forward_expect = (entry, result)
        elif announce_valid:
            self.fail("walk result announced without a completion")

        # Completion sent this cycle
        if completion is not None:
            _, index, result = completion
            walk = self.mq.complete(index)
            if walk is None:
                self.fail(f"completion for index {index} with no walk")
            else:
                self.counts["completion"] += 1
                self.completion_cycles.append((self.cycle, walk.vpn, walk.ctx))
                if result["status"] == FaultKind.NONE:
                    self.view.fill(result["entry"])
                self.announce_expect = (walk, result)

        # Walk request handshake
        walk_valid_req = int(dut.l2_ptw_walk_valid_o.value)
        word = int(dut.l2_ptw_walk_req_o.value) if walk_valid_req else None
        req = unpack(WALK_REQ, word) if walk_valid_req else None
        if self.prev_walk is not None:
            if word != self.prev_walk:
                self.fail("walk request changed or dropped before it was taken")
        self.prev_walk = word if (req is not None and not walk_ready) else None
        if req is not None and walk_ready:
            self.take_walk(req)

        # Ready from the held count alone, whatever this cycle's grant, and low in the first cycle
        # after a reset
        for channel in range(3):
            held = self.held(channel)
            if held > CHANNEL_DEPTH:
                self.fail(f"channel {channel} holds {held} requests")
            if bool(ready >> channel & 1) != (held < CHANNEL_DEPTH and self.cycle != self.released_in):
                self.fail(f"channel {channel} ready {ready >> channel & 1} while it holds {held} requests")
            if held == CHANNEL_DEPTH:
                self.full_cycles[channel] += 1
            if held:
                self.waiting_cycles.add(self.cycle)

        # Requests taken into the channel registers this cycle
        for channel in range(3):
            slot = self.channel_slot[channel]
            if slot is not None and ready >> channel & 1:
                if self.last_take[channel] == self.cycle - 1:
                    self.back_to_back[channel] += 1
                self.last_take[channel] = self.cycle
                slot.state = "sent"
                slot.accept_cycle = self.cycle
                slot.address_cycle = None
                slot.grant_channel = channel
                self.channel_slot[channel] = None

        # Clears take effect at the end of the cycle
        if bump is not None:
            self.counts["bump"] += 1
            self.bump_cycles.append((self.cycle, bump))
            self.view.bump(bump)
        if inval_taken:
            self.counts["inval"] += 1
            inval = self.inval_pending
            self.inval_cycles.append((self.cycle, inval))
            self.view.invalidate(inval)
            self.inval_pending = None
            self.inval_taken_cycle = self.cycle

    def results_in_flight(self):
        """A walk result completed in one of the last two cycles is being announced or delivered in this
        one, so l2_epoch_busy is high and the epoch unit holds its bumps."""
        return any(cycle >= self.cycle - 2 for cycle, _, _ in self.completion_cycles[-2:])

    def idle_cycles(self, start, stop):
        """Cycles in [start, stop) that began with a request waiting and granted none, which only a
        hold cycle with two-probe requests waiting does."""
        return [cycle for cycle in range(start, min(stop, self.cycle)) if cycle in self.waiting_cycles
                and cycle not in self.grant_cycles]

    def held(self, channel):
        """Requests in the channel register at the start of this cycle: taken in an earlier cycle and
        not yet granted. A grant shows in the cycle after it, on the compare outputs, which this
        cycle's sample has already read."""
        return sum(1 for slot in self.itlb + self.dtlb
                   if slot.state == "sent" and slot.grant_channel == channel and slot.address_cycle is None
                   and slot.accept_cycle < self.cycle)

    def check_compare(self, key, lane):
        slot = self.slot(key["dtlb"], key["slot"])
        if slot.state != "sent" or slot.address_cycle is not None:
            self.fail(f"slot {slot.key} compared in state {slot.state}")
            return
        if not 2 <= self.cycle - slot.accept_cycle <= GRANT_BOUND + 1:
            self.fail(f"slot {slot.key} compared {self.cycle - slot.accept_cycle} cycles after it was taken")
        slot.address_cycle = self.cycle - 1
        slot.lane = lane
        self.grant_cycles.add(slot.address_cycle)

        # Each channel grants in the order it took, its oldest request within three cycles
        oldest = slot.accept_cycle + 1
        last = self.last_grant[slot.grant_channel]
        if last is not None and last[1] <= slot.accept_cycle:
            oldest = max(oldest, last[0] + 1)
        elif last is not None:
            self.fail(f"channel {slot.grant_channel} granted slot {slot.key}, taken in {slot.accept_cycle}, "
                      f"after a request taken in {last[1]}")
        if slot.address_cycle - oldest > OLDEST_BOUND:
            self.fail(f"slot {slot.key} granted {slot.address_cycle - oldest} cycles after it became the oldest "
                      f"of channel {slot.grant_channel}")
        self.last_grant[slot.grant_channel] = (slot.address_cycle, slot.accept_cycle)

    def check_masks(self, masks, walk, what):
        itlb = {(0, i) for i in range(ITLB_SLOTS) if masks["itlb_slots"] >> i & 1}
        dtlb = {(1, i) for i in range(DTLB_SLOTS) if masks["dtlb_slots"] >> i & 1}
        if itlb | dtlb != walk.slots:
            self.fail(f"{what} masks {sorted(itlb | dtlb)} expected {sorted(walk.slots)}")

    def check_wake(self, key):
        slot = self.slot(key["dtlb"], key["slot"])
        self.wakes += 1
        self.wake_log.append((self.cycle, slot.key))
        if slot.state != "parked":
            self.fail(f"slot {slot.key} woken in state {slot.state}")
            return
        problem = self.mq.wake(slot.key)
        if problem is not None:
            self.fail(f"wake-up of slot {slot.key}: {problem}")
        slot.state = "send"
        slot.first_valid = None
        slot.woken = self.cycle

    def check_answer(self, resp, lane=0):
        slot = self.slot(resp["dtlb"], resp["slot"])
        if slot.state != "sent" or slot.address_cycle is None:
            self.fail(f"answer for slot {slot.key} in state {slot.state} before its compare cycle")
            return
        if slot.address_cycle != self.cycle - 2 or slot.lane != lane:
            self.fail(f"slot {slot.key} answered on lane {lane} {self.cycle - slot.address_cycle} cycles "
                      f"after its address cycle, compared on lane {slot.lane}")
        latency = self.cycle - slot.first_valid
        stale = any(cycle in self.stale_cycles and (self.stale_cycles[cycle] is None
                                                    or inval_covers_context(slot.ctx, self.stale_cycles[cycle]))
                    for cycle in range(self.cycle - 2, self.cycle + 1))
        status = resp["status"]
        kind = {L2Status.HIT: "hit", L2Status.QUEUED: "queued", L2Status.REFUSED: "full",
                L2Status.STALE: "dropped"}.get(status, "bad")
        self.trace.append(Lookup(slot.address_cycle, slot.grant_channel, lane, slot.key, slot.vpn,
                                 slot.ctx, kind, resp["entry"] if kind == "hit" else None, slot.accept_cycle))
        if slot.woken is not None and self.cycle - slot.woken > WAKE_BOUND:
            self.fail(f"woken slot {slot.key} answered {self.cycle - slot.woken} cycles after its wake-up")
        if stale != (status == L2Status.STALE):
            self.fail(f"slot {slot.key} answered {kind} with a bump or covering invalidation "
                      f"{'in' if stale else 'outside'} its three cycles")
        slot.woken = None
        if status == L2Status.STALE:
            self.counts["dropped"] += 1
            self.mq.pass_on(slot.key)
            slot.state = "send"
            slot.first_valid = None
            return
        if status == L2Status.HIT:
            entry = resp["entry"]
            self.counts["hit"] += 1
            self.max_latency = max(self.max_latency, latency)
            if slot.force:
                self.fail(f"force-walk request of slot {slot.key} hit")
            if not entry_matches(entry, slot.vpn, slot.ctx):
                self.fail(f"slot {slot.key} hit an entry that does not match vpn {slot.vpn:#x}")
            elif self.view.check_hit(entry, slot.vpn, slot.ctx) is not None:
                self.fail(f"slot {slot.key} hit an entry that is not valid: {entry}")
            self.mq.pass_on(slot.key)
            slot.answers.append((self.cycle, "hit", latency, entry))
            slot.state = "idle"
        elif status == L2Status.QUEUED:
            self.counts["queued"] += 1
            try:
                _, joined = self.mq.miss(slot.vpn, slot.ctx, slot.key)
            except ValueError as error:
                self.fail(f"slot {slot.key} queued: {error}")
                joined = False
                self.mq.walks.append(QueuedWalk((slot.vpn, slot.ctx), slot.vpn, slot.ctx, {slot.key}))
            if joined:
                self.counts["merge"] += 1
            slot.answers.append((self.cycle, "queued", latency, None))
            slot.state = "waiting"
        elif status == L2Status.REFUSED:
            self.counts["full"] += 1
            reason = self.mq.may_refuse(slot.vpn, slot.ctx, slot.key)
            if reason is not None:
                self.fail(f"slot {slot.key} refused although {reason}")
            self.mq.refuse(slot.key)
            slot.answers.append((self.cycle, "full", latency, None))
            slot.state = "parked"
        else:
            self.fail(f"slot {slot.key} answered with status {status}")

    def take_walk(self, req):
        ctx = Context(**req["ctx"])
        walk, problem = self.mq.start(req["vpn"], ctx, req["index"])
        if problem is not None:
            self.fail(f"walk request for vpn {req['vpn']:#x}: {problem}")
        if walk is None:
            return
        self.counts["walks"] += 1
        result = self.tables.walk(req["vpn"], ctx)
        due = self.cycle + self.rng.randint(*self.walk_delay)
        self.walk_pending.append([due, req["index"], result])
        self.walk_pending.sort(key=lambda item: item[0])

    def check_forward(self, resp, entry, result, stale):
        self.check_masks(resp, entry, "completion")
        if pack(WALK_RESULT, resp["result"]) != pack(WALK_RESULT, result):
            self.fail("completion result differs from the walker's")
        self.mq.forwarded(entry)
        for key in entry.slots:
            slot = self.slot(*key)
            if slot.state != "waiting":
                self.fail(f"completion for slot {key} in state {slot.state}")
                continue
            if stale:
                slot.state = "send"
                slot.first_valid = None
            else:
                slot.answers.append((self.cycle, "walk", None, result))
                slot.state = "idle"

    def summary(self):
        self.dut._log.info("cycles %d counts %s max hit latency %d", self.cycle, self.counts,
                           self.max_latency)
        assert not self.errors, f"{len(self.errors)} errors, first: {self.errors[0]}"


def vpn_in_set(rng, set_small, set_large=None):
    """A page number whose 4 KiB probe reads set_small and, if given, whose 64 KiB probe reads set_large."""
    high = rng.randrange(1 << 10) << 12
    if set_large is None:
        return high | (rng.randrange(16) << 8) | set_small
    # vpn[7:0] = set_small and vpn[11:4] = set_large must agree on vpn[7:4]
    assert (set_small >> 4) == (set_large & 0xF)
    return high | (set_large << 4) | (set_small & 0xF)


async def fill_pages(h, pages, dtlb=1):
    """Miss on each (vpn, ctx) one at a time and wait for the walk, so the L2 holds the entries."""
    for vpn, ctx in pages:
        h.request(dtlb, 0, vpn, ctx)
        await h.settle()
    await h.run(20)


# Tests
@cocotb.test()
async def hit_latency_three_channels(dut):
    """4 KiB, 64 KiB and superpage hits, all three channels in one cycle, both probes each: two answer
    within the target and the third, which needs the fifth and sixth probes, in t+5."""
    h = Harness(dut, 11)
    await h.reset()
    ctx = CONTEXTS[0]
    rng = random.Random(3)
    for kind in (PageSize.SIZE_4K, PageSize.SIZE_64K, PageSize.SIZE_2M):
        pages = []
        targets = []
        for channel in range(3):
            set_small = 0x10 * (channel + 1) + (5 if kind == PageSize.SIZE_4K else 6) + (0 if kind != PageSize.SIZE_2M else 2)
            set_large = (set_small >> 4) | (0x30 + 0x40 * channel)
            vpn = vpn_in_set(rng, set_small, set_large)
            # A 64 KiB entry in the 64 KiB probe set, so every lookup needs both ports
            large_vpn = (rng.randrange(1 << 10) << 12) | (set_large << 4)
            h.tables.force_size(ctx, large_vpn, PageSize.SIZE_64K, PageSize.SIZE_64K)
            pages.append((large_vpn, ctx))
            h.tables.force_size(ctx, vpn, kind, kind)
            pages.append((vpn, ctx))
            targets.append(vpn)
        await fill_pages(h, pages)
        start_hits = h.counts["hit"]
        h.request(0, 1, targets[0], ctx)
        h.request(1, 1, targets[1], ctx)
        h.request(1, 2, targets[2], ctx)
        await h.settle()
        results = [h.slot(0, 1).answers[-1], h.slot(1, 1).answers[-1], h.slot(1, 2).answers[-1]]
        for answer in results:
            assert answer[1] == "hit", f"size {kind}: expected an L2 hit, got {answer[1]}"
            assert answer[2] <= PROBE_BOUND_LATENCY, f"size {kind}: hit after {answer[2]} cycles"
        latencies = sorted(answer[2] for answer in results)
        assert latencies[1] <= HIT_LATENCY, f"size {kind}: hit latencies {latencies}"
        assert h.counts["hit"] - start_hits == 3
        dut._log.info("size %d hit latencies %s", kind, [a[2] for a in results])
    h.summary()


@cocotb.test()
async def hit_latency_queue_full(dut):
    """With eight walks held, a new miss is refused and parked, and hits still answer within the target."""
    h = Harness(dut, 12)
    await h.reset()
    ctx = CONTEXTS[1]
    rng = random.Random(5)
    hits = []
    for size in (PageSize.SIZE_4K, PageSize.SIZE_64K, PageSize.SIZE_1G):
        vpn = (rng.randrange(1 << 20) << 18) | rng.randrange(1 << 12)
        h.tables.force_size(ctx, vpn, size, size)
        hits.append(vpn)
    await fill_pages(h, [(vpn, ctx) for vpn in hits])

    # Eight distinct misses that the walker does not take yet
    h.walker_hold = True
    for index in range(8):
        vpn = 0x4000000 + index * 0x1000 + 0x7
        h.tables.force_size(ctx, vpn, PageSize.SIZE_4K, PageSize.SIZE_4K)
        h.request(1, index, vpn, ctx)
    await h.run(20)
    assert h.mq.open_count() == 8, f"{h.mq.open_count()} walks open"
    assert all(h.slot(1, i).state == "waiting" for i in range(8))

    # A ninth miss is refused and parked
    h.request(0, 0, 0x5000000, ctx)
    await h.run(6)
    assert h.slot(0, 0).answers[-1][1] == "full"
    assert h.slot(0, 0).state == "parked"

    # Hits still answer on time
    for hit_index, vpn in enumerate(hits):
        h.request(0, 1 + hit_index, vpn, ctx)
    await h.run(12)
    for hit_index in range(len(hits)):
        answer = h.slot(0, 1 + hit_index).answers[-1]
        assert answer[1] == "hit", f"expected a hit with the queue full, got {answer[1]}"
        assert answer[2] <= HIT_LATENCY, f"hit after {answer[2]} cycles with the queue full"
    assert h.slot(0, 0).state == "parked"

    # Walks complete, a freed entry is kept for the refused slot, and the slot resends when woken
    h.walker_hold = False
    h.walk_delay = (5, 20)
    await h.settle()
    assert h.wakes > 0
    assert h.slot(0, 0).answers[-1][1] == "walk"
    h.summary()


@cocotb.test()
async def merge_onto_walk(dut):
    """Misses on one page and context join one walk; a different context gets its own walk."""
    h = Harness(dut, 13)
    await h.reset()
    h.walk_delay = (20, 20)
    vpn = 0x123456
    h.tables.force_size(CONTEXTS[0], vpn, PageSize.SIZE_4K, PageSize.SIZE_4K)
    h.request(1, 0, vpn, CONTEXTS[0])
    h.request(1, 1, vpn, CONTEXTS[0])
    h.request(0, 0, vpn, CONTEXTS[0])
    await h.run(8)
    h.request(1, 2, vpn, CONTEXTS[0])
    h.request(1, 3, vpn, CONTEXTS[2])
    await h.settle()
    assert h.counts["walks"] == 2, f"{h.counts['walks']} walks for two contexts"
    assert h.counts["merge"] == 3, f"{h.counts['merge']} merges"
    for key in ((1, 0), (1, 1), (0, 0), (1, 2), (1, 3)):
        assert h.slot(*key).answers[-1][1] == "walk"
    h.summary()


def random_inval(rng, ctx, vpn):
    kind = rng.randrange(6)
    inval = {"virt": ctx.virt, "g_stage": 0, "addr_valid": 0, "vpn": 0, "asid_valid": 0, "asid": 0,
             "vmid_valid": 0, "vmid": 0}
    if kind == 0:
        pass
    elif kind == 1:
        inval.update(asid_valid=1, asid=ctx.asid, vmid_valid=ctx.virt, vmid=ctx.vmid)
    elif kind == 2:
        inval.update(addr_valid=1, vpn=vpn, vmid_valid=ctx.virt, vmid=ctx.vmid)
    elif kind == 3:
        inval.update(addr_valid=1, vpn=vpn, asid_valid=1, asid=ctx.asid)
    elif kind == 4:
        inval.update(g_stage=1, virt=0, vmid_valid=1, vmid=ctx.vmid)
    else:
        inval.update(virt=1, vmid_valid=1, vmid=ctx.vmid)
    return inval


@cocotb.test()
async def random_traffic(dut):
    """Random lookups on a small page pool with walker delays, bumps and invalidations, checked against the model."""
    h = Harness(dut, 21)
    await h.reset()
    rng = random.Random(21)
    pool = []
    for _ in range(48):
        ctx = rng.choice(CONTEXTS)
        vpn = rng.randrange(1 << 16) | (rng.randrange(4) << 30)
        pool.append((vpn, ctx))
    h.walk_ready_share = 0.7
    h.walk_delay = (3, 40)
    for _ in range(10000):
        for slot in h.itlb + h.dtlb:
            if slot.state == "idle" and rng.random() < 0.3:
                vpn, ctx = rng.choice(pool)
                if rng.random() < 0.2:
                    vpn = vpn ^ rng.randrange(16)
                h.request(slot.dtlb, slot.index, vpn, ctx, force=rng.random() < 0.05)
        if rng.random() < 0.004:
            h.bump_next = rng.choice([1, 2, 3])
        if h.inval_pending is None and rng.random() < 0.004:
            vpn, ctx = rng.choice(pool)
            h.inval_pending = random_inval(rng, ctx, vpn)
        await h.step()
    await h.settle()
    h.dut._log.info("random traffic counts %s", h.counts)
    assert h.counts["hit"] > 500, f"only {h.counts['hit']} hits"
    assert h.counts["merge"] > 0 and h.counts["bump"] > 0 and h.counts["inval"] > 0
    h.summary()


@cocotb.test()
async def sweep_blocks_covered_hits(dut):
    """An ASID fence sweeps every set with busy high, covered entries never hit meanwhile, others still do."""
    h = Harness(dut, 31)
    await h.reset()
    rng = random.Random(31)
    covered_ctx, other_ctx = CONTEXTS[0], CONTEXTS[2]
    pages = []
    for index in range(12):
        ctx = covered_ctx if index % 2 == 0 else other_ctx
        vpn = (index << 12) | rng.randrange(256)
        h.tables.force_size(ctx, vpn, PageSize.SIZE_4K, PageSize.SIZE_4K)
        pages.append((vpn, ctx))
    h.tables.fault_share = 0.0
    await fill_pages(h, pages)
    covered = [p for p in pages if p[1] is covered_ctx]
    others = [p for p in pages if p[1] is other_ctx]
    h.inval_pending = {"virt": 0, "g_stage": 0, "addr_valid": 0, "vpn": 0, "asid_valid": 1,
                       "asid": covered_ctx.asid, "vmid_valid": 0, "vmid": 0}
    await h.run(2)
    assert h.inval_pending is None
    start = h.busy_cycles
    # Keep looking up while the sweep runs
    for round_index in range(10):
        vpn, ctx = covered[round_index % len(covered)]
        h.request(1, 0, vpn, ctx)
        vpn, ctx = others[round_index % len(others)]
        h.request(0, 0, vpn, ctx)
        await h.settle()
    await h.run(200, until=lambda: not int(dut.l2_sdn_inval_busy_o.value))
    busy = h.busy_cycles - start
    assert busy >= 128, f"sweep busy for only {busy} cycles"
    for vpn, ctx in others:
        h.request(0, 1, vpn, ctx)
        await h.settle()
        assert h.slot(0, 1).answers[-1][1] == "hit", "an entry the fence does not cover was lost"
    h.summary()


@cocotb.test()
async def address_fence_fragments(dut):
    """A 2 MiB stage-1 leaf cached as 4 KiB fragments: an address fence clears every fragment."""
    h = Harness(dut, 41)
    await h.reset()
    ctx = CONTEXTS[0]
    base = 0x40000
    h.tables.force_size(ctx, base, PageSize.SIZE_4K, PageSize.SIZE_2M)
    h.tables.fault_share = 0.0
    fragments = [base + 0x3, base + 0x85, base + 0x1F0]
    await fill_pages(h, [(vpn, ctx) for vpn in fragments])
    for vpn in fragments:
        h.request(1, 3, vpn, ctx)
        await h.settle()
        assert h.slot(1, 3).answers[-1][1] == "hit"
    h.inval_pending = {"virt": 0, "g_stage": 0, "addr_valid": 1, "vpn": base + 0x3, "asid_valid": 0,
                       "asid": 0, "vmid_valid": 0, "vmid": 0}
    await h.run(2)
    await h.run(400, until=lambda: not int(dut.l2_sdn_inval_busy_o.value))
    assert h.busy_cycles >= 128, "address fence with fragments cached did not sweep"
    h.walk_delay = (200, 200)
    for vpn in fragments:
        h.request(1, 3, vpn, ctx)
        await h.run(4)
        assert h.slot(1, 3).answers[-1][1] == "queued", f"fragment {vpn:#x} still hit after the fence"
        await h.settle()
    h.summary()


@cocotb.test()
async def address_fence_probe(dut):
    """With no fragments cached, an address fence probes two sets in a few cycles and clears only its page."""
    h = Harness(dut, 51)
    await h.reset()
    ctx = CONTEXTS[0]
    h.tables.fault_share = 0.0
    small = 0x12345
    large = 0x2A3B7
    other = 0x12346
    h.tables.force_size(ctx, small, PageSize.SIZE_4K, PageSize.SIZE_4K)
    h.tables.force_size(ctx, large, PageSize.SIZE_64K, PageSize.SIZE_64K)
    h.tables.force_size(ctx, other, PageSize.SIZE_4K, PageSize.SIZE_4K)
    await fill_pages(h, [(small, ctx), (large, ctx), (other, ctx)])
    for vpn in (small, large):
        h.inval_pending = {"virt": 0, "g_stage": 0, "addr_valid": 1, "vpn": vpn, "asid_valid": 0,
                           "asid": 0, "vmid_valid": 0, "vmid": 0}
        start = h.busy_cycles
        await h.run(12)
        assert h.inval_pending is None
        assert 0 < h.busy_cycles - start <= 4, f"probe busy for {h.busy_cycles - start} cycles"
    h.walk_delay = (100, 100)
    for vpn, expected in ((small, "queued"), (large ^ 0x5, "queued"), (other, "hit")):
        h.request(1, 4, vpn, ctx)
        await h.run(4)
        assert h.slot(1, 4).answers[-1][1] == expected, f"vpn {vpn:#x}: {h.slot(1, 4).answers[-1][1]}"
        await h.settle()
    h.summary()


@cocotb.test()
async def bump_clears_owner_and_requester(dut):
    """A bump clears every entry owned or requested by the enclave in the same cycle, others keep hitting."""
    h = Harness(dut, 61)
    await h.reset()
    h.tables.fault_share = 0.0
    pages = []
    for index, ctx in enumerate((CONTEXTS[0], CONTEXTS[1], CONTEXTS[4], CONTEXTS[3])):
        for size in (PageSize.SIZE_4K, PageSize.SIZE_2M):
            vpn = (index << 20) | (size << 14) | 0x21
            h.tables.force_size(ctx, vpn, size, size)
            pages.append((vpn, ctx))
    await fill_pages(h, pages)
    enclave = 3
    entries = [h.tables.walk(vpn, ctx)["entry"] for vpn, ctx in pages]
    assert any(e["owner"] == enclave and e["enclave"] != enclave for e in entries), "no foreign page owned"
    assert any(e["enclave"] == enclave for e in entries)
    h.bump_next = enclave
    await h.run(1)
    h.walk_delay = (100, 100)
    for vpn, ctx in pages:
        entry = h.tables.walk(vpn, ctx)["entry"]
        expected = "queued" if bump_covers_entry(entry, enclave) else "hit"
        h.request(0, 2, vpn, ctx)
        await h.run(4)
        assert h.slot(0, 2).answers[-1][1] == expected, f"vpn {vpn:#x} enclave {ctx['enclave']} owner {entry['owner']}"
        await h.settle()
    h.summary()


@cocotb.test()
async def fill_beside_lone_lookups(dut):
    """A fill takes the port that a stream of one-probe lookups leaves free, and no lookup waits for it."""
    h = Harness(dut, 71)
    await h.reset()
    ctx = CONTEXTS[0]
    h.tables.fault_share = 0.0

    # Hit pages in sets 0x40 to 0x43, the miss in set 0x25, no 64 KiB entries
    pages = []
    for index in range(4):
        vpn = ((index + 1) << 12) | 0x40 | index
        h.tables.force_size(ctx, vpn, PageSize.SIZE_4K, PageSize.SIZE_4K)
        pages.append(vpn)
    miss = (0x9 << 12) | 0x25
    h.tables.force_size(ctx, miss, PageSize.SIZE_4K, PageSize.SIZE_4K)
    await fill_pages(h, [(vpn, ctx) for vpn in pages], dtlb=0)

    # Channel 0 alone: an ITLB slot always waits to send, so a request is valid every cycle.
    # The missed page is asked for again 16 cycles after its walk answered, still inside
    # the stream, so its fill must have taken the free port beside the lookups. 16 cycles
    # is the refill interval of the walk throughput target.
    h.walk_delay = (6, 6)
    h.request(0, 0, miss, ctx)
    turn = 0
    stream = 60
    again = None
    for cycle in range(stream):
        miss_slot = h.slot(0, 0)
        if again is None and miss_slot.state == "idle":
            assert miss_slot.answers[-1][1] == "walk", "the miss was not answered by its walk"
            again = cycle + 16
            assert again < stream - 4, f"the walk answered only in stream cycle {cycle}"
        if cycle == again:
            h.request(0, 0, miss, ctx)
        for slot in h.itlb[1:]:
            if slot.state == "idle":
                h.request(0, slot.index, pages[turn % len(pages)], ctx)
                turn += 1
        await h.step()
    assert again is not None, "the miss was not answered within the stream"
    refill = h.slot(0, 0).answers[-1]
    assert refill[1] == "hit", f"the filled page answered {refill[1]} beside the lookups"

    # A lone one-probe lookup is granted in the cycle after it is offered and answered two cycles later
    hits = [answer for slot in h.itlb for answer in slot.answers if answer[1] == "hit"]
    assert len(hits) > 30, f"only {len(hits)} hits"
    late = [(cycle, latency) for cycle, _, latency, _ in hits if latency != LONE_LATENCY]
    assert not late, f"lookups held beside the fill, (cycle, latency): {late[:4]}"
    await h.settle()
    h.summary()


# Cycle-exact superpage hazards
class Streams:
    """Keeps chosen channels asking every cycle, each cycling through its own list of pages."""

    def __init__(self, h):
        self.h = h
        self.plans = {}
        self.turns = {}

    def add(self, channel, pages, start, stop):
        self.plans[channel] = (pages, start, stop)
        self.turns[channel] = 0

    def feed(self):
        upcoming = self.h.cycle + 1
        for channel, (pages, start, stop) in self.plans.items():
            if not start <= upcoming < stop:
                continue
            pool = self.h.itlb if channel == 0 else self.h.dtlb
            if any(slot.state == "send" and slot.channel == channel for slot in pool):
                continue
            idle = [slot for slot in pool if slot.state == "idle"]
            if not idle:
                continue
            vpn, ctx = pages[self.turns[channel] % len(pages)]
            self.turns[channel] += 1
            self.h.request(idle[0].dtlb, idle[0].index, vpn, ctx, channel=channel)

    async def run_until(self, cycle, before_step=None):
        while self.h.cycle < cycle:
            self.feed()
            if before_step is not None:
                before_step(self.h.cycle + 1)
            await self.h.step()


async def walk_due_at(h, vpn, ctx, cycle):
    """Wait until the walk of (vpn, ctx) is taken, then make it complete in the given cycle."""
    for _ in range(50):
        for item in h.walk_pending:
            walk = next((queued for queued in h.mq.walks
                         if queued.index == item[1] and queued.state == "walking"), None)
            if walk is not None and walk.key == (vpn, ctx):
                item[0] = cycle
                h.walk_pending.sort(key=lambda pending: pending[0])
                return
        await h.step()
    raise AssertionError(f"the walk of vpn {vpn:#x} was not taken")


SUPER_SIZES = (PageSize.SIZE_2M, PageSize.SIZE_1G, PageSize.SIZE_512G)


def super_vpn(rng, size, taken=()):
    """A page number in a superpage of the given size that no page of taken shares."""
    while True:
        vpn = rng.randrange(1 << 38)
        if all(vpn // SIZE_PAGES[other_size] != other // SIZE_PAGES[other_size]
               and vpn // SIZE_PAGES[size] != other // SIZE_PAGES[size]
               for other, other_size in taken):
            return vpn


def same_page(item, vpn, ctx, size):
    return item.ctx == ctx and item.vpn // SIZE_PAGES[size] == vpn // SIZE_PAGES[size]


def page_lookups(h, vpn, ctx, size, start=0, stop=None, kinds=("hit", "queued", "full")):
    """Answered lookups of one page, in grant order, granted in [start, stop)."""
    return sorted((item for item in h.trace
                   if same_page(item, vpn, ctx, size) and item.kind in kinds and item.grant >= start
                   and (stop is None or item.grant < stop)), key=lambda item: (item.grant, item.lane))


def entry_key(entry):
    return pack(TLB_ENTRY, entry)


async def fill_batch(h, pages):
    """Miss on up to twelve pages at once from every slot and wait for the walks."""
    slots = [(0, index) for index in range(ITLB_SLOTS)] + [(1, index) for index in range(DTLB_SLOTS)]
    for start in range(0, len(pages), len(slots)):
        for (dtlb, index), (vpn, ctx) in zip(slots, pages[start:start + len(slots)]):
            h.request(dtlb, index, vpn, ctx)
        await h.settle()


async def probe(h, pages):
    """Look every page up once, two channels at a time, and return the pages that missed. A miss
    walks and refills its page unless the tables answer every walk with a fault."""
    missed = []
    for start in range(0, len(pages), 2):
        batch = pages[start:start + 2]
        mark = len(h.trace)
        for lane_index, (vpn, ctx) in enumerate(batch):
            h.request(1, lane_index, vpn, ctx, channel=1 + lane_index)
        await h.settle()
        for vpn, ctx in batch:
            answers = [item for item in h.trace[mark:] if item.vpn == vpn and item.ctx == ctx
                       and item.kind != "dropped"]
            if not answers or answers[-1].kind != "hit":
                missed.append((vpn, ctx))
    return missed


def watched_switch(items, old, new):
    """Grant cycles of the last answer of kind old and the first of kind new after it."""
    first_new = next((index for index, item in enumerate(items) if new(item)), None)
    if first_new is None:
        return None, None
    earlier = [item.grant for item in items[:first_new] if old(item)]
    return (max(earlier) if earlier else None), items[first_new].grant


def lanes_at(items, cycle):
    return {(item.channel, item.lane) for item in items if item.grant == cycle}


# Watched page on these channels, and a resident filler page on the others, so that the
# watched lookups take each channel and each lane in turn. Channel 2 takes lane 1 only
# when all three channels ask at once.
RACE_CONFIGS = (((0,), ()), ((1,), ()), ((2,), ()), ((0,), (2,)), ((1,), (0,)), ((1,), (2,)),
                ((0, 2), ()), ((0, 1), ()), ((1, 2), ()), ((0, 1, 2), ()))
ALL_SIDES = {(channel, lane) for channel in range(3) for lane in range(2)}


async def resident_fillers(h, rng, contexts, taken):
    fillers = []
    for ctx in contexts:
        vpn = super_vpn(rng, PageSize.SIZE_2M, taken)
        taken.append((vpn, PageSize.SIZE_2M))
        h.tables.force_size(ctx, vpn, PageSize.SIZE_2M, PageSize.SIZE_2M)
        fillers.append((vpn, ctx))
    await fill_batch(h, fillers)
    return fillers


async def complete_at(h, vpn, ctx, lead, force=False):
    """Send a miss of (vpn, ctx) and make its walk complete in the returned cycle, late enough for
    streams that start lead cycles before it."""
    h.walk_delay = (1000, 1000)
    h.request(1, 7, vpn, ctx, force=force)
    await h.run(2)
    completion = h.cycle + lead + 6
    await walk_due_at(h, vpn, ctx, completion)
    h.walk_delay = (20, 20)
    return completion


@cocotb.test()
async def superpage_fill_meets_lookup(dut):
    """A superpage fill lands while its page is looked up every cycle, on each channel and lane."""
    h = Harness(dut, 111)
    await h.reset()
    h.tables.fault_share = 0.0
    rng = random.Random(111)
    contexts = (CONTEXTS[0], CONTEXTS[1], CONTEXTS[3])
    taken = []
    fillers = await resident_fillers(h, rng, contexts, taken)

    sides = set()
    offsets = []
    late_misses = []
    splits = []
    for round_index, ((watched, others), size) in enumerate(
            (config, size) for config in RACE_CONFIGS for size in SUPER_SIZES):
        ctx = contexts[round_index % len(contexts)]
        lead = 1 + round_index % 2
        vpn = super_vpn(rng, size, taken)
        taken.append((vpn, size))
        h.tables.force_size(ctx, vpn, size, size)
        completion = await complete_at(h, vpn, ctx, lead)

        # Offers from lead cycles before the one addressed in the write cycle to 8 after it
        streams = Streams(h)
        write = completion + SUPER_WRITE_AFTER_COMPLETION
        start, stop = write - 1 - lead, write + 7
        for channel in watched:
            streams.add(channel, [(vpn, ctx), (vpn ^ 0x5, ctx)], start, stop)
        for channel in others:
            streams.add(channel, [fillers[round_index % len(fillers)]], start, stop)
        await streams.run_until(stop + 2)
        await h.settle()

        # The miss-to-hit switch must fall between two consecutive grant cycles
        items = page_lookups(h, vpn, ctx, size, start, stop)
        last_miss, first_hit = watched_switch(items, lambda item: item.kind != "hit",
                                              lambda item: item.kind == "hit")
        label = f"round {round_index} size {size} channels {watched}+{others}"
        assert first_hit is not None, f"{label}: the fill never became visible in the stream"
        assert last_miss is not None, f"{label}: no lookup was granted before the fill landed"
        if last_miss == first_hit:
            splits.append(label)
        assert first_hit - last_miss <= 1, (
            f"{label}: lookups missing at {last_miss - completion:+d} and hitting at "
            f"{first_hit - completion:+d} leave the switch between them unwatched")
        sides |= lanes_at(items, last_miss) | lanes_at(items, first_hit)
        offsets.append(first_hit - completion)
        late_misses += [f"{label} grant {item.grant - completion:+d}" for item in items
                        if item.grant > first_hit and item.kind != "hit"]

    dut._log.info("first hit, cycles after the completion: %s", sorted(set(offsets)))
    dut._log.info("(channel, lane) on either side of the switch: %s", sorted(sides))
    if splits:
        dut._log.warning("lanes of one cycle disagreed on the switch: %s", splits)
    if late_misses:
        dut._log.warning("misses after the fill was visible: %s", late_misses)
    assert sides == ALL_SIDES, f"(channel, lane) never at the switch: {sorted(ALL_SIDES - sides)}"
    h.summary()


@cocotb.test()
async def superpage_overwrite_in_flight(dut):
    """A fill that overwrites an entry of the same page and context lands while the page is looked up every cycle."""
    h = Harness(dut, 131)
    await h.reset()
    h.tables.fault_share = 0.0
    rng = random.Random(131)
    contexts = (CONTEXTS[1], CONTEXTS[0], CONTEXTS[4])
    taken = []
    fillers = await resident_fillers(h, rng, contexts, taken)

    sides = set()
    for round_index, ((watched, others), size) in enumerate(
            (config, size) for config in RACE_CONFIGS for size in SUPER_SIZES):
        ctx = contexts[round_index % len(contexts)]
        lead = 1 + round_index % 2
        vpn = super_vpn(rng, size, taken)
        taken.append((vpn, size))
        h.tables.force_size(ctx, vpn, size, size)
        await fill_batch(h, [(vpn, ctx)])
        old = entry_key(h.tables.walk(vpn, ctx)["entry"])

        # The page is remapped and a force-walk request fetches the new translation
        h.tables.remap(ctx, vpn)
        new = entry_key(h.tables.walk(vpn, ctx)["entry"])
        assert old != new
        completion = await complete_at(h, vpn, ctx, lead, force=True)

        streams = Streams(h)
        start, stop = completion - lead, completion + 8
        for channel in watched:
            streams.add(channel, [(vpn, ctx)], start, stop)
        for channel in others:
            streams.add(channel, [fillers[round_index % len(fillers)]], start, stop)
        await streams.run_until(stop + 2)
        await h.settle()

        label = f"round {round_index} size {size} channels {watched}+{others}"
        items = page_lookups(h, vpn, ctx, size, start, stop, kinds=("hit",))
        keys = [entry_key(item.entry) for item in items]
        assert set(keys) <= {old, new}, f"{label}: a hit returned neither translation"
        last_old, first_new = watched_switch(items, lambda item: entry_key(item.entry) == old,
                                             lambda item: entry_key(item.entry) == new)
        assert first_new is not None, f"{label}: the new translation never appeared in the stream"
        assert last_old is not None, f"{label}: no lookup hit the old translation before the fill"
        stale = [item.grant - completion for item in items
                 if item.grant >= first_new and entry_key(item.entry) == old]
        assert not stale, (f"{label}: the overwritten translation hit at {stale} after the new one "
                           f"at {first_new - completion:+d}")
        assert first_new - last_old <= 1, (
            f"{label}: old at {last_old - completion:+d} and new at {first_new - completion:+d} "
            f"leave the switch unwatched")
        sides |= lanes_at(items, last_old) | lanes_at(items, first_new)

        # Once settled the page answers with the new translation only
        h.request(0, 3, vpn, ctx)
        await h.settle()
        answer = h.slot(0, 3).answers[-1]
        assert answer[1] == "hit" and entry_key(answer[3]) == new, f"{label}: settled answer {answer[1]}"

    dut._log.info("(channel, lane) on either side of the overwrite: %s", sorted(sides))
    assert sides == ALL_SIDES, f"(channel, lane) never at the overwrite: {sorted(ALL_SIDES - sides)}"
    h.summary()


@cocotb.test()
async def refetch_global_change(dut):
    """A remapped page whose global bit changed replaces the entry that the lookup hit, in either array, and leaves no second match."""
    h = Harness(dut, 141)
    await h.reset()
    h.tables.fault_share = 0.0
    rng = random.Random(141)
    taken = []
    wrong = []
    sizes = (PageSize.SIZE_4K, PageSize.SIZE_64K) + SUPER_SIZES
    for size, ctx, cached_global in ((size, ctx, cached_global) for size in sizes
                                     for ctx in (CONTEXTS[0], CONTEXTS[1]) for cached_global in (0, 1)):
        vpn = super_vpn(rng, size, taken)
        taken.append((vpn, size))
        h.tables.force_size(ctx, vpn, size, size)
        if h.tables.walk(vpn, ctx)["entry"]["is_global"] != cached_global:
            h.tables.invert_global(ctx, vpn)
        await fill_batch(h, [(vpn, ctx)])
        before = h.tables.walk(vpn, ctx)["entry"]
        h.tables.remap(ctx, vpn)
        h.tables.invert_global(ctx, vpn)
        after = h.tables.walk(vpn, ctx)["entry"]
        assert before["is_global"] == cached_global and after["is_global"] != cached_global

        # A force-walk request fetches the new translation, which must take the old one's place
        h.request(1, 0, vpn, ctx, force=True)
        await h.settle()
        # An SRAM fill is written a few cycles after its walk, and a lookup that reads
        # the set before that may still see the old entry, which the model accepts
        await h.run(16)
        h.request(1, 1, vpn, ctx)
        await h.settle()
        answer = h.slot(1, 1).answers[-1]
        seen = "old" if answer[3] is not None and entry_key(answer[3]) == entry_key(before) else answer[1]
        if answer[1] != "hit" or entry_key(answer[3]) != entry_key(after):
            wrong.append(f"size {size} enclave {ctx.enclave} global {before['is_global']} to "
                         f"{after['is_global']}: {seen}")
    h.summary()
    assert not wrong, f"{len(wrong)} of 20 lookups after the refetch did not return it: {wrong}"


VICTIM_SEED = 201
# (channels looking up the victim, channel looking up the new page)
VICTIM_CONFIGS = (((0, 2), None), ((2,), 0), ((0,), 2), ((1,), 0), ((1,), None), ((0, 1, 2), None))


async def full_array(h, first_run):
    """Reset, fill the superpage array with 64 live pages and hold one more walk that completes
    in a known cycle. Every miss after that walk is taken ends in a fault, which installs
    nothing, so that fill is the only one and evicts exactly one page."""
    await h.reset(start_clock=first_run)
    h.tables.fault_share = 0.0
    h.walk_delay = (4, 8)
    rng = random.Random(VICTIM_SEED)
    contexts = (CONTEXTS[0], CONTEXTS[1], CONTEXTS[2], CONTEXTS[4])
    taken = []
    pages = []
    for index in range(65):
        size = SUPER_SIZES[index % 3]
        ctx = contexts[index % len(contexts)]
        vpn = super_vpn(rng, size, taken)
        taken.append((vpn, size))
        h.tables.force_size(ctx, vpn, size, size)
        pages.append((vpn, ctx))
    resident, new = pages[:64], pages[64]
    await fill_batch(h, resident)
    # Superpage fills go one at a time through their four steps, so up to a miss queue of them
    # may still wait for their writes once the walks have answered
    await h.run(MISS_QUEUE_DEPTH * (SUPER_WRITE_AFTER_PICK + 1) + 8)
    h.tables.fault_all = True
    missed = await probe(h, resident)
    assert not missed, f"{len(missed)} of 64 superpages missed after filling, so the array is not full"

    h.tables.fault_all = False
    h.walk_delay = (1000, 1000)
    h.request(0, 0, *new)
    await h.run(2)
    completion = h.cycle + 8
    await walk_due_at(h, *new, completion)
    h.tables.fault_all = True
    h.walk_delay = (6, 6)
    return resident, new, completion


@cocotb.test()
async def superpage_victim_race(dut):
    """With 64 live superpages, a fill replaces a victim while the victim is looked up every cycle on either lane."""
    sizes = {}

    def size_of(vpn, ctx):
        return sizes[(vpn, ctx)]

    # Find the victim once, then replay the same stimulus and look it up around the fill
    h = Harness(dut, VICTIM_SEED)
    resident, new, completion = await full_array(h, True)
    for vpn, ctx in resident + [new]:
        sizes[(vpn, ctx)] = h.tables.layout(ctx, vpn)[0]
    await h.run(completion + 10 - h.cycle)
    victims = await probe(h, resident)
    assert len(victims) == 1, f"the fill evicted {len(victims)} pages"
    assert not await probe(h, [new]), "the new page missed after its fill"
    victim = victims[0]
    h.summary()

    replacing = []
    bracketed = set()
    for (victim_channels, new_channel), lead in ((config, lead) for config in VICTIM_CONFIGS
                                                 for lead in (3, 2, 1, 0, -1, -2)):
        label = f"victim on {victim_channels}, new page on {new_channel}, from {-lead:+d}"
        h = Harness(dut, VICTIM_SEED)
        resident, new, again = await full_array(h, False)
        assert again == completion, "the replay did not repeat the first run"
        streams = Streams(h)
        start, stop = completion - lead, completion + 8
        for channel in victim_channels:
            streams.add(channel, [victim], start, stop)
        if new_channel is not None:
            streams.add(new_channel, [new], start, stop)
        await streams.run_until(stop + 2)
        await h.settle()
        evicted = await probe(h, resident)
        h.summary()

        # Lookups before the fill can steer the replacement to another page
        olds = page_lookups(h, *victim, size_of(*victim), start, stop)
        news = page_lookups(h, *new, size_of(*new), start, stop)
        first_new = next((item.grant for item in news if item.kind == "hit"), None)
        if evicted != [victim]:
            assert len(evicted) == 1, f"{label}: the fill evicted {len(evicted)} pages"
            dut._log.info("%s: evicted %#x instead of the watched page", label, evicted[0][0])
            continue

        # The victim's old entry never answers once the new page, which took its place, has hit
        if first_new is not None:
            late = [item.grant - completion for item in olds if item.kind == "hit" and item.grant >= first_new]
            assert not late, f"{label}: the victim hit at {late} after the new page hit at {first_new - completion:+d}"

        # Once the victim has missed it never hits again, because nothing refills it
        first_miss = next((item.grant for item in olds if item.kind != "hit"), None)
        if first_miss is not None:
            again_hit = [item.grant - completion for item in olds if item.kind == "hit" and item.grant > first_miss]
            assert not again_hit, f"{label}: the victim hit at {again_hit} after missing at {first_miss - completion:+d}"
        last_hit, first_miss = watched_switch(olds, lambda item: item.kind == "hit", lambda item: item.kind != "hit")
        if last_hit is not None and first_miss - last_hit == 1:
            bracketed |= lanes_at(olds, last_hit) | lanes_at(olds, first_miss)
        if first_new is not None:
            lanes = {lane for _, lane in lanes_at(olds, first_new)}
            replacing += [(lane, label) for lane in lanes]
        dut._log.info("%s: victim %s, new page first hit at %s", label,
                      " ".join(f"{item.grant - completion:+d}{item.kind[0]}{item.lane}" for item in olds),
                      None if first_new is None else f"{first_new - completion:+d}")

    dut._log.info("victim lookups in the cycle the new page first hit: %s", replacing)
    dut._log.info("(channel, lane) on either side of the victim's last hit: %s", sorted(bracketed))
    assert bracketed == ALL_SIDES, (f"(channel, lane) never on either side of the victim's last hit: "
                                    f"{sorted(ALL_SIDES - bracketed)}")
    assert {lane for lane, _ in replacing} == {0, 1}, (
        f"victim lookups granted in the replacing cycle only on lanes {sorted({lane for lane, _ in replacing})}")


def clear_events(entry, ctx, vpn, other_vpn):
    """Bumps and invalidations aimed at one cached page, each with whether the model says it covers it."""
    vmid = {"vmid_valid": int(ctx.virt), "vmid": ctx.vmid}
    base = {"virt": int(ctx.virt), "g_stage": 0, "addr_valid": 0, "vpn": 0, "asid_valid": 0, "asid": 0,
            "vmid_valid": 0, "vmid": 0}
    events = [("bump", enclave) for enclave in sorted({ctx.enclave, entry["owner"], 5})]
    events += [("inval", {**base, **vmid, "addr_valid": 1, "vpn": vpn}),
               ("inval", {**base, **vmid, "asid_valid": 1, "asid": ctx.asid}),
               ("inval", {**base, **vmid, "addr_valid": 1, "vpn": other_vpn}),
               ("inval", {**base, "virt": 0, "g_stage": 1, "vmid_valid": 1, "vmid": ctx.vmid})]
    return [(kind, value, bump_covers_entry(entry, value) if kind == "bump" else inval_covers_entry(entry, value))
            for kind, value in events]


def offer_event(h, kind, value):
    if kind == "bump":
        h.bump_next = value
    else:
        h.inval_pending = dict(value)


def event_cycle(h, kind, offered):
    """Cycle in which an offered bump or invalidation took effect."""
    cycles = h.bump_cycles if kind == "bump" else h.inval_cycles
    taken = [cycle for cycle, _ in cycles if cycle >= offered]
    assert taken, f"the {kind} offered in cycle {offered} was never taken"
    return taken[0]


async def quiet_fences(h):
    """Wait until no invalidation sweep runs, so that the next one is taken in the cycle it is offered."""
    await h.run(400, until=lambda: not int(h.dut.l2_sdn_inval_busy_o.value))


async def resident(h, vpn, ctx):
    """Make sure the page is cached: a lookup either hits or walks and refills it."""
    await quiet_fences(h)
    h.request(1, 0, vpn, ctx)
    await h.settle()


# Watched page on these channels and the filler on the others: lane 0 alone, lane 1 beside a
# filler, and both lanes on the watched page.
CLEAR_CONFIGS = (((2,), ()), ((1,), ()), ((0,), (2,)), ((1,), (0,)), ((0, 2), ()), ((0, 1), ()))
ALL_CHANNELS = ((0, 1, 2), ())


@cocotb.test()
async def superpage_clear_beside_hit(dut):
    """Bumps and invalidations in the grant cycle and in the cycle after a superpage hit, on every channel and lane."""
    h = Harness(dut, 151)
    await h.reset()
    h.tables.fault_share = 0.0
    h.walk_delay = (6, 12)
    rng = random.Random(151)
    contexts = (CONTEXTS[0], CONTEXTS[1], CONTEXTS[4], CONTEXTS[3])
    taken = []
    pages = []
    for ctx in contexts:
        for size in SUPER_SIZES:
            vpn = super_vpn(rng, size, taken)
            taken.append((vpn, size))
            h.tables.force_size(ctx, vpn, size, size)
            pages.append((vpn, ctx, size))
    fillers = await resident_fillers(h, rng, (CONTEXTS[2],), taken)
    await fill_batch(h, [(vpn, ctx) for vpn, ctx, _ in pages])

    seen = set()
    rounds = 0
    for page_index, (vpn, ctx, size) in enumerate(pages):
        entry = h.tables.walk(vpn, ctx)["entry"]
        other = pages[(page_index + 1) % len(pages)][0]
        for event_index, (kind, value, covers) in enumerate(clear_events(entry, ctx, vpn, other)):
            turn = page_index + event_index
            for (watched, others), delay in ((CLEAR_CONFIGS[turn % len(CLEAR_CONFIGS)], 3),
                                             (ALL_CHANNELS, 3 + turn % 3)):
                await resident(h, vpn, ctx)
                rounds += 1

                # Lookups every cycle, and the event offered a few cycles in. The arbiter rotates
                # when all three channels ask, so the delay moves channel 2 across both lanes.
                streams = Streams(h)
                start = h.cycle + 2
                offered = start + delay
                for channel in watched:
                    streams.add(channel, [(vpn, ctx), (vpn ^ 0x9, ctx)], start, start + 8)
                for channel in others:
                    streams.add(channel, fillers, start, start + 8)
                await streams.run_until(start + 10, lambda cycle: cycle == offered and offer_event(h, kind, value))
                await h.settle()

                taken_at = event_cycle(h, kind, offered)
                assert taken_at == offered, f"the {kind} offered in cycle {offered} was taken in {taken_at}"
                items = page_lookups(h, vpn, ctx, size, start, start + 8, kinds=("hit", "queued", "full", "dropped"))
                for relation, grant in (("grant", taken_at), ("after", taken_at - 1)):
                    seen |= {(kind, covers, relation, side) for side in lanes_at(items, grant)}

    dut._log.info("%d rounds, %d of %d (event, covers, cycle, channel and lane) seen", rounds, len(seen), 8 * len(ALL_SIDES))
    missing = [(kind, covers, relation, side) for kind in ("bump", "inval") for covers in (True, False)
               for relation in ("grant", "after") for side in sorted(ALL_SIDES)
               if (kind, covers, relation, side) not in seen]
    assert not missing, f"never reached: {missing}"
    h.summary()


@cocotb.test()
async def superpage_clear_after_fill(dut):
    """A bump or invalidation covering a superpage lands one to four cycles after its walk completes, with lookups every cycle."""
    h = Harness(dut, 161)
    await h.reset()
    h.tables.fault_share = 0.0
    rng = random.Random(161)
    contexts = (CONTEXTS[0], CONTEXTS[1], CONTEXTS[4])
    taken = []
    fillers = await resident_fillers(h, rng, (CONTEXTS[2],), taken)
    seen = set()
    round_index = 0
    for delay in (1, 2, 3, 4):
        for size in SUPER_SIZES:
            for kind in ("bump", "inval"):
                ctx = contexts[round_index % len(contexts)]
                watched, others = CLEAR_CONFIGS[round_index % len(CLEAR_CONFIGS)]
                round_index += 1
                vpn = super_vpn(rng, size, taken)
                taken.append((vpn, size))
                h.tables.force_size(ctx, vpn, size, size)
                entry = h.tables.walk(vpn, ctx)["entry"]
                events = [(k, value) for k, value, covers in clear_events(entry, ctx, vpn, vpn) if k == kind and covers]
                event_kind, value = events[round_index % len(events)]
                await quiet_fences(h)
                completion = await complete_at(h, vpn, ctx, 1)

                streams = Streams(h)
                start, stop = completion - 1, completion + 10
                for channel in watched:
                    streams.add(channel, [(vpn, ctx)], start, stop)
                for channel in others:
                    streams.add(channel, fillers, start, stop)
                offered = completion + delay
                await streams.run_until(stop + 2, lambda cycle: cycle == offered and offer_event(h, event_kind, value))
                await h.settle()
                taken_at = event_cycle(h, event_kind, offered)
                seen.add((event_kind, taken_at - completion))

    dut._log.info("(event, cycles after the completion) seen: %s", sorted(seen))
    assert seen == {(kind, delay) for kind in ("bump", "inval") for delay in (1, 2, 3, 4)}, sorted(seen)
    h.summary()


@cocotb.test()
async def superpage_channels_together(dut):
    """All three channels hit different superpage entries in one cycle, and two lanes hit one entry."""
    h = Harness(dut, 171)
    await h.reset()
    h.tables.fault_share = 0.0
    rng = random.Random(171)
    contexts = (CONTEXTS[0], CONTEXTS[1], CONTEXTS[3], CONTEXTS[4])
    taken = []
    pages = []
    for index in range(24):
        size = SUPER_SIZES[index % 3]
        ctx = contexts[index % len(contexts)]
        vpn = super_vpn(rng, size, taken)
        taken.append((vpn, size))
        h.tables.force_size(ctx, vpn, size, size)
        pages.append((vpn, ctx))
    await fill_batch(h, pages)

    # Directed: three different entries, then one entry on two or three channels
    picks = []
    for index in range(0, 24, 3):
        picks.append((pages[index], pages[index + 1], pages[index + 2]))
        picks.append((pages[index], pages[index], pages[index + 1]))
        picks.append((pages[index + 1], pages[index + 2], pages[index + 2]))
        picks.append((pages[index + 2], pages[index + 1], pages[index + 2]))
        picks.append((pages[index], pages[index], pages[index]))
    same_lane_pairs = 0
    for pick in picks:
        mark = len(h.trace)
        h.request(0, 0, *pick[0])
        h.request(1, 0, *pick[1], channel=1)
        h.request(1, 1, *pick[2], channel=2)
        await h.settle()
        answers = [h.slot(0, 0).answers[-1], h.slot(1, 0).answers[-1], h.slot(1, 1).answers[-1]]
        for channel, answer in enumerate(answers):
            assert answer[1] == "hit", f"channel {channel}: {answer[1]} for a resident superpage"
            assert answer[2] <= HIT_LATENCY, f"channel {channel}: hit after {answer[2]} cycles"
        for grant in {item.grant for item in h.trace[mark:]}:
            both = [item for item in h.trace[mark:] if item.grant == grant]
            if len(both) == 2 and (both[0].vpn, both[0].ctx) == (both[1].vpn, both[1].ctx):
                same_lane_pairs += 1
                assert entry_key(both[0].entry) == entry_key(both[1].entry), "two lanes hit one page with different entries"

    # Constrained random: each channel asks with its own rate, often for another channel's page
    lanes = [0, 0]
    mark = len(h.trace)
    for _ in range(1500):
        chosen = {}
        for channel, share in enumerate((0.7, 0.6, 0.8)):
            pool = h.itlb if channel == 0 else h.dtlb
            if rng.random() >= share or any(slot.state == "send" and slot.channel == channel for slot in pool):
                continue
            idle = [slot for slot in pool if slot.state == "idle"]
            if not idle:
                continue
            if chosen and rng.random() < 0.4:
                page = rng.choice(list(chosen.values()))
            else:
                page = rng.choice(pages)
            chosen[channel] = page
            h.request(idle[0].dtlb, idle[0].index, *page, channel=channel)
        await h.step()
    await h.settle()
    for item in h.trace[mark:]:
        if item.kind != "hit":
            raise AssertionError(f"{item.kind} for resident page {item.vpn:#x} granted in cycle {item.grant}")
        lanes[item.lane] += 1
    dut._log.info("%d directed cycles with one page on both lanes, hits per lane %s, max latency %d",
                  same_lane_pairs, lanes, h.max_latency)
    assert same_lane_pairs >= 16 and min(lanes) > 300
    h.summary()


@cocotb.test()
async def superpage_random_overflow(dut):
    """Random lookups over 96 superpages on all channels, with refetches, bumps and invalidations, checked against the model."""
    h = Harness(dut, 181)
    await h.reset()
    h.tables.fault_share = 0.02
    h.walk_delay = (2, 14)
    h.walk_ready_share = 0.8
    rng = random.Random(181)
    contexts = (CONTEXTS[0], CONTEXTS[1], CONTEXTS[2], CONTEXTS[3], CONTEXTS[4])
    taken = []
    pages = []
    for index in range(96):
        size = SUPER_SIZES[index % 3]
        ctx = contexts[index % len(contexts)]
        vpn = super_vpn(rng, size, taken)
        taken.append((vpn, size))
        h.tables.force_size(ctx, vpn, size, size)
        pages.append((vpn, ctx))
    hot = pages[:24]
    for _ in range(8000):
        for channel in range(3):
            pool = h.itlb if channel == 0 else h.dtlb
            if rng.random() >= 0.6 or any(slot.state == "send" and slot.channel == channel for slot in pool):
                continue
            idle = [slot for slot in pool if slot.state == "idle"]
            if not idle:
                continue
            vpn, ctx = rng.choice(hot) if rng.random() < 0.5 else rng.choice(pages)
            if rng.random() < 0.3:
                vpn ^= rng.randrange(1 << 9)
            force = rng.random() < 0.02
            if force and rng.random() < 0.5:
                h.tables.remap(ctx, vpn)
            h.request(idle[0].dtlb, idle[0].index, vpn, ctx, force=force, channel=channel)
        if rng.random() < 0.003:
            h.bump_next = rng.choice([0, 1, 2, 3])
        if h.inval_pending is None and rng.random() < 0.003:
            vpn, ctx = rng.choice(pages)
            h.inval_pending = random_inval(rng, ctx, vpn)
        await h.step()
    await h.settle()
    dut._log.info("random superpage traffic counts %s", h.counts)
    assert h.counts["hit"] > 3000, f"only {h.counts['hit']} hits"
    assert h.counts["walks"] > 300 and h.counts["bump"] > 0 and h.counts["inval"] > 0 and h.counts["stale"] > 0
    h.summary()


# Superpage requests whose address cycle is the cycle of a superpage fill
async def step_until_completion(h, limit=400):
    """Step until the next step is the cycle of a walk completion."""
    for _ in range(limit):
        if any(item[0] <= h.cycle + 1 for item in h.walk_pending):
            return
        await h.step()
    raise AssertionError("no walk completion")


# A superpage fill is picked in the cycle after its completion and written three cycles later.
SUPER_WRITE_AFTER_COMPLETION = 4


async def grant_in_write_cycle(h, requests):
    """From the cycle before a completion, offer the requests so that they are taken in the fill's
    choice cycle, and check that they are granted in its write cycle."""
    write = h.cycle + 1 + SUPER_WRITE_AFTER_COMPLETION
    await h.run(SUPER_WRITE_AFTER_COMPLETION - 1)
    for key, vpn, ctx in requests:
        h.request(*key, vpn, ctx)
    await h.step()
    ready = int(h.dut.l2_tlb_req_ready_o.value)
    taken = [h.slot(*key).accept_cycle == h.cycle for key, _, _ in requests]
    assert all(taken), f"requests not taken in the choice cycle: ready {ready:03b}"
    await h.run(2)
    granted = [h.slot(*key).address_cycle == write for key, _, _ in requests]
    assert all(granted), "requests not granted in the write cycle"


@cocotb.test()
async def same_page_in_fill_cycle(dut):
    """A 2 MiB miss, then the same page from two other slots granted in the write cycle of its fill: both hit."""
    h = Harness(dut, 81)
    await h.reset()
    h.tables.fault_share = 0.0
    ctx = CONTEXTS[0]
    page = 0x3400 << 9
    h.tables.force_size(ctx, page, PageSize.SIZE_2M, PageSize.SIZE_2M)
    h.walk_delay = (12, 12)
    h.request(1, 0, page | 0x17, ctx)
    await step_until_completion(h)
    await grant_in_write_cycle(h, [((1, 1), page | 0x21, ctx), ((0, 1), page | 0x1F3, ctx)])
    await h.settle()
    await h.run(3)
    for key in ((1, 1), (0, 1)):
        answer = h.slot(*key).answers[0]
        assert answer[1] == "hit", f"slot {key}: {answer[1]} instead of a hit on the entry filled at its grant"
    h.summary()


@cocotb.test()
async def victim_page_in_fill_cycle(dut):
    """With the superpage array full, the page that a fill evicts is asked for in the write cycle of the
    fill: it misses."""
    h = Harness(dut, 82)
    await h.reset()
    h.tables.fault_share = 0.0
    ctx = CONTEXTS[0]
    pages = [(0x100 + index) << 9 for index in range(64)]
    for page in pages:
        h.tables.force_size(ctx, page, PageSize.SIZE_2M, PageSize.SIZE_2M)
    await fill_pages(h, [(page, ctx) for page in pages])
    assert int(dut.u_super.valid_q.value) == (1 << 64) - 1, "superpage array not full"

    newcomer = 0x900 << 9
    h.tables.force_size(ctx, newcomer, PageSize.SIZE_2M, PageSize.SIZE_2M)
    h.walk_delay = (12, 12)
    h.request(1, 0, newcomer, ctx)
    await step_until_completion(h)
    victim = int(dut.u_super.unused_index.value)
    first = len(h.slot(1, 1).answers)
    await grant_in_write_cycle(h, [((1, 1), pages[victim] | 0x5, ctx)])
    await h.settle()
    await h.run(3)
    answer = h.slot(1, 1).answers[first]
    assert answer[1] == "queued", f"evicted page {pages[victim]:#x} (index {victim}) answered {answer[1]}"
    h.summary()


# Refused misses, lanes that meet on the last free entry, and lookups in flight
async def hold_walks(h, slots, ctx):
    """Keep one walk per given slot queued, on pages not asked for before, with the walker holding
    them all."""
    h.walker_hold = True
    base = 0x6000000 + h.cycle * 0x10000
    for number, (dtlb, index) in enumerate(slots):
        vpn = base + number * 0x1000 + 0x3
        h.tables.force_size(ctx, vpn, PageSize.SIZE_4K, PageSize.SIZE_4K)
        h.request(dtlb, index, vpn, ctx)
    await h.run(12)
    assert h.mq.open_count() == len(slots), f"{h.mq.open_count()} walks open"


@cocotb.test()
async def refused_misses_served_in_order(dut):
    """Full queue, then a fetch on P, a load on P and a store on Q refused in that order: the kept
    entries go to them in that order, the load joins the fetch's walk and passes its entry to the
    store, and the queue is empty at the end."""
    h = Harness(dut, 91)
    await h.reset()
    h.tables.fault_share = 0.0
    ctx = CONTEXTS[0]
    await hold_walks(h, [(1, index) for index in range(2, 8)] + [(0, 2), (0, 3)], ctx)
    page_p = 0x7100005
    page_q = 0x7200009
    for vpn in (page_p, page_q):
        h.tables.force_size(ctx, vpn, PageSize.SIZE_4K, PageSize.SIZE_4K)
    for dtlb, index, vpn in ((0, 0, page_p), (1, 0, page_p), (1, 1, page_q)):
        h.request(dtlb, index, vpn, ctx)
        await h.run(6)
        assert h.slot(dtlb, index).state == "parked", f"slot {(dtlb, index)} was not refused"

    # The held walks finish one a cycle, 30 cycles after they start
    merges = h.counts["merge"]
    h.walk_delay = (30, 30)
    h.walker_hold = False
    await h.settle()
    woken = [key for _, key in h.wake_log]
    assert woken == [(0, 0), (1, 0), (1, 1)], f"woken in the order {woken}"
    assert h.counts["merge"] == merges + 1, "the load did not join the fetch's walk"
    for key in ((0, 0), (1, 0), (1, 1)):
        assert [answer[1] for answer in h.slot(*key).answers] == ["full", "queued", "walk"], \
            f"slot {key} answers {[answer[1] for answer in h.slot(*key).answers]}"
    await h.run(10)
    free = str(dut.u_answer.u_missq.free.value)
    assert free == "1" * MISS_QUEUE_DEPTH, f"miss-queue entries still taken: free {free}"
    h.summary()


async def two_lanes(h, ctx, pages, gap):
    """Fetch slot 0 and load slot 0 miss on the given pages, gap cycles apart, with one entry free."""
    await h.run(20)
    await hold_walks(h, [(1, index) for index in range(1, 8)], ctx)
    for vpn in pages:
        h.tables.force_size(ctx, vpn, PageSize.SIZE_4K, PageSize.SIZE_4K)
    first = (h.counts["walks"], h.counts["merge"])
    h.request(0, 0, pages[0], ctx)
    await h.run(gap)
    h.request(1, 0, pages[1], ctx)
    await h.run(8)
    kinds = (h.slot(0, 0).answers[-1][1], h.slot(1, 0).answers[-1][1])
    lanes = {h.slot(0, 0).address_cycle, h.slot(1, 0).address_cycle}
    h.walk_delay = (5, 20)
    h.walker_hold = False
    await h.settle()
    return kinds, len(lanes), h.counts["merge"] - first[1]


@cocotb.test()
async def one_free_entry_two_lanes(dut):
    """One free entry, two lanes missing on one page or on two pages, in one answer cycle and in
    consecutive ones: one page gives a walk and a join, two pages a walk and a refusal."""
    h = Harness(dut, 92)
    await h.reset()
    h.tables.fault_share = 0.0
    ctx = CONTEXTS[2]
    cases = (("one page, one cycle", (0x7300011, 0x7300011), 0, ("queued", "queued"), 1, 1),
             ("two pages, one cycle", (0x7400012, 0x7500013), 0, ("queued", "full"), 1, 0),
             ("one page, consecutive", (0x7600014, 0x7600014), 1, ("queued", "queued"), 2, 1),
             ("two pages, consecutive", (0x7700015, 0x7800016), 1, ("queued", "full"), 2, 0))
    for name, pages, gap, expected, cycles, merges in cases:
        kinds, address_cycles, merged = await two_lanes(h, ctx, pages, gap)
        dut._log.info("%s: %s in %d address cycles, %d joins", name, kinds, address_cycles, merged)
        assert address_cycles == cycles, f"{name}: lookups in {address_cycles} address cycles"
        assert kinds == expected, f"{name}: answers {kinds}"
        assert merged == merges, f"{name}: {merged} joins"
        for key in ((0, 0), (1, 0)):
            assert h.slot(*key).answers[-1][1] == "walk", f"{name}: slot {key} not answered by a walk"
    h.summary()


@cocotb.test()
async def refused_slots_leave_ports_to_fills(dut):
    """The queue kept full by slow walks while all three channels miss in sets flagged for 64 KiB
    entries, so that every lookup needs both ports: every access is answered."""
    h = Harness(dut, 93)
    await h.reset()
    h.tables.fault_share = 0.0
    ctx = CONTEXTS[0]
    rng = random.Random(93)
    flagged = []
    for number in range(16):
        set_large = 0x20 + number * 9
        large_vpn = (rng.randrange(1 << 10) << 12) | (set_large << 4)
        h.tables.force_size(ctx, large_vpn, PageSize.SIZE_64K, PageSize.SIZE_64K)
        flagged.append((set_large, large_vpn))
    await fill_pages(h, [(vpn, ctx) for _, vpn in flagged])
    for round_number, latency in enumerate(((40, 60), (200, 220))):
        queue = []
        for number in range(240):
            set_large = flagged[number % len(flagged)][0]
            vpn = vpn_in_set(rng, ((set_large & 0xF) << 4) | rng.randrange(16), set_large)
            vpn |= (round_number * 240 + number + 1) << 24
            h.tables.force_size(ctx, vpn, PageSize.SIZE_4K, PageSize.SIZE_4K)
            queue.append(vpn)
        h.walk_delay = latency
        start = h.counts["full"]
        for _ in range(600):
            for slot in h.itlb + h.dtlb:
                if slot.state == "idle" and queue:
                    h.request(slot.dtlb, slot.index, queue.pop(), ctx)
            await h.step()
        await h.settle(limit=20000)
        refused = h.counts["full"] - start
        dut._log.info("walk latency %s: %d refusals, %d wake-ups", latency, refused, h.wakes)
        assert refused >= 12, f"only {refused} refusals, the queue was not kept full"
    h.summary()


async def resident_lookup(h, ctx, vpn, event, offset):
    """Look a resident page up with a bump or an invalidation in the cycle offset after the
    lookup's address cycle, and give the answer's kind."""
    mark = len(h.trace)
    marked = len(h.slot(1, 5).answers)
    h.request(1, 5, vpn, ctx, channel=1)
    await h.step()
    taken = h.slot(1, 5).accept_cycle
    assert taken == h.cycle, "the lookup was not taken at once"
    for _ in range(offset):
        await h.step()
    if event == "bump":
        h.bump_next = 1
    else:
        h.inval_pending = event
    await h.run(4)
    assert h.inval_pending is None, "the invalidation was not taken"
    first = next((item for item in h.trace[mark:] if item.slot == (1, 5)), None)
    assert first is not None and first.grant == taken + 1, "the lookup was not granted at once"
    await h.settle()
    await h.run(300, until=lambda: not int(h.dut.l2_sdn_inval_busy_o.value))
    return first.kind, len(h.slot(1, 5).answers) > marked


@cocotb.test()
async def lookup_stale_by_cycle(dut):
    """A bump or a covering fence in the address, compare or answer cycle of a lookup makes it
    stale, and a fence of another ASID in any of them changes nothing."""
    h = Harness(dut, 94)
    await h.reset()
    h.tables.fault_share = 0.0
    ctx = CONTEXTS[0]
    covering = {"virt": 0, "g_stage": 0, "addr_valid": 0, "vpn": 0, "asid_valid": 1,
                "asid": ctx.asid, "vmid_valid": 0, "vmid": 0}
    other = dict(covering, asid=ctx.asid + 4)
    for number, (name, event, expected) in enumerate((("bump", "bump", "dropped"),
                                                       ("covering fence", covering, "dropped"),
                                                       ("fence of another ASID", other, "hit"))):
        for offset, cycle in enumerate(("address", "compare", "answer")):
            vpn = 0x7900000 + number * 0x100 + offset
            h.tables.force_size(ctx, vpn, PageSize.SIZE_4K, PageSize.SIZE_4K)
            await fill_pages(h, [(vpn, ctx)])
            kind, answered = await resident_lookup(h, ctx, vpn, event, offset)
            dut._log.info("%s in the %s cycle: %s", name, cycle, kind)
            assert kind == expected, f"{name} in the {cycle} cycle answered {kind}"
            assert answered, f"{name} in the {cycle} cycle: the request was never answered"
    h.summary()


@cocotb.test()
async def miss_in_announcement_cycle(dut):
    """A miss of a walking page whose answer cycle is the walk's completion cycle joins it, and one
    whose answer cycle is the announcement cycle starts a walk of its own; both are answered."""
    h = Harness(dut, 95)
    await h.reset()
    h.tables.fault_share = 0.0
    ctx = CONTEXTS[0]
    for number, (name, answer_offset, joins) in enumerate((("completion cycle", 0, 1),
                                                           ("announcement cycle", 1, 0))):
        vpn = 0x7A00000 + number * 0x1000 + 0x21
        h.tables.force_size(ctx, vpn, PageSize.SIZE_4K, PageSize.SIZE_4K)
        h.walk_delay = (1000, 1000)
        h.request(1, 0, vpn, ctx)
        await h.run(2)
        completion = h.cycle + 12
        await walk_due_at(h, vpn, ctx, completion)
        h.walk_delay = (20, 20)
        # Offered and taken three cycles before its answer cycle
        while h.cycle < completion + answer_offset - 4:
            await h.step()
        merges, walks = h.counts["merge"], h.counts["walks"]
        h.request(0, 0, vpn, ctx)
        await h.run(4)
        answer = h.slot(0, 0).answers[-1]
        assert answer[0] == completion + answer_offset, \
            f"{name}: answered in cycle {answer[0]}, completion in {completion}"
        await h.settle()
        assert h.counts["merge"] - merges == joins, f"{name}: {h.counts['merge'] - merges} joins"
        assert h.counts["walks"] - walks == 1 - joins, f"{name}: {h.counts['walks'] - walks} new walks"
        assert h.slot(0, 0).answers[-1][1] == "walk", f"{name}: the fetch was not answered by a walk"
    h.summary()


# Two-request channels, probe counts, answer choice and staleness marks
def plan_page(h, rng, ctx, size, flagged, used):
    """A page of the given size in sets that no other planned page uses, and the pages to fill for
    it: its own and, when its 64 KiB probe set is to be flagged, a 64 KiB page in that set."""
    while True:
        set_large = rng.randrange(256)
        set_small = ((set_large & 0xF) << 4) | rng.randrange(16)
        if set_small != set_large and not {set_small, set_large} & used:
            break
    used |= {set_small, set_large}
    vpn = (rng.randrange(1 << 24) << 12) | (set_large << 4) | (set_small & 0xF)
    h.tables.force_size(ctx, vpn, size, size)
    fills = [(vpn, ctx)]
    if flagged and size != PageSize.SIZE_64K:
        large = (rng.randrange(1 << 24) << 12) | (set_large << 4)
        h.tables.force_size(ctx, large, PageSize.SIZE_64K, PageSize.SIZE_64K)
        fills.insert(0, (large, ctx))
    return vpn, fills


async def make_resident(h, pages):
    """Fill the pages and check that each one hits."""
    await fill_batch(h, pages)
    await h.run(20)
    h.tables.fault_all = True
    missed = await probe(h, pages)
    h.tables.fault_all = False
    assert not missed, f"{len(missed)} of {len(pages)} pages missed after their fill"


def channel_slots(h, channel, count):
    pool = h.itlb if channel == 0 else h.dtlb
    idle = [slot for slot in pool if slot.state == "idle"]
    assert len(idle) >= count, f"channel {channel}: only {len(idle)} idle slots"
    return idle[:count]


def slots_for(h, channels):
    """One idle slot for each given channel, no two alike."""
    chosen = []
    for channel in channels:
        pool = h.itlb if channel == 0 else h.dtlb
        chosen.append(next(slot for slot in pool if slot.state == "idle" and slot not in chosen))
    return chosen


async def hold_queue(h, holders, ctx):
    """Fill the miss queue with walks of the given slots that the walker does not take yet."""
    h.walker_hold = True
    base = 0x6000000 + h.cycle * 0x10000
    for number, (dtlb, index) in enumerate(holders):
        vpn = base + number * 0x1000 + 0x3
        h.tables.force_size(ctx, vpn, PageSize.SIZE_4K, PageSize.SIZE_4K)
        h.request(dtlb, index, vpn, ctx)
    await h.run(60, until=lambda: all(h.slot(*key).state == "waiting" for key in holders))
    assert h.mq.open_count() == len(holders), f"{h.mq.open_count()} walks open"


async def make_hit(h, vpn, ctx):
    """Look the page up until it hits, and wait until no fill is left pending."""
    for _ in range(3):
        await quiet_fences(h)
        slot = slots_for(h, [1])[0]
        h.request(slot.dtlb, slot.index, vpn, ctx)
        await h.settle()
        await h.run(12)
        if slot.answers[-1][1] == "hit":
            return
    raise AssertionError(f"page {vpn:#x} does not hit after its refill")


async def consecutive_misses(h, channel, pages):
    """Miss on the pages on one channel in consecutive cycles and give each slot with its miss cycle."""
    sent = []
    for slot, (vpn, ctx) in zip(channel_slots(h, channel, len(pages)), pages):
        h.request(slot.dtlb, slot.index, vpn, ctx, channel=channel)
        await h.step()
        sent.append((slot, h.cycle))
    return sent


def check_consecutive(sent, label, displaced=0):
    """Each miss is offered in its miss cycle, or up to displaced cycles later when a woken slot of the
    same TLB offers first, taken when offered, and has its answer cycle by t+3 of its offer and within
    the L2-hit target of its miss."""
    for number, (slot, missed) in enumerate(sent):
        answer = next((answer for answer in slot.answers if answer[0] > missed), None)
        assert answer is not None, f"{label}: request {number} was not answered"
        assert missed <= slot.first_valid <= missed + displaced and slot.accept_cycle == slot.first_valid, (
            f"{label}: request {number} missed in {missed}, offered in {slot.first_valid} and taken in "
            f"{slot.accept_cycle}")
        assert answer[1] == "hit", f"{label}: request {number} answered {answer[1]}"
        assert answer[2] <= LONE_LATENCY, f"{label}: request {number} answered {answer[2]} cycles after its offer"
        assert answer[0] - missed <= HIT_LATENCY, \
            f"{label}: request {number} answered {answer[0] - missed} cycles after its miss"


@cocotb.test()
async def two_request_channels(dut):
    """Each channel takes requests in consecutive cycles, holds two and is ready exactly while it holds
    fewer, and one channel missing on three pages in consecutive cycles has each answer cycle by its t+3."""
    h = Harness(dut, 301)
    await h.reset()
    h.tables.fault_share = 0.0
    rng = random.Random(301)
    ctx = CONTEXTS[0]
    used = set()
    kinds = {"4 KiB": (PageSize.SIZE_4K, False), "4 KiB in flagged sets": (PageSize.SIZE_4K, True),
             "64 KiB": (PageSize.SIZE_64K, True), "2 MiB": (PageSize.SIZE_2M, False),
             "1 GiB in flagged sets": (PageSize.SIZE_1G, True)}
    groups = {}
    fills = []
    for name, (size, flagged) in kinds.items():
        groups[name] = []
        for _ in range(9):
            vpn, page_fills = plan_page(h, rng, ctx, size, flagged, used)
            groups[name].append((vpn, ctx))
            fills += page_fills
    await make_resident(h, fills)

    # Every channel asks every cycle for pages that need both ports, so that each is granted about
    # one cycle in three and its register fills up
    start = h.cycle + 1
    streams = Streams(h)
    flagged_pages = groups["4 KiB in flagged sets"] + groups["64 KiB"]
    for channel in range(3):
        streams.add(channel, flagged_pages[channel * 6:channel * 6 + 6], start, start + 300)
    await streams.run_until(start + 300)
    await h.settle()
    items = [item for item in h.trace if item.grant >= start]
    assert items and all(item.kind == "hit" for item in items), \
        f"resident pages missed: {[(item.vpn, item.kind) for item in items if item.kind != 'hit'][:4]}"
    dut._log.info("cycles with two requests held per channel %s, taken in consecutive cycles %s",
                  h.full_cycles, h.back_to_back)
    assert min(h.full_cycles) >= 20, f"channels held two requests in only {h.full_cycles} cycles"

    # One channel at a time misses on three pages in consecutive cycles
    for channel in range(3):
        for name, pages in groups.items():
            trio = pages[channel * 3:channel * 3 + 3]
            sent = await consecutive_misses(h, channel, trio)
            await h.settle()
            check_consecutive(sent, f"channel {channel}, {name}")
    dut._log.info("requests taken in the cycle after another of their channel %s", h.back_to_back)
    assert min(h.back_to_back) >= 2 * len(groups), f"channels took back to back only {h.back_to_back} times"
    h.summary()


@cocotb.test()
async def consecutive_misses_queue_full(dut):
    """With the miss queue full and a refused slot of the channel woken, three misses of that channel in
    consecutive cycles still have each answer cycle by its t+3, wherever the woken slot's resend falls."""
    h = Harness(dut, 302)
    await h.reset()
    h.tables.fault_share = 0.0
    rng = random.Random(302)
    ctx = CONTEXTS[2]
    used = set()
    trios = {0: [], 1: []}
    fills = []
    for channel in trios:
        for number in range(3):
            size, flagged = ((PageSize.SIZE_4K, False), (PageSize.SIZE_64K, True), (PageSize.SIZE_2M, False))[number]
            vpn, page_fills = plan_page(h, rng, ctx, size, flagged, used)
            trios[channel].append((vpn, ctx))
            fills += page_fills
    await make_resident(h, fills)

    seen = []
    for channel, holders in ((0, [(1, index) for index in range(8)]),
                             (1, [(0, index) for index in range(4)] + [(1, index) for index in range(4, 8)])):
        for lead in range(-3, 5):
            label = f"channel {channel}, misses from {lead:+d}"

            # Full queue, then the channel's first slot refused and parked
            await h.settle()
            await h.run(20)
            await hold_queue(h, holders, ctx)
            refused = channel_slots(h, channel, 1)[0]
            vpn = (0x5100 + len(seen)) << 16 | 0x33
            h.tables.force_size(ctx, vpn, PageSize.SIZE_4K, PageSize.SIZE_4K)
            h.request(refused.dtlb, refused.index, vpn, ctx, channel=channel)
            await h.run(6)
            assert refused.state == "parked", f"{label}: the miss was not refused"

            # The walker takes the held walks and finishes one of them in a known cycle, whose entry
            # is kept for the refused slot
            h.walk_delay = (1000, 1000)
            h.walker_hold = False
            await h.run(12)
            assert len(h.walk_pending) == len(holders), f"{label}: {len(h.walk_pending)} walks taken"
            pending = sorted(h.walk_pending, key=lambda item: item[1])
            completion = h.cycle + 8
            pending[0][0] = completion
            h.walk_pending.sort(key=lambda item: item[0])
            await h.run(completion + lead - 1 - h.cycle)
            full = h.mq.open_count()
            sent = await consecutive_misses(h, channel, trios[channel])
            await h.run(12)
            h.walk_delay = (20, 20)
            for item in h.walk_pending:
                item[0] = min(item[0], h.cycle + 20)
            await h.settle()

            check_consecutive(sent, label, displaced=1)
            answers = [answer[1] for answer in refused.answers]
            assert answers[-3:] == ["full", "queued", "walk"], f"{label}: refused slot answered {answers}"
            woken = [cycle for cycle, key in h.wake_log if key == refused.key][-1]
            resend = next(item.grant for item in reversed(h.trace) if item.slot == refused.key)
            seen.append((channel, lead, full, woken - sent[0][1], resend - 1 - sent[0][1]))
    dut._log.info("(channel, lead, walks open at the first miss, wake-up and resend relative to the first "
                  "miss) %s", seen)
    assert any(0 <= resend <= 2 for _, _, _, _, resend in seen), "no resend fell among the three misses"
    h.summary()


# Flagged 64 KiB probe sets of the fetch, load and store lookups
PROBE_CASES = ((False, False, False), (True, False, False), (False, True, False), (False, False, True),
               (True, True, False), (True, False, True), (False, True, True), (True, True, True))


@cocotb.test()
async def three_lanes_probe_counts(dut):
    """Fetch, load and store miss in one cycle on 4 KiB pages, with each lookup's 64 KiB probe set
    flagged or not, after a lookup on each channel in turn: up to four probes answer by t+4, and five or
    six probes, the known missed target, by t+5, with the answer cycles printed."""
    h = Harness(dut, 303)
    await h.reset()
    h.tables.fault_share = 0.0
    rng = random.Random(303)
    ctx = CONTEXTS[1]
    used = set()
    plans = []
    fills = []
    for flags in PROBE_CASES:
        for _ in range(3):
            pages = []
            for flagged in flags:
                vpn, page_fills = plan_page(h, rng, ctx, PageSize.SIZE_4K, flagged, used)
                pages.append((vpn, ctx))
                fills += page_fills
            plans.append((flags, pages))
    for start in range(0, len(fills), 24):
        await make_resident(h, fills[start:start + 24])
    _, other = plan_page(h, rng, ctx, PageSize.SIZE_4K, False, used)
    await make_resident(h, other)

    figures = {}
    late = []
    for number, (flags, pages) in enumerate(plans):
        # A lone lookup on one channel moves the round-robin pointer past it
        before = number % 3
        slot = channel_slots(h, before, 1)[0]
        h.request(slot.dtlb, slot.index, *other[0], channel=before)
        await h.settle()
        await h.run(2)

        slots = slots_for(h, range(3))
        for channel, (slot, (vpn, page_ctx)) in enumerate(zip(slots, pages)):
            h.request(slot.dtlb, slot.index, vpn, page_ctx, channel=channel)
        await h.step()
        offered = h.cycle
        await h.settle()
        latencies = []
        for channel, slot in enumerate(slots):
            answer = slot.answers[-1]
            assert slot.first_valid == offered, f"channel {channel} offered in {slot.first_valid}, not {offered}"
            assert answer[1] == "hit", f"flags {flags}: channel {channel} answered {answer[1]}"
            latencies.append(answer[2])
        probes = sum(2 if flagged else 1 for flagged in flags)
        bound = HIT_LATENCY if probes <= 4 else PROBE_BOUND_LATENCY
        figures.setdefault(probes, []).append((before, flags, latencies))
        if max(latencies) > bound:
            late.append(f"{probes} probes {flags} after a lookup on channel {before}: answer cycles "
                        f"t+{latencies[0]}, t+{latencies[1]}, t+{latencies[2]}")
    for probes in sorted(figures):
        worst = max(max(latencies) for _, _, latencies in figures[probes])
        dut._log.info("%d probes: last answer cycle t+%d; (pointer channel, flags, answer cycles) %s",
                      probes, worst, figures[probes])
    assert not late, f"{len(late)} cases past their bound: {late}"
    h.summary()


@cocotb.test()
async def superpage_answer_first(dut):
    """A page held both as a fragment in the SRAM array and as a superpage, as after a change of its
    leaf size that no fence covered, answers from the superpage entry on either lane; once a bump clears
    the superpage alone, the fragment answers."""
    h = Harness(dut, 304)
    await h.reset()
    h.tables.fault_share = 0.0
    rng = random.Random(304)
    ctx = CONTEXTS[0]
    rounds = []
    for fragment_size in (PageSize.SIZE_4K, PageSize.SIZE_64K):
        for superpage_size in (PageSize.SIZE_2M, PageSize.SIZE_1G):
            for order in ("fragment first", "superpage first"):
                # A region whose superpage and fragment have different owners, one of them not the
                # requester, so that a bump can clear the superpage alone
                while True:
                    region = rng.randrange(1 << 18) * SIZE_PAGES[superpage_size]
                    fragment_vpn = region + rng.randrange(16) * 16 + 3
                    superpage_vpn = fragment_vpn + 16
                    h.tables.force_size(ctx, region, superpage_size, superpage_size)
                    superpage = h.tables.walk(superpage_vpn, ctx)["entry"]
                    h.tables.force_size(ctx, region, fragment_size, superpage_size)
                    fragment = h.tables.walk(fragment_vpn, ctx)["entry"]
                    if superpage["owner"] not in (ctx.enclave, fragment["owner"]):
                        break
                rounds.append((fragment_size, superpage_size, order, region, fragment_vpn, superpage_vpn,
                               superpage, fragment))

    chosen = []
    for fragment_size, superpage_size, order, region, fragment_vpn, superpage_vpn, superpage, fragment in rounds:
        label = f"{fragment_size} fragment of a {superpage_size} leaf, {order}"
        if order == "fragment first":
            h.tables.force_size(ctx, region, fragment_size, superpage_size)
            await fill_batch(h, [(fragment_vpn, ctx)])
            h.tables.force_size(ctx, region, superpage_size, superpage_size)
            await fill_batch(h, [(superpage_vpn, ctx)])
        else:
            h.tables.force_size(ctx, region, superpage_size, superpage_size)
            await fill_batch(h, [(superpage_vpn, ctx)])
            h.tables.force_size(ctx, region, fragment_size, superpage_size)
            h.request(1, 0, fragment_vpn, ctx, force=True)
            await h.settle()
        await h.run(20)

        # The fragment's page on each channel alone, then beside a lookup of the superpage's
        mark = len(h.trace)
        for channel in range(3):
            slot = channel_slots(h, channel, 1)[0]
            h.request(slot.dtlb, slot.index, fragment_vpn, ctx, channel=channel)
            await h.settle()
        for channel, beside in ((0, 1), (1, 2), (2, 0)):
            first, second = slots_for(h, (channel, beside))
            h.request(first.dtlb, first.index, fragment_vpn, ctx, channel=channel)
            h.request(second.dtlb, second.index, superpage_vpn, ctx, channel=beside)
            await h.settle()
        items = [item for item in h.trace[mark:] if item.vpn == fragment_vpn]
        assert all(item.kind == "hit" for item in items), f"{label}: {[item.kind for item in items]}"
        wrong = [item.lane for item in items if entry_key(item.entry) != entry_key(superpage)]
        assert not wrong, f"{label}: answered from another entry than the superpage on lanes {wrong}"
        chosen += [item.lane for item in items]

        # The fragment was there all along
        h.bump_next = superpage["owner"]
        await h.run(3)
        h.request(1, 0, fragment_vpn, ctx)
        await h.settle()
        answer = h.slot(1, 0).answers[-1]
        assert answer[1] == "hit" and entry_key(answer[3]) == entry_key(fragment), (
            f"{label}: after the superpage was cleared the fragment's page answered {answer[1]}")

        # Clear both before the next round
        h.inval_pending = {"virt": 0, "g_stage": 0, "addr_valid": 1, "vpn": region, "asid_valid": 0,
                           "asid": 0, "vmid_valid": 0, "vmid": 0}
        await h.run(2)
        await quiet_fences(h)
    dut._log.info("superpage answers on lanes: %d on lane 0, %d on lane 1", chosen.count(0), chosen.count(1))
    assert set(chosen) == {0, 1}, f"superpage answers seen only on lanes {set(chosen)}"
    h.summary()


async def marked_lookup(h, vpn, ctx, kind, value, offset, beside):
    """Look a resident page up on channel 1, with a lookup of another page on another channel in the
    same cycle when beside is given, and a bump or invalidation taken offset cycles after the address
    cycle. Gives the watched lookup's first answer."""
    await make_hit(h, vpn, ctx)
    if beside is not None and not beside[2]:
        await make_hit(h, *beside[1])
    mark = len(h.trace)
    channels = [1] if beside is None else [1, beside[0]]
    watched, *others = slots_for(h, channels)
    h.request(watched.dtlb, watched.index, vpn, ctx, channel=1)
    if beside is not None:
        # A lookup that needs both ports shares its address cycle only with a force-walk request,
        # which takes a lane and no port
        channel, (other_vpn, other_ctx), force = beside
        h.request(others[0].dtlb, others[0].index, other_vpn, other_ctx, force=force, channel=channel)
    await h.step()
    taken = watched.accept_cycle
    assert taken == h.cycle, "the lookup was not taken at once"
    for _ in range(offset):
        await h.step()
    offer_event(h, kind, value)
    offered = h.cycle + 1
    await h.run(4)
    assert event_cycle(h, kind, offered) == offered, f"the {kind} offered in cycle {offered} was taken later"
    await h.settle()
    first = next((item for item in h.trace[mark:] if item.slot == watched.key), None)
    assert first is not None and first.grant == taken + 1, "the lookup was not granted at once"
    assert watched.answers[-1][1] in ("hit", "walk"), "the request was never answered"
    return first


@cocotb.test()
async def stale_marks_every_cycle(dut):
    """A bump, of any enclave, or a covering invalidation in the address, compare or answer cycle makes
    a lookup that would hit in the SRAM array or in the superpage array stale, on either lane, and a
    fence of another ASID in any of them changes nothing."""
    h = Harness(dut, 305)
    await h.reset()
    h.tables.fault_share = 0.0
    h.walk_delay = (6, 12)
    rng = random.Random(305)
    used = set()
    pages = []
    for number, size in enumerate((PageSize.SIZE_4K, PageSize.SIZE_64K, PageSize.SIZE_2M, PageSize.SIZE_1G)):
        ctx = (CONTEXTS[0], CONTEXTS[1])[number % 2]
        vpn, _ = plan_page(h, rng, ctx, size, size == PageSize.SIZE_64K, used)
        other, _ = plan_page(h, rng, ctx, PageSize.SIZE_4K, False, used)
        pages.append((size, vpn, ctx, other))
    await make_resident(h, [(vpn, ctx) for _, vpn, ctx, _ in pages] + [(other, ctx) for _, _, ctx, other in pages])

    seen = set()
    for size, vpn, ctx, other in pages:
        entry = h.tables.walk(vpn, ctx)["entry"]
        base = {"virt": int(ctx.virt), "g_stage": 0, "addr_valid": 0, "vpn": 0, "asid_valid": 0, "asid": 0,
                "vmid_valid": int(ctx.virt), "vmid": ctx.vmid}
        events = [("bump of the requester", "bump", ctx.enclave, "dropped"),
                  ("bump of another enclave", "bump", 5, "dropped"),
                  ("covering ASID fence", "inval", dict(base, asid_valid=1, asid=ctx.asid), "dropped"),
                  ("covering address fence", "inval", dict(base, addr_valid=1, vpn=vpn), "dropped"),
                  ("fence of another ASID", "inval", dict(base, asid_valid=1, asid=ctx.asid ^ 0x40), "hit")]
        if entry["owner"] != ctx.enclave:
            events.append(("bump of the owner", "bump", entry["owner"], "dropped"))
        for name, kind, value, expected in events:
            for offset, cycle in enumerate(("address", "compare", "answer")):
                force = size == PageSize.SIZE_64K
                for beside in (None, (0, (other, ctx), force), (2, (other, ctx), force)):
                    first = await marked_lookup(h, vpn, ctx, kind, value, offset, beside)
                    label = f"{size} page, {name} in the {cycle} cycle, lane {first.lane}"
                    assert first.kind == expected, f"{label}: answered {first.kind}"
                    seen.add((size, name, cycle, first.lane))
    lanes = {(size, name, cycle): set() for size, name, cycle, _ in seen}
    for size, name, cycle, lane in seen:
        lanes[(size, name, cycle)].add(lane)
    one_lane = [key for key, value in lanes.items() if value != {0, 1}]
    dut._log.info("%d (size, event, cycle) cases, each on both lanes but %s", len(lanes), one_lane)
    assert not one_lane, f"cases seen on one lane only: {one_lane}"
    h.summary()


# Superpage fill pipeline: pick in p, compare in p+1, choice in p+2, write at the end of p+3
SUPER_WRITE_AFTER_PICK = 3
async def fill_replay(dut, first_run=False):
    """Reset, fill the superpage array and hold one more walk that completes in a known cycle, as
    superpage_victim_race does, with short walks for the misses that follow."""
    h = Harness(dut, VICTIM_SEED)
    resident, new, completion = await full_array(h, first_run)
    h.walk_delay = (2, 2)
    return h, resident, new, completion


def lookups_by_grant(h, vpn, ctx, start, stop):
    """Lookups of one page granted in [start, stop), the stale ones included."""
    size = h.tables.layout(ctx, vpn)[0]
    return page_lookups(h, vpn, ctx, size, start, stop, kinds=("hit", "queued", "full", "dropped"))


def check_every_cycle(items, first, last, label):
    granted = {item.grant for item in items}
    gaps = [cycle for cycle in range(first, last + 1) if cycle not in granted]
    assert not gaps, f"{label}: no lookup addressed in cycles {gaps}"


async def calibrate_fill(dut):
    """Look the new page up every cycle around its completion and give the address cycle from which
    it hits, which the table makes the write cycle p+3, and the page that the fill evicted."""
    h, resident, new, completion = await fill_replay(dut, first_run=True)
    streams = Streams(h)
    streams.add(1, [new], completion - 2, completion + 14)
    await streams.run_until(completion + 16)
    await h.settle()
    items = lookups_by_grant(h, *new, completion - 1, completion + 15)
    hits = [item.grant for item in items if item.kind == "hit"]
    assert hits, "the filled page never hit"
    switch = hits[0]
    # Every miss holds a slot until its walk ends, so the stream may skip a cycle after the switch
    check_every_cycle(items, completion, switch + 1, "calibration")
    assert switch >= completion + 1 + SUPER_WRITE_AFTER_PICK, \
        f"the filled page hit in {switch}, before a pick after its completion in {completion}"
    late = [item.grant - switch for item in items if item.grant > switch and item.kind != "hit"]
    assert not late, f"the filled page missed at {late} cycles after its first hit"
    victims = await probe(h, resident)
    assert len(victims) == 1, f"the fill evicted {len(victims)} pages"
    h.summary()
    pick = switch - SUPER_WRITE_AFTER_PICK
    dut._log.info("completion in %d, first hit addressed in %d, so the pick was in %d", completion, switch, pick)
    return completion, pick, victims[0], new


@cocotb.test()
async def superpage_fill_cycle_table(dut):
    """The filled page and the page that the fill evicts are looked up in every cycle around a superpage
    fill, on either lane: the filled page hits from the write cycle p+3 on, and the evicted page hits up
    to p+2 and misses from p+3 on."""
    completion, pick, victim, _ = await calibrate_fill(dut)
    lanes = set()
    for new_channel, victim_channel in ((1, 0), (2, 0), (1, 2)):
        label = f"filled page on channel {new_channel}, evicted page on channel {victim_channel}"
        h, resident, new, again = await fill_replay(dut)
        assert again == completion, "the replay did not repeat the calibration"

        # Lookups of the evicted page addressed from p+1, whose hits the victim choice of p+2 does not
        # see. The filled page from p+1 on and the evicted page for four cycles, few enough misses
        # that neither stream runs out of slots.
        streams = Streams(h)
        streams.add(new_channel, [new], pick, completion + 14)
        streams.add(victim_channel, [victim], pick, pick + 4)
        await streams.run_until(completion + 16)
        await h.settle()
        evicted = await probe(h, resident)
        assert evicted == [victim], f"{label}: the fill evicted {[hex(vpn) for vpn, _ in evicted]}"

        news = lookups_by_grant(h, *new, completion - 1, completion + 15)
        olds = lookups_by_grant(h, *victim, pick, pick + 8)
        write = pick + SUPER_WRITE_AFTER_PICK
        check_every_cycle(news, pick + 1, write + 2, label)
        check_every_cycle(olds, pick + 1, write + 1, label)
        wrong = [f"filled page addressed in p{item.grant - pick:+d} {item.kind}" for item in news
                 if (item.kind == "hit") != (item.grant >= write)]
        wrong += [f"evicted page addressed in p{item.grant - pick:+d} {item.kind}" for item in olds
                  if (item.kind == "hit") != (item.grant < write)]
        assert not wrong, f"{label}: {wrong}"
        lanes |= {(item.lane, "filled") for item in news if write - 1 <= item.grant <= write}
        lanes |= {(item.lane, "evicted") for item in olds if write - 1 <= item.grant <= write}
        h.summary()
    dut._log.info("pick p = completion %+d; (lane, page) seen at p+2 and p+3: %s", pick - completion, sorted(lanes))
    assert {lane for lane, _ in lanes} == {0, 1}, f"lookups at the switch only on lanes {lanes}"


@cocotb.test()
async def superpage_fill_events(dut):
    """A bump or an invalidation, covering the fill's context or not, in each cycle from a superpage
    fill's completion to the one after its write, with the filled page looked up every cycle: up to the
    write cycle it drops the fill, after the write a covering one clears the entry, and every lookup with
    the event in its three cycles is stale when the event is a bump or covers it. A bump waits, as the
    epoch unit makes it, while a walk result is announced or delivered."""
    completion, pick, _, (vpn, ctx) = await calibrate_fill(dut)
    base = {"virt": int(ctx.virt), "g_stage": 0, "addr_valid": 0, "vpn": 0, "asid_valid": 1, "asid": ctx.asid,
            "vmid_valid": int(ctx.virt), "vmid": ctx.vmid}
    events = (("bump of the requester", "bump", ctx.enclave, True),
              ("bump of another enclave", "bump", 5, False),
              ("fence of its ASID", "inval", base, True),
              ("fence of another ASID", "inval", dict(base, asid=ctx.asid ^ 0x40), False))
    write = pick + SUPER_WRITE_AFTER_PICK
    steps = {pick - 1: "waiting", pick: "pick", pick + 1: "compare", pick + 2: "choice", write: "write",
             write + 1: "after the write"}
    table = []
    placed = set()
    for name, kind, value, covers in events:
        for offered in range(completion + 1, write + 2):
            h, _, new, again = await fill_replay(dut)
            assert again == completion, "the replay did not repeat the calibration"
            h.bump_after_results = True
            # The filled page from the pick on, few enough misses that the stream keeps its slots
            streams = Streams(h)
            streams.add(1 + offered % 2, [new], pick - 1, completion + 16)
            await streams.run_until(completion + 18,
                                    lambda cycle: cycle == offered and offer_event(h, kind, value))
            await h.settle()
            event = event_cycle(h, kind, offered)
            label = f"{name} in p{event - pick:+d} ({steps.get(event, 'later')})"
            items = lookups_by_grant(h, vpn, ctx, completion - 1, completion + 17)
            check_every_cycle(items, pick, write + 3, label)
            placed.add((name, event - pick))

            # Up to the write cycle the event drops the fill, after it a covering one clears the entry
            written = event > write
            wrong = []
            for item in items:
                stale = (kind == "bump" or covers) and item.grant <= event <= item.grant + 2
                present = written and item.grant >= write and not (covers and item.grant > event)
                if stale != (item.kind == "dropped"):
                    wrong.append(f"p{item.grant - pick:+d} {item.kind}")
                elif not stale and (item.kind == "hit") != present:
                    wrong.append(f"p{item.grant - pick:+d} {item.kind}")
            assert not wrong, f"{label}: {wrong}"
            table.append(f"{label}: " + " ".join(f"p{item.grant - pick:+d}{item.kind[0]}{item.lane}" for item in items
                                                 if pick - 1 <= item.grant <= write + 4))
            h.summary()
    for line in table:
        dut._log.info("%s", line)
    for name, _, _, _ in events:
        dut._log.info("%s placed in p%s", name, ", p".join(f"{offset:+d}" for _, offset in sorted(
            item for item in placed if item[0] == name)))
    missing = [(name, offset) for name, kind, _, _ in events if kind == "inval"
               for offset in range(SUPER_WRITE_AFTER_PICK + 2) if (name, offset) not in placed]
    assert not missing, f"invalidations never taken in these cycles of the fill: {missing}"
    assert any(name.startswith("bump") and offset <= SUPER_WRITE_AFTER_PICK for name, offset in placed), \
        "no bump fell in a cycle of the fill up to its write"


# A rewrite of an entry makes its way miss in the cycle after the write, which a lookup of the
# written set in a channel can hold back until the next hold cycle
REFILL_MISS_WINDOW = 16


@cocotb.test()
async def flag_stale_64k(dut):
    """A 64 KiB entry is written while lookups of other 4 KiB pages of its page, whose 64 KiB probe set
    is the entry's, wait in their channels. Each lookup hits or misses and walks, one taken at the end of
    the write cycle or later and addressed two cycles after it or later hits, and after the walks' fills
    the set holds exactly one entry of the page."""
    h = Harness(dut, 306)
    await h.reset()
    h.tables.fault_share = 0.0
    rng = random.Random(306)
    ctx = CONTEXTS[0]
    new_owner, old_owner = 3, 0
    window = []
    await h.run(20)
    for number, set_large in enumerate(0x11 * k for k in range(16)):
        # The direct lookups keep the data TLB's slots, and the others start at different cycles on
        # the instruction TLB's channel, so that some of them wait across the write
        direct_channel, other_channel = 1 + number % 2, 0
        other_start = (1, 4, 7, 10, 13)[number % 5]
        label = f"set {set_large:#04x}, direct lookups on channel {direct_channel}, others from {other_start:+d}"

        # Page P in set S. The direct page's 4 KiB probe reads S, so it sees the entry from w+2 on
        # whatever the flag, while the other pages of P read S only with the flag set.
        base = (rng.randrange(1 << 20) << 12) | (set_large << 4)
        h.tables.force_size(ctx, base, PageSize.SIZE_64K, PageSize.SIZE_64K)
        h.tables.force_owner(ctx, base, old_owner)
        direct = base | (set_large & 0xF)
        others = [(base | low, ctx) for low in range(16) if low != set_large & 0xF]
        completion = await complete_at(h, base | 0x9, ctx, 2)

        # Walks taken from now on find P remapped to another frame and owner
        h.tables.remap(ctx, base)
        h.tables.force_owner(ctx, base, new_owner)
        h.walk_delay = (1, 2)
        mark = len(h.trace)
        streams = Streams(h)
        streams.add(direct_channel, [(direct, ctx)], completion + 1, completion + 40)
        streams.add(other_channel, others, completion + other_start, completion + 40)
        await streams.run_until(completion + 42)
        await h.settle()
        await h.run(20)

        # The write cycle w lies between the last direct miss and the first direct hit
        items = [item for item in h.trace[mark:] if item.vpn // 16 == base // 16 and item.ctx == ctx
                 and item.taken > completion]
        directs = [item for item in items if item.vpn == direct]
        hits = [item.grant for item in directs if item.kind == "hit"]
        assert hits, f"{label}: the direct page never hit"
        first_hit = hits[0]
        last_miss = max((item.grant for item in directs if item.kind != "hit" and item.grant < first_hit),
                        default=completion)
        # A later walk of P rewrites its entry, and the rewritten way reads as invalid in the
        # cycle after that write, which comes a few cycles after the walk's completion
        refills = [cycle for cycle, vpn, walk_ctx in h.completion_cycles
                   if vpn // 16 == base // 16 and walk_ctx == ctx and cycle > completion]
        late = [item.grant for item in directs if item.grant > first_hit and item.kind != "hit"
                and not any(item.grant - REFILL_MISS_WINDOW <= cycle <= item.grant - SRAM_WRITE_AFTER_COMPLETION - 1
                            for cycle in refills)]
        assert not late, f"{label}: the direct page missed in {late} after hitting in {first_hit}"

        dut._log.info("%s: completion in %d, direct misses to %d and hits from %d, others %s", label, completion,
                      last_miss, first_hit, " ".join(f"{item.taken}/{item.grant}{item.kind[0]}" for item in items
                                                     if item.vpn != direct and item.grant <= first_hit + 4))

        # The written way reads as invalid in w+1, so w + 2 <= first_hit and last_miss <= w + 1. The
        # fill was picked in p <= w - 3 and the flag reads 1 from p+2, so a lookup taken at the end of w
        # or later and addressed from w+2 on hits, one addressed in w+1 or earlier cannot see the
        # entry, and one taken by p+1 and addressed from w+2 on may do either.
        for item in items:
            assert item.kind in ("hit", "queued", "full"), f"{label}: a lookup answered {item.kind}"
            if item.vpn == direct:
                continue
            rewritten = any(item.grant - REFILL_MISS_WINDOW <= cycle <= item.grant - SRAM_WRITE_AFTER_COMPLETION - 1
                            for cycle in refills)
            if item.taken >= first_hit - 2 and item.grant >= first_hit and item.kind != "hit" and not rewritten:
                raise AssertionError(f"{label}: a lookup taken at the end of {item.taken} and addressed in "
                                     f"{item.grant}, after the write at {first_hit - 2} or earlier, answered {item.kind}")
            if item.grant <= last_miss and item.kind == "hit":
                raise AssertionError(f"{label}: a lookup addressed in {item.grant}, before the write, hit")
            if item.taken <= last_miss and item.grant >= first_hit:
                window.append((set_large, item.kind))

        # Exactly one entry of P: after the walks that followed the remap, a bump of the new owner
        # must leave nothing of P to hit
        rewalked = any(vpn // 16 == base // 16 and walk_ctx == ctx and cycle > completion
                       for cycle, vpn, walk_ctx in h.completion_cycles)
        for vpn in (direct, others[number % len(others)][0]):
            h.request(1, 0, vpn, ctx)
            await h.settle()
            answer = h.slot(1, 0).answers[-1]
            assert answer[1] == "hit", f"{label}: page {vpn:#x} answered {answer[1]} after the walks"
            owner = answer[3]["owner"]
            assert owner == (new_owner if rewalked else old_owner), f"{label}: the page answered from owner {owner}"
        if rewalked:
            h.bump_next = new_owner
            await h.run(3)
            h.walk_delay = (100, 100)
            for index, vpn in enumerate((direct, others[number % len(others)][0])):
                h.request(1, index, vpn, ctx)
            await h.run(8)
            for index, vpn in enumerate((direct, others[number % len(others)][0])):
                answer = h.slot(1, index).answers[-1]
                owner = answer[3]["owner"] if answer[3] else None
                assert answer[1] == "queued", \
                    f"{label}: page {vpn:#x} still answered {answer[1]} from owner {owner} after the bump of owner {new_owner}"
            await h.settle()
        h.walk_delay = (20, 20)
    dut._log.info("lookups that waited in their channel across the write, (set, answer): %s", window)
    assert window, "no lookup waited in its channel across the write"
    h.summary()


async def move_pointer(h, channel, page):
    """A lone lookup on one channel, which leaves the round-robin pointer at the channel after it."""
    slot = slots_for(h, [channel])[0]
    h.request(slot.dtlb, slot.index, *page, channel=channel)
    await h.settle()
    await h.run(2)


@cocotb.test()
async def three_ports_consecutive_cycles(dut):
    """Fetch, load and store miss together in consecutive cycles, every lookup an L2 hit: four probes
    and then three, and three probes in each of three cycles, from every round-robin start. The misses
    whose lookups fit into two lanes and two probes a cycle by their t+2 answer by t+4, and the one
    lookup of the last cycle that does not fit, a known missed target, by t+5. The answer cycles,
    counted from each miss, are printed."""
    h = Harness(dut, 307)
    await h.reset()
    h.tables.fault_share = 0.0
    rng = random.Random(307)
    ctx = CONTEXTS[2]
    used = set()
    cases = {"four probes in t, three in t+1": ((True, False, False), (False, False, False)),
             "three probes in each of t, t+1 and t+2": ((False, False, False),) * 3}
    # Latest answer cycle, counted from the miss, of each cycle's misses
    bounds = {"four probes in t, three in t+1": (HIT_LATENCY, PROBE_BOUND_LATENCY),
              "three probes in each of t, t+1 and t+2": (HIT_LATENCY, HIT_LATENCY, PROBE_BOUND_LATENCY)}
    plans = []
    fills = []
    for name, cycles in cases.items():
        for before in range(3):
            pages = []
            for flags in cycles:
                row = []
                for flagged in flags:
                    vpn, page_fills = plan_page(h, rng, ctx, PageSize.SIZE_4K, flagged, used)
                    row.append((vpn, ctx))
                    fills += page_fills
                pages.append(row)
            plans.append((name, before, pages))
    other, other_fills = plan_page(h, rng, ctx, PageSize.SIZE_4K, False, used)
    for start in range(0, len(fills), 24):
        await make_resident(h, fills[start:start + 24])
    await make_resident(h, other_fills)

    figures = {}
    late = []
    for name, before, pages in plans:
        await move_pointer(h, before, (other, ctx))
        sent = []
        for row in pages:
            for channel, (slot, page) in enumerate(zip(slots_for(h, range(3)), row)):
                h.request(slot.dtlb, slot.index, *page, channel=channel)
                sent.append((slot, h.cycle + 1))
            await h.step()
        await h.settle()
        latencies = []
        for number, (slot, missed) in enumerate(sent):
            answer = next(answer for answer in slot.answers if answer[0] > missed)
            assert answer[1] == "hit", f"{name}: a resident page answered {answer[1]}"
            latencies.append(answer[0] - missed)
            late.extend([f"{name}, pointer at {before}: miss {number} answered in t+{latencies[-1]}"]
                        if latencies[-1] > bounds[name][number // 3] else [])
        figures.setdefault(name, []).append((before, latencies))
    for name, runs in figures.items():
        worst = max(max(latencies) for _, latencies in runs)
        dut._log.info("%s: latest answer cycle t+%d; (pointer channel, answer cycles from each miss in "
                      "fetch, load, store order per cycle) %s", name, worst, runs)
    assert not late, f"{len(late)} misses past their bound: {late}"
    h.summary()


@cocotb.test()
async def three_ports_beside_fill_hold(dut):
    """A fill waits for a port while the load port's two-probe lookups take both, and fetch, load and
    store then miss together with one probe each, at several distances from the fill's hold. Three
    probes meet the target with a hold cycle in their window, so each answers by t+4 when the trio has
    the ports to itself. The answer cycles and the cycles without a grant are printed."""
    h = Harness(dut, 308)
    await h.reset()
    h.tables.fault_share = 0.0
    rng = random.Random(308)
    ctx = CONTEXTS[0]
    used = set()
    streamed = []
    fills = []
    for _ in range(6):
        vpn, page_fills = plan_page(h, rng, ctx, PageSize.SIZE_4K, True, used)
        streamed.append((vpn, ctx))
        fills += page_fills
    trios = []
    for _ in range(10):
        row = []
        for _ in range(3):
            vpn, page_fills = plan_page(h, rng, ctx, PageSize.SIZE_4K, False, used)
            row.append((vpn, ctx))
            fills += page_fills
        trios.append(row)
    for start in range(0, len(fills), 24):
        await make_resident(h, fills[start:start + 24])

    figures = []
    for lead, row in enumerate(trios):
        # A walk of a new page completes, and its fill waits while the load channel takes both ports
        vpn, _ = plan_page(h, rng, ctx, PageSize.SIZE_4K, False, used)
        completion = await complete_at(h, vpn, ctx, 4)
        trio_cycle = completion + lead
        streams = Streams(h)
        streams.add(1, streamed, completion - 4, trio_cycle)
        await streams.run_until(trio_cycle - 1)
        sent = []
        for channel, (slot, page) in enumerate(zip(slots_for(h, range(3)), row)):
            h.request(slot.dtlb, slot.index, *page, channel=channel)
            sent.append((slot, trio_cycle))
        await h.step()
        await h.settle()
        latencies = []
        for slot, missed in sent:
            answer = next(answer for answer in slot.answers if answer[0] > missed)
            assert answer[1] == "hit", f"trio {lead}: a resident page answered {answer[1]}"
            latencies.append(answer[0] - missed)
        holds = [cycle - trio_cycle for cycle in h.idle_cycles(completion, trio_cycle + 6)]
        shared = (any(item.grant >= trio_cycle + 1 for item in h.trace if (item.vpn, item.ctx) in streamed)
                  or any(slot.first_valid != trio_cycle for slot, _ in sent))
        figures.append((lead, latencies, holds, shared))
        assert shared or max(latencies) <= HIT_LATENCY, \
            f"trio {lead}: answer cycles {latencies} from the miss, cycles without a grant {holds}"
    worst = max(max(latencies) for _, latencies, _, _ in figures)
    dut._log.info("latest answer cycle t+%d; (trio from completion +k, answer cycles from the miss, cycles "
                  "without a grant from the miss, a load lookup granted after the miss) %s", worst, figures)
    h.summary()


@cocotb.test()
async def waiting_fill_dropped(dut):
    """An SRAM fill waits in the miss queue behind an earlier fill whose write is held by lookups of its
    set. A bump of the waiting fill's owner, which is not its requester, or a fence that covers it,
    taken in any cycle of that wait, leaves no entry that the page can hit."""
    h = Harness(dut, 309)
    await h.reset()
    h.tables.fault_share = 0.0
    rng = random.Random(309)
    ctx = CONTEXTS[0]
    owner = 5
    used = set()
    blockers = []
    fills = []
    for _ in range(4):
        vpn, page_fills = plan_page(h, rng, ctx, PageSize.SIZE_4K, False, used)
        blockers.append((vpn, ctx))
        fills += page_fills
    await make_resident(h, fills)

    fence = {"virt": 0, "g_stage": 0, "addr_valid": 1, "vpn": 0, "asid_valid": 1, "asid": ctx.asid,
             "vmid_valid": 0, "vmid": 0}
    outcomes = []
    for kind in ("bump", "inval"):
        for delay in range(3, 13):
            # The earlier fill goes to the set that the blocker pages' lookups probe
            blocker_vpn = blockers[delay % len(blockers)][0]
            first = (rng.randrange(1 << 20) << 12) | (blocker_vpn & 0xFF)
            h.tables.force_size(ctx, first, PageSize.SIZE_4K, PageSize.SIZE_4K)
            page, _ = plan_page(h, rng, ctx, PageSize.SIZE_4K, False, used)
            h.tables.force_owner(ctx, page, owner)
            value = owner if kind == "bump" else dict(fence, vpn=page)
            await quiet_fences(h)

            h.walk_delay = (1000, 1000)
            h.request(1, 6, first, ctx)
            h.request(1, 7, page, ctx)
            await h.run(6)
            completion = h.cycle + 10
            await walk_due_at(h, first, ctx, completion)
            await walk_due_at(h, page, ctx, completion + 1)
            h.walk_delay = (20, 20)

            streams = Streams(h)
            streams.add(2, [(blocker_vpn, ctx)], completion - 2, completion + 16)
            event = completion + 1 + delay
            await streams.run_until(completion + 18, lambda cycle: cycle == event and offer_event(h, kind, value))
            await h.settle()
            assert event_cycle(h, kind, event) == event, f"{kind} {delay}: the event was not taken at once"
            assert kind != "bump" or event not in h.epoch_busy_cycles, f"bump {delay}: offered while the L2 was busy"
            await quiet_fences(h)
            await h.run(10)

            h.walk_delay = (100, 100)
            h.request(1, 6, page, ctx)
            await h.run(6)
            answer = h.slot(1, 6).answers[-1]
            outcomes.append((kind, event - completion, answer[1]))
            assert answer[1] == "queued", (f"{kind} taken {event - completion} cycles after the first completion: the page answered "
                                           f"{answer[1]} from owner {answer[3]['owner'] if answer[3] else None}")
            await h.settle()
            h.walk_delay = (20, 20)
    dut._log.info("(event, cycles after the first completion, answer) %s", outcomes)
    h.summary()


@cocotb.test()
async def grant_bounds_during_sweep(dut):
    """Every channel holds two requests, mixing lookups that need both ports and lookups that need one,
    while a VMID sweep runs and fills wait for ports, so that hold cycles recur: every request is still
    granted within three cycles of becoming the oldest of its channel and seven of being taken."""
    h = Harness(dut, 310)
    await h.reset()
    h.tables.fault_share = 0.0
    h.walk_delay = (4, 8)
    rng = random.Random(310)
    ctx = CONTEXTS[0]
    used = set()
    pages = {}
    fills = []
    for flagged in (True, False):
        pages[flagged] = []
        for _ in range(8):
            vpn, page_fills = plan_page(h, rng, ctx, PageSize.SIZE_4K, flagged, used)
            pages[flagged].append((vpn, ctx))
            fills += page_fills
    await make_resident(h, fills)

    # Needs of each channel's requests in turn, as in the review's trace: 2 and 1, 1 and 1, 2 and 1
    patterns = ((True, False), (False, False), (True, False))
    fence = {"virt": 0, "g_stage": 1, "addr_valid": 0, "vpn": 0, "asid_valid": 0, "asid": 0,
             "vmid_valid": 1, "vmid": CONTEXTS[1].vmid}
    idle = []
    for round_number in range(4):
        await quiet_fences(h)
        await h.run(10)
        start = h.cycle + 1
        h.inval_pending = dict(fence)
        streams = Streams(h)
        for channel, needs in enumerate(patterns):
            plan = []
            for turn in range(24):
                flagged = needs[turn % 2]
                plan.append(pages[flagged][(channel * 3 + turn + round_number) % len(pages[flagged])])
            streams.add(channel, plan, start + round_number, start + 140)

        # Misses of new pages on the load channel's pattern, so that fills wait behind the sweep
        misses = []
        for number in range(4):
            vpn, _ = plan_page(h, rng, ctx, PageSize.SIZE_4K, False, used)
            misses.append((vpn, ctx))

        def add_miss(cycle, misses=misses, start=start):
            if misses and (cycle - start) % 30 == 5:
                slot = next((slot for slot in h.dtlb if slot.state == "idle"), None)
                if slot is not None:
                    h.request(slot.dtlb, slot.index, *misses.pop(), channel=1)
        await streams.run_until(start + 150, add_miss)
        await h.settle()
        idle.append(len(h.idle_cycles(start, start + 140)))
    dut._log.info("cycles with requests waiting and no grant, per round: %s; channels full in %s cycles",
                  idle, h.full_cycles)
    assert h.busy_cycles >= 4 * 100, f"the sweeps ran for only {h.busy_cycles} cycles"
    assert min(h.full_cycles) > 0, f"channels full in only {h.full_cycles} cycles"
    h.summary()


# Superpage replacement as the interface specification gives it
SUPER_ENTRIES = 64


class SuperpageReplacement:
    """Entries and used marks of the superpage array, one lookup or fill at a time."""

    def __init__(self):
        self.pages = [None] * SUPER_ENTRIES
        self.used = [False] * SUPER_ENTRIES

    def mark(self, index):
        self.used[index] = True
        if all(self.used):
            self.used = [False] * SUPER_ENTRIES
            self.used[index] = True

    def lookup(self, page):
        if page not in self.pages:
            return False
        self.mark(self.pages.index(page))
        return True

    def fill(self, page):
        if page in self.pages:
            index = self.pages.index(page)
        elif None in self.pages:
            index = self.pages.index(None)
        else:
            index = self.used.index(False)
        self.pages[index] = page
        self.mark(index)
        return index


async def lookup_alone(h, vpn, ctx):
    """Look one page up with nothing else in flight and give the kind of its last answer."""
    mark = len(h.trace)
    h.request(1, 0, vpn, ctx, channel=1)
    await h.settle()
    await h.run(6)
    answers = [item for item in h.trace[mark:] if item.vpn == vpn and item.ctx == ctx]
    return answers[-1].kind if answers else None


@cocotb.test()
async def superpage_replacement_order(dut):
    """Fills into a full superpage array replace the first entry not used since the used marks last rolled over."""
    h = Harness(dut, 223)
    await h.reset()
    h.tables.fault_share = 0.0
    h.walk_delay = (4, 8)
    rng = random.Random(223)
    contexts = (CONTEXTS[0], CONTEXTS[1], CONTEXTS[2], CONTEXTS[4])
    taken = []
    pages = []
    for index in range(SUPER_ENTRIES + 4):
        size = SUPER_SIZES[index % 3]
        ctx = contexts[index % len(contexts)]
        vpn = super_vpn(rng, size, taken)
        taken.append((vpn, size))
        h.tables.force_size(ctx, vpn, size, size)
        pages.append((vpn, ctx))
    model = SuperpageReplacement()
    mismatches = []

    async def fill(page):
        h.tables.fault_all = False
        kind = await lookup_alone(h, *page)
        assert kind == "queued", f"page {page[0]:#x} answered {kind} before its fill"
        model.fill(page)
        h.tables.fault_all = True

    # Every later miss ends in a fault, which installs nothing
    async def look(page, step):
        expected = model.lookup(page)
        kind = await lookup_alone(h, *page)
        if (kind == "hit") != expected:
            mismatches.append((step, f"{page[0]:#x}", kind, "hit" if expected else "miss"))

    # The 64th fill uses the last unmarked entry, so the marks roll over to that entry alone
    for page in pages[:SUPER_ENTRIES]:
        await fill(page)
    for page in pages[:10]:
        await look(page, "after the first fills")
    await fill(pages[SUPER_ENTRIES])
    await fill(pages[SUPER_ENTRIES + 1])

    # Uses of entries 12 to 62 mark every entry, and the marks roll over to entry 62 alone
    for page in pages[12:SUPER_ENTRIES - 1]:
        await look(page, "before the rollover")
    await fill(pages[SUPER_ENTRIES + 2])
    await fill(pages[SUPER_ENTRIES + 3])
    for page in pages:
        await look(page, "final probe")
    dut._log.info("superpage entries replaced: %s",
                  [index for index, page in enumerate(pages) if page not in model.pages])
    assert not mismatches, f"{len(mismatches)} lookups disagree with the replacement rule, first: {mismatches[:4]}"
    h.summary()


# Hold cycles in the window of three misses of one cycle
# Background work that finds no free port in four cycles makes the next cycle a hold cycle.
HOLD_AFTER_WAITS = 4
HOLD_PROBE_CASES = tuple(flags for flags in PROBE_CASES if sum(2 if flag else 1 for flag in flags) >= 4)
# Latest answer cycle of a lookup, counted from the miss, that the design notes give with a hold in
# t+1 or t+2: the last lookup is granted in t+3 with four probes and in t+4 with five or six.
HOLD_LATENCY = {4: 5, 5: 6, 6: 6}
PROBE_NAMES = {4: "four", 5: "five", 6: "six"}
# A VMID sweep of a guest that no page of the test belongs to, and the cycles allowed to see its holds
SWEEP_FENCE = {"virt": 0, "g_stage": 1, "addr_valid": 0, "vpn": 0, "asid_valid": 0, "asid": 0,
               "vmid_valid": 1, "vmid": CONTEXTS[1].vmid}
SWEEP_WATCH = 60


def report_target(name, measured, target):
    print(f"TARGET {name} measured={measured} target<={target}", flush=True)
    return measured <= target


async def hold_in_window(dut):
    """Fetch, load and store miss in one cycle t on resident 4 KiB pages whose lookups need four to six
    probes, while a fill or a sweep waits for a port behind the load channel's two-probe lookups so
    that its hold cycle falls in t+1 or t+2. Gives each round's (background, probes, hold offset, flags,
    answer cycles from the miss) for the rounds that had the hold in their window, and the problems
    found."""
    h = Harness(dut, 312)
    await h.reset()
    h.tables.fault_share = 0.0
    rng = random.Random(312)
    ctx = CONTEXTS[0]
    used = set()
    streamed = []
    fills = []
    for _ in range(6):
        vpn, page_fills = plan_page(h, rng, ctx, PageSize.SIZE_4K, True, used)
        streamed.append((vpn, ctx))
        fills += page_fills
    rounds = []
    for flags in HOLD_PROBE_CASES:
        for offset in (1, 2):
            row = []
            for flagged in flags:
                vpn, page_fills = plan_page(h, rng, ctx, PageSize.SIZE_4K, flagged, used)
                row.append((vpn, ctx))
                fills += page_fills
            rounds.append((flags, offset, row))
    for start in range(0, len(fills), 24):
        await make_resident(h, fills[start:start + 24])
    two_probe = set(streamed) | {page for flags, _, row in rounds for flagged, page in zip(flags, row) if flagged}

    figures = []
    problems = []
    for (flags, offset, row), background in ((round_plan, background) for round_plan in rounds
                                             for background in ("fill", "sweep")):
        probes = sum(2 if flagged else 1 for flagged in flags)
        label = f"{background}, {probes} probes {flags}, hold in t+{offset}"
        await quiet_fences(h)
        await h.run(10)
        streams = Streams(h)
        if background == "fill":
            # A walk of a new page completes in b-1, its fill is picked in b and asks for a port from
            # b+1, while the load channel's two-probe lookups take both ports up to the miss cycle and
            # the trio's after it
            vpn, _ = plan_page(h, rng, ctx, PageSize.SIZE_4K, False, used)
            completion = await complete_at(h, vpn, ctx, 4)
            base = completion + 1
            mark = len(h.trace)
            streams.add(1, streamed, completion - 4, base + SWEEP_WATCH)
        else:
            # The sweep's steps wait behind the same lookups, so hold cycles recur. A hold shows on the
            # ports as a cycle in which the waiting two-probe lookup is not granted, and the counter
            # starts from zero after it, in b.
            mark = len(h.trace)
            first = h.cycle + 1
            streams.add(1, streamed, first, first + SWEEP_WATCH)
            h.inval_pending = dict(SWEEP_FENCE)
            holds = []
            while len(holds) < 2 and h.cycle < first + SWEEP_WATCH:
                streams.feed()
                await h.step()
                if h.cycle - 1 in h.waiting_cycles and h.cycle - 1 not in h.grant_cycles:
                    holds.append(h.cycle - 1)
            if len(holds) < 2:
                problems.append(f"{label}: only {len(holds)} hold cycles in {SWEEP_WATCH} cycles of the sweep")
                await streams.run_until(first + SWEEP_WATCH)
                await h.settle()
                continue
            base = holds[-1]
        hold = base + 1 + HOLD_AFTER_WAITS
        missed = hold - offset
        streams.plans[1] = (streamed, streams.plans[1][1], missed)
        await streams.run_until(missed - 1)
        slots = slots_for(h, range(3))
        for channel, (slot, page) in enumerate(zip(slots, row)):
            h.request(slot.dtlb, slot.index, *page, channel=channel)
        await h.step()
        await h.settle()

        # Placement: the trio is taken in its miss cycle and alone after it
        items = h.trace[mark:]
        keys = [slot.key for slot in slots]
        trio = [next(item for item in items if item.slot == key and item.grant > missed) for key in keys]
        for channel, slot in enumerate(slots):
            if slot.first_valid != missed or slot.accept_cycle != missed:
                problems.append(f"{label}: channel {channel} offered in {slot.first_valid} and taken in "
                                f"{slot.accept_cycle}, not in the miss cycle {missed}")
        late_stream = [item.grant for item in items if (item.vpn, item.ctx) in streamed and item.grant > missed]
        if late_stream:
            problems.append(f"{label}: load-channel lookups granted in {late_stream}, after the miss cycle {missed}")

        # The wait rule: when lookups take both ports in b+1 to b+4, the background work finds no port
        # in four cycles running and b+5 is a hold cycle, which grants one probe at most. A trio whose
        # first grant leaves a port free in t+1 lets the background work have it, so it has no hold in
        # its window and is left out of the figures.
        granted = {}
        for item in items:
            granted[item.grant] = granted.get(item.grant, 0) + (2 if (item.vpn, item.ctx) in two_probe else 1)
        short = [cycle - base for cycle in range(base + 1, hold) if granted.get(cycle, 0) != 2]
        placed = not short
        waiting = [item for item in trio if item.grant > hold]
        if placed and (granted.get(hold, 0) > 1 or not waiting):
            problems.append(f"{label}: {granted.get(hold, 0)} probes granted in b+{hold - base}, "
                            f"the hold cycle, with {len(waiting)} of the trio still waiting")

        latencies = []
        for channel, (slot, item) in enumerate(zip(slots, trio)):
            answer = next(answer for answer in slot.answers if answer[0] > missed)
            if answer[1] != "hit":
                problems.append(f"{label}: channel {channel} answered {answer[1]} on a resident page")
            if answer[0] != item.grant + 2:
                problems.append(f"{label}: channel {channel} granted in {item.grant} and answered in {answer[0]}")
            latencies.append(answer[0] - missed)
        if max(latencies) > HOLD_LATENCY[probes]:
            problems.append(f"{label}: answer cycles t+{latencies}, later than the design notes' "
                            f"t+{HOLD_LATENCY[probes]}")
        if placed:
            figures.append((background, probes, offset, flags, latencies))
        dut._log.info("%s: b = %d, miss in b%+d, grants from the miss %s, answer cycles t+%s%s", label,
                      base, missed - base, [item.grant - missed for item in trio], latencies,
                      "" if placed else f", left out because a port was free in b+{short}")
    for background in ("fill", "sweep"):
        for probes in sorted(HOLD_LATENCY):
            for offset in (1, 2):
                if not any(figure[:3] == (background, probes, offset) for figure in figures):
                    problems.append(f"no round with {probes} probes had a {background} hold in t+{offset}")
    h.summary()
    return figures, problems


@cocotb.test()
async def hold_in_probe_window(dut):
    """A fill's or a sweep's hold cycle falls in t+1 or t+2 of fetch, load and store misses of cycle t that
    need four, five or six probes. The hold comes where the wait rule puts it, every lookup hits, and the last is
    answered by t+5 with four probes and by t+6 with more, as the design notes give."""
    figures, problems = await hold_in_window(dut)
    for probes in sorted(HOLD_LATENCY):
        chosen = [figure for figure in figures if figure[1] == probes]
        worst = max(max(latencies) for _, _, _, _, latencies in chosen)
        dut._log.info("%d probes: last answer cycle t+%d; (background, hold offset, flags, answer cycles) %s",
                      probes, worst, [(background, offset, flags, latencies)
                                      for background, _, offset, flags, latencies in chosen])
    assert not problems, f"{len(problems)} problems: {problems}"


@cocotb.test()
async def hold_in_probe_window_target(dut):
    """The L2-hit target for the misses of hold_in_probe_window: each refills the L1 by t+4, which is its
    answer cycle here, and reaches the core in t+5. The figures are printed as TARGET lines."""
    figures, problems = await hold_in_window(dut)
    assert not problems, f"{len(problems)} problems: {problems}"
    missed = []
    for probes in sorted(HOLD_LATENCY):
        for offset in (1, 2):
            refill = max(max(latencies) for _, count, at, _, latencies in figures if (count, at) == (probes, offset))
            name = f"{PROBE_NAMES[probes]}_probes_hold_t{offset}"
            ok = report_target(f"l2_hit_refill_{name}", refill, HIT_LATENCY)
            ok &= report_target(f"l2_hit_answer_{name}", refill + 1, HIT_LATENCY + 1)
            if not ok:
                missed.append(f"{name}: refill in t+{refill}, answer in t+{refill + 1}")
    assert not missed, f"L2-hit target missed: {missed}"


# A lookup whose 64 KiB flag was read before a 64 KiB fill of its set, addressed after the write
async def offer_plan(h, plan, stop):
    """Offer each planned request in its cycle, up to the given cycle. The plan maps a cycle to
    (slot, vpn, context, force walk, channel) items."""
    while h.cycle < stop:
        for slot, vpn, ctx, force, channel in plan.get(h.cycle + 1, ()):
            h.request(slot.dtlb, slot.index, vpn, ctx, force=force, channel=channel)
        await h.step()


@cocotb.test()
async def flag_window_64k_miss(dut):
    """A 64 KiB fill of page P into set S, whose walk completes in c, is picked in c+1 and written in
    c+4, while a lookup of another 4 KiB page of P, taken at the end of c+2 with the flag of S clear,
    waits in its channel behind force-walk lookups that take both lanes and no port. It is addressed in
    c+5, the cycle after the write, which a lookup of P that probes S shows by hitting in c+6. The
    written way reads as invalid in c+5, so the waiting lookup misses and walks, a lookup of P taken
    after c+2 and addressed in c+6 hits, no lookup returns a wrong entry, and afterwards the set holds
    exactly one entry of P. The channel holds the waiting lookup no later than c+5, so no lookup with a
    clear flag is addressed two or more cycles after the write here."""
    h = Harness(dut, 313)
    await h.reset()
    h.tables.fault_share = 0.0
    rng = random.Random(313)
    ctx = CONTEXTS[0]
    old_owner, new_owner = 2, 3
    channels = (0, 1, 2) * 3
    used = set()
    for number in range(len(channels)):
        used |= {number << 4 | low for low in range(16)}
    ahead = []
    fills = []
    for _ in range(3):
        vpn, page_fills = plan_page(h, rng, ctx, PageSize.SIZE_4K, False, used)
        ahead.append(vpn)
        fills += page_fills
    await make_resident(h, fills)
    forced = []
    for _ in range(4):
        vpn, _ = plan_page(h, rng, ctx, PageSize.SIZE_4K, False, used)
        forced.append(vpn)

    reached = []
    outcomes = []
    for number, channel in enumerate(channels):
        # Page P in set S = 0x11 * number. The direct page's 4 KiB probe reads S, the other pages of P
        # read S only with the flag set.
        set_large = 0x11 * number
        low = set_large & 0xF
        base = (rng.randrange(1 << 20) << 12) | (set_large << 4)
        h.tables.force_size(ctx, base, PageSize.SIZE_64K, PageSize.SIZE_64K)
        h.tables.force_owner(ctx, base, old_owner)
        first, waiting, late = (base | other for other in rng.sample([other for other in range(16) if other != low], 3))
        direct = base | low
        next_channel, last_channel = (channel + 1) % 3, (channel + 2) % 3
        label = f"set {set_large:#04x}, waiting lookup on channel {channel}"
        await h.settle()
        await h.run(10)

        # A lone miss of P on the waiting lookup's channel leaves the grant's pointer at the next one.
        # Its walk completes in c with no other fill about, so the fill is picked in c+1.
        h.walk_delay = (1000, 1000)
        first_slot = slots_for(h, [channel])[0]
        h.request(first_slot.dtlb, first_slot.index, first, ctx, channel=channel)
        await h.run(2)
        completion = h.cycle + 10
        await walk_due_at(h, first, ctx, completion)
        h.tables.remap(ctx, base)
        h.tables.force_owner(ctx, base, new_owner)
        h.walk_delay = (60, 60)

        # Force-walk pairs on the other channels, granted in c+2 and c+4, pass the ahead lookup over in
        # c+2 and the waiting one in c+4, and leave both ports to the fill's read and write
        slots = slots_for(h, [channel, channel, next_channel, last_channel, next_channel, last_channel,
                              next_channel, last_channel])
        plan = {completion + 1: [(slots[0], ahead[number % len(ahead)], ctx, False, channel),
                                 (slots[2], forced[0], ctx, True, next_channel),
                                 (slots[3], forced[1], ctx, True, last_channel)],
                completion + 2: [(slots[1], waiting, ctx, False, channel)],
                completion + 3: [(slots[4], forced[2], ctx, True, next_channel),
                                 (slots[5], forced[3], ctx, True, last_channel)],
                completion + 5: [(slots[6], direct, ctx, False, next_channel),
                                 (slots[7], late, ctx, False, last_channel)]}
        mark = len(h.trace)
        await offer_plan(h, plan, completion + 13)
        await h.settle()
        items = h.trace[mark:]
        lookups = {}
        for name, slot in (("waiting", slots[1]), ("direct", slots[6]), ("late", slots[7])):
            found = [item for item in items if item.slot == slot.key]
            assert len(found) == 1, f"{label}: the {name} lookup was answered {len(found)} times"
            lookups[name] = found[0]
        row = " ".join(f"{name} {item.taken - completion:+d}/{item.grant - completion:+d} {item.kind}"
                       for name, item in lookups.items())
        dut._log.info("%s: completion in %d, (taken/addressed from c, answer) %s", label, completion, row)

        # The waiting lookup read a clear flag, because the fill was picked in c+1 or later and sets it
        # from two cycles after its pick. The write comes three cycles after the pick at the earliest,
        # and a lookup that probes S hits from two cycles after the write, so a hit of the direct page
        # addressed in c+6 puts the write in c+4, the cycle before the waiting lookup's address cycle.
        lookup = lookups["waiting"]
        witness = lookups["direct"]
        assert lookup.taken == completion + 2, \
            f"{label}: the waiting lookup was taken in c{lookup.taken - completion:+d}"
        assert lookups["late"].taken >= completion + 3, f"{label}: the late lookup was taken before c+3"
        assert lookup.kind in ("hit", "queued"), f"{label}: the waiting lookup answered {lookup.kind}"
        outcomes.append(lookup.kind)
        if witness.kind == "hit" and witness.grant == lookup.grant + 1 == completion + 6:
            reached.append((set_large, lookup.grant - completion, lookup.kind))
            assert lookup.kind == "queued", \
                f"{label}: the waiting lookup hit in the cycle after the write, when the written way reads as invalid"

        # A lookup taken after the flag is set and addressed after the write needs both probes and hits
        if witness.kind == "hit" and lookups["late"].grant >= witness.grant:
            assert lookups["late"].kind == "hit", \
                f"{label}: a lookup taken in c{lookups['late'].taken - completion:+d} and addressed after the " \
                f"write answered {lookups['late'].kind}"

        # One entry of P: every lookup of P now hits the entry of the latest walk, and a bump of its
        # owner leaves nothing of P to hit
        latest_owner = new_owner if lookup.kind == "queued" else old_owner
        await h.run(20)
        for vpn in (direct, waiting):
            h.request(1, 0, vpn, ctx)
            await h.settle()
            answer = h.slot(1, 0).answers[-1]
            assert answer[1] == "hit", f"{label}: page {vpn:#x} answered {answer[1]} after the walks"
            owner = answer[3]["owner"]
            assert owner == latest_owner, f"{label}: page {vpn:#x} answered from owner {owner}, not {latest_owner}"
        h.bump_next = latest_owner
        await h.run(3)
        h.walk_delay = (100, 100)
        for index, vpn in enumerate((direct, waiting)):
            h.request(1, index, vpn, ctx)
        await h.run(8)
        for index, vpn in enumerate((direct, waiting)):
            answer = h.slot(1, index).answers[-1]
            owner = answer[3]["owner"] if answer[3] else None
            assert answer[1] == "queued", \
                f"{label}: page {vpn:#x} answered {answer[1]} from owner {owner} after the bump of owner {latest_owner}"
        await h.settle()
    dut._log.info("waiting lookups addressed after the write, (set, address cycle from c, answer): %s; "
                  "answers of every waiting lookup %s", reached, outcomes)
    assert len(reached) == len(channels), \
        f"only {len(reached)} of {len(channels)} waiting lookups were addressed after the write: {reached}"
    h.summary()


# Lookup-cycle cases: clears, resets and fills that meet a lookup of the same set or entry, with
# its address cycle in a, its compare cycle in a+1 and its answer cycle in a+2
# A lone SRAM fill whose walk completes in c is picked in c+1, reads in c+2, compares in c+3 and
# writes in c+4, a cycle later when a lookup of its set waits in a channel in c+4. The valid flops
# take the write a cycle after the RAM, so a lookup addressed in w+1 finds the written way invalid.
SRAM_WRITE_AFTER_COMPLETION = 4
SRAM_FIRST_VISIBLE = 2
# sfence.vma of every address space with V clear: no address, ASID or VMID, so the SRAM array
# clears its valid bits at once instead of probing or sweeping
FLUSH = {"virt": 0, "g_stage": 0, "addr_valid": 0, "vpn": 0, "asid_valid": 0, "asid": 0,
         "vmid_valid": 0, "vmid": 0}
LOOKUP_CYCLES = ("address", "compare", "answer")
SIZE_LABELS = {PageSize.SIZE_4K: "4 KiB", PageSize.SIZE_64K: "64 KiB", PageSize.SIZE_2M: "2 MiB",
               PageSize.SIZE_1G: "1 GiB", PageSize.SIZE_512G: "512 GiB"}


def answer_of(h, slot, mark):
    """The first lookup answer of a slot after a trace mark, or None."""
    return next((item for item in h.trace[mark:] if item.slot == slot.key), None)


def sram_write_cycle(completion, lookup_address):
    """Write cycle of a lone SRAM fill beside one lookup of its set."""
    write = completion + SRAM_WRITE_AFTER_COMPLETION
    return write + 1 if lookup_address == write else write


def set_vpn(unique, set_small):
    """A 4 KiB page number whose 4 KiB probe reads set_small and whose 64 KiB probe reads a set
    that holds no 64 KiB entry in these tests (VPN[11:8] is zero)."""
    return (unique << 16) | set_small


def expect_entry(problems, label, item, kind, entry=None):
    """Compare a lookup's answer with the kind expected and, for a hit, with the one entry that it
    may return, its owner and key index named apart."""
    if item.kind != kind:
        problems.append(f"{label}: answered {item.kind}, expected {kind}")
    elif kind == "hit" and entry is not None and entry_key(item.entry) != entry_key(entry):
        problems.append(f"{label}: hit owner {item.entry['owner']} key {item.entry['key']} "
                        f"ppn {item.entry['ppn']:#x}, expected owner {entry['owner']} key "
                        f"{entry['key']} ppn {entry['ppn']:#x}")


@cocotb.test()
async def sram_fill_visibility(dut):
    """A lone SRAM fill of a 4 KiB or 64 KiB page whose walk completes in c, with one lookup of
    the page addressed in one of c+1 to c+7, on channel 0 or 2. The fill writes in c+4, or in c+5
    when the lookup waits in its channel in c+4. Every lookup addressed up to the cycle after the
    write misses, the written way being invalid in that cycle, and every later one hits the
    filled entry."""
    h = Harness(dut, 331)
    await h.reset()
    h.tables.fault_share = 0.0
    ctx = CONTEXTS[0]
    problems = []
    reached = []
    number = 0
    for size in (PageSize.SIZE_4K, PageSize.SIZE_64K):
        for channel in (0, 2):
            for offset in range(1, 8):
                number += 1
                if size == PageSize.SIZE_4K:
                    vpn = set_vpn(number, number + 1)
                else:
                    # The page's 4 KiB probe reads its 64 KiB set S, so it sees the entry
                    # whatever the set's flag
                    large_set = 0x11 * (number % 15 + 1)
                    vpn = ((0x100 + number) << 12) | (large_set << 4) | (large_set & 0xF)
                h.tables.force_size(ctx, vpn, size, size)
                completion = await complete_at(h, vpn, ctx, 2)
                filled = h.tables.walk(vpn, ctx)["entry"]
                slot = slots_for(h, [channel])[0]
                address = completion + offset
                label = f"{SIZE_LABELS[size]} page, lookup on channel {channel} addressed in c+{offset}"
                mark = len(h.trace)
                await offer_plan(h, {address - 1: [(slot, vpn, ctx, False, channel)]}, address - 1)
                h.walk_delay = (200, 200)
                await h.run(4)
                await h.settle()
                h.walk_delay = (20, 20)
                if not any(cycle == completion and walk_vpn == vpn for cycle, walk_vpn, _ in h.completion_cycles):
                    problems.append(f"{label}: the walk did not complete in c")
                    continue
                item = answer_of(h, slot, mark)
                if item is None or item.grant != address:
                    problems.append(f"{label}: addressed in {None if item is None else item.grant - completion}")
                    continue
                write = sram_write_cycle(completion, address)
                visible = address >= write + SRAM_FIRST_VISIBLE
                expect_entry(problems, label, item, "hit" if visible else "queued", filled)
                reached.append((SIZE_LABELS[size], offset, address - write, item.lane))
    dut._log.info("(size, address cycle from c, from the write, lane) reached: %s", reached)
    assert len(reached) == number, f"{number - len(reached)} lookups missed their cycle"
    assert not problems, f"{len(problems)} problems: {problems}"
    h.summary()


async def fill_full_set(h, pages, owner):
    """Fill the pages of one set one at a time, each owned by owner, so that the set's replacement
    state follows the same history for every set."""
    for vpn, ctx in pages:
        h.tables.force_size(ctx, vpn, PageSize.SIZE_4K, PageSize.SIZE_4K)
        h.tables.force_owner(ctx, vpn, owner)
    await fill_pages(h, pages)
    await h.run(8)


async def replaced_way(h, pages, ctx):
    """Which of the set's pages a fill evicts: fill the four, then a fifth page of the set, and
    look the four up with every walk ending in a fault, which installs nothing."""
    await fill_full_set(h, pages, 7)
    newcomer = (set_vpn(0x7FF, pages[0][0] & 0xFF), ctx)
    await fill_full_set(h, [newcomer], 5)
    h.tables.fault_all = True
    missed = await probe(h, pages)
    h.tables.fault_all = False
    assert len(missed) == 1, f"the fill into a full set evicted {len(missed)} of its four pages"
    return pages.index(missed[0])


@cocotb.test()
async def fill_and_lookup_same_set(dut):
    """An SRAM fill whose walk completes in c meets one lookup of its set on the other port,
    addressed in one of c+2 to c+6, so that the write comes two or one cycles after the address
    cycle, is held out of it by the waiting lookup, or comes one or two cycles before it. The fill
    either rewrites a remapped page in its own way or replaces another page of a full set, and
    owner and key change with it. A lookup of the old translation hits it, with its own owner and
    key, while the write comes after its address cycle, and misses after that. A lookup of the new
    one hits from two cycles after the write. No answer joins the fields of two entries. Then a bump
    of the new owner, a flush or an ASID sweep comes in one of the cycles from the one before a lone
    fill's write to two after it, the cycle in which the valid flops take the write included, and
    the filled page misses after it."""
    h = Harness(dut, 332)
    await h.reset()
    h.tables.fault_share = 0.0
    ctx = CONTEXTS[0]
    number = 0

    def next_set():
        nonlocal number
        number += 1
        set_small = 0x40 + number
        return set_small, [(set_vpn(0x100 * number + way, set_small), ctx) for way in range(4)]

    # The way that a fill takes in a full set filled in order
    _, calibration = next_set()
    victim_way = await replaced_way(h, calibration, ctx)
    dut._log.info("a fill into a full set replaces the page filled %d-th", victim_way)

    problems = []
    reached = set()
    for case, watched in (("remapped", "page"), ("replaced", "old page"), ("replaced", "new page")):
        for channel in (0, 2):
            for offset in range(2, 7):
                set_small, pages = next_set()
                h.tables.fault_all = False
                await fill_full_set(h, pages, 7)
                if case == "remapped":
                    vpn = pages[victim_way][0]
                    old = h.tables.walk(vpn, ctx)["entry"]
                    h.tables.remap(ctx, vpn)
                    h.tables.force_owner(ctx, vpn, 5)
                    fill_vpn, old_vpn = vpn, vpn
                else:
                    old_vpn = pages[victim_way][0]
                    old = h.tables.walk(old_vpn, ctx)["entry"]
                    fill_vpn = set_vpn(0x100 * number + 0x80, set_small)
                    h.tables.force_size(ctx, fill_vpn, PageSize.SIZE_4K, PageSize.SIZE_4K)
                    h.tables.force_owner(ctx, fill_vpn, 5)
                new = h.tables.walk(fill_vpn, ctx)["entry"]
                assert (old["owner"], new["owner"]) == (7, 5)
                completion = await complete_at(h, fill_vpn, ctx, 2, force=case == "remapped")
                # Later walks end in a fault, so that a missed page is not filled again over
                # another way before the probe below
                h.tables.fault_all = True

                # The watched lookup, and for the held write a second lookup of the new page
                # addressed in the cycle after the write that it moves
                address = completion + offset
                write = sram_write_cycle(completion, address)
                look_vpn = old_vpn if watched == "old page" else fill_vpn
                slot, spare = slots_for(h, [channel, 1])
                plan = {address - 1: [(slot, look_vpn, ctx, False, channel)]}
                follower = None
                if write != completion + SRAM_WRITE_AFTER_COMPLETION:
                    follower = spare
                    plan[write] = [(follower, fill_vpn, ctx, False, 1)]
                label = f"{case} {watched} on channel {channel}, addressed in c+{offset}, write in a{write - address:+d}"
                mark = len(h.trace)
                h.walk_delay = (200, 200)
                await offer_plan(h, plan, address + 4)
                await h.settle()
                h.walk_delay = (20, 20)
                item = answer_of(h, slot, mark)
                if item is None or item.grant != address:
                    problems.append(f"{label}: addressed in c{'' if item is None else f'{item.grant - completion:+d}'}")
                    continue

                # Which translation each address cycle may return
                if case == "remapped":
                    if address < write:
                        expect_entry(problems, label, item, "hit", old)
                    elif address == write + 1:
                        expect_entry(problems, label, item, "queued")
                    else:
                        expect_entry(problems, label, item, "hit", new)
                elif watched == "old page":
                    expect_entry(problems, label, item, "hit" if address < write else "queued", old)
                else:
                    visible = address >= write + SRAM_FIRST_VISIBLE
                    expect_entry(problems, label, item, "hit" if visible else "queued", new)
                if follower is not None:
                    after = answer_of(h, follower, mark)
                    if after is None or after.grant != write + 1:
                        problems.append(f"{label}: the lookup after the write was addressed in "
                                        f"{None if after is None else after.grant - write}")
                    else:
                        expect_entry(problems, f"{label}, lookup of the new page in w+1", after, "queued")

                # The fill took the way of the old page and nothing else
                if case == "replaced":
                    missed = await probe(h, pages)
                    if [vpn for vpn, _ in missed] != [old_vpn]:
                        problems.append(f"{label}: the fill evicted {[hex(vpn) for vpn, _ in missed]}, "
                                        f"not the watched {old_vpn:#x}")
                        continue
                reached.add((case, watched, write - address))
                dut._log.info("%s: %s on lane %d", label, item.kind, item.lane)

    # A clear from the cycle before the write to two after it, the flop cycle w+1 included, leaves
    # the filled page nothing to hit. With no clear the page hits from w+2, which places w.
    sweep = dict(FLUSH, asid_valid=1, asid=ctx.asid)
    for name, kind, value in (("none", None, None), ("bump of the new owner", "bump", 5), ("flush", "inval", FLUSH),
                              ("ASID sweep", "inval", sweep)):
        for distance in (-1, 0, 1, 2) if kind else (None,):
            set_small, _ = next_set()
            h.tables.fault_all = False
            fill_vpn = set_vpn(0x100 * number + 0x80, set_small)
            h.tables.force_size(ctx, fill_vpn, PageSize.SIZE_4K, PageSize.SIZE_4K)
            h.tables.force_owner(ctx, fill_vpn, 5)
            if h.tables.walk(fill_vpn, ctx)["entry"]["is_global"]:
                h.tables.invert_global(ctx, fill_vpn)
            await quiet_fences(h)
            completion = await complete_at(h, fill_vpn, ctx, 2)
            h.tables.fault_all = True
            write = completion + SRAM_WRITE_AFTER_COMPLETION
            label = f"{name} in w{distance:+d}" if kind else "no clear"
            first, second = slots_for(h, [1, 2])
            address = write + SRAM_FIRST_VISIBLE + (2 if kind else 0)
            plan = {address - 1: [(first, fill_vpn, ctx, False, 1)]}
            mark = len(h.trace)
            if kind is not None:
                await offer_plan(h, plan, write + distance - 1)
                offer_event(h, kind, value)
            await offer_plan(h, plan, address + 4)
            await h.settle()
            await quiet_fences(h)
            item = answer_of(h, first, mark)
            if kind is not None and event_cycle(h, kind, write + distance) != write + distance:
                problems.append(f"{label}: the clear was not taken in its cycle")
                continue
            if item is None or item.grant != address:
                problems.append(f"{label}: the lookup was addressed in {None if item is None else item.grant - write}")
                continue
            expect_entry(problems, f"{label}, lookup addressed in w+{address - write}", item,
                         "queued" if kind else "hit", h.tables.walk(fill_vpn, ctx)["entry"])
            if kind is not None:
                h.request(second.dtlb, second.index, fill_vpn, ctx, channel=2)
                await h.settle()
                late = answer_of(h, second, mark)
                expect_entry(problems, f"{label}, lookup once the clear is done", late, "queued")
                reached.add(("clear", name, distance))
    h.tables.fault_all = False

    wanted = {(case, watched, distance) for case, watched in (("remapped", "page"), ("replaced", "old page"),
                                                              ("replaced", "new page"))
              for distance in (2, 1, -1, -2)}
    wanted |= {("clear", name, distance) for name in ("bump of the new owner", "flush", "ASID sweep")
               for distance in (-1, 0, 1, 2)}
    if reached != wanted:
        problems.append(f"cases never reached: {sorted(wanted - reached)}")
    assert not problems, f"{len(problems)} problems: {problems}"
    h.summary()


# Lookups of the cleared pages after each clear, more cycles than an address probe runs
COVERED_TURNS = 6


def clear_cases(h, pages, watched):
    """Events that clear the watched page: a bump of its owner, a flush, an address fence of the
    page and an ASID sweep of its address space, each with the set's pages that it covers."""
    vpn, ctx = watched
    base = dict(FLUSH, virt=int(ctx.virt), vmid_valid=int(ctx.virt), vmid=ctx.vmid)
    owner = h.tables.walk(vpn, ctx)["entry"]["owner"]
    events = (("bump", "bump", owner), ("flush", "inval", FLUSH),
              ("address fence", "inval", dict(base, addr_valid=1, vpn=vpn)),
              ("ASID sweep", "inval", dict(base, asid_valid=1, asid=ctx.asid)))
    cases = []
    for name, kind, value in events:
        covered = set()
        for page in pages:
            entry = h.tables.walk(*page)["entry"]
            if bump_covers_entry(entry, value) if kind == "bump" else inval_covers_entry(entry, value):
                covered.add(page)
        assert watched in covered
        cases.append((name, kind, value, covered))
    return cases


@cocotb.test()
async def clear_in_lookup_cycles(dut):
    """One set holds pages of two owners, two address spaces and both V. A lookup of a page meets a
    bump of its owner, a flush, an address fence of the page or an ASID sweep of its address space
    in its address, compare or answer cycle, on channel 0 or 1, while channel 2 looks the set's
    pages up every cycle. The watched lookup is stale. No lookup addressed after the event hits a
    page that the event clears, with cleared pages addressed in every cycle from the one after it
    to two after the probe of an address fence ends, and the pages that a bump, a fence or a sweep
    does not cover still hit. A flush covers every page of the set but the one with V set, which
    it may leave or clear."""
    h = Harness(dut, 334)
    await h.reset()
    h.tables.fault_share = 0.0
    set_small = 0x5A
    owners = (5, 1, 5, 2)
    contexts = (CONTEXTS[0], CONTEXTS[0], CONTEXTS[2], CONTEXTS[1])
    pages = []
    for way, (ctx, owner) in enumerate(zip(contexts, owners)):
        vpn = set_vpn(0x10 + way, set_small)
        h.tables.force_size(ctx, vpn, PageSize.SIZE_4K, PageSize.SIZE_4K)
        h.tables.force_owner(ctx, vpn, owner)
        if h.tables.walk(vpn, ctx)["entry"]["is_global"]:
            h.tables.invert_global(ctx, vpn)
        pages.append((vpn, ctx))
    await make_resident(h, pages)
    watched = pages[0]
    problems = []
    reached = set()
    for name, kind, value, covered in clear_cases(h, pages, watched):
        others = [page for page in pages if page not in covered]
        for offset, cycle_name in enumerate(LOOKUP_CYCLES):
            for channel in (0, 1):
                label = f"{name} in the {cycle_name} cycle, lookup on channel {channel}"
                h.walk_delay = (6, 12)
                for page in pages:
                    await make_hit(h, *page)

                # The set's pages on channel 2 from a+1, the pages that the event covers up to six
                # cycles after it, which hold an address probe's last compare cycle
                start = h.cycle + 1
                address = start + 1
                event = address + offset
                # The lookups before it are of cleared pages too, because the stale ones among them
                # are offered again in those cycles
                cleared = sorted(covered, key=pages.index)
                order = [cleared[turn % len(cleared)] for turn in range(offset + COVERED_TURNS)] + others
                slot = slots_for(h, [channel])[0]
                mark = len(h.trace)
                busy = h.busy_cycles
                # A cleared page's walk ends in a fault at once, which frees its slots and installs
                # nothing, so the page stays cleared
                h.tables.fault_all = True
                h.walk_delay = (2, 2)
                streams = Streams(h)
                streams.add(2, order, start + 1, start + 1 + len(order))
                h.request(slot.dtlb, slot.index, *watched, channel=channel)
                await streams.run_until(start + len(order) + 2,
                                        lambda cycle, event=event: cycle == event and offer_event(h, kind, value))
                await h.settle()
                await quiet_fences(h)
                h.tables.fault_all = False
                busy = h.busy_cycles - busy

                taken = event_cycle(h, kind, event)
                first = answer_of(h, slot, mark)
                if taken != event or first is None or first.grant != address:
                    problems.append(f"{label}: event in {taken}, lookup addressed in "
                                    f"{None if first is None else first.grant}, expected {event} and {address}")
                    continue
                if first.kind != "dropped":
                    problems.append(f"{label}: the watched lookup answered {first.kind}, not stale")
                after = [item for item in h.trace[mark:] if item.slot != slot.key and item.grant > event
                         and item.kind != "dropped"]
                for item in after:
                    page = (item.vpn, item.ctx)
                    where = f"{label}: page {pages.index(page)} addressed in e+{item.grant - event}"
                    if page in covered and item.kind == "hit":
                        problems.append(f"{where} hit a cleared entry (owner {item.entry['owner']})")
                    elif page not in covered and name != "flush" and item.kind != "hit":
                        problems.append(f"{where} answered {item.kind} although the event does not cover it")

                # A cleared page in every cycle from the one after the event to two after the probe
                watch = COVERED_TURNS if name != "address fence" else max(COVERED_TURNS, busy + 2)
                seen = {item.grant - event for item in after if (item.vpn, item.ctx) in covered}
                gaps = [step for step in range(1, watch + 1) if step not in seen]
                if gaps:
                    problems.append(f"{label}: no cleared page addressed in e+{gaps} (busy {busy} cycles)")
                    continue
                reached.add((name, offset, channel))
    dut._log.info("(event, cycle of the lookup, channel) reached: %d of %d", len(reached), 4 * 3 * 2)
    assert not problems, f"{len(problems)} problems: {problems}"
    assert len(reached) == 4 * 3 * 2
    h.summary()


RESET_PAGE_SIZES = (PageSize.SIZE_4K, PageSize.SIZE_4K, PageSize.SIZE_64K, PageSize.SIZE_2M,
                    PageSize.SIZE_1G, PageSize.SIZE_512G)
L2_OUTPUT_VALIDS = ("l2_tlb_compare_valid_o", "l2_tlb_lookup_valid_o", "l2_tlb_announce_valid_o",
                    "l2_tlb_walk_valid_o", "l2_tlb_wake_valid_o", "l2_ptw_walk_valid_o")


@cocotb.test()
async def lookup_first_cycle_after_reset(dut):
    """Pages of every size are resident, one of them in a set flagged for 64 KiB entries, and the
    three channels look them up every cycle while a walk's fill is in its steps. A reset then
    comes with lookups in their compare and answer cycles. No output is valid in reset, nothing is
    answered, walked or filled from before it, and lookups of every page, offered on all three
    channels from the first cycle after it, are taken in the second, since the channels' ready is
    low in the first, and all miss. Once walked again the pages hit."""
    h = Harness(dut, 335)
    await h.reset()
    h.tables.fault_share = 0.0
    rng = random.Random(335)
    ctx = CONTEXTS[0]
    used = set()
    pages = []
    fills = []
    for size in RESET_PAGE_SIZES:
        vpn, page_fills = plan_page(h, rng, ctx, size, size == PageSize.SIZE_4K and not fills, used)
        pages.append((vpn, ctx))
        fills += page_fills
    await make_resident(h, fills)
    pages = fills
    late, _ = plan_page(h, rng, ctx, PageSize.SIZE_4K, False, used)
    completion = await complete_at(h, late, ctx, 3)

    # The fill's pick in c+1 and read in c+2, and the reset from c+2
    streams = Streams(h)
    for channel in range(3):
        streams.add(channel, pages[channel::3] or pages, completion - 3, completion + 2)
    await streams.run_until(completion + 1)
    in_answer = [slot.key for slot in h.itlb + h.dtlb if slot.state == "sent" and slot.address_cycle == h.cycle - 1]
    in_compare = [slot.key for slot in h.itlb + h.dtlb if slot.state == "sent" and slot.accept_cycle == h.cycle - 1
                  and slot.address_cycle is None]
    assert any(cycle == completion for cycle, _, _ in h.completion_cycles), "the walk did not complete in c"
    assert in_answer, "no lookup was in its answer cycle at the reset"
    dut._log.info("reset in cycle %d: slots %s in their answer cycle, %s taken for the next", h.cycle + 1,
                  in_answer, in_compare)

    after = Harness(dut, 336, tables=h.tables)
    await after.reset(start_clock=False, release_in_step=True)
    await ReadOnly()
    valid = {name: str(getattr(dut, name).value) for name in L2_OUTPUT_VALIDS}
    shown = {name: bits for name, bits in valid.items() if bits.strip("0")}
    assert not shown, f"outputs valid in reset: {shown}"

    # Three lookups offered in the first cycle after the reset, the rest one a cycle after them
    targets = pages + [(late, ctx)]
    first = []
    for channel, (vpn, page_ctx) in enumerate(targets[:3]):
        slot = slots_for(after, [channel])[0]
        after.request(slot.dtlb, slot.index, vpn, page_ctx, channel=channel)
        first.append(slot)
    after.walk_delay = (20, 40)
    await after.step()
    problems = []
    await after.step()
    taken = [slot.accept_cycle for slot in first]
    if taken != [2, 2, 2]:
        problems.append(f"lookups offered in the first cycle after the reset were taken in cycles {taken}, "
                        f"where the channels take them in the second")
    for number, (vpn, page_ctx) in enumerate(targets[3:]):
        channel = number % 3
        pool = after.itlb if channel == 0 else after.dtlb
        await after.run(200, until=lambda pool=pool: any(slot.state == "idle" for slot in pool))
        slot = slots_for(after, [channel])[0]
        after.request(slot.dtlb, slot.index, vpn, page_ctx, channel=channel)
        await after.step()
    await after.settle()
    kinds = [(item.vpn, item.kind) for item in after.trace]
    hits = [(hex(vpn), kind) for vpn, kind in kinds if kind == "hit"]
    if hits:
        problems.append(f"lookups after the reset hit: {hits}")
    if len({item.vpn for item in after.trace}) != len(targets):
        problems.append(f"not every page was looked up: {kinds}")
    earliest = min(slot.accept_cycle or after.cycle for slot in first)
    addressed = min(item.grant for item in after.trace)
    if addressed != earliest + 1:
        problems.append(f"the first lookup was addressed in cycle {addressed}, not in the cycle after {earliest}")

    # The L2 works after the reset
    after.tables.fault_all = True
    await after.run(20)
    missed = await probe(after, targets)
    if missed:
        problems.append(f"{len(missed)} pages missed once walked again after the reset")
    assert not problems, f"{len(problems)} problems: {problems}"
    after.summary()
    h.summary()


async def superpage_stream(dut, watched, first_run=False, second=None):
    """Replay the full superpage array with its fill completing in c, and look pages up every cycle:
    watched maps a channel to (page, first offer, last offer) with the offers counted from c, and
    the page None stands for the filled page. With second, another superpage walk completes in
    c+1. Gives the harness, the resident pages, the filled page and c."""
    h, resident, new, completion = await fill_replay(dut, first_run)
    if second is not None:
        completion += 20
        await walk_due_at(h, *new, completion)
        h.tables.fault_all = False
        h.tables.force_size(second[1], second[0], PageSize.SIZE_2M, PageSize.SIZE_2M)
        h.walk_delay = (1000, 1000)
        h.request(0, 1, *second)
        await h.run(2)
        await walk_due_at(h, *second, completion + 1)
        assert h.cycle < completion - 1, "the second walk was taken too late"
        h.tables.fault_all = True
        h.walk_delay = (2, 2)
    streams = Streams(h)
    for channel, (page, start, stop) in watched.items():
        streams.add(channel, [new if page is None else page], completion + start, completion + stop)
    await streams.run_until(completion + max(stop for _, _, stop in watched.values()) + 2)
    await h.settle()
    return h, resident, new, completion


async def superpage_victim(dut):
    """The page that the replayed superpage fill evicts, from a replay with no lookups around it."""
    h, resident, _, completion = await fill_replay(dut, first_run=True)
    await h.run(completion + 10 - h.cycle)
    victims = await probe(h, resident)
    assert len(victims) == 1, f"the fill evicted {len(victims)} pages"
    h.summary()
    return victims[0]


def every_cycle(problems, items, first, last, label):
    granted = {item.grant for item in items}
    gaps = [cycle for cycle in range(first, last + 1) if cycle not in granted]
    if gaps:
        problems.append(f"{label}: no lookup addressed in cycles {gaps} of {first} to {last}")


def offsets_by_kind(items, completion):
    return " ".join(f"c{item.grant - completion:+d}{item.kind[0]}{item.lane}" for item in items)


@cocotb.test()
async def super_fill_steps(dut):
    """A superpage fill whose walk completes in c is picked in c+1 and compares, chooses and writes
    one step a cycle, so the filled page is first seen by a lookup addressed in c+4 and the page
    that it replaces last hits from c+3. A second superpage fill whose walk completes in c+1 waits
    until the first has left its steps, is picked in c+5 and is first seen in c+8. The pages are
    looked up in every cycle."""
    victim = await superpage_victim(dut)
    problems = []

    # One fill, the filled page on channel 1 and the evicted one on channel 0
    h, resident, new, completion = await superpage_stream(dut, {1: (None, -1, 10), 0: (victim, 1, 4)})
    news = lookups_by_grant(h, *new, completion + 1, completion + 11)
    olds = lookups_by_grant(h, *victim, completion + 2, completion + 5)
    every_cycle(problems, news, completion + 1, completion + 8, "filled page")
    every_cycle(problems, olds, completion + 2, completion + 4, "evicted page")
    filled = h.tables.walk(*new)["entry"]
    old = h.tables.walk(*victim)["entry"]
    for item in news:
        expect_entry(problems, f"filled page addressed in c{item.grant - completion:+d}", item,
                     "hit" if item.grant >= completion + 4 else "queued", filled)
    for item in olds:
        expect_entry(problems, f"evicted page addressed in c{item.grant - completion:+d}", item,
                     "hit" if item.grant <= completion + 3 else "queued", old)
    evicted = await probe(h, resident)
    if evicted != [victim]:
        problems.append(f"the fill evicted {[hex(vpn) for vpn, _ in evicted]} beside the lookups")
    dut._log.info("one fill: filled page %s; evicted page %s", offsets_by_kind(news, completion),
                  offsets_by_kind(olds, completion))
    h.summary()

    # Two fills one after the other
    second = (0x5A5A5 << 9 | 0x33, CONTEXTS[2])
    # Two fills one after the other, each page looked up around the cycle that shows it. Every miss
    # holds a slot until its walk ends, so the streams are kept short.
    h, _, new, completion = await superpage_stream(dut, {1: (None, 1, 7), 0: (second, 5, 9)}, second=second)
    news = lookups_by_grant(h, *new, completion + 2, completion + 8)
    seconds = lookups_by_grant(h, *second, completion + 6, completion + 10)
    every_cycle(problems, news, completion + 2, completion + 7, "first filled page")
    every_cycle(problems, seconds, completion + 6, completion + 9, "second filled page")
    if not any(cycle == completion + 1 and vpn == second[0] for cycle, vpn, _ in h.completion_cycles):
        problems.append("the second walk did not complete in c+1")
    for items, first_seen, page, name in ((news, completion + 4, new, "first"),
                                          (seconds, completion + 8, second, "second")):
        entry = h.tables.walk(*page)["entry"]
        for item in items:
            expect_entry(problems, f"{name} filled page addressed in c{item.grant - completion:+d}", item,
                         "hit" if item.grant >= first_seen else "queued", entry)
    dut._log.info("two fills: first page %s; second page %s", offsets_by_kind(news, completion),
                  offsets_by_kind(seconds, completion))
    h.summary()
    assert not problems, f"{len(problems)} problems: {problems}"


@cocotb.test()
async def super_fill_victim_in_lookup(dut):
    """A superpage fill into the full array whose walk completes in c, so that it is picked in p =
    c+1 and written in p+3, replaces the entry that a lookup matches. That lookup is addressed in
    one of p to p+4, alone or beside a lookup of the filled page in the same cycle. Up to p+2 it
    hits the old entry, with its own owner and key, and from p+3 it misses, while the filled page
    misses up to p+2 and hits the filled entry from p+3. The fill evicts that entry in every run
    where the lookup is addressed in p+2 or later. A hit addressed in p or p+1 may mark its entry
    used before the choice in p+2 reads the marks, which then passes over it, and the test then
    checks that the fill evicted one other page."""
    victim = await superpage_victim(dut)
    problems = []
    reached = set()
    steered = set()
    lanes = set()
    for offset in range(5):
        for beside in (False, True):
            watched = {2 if beside else 1: (victim, offset, offset + 1)}
            if beside:
                watched[1] = (None, offset, offset + 1)
            h, resident, new, completion = await superpage_stream(dut, watched)
            pick = completion + 1
            address = pick + offset
            label = f"victim addressed in p+{offset}{' beside the filled page' if beside else ''}"
            olds = lookups_by_grant(h, *victim, address, address + 1)
            news = lookups_by_grant(h, *new, address, address + 1)
            if len(olds) != 1 or (beside and len(news) != 1):
                problems.append(f"{label}: lookups addressed in p+{offset}: {len(olds)} of the victim, "
                                f"{len(news)} of the filled page")
                continue
            expect_entry(problems, label, olds[0], "hit" if offset <= 2 else "queued", h.tables.walk(*victim)["entry"])
            if beside:
                expect_entry(problems, f"{label}, filled page", news[0], "hit" if offset >= 3 else "queued",
                             h.tables.walk(*new)["entry"])
            evicted = await probe(h, resident)
            if evicted != [victim] and offset < SUPER_WRITE_AFTER_PICK - 1 and len(evicted) == 1:
                steered.add(offset)
                dut._log.info("%s: the hit steered the choice to %#x", label, evicted[0][0])
                continue
            if evicted != [victim]:
                problems.append(f"{label}: the fill evicted {[hex(vpn) for vpn, _ in evicted]}, not the looked-up entry")
                continue
            reached.add(offset)
            lanes.add(olds[0].lane)
            dut._log.info("%s: %s on lane %d", label, olds[0].kind, olds[0].lane)
            h.summary()
    dut._log.info("steps with the looked-up entry replaced: %s; steps whose hit steered the choice: %s",
                  sorted(reached), sorted(steered))
    assert not problems, f"{len(problems)} problems: {problems}"
    assert reached | steered == set(range(5)), f"steps never reached: {sorted(set(range(5)) - reached - steered)}"
    assert lanes == {0, 1}, f"the victim's lookup was seen on lanes {lanes} only"
