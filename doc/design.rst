Poggio-MMU design
=================

Poggio-MMU answers the core's fetch, load and store translations from two
first-level TLBs, refills them from a shared L2 TLB, and walks page tables with
four nested walkers that check every page against the ownership table in
memory. The ports and registers are specified in the interface specification,
and the shared types are in ``pgo_pkg``.

A request's life
----------------

Take a load from a guest in VS mode. The data TLB compares it with all 48
entries in the cycle it is accepted, and a hit is checked, coded and tagged
into the load port's response register in that cycle, so the core has it in
the next. On a miss the request takes one of the eight miss slots with its
whole translation context, and the slot's request enters the L2 TLB in that
same cycle. The L2 addresses its SRAM in the next cycle, compares and
registers the outcome in the cycle after, and hands the entry to the data
TLB in the third. The data TLB writes the entry into its array and loads the
load's answer into the response register in that cycle, and the core sees
the answer one cycle later.

When the L2 misses, the request joins the miss queue, or merges onto a walk
for the same page and context that is already queued or running. A walker
takes the queued miss, runs the two-stage walk through the walk caches, the
ownership checker and AXI, and hands the final host physical address to the
walk's completion slot. The completion slot checks the data page against the
ownership table, builds the entry and sends it back. The L2 installs it and
every L1 slot waiting on that walk takes it.

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - unit
     - what it holds and does
   * - ``pgo_top``
     - instances and wires the units, with no logic of its own
   * - ``pgo_itlb``
     - 32 fully associative entries of every page size, four miss slots
   * - ``pgo_dtlb``
     - 48 fully associative entries with a load and a store compare port,
       eight miss slots shared by both ports, two L2 request channels
   * - ``pgo_l2tlb``
     - 256-set 4-way SRAM array for 4 KiB and 64 KiB entries, 64-entry
       superpage array, 8-entry miss queue, fill and sweep logic
   * - ``pgo_ptw``
     - four walkers, one completion slot per miss-queue entry, the arbiters
       for the walk caches, the ownership checker and the read port
   * - ``pgo_pwc``
     - 32-entry stage-1 non-leaf cache and 64-entry G-stage cache, inside
       ``pgo_ptw``
   * - ``pgo_own``
     - 64-entry cache of region descriptors and page-entry words, the table
       reader and the access rules
   * - ``pgo_epoch``
     - 64 epochs and 128 outstanding counters, retire tokens, the
       outstanding limit
   * - ``pgo_sdn``
     - ring node, shootdown initiation and the fence sequencer that drives
       every invalidation
   * - ``pgo_axi``
     - AXI4 manager with a pool of eight read IDs and the log write channel
   * - ``pgo_regs``
     - context CSR copies and the APB registers
   * - ``pgo_fault``
     - ownership-violation log ring writer

Broadcasts
----------

Two events reach every array in the cycle they happen. A bump
(``epoch_bump_valid``) clears every TLB entry whose owner or requester is the
bumped enclave and flushes the ownership cache. An invalidation taken from
``pgo_sdn`` (``sdn_inval_valid`` and ``l2_sdn_inval_ready``) clears matching
entries in the L1s, the superpage array and the walk caches at once, and
starts whatever clearing the SRAM array needs.

Work in flight goes stale only where the event covers it. Each walker,
completion slot and L1 miss slot holds the captured context of its request,
and two package functions decide. ``inval_covers_ctx`` matches an
invalidation on kind, ASID, VMID and V, with the address ignored.
``bump_covers_ctx`` matches a bump of enclave E on requester E, and never
matches a host bump. The walk caches clear by the same two rules, except that
a bump touches only stage-1 entries.

Stale work installs nothing. A stale walker finishes its outstanding read and
ownership check, which it must still consume, and restarts from the root. An
L2 lookup in flight in a bump cycle or in the cycle of an invalidation is
answered as stale and sent again (see Lookups in flight), and an L1 that
receives a walk result in the cycle of an invalidation that covers the slot
drops it and sends the slot to the L2 again.

We keep walks moving under a stream of bumps without making a bump wait for
memory. A bump waits only for the results already checked to reach the core,
and the ownership checks still in progress are marked and judged when they
end (see Ownership checks). ``pgo_epoch`` raises ``epoch_hold`` while a bump
waits, and ``pgo_own`` then launches no check in its first pass, new or
replayed, so no check ends during the wait except those already in its
pipeline and those sent again. Six busy signals, each driven from flops, say
where checked work is still on its way:

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - signal
     - high while
   * - ``own_epoch_busy``
     - a check is in the checker's two pipeline stages or its answer
       register
   * - ``own_epoch_resent``
     - a check sent again is in progress
   * - ``ptw_epoch_busy``
     - a completion slot holds a result for the miss queue
   * - ``l2_epoch_busy``
     - the L2 holds a walk result not yet given to the L1 slots
   * - ``tlb_epoch_busy``
     - an L1 miss slot holds a walk result not yet loaded into its port's
       response register

A result moving from one unit to the next raises the next unit's busy in the
cycle after the handshake, so there is no gap. Once the hold has been seen for
a cycle and every busy is low, the bump takes effect. Nothing checked before
the bump is then on its way to the core, and every check in progress is
parked in the checker, where the bump marks it.

A bump that would wrap an epoch while its previous counter is non-zero is
parked in a per-enclave bit and frees the bump path, so bumps of other
enclaves go ahead of it.

L1 and L2 lookup pipeline
-------------------------

The L2 TLB works on a lookup in three cycles: address, compare and answer.
The table follows one load that misses in the data TLB in cycle t and hits in
the L2.

.. list-table::
   :header-rows: 1
   :widths: 10 45 45

   * - cycle
     - data TLB
     - L2 TLB
   * - t
     - compare with 48 entries, miss, slot captured and the request offered
       on a load-side channel
     - request taken into the channel register, its 64 KiB flag read and
       registered beside it
   * - t+1 (address)
     - ready may stay high
     - grant from the channel registers, SRAM addresses driven, every
       channel register compared with the superpage array, match vectors
       and the granted lanes registered
   * - t+2 (compare)
     - lookup shown on ``l2_tlb_compare``, ready dropped for every port
       with a slot that sent or waits on it
     - SRAM data out (about 5.3 ns after the clock at the slow corner), tag
       and context compare, one entry picked, hit with the entry or miss
       registered. Nothing else follows the read data.
   * - t+3 (answer)
     - the waiting load answered to the core from the registered outcome,
       with the permission check and fault coding of this cycle. The entry
       is compared with this cycle's lookups as an entry and written into
       the array at the end of the cycle.
     - outcome driven from registers. A miss joins a walk, takes a
       miss-queue entry or is refused, decided from registers with the
       other lane's decision and this cycle's freed entries forwarded.
   * - t+4
     - lookups hit the new entry in the array
     -

So a single miss that hits in the L2 is answered in t+3. A load of the same
page accepted in t+3 hits the arriving entry and is answered in t+4, and one
accepted in t+4 hits the array and is answered in t+5.

Each SRAM port serves one probe a cycle. The 4 KiB probe reads set VPN[7:0]
and the 64 KiB probe reads set VPN[11:4]. A flop per set says whether that
set may hold a 64 KiB entry, and only then does a lookup need both probes.
Entries keep their full page number, so either probe can hit an entry of
either size. Up to two lookups are granted a cycle, round-robin over the
three channel registers from the one after the last grant, stopping at the
first request that does not fit, so that a request needing both ports is
never passed over for ever. A force-walk request takes a lane and no port.

The grant and the SRAM addresses come from registers of the L2 alone. That
is why a request enters a channel register of the L2 one cycle ahead of its
address cycle, and why the 64 KiB flag is read then. The L1 offers a new miss
in the cycle it misses, from the request and context it is capturing into
the slot, so the channel register costs no cycle. A 64 KiB entry written
while a request is offered or waits in a channel register is ORed into that
request's flag from the array's written-entry registers in the next cycle,
which is the first in which the lookup can read the new entry. The grant and
the fill thus never reach the flag registers. A flag that is cleared
meanwhile only costs a second probe.

In the worst case the fetch, load and store ports all miss in cycle t, and
every lookup needs both probes. The example below has the three lookups hit
in the L2, with the round-robin pointer at the fetch channel.

.. list-table::
   :header-rows: 1
   :widths: 10 30 30 30

   * - cycle
     - fetch
     - load
     - store
   * - t
     - miss, offered, taken
     - miss, offered, taken
     - miss, offered, taken
   * - t+1
     - address
     - waits in its channel register
     - waits in its channel register
   * - t+2
     - compare, fetch ready low
     - address
     - waits
   * - t+3
     - answer and response
     - compare, load ready low
     - address
   * - t+4
     - array hit for the page
     - answer and response
     - compare, store ready low
   * - t+5
     -
     - array hit for the page
     - answer and response

The store is answered in t+5 and lookups from t+5 on hit its entry, which is
the L2-hit target. Had the load and store needed one probe each, both would
have been granted in t+2 and answered in t+4. A third miss of one port while
its channel register is full waits in its slot and is offered once the
register has been granted.

Fills and sweep steps take only SRAM ports that no lookup needs. A fill or
sweep step that has waited four cycles for a port is granted its ports in the
next cycle, and no lookup is granted in that cycle. The hold is decided from
a counter register, so it adds nothing to the grant path. A fill write must
not meet a read of its set on the other port, so it waits while any channel
register or the sweep could read that set, except in a hold cycle, in which
no channel register can be granted and so none blocks it. The sweep takes
the free ports ahead of a fill, so a fill waits while a probe or sweep runs.
That costs nothing, because a fill still pending when an invalidation is
taken is dropped anyway.

Several entries can match one address after a partial fence, because fills do
not search for overlapping sizes. Every lookup then picks one entry by fixed
priority. An L1 takes the lowest index, and the L2 takes the superpage array
first, then the 4 KiB probe's ways in order, then the 64 KiB probe's.

The superpage array is compared in the address cycle, one cycle ahead of the
SRAM compare. We compare every channel register with all 64 entries, granted
or not, and register the three match vectors. In the compare cycle a lane
takes its own channel's vector, masks it with the valid bits, picks the
lowest matching index and reads that entry out. That keeps the 64-entry
compare off the path from the SRAM data to the outcome registers, which is
one one-hot select across the superpage hit and the eight SRAM ways.

The vectors describe the array as it stood in the address cycle, and only a
fill can change an entry's contents between the two cycles. A one-hot
register marks the entry written by the address cycle's fill, and for that
entry the lane uses the request's compare with the fill entry, which is
registered beside the vectors. For example, a 2 MiB fill of page P in cycle
t that evicts page Q makes a request for P addressed in t hit in t+1 and a
request for Q miss. The match registers are not reset, because they are read
only under the valid bits and the fill marker, which are. The L2 checker
asserts that every lane's superpage answer equals a search of the array as
it stands in the compare cycle.

Pseudo-LRU updates and the flop fields of an SRAM fill (valid, owner,
requester, the 64 KiB flag) are applied one cycle after the SRAM write. A
bypass makes the 64 KiB flag read 1 in that cycle, which can only cost a
second probe, and a bump checks the owner that the entry is about to get.

In the L1s every entry keeps registered context-match bits for V clear and V
set. A CSR write is seen one cycle later, so a lookup in the cycle after a
CSR write simply misses, the arriving entry included, and takes a slot. The
permission check runs on every entry beside the compare, and the fill
victims are chosen a cycle ahead from registered state.

L2 to L1 interface
------------------

Every signal between ``pgo_l2tlb`` and the two L1s is listed below, with the
cycle in which it is driven. Channel 0 is the instruction TLB's, channels 1
and 2 the data TLB's. Lanes 0 and 1 are the two lookups that the L2 can have
in each stage, and a lookup keeps its lane from the address cycle to the
answer cycle. Every output of the L2 in the table is driven from its
registers, except the status in ``l2_tlb_lookup_resp``, which is decided in
the answer cycle from registers, and ``l2_tlb_req_ready``, which follows the
grant.

.. list-table::
   :header-rows: 1
   :widths: 30 10 60

   * - signal
     - type
     - cycle and meaning
   * - ``tlb_l2_req_valid[2:0]``, ``tlb_l2_req[2:0]``
     - ``l2_req_t``
     - an offer for channel register k (TLB, slot, page, captured context,
       force-walk). It is taken at the end of a cycle in which valid and
       ready are both high, and its address cycle is the next cycle at the
       earliest. An offer that is not taken is simply not sent, and valid
       never waits for ready.
   * - ``l2_tlb_req_ready[2:0]``
     - bit
     - channel register k is empty, or its request is granted in this
       cycle. Derived from L2 registers alone.
   * - ``l2_tlb_compare_valid[1:0]``, ``l2_tlb_compare[1:0]``
     - ``l2_slot_t``
     - the TLB and slot of the lookup in its compare cycle on lane k. The
       L1 drops ready in this cycle on every port that has a slot which
       sent this lookup or waits on it.
   * - ``l2_tlb_lookup_valid[1:0]``, ``l2_tlb_lookup_resp[1:0]``
     - ``l2_lookup_resp_t``
     - the answer cycle of the lookup on lane k: TLB, slot, status and, for
       a hit, the entry. The status is ``L2_HIT``, ``L2_QUEUED`` (joined a
       walk or took a miss-queue entry), ``L2_REFUSED`` (queue full or
       refused misses ahead, the slot waits for its wake-up) or ``L2_STALE``
       (the slot offers the request again).
   * - ``l2_tlb_announce_valid``, ``l2_tlb_announce``
     - ``l2_slots_t``
     - a walk result reaches the slots in the masks in the next cycle. The
       L1 drops ready in this cycle on every port that the result can
       answer.
   * - ``l2_tlb_walk_valid``, ``l2_tlb_walk_resp``
     - ``l2_walk_resp_t``
     - the walk result, with the same masks as the announcement of the
       cycle before
   * - ``l2_tlb_wake_valid``, ``l2_tlb_wake``
     - ``l2_slot_t``
     - the refused slot for which an entry is now kept. At most one a cycle.
       The slot offers its request again, ahead of every other slot of its
       TLB.

A walk result is announced in the cycle after its completion reaches the
miss queue and delivered in the cycle after that. A walk takes joins up to
and including its completion cycle, and the announcement carries them. From
the announcement on it takes no more, so a miss of its page and context whose
answer cycle comes later starts a walk of its own or is refused, even while
the finished walk's fill still waits for a port. That costs a walk in a rare
case and leaves no slot waiting for a result that has already gone.

Bumps (``epoch_bump_valid``) and taken invalidations (``sdn_inval_valid``
with ``l2_sdn_inval_ready``) reach both sides in the same cycle.

Ready and answers in the L1
---------------------------

Every response of a port leaves the port's response register, so the core
sees no logic of the block behind its response. The register is loaded at
the end of every cycle, with a hit accepted in that cycle or with one answer
of a miss slot, and it is empty otherwise. A hit accepted in cycle t is
compared, checked, coded and tagged in t and reaches the core in t+1. A miss
slot loads the register in the answer cycle of an L2 hit, in the delivery
cycle of a walk result, or later from a finished answer that it holds, and
the core sees the answer one cycle after the load. So a lone miss that hits
in the L2 refills the array in t+3 and is answered in t+4.

.. list-table::
   :header-rows: 1
   :widths: 24 38 38

   * - source
     - loads the register in
     - ahead of it
   * - hit of the port
     - its acceptance cycle t
     - the compare with every entry and with the arriving entries, the
       permission check, the address and the tag read
   * - L2 hit of a slot or of the slot it waits on
     - the lookup's answer cycle
     - the slot's permission check and fault coding on the registered
       outcome, the stale check, the answer select, the tag read
   * - walk result
     - its delivery cycle
     - as for an L2 hit, on the result
   * - finished answer held in a slot
     - a later cycle
     - the permission check and fault coding on the stored result

The tag is read inside the L1 from its own copy of the 64 epochs in the
load cycle (see `Epoch counting`_). A translation names the entry's owner and
a fault names the slot's requester.

Nothing stays in the register for a second cycle. A port's ``ready`` is a
register too, and it is low in every cycle in which a slot of the port can
load the response register, so a hit accepted in a cycle never meets a
slot's answer. We
compute ``ready`` for cycle c+1 at the end of c from the next slot state and
from L2 outputs that are registered in the L2. It is low in c+1 when

* a slot of the port, or a slot that one of them waits on, has its lookup in
  the compare cycle in c (``l2_tlb_compare``), so its answer cycle is c+1,
* a walk result is announced in c for such a slot (``l2_tlb_announce``), so
  it is delivered in c+1,
* a slot of the port will hold a finished answer in c+1, because an answer
  of c lost the register or a range fault is coded,
* no miss slot will be free for the port in c+1, counting the slots that c
  takes and frees, or the epoch unit's registered accept flag, which
  follows the outstanding total at the end of c-1, is low.

A request that misses in c and follows a slot whose lookup is in the compare
cycle, or whose walk result is announced, counts with its leader. Answers
that meet in one cycle load the register one a cycle, and each one left over
holds its slot in the finished state, which keeps ``ready`` low for the next
cycle, so a waiting answer is never passed over by new hits. An L2 hit goes
first in its answer cycle, ahead of held answers and walk results, which
keeps the L2-hit target whatever else the port has to answer. When two L2
hits of one port have the same answer cycle, the older slot goes first and
the other goes in the next cycle, ahead of the other held answers. The rest
go oldest first. A dropped ``ready`` can be wasted, for example when the
compared lookup misses in the L2. Note that ``ready`` is low in the first
cycle after reset, because the register resets low.

A held answer is still on its way to the core, so the events that make a
lookup stale also reach it, up to and including its load cycle. A bump (of
any enclave) drops every answer from an L2 hit that is not yet loaded, in its
answer cycle or held, and a taken invalidation drops every such answer, from
an L2 hit or a walk, whose slot context it covers. The slot and the slots
waiting on it are then looked up again. We drop on any bump, which is more
than the bump of the requester or owner that needs it, because the L2 makes
the lookup stale on any bump as well. A walk result that is not yet loaded
never meets a bump, because the bump waits while the L1 holds one
(``tlb_epoch_busy``) and while the L2 announces and delivers one
(``l2_epoch_busy``). A walk result is also dropped, with the same effect,
when an invalidation that covers the slot is taken in its announcement cycle
or its delivery cycle. An answer that is loaded has been given to the core,
and nothing takes it back. A range fault reads no entry and is never
dropped.

The table gives what each event does in the cycle c in which a response is
loaded. The response reaches the core in c+1 and is counted in c+1.

.. list-table::
   :header-rows: 1
   :widths: 19 27 27 27

   * - event in c
     - hit accepted in c
     - L2-hit answer, in its answer cycle or held
     - walk result, in its delivery cycle or held
   * - bump of enclave E
     - loaded with E's epoch as it stood in c, when E is the owner. The
       entry is cleared at the end of c, and the response is counted in
       E's previous counter in c+1.
     - not loaded. The request is looked up again.
     - cannot happen. The bump waits until every walk result is loaded.
   * - taken invalidation that covers the slot's context
     - loaded, since the entry was read before the invalidation takes
       effect. The entry is cleared at the end of c.
     - not loaded. The request is looked up again.
     - not loaded. The request is looked up again.
   * - taken invalidation that does not cover it
     - loaded
     - loaded, and the entry is written
     - loaded
   * - context CSR write
     - loaded. The lookup used the copies as they stood in c.
     - loaded with the captured context. A request accepted in c+1 misses,
       also for this page.
     - loaded with the captured context
   * - reset
     - lost with the core's reset
     - lost
     - lost

A range fault held in a slot is loaded like a hit in every row. A bump of
the tag's enclave in the count cycle c+1 sends the count to the previous
counter, because the bump moves the current counter first.

Refused misses
--------------

A miss that finds every miss-queue entry taken is refused in its answer
cycle, and its L1 slot waits for a wake-up. Refused misses are served in the
order of refusal across the three channels, and two refused in one cycle are
ordered by lane. The L2 keeps that order in a list of up to twelve slots
(the four of the instruction TLB and the eight of the data TLB), which only a
reset clears.

While the list is not empty, a miss-queue entry that is free is not given to
a new miss. Instead it is kept for the slot at the head of the list, that slot
is taken off the list and woken, and its request is offered again. One slot
is woken a cycle, so two entries that free together are kept for the first
two slots in consecutive cycles. A miss that is not a woken slot's is refused
while the list is not empty, even when an entry is free, and otherwise takes
a free entry.

The answer to the woken slot's lookup decides what happens to the kept
entry. A miss that joins no walk takes it. Any other answer (a hit, a join
onto a walk, a stale lookup) passes it to the next slot on the list, which is
woken in the next cycle (or the one after, when another slot is woken then),
or frees it when the list is empty. A slot made
stale offers its request again as a new miss, so it may be refused again and
go to the end of the list.

The queue after L2-4 of the design review shows why the pass matters. The
queue is full, and a fetch on page P, a load on P and a store on Q are
refused in that order. The first freed entry is kept for the fetch, which is
woken, misses and takes it. The second is kept for the load, which is woken,
misses and joins the fetch's walk on P, so the entry passes to the store,
which is woken and takes it.

A refused miss therefore waits for at most as many freed entries as there are
refused misses ahead of it, plus one, and plus its own resend. A woken slot's
lookup has its answer cycle at most 12 cycles after its wake-up: the L1
offers it within two cycles, a channel register is granted within four
cycles of being loaded (three channels and one cycle of background hold),
and the lookup is answered two cycles after its address cycle. The L2
checker asserts that refused slots are woken in the order of refusal, that
each waits for no more freed entries than that bound, that every wake is
followed by the slot's answer cycle within 12 cycles, and that every kept
entry is kept for exactly one woken slot or is free.

Lookups in flight
-----------------

A bump or a taken invalidation can clear an entry that a lookup has already
read, and the L1 writes the arriving entry at the end of the answer cycle. So
a lookup is made stale when a bump takes effect, or an invalidation that
covers its captured context is taken (``inval_covers_ctx``, the address
ignored), in its address, compare or answer cycle. An invalidation that does
not cover the context cannot clear an entry that the lookup can hit, because
a hit matches the lookup's own V, VMID and ASID, and ASID fences spare global
entries. A stale lookup is answered ``L2_STALE`` in its answer cycle. It gives no hit, joins no
walk, takes no entry, does not go on the refused list, passes on an entry
kept for its slot, and the L1 writes nothing and offers the request again. A
context CSR write changes nothing in flight, because the slot and the L2 hold
the context captured with the request.

.. list-table::
   :header-rows: 1
   :widths: 16 28 28 28

   * - event
     - in the address cycle
     - in the compare cycle
     - in the answer cycle
   * - bump
     - stale
     - stale
     - stale. The L1 also clears its entries of the bumped enclave in this
       cycle, and lookups of this cycle do not hit the arriving entry.
   * - taken invalidation that covers the lookup's context
     - stale
     - stale
     - stale, as for a bump
   * - taken invalidation that does not cover it
     - no effect
     - no effect
     - no effect
   * - probe or sweep running
     - no effect
     - covered entries count as invalid
     - no effect
   * - context CSR write
     - no effect
     - no effect
     - no effect on the answer and the array write. A lookup accepted in the
       next cycle misses in the L1, the arriving entry included.
   * - reset
     - lookup lost
     - lookup lost
     - lookup lost

A probe or a sweep runs for a few to about 130 cycles after the cycle in
which its command is taken. From the next cycle until the cycle that compares
its last sets, every compare cycle treats the entries that the command covers
as invalid (``inval_match``), and from the cycle after that the valid bits
are clear. So no lookup hits a covered entry while the command runs, and the
fence's done, which waits for the sweep, finds no lookup in flight that can
still return one.

A reset clears the channel registers, the lanes, the miss queue, the refused
list and every L1 slot, so nothing accepted before it is answered. A stale
request is answered from a lookup whose address cycle comes after the event,
at the earliest four cycles after the stale answer. Bumps are at least two
cycles apart and follow a wait of their own, so they cannot keep every
lookup stale.

Miss slots
----------

A slot holds the request, its context from ``make_ctx``, its state and, once
answered, its result. A slot whose page and context equal an older waiting
slot's does not ask the L2 and takes the older slot's result. Every slot
judges the result on its own access type, privilege and HLVX flag, so a load
and a store waiting on one page can get different answers.

Slots waiting to be sent are offered on the L2 channels in round-robin
order, starting after the slot offered last. A woken slot goes ahead of every
other and is offered from the cycle after its wake-up at the latest. A slot
whose lookup was refused is not offered again until it is woken, so refused
misses cannot hold the SRAM ports that the fills need. A new miss is offered
in the cycle it misses when no slot of its TLB waits to be offered and a
channel can take it, and otherwise waits in its slot like any
other.

A hit that fails the permission check takes a slot with the force-walk flag,
and the L2 then ignores its hits. The cached entry holds no guest physical
address, so a guest-page fault must come from a walk. The same applies when
an L2 hit fails the slot's check.

Walks
-----

A walker handles one miss-queue entry. For each stage-1 level it first needs
the host physical address of the table page. With V set, that comes from the
G-stage cache or from a nested G-stage walk, whose own table pages are each
checked to be owned by the host. The walker then asks ``pgo_own`` whether the
requesting enclave owns the stage-1 table page and reads the PTE with that
page's key index. A cold Sv48 over Sv48x4 walk makes up to 24 PTE reads and 25
ownership checks.

The stage-1 non-leaf cache keeps the host physical address and key index of
the next table, so a walk whose upper levels hit goes straight to the leaf
read. After the leaf the walker translates the final guest physical address
and hands the walk to the completion slot of its miss-queue entry. The walker
is then free for the next miss, while the completion slot waits for the data
page's ownership check. With a 40-cycle memory this keeps one refill every 16
cycles possible while each miss needs two serial reads (the leaf PTE and the
ownership word).

The walk result does not depend on the access type. It is a leaf entry with
the permissions of both stages and the ownership rights of the requester, or
a fault with its kind, level, stage, guest physical address and implicit
flag. A fault from an ownership denial of a table page also carries that
page's owner, owned flag and state, which the L1 puts into the violation-log
record. The implicit read of a VS-stage table page needs R in its G-stage
leaf, because MXR only covers explicit loads, so the walker never looks at
either MXR bit.

A request whose virtual address is out of range never leaves its L1 slot.
The slot codes the range fault from the registered request and context, so it
takes no L2 lookup and no miss-queue entry, and answers two cycles after it
was accepted.

Each walk cache takes one lookup a cycle and answers two cycles later. The
G-stage cache holds no key index, because the key of a host page depends on
the check kind and the requester, so every table page still goes through
``pgo_own``. Only the stage-1 cache carries a key, that of the next table.
Ownership requests leave the walkers through a two-entry buffer, so the port
is driven by flops.

Ownership checks
----------------

``pgo_own`` answers each check with the page entry and its granularity. A
uniform region answers for 2 MiB, a region with a page table for 4 KiB, and
with checking disabled the answer covers any size. Descriptors and page-entry
words are cached, and up to four table reads are in flight. A read that
misses the cache merges onto a read in flight for the same word unless that
read is stale or marked. Reads go stale on a write to the ownership
registers, and then neither fill the cache nor feed a check.

Each of the eight check slots holds a 64-bit mark, one bit per enclave, a
pointer bit and a pass state, and each table read a marked bit. The bump
broadcast sets the bumped enclave's bit in every slot in its first pass that
is not free, and marks every read in flight, including one whose data returns
in that cycle. A marked read still feeds the slots that wait on it but fills
nothing and takes no merge, and the cache's flush wins over its fill anyway.
The pipeline is empty in the broadcast cycle, because the hold stops launches
two cycles ahead of it, so a mark never changes under a check in the
pipeline. A table-page check ignores host bumps altogether.

The broadcast also sets the pointer bit of a slot that holds a table
descriptor, or will get one from a read in flight, and has not got its word
of page entries yet: a slot waiting on a read, or one carrying a descriptor.
A slot waiting for a free read slot carries nothing and looks its descriptor
up again, so it needs no pointer bit.

The outcome is decided in the second stage, where the answer is formed. The
slot's mark is indexed by the requester and by the owner of the entry used,
and the pointer bit counts when the answer comes through a word of page
entries. A hit on the requester, when it is an enclave, drops the check,
which answers at once with an error that the stale walk ignores. Any other hit discards it. The
slot then goes back to the start with nothing carried and its mark cleared,
in a pass state that says it was discarded. Such a slot is replayed only
while the hold is low, and from its launch on it is a check sent again, which
raises ``own_epoch_resent`` and is never judged again. A slot passes through
three pass states in all, first pass, discarded and sent again, and returns
to the first when it is freed.

The pointer bit covers a case that the entry alone does not. Region R points
to array X, where enclave 5 shares page p with enclave 3. A check of p for
enclave 3 reads R's descriptor, and then R becomes uniform and enclave 5 is
shot down, which marks the check with 5. Once DONE reads 1 the monitor may
reuse X for a region whose pages were free, and the check's word read may
then find an entry that gives p to enclave 3. That entry names no bumped
enclave, so only the pointer bit discards the check.

For example, a data-page check of enclave 7 reads a uniform descriptor from
the cache, which names enclave 5 as owner in shared-read, and then waits for
nothing. A bump of enclave 5 between the descriptor lookup and the answer is
impossible, since both happen in the pipeline, but a bump of 5 while the same
check waits on its descriptor read sets bit 5, and the check is then
discarded when the descriptor arrives and sent again. A bump of enclave 9
instead sets bit 9, and the check stands.

The ownership proof (``make formal``) is bounded at 14 cycles from reset, and
we have not reached an inductive proof, because the invariants over the cache
and the slots' carried data are wide. It watches one enclave, a free
constant, and its memory writes into every entry it returns when the read was
issued, counted in register writes and bumps of the watched enclave. It
checks that no answer comes from data read before the latest register write,
that no entry of the watched enclave, or for it as requester, is answered
from a read before its latest bump, and that no answer comes from a word read
after a bump of it that followed the word's descriptor. The depth covers what
it checks for the following reason. Old data can reach an answer only through
a cache line, a table read in flight, a slot's carried data or a pipeline
stage. A register write clears or marks each of them in the cycle it happens,
and a bump flushes the cache and marks the reads in flight and the slots in
their first pass. A failing case is therefore one check's path, a descriptor
read and a page-entry read, with one register write or one bump placed
somewhere on it, and that fits in 14 cycles with all eight slots and four
reads in use. A check sent again reads only after the bump that discarded it,
and no bump can come while it runs. The cache cannot fill its 64 lines in 14
cycles, but an eviction only drops data and a flush clears every line. This
is an argument and not a proof, and the known-issues list says so. With the
design's discard of a word read through an old descriptor taken out, the
proof fails (see the protocol models page).

Epoch counting
--------------

``pgo_epoch`` keeps an 8-bit epoch and two 8-bit counters for each of the 64
enclaves in flops. Each L1 keeps its own copy of the 64 epochs
(``epoch_copy_q``), reset to zero and incremented for the enclave of the
bump broadcast (``epoch_bump_valid``) at the end of the broadcast cycle,
which is when ``pgo_epoch`` writes its own. The copies therefore always
equal the epoch unit's epochs, and the top checker asserts it. The tag of a
response is read from the copy in the cycle the response register is loaded,
so no lookup or answer path reaches ``pgo_epoch``.

Three count channels (fetch, load, store) take the valid bit and the tag of
each response register, which is the core's response itself. In the cycle
after the load, when the core sees the response, ``pgo_epoch`` adds one to
the counter that the tag names then. That is the current counter when the
tag's epoch equals the enclave's epoch and the enclave is not bumped in this
cycle, and the previous counter otherwise. Within a bump cycle the counter
move comes first, then the tokens, then the counts. Three token channels
decrement, and tokens are registered on entry, which costs one cycle of the
shootdown budget after the last token but keeps the counter update inside
the clock period.

Take a bump of enclave 5 broadcast in cycle c. A hit of an enclave-5 entry
accepted in c-1 is counted in c, the bump cycle, in the previous counter
after the move. A hit accepted in c reads epoch e from the copy, whose new
value e+1 is written at the end of c, so it is counted in c+1 with tag e,
which names the previous counter. A hit accepted in c+1 reads e+1 and is
counted in the current counter. So a previous counter rises only in its
enclave's bump cycle or, in the cycle after it, by the count of a
translation loaded in the bump cycle, and the epoch checker asserts exactly
that. Every other answer of a missed request that could be loaded in the
bump cycle is dropped or cannot exist there (see `Ready and answers in the
L1`_).

The prev-zero vector tells ``pgo_sdn`` which enclaves have drained. For
enclave E it is high when E's previous counter is zero, no bump of E waits
or is parked, E is not bumped in this cycle, and E was not bumped in the
previous cycle. The last term stands for a translation loaded in the bump
cycle and not yet counted, which the drain check must treat as outstanding.
It is taken from the registered bump select rather than from the count
channels, so the vector follows registers of ``pgo_epoch`` alone, at the
cost of one cycle after a bump with nothing to count. The outstanding total
that the ports' limit follows adds the counts of the response registers and
subtracts the tokens applied.

A bump is taken in cycle c and broadcast from a register in c+1, when the
epoch, the counters, the L1 copies and every array change together. Bump
ready is low during a broadcast, so bumps are at least two cycles apart, and
a count never meets two bumps of its enclave.

Ring node and fences
--------------------

``pgo_sdn`` holds the ring input register, one pending command and one
pending acknowledgment per initiator, the node's own shootdown state, and a
fence queue. Fences are carried out one at a time as invalidation commands to
the arrays, and done is pulsed once the command is taken and the L2 sweep, if
any, has finished.

Clock
-----

The block runs on one 80 MHz clock, and every unit is synthesized and laid
out alone from one set of timing constraints (``syn/pgo.sdc``), so the
constraints give each path between two units a budget at the ports. The
path is cut at the port, and each side gets a share of the 12.2 ns that the
period leaves after the clock uncertainty. The constraints write the share
as the time at which the signal is valid at the port. That time is the
receiving unit's input delay, and the rest of the 12.2 ns is the driving
unit's output delay, so the two sides of a path always add up to the
period. A register's output counts as valid 2.0 ns after the clock, or
2.5 ns where it reaches several units. For example, the walk result leaves
the L2's registers at 2.0 ns, and the L1 has the rest to answer the core,
which wants its response 5.0 ns before the clock, and to update its slots.

Three boundaries have logic on both sides, and each of their shares is
tighter than the logic behind it:

* The L1 offers a new miss in the cycle it misses, so the offer follows the
  core's request (valid at 2.5 ns), the compare with every entry and the
  merge with waiting slots, and is valid at 8.0 ns. The L2 then has 4.2 ns
  to take it into a channel register and read the set's 64 KiB flag.
* The L2's answer status follows the bump and invalidation broadcast
  through the covering compare and the miss queue's join, take or refuse,
  so it does not come from registers alone. Its budget is 1.0 ns after the
  broadcast.
* The epoch capture runs from that status through the L1's answer select
  (2.0 ns), the epoch unit's read of the enclave's epoch (1.5 ns) and back
  through the L1 into the core response.

The three-cycle lookup keeps the SRAM read data out of the L1. The data is
valid at 6.0 ns (the macros give it 5.3 ns after the clock at the slow
corner, by their timing library), and the L2 compares, picks and registers
the outcome in the 6.2 ns left. The L2 is laid out in four parts: the array
with its 18 macros and its valid, owner and flag flops, the superpage array,
the miss queue, and the rest, from which the other three are cut out as
ports. The constraints give each of those cuts a share in the same way.

The results below are at the slow corner unless a corner is named. The
L1s were laid out on commit e190d18. The L2's parts were laid out a second
time after their internal cuts were moved to where the first layouts put
their logic (the superpage array and miss queue on a9c5eab, the array on
bdafc39 with a larger die, since on 2200 um half of it was short of routing
tracks), and the rest a third time on 47e1417. The full-design synthesis ran
on d008380. All these commits hold the same RTL of the L1s and the L2.

.. list-table::
   :header-rows: 1
   :widths: 22 26 52

   * - run
     - figure
     - worst path
   * - ``make synth``, full design
     - -3.342 ns before repair, layout estimate missed by 0.26 ns
     - before repair, from the L2's round-robin pointer through the grant to
       a channel's 64 KiB flag register (``u_l2tlb.u_issue.flag_q[0]``),
       and the same grant reaches the address pins of all 18 macros
       (-3.111 ns). In the estimate, from a data-TLB slot's leader register
       to the load response.
   * - ``make pnr-pgo_itlb``, layout size
     - +0.152 ns setup, +0.044 ns hold, +0.180 and +0.018 ns at the fast
       corner
     - the epoch's answer passed into the fetch response
   * - ``make pnr-pgo_dtlb``, layout size
     - +0.151 ns setup, +0.044 ns hold, +0.180 and +0.018 ns at the fast
       corner
     - the epoch's answer passed into the load and store responses
   * - ``make pnr-pgo_l2tlb_rest``
     - -3.286 ns setup, -3.065 ns at the fast corner
     - the miss queue's status to the L2's answer port, which carries the
       whole shortfall of the status budget. Nothing else misses by more
       than 0.01 ns.
   * - ``make pnr-pgo_l2_array``
     - -3.002 ns setup, +0.188 ns at the fast corner
     - the routes between the macros and the die's edge, where the cut puts
       the array's ports (read data 2.1 ns late, set and victim reads 2.0
       to 2.5 ns late), and the pseudo-LRU update from the hits
   * - ``make pnr-pgo_l2_super``
     - -0.955 ns setup, +1.954 ns at the fast corner
     - the search answer (1.1 ns late), the fill of an entry after its match
       against all 64 entries, and the compare of a channel register with
       every entry
   * - ``make pnr-pgo_l2_missq``
     - -0.026 ns setup, +1.340 ns at the fast corner
     - the join, take or refuse decision to the lookup status

Every part of the L2 routed with no unrouted net and no router DRC violation,
and each routed netlist was proved equal to its RTL. In their first layouts,
on commit e190d18, the rest missed by 2.410 ns and the superpage array by
0.815 ns, which are their best figures, and the array did not route.

Before repair, the full design's worst register input of each unit is in
the L2 (-3.342 ns, above), the walkers (-2.171 ns, a G-stage cache entry
from its own valid bits), the epoch unit (-1.632 ns, the outstanding total
from the bump select), the instruction TLB (-1.194 ns, its fill victim from
the L2's answer registers), the data TLB (-1.183 ns, an entry from its
probe register), the ring node (-0.517 ns, a shootdown's drained flag from
a data-TLB slot through the epoch capture), the log writer (-0.508 ns)
and, with positive slack, the ownership checker, the register block and the
AXI manager. The layouts of the other seven units in the README were made
with the earlier constraints, which gave each side of every boundary a third
of the period.

Constant registers
~~~~~~~~~~~~~~~~~~

Synthesis finds register bits that can only ever hold one value and ties them
to that value. ``make synth`` prints two counts of them for the full design,
the one in the synthesis tool's own note and the number of bits marked
constant in the register record that it writes beside the netlist
(``registers.tsv``). The note leaves out bits that the text alone makes
constant, such as a masked bit, so it is the smaller of the two. Before the
two removals below (RTL of commit bcd00af), ``make synth`` counted 359 bits in
the note and 402 in the record, and after them (commit 4aa3e7a) 359 and 400.
The note had not counted the two removed bits (``make synth-pgo_regs`` and
``make synth-pgo_sdn`` show them in the record alone), so its count did not
fall, and the netlist keeps the same 74,059 registers. On commit 09ea597, with the
three-cycle L2 lookup and the marked ownership checks, ``make synth`` counts
759 bits in the note and 819 in the record, and the table below has not been
redone for that RTL.

We removed state only where a unit's own logic made it constant. Most of the
other bits are fields of the package's shared types (translation contexts,
walk results, fault records, read tags) that the design fills over only part
of their range, or reserved bits of the violation-log record. We keep them,
because narrowing a shared type changes every unit that carries it, and the
flops are gone from the netlist anyway. The two groups marked "to remove"
(the walker's state and the epoch field of the L1 response) are still in the
RTL. Counts in the table are summed over every instance of the register, on
the RTL before the removals.

.. list-table::
   :header-rows: 1
   :widths: 15 25 7 38 15

   * - unit
     - register
     - bits
     - why it is constant
     - action
   * - ``pgo_regs``
     - ``irq_status_q`` bit 0
     - 1
     - The log-not-empty bit is read live from the log head and tail, and the
       register bit was masked to 0.
     - removed
   * - ``pgo_sdn_ring``
     - ``trip_q`` bit 2
     - 1
     - The trip counter counts down from ``RING_NODES - 1`` and was one bit
       wider than that needs.
     - removed
   * - ``pgo_regs``
     - ``csr_q.hgatp_ppn[1:0]``
     - 2
     - The Sv39x4 and Sv48x4 roots are 16 KiB aligned, so hgatp.PPN[1:0]
       read as zero.
     - kept, package width
   * - ``pgo_axi``
     - ``id_entry_q`` tag bits 3:2, ``resp_q.tag[3:2]``
     - 18
     - The package's read tag has 4 bits, and the walkers and the ownership
       reads use tags 0 to 3.
     - kept, package width
   * - ``pgo_axi``
     - ``write_addr_q[4:0]``
     - 5
     - Log records are 32 bytes and 32-byte aligned.
     - kept, the write port takes a byte address
   * - ``pgo_axi``, ``pgo_fault``
     - ``write_data_q``, ``write_q`` (data and address bits 4:0)
     - 81 + 86
     - Reserved bits of the record's first word, and the upper bits of the
       words that hold the 50-bit guest physical and 40-bit physical address.
     - kept, record format
   * - ``pgo_ptw_gstage``
     - ``target_q[2:0]``
     - 12
     - The walker hands over table and page addresses, which are 8-byte
       aligned.
     - kept, the unit takes the whole address
   * - ``pgo_ptw_gstage``
     - ``fault_info_q``: ``gpa[2:0]``, ``g_stage``, ``status[1]``
     - 20
     - A G-stage fault is always a G-stage guest-page or access fault at an
       aligned address.
     - kept, package type
   * - ``pgo_ptw_arb``
     - ``hold_q`` of the walk-cache lookup arbiter
     - 1
     - That instance has its ready tied high, so it never holds a grant. The
       other three instances need the hold.
     - kept, shared module
   * - ``pgo_ptw_walker``
     - ``fault_info_q.gpa[2:0]``
     - 12
     - Walk faults are reported at aligned addresses.
     - kept, package type
   * - ``pgo_ptw_walker``
     - ``state_q[4]``
     - 4
     - The 12 walker states fit in 4 bits of a 5-bit enum.
     - to remove, by a 4-bit enum
   * - ``pgo_ptw_complete``, ``pgo_l2_missq``, ``pgo_l1_slots``
     - ``result_q.gpa[2:0]``, ``forward_result_q.gpa[2:0]``
     - 24 + 3 + 36
     - The guest physical address of a walk result is aligned.
     - kept, package type
   * - ``pgo_l1_slots``, ``pgo_l1_fill``, ``pgo_l2tlb``, ``pgo_l2_missq``
     - ``ctx_q``, ``pending_ctx_q``, ``port_ctx_q``, ``lane_req_q``,
       ``entry_q``: ``g_root[1:0]`` of each context
     - 24 + 4 + 4 + 4 + 16
     - As for ``csr_q.hgatp_ppn[1:0]``.
     - kept, package type
   * - ``pgo_l2tlb``
     - ``lane_req_q.slot[3]``
     - 2
     - A slot number counts within one TLB (at most 7), and the package's slot
       field is 4 bits wide.
     - kept, package width
   * - ``pgo_l1_slots``
     - ``older_q`` diagonal
     - 12
     - A slot is never older than itself.
     - kept, the square matrix keeps the indexing plain
   * - ``pgo_l1_slots``
     - ``upper_q[0]``
     - 2
     - No slot lies below slot 0 in the round-robin mask.
     - kept, as the mask form of the pick
   * - ``pgo_l1_slots``
     - ``port_q`` of the instruction TLB
     - 4
     - The instruction TLB has one port, and the port field has at least one
       bit.
     - kept, parameter
   * - ``pgo_l1_tlb``
     - ``resp_q.epoch_tag.epoch``
     - 24
     - The epoch is written into the response by the epoch unit after this
       register, so the field is never loaded.
     - to remove, by keeping only the enclave
