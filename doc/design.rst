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
       response register, unless the slot waits behind an older one of its
       page (see Miss slots), whose result the bump drops instead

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
A miss enters one of the L2's three channels in its miss cycle, so the
address cycle is the next one at the earliest. The table follows one load
that misses in the data TLB in cycle t and hits in the L2.

.. list-table::
   :header-rows: 1
   :widths: 10 45 45

   * - cycle
     - data TLB
     - L2 TLB
   * - t
     - compare with 48 entries, miss, slot captured and the request offered
       on a load-side channel
     - request taken into the channel, with its two probe sets, its port
       need and the 64 KiB flag of set VPN[11:4] registered beside it
   * - t+1 (address)
     - ready may stay high
     - grant from registered inputs, SRAM pins driven through the grant's
       port select, each port's four valid bits read from the flops and
       registered, the oldest request of every channel compared with the
       superpage array and its first match registered one-hot, the granted
       lanes and their stale marks registered
   * - t+2 (compare)
     - lookup shown on ``l2_tlb_compare``, and the ready register of every
       port with a slot that sent or waits on it loaded low
     - SRAM data out (about 5.3 ns after the clock at the slow corner),
       ways compared under the registered valid bits, one entry picked and
       the SRAM outcome registered. The superpage array selects the lane's
       registered pick, reads that entry out and registers its own outcome.
       Nothing else follows the read data.
   * - t+3 (answer)
     - ready low, permission check, fault coding, stale check and answer
       select on the L2's outcome, the port's response register loaded, the
       entry written into the array at the end of the cycle and compared
       with this cycle's lookups as an entry
     - outcome chosen from the two registered outcomes, superpage first. A
       miss joins a walk, takes a miss-queue entry or is refused, decided
       from registers with the other lane's decision and this cycle's freed
       entries forwarded.
   * - t+4
     - the core sees the answer, lookups hit the new entry in the array
     -

So a single miss that hits in the L2 refills the L1 in t+3 and is answered
in t+4. The load port's ready is low in t+3, but a store of the same page
accepted in t+3 hits the arriving entry, a request accepted in t+4 hits the
array, and each is answered in the cycle after it is accepted.

Channels
~~~~~~~~

Channel 0 takes the instruction TLB's misses, channels 1 and 2 the data
TLB's. Each channel is a queue of two requests, and only its oldest request
can be granted, so a channel serves its requests in the order it took them.
A channel is ready (``l2_tlb_req_ready``) while it holds fewer than two
requests. Ready is the channel's count register compared with two, so it
never depends on the grant or on anything else of the same cycle. An offer
is taken at the end of a cycle in which valid and ready are both high.

When a request is taken, the channel registers with it the two sets it can
probe, VPN[7:0] for the 4 KiB probe and VPN[11:4] for the 64 KiB probe, the
64 KiB flag of set VPN[11:4] as the array's flag register holds it in that
cycle, and its port need. The need is none for a force-walk request, two
when the flag is set and the two sets differ, and one otherwise.

Two queued requests keep a port that misses in consecutive cycles at full
rate. Take a load port that misses on pages X, Y and Z in cycles t, t+1 and
t+2, all L2 hits, with no other channel busy. X is taken at the end of t and
granted in t+1. Y finds the channel holding one request in t+1 and is taken,
and it is granted in t+2, while Z is taken at the end of t+2 and granted in
t+3. Each refills the L1 three cycles after its miss.

Grant and SRAM ports
~~~~~~~~~~~~~~~~~~~~

The SRAM macros have two ports and each port serves one probe a cycle. A
flag register per set says whether that set may hold a 64 KiB entry, and
only then does a lookup need both probes. Entries keep their full page
number, so either probe can hit an entry of either size. Whether a lookup
needs two probes follows the flag of its set VPN[11:4], whatever the size of
the entry it hits.

The grant takes up to two lookups a cycle. It visits the channels in
round-robin order from its pointer register and grants a channel's oldest
request when a lane and the ports it needs are still free. A request that
does not fit is passed over, and the grant goes on to the next channel. The
pointer then moves to the first channel passed over, or, when none was, to
the channel after the last one granted. A request passed over is therefore
first in the next cycle, which keeps a request that needs both ports from
being passed over for ever. A force-walk request takes a lane and no port.

The grant's inputs are all registers: the count, need and probe sets of each
channel's oldest request, the pointer, the hold register, the sweep's next
two steps and the fill's request, set, way and entry. Each macro pin
(address, enable, write, mask and data) is driven from one of those
registers through the grant's port select and nothing else. The sets of the
two probes, the sweep's step sets and the fill's set are computed before
they are registered, and the fill's way and record are registered in the
cycle before the fill asks for a port. No compare, flag, miss-queue select or
set computation lies between a register and a macro pin.

A request is granted in the cycle in which it becomes the oldest of its
channel or in one of the next three. A request passed over is first in the
next cycle, and a request that is first is granted unless that cycle is a
hold cycle and the request needs two probes or can read the set that the
fill writes then, in which case it stays first.
With three channels and hold cycles at least five cycles apart, that leaves
at most three cycles without a grant. A request taken at the end of cycle x
is therefore granted by x+4 when it is the oldest of its channel, and by x+7
when it is the second.

When the fetch, load and store ports all miss in cycle t, the three lookups
need between three and six probes. With three or four probes, two lookups
are granted in t+1 and one in t+2, or one in t+1 and two in t+2, so every
lookup refills the L1 by t+4 and is answered by t+5. A lookup needing both
ports that meets two needing one in t+1 is passed over and granted in t+2.
Five or six probes do not fit into two cycles of two ports, so one lookup is
granted in t+3, refills its L1 in t+5 and is answered in t+6, one cycle over
the L2-hit target. The example below has all three lookups hit, each needing
both probes, with the pointer at the fetch channel.

.. list-table::
   :header-rows: 1
   :widths: 10 30 30 30

   * - cycle
     - fetch
     - load
     - store
   * - t
     - miss, taken
     - miss, taken
     - miss, taken
   * - t+1
     - address
     - passed over
     - passed over
   * - t+2
     - compare
     - address
     - passed over
   * - t+3
     - answer, refill
     - compare
     - address
   * - t+4
     - response
     - answer, refill
     - compare
   * - t+5
     -
     - response
     - answer, refill
   * - t+6
     -
     -
     - response

With five probes the last lookup is the same, whatever the order: the
grant cannot place two lookups in either cycle that holds the two-probe
lookups.

A miss in cycle t meets the L2-hit target when its lookup is granted by t+2.
Every cycle grants at most two lookups and two probes, and a hold cycle one
probe, so the target is missed when the lookups due by a cycle need more
than that. The known-issues list gives these cases with their figures until
a third probe path is added:

* three misses of one cycle that need five or six probes, as above, with the
  last lookup granted in t+3, refilled in t+5 and answered in t+6,
* misses of several ports in consecutive cycles that need more ports than
  the cycles up to their deadlines give. Fetch, load and store missing in t
  with four probes and again in t+1 with three put a lookup of t+1 into t+4
  (refill in t+6). The three ports missing with one probe each in t, t+1
  and t+2 put a lookup of t+2 into t+5 (refill in t+7).
* a hold cycle in t+1 or t+2 while the misses of t need four probes or more,
  which puts one lookup into t+3 (refill in t+5), or into t+4 with five or
  six probes.

A lone miss, three misses of one port in consecutive cycles, and three
misses of one cycle with three probes meet the target also with one hold
cycle in their window.

The 64 KiB flag
~~~~~~~~~~~~~~~

A request's flag is read once, in the cycle it is taken, and is not updated
while the request waits in its channel. A flag that is cleared meanwhile only
costs a second probe. A flag that is set meanwhile can make the lookup miss
a 64 KiB entry that the SRAM already holds.

The flag register of a set reads 1 while a 64 KiB fill for that set is in
its steps, and after that while a valid 64 KiB entry is in the set. A 64 KiB
fill picked in cycle p (see Fills and sweeps) sets the flag of its set S at
the end of p+1, so it reads 1 from p+2. The fill writes in some cycle w, at
the earliest p+3. A lookup of set S whose address cycle is w+1 finds the
written way invalid (see The SRAM side), and one whose address cycle is w+2
or later reads the new record and valid bit. Beside the lookup addressed in
w+1, a lookup can miss the new entry exactly when its request was taken at
the end of p+1 or earlier with a clear flag, its set VPN[11:4] is S and
differs from VPN[7:0], and its address cycle is w+2 or later. A request is
granted within seven cycles of being taken, so only lookups with address
cycles from w+2 to p+8 can be affected, and none when the write comes after
p+6. A request taken at the end of p+2 or later
sees the flag. A flag set for a fill that is then dropped reads 0 again,
which costs the requests taken meanwhile a second probe at most.

Such a lookup misses in the L2 and starts or joins a walk of its page. The
walk's fill reads set S, finds the entry of the same page and context and
overwrites it, so the set then holds one entry of that page. For example, a
64 KiB fill for page P into set 0x3c is picked in cycle 100 and written in
103, while a load of P taken at the end of cycle 99 with a clear flag waits
in its channel. It is granted in 105 with the 4 KiB probe only, misses,
walks P again, and its fill rewrites the same way of set 0x3c. A lone miss
whose walk completes in cycle c is picked in c+1, so every request taken
from the end of c+3 on sees the flag.

Fills and sweeps
~~~~~~~~~~~~~~~~

Fills and sweep steps take only the SRAM ports that no lookup takes, the
sweep's steps ahead of the fill. One counter register counts the cycles in
which background work could have used a port and got none. Background work
is a sweep step, a fill read, or a fill write that no probe or sweep holds
back. When the counter reaches four, the next cycle is a hold cycle, and the
counter starts again from zero, so hold cycles are at least five cycles
apart. In a hold cycle port 1 is kept for background work and the grant
gives lookups port 0 alone, that is, lookups needing one probe in all.
Whatever ports the lookups leave go to the sweep and then to the fill, as in
every cycle. The counter is a register, so the hold adds nothing to the
grant path.

A walk completion that reaches the miss queue in cycle c makes its fill
ready there from c+1, and the first ready fill is the one in the lowest
miss-queue entry. An SRAM fill goes through four steps, each from registers.

1. Pick. When no SRAM fill is in the later steps, the miss queue's first
   ready SRAM fill is picked, its entry and set registered, and its
   miss-queue entry freed, so a fill waiting for a port holds no entry that
   a walk could use. A walk result is never picked in its completion cycle,
   because the walker's response arrives late in that cycle and the pick
   drives the release, the fill registers and every channel's clash bit. A
   lone SRAM fill whose walk completes in c is thus picked in c+1, reads in
   c+2, compares in c+3 and writes in c+4 when the ports are free. A lookup
   addressed in c+5 finds the written way invalid, because the valid flops
   take the write a cycle after the RAM, and lookups addressed from c+6 on
   read it.
2. Read. The fill asks for one port and reads its set.
3. Compare. In the next cycle the four ways are compared with the fill's page
   and context. The way written is the one that matches, else an invalid
   way, else the pseudo-LRU victim, and it is registered with the record.
4. Write. The fill asks for one port and writes its way.

A write must not meet a read of its set on the other port, because the
macros give no write-through between ports. Each channel
keeps a registered bit that says whether its oldest request can probe the
fill's set. Outside a hold cycle the write waits while a valid channel has
that bit set. In a hold cycle the write goes ahead, and the grant passes
over every channel with that bit set. The write also waits while a probe or
sweep runs.

A bump or a taken invalidation drops every fill that is not yet written,
because a fill must not be written behind an invalidation or a bump that it
has missed. The miss queue drops the fills waiting in it, no fill is picked
in that cycle, and a picked fill in its read, compare or write-wait step is
dropped. In the write cycle itself the event cannot stop the write, since it
would then reach the macro pins. The record is written, and the flop fields
leave the way invalid in the next cycle, so nothing is installed and the
way's old entry is lost.

The SRAM side
~~~~~~~~~~~~~

Several entries can match one address after a partial fence, because fills
do not search for overlapping sizes. Every lookup then picks one entry by
fixed priority. An L1 takes the lowest index, and the L2 takes the superpage
array first, then the 4 KiB probe's ways in order, then the 64 KiB probe's.

Each way of the RAM row holds the whole entry, the requester and owner
enclaves included, so the compare cycle never reads a field out of the 256
sets of flops. The flops keep a valid bit per way, and a copy of each way's
requester, owner and 64 KiB marker for the one-cycle bump clear and the set's
64 KiB flag. Only a fill writes the enclaves and the marker, so the row and
the flops always agree on a written way. The RAM is never reset, and its
contents count only under a valid bit.

In the address cycle every source of an SRAM port (the two probe sets of
each channel's oldest request, the sweep's two next steps and the fill) reads
the four valid bits of its own registered set from the flops. The grant's
port select, the same one that drives the macro pins, picks the granted
source's bits for each port, and they are registered beside the macros' own
address registers as the port's valid copy. So the 256-to-1 read starts at a
register and runs beside the grant, not after it. Two kinds of change reach
the copy in that cycle.

* A clear. A flush, or a sweep step that clears ways of the same set in that
  cycle, clears those ways in the copy. A bump, or an invalidation that
  covers the lookup's context, makes the lookup stale anyway, so the copy
  need not follow it.
* A write. The valid flops take an SRAM write one cycle after the RAM does,
  so a way written in the cycle before the address cycle would read its new
  record with its old valid bit. That way reads as invalid in the copy, and
  a lookup of the new page misses, walks again and its fill finds the same
  page in that way. The copy takes clears only and never a write, as the
  L2 timing rules ask, which costs a lookup of a page in the cycle after
  its fill a second walk.

The flush, sweep and written-way masks are applied to each source's bits
before the port select, so only the select follows the grant.

A fill never writes a set in the cycle in which a lookup or a sweep reads it
(see Fills and sweeps), and the macros give no write-through between ports,
so the read data and the copy always describe the same entry.

In the compare cycle each SRAM port compares its four ways with the page and
context of the lane that owns it, under the port's valid copy. Those were
registered with the grant in the address cycle, as were the lane's ports.
Entries that a running probe or sweep covers count as invalid. The lane
picks the first matching way of its 4 KiB probe, else of its 64 KiB probe,
and registers its SRAM outcome: hit and the entry as the row holds it. The
macros' read data thus reach the outcome registers through the way compare
and the pick alone. The SRAM outcome never includes the superpage array.

Pseudo-LRU updates and the flop fields of an SRAM fill (valid, owner,
requester, marker) are applied one cycle after the SRAM write. Every clear
of that cycle (a flush, a bump or a sweep step) applies to the way being
written, so a bump checks the owner that the written entry is about to get
and a flush leaves it invalid.

The table gives what each event does to an SRAM lookup of the same set,
with its address cycle in a, its compare cycle in a+1 and its answer cycle in
a+2.

.. list-table::
   :header-rows: 1
   :widths: 22 26 26 26

   * - event
     - in a (address)
     - in a+1 (compare)
     - in a+2 (answer)
   * - fill write of the set
     - cannot happen: the write waits, or the grant passes over the lookup
       (a write in a-1 reads as invalid, one in a-2 or earlier as an entry)
     - not seen. The lookup reads the old entry of that way, with its own
       enclaves, and can hit it.
     - not seen, as in a+1
   * - sweep step that clears ways of the set
     - the ways are cleared in the copy and miss
     - not seen by the copy, but entries that the running sweep covers count
       as invalid in the compare
     - not seen. The compare of a+1 already treated the entries that the
       running sweep covers as invalid.
   * - flush
     - every way is cleared in the copy and misses
     - not seen. A lookup that the flush covers is stale, and an entry of
       another context stays valid for it.
     - as in a+1
   * - bump of any enclave
     - the lookup is stale
     - the lookup is stale
     - the lookup is stale
   * - invalidation that covers the lookup's context
     - the lookup is stale
     - the lookup is stale
     - the lookup is stale
   * - invalidation of another context
     - no effect beyond a flush's clear above
     - no effect
     - no effect
   * - reset
     - channels, lanes, valid flops and copies are cleared, and the lookup
       is lost with the core's own reset
     - as in a
     - as in a

A stale lookup installs nothing, and its slot goes back to the L2 as before.
The channels' ready is low in reset and in the first cycle after it, as
the core ports' ready is, so a request offered in the first cycle after
reset is taken in the second and addressed in the third at the earliest,
and it finds every valid bit and copy clear.

The superpage array
~~~~~~~~~~~~~~~~~~~

In the address cycle the superpage array compares the oldest request of
every channel, granted or not, with all 64 entries, picks the lowest
matching valid index of each channel, and registers the three picks one-hot.
An entry that the fill writes at the end of that cycle takes the fill's own
compare in place of its old entry's, because the compare cycle reads out
the fill's entry and not the one compared. In the compare cycle a lane
selects its channel's pick, masks it with the valid bits, reads the picked
entry out and registers its superpage outcome: hit and the entry. A
force-walk lane never hits. The answer cycle takes the superpage outcome
when it hits and the SRAM outcome otherwise, so the choice between the two
is one select between registers.

The table gives what each event does to a superpage lookup, with its address
cycle in a.

.. list-table::
   :header-rows: 1
   :widths: 22 26 26 26

   * - event
     - in a (address)
     - in a+1 (compare)
     - in a+2 (answer)
   * - fill write of entry k
     - k is picked only when the fill's own entry matches, and the lookup
       then hits the fill's entry. The old entry of k is never picked.
     - not seen. The lookup reads out the entry that it compared.
     - not seen
   * - bump, or invalidation that covers the lookup's context
     - the lookup is stale
     - the lookup is stale
     - the lookup is stale
   * - invalidation of another context
     - no effect, because it cannot clear an entry that the lookup can hit
       (see Lookups in flight). The valid mask of a+1 would only turn a pick
       of a cleared entry into a miss.
     - no effect
     - no effect
   * - reset
     - valid bits, lanes and the fill are cleared, and the lookup is lost.
       The picks keep their value but are read only under the valid bits
       and the lane's valid bit.
     - as in a
     - as in a

A superpage fill goes through four steps, one a cycle, and only one fill is
in them at a time, so no cycle holds two of the fill pick, the 64-way
compare, the index choice and the write. A superpage fill whose walk
completes in cycle c is picked in c+1 when no other superpage fill is in its
steps, so it is written in c+4 and a lookup addressed in c+4 is the first to
see it.

.. list-table::
   :header-rows: 1
   :widths: 16 42 42

   * - cycle
     - fill
     - lookup with this address cycle
   * - p (pick)
     - the miss queue's first ready superpage fill is picked, its entry
       registered and its miss-queue entry freed. A bump or a taken
       invalidation in this cycle stops the pick, and the miss queue drops
       the fill.
     - does not see the fill
   * - p+1 (compare)
     - the fill is compared with the 64 valid entries for the same page and
       context, and the match vector is registered.
     - does not see the fill
   * - p+2 (choose)
     - the index written is the entry of the same page and context from the
       registered vector, else the first invalid entry, else the first entry
       not used since the used bits last rolled over, and it is registered.
     - does not see the fill, and can hit the entry that it replaces
   * - p+3 (write)
     - the entry and its valid bit are written at the end of the cycle,
       unless a bump or a taken invalidation comes in this cycle
     - sees the fill through the fill's own compare, and cannot hit the
       entry that it replaces
   * - p+4
     -
     - sees the new entry in the array

For example, a 2 MiB fill of page P that replaces page Q, with its write in
cycle p+3, makes a request for P addressed in p+3 hit and a request for Q
addressed in p+3 miss, while a request for Q addressed in p+2 still hits Q,
whose entry is read out in p+3 before the write. A bump or a taken
invalidation in p to p+3 drops the fill, so nothing is written. Only a write
that takes place changes a pick, so a lookup addressed in a p+3 whose write
was dropped keeps its pick of the old entry, which is still valid. Nothing
changes the entries between p+1 and p+3 but a clear, which drops the fill,
so the registered vector still holds in p+2. A bump or invalidation in p+4
or later clears the written entry as any other. The pick registers are not
reset, because the valid mask and the lane's valid bit guard them. The L2
checker asserts that every lane's superpage pick, unless the lookup is
stale, equals a search of the array as it stands in the compare cycle.

The L1s
~~~~~~~

In the L1s every entry keeps registered context-match bits for V clear and V
set, so a CSR write reaches them one cycle later. The array also keeps a
registered copy of the CSR fields that decide a match, and in the cycle in
which that copy differs from the CSRs every lookup is gated to a miss. So
when a write changed the enclave ID or the MODE, ASID or VMID of satp, vsatp
or hgatp, a request accepted in the cycle after it misses, the arriving entry
included, and takes a slot. Other writes leave hits as they were.
The permission check runs on every entry beside the compare, and the fill
victims are chosen a cycle ahead from registered state.

Layout parts
~~~~~~~~~~~~

The L2 is laid out in four parts, each a module, cut at registers on the
lookup path.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - module
     - contents
   * - ``pgo_l2_sram``
     - the channels, the grant and the lane registers (``pgo_l2_issue``),
       the fill's registers, the sweep (``pgo_l2_sweep``), the macros and
       flop fields (``pgo_l2_array``), the way compare and the SRAM outcome
       registers
   * - ``pgo_l2_super``
     - the superpage entries, the registered picks, the superpage outcome
       registers and the fill pipeline
   * - ``pgo_l2_answer``
     - the answer-cycle copies of the lanes, the stale check, the status and
       the miss queue (``pgo_l2_missq``)
   * - ``pgo_l2tlb``
     - the superpage-first select of the answered entry, and wiring

A lookup crosses a cut only from or into a register. The answer status is
decided inside ``pgo_l2_answer`` from its own registers, the outcome
registers' hit bits and that cycle's bump or invalidation, and it reaches
the L1's registers through logic, which is the one boundary of the L2 with
logic on both sides.

L2 to L1 interface
------------------

Every signal between ``pgo_l2tlb`` and the two L1s is listed below, with the
cycle in which it is driven. Channel 0 is the instruction TLB's, channels 1
and 2 the data TLB's. Lanes 0 and 1 are the two lookups that the L2 can have
in each stage, and a lookup keeps its lane from the address cycle to the
answer cycle. Every output of the L2 in the table is driven from its
registers, with two exceptions in ``l2_tlb_lookup_resp``. Its status is
decided in the answer cycle from registers and from that cycle's bump or
invalidation, and its entry is one select between the superpage and SRAM
outcome registers.

.. list-table::
   :header-rows: 1
   :widths: 30 10 60

   * - signal
     - type
     - cycle and meaning
   * - ``tlb_l2_req_valid[2:0]``, ``tlb_l2_req[2:0]``
     - ``l2_req_t``
     - an offer for channel k (TLB, slot, page, captured context,
       force-walk). It is taken at the end of a cycle in which valid and
       ready are both high, and its address cycle is the next cycle at the
       earliest. An offer that is not taken is simply not sent, and valid
       never waits for ready.
   * - ``l2_tlb_req_ready[2:0]``
     - bit
     - channel k holds fewer than two requests. Driven from the channel's
       count register alone, never from the grant.
   * - ``l2_tlb_compare_valid[1:0]``, ``l2_tlb_compare[1:0]``
     - ``l2_slot_t``
     - the TLB and slot of the lookup in its compare cycle on lane k. In
       this cycle the L1 loads a low ready for the next cycle, the answer
       cycle, into every port that has a slot which sent this lookup or
       waits on it.
   * - ``l2_tlb_lookup_valid[1:0]``, ``l2_tlb_lookup_resp[1:0]``
     - ``l2_lookup_resp_t``
     - the answer cycle of the lookup on lane k: TLB, slot, status and, for
       a hit, the entry. The status is ``L2_HIT``, ``L2_QUEUED`` (joined a
       walk or took a miss-queue entry), ``L2_REFUSED`` (queue full or
       refused misses ahead, the slot waits for its wake-up) or ``L2_STALE``
       (the slot offers the request again).
   * - ``l2_tlb_announce_valid``, ``l2_tlb_announce``
     - ``l2_slots_t``
     - a walk result reaches the slots in the masks in the next cycle. In
       this cycle the L1 loads a low ready for the next cycle, the delivery
       cycle, into every port that the result can answer.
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
a fault names the slot's requester. For a slot's answer we read the epoch of
every enclave that the answer can name (each lane's owner, the walk result's
owner, the chosen slots' requesters and the held answer's owner) before the
answer select, which then picks an epoch. A read after the select was the
worst path of the data TLB in synthesis, 0.72 ns short of the period before
repair.

Nothing stays in the register for a second cycle. A port's ``ready`` is a
register too, and it is low in every cycle in which a slot of the port can
load the response register, so a hit accepted in a cycle never meets a
slot's answer. We
compute ``ready`` for cycle c+1 at the end of c from the next slot state and
from slot state and L2 outputs that are registered, never from the outcome
of the answers of c. It is low in c+1 when

* a slot of the port, or a slot that one of them waits on, has its lookup in
  the compare cycle in c (``l2_tlb_compare``), so its answer cycle is c+1,
* a walk result is announced in c for such a slot (``l2_tlb_announce``), so
  it is delivered in c+1,
* two or more slots of the port can load the register in c (finished
  answers held, lookups in their answer cycle, walk results delivered),
  because one of them may be left over, or a slot of the port codes a range
  fault in c. A slot that waits behind an older one of its page counts only
  while every slot ahead of it can load the register in c as well, because
  it can answer in c+1 only after the last of them answers in c,
* no miss slot was free for the port in c, other than the ones that c
  takes, or the epoch unit's registered accept flag, which follows the
  outstanding total at the end of c-1, is low.

A request that misses in c and follows a slot whose lookup is in the compare
cycle, or whose walk result is announced, counts with its leader. Answers
that meet in one cycle load the register one a cycle, and each one left over
holds its slot in the finished state, which keeps ``ready`` low for the next
cycle, so a waiting answer is never passed over by new hits. A slot that an
answer frees in c counts as free from c+1, so ``ready`` follows it one cycle
later than it could. We accept that cycle, because the exact count followed
the answer select and then the slot allocation in one cycle, which a
synthesis of the data TLB alone put 1.39 ns short of the period before
repair. An L2 hit goes
first in its answer cycle, ahead of held answers and walk results, which
keeps the L2-hit target whatever else the port has to answer. A slot held
behind an older one of its page (see Miss slots) is left out of this order
until the older one has answered. When two L2 hits of one port have the
same answer cycle, the older slot goes first and the other goes in the next
cycle, ahead of the other held answers. The rest go oldest first. A
dropped ``ready`` can be wasted, for example when the compared lookup misses
in the L2. Note that ``ready`` is low in the first cycle after reset, because
the register resets low.

A held answer is still on its way to the core, so the events that make a
lookup stale also reach it, up to and including its load cycle. A bump (of
any enclave) drops every answer from an L2 hit that is not yet loaded, in its
answer cycle or held, and a taken invalidation drops every such answer, from
an L2 hit or a walk, whose slot context it covers. The slot and the slots
waiting on it are then looked up again. We drop on any bump, which is more
than the bump of the requester or owner that needs it, because the L2 makes
the lookup stale on any bump as well. A walk result that is not yet loaded
meets a bump only while it waits behind an older slot of its page, and it is
then dropped like a held L2 hit. Otherwise the bump waits while the L1 holds
one (``tlb_epoch_busy``) and while the L2 announces and delivers one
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
     - not loaded when it waits behind an older slot of its page, and the
       request is looked up again. Otherwise it cannot happen, because the
       bump waits until the result is loaded.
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
     - loaded with the captured context. A request accepted in c+1 misses
       in the L1, the arriving entry included, when the write changed the
       enclave ID or the MODE, ASID or VMID of satp, vsatp or hgatp. Other
       writes leave hits as they were.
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
lookup has its answer cycle at most 14 cycles after its wake-up w. The L1
offers it from w+1. A channel that holds two requests then grants its oldest
by w+4, so it takes the woken request at the end of w+5 at the latest. The
request is granted at most seven cycles after it is taken (see Grant and
SRAM ports), and answered two cycles after its address cycle. The L2 checker
asserts that refused slots are woken in the order of refusal, that each
waits for no more freed entries than that bound, that every wake is followed
by the slot's answer cycle within 14 cycles, and that every kept entry is
kept for exactly one woken slot or is free.

Lookups in flight
-----------------

A bump or a taken invalidation can clear an entry that a lookup has already
read, and the L1 writes the arriving entry at the end of the answer cycle. So
a lookup is made stale when a bump takes effect, or an invalidation that
covers its captured context is taken (``inval_covers_ctx``, the address
ignored), in its address, compare or answer cycle. An invalidation that does
not cover the context cannot clear an entry that the lookup can hit, because
a hit matches the lookup's own V, VMID and ASID, and ASID fences spare global
entries. The address cycle registers the mark with the lane, the compare cycle adds
its own event and registers the mark again, and the answer cycle adds the
event of its own cycle. For example, a bump of enclave 5 in a lookup's
address cycle clears superpage entry k after the lookup's pick was
registered. The compare cycle's valid mask drops k from the pick, and the
lookup is stale anyway. A stale lookup is answered
``L2_STALE`` in its answer cycle. It gives no hit, joins no walk, takes no
entry, does not go on the refused list, passes on an entry kept for its
slot, and the L1 writes nothing and offers the request again. A context CSR
write changes nothing in flight, because the slot and the L2 hold the
context captured with the request.

The answer cycle's decisions (stale, join, take, refuse) follow that cycle's
bump or invalidation through logic, and they end at registers: the miss
queue, the refused list and the kept entries in the L2, and the slot state,
response register and array write in the L1. None of them reaches a port of
the block in that cycle. A request still waiting in its channel is not a
lookup yet, so no event makes it stale, and its lookup follows the rules
above from its address cycle.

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
       next cycle misses in the L1, the arriving entry included, when the
       write changed the enclave ID or the MODE, ASID or VMID of satp, vsatp
       or hgatp. Other writes leave hits as they were.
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

A reset clears both requests of every channel, the lanes, the fills in
flight, the miss queue, the refused list and every L1 slot, so nothing accepted before it is answered. A stale
request is answered from a lookup whose address cycle comes after the event,
at the earliest four cycles after the stale answer. Bumps are at least two
cycles apart and follow a wait of their own, so they cannot keep every
lookup stale.

Miss slots
----------

A slot holds the request, its context from ``make_ctx``, its state and, once
answered, its result. The context carries the privilege, because the
permission check needs it, but privilege is a field of the request and no
walk reads it. So wherever we ask whether two misses can share a walk we
compare the contexts without it (``same_context``): in the slot merge, in
the pairing of a load and a store of one cycle, and in the miss queue's join.
A slot whose page and context equal an older waiting slot's does not ask the
L2 and takes the older slot's result. Every slot judges the result on its
own access type, privilege and HLVX flag, so a user load and a supervisor
load, or a load and a store, waiting on one page can get different answers
from one walk.

Misses of one port on one page and context are answered in the order in
which they were accepted, one a cycle. Their slots do not stay together on
the way. An L2 hit that passes one slot's check and fails another's sends
the failing slot back for a walk of its own, refused slots are woken in the
order of refusal, and a stale lookup or a dropped held answer starts over.
So we let each slot take its path and order only the answers.
When a slot is taken, we register which of the slots already taken are of
the same port, 4 KiB page number and context (``ahead_q``, from the compare
that the merge makes anyway). A slot that has any of them still taken does not
answer, and its result waits in ``SLOT_DONE`` like any held answer until the
cycle after the last of them has answered. For example, a user load of page
P whose L2 hit fails its check goes back for a walk, and a younger HLVX load
of P that the same hit allows is held and answered in the cycle after the
walk answers the first load. The gate uses registered state only, so the
answer select is still made before the L2 outcome arrives, and it adds
nothing to the path from the core's request or the L2 answer to the offer.
A request out of range reads no page and answers two cycles after it is
accepted, oldest first, so it takes no part in this order.

A walk result held behind an older slot does not hold a bump
(``tlb_epoch_busy``). The older slot's walk may still need an ownership
check, and a waiting bump stops new checks, so holding the bump there could
wait forever. The bump takes effect instead and drops the held result, as it
drops a held L2 hit, and the slot is looked up again and waits as before.
The oldest slot of a page is never held back, and a slot held back keeps no
miss-queue entry, refused place, walk or bump from an older one, so every
slot of the page is answered once those ahead of it are.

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

Descriptors and entries that name no enclave need care of their own. A free
page may be given out without a bump, so an invalid or reserved descriptor, a
uniform descriptor with a free entry and a free page entry can all change
after they were read, and no mark will tell. A check therefore answers from
such data only when it was read from memory after the check was accepted.
The same holds for the table descriptor through which a check reached a free
entry, because the monitor may point a region at a new array in which only
free entries differ.

Each cache line keeps five bits beside its word, written when the word
returns from memory. One bit per page entry is set when the entry is owned,
and one more is set when the word, read as a descriptor, is a table
descriptor or a uniform one with an owned entry. A lookup names the bit it
needs (the descriptor's, or the page's entry) and hits only when that bit is
set. The fill forward is gated the same way, and a word with none of the five
bits set is not cached at all. A line that holds the word with the needed bit
clear counts as a miss. The read that follows writes its data back into that
same line instead of a victim, because the cache compare assumes that no word
is held twice.

Each table read keeps a bit per check slot that says whether the read was
allocated in or after the cycle in which the slot's check was accepted. A
slot records this bit for the read it waits on, and for the descriptor that
gave its word's address. When the read returns, the slot goes back to the
start with nothing carried if the data names no enclave and the read is older
than the check, or if its entry is free and either the word read is older or
its descriptor is older or came from the cache. From then on the slot is fresh-only. Its
descriptor lookups use no view, so they miss on both ports, and it merges
only onto reads that are fresh for it, so a check goes back at most once. A
discarded check is fresh-only when it is sent again. Every read it could
merge onto was allocated after the bump that discarded it anyway, since that
bump marked the reads in flight, so it makes at most two reads and never goes
back, as the bump wait assumes. A fresh-only slot may pass over a read in
flight for the same word, so a read allocated while another read of its word
is in flight, or while the word is being filled, fills nothing.

For example, the word of page P holds an entry of enclave 5 and three free
entries, P among them, and the word is cached. The monitor gives P to enclave
5 with key 17 and does not bump. The next check of P finds the line with P's
bit clear, reads the word, grants P with key 17 and refills the line, and
later checks of P hit. Had P still been free, that check, whose table
descriptor came from the cache, would have gone back and read the descriptor
and the word again before denying P. A denial of a free page then costs three
reads where a grant costs one.

The view bits are flops and the view that a lookup needs comes from the
stage's registers, so each line's view term sits beside its address compare.
The data select still follows the address compare alone, so a word being
refilled into its own line is not forwarded, and a lookup of it in that cycle
misses. The five bits of a returning word are decoded from the AXI manager's
response register beside the forward's address compare. The go-back decision,
the fresh bits and the refill line go only into slot and read registers.

The ownership proof (``make formal``) is bounded at 14 cycles from reset, and
we have not reached an inductive proof, because the invariants over the cache
and the slots' carried data are wide. It watches one enclave, a free constant,
and its memory writes into every entry it returns when the read was issued,
counted in register writes and bumps of the watched enclave. It checks that no
answer comes from data read before the latest register write, that no entry of
the watched enclave, or for it as requester, is answered from a read before
its latest bump, and that no answer comes from a word read after a bump of it
that followed the word's descriptor. Its memory may also return free entries,
in words and in uniform descriptors, and it numbers every read at its address
handshake. So it also checks that a free answer comes from reads issued after
the check was accepted, for an entry in a word both the word and its table
descriptor. Invalid and reserved descriptors are left out of its memory,
because the design handles them exactly as a uniform descriptor with a free
entry. The depth covers what it checks for the following reason. Old data can
reach an answer only through a cache line, a table read in flight, a slot's
carried data or a pipeline stage. A register write clears or marks each of
them in the cycle it happens, and a bump flushes the cache and marks the reads
in flight and the slots in their first pass. A failing case is therefore one
check's path, a descriptor read and a page-entry read, with one register write
or one bump placed somewhere on it, and that fits in 14 cycles with all eight
slots and four reads in use. A free entry taken from the cache, or reached
through a descriptor from the cache, is answered by cycle 13. A check merged
onto a read that began before it is answered a cycle later at the earliest,
past the depth, so the proof does not reach that case, and only the ownership
checker's assertion covers it, in the benches. With the go-back for an older
descriptor read taken out, the first stale free answer comes in cycle 14. The
cover run (``make formal-pgo_own_cover``, 15 cycles) reaches a free answer to a
check that started after a table read in cycle 13, but a free answer from a
word of page entries first in cycle 14, so the proof checks such answers only
from a design that skips a read (with the descriptor's freshness ignored, it
fails in cycle 13). Its memory also puts a descriptor's read number into the
address of the word it points to, so a check whose descriptor was read after
its start never meets an older read or a cached copy of its word, at any
depth, and the go-back for that case is checked only in the benches. A check
sent again reads only
after the bump that discarded it, and no bump can come while it runs. The
cache cannot fill its 64 lines in 14 cycles, but an eviction only drops data
and a flush clears every line. This is an argument and not a proof, and the
known-issues list says so. With the design's discard of a word read through an
old descriptor taken out, the proof fails (see the protocol models page).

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
or is parked, E is not bumped in this cycle, and no response of E is counted
in the cycle after E's bump. The last term stands for a translation loaded
in the bump cycle and not yet counted, which the drain check must treat as
outstanding. Every count of E in that cycle is such a translation, so the
term needs only the enclave of each response register and no epoch compare.
We first took it from the registered bump select alone, which kept the
response registers off the path to ``pgo_sdn``, but that cost a cycle after
every bump and broke the eight cycles after the last token when the bump
itself follows that token, as a parked bump at the wrap does. The
outstanding total that the ports' limit follows adds the counts of the
response registers and subtracts the tokens applied.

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
unit's output delay. A register's output counts as valid 2.0 ns after the
clock, or 2.5 ns where it reaches several units. For example, the walk
result leaves the L2's registers at 2.0 ns, and the L1 has the rest to
answer the core, which wants its response 5.0 ns before the clock, and to
update its slots.

Two boundaries have logic on both sides, and each of their shares is
tighter than the logic behind it:

* The L1 offers a new miss in the cycle it misses, so the offer follows the
  core's request (valid at 2.5 ns), the compare with every entry and the
  merge with waiting slots, and is valid at 8.0 ns. The L2 then has 4.2 ns
  to take it into its channel's queue and read the set's 64 KiB flag.
* The L2's answer status follows that cycle's bump or invalidation and the
  hit bits of the two outcome registers through the stale check and the
  miss queue's join, take or refuse, so it does not come from registers
  alone. The status is valid at 5.5 ns, and the entry, one select between
  the two outcome registers, at 3.5 ns. The L1 has the rest of the period
  to check the entry, pick each port's answer, read the tag from its own
  copy of the epochs and load the response register.

Every response and ready now leaves a register of the L1, so nothing of the
answer chain reaches the core's ports or the epoch unit in that cycle. The
epoch unit counts a response from the response register in the next cycle,
and it sees the register's output at 2.5 ns like any broadcast.

The three-cycle lookup keeps the SRAM read data out of the L1. The data is
valid at 6.0 ns (the macros give it 5.3 ns after the clock at the slow
corner, by their timing library), and the SRAM side compares, picks and
registers the outcome in the 6.2 ns left. The macro pins come from
registers through at most the grant's port select. The L2 is laid out in
four parts, each a module: the SRAM side with the channels, the grant, the
sweep, the 18 macros and their flop fields, the way compare and the outcome
registers, the superpage array with its match and outcome registers, the
answer stage with the miss queue, and the rest, from which the other three
are cut out as ports. A lookup crosses every cut from or into a register.
The constraints give each cut a share in the same way. A register's output
counts as valid 2.0 ns after the clock at a part's edge, as at a unit's,
and the rest gets 0.5 ns for the buffers and routes of a signal that passes
from one part to another through it.

Every unit or part laid out alone builds a clock tree of its own, and the
block's tree balances these trees against each other when the units are
put together. So a unit times every one of its ports, the block's own
ports included, against its own clock rather than the ideal one. Every
input and output delay is given relative to the clock pin of one of the
unit's flops, its reference register (``-reference_pin``), and the timer
adds the propagated clock arrival at that pin to the delay, the late
arrival for setup and the early one for hold, at each corner. The budgets
keep their split times and only their origin moves, so a port needs hold
buffers for the skew bound below, never for the depth of its unit's tree.
Before the clock tree is built every flop sees the ideal clock, so the
constraints name the flop whose name sorts first. Right after the tree is
built, the layout ranks the flops at the unit's ports (those that the paths
from the inputs end at and those that the paths to the outputs start from)
by their late arrival at the slow corner and by their early arrival at the
fast one, and moves every port delay to the flop nearest the middle in
both orders. The repair that follows the tree then works on that
reference. The tree's wires are only estimated from placement at that
point, so the layout takes the reference again on the global routes and
repairs once more if it moved. The rest of the L2 has no registers and no
tree, so its ports stay on the ideal clock, which cancels out for a signal
that only passes through it.

Take the SRAM side, whose tree is about 2 ns deep at the slow corner. On
the ideal clock, an output port that wants its data 2.0 ns after the edge
would leave almost nothing to a register behind that tree, and an input
that may change 0.2 ns after the ideal edge would need about 1 ns of hold
buffers at the fast corner before a flop that the tree clocks 1 ns late.
Counted from the reference, the output port wants the data 2.0 ns after
the reference's clock, as any unit's port does, and an input may change
0.1 ns after it.

A unit's own timing cannot see how well the block's tree balances its
reference against another unit's. We bound that skew and add the bound to
the uncertainty of every cut between two units, or two parts of the L2, as
a later setup arrival and an earlier hold arrival at the receiving side.
The balance itself is an assumption of laying the block out unit by unit,
which no assembled layout checks. Note that the timer already takes the
clock's own uncertainty off both sides of a cut, so it is the two shares
that add up, not the two delays. The driving side's share is the time at
the cut, and the receiving side's share is what the period leaves after
its own uncertainty and its input delay. They add up to exactly one period
less the cut's uncertainty, 12.1 ns into a unit or part with registers and
12.2 ns into the rest of the L2.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - quantity
     - value
   * - clock uncertainty, setup and hold
     - 0.30 ns, 0.10 ns
   * - bound on the skew between two units' references
     - 0.10 ns
   * - uncertainty of a cut into a unit or part, setup and hold
     - 0.40 ns, 0.20 ns
   * - earliest change that a driving side keeps at its port
     - 0.20 ns after its own reference
   * - earliest arrival that a receiving side assumes at its port
     - 0.10 ns after its own reference

For example, an SRAM hit bit is valid 2.0 ns after the SRAM side's
reference, and the rest, whose share is 10.2 ns, passes it on to the
answer stage by 2.5 ns. The answer stage sees it 2.6 ns after its own
reference and keeps 9.6 ns, so that cut's shares add up to
2.5 + 9.6 = 12.1 ns. The lanes' valid bits, and the port bit and L1 slot of
each lane's request, reach the answer stage straight on the L2's compare
port with no buffer of the rest, so they keep the register time of 2.0 ns.
The parts' bump and invalidation inputs come in on the L2's own budgets,
like every port of the L2 toward another unit.

The L2's answer is the one port whose bits have two times. Each lane holds
an L1 slot (the TLB bit and the slot number), the two status bits and the
entry, from the top down, and only the status bits take 5.5 ns. The
constraints find the status bits from the lane count and the width of a
port that carries one slot a lane (the compare port in an L1). The ports
between the L1s and the L2 carry the full slot space at every size, so the
slot field is as wide at the layout sizes as at full size: the data TLB
then has 4 miss slots and uses slot numbers 0 to 3 of the 8 that its ports
can name, and the upper bits of the walk result's and the announcement's
data-TLB masks come into its layout unused.

``make pnr-report`` checks these rules on the layouts. It reads each unit's
ports from its routed netlist and the delays that the timer held at
sign-off, lists every port's delays and reference in
``build/pnr/ports.txt``, and fails on any port but the clock that lacks a
maximum or a minimum delay, or whose delay counts from anything but the
unit's reference (or, in the rest of the L2, the ideal clock). It fails
where a unit's reference has no arrival at either corner, and where that
arrival lies more than a tenth of the skew bound outside the middle half of
the flops at the unit's ports, late at the slow corner and early at the fast
one. It lists each unit's reference insertion delay at both corners and the
spread between the units. For the skew we take it that the block's tree
balances the references at the slow corner, with delay that scales between
the corners like the tree of the unit with the latest reference. A unit
whose reference arrives at *s* at the slow corner and *f* at the fast one is
then left at *f* - *k* *s* there, where *k* is that latest unit's ratio of
fast to slow arrival, and the spread of these residues over the units must
stay within the bound. The report checks every bit of the L2's answer
against the status and entry times, with the status bits placed by the
packages' answer type at each unit's sizes, and fails where no unit has
the answer's output or none has its input. It pairs the two sides of every
cut between two units through a netlist of the top with every unit as a
black box, and those between the L2's parts, or between the walkers' pieces,
through the map of the rest's cut ports, and fails where a unit has no
instance in that netlist. It lists each cut's shares in
``build/pnr/cuts.txt`` and fails where they do not add up as above, or where
the earliest change that the driving side keeps is not the arrival that the
receiving side assumes. A cut between units is checked bit by bit: each
driving bit is paired with the receiving bit on its net in the top's
netlist, which works because every unit, the L1s at the layout sizes
included, has the same port widths in its own layout as in the top. The
report fails on any port whose widths differ. It also fails on any maximum
slew, capacitance or fanout violation at either corner of any routed unit
or part, whether the sign-off reports list it or only the timer's own
counts over both corners find it, as on a negative slack, and keeps the
violating pins in the unit's reports. Every step of a unit stamps the token
of the ``make pnr`` pass it ran in, and the report takes no figure from a
step of an earlier pass.

The results below are at the slow corner unless a corner is named. They
come from one clean run of ``make synth`` and then ``make pnr`` on commit
05f5db4, in which every unit and part met its timing with every port
counted from its own reference and the layout report passed. A part that
missed in an earlier layout names the fix that the later one took.

.. list-table::
   :header-rows: 1
   :widths: 22 26 52

   * - run
     - figure
     - worst path
   * - ``make synth``, full design
     - layout estimate met with 0.06 ns to spare, -4.128 ns before repair
     - in the estimate, the core's load request through the data TLB's
       offer into an SRAM-side channel's entry register. Before repair,
       from the SRAM side's background wait counter through the lookup
       grant to the macros' address pins.
   * - ``make pnr-pgo_itlb``, layout size
     - +0.160 ns setup, +0.470 ns hold, +1.493 and +0.182 ns at the fast
       corner
     - the core's fetch request (2.5 ns) through a compare to the offer of
       a new miss (8.0 ns)
   * - ``make pnr-pgo_dtlb``, layout size
     - +0.185 ns setup, +0.458 ns hold, +1.479 and +0.170 ns at the fast
       corner
     - an entry bit of the L2 answer (3.5 ns) through a compare to the
       offer of a new miss (8.0 ns). The path from the answer's status
       (5.5 ns) to the offer keeps at least as much.
   * - ``make pnr-pgo_own``, layout size
     - +0.121 ns setup, +0.467 ns hold, +0.572 and +0.190 ns at the fast
       corner
     - the bump's hold (2.0 ns) to the walkers' request ready (3.0 ns)
   * - ``make pnr-pgo_epoch``
     - +0.015 ns setup, +0.410 ns hold, +1.399 and +0.181 ns at the fast
       corner
     - the tag of a counted L1 response (2.5 ns) through the late-count
       term to a drained flag of the ring node (5.0 ns). Both ends of that
       path count from the unit's reference, and its input may change
       0.1 ns after it, so the path also carries a hold buffer.
   * - ``make pnr-pgo_l2_answer``
     - +0.234 ns setup, +0.402 ns hold, +1.361 and +0.165 ns at the fast
       corner
     - an invalidation (2.5 ns) through the answer-cycle staleness to the
       answer status (5.0 ns)
   * - ``make pnr-pgo_l2tlb_rest``
     - +0.077 ns setup, +0.044 ns hold, +0.324 and +0.018 ns at the fast
       corner
     - a superpage fill's release passed on to the answer stage. An earlier
       layout, with the answer's entry at 3.0 ns, missed by 0.158 ns on the
       superpage hit's fan-out to the select of every entry bit.
   * - ``make pnr-pgo_l2_sram``
     - +0.361 ns setup, +0.364 ns hold, +1.348 and +0.115 ns at the fast
       corner
     - the instruction TLB's offer (8.0 ns) into a channel's entry
       register
   * - ``make pnr-pgo_l2_super``
     - +0.399 ns setup, +0.441 ns hold, +1.434 and +0.166 ns at the fast
       corner
     - an invalidation (2.5 ns) through the compare with every entry to a
       valid bit. Before the picks were registered it missed by 0.183 ns
       on the compare cycle's pick.

Every layout routed with no unrouted net and no router DRC violation, none
has a slew, capacitance or fanout violation at either corner, and each
routed netlist was proved equal to its RTL. In an early layout of the
SRAM side the placer spread logic over the whole channel between two
macros, and global routing could not bring 1,643 nets out of one channel
over its 1,245 tracks, so the macro placement keeps cells out of the outer
60% of each channel. Every pin of a macro is on its bottom edge, so each
row of macros, the bottom one included, has a channel below it. The
blockage stops 12 um (about three cell rows) below each macro's halo,
because a read-data pin in the blocked part of the channel otherwise got
its first buffer in another channel, 1.3 mm of route away, and drove
0.18 pF against its 0.064 pF limit.

The SRAM side's tree is the deepest of any part, 1.1 to 2.3 ns at the slow
corner over 17,500 registers, and the flops at its ports arrive from 1.17
to 2.02 ns. Its reference arrives at 1.55 ns, in the middle of them, so an
input from the L1s, the walkers or the fence unit needs hold buffers only
for the skew bound and for a flop that the tree clocks later than the
reference, and no path from the L1's offer misses.

Before repair, the full design's worst path (-4.128 ns) ends at the
macros' address pins. The worst register input of each unit is in the L2
(-2.431 ns, the SRAM array's read set from the background wait counter),
the instruction TLB (-1.043 ns, its response register from a miss slot's
state), the walkers (-0.978 ns, a G-stage walk-cache entry from its valid
bits), the data TLB (-0.866 ns, its response register from an entry of its
array), the epoch unit (-0.751 ns, its total counter from the bump select)
and, with positive slack, the ring node, the ownership checker, the log
writer, the register block and the AXI manager. These figures take wires
by fan-out alone, and the layout estimate above, which counts the buffering
that repair adds, meets the clock.

Constant registers
~~~~~~~~~~~~~~~~~~

Synthesis finds register bits that can only ever hold one value and ties them
to that value. ``make synth`` prints two counts of them for the full design,
the one in the synthesis tool's own note and the number of bits marked
constant in the register record that it writes beside the netlist
(``registers.tsv``). The note leaves out bits that the text alone makes
constant, such as a masked bit, so it is the smaller of the two. A unit
synthesized alone (``make synth-UNIT``) finds fewer, because it cannot see
which values its neighbours never send. The tables below group the bits of
the full design's record by unit and register, with each count summed over
every instance of the register.

We remove state only where a unit's own logic makes it constant. Most of the
other bits are fields of the package's shared types (translation contexts,
walk results, fault records, read tags) that the design fills over only part
of their range, or reserved bits of the violation-log record. We keep them,
because narrowing a shared type changes every unit that carries it, and the
flops are gone from the netlist anyway.

The first removals (the register block's interrupt bit and the ring node's
trip counter bit) took the record from 402 to 400 bits, on commit 4aa3e7a.
The three-cycle L2 lookup and the marked ownership checks took it to 819
(759 in the note), on commit 09ea597, 390 of them in the epoch field of the
L1 response registers, which the epoch unit filled after the register. The
response registers now load the epoch themselves, the walker's state fits
four bits and a completion slot no longer stores the queue index, which is
its own number. On that RTL (commit 81e15da) ``make synth`` counted 366
bits in the note and 422 in the record, and on commit 10b70c3 367 and 423.
That one bit more is in the SRAM side's lane registers, which held it
before, but synthesis only finds it constant now that the grant is worked
out for each place of the pointer. On commit 05f5db4 it counts 367 and 430,
grouped below. The seven more are diagonal bits of the slots' order of
misses of one page (``ahead_q``), which came in with that order. The
ownership checker, epoch unit and ring node have no constant register bit.

.. list-table:: Walkers, AXI manager, log writer and register block
   :header-rows: 1
   :widths: 15 25 7 38 15

   * - unit
     - register
     - bits
     - why it is constant
     - action
   * - ``pgo_ptw_walker``
     - ``state_q[4]``
     - 4
     - The 12 walker states fit in 4 bits of a 5-bit enum.
     - removed, by a 4-bit enum
   * - ``pgo_ptw_complete``
     - ``req_q.index``
     - 12
     - A slot only takes walks of its own queue index. The record marks the
       index bits that are zero in the slot's number, and the slot now
       drives the index from its parameter.
     - removed
   * - ``pgo_ptw_walker``
     - ``fault_info_q.gpa[2:0]``
     - 12
     - Walk faults are reported at aligned addresses.
     - kept, package type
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
   * - ``pgo_ptw_complete``
     - ``result_q.gpa[2:0]``
     - 24
     - The guest physical address of a walk result is aligned.
     - kept, package type
   * - ``pgo_ptw_arb``
     - ``hold_q`` of the walk-cache lookup arbiter
     - 1
     - That instance has its ready tied high, so it never holds a grant. The
       other three instances need the hold.
     - kept, shared module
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
   * - ``pgo_regs``
     - ``csr_q.hgatp_ppn[1:0]``
     - 2
     - The Sv39x4 and Sv48x4 roots are 16 KiB aligned, so hgatp.PPN[1:0]
       read as zero.
     - kept, package width

.. list-table:: First-level and second-level TLBs
   :header-rows: 1
   :widths: 15 25 7 38 15

   * - unit
     - register
     - bits
     - why it is constant
     - action
   * - ``pgo_l1_slots``, ``pgo_l1_fill``, ``pgo_l2_issue``, ``pgo_l2_answer``,
       ``pgo_l2_missq``
     - ``g_root[1:0]`` of each context in ``ctx_q``, ``pending_ctx_q``, the
       channel queues' ``entry_q``, ``lane_req_q``, ``req_q`` and the miss
       queue's ``entry_q``
     - 64
     - As for ``csr_q.hgatp_ppn[1:0]``.
     - kept, package type
   * - ``pgo_l2_issue``, ``pgo_l2_answer``, ``pgo_l2_missq``
     - slot bit 3 in the channel queues, ``lane_req_q``, ``req_q``,
       ``kept_q``, ``list_q`` and the wake-up, slot bit 2 and the TLB bit in
       the instruction TLB's channel, and the TLB bit in the data TLB's
       channels
     - 39
     - A slot number counts within one TLB (at most 7, and at most 3 in the
       instruction TLB), the package's slot field is 4 bits wide, and each
       channel serves one TLB.
     - kept, package width
   * - ``pgo_l1_slots``, ``pgo_l2_missq``
     - ``result_q.gpa[2:0]``, ``deliver_result_q.gpa[2:0]``,
       ``forward_result_q.gpa[2:0]``
     - 36 + 6
     - The guest physical address of a walk result is aligned.
     - kept, package type
   * - ``pgo_l2_issue``
     - ``lane_port_small_q[0]``
     - 1
     - The first lane of a cycle is granted before any port is taken, so
       its small probe is always on port 0.
     - kept, both lanes share one form
   * - ``pgo_l1_slots``
     - ``older_q`` diagonal
     - 12
     - A slot is never older than itself.
     - kept, the square matrix keeps the indexing plain
   * - ``pgo_l1_slots``
     - ``ahead_q`` diagonal, all 4 bits in the instruction TLB and 3 of the
       8 in the data TLB
     - 7
     - A slot is never ahead of itself, because it is free when it is
       loaded.
     - kept, as ``older_q``
   * - ``pgo_l1_slots``
     - ``port_q`` of the instruction TLB
     - 4
     - The instruction TLB has one port, and the port field has at least one
       bit.
     - kept, parameter
