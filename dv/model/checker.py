"""Acceptance of translation responses against the history of tables, fences and bumps."""

import math
from collections import Counter
from dataclasses import dataclass, field, replace

from .constants import (EPOCH_MODULUS, GPA_MASK, PAGE_BYTES, Access, FaultKind,
                        FenceKind, Granule, PageSize, S1Mode, fault_cause)
from .epoch import EpochCounters
from .memory import Memory
from .ownership import OwnConfig, own_lookup, rights
from .walk import Context, Csrs, Result, translate, translations

INFINITY = float("inf")
VMA_KINDS = (FenceKind.SFENCE_VMA, FenceKind.SINVAL_VMA)
VVMA_KINDS = (FenceKind.HFENCE_VVMA, FenceKind.HINVAL_VVMA)
GVMA_KINDS = (FenceKind.HFENCE_GVMA, FenceKind.HINVAL_GVMA)
SINVAL_KINDS = (FenceKind.SINVAL_VMA, FenceKind.HINVAL_VVMA, FenceKind.HINVAL_GVMA)
GRANULE_SIZE = {Granule.SIZE_4K: PageSize.SIZE_4K, Granule.SIZE_2M: PageSize.SIZE_2M}


@dataclass(frozen=True)
class Fence:
    """One fence as the core issues it.

    addr and asid_or_vmid are the rs1 and rs2 operands, None for x0. For the
    G-stage kinds rs1 holds the guest physical address shifted right by two
    and rs2 the VMID. virt is V when the fence was executed and vmid is the
    hgatp.VMID in force.
    """
    kind: FenceKind
    virt: bool = False
    addr: int | None = None
    asid_or_vmid: int | None = None
    vmid: int = 0


@dataclass(frozen=True)
class PortContext:
    """Where and when a request was accepted, with the context it captured."""
    instance: int
    ctx: Context
    accepted: float


@dataclass(frozen=True)
class Response:
    fault: bool = False
    paddr: int = 0
    key: int = 0
    pbmt: int = 0
    tag_enclave: int = 0
    tag_epoch: int = 0
    cause: int = 0
    tval: int = 0
    gpa_valid: bool = False
    gpa: int = 0
    implicit: bool = False
    tag: int = 0

    def describe(self):
        head = f"epoch tag ({self.tag_enclave}, {self.tag_epoch})"
        if not self.fault:
            return f"pa {self.paddr:#x} key {self.key} pbmt {self.pbmt} {head}"
        text = f"cause {self.cause} tval {self.tval:#x}"
        if self.gpa_valid:
            text += f" gpa {self.gpa:#x}{' implicit' if self.implicit else ''}"
        return f"{text} {head}"


@dataclass
class _FenceRecord:
    fence: Fence
    version: int
    issued: float
    done: float | None = None


@dataclass(eq=False)
class _BumpRecord:
    """One bump as the monitor asked for it.

    A shootdown's bump (shared) may be served by the same bump as another
    shootdown of the enclave that waits at the instance at the same time. Until
    the epoch read back tells how many bumps there were, such a record is not
    settled. joined names the record whose bump served this one as well.
    arrived is the first cycle in which the instance held a shootdown's command,
    if seen, and acknowledged is when the instance's acknowledgment of it left,
    which is after its bump took effect.
    """
    enclave: int
    version: int
    begin: float
    end: float | None = None
    shared: bool = False
    settled: bool = True
    joined: "_BumpRecord | None" = None
    arrived: float | None = None
    acknowledged: float | None = None

    def finish(self):
        return INFINITY if self.end is None else self.end

    def meets(self, other):
        return self.begin <= other.finish() and other.begin <= self.finish()


@dataclass
class _Instance:
    csrs: Csrs = field(default_factory=Csrs)
    own_configs: list = field(default_factory=lambda: [(0, OwnConfig())])
    fences: list = field(default_factory=list)
    bumps: list = field(default_factory=list)
    outstanding: Counter = field(default_factory=Counter)
    counters: EpochCounters = field(default_factory=EpochCounters)
    underflows: int = 0
    floor: int = 0
    errors: list = field(default_factory=list)


def _span(size):
    return PAGE_BYTES[PageSize(size)]


def fence_covers(fence, ctx, request, result):
    """True when the fence invalidates a translation of the request that gave result."""
    kind = FenceKind(fence.kind)
    if kind in (FenceKind.W_INVAL, FenceKind.INVAL_IR):
        return False
    if kind in GVMA_KINDS:
        if not ctx.virt:
            return False
        if fence.asid_or_vmid is not None and ctx.vmid != fence.asid_or_vmid:
            return False
        if fence.addr is None:
            return True
        gpa = (fence.addr << 2) & GPA_MASK
        if result.ok:
            span = _span(result.g_size if result.g_size is not None else PageSize.SIZE_4K)
            return (result.guest_page << 12) // span == gpa // span
        return result.gpa is not None and result.gpa >> 12 == gpa >> 12
    if kind in VVMA_KINDS:
        if not ctx.virt or ctx.vmid != fence.vmid:
            return False
    else:
        if bool(fence.virt) != ctx.virt or (ctx.virt and ctx.vmid != fence.vmid):
            return False
    if fence.addr is not None:
        span = _span(result.s1_size if result.ok else PageSize.SIZE_4K)
        if request.vaddr // span != fence.addr // span:
            return False
    if fence.asid_or_vmid is not None:
        if result.is_global or ctx.asid != fence.asid_or_vmid:
            return False
    return True


class Model:
    """Reference model of every instance on one shared memory.

    The testbench keeps model.now at the current time (any monotonic unit,
    cycles for instance) or passes time= to each call. Page-table and
    ownership updates are made through model.memory, which versions every
    write, and reach the bus memory through a listener.
    """

    def __init__(self, instances=4, memory=None, range_limit=256):
        self.now = 0
        self.memory = memory or Memory()
        self.memory.clock = lambda: self.now
        self.instances = [_Instance() for _ in range(instances)]
        self.range_limit = range_limit
        self.shootdowns = {}
        self.last_done = {}

    # Time
    def _time(self, time):
        if time is not None:
            self.now = max(self.now, time)
            return time
        return self.now

    # Context CSRs
    def csr_write(self, instance, select, data, time=None):
        self._time(time)
        return self.instances[instance].csrs.write(select, data)

    def context(self, instance, virt=False, priv=1):
        return self.instances[instance].csrs.context(virt, priv)

    # Ownership configuration
    def set_own_config(self, instance, config, time=None):
        self._time(time)
        version = self.memory.touch()
        self.instances[instance].own_configs.append((version, config))

    def own_config(self, instance, version=None):
        version = self.memory.version if version is None else version
        chosen = OwnConfig()
        for start, config in self.instances[instance].own_configs:
            if start <= version:
                chosen = config
        return chosen

    def own_config_change(self, instance, version):
        """Version at which the ownership configuration in force at a version was set."""
        last = 0
        for start, _ in self.instances[instance].own_configs:
            if start <= version:
                last = start
        return last

    _own_config_change = own_config_change

    def own_entries(self, instance, pa, floor=0, time=None):
        """Ownership answers for pa at one instance, newest first, down to version floor.

        Yields (oldest version, newest version, OwnAnswer) for each stretch of
        versions over which the answer did not change.
        """
        version = self.memory.version_at(self.now if time is None else time)
        while version >= floor:
            answer = own_lookup(self.memory, self.own_config(instance, version), pa, version)
            oldest = self.own_config_change(instance, version)
            for address in answer.reads:
                oldest = max(oldest, self.memory.last_change(address, version),
                             self.memory.last_error_change(address, version))
            yield max(oldest, floor), version, answer
            version = oldest - 1

    def reset_instance(self, instance, time=None):
        """The instance and its core leave reset: nothing translated before can come back."""
        self._time(time)
        fresh = _Instance()
        fresh.floor = self.memory.touch()
        fresh.own_configs = [(0, OwnConfig())]
        self.instances[instance] = fresh
        return fresh

    # Fences
    def fence_issue(self, instance, fence, time=None):
        """Record a fence when the port takes it; returns a handle for fence_done."""
        now = self._time(time)
        record = _FenceRecord(fence, self.memory.version, now)
        self.instances[instance].fences.append(record)
        return record

    def fence_done(self, instance, handle=None, time=None):
        """Record a done pulse; without a handle it completes the oldest open fence."""
        now = self._time(time)
        if handle is None:
            handle = next(record for record in self.instances[instance].fences
                          if record.done is None)
        handle.done = now
        return handle

    def fence(self, instance, fence, time=None):
        """Fence issued and done at once."""
        return self.fence_done(instance, self.fence_issue(instance, fence, time), time)

    def _effective_fences(self, instance, accepted):
        """(fence, cut version) of every fence in force for a request accepted at that time."""
        records = self.instances[instance].fences
        effective = []
        for position, record in enumerate(records):
            kind = FenceKind(record.fence.kind)
            if kind in (FenceKind.W_INVAL, FenceKind.INVAL_IR):
                continue
            if kind not in SINVAL_KINDS:
                if record.done is not None and record.done < accepted:
                    effective.append((record.fence, record.version))
                continue
            # Svinval: stores are ordered by an earlier SFENCE.W.INVAL and the
            # invalidation reaches later walks only after a later SFENCE.INVAL.IR.
            cut = 0
            for earlier in records[:position]:
                if earlier.fence.kind == FenceKind.W_INVAL:
                    cut = earlier.version
            ordered = any(later.fence.kind == FenceKind.INVAL_IR and later.done is not None
                          and later.done < accepted for later in records[position + 1:])
            if ordered and cut:
                effective.append((record.fence, cut))
        return effective

    # Bumps and shootdowns
    def bump_begin(self, instance, enclave, time=None, shared=False):
        now = self._time(time)
        record = _BumpRecord(enclave, self.memory.version, now, shared=shared, settled=not shared)
        self.instances[instance].bumps.append(record)
        return record

    def bump_end(self, instance, handle, time=None):
        handle.end = self._time(time)
        if not handle.settled and (len(self._cluster(instance, handle)) > 1
                                   or self._local_overlaps(instance, handle)):
            return handle
        handle.settled = True
        self._count_bumps(instance, handle.enclave, 1, handle.end)
        return handle

    def _count_bumps(self, instance, enclave, count, time):
        state = self.instances[instance]
        for _ in range(count):
            if state.counters.bump(enclave):
                continue
            state.errors.append(f"time {time}: bump of enclave {enclave} into epoch"
                                f" {(state.counters.epoch[enclave] + 1) % EPOCH_MODULUS} with"
                                f" {state.counters.previous[enclave]} accesses of older epochs"
                                " outstanding")
            state.counters.epoch[enclave] = (state.counters.epoch[enclave] + 1) % EPOCH_MODULUS
            state.counters.previous[enclave] += state.counters.current[enclave]
            state.counters.current[enclave] = 0

    def epoch_bump(self, instance, enclave, time=None):
        """EPOCH_BUMP taken at once."""
        return self.bump_end(instance, self.bump_begin(instance, enclave, time), time)

    def shootdown_begin(self, enclave, instances=None, time=None):
        """SHOOTDOWN written: every instance in the scope will bump the enclave."""
        instances = range(len(self.instances)) if instances is None else instances
        handles = [(index, self.bump_begin(index, enclave, time, shared=True))
                   for index in instances]
        self.shootdowns.setdefault(enclave, []).append(handles)
        return handles

    def shootdown_done(self, enclave, time=None, handles=None):
        """SD_STATUS read DONE: every bump of the shootdown (the oldest one by default) happened."""
        running = self.shootdowns.get(enclave, [])
        if handles is None:
            handles = running[0] if running else []
        if handles in running:
            running.remove(handles)
        self.last_done[enclave] = handles
        for index, handle in handles:
            if handle.end is None:
                self.bump_end(index, handle, time)

    def _effective_bumps(self, instance, before):
        return [(record.enclave, record.version) for record in self.instances[instance].bumps
                if record.end is not None and record.end < before]

    def bump_cuts(self, instance, before):
        """Memory version at the start of the last bump of each enclave that ended before a time."""
        return _latest(self._effective_bumps(instance, before))

    # Shootdowns of one enclave that wait at an instance at the same time
    def _cluster(self, instance, handle):
        """Unsettled shootdown bumps linked to the handle by overlapping waits."""
        pool = [record for record in self.instances[instance].bumps
                if record.enclave == handle.enclave and not record.settled]
        cluster = [handle]
        grown = True
        while grown:
            grown = False
            for record in pool:
                if record not in cluster and any(record.meets(member) for member in cluster):
                    cluster.append(record)
                    grown = True
        return cluster

    def _local_overlaps(self, instance, handle):
        """EPOCH_BUMP bumps of the enclave whose wait meets the shootdown bump's window.

        A shootdown is served by any bump of its enclave taken after it arrived, so an
        EPOCH_BUMP that waits at the instance at the same time may serve it too.
        """
        return [record for record in self.instances[instance].bumps
                if record.enclave == handle.enclave and not record.shared
                and record.joined is None and record.meets(handle)]

    def _counted(self, instance, enclave):
        return [record for record in self.instances[instance].bumps
                if record.enclave == enclave and record.joined is None]

    def _bounds(self, instance, enclave, start, end, exclude=None, acknowledged=False):
        """Fewest bumps surely taken before start and most possibly begun by end.

        exclude leaves out one bump, with every record that it served, and acknowledged
        ends a shootdown's bump no later than its acknowledgment.
        """
        records = [record for record in self.instances[instance].bumps
                   if record.enclave == enclave
                   and (exclude is None or exclude not in (record, record.joined))]

        def ended(record):
            if acknowledged and record.acknowledged is not None:
                return min(record.finish(), record.acknowledged)
            return record.finish()

        spans = {id(record): (record.begin, ended(record)) for record in records
                 if record.joined is None}
        for record in records:
            if record.joined is not None:
                # A shared bump was taken where every window it served overlaps
                begin, finish = spans[id(record.joined)]
                spans[id(record.joined)] = (max(begin, record.begin),
                                            min(finish, ended(record)))
        low = high = 0
        open_ends = []
        for record in records:
            if record.joined is not None:
                continue
            begin, finish = spans[id(record)]
            high += begin <= end
            if record.settled:
                low += finish < start
            elif finish < start and not self._local_overlaps(instance, record):
                open_ends.append((finish, begin))
        return low + _stabs(open_ends), high

    def epoch_range(self, instance, enclave):
        """(fewest, most) bumps of the enclave at the instance, every recorded one counted."""
        counted = self._counted(instance, enclave)
        settled = sum(1 for record in counted if record.settled)
        waits = [(record.finish(), record.begin) for record in counted if not record.settled]
        alone = [(record.finish(), record.begin) for record in counted
                 if not record.settled and not self._local_overlaps(instance, record)]
        return settled + _stabs(alone), settled + len(waits)

    def unsettled(self, instance):
        """Enclaves whose bumps are all done but whose count is not yet known."""
        records = self.instances[instance].bumps
        waiting = {record.enclave for record in records if not record.settled}
        return sorted(enclave for enclave in waiting
                      if all(record.end is not None for record in records
                             if record.enclave == enclave))

    def settle(self, instance, enclave, seen):
        """Learn the count of shootdown bumps from an epoch read back while none is waiting.

        The value is taken only inside the model's bounds. Returns (ok, explanation).
        """
        low, high = self.epoch_range(instance, enclave)
        counts = [count for count in range(low, high + 1) if count % EPOCH_MODULUS == seen]
        if not counts:
            return False, (f"instance {instance} enclave {enclave} reads epoch {seen}, the model"
                           f" allows {sorted({count % EPOCH_MODULUS for count in range(low, high + 1)})}")
        state = self.instances[instance]
        pending = [record for record in state.bumps
                   if record.enclave == enclave and not record.settled]
        if any(record.end is None for record in state.bumps if record.enclave == enclave):
            return False, f"instance {instance} enclave {enclave} still has a bump waiting"
        pending.sort(key=lambda record: record.finish())
        merges = high - counts[-1]
        taken = 0
        for record in list(pending):
            served = self._local_overlaps(instance, record)
            if merges and served:
                record.joined = served[0]
                record.settled = True
                pending.remove(record)
                merges -= 1
        while pending:
            point = pending[0].finish()
            group = [record for record in pending if record.begin <= point]
            taken += 1
            for record in group[1:]:
                if merges:
                    record.joined = group[0]
                    merges -= 1
                else:
                    taken += 1
            for record in group:
                record.settled = True
                pending.remove(record)
        assert not merges
        self._count_bumps(instance, enclave, taken, self.now)

        # Counters follow the tags of the accesses outstanding
        counters = state.counters
        counters.current[enclave] = state.outstanding[(enclave, counters.epoch[enclave])]
        counters.previous[enclave] = self.outstanding(instance, enclave) - counters.current[enclave]
        return True, f"instance {instance} enclave {enclave} took {counts[-1]} bumps"

    def epochs_between(self, instance, enclave, start, end):
        """Epoch values the enclave may have had at the instance during [start, end]."""
        low, high = self._bounds(instance, enclave, start, end)
        return {count % EPOCH_MODULUS for count in range(low, high + 1)}

    def retired_bounds(self, instance, handle):
        """Fewest and most bumps of the enclave taken at the instance before a shootdown's bump.

        The shootdown's part there is served by the first bump of the enclave that takes effect
        after its command arrived (one already waiting or parked included), so every bump that
        ended by the arrival, or was acknowledged by then, came first, because a recorded end
        or acknowledgment always follows the bump's effect. That count is the epoch the part
        moved the enclave away from. Without an arrival the write's first cycle stands in.
        """
        start = handle.begin if handle.arrived is None else handle.arrived + 1
        serving = handle.joined or handle
        low, _ = self._bounds(instance, handle.enclave, start, start, exclude=serving,
                              acknowledged=True)
        _, high = self._bounds(instance, handle.enclave, start, start, exclude=serving)
        return low, high

    def left_by_shootdown(self, instance, handle, tag_epoch, after, answered=None):
        """Whether an access still outstanding at DONE breaks the shootdown's part at an instance.

        It does when its tag names the epoch that the part retired or an older one, under
        every count of bumps that the model allows, or when it was answered before the
        command arrived. after is a time just past DONE. A tag that the enclave may still have
        as its current epoch never breaks it, so this is never stricter than asking for
        the current epoch alone.
        """
        enclave = handle.enclave
        low, high = self._bounds(instance, enclave, after, after)
        if tag_epoch in {count % EPOCH_MODULUS for count in range(low, high + 1)}:
            return False
        start = handle.begin if handle.arrived is None else handle.arrived
        if answered is not None and answered <= start:
            return True
        retired = min(self.retired_bounds(instance, handle)[0], low - 1)
        return all(shootdown_retired(tag_epoch, retired, current)
                   for current in range(low, high + 1))

    def epoch(self, instance, enclave):
        """Epoch after every recorded bump, begun or done; the count must be settled."""
        low, high = self.epoch_range(instance, enclave)
        if low != high:
            raise ValueError(f"instance {instance} enclave {enclave} took between {low} and"
                             f" {high} bumps, and no epoch read back has settled it")
        return high % EPOCH_MODULUS

    # Acceptable outcomes
    def candidates(self, port, request, time=None):
        """Outcomes the model accepts: list of (result, oldest version, newest version).

        A walk reads its page tables at one version and checks the data page at the same or a
        later one. Bumps cut the two apart. A bump of the requesting enclave (never the host)
        restarts its walks, so every read of a later request comes after it. A bump of the host
        or of the data page's owner restarts nothing, but the data-page check of a response
        given after it is made after it, because a check that spans the bump is sent again. The
        range reported is that of the table reads.
        """
        now = self._time(time)
        ctx = port.ctx
        fences = self._effective_fences(port.instance, port.accepted)
        floor = self.instances[port.instance].floor
        for fence, cut in fences:
            if fence.addr is None and fence.asid_or_vmid is None and _whole_context(fence, ctx):
                floor = max(floor, cut)
        cuts = self.bump_cuts(port.instance, port.accepted)
        if ctx.enclave != 0:
            floor = max(floor, cuts.get(ctx.enclave, 0))
        # A data-page check in progress when a bump takes effect is sent again if it names
        # the bumped enclave, so bumps up to the response count for the check
        check_cuts = self.bump_cuts(port.instance, now)

        accepted = []
        version = self.memory.version_at(now)
        ranges = 0
        while version >= floor and ranges < self.range_limit:
            ranges += 1
            config = self.own_config(port.instance, version)
            results, reads = translations(self.memory, ctx, request, config, version)
            oldest = self.own_config_change(port.instance, version)
            for item in reads:
                if isinstance(item, tuple):
                    oldest = max(oldest, self.memory.last_error_change(item[1], version))
                else:
                    oldest = max(oldest, self.memory.last_change(item, version))
            low = max(oldest, floor)
            for result in results:
                if any(cut > version and fence_covers(fence, ctx, request, result)
                       for fence, cut in fences):
                    continue
                if result.stage not in ("leaf", "own"):
                    accepted.append((result, low, version))
                    continue
                for outcome in self._data_outcomes(port, request, result, config, version, low,
                                                   check_cuts, now):
                    accepted.append((outcome, low, version))
            version = oldest - 1
        return _merge(accepted)

    def _data_outcomes(self, port, request, result, config, version, low, cuts, now):
        """Outcomes of the data-page check of a walk whose tables were read at version.

        The check is made at a version from low (the oldest table version) up to now, and after
        the last bump, ended before now, of the requester and of the owner that the answer names.
        """
        ctx = port.ctx
        base = result
        if not result.ok:
            base = translate(self.memory, ctx, request, replace(config, enable=False), version)
        if not base.ok:
            return [result]
        outcomes = []
        for _, newest, answer in self.own_entries(port.instance, base.paddr, low, now):
            owner = answer.entry.owner if answer.entry.owned else None
            needed = max(cuts.get(ctx.enclave, 0), cuts.get(owner, 0) if owner is not None else 0)
            if newest >= needed:
                outcomes.append(_data_check(base, ctx, request, answer))
        return outcomes

    def check_response(self, port, request, response, time=None):
        """(ok, explanation) for one response; the response is then counted as outstanding."""
        now = self._time(time)
        ctx = port.ctx
        candidates = self.candidates(port, request, now)
        self.instances[port.instance].outstanding[(response.tag_enclave, response.tag_epoch)] += 1
        self.instances[port.instance].counters.capture(response.tag_enclave, response.tag_epoch)
        reasons = []
        for result, oldest, newest in candidates:
            problem = self._mismatch(port, request, response, result, now)
            if problem is None:
                return True, f"matches {result.describe()} of versions {oldest}..{newest}"
            reasons.append(f"versions {oldest}..{newest}: expected {result.describe()}, {problem}")
        if not candidates:
            reasons.append("no state since the last covering fence or bump gives any outcome")
        access = Access(request.access).name.lower()
        head = (f"instance {port.instance} enclave {ctx.enclave} {access} of {request.vaddr:#x}"
                f" got {response.describe()}")
        return False, head + "; " + "; ".join(reasons)

    def _mismatch(self, port, request, response, result, now):
        ctx = port.ctx
        if response.fault != (not result.ok):
            return "fault and translation differ"
        if result.ok:
            if response.paddr != result.paddr:
                return f"pa {response.paddr:#x} differs"
            if response.key != result.key:
                return f"key {response.key} differs"
            if response.pbmt != result.pbmt:
                return f"pbmt {response.pbmt} differs"
            tag_owner = result.owner
        else:
            if response.cause != result.cause:
                return f"cause {response.cause} differs"
            if response.tval != request.vaddr:
                return f"tval {response.tval:#x} differs"
            if result.fault == FaultKind.GUEST_PAGE:
                if not response.gpa_valid or response.gpa != result.gpa:
                    return "guest physical address differs"
                if bool(response.implicit) != result.implicit:
                    return "implicit flag differs"
            elif response.gpa_valid:
                return "gpa_valid is set on a fault that is not a guest-page fault"
            tag_owner = ctx.enclave
        if response.tag_enclave != tag_owner:
            return f"epoch tag enclave {response.tag_enclave} is not {tag_owner}"
        epochs = self.epochs_between(port.instance, tag_owner, port.accepted, now)
        if response.tag_epoch not in epochs:
            return f"epoch tag epoch {response.tag_epoch} is not one of {sorted(epochs)}"
        return None

    # Retire tokens and shootdown completion
    def retire(self, instance, enclave, epoch, time=None):
        """One retire token; False when no response with that tag is outstanding."""
        self._time(time)
        state = self.instances[instance]
        state.counters.retire(enclave, epoch)
        if state.outstanding[(enclave, epoch)] == 0:
            state.underflows += 1
            return False
        state.outstanding[(enclave, epoch)] -= 1
        return True

    def outstanding(self, instance, enclave=None):
        counts = self.instances[instance].outstanding
        return sum(count for (owner, _), count in counts.items() if enclave in (None, owner))

    def check_done(self, enclave, instances=None, handles=None):
        """(ok, explanation) for DONE: no access of an epoch that the shootdown retired is left.

        handles are the shootdown's bumps, by default those of the enclave's shootdown that
        read DONE last. An instance without one counts every epoch but the current as retired.
        """
        handles = self.last_done.get(enclave, []) if handles is None else handles
        parts = dict(handles)
        instances = range(len(self.instances)) if instances is None else instances
        after = math.nextafter(self.now, INFINITY)
        problems = []
        for index in instances:
            current = self.epochs_between(index, enclave, after, after)
            for (owner, epoch), count in self.instances[index].outstanding.items():
                if owner != enclave or not count:
                    continue
                if index in parts:
                    left = self.left_by_shootdown(index, parts[index], epoch, after)
                else:
                    left = epoch not in current
                if left:
                    problems.append(f"instance {index} has {count} outstanding under epoch {epoch}")
        if problems:
            return False, f"DONE for enclave {enclave} with " + ", ".join(problems)
        return True, f"no access of enclave {enclave} from a retired epoch is outstanding"


def shootdown_retired(tag_epoch, retired, current):
    """Whether a shootdown retired the epoch of an access tagged tag_epoch at one instance.

    retired counts the bumps of the enclave at the instance before the bump that served the
    shootdown's part there, so the part moved the enclave away from epoch retired % 256, and
    current counts them at DONE. The part retires that epoch and every older one, never a
    newer one, even if later bumps of the instance have made it old by DONE. Bumps into
    epochs 0 and 128 wait for older accesses to drain, so an outstanding tag is never more
    than 128 bumps behind the current epoch, and its count is the latest one up to current
    that has its epoch. For example, with the part taking epoch 255 to 0 (retired 255) and one more
    bump by DONE (current 257), a tag of 255 was retired and a tag of 0 was not.
    """
    tagged = current - (current - tag_epoch) % EPOCH_MODULUS
    return tagged <= retired


def _latest(bumps):
    """Version of the latest bump of each enclave."""
    cuts = {}
    for enclave, version in bumps:
        cuts[enclave] = max(cuts.get(enclave, 0), version)
    return cuts


def _stabs(windows):
    """Fewest times that fall in every (end, begin) window, each window holding one."""
    count = 0
    point = -INFINITY
    for finish, begin in sorted(windows):
        if begin > point:
            count += 1
            point = finish
    return count


def _merge(accepted):
    """One row per distinct outcome, with the oldest and newest version that gives it."""
    rows = {}
    for result, oldest, newest in accepted:
        if result in rows:
            low, high = rows[result]
            rows[result] = (min(low, oldest), max(high, newest))
        else:
            rows[result] = (oldest, newest)
    return [(result, low, high) for result, (low, high) in rows.items()]


def _data_check(walk, ctx, request, answer):
    """Result of a walk that reached the data page, under one ownership answer for it."""
    access = Access(request.access)
    entry = answer.entry
    granted = rights(entry, ctx.enclave)
    allowed = {Access.EXEC: granted.execute, Access.LOAD: granted.read}.get(access, granted.write)
    if not allowed:
        error = ", read error" if answer.error else ""
        return Result(
            fault=FaultKind.ACCESS, cause=int(fault_cause(FaultKind.ACCESS, access)),
            tval=request.vaddr, owner=entry.owner if entry.owned else None, stage="own",
            reason=(f"data page {walk.paddr:#x} ({entry}{error}) denies {access.name.lower()}"
                    f" to enclave {ctx.enclave}"))
    # A bare stage has no leaf, so it does not limit the installed size
    s1_limit = walk.s1_size if ctx.s1_mode != S1Mode.BARE else None
    sizes = [s1_limit, walk.g_size, GRANULE_SIZE.get(answer.granule), PageSize.SIZE_512G]
    return replace(walk, key=entry.key, owner=entry.owner, granule=answer.granule,
                   size=min(size for size in sizes if size is not None))


def _whole_context(fence, ctx):
    """True when a fence without address or identifier covers every translation of ctx."""
    kind = FenceKind(fence.kind)
    if kind in GVMA_KINDS:
        return ctx.virt
    if kind in VVMA_KINDS:
        return ctx.virt and ctx.vmid == fence.vmid
    if kind in VMA_KINDS:
        return bool(fence.virt) == ctx.virt and (not ctx.virt or ctx.vmid == fence.vmid)
    return False

