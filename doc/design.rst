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
entries in the cycle it is accepted. On a hit it answers in the next cycle.
On a miss the request takes one of the eight miss slots with its whole
translation context, and the slot asks the L2 TLB in the following cycle. The
L2 reads both SRAM ports, compares in the next cycle and hands the entry
straight back to the data TLB, which writes it into its array at the end of
that cycle and answers the load in the next free response cycle.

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
L1 that receives an L2 hit in a bump cycle, or in the cycle of an
invalidation that covers the slot, drops it and sends the slot to the L2
again.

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
     - an L1 miss slot holds a walk result not yet answered to the core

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

The table follows one load that misses in the data TLB in cycle t and hits in
the L2.

.. list-table::
   :header-rows: 1
   :widths: 10 45 45

   * - cycle
     - data TLB
     - L2 TLB
   * - t
     - compare with 48 entries, miss, slot captured at the end of the cycle
     -
   * - t+1
     - slot request valid on the load-side channel
     - arbitrate up to two lookups, compare every channel's request with the
       superpage array, SRAM address and match vectors registered at the end
       of the cycle
   * - t+2
     - array and slot written from the L2 answer at the end of the cycle,
       ready dropped for the next cycle
     - SRAM data out (about 5.3 ns after the clock at the slow corner, from
       the macro's timing library), tag and context compare, superpage match
       of the granted channel picked, fixed-priority select, answer driven to
       the L1
   * - t+3
     - response to the core, epoch tag read and counted
     -

Each SRAM port serves one probe a cycle. The 4 KiB probe reads set VPN[7:0]
and the 64 KiB probe reads set VPN[11:4]. A flop per set says whether that
set may hold a 64 KiB entry, and only then does a lookup need both probes.
In the worst case the fetch, load and store ports all miss in one cycle and
all three lookups need both probes. They are then issued in t+1, t+2 and t+3,
and the third is compared and written into its L1 in t+4, which is the L2-hit
target. That is why the L1 writes its array from the L2 compare instead of
from a registered copy of it.

Fills and sweep steps take only SRAM ports that no lookup needs. A miss that
finds the miss queue full waits in its L1 slot until the L2 pulses
``l2_tlb_queue_freed``, so retries cannot hold both ports forever and starve
the fills that would free the queue.

Several entries can match one address after a partial fence, because fills do
not search for overlapping sizes. Every lookup then picks one entry by fixed
priority. An L1 takes the lowest index, and the L2 takes the superpage array
first, then the 4 KiB probe's ways in order, then the 64 KiB probe's.

The superpage array is compared in the grant cycle, one cycle ahead of the
SRAM compare. Choosing the granted request first would put the arbiter in
front of the compare, so we compare the request of every L1 channel with all
64 entries, granted or not, and register the three match vectors. In the
compare cycle a lane takes its own channel's vector, masks it with the valid
bits, picks the lowest matching index and reads that entry out. That keeps the
64-entry compare off the path from the lane registers to the answer, which is
one one-hot select across the superpage hit and the eight SRAM ways.

The vectors describe the array as it stood in the grant cycle, and only a fill
can change an entry's contents between the two cycles. A one-hot register
marks the entry written by the grant cycle's fill, and for that entry the lane
uses the request's compare with the fill entry, which is registered beside the
vectors. For example, a 2 MiB fill of page P in cycle t that evicts page Q
makes a request for P granted in t hit in t+1 and a request for Q miss. A bump
or invalidation in the grant cycle takes no fill, clears its entries' valid
bits by the compare cycle and makes the lookup miss anyway. The match
registers are not reset, because they are read only under the valid bits and
the fill marker, which are. The L2 checker asserts that every lane's superpage
answer equals a search of the array as it stands in the compare cycle.

Pseudo-LRU updates and the flop fields of an SRAM fill (valid, owner,
requester, the 64 KiB flag) are applied one cycle after the SRAM write. A
bypass makes the 64 KiB flag read 1 in that cycle, which can only cost a
second probe, and a bump checks the owner that the entry is about to get.

In the L1s every entry keeps registered context-match bits for V clear and V
set. A CSR write is seen one cycle later, so a lookup in the cycle after a
CSR write simply misses and takes a slot. The permission check runs on every
entry beside the compare, and the fill victims are chosen a cycle ahead from
registered state.

Miss slots
----------

A slot holds the request, its context from ``make_ctx``, its state and, once
answered, its result. A slot whose page and context equal an older waiting
slot's does not ask the L2 and takes the older slot's result. Every slot
judges the result on its own access type, privilege and HLVX flag, so a load
and a store waiting on one page can get different answers.

Slots waiting to be sent are picked for the L2 channels in round-robin order,
starting after the slot picked last, so a waiting slot is shown before
SLOTS + CHANNELS - 1 other requests have been sent (9 in the data TLB, 4 in
the instruction TLB). This bounds sends but not miss-queue entries, because a
new miss whose lookup falls in the cycle in which an entry frees still takes
it ahead of the parked slots.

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
takes no L2 lookup and no miss-queue entry, and answers three cycles after it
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
and the slots' carried data are wide. The depth covers what it checks for the
following reason. Stale data can reach an answer only through a cache line, a
table read in flight, a slot's carried data or a pipeline stage, and a
register write clears or marks each of them in the cycle it happens. A
failing case is therefore one check's path, a descriptor read and a
page-entry read, with one register write placed somewhere on it, and that
fits in 14 cycles with all eight slots and four reads in use. The cache
cannot fill its 64 lines in 14 cycles, but an eviction only drops data and a
write clears every line. This is an argument and not a proof, and the
known-issues list says so.

Epoch counting
--------------

``pgo_epoch`` keeps an 8-bit epoch and two 8-bit counters for each of the 64
enclaves in flops. Three capture channels (fetch, load, store) carry the
enclave of each response in the response cycle, straight from the L1's
response register, and ``pgo_epoch`` returns the epoch for the response and
increments the counter that the tag names in that cycle. Three token channels
decrement.

Capturing in the response cycle keeps the epoch read off the long path from
the L2's SRAM through the compare into the L1. The tag must still describe
the epoch at the time the entry was read, one cycle earlier. ``pgo_epoch``
remembers the enclave it bumped in the previous cycle and returns that
enclave's epoch minus one, which then names the previous counter. The
prev-zero vector tells ``pgo_sdn`` which enclaves have drained, and it reads
as not drained for an enclave that has a capture of an old epoch in the same
cycle, so an access is never missed between its bump and its count.

A bump is taken in cycle c and broadcast from a register in c+1, when the
epoch, the counters and every array change together. Bump ready is low during
a broadcast, so bumps are at least two cycles apart, and captures of the
enclave bumped in this cycle or the last one go to the previous counter
without an epoch compare. Within a bump cycle the counter move comes first,
then the tokens, then the captures. Tokens are registered on entry, which
costs one cycle of the shootdown budget after the last token but keeps the
counter update inside the clock period.

Ring node and fences
--------------------

``pgo_sdn`` holds the ring input register, one pending command and one
pending acknowledgment per initiator, the node's own shootdown state, and a
fence queue. Fences are carried out one at a time as invalidation commands to
the arrays, and done is pulsed once the command is taken and the L2 sweep, if
any, has finished.

Clock
-----

Nine of the ten units meet 80 MHz at both corners in their own layouts
(``make pnr``). The L2 TLB does not, and the cause is the interface between
the L1s and the L2 rather than one unit's logic. Take the refill path of the
pipeline table above. The SRAM macros give their read data 5.25 ns after the
clock at the slow corner (their timing library), the L2 compares the tags and
picks one hit, and the L1 writes its array and its miss slot from that answer
in the same cycle. In the L2 TLB's layout the answer reaches the unit's ports
about 12.5 ns after the clock, a whole period, and the routed data TLB
(``make pnr-pgo_dtlb``, read with the static timing analyzer) needs another
6 ns from its inputs to those registers. The request side has the same shape
in the other direction: the worst path of ``make synth`` runs from a data-TLB
miss slot through the L2's port grant to the address pins of all 18 macros.

Both paths come from one case of the L2-hit target. When the fetch, load and
store ports miss together and every lookup needs both probes, the third
lookup is issued in t+3, so its compare and its L1 refill have to share t+4.
Registering the L2's answer would cut the refill path in two, but that case
would then answer in t+6 instead of t+5. We have kept the target and listed
the clock as missed, with the figures, in the known-issues list, because the
choice between the two belongs to the customer.
