Poggio-MMU interface specification
==================================

Poggio-MMU translates the addresses of one RV64 core with the hypervisor
extension. The core sends fetch, load and store translation requests, and the
block answers each with a physical address, a key index and an epoch tag, or
with a precise fault. The block walks page tables in memory over AXI, checks
every page that a walk touches against an ownership table in memory, and counts
the accesses still outstanding under each enclave's epoch. A security monitor
drives the block over APB, and four instances, one per core, are joined in a
ring that carries enclave shootdowns.

This document gives everything that can be seen at the ports and registers.
The types named here are the packed structs of ``pgo_pkg``, and their field
order is the one in that package.

Clock and reset
---------------

There is one clock, ``clk_i``, the core clock (80 MHz). Every port is sampled
on its rising edge. ``rst_ni`` is an active-low reset, asserted asynchronously
and released synchronously outside the block. It is asserted only together
with the reset of the instance's core.

While ``rst_ni`` is low the block drives no valid and no ready on any port,
``irq_o`` is low and ``core_enclave_o`` is zero.
The translation ports, the fence port, AXI and the ring are idle, and APB
answers nothing (``apb_pready_o`` low). After reset every TLB, walk cache and
ownership cache is empty, every epoch and counter is zero, ownership checking
is disabled and the context CSR copies are zero (both translation stages Bare,
enclave 0). A request presented in the first cycle after reset is taken as
usual.

A reset of one instance leaves the others running. Messages that pass through
an instance in reset are lost. The shootdown protocol tolerates this (see
`Shootdown ring`_), and a shootdown waiting for the instance in reset ends with
a timeout at its initiator. Its core is reset with it, so no access translated
before the reset is outstanding after it. An APB transfer in progress when
``rst_ni`` falls is not completed, so the APB requester must be reset with the
instance or abandon the transfer.

Ports
-----

The parameter ``RING_NODES`` (4 by default) gives the number of instances on
the ring.

.. list-table::
   :header-rows: 1
   :widths: 28 8 12 52

   * - port
     - dir
     - width or type
     - meaning
   * - ``clk_i``
     - in
     - 1
     - core clock
   * - ``rst_ni``
     - in
     - 1
     - active-low reset of this instance
   * - ``node_id_i``
     - in
     - 2
     - position on the ring, a strap held constant
   * - ``core_fetch_valid_i``, ``core_fetch_ready_o``
     - in, out
     - 1, 1
     - fetch request handshake
   * - ``core_fetch_req_i``
     - in
     - ``xlate_req_t``
     - fetch request
   * - ``core_fetch_resp_valid_o``
     - out
     - 1
     - fetch response valid, no ready
   * - ``core_fetch_resp_o``
     - out
     - ``xlate_resp_t``
     - fetch response
   * - ``core_load_*``, ``core_store_*``
     - 
     - 
     - load and store ports, as the fetch port
   * - ``core_retire_valid_i``
     - in
     - 3
     - retire token valid, bit 0 fetch, 1 load, 2 store
   * - ``core_retire_tag_i``
     - in
     - 3 x ``epoch_tag_t``
     - epoch tag of the retired translation
   * - ``core_fence_valid_i``, ``core_fence_ready_o``
     - in, out
     - 1, 1
     - fence request handshake
   * - ``core_fence_req_i``
     - in
     - ``fence_req_t``
     - fence kind and operands
   * - ``core_fence_done_o``
     - out
     - 1
     - one-cycle pulse per fence, in request order
   * - ``core_csr_valid_i``
     - in
     - 1
     - context CSR write, no ready
   * - ``core_csr_write_i``
     - in
     - ``csr_write_t``
     - CSR select and 64-bit data
   * - ``core_enclave_o``
     - out
     - 6
     - current enclave ID
   * - ``apb_*``
     - 
     - 
     - APB4 completer, 12-bit address, 32-bit data
   * - ``axi_*``
     - 
     - 
     - AXI4 manager, 3-bit ID, 40-bit address, 64-bit data, 6-bit AxUSER
   * - ``ring_i``, ``ring_o``
     - in, out
     - ``ring_msg_t``
     - one ring message a cycle each way, no backpressure
   * - ``ring_quiesce_i``
     - in
     - 1
     - holds the ring output empty ahead of a reset
   * - ``irq_o``
     - out
     - 1
     - level interrupt

Translation ports
-----------------

Requests
~~~~~~~~

Each of the three ports takes one request a cycle when ``valid`` and
``ready`` are both high. The request holds a core tag, the virtual address,
the effective privilege (U or S), V, the access type and the HLVX flag.

.. list-table::
   :header-rows: 1
   :widths: 20 15 65

   * - field
     - width
     - meaning
   * - ``tag``
     - 6
     - returned unchanged with the response
   * - ``vaddr``
     - 64
     - virtual address (guest virtual when V is set)
   * - ``priv``
     - 1
     - 0 user, 1 supervisor
   * - ``virt``
     - 1
     - V, the request is translated by both stages
   * - ``access``
     - 2
     - 0 load, 1 store, 2 AMO, 3 execute
   * - ``hlvx``
     - 1
     - HLVX, read permission is taken from execute permission

The fetch port carries only execute requests, the load port loads (with
``hlvx`` as the instruction sets it) and the store port stores and AMOs. An
AMO needs write permission at both stages and in the ownership table, and
faults as a store. Machine-mode accesses never reach the block.

The request's translation context is taken from the context CSR copies in the
cycle in which the request is accepted: the enclave ID, satp or vsatp (by V),
hgatp when V is set, SUM, MXR and PBMTE. A CSR write in cycle c applies to
requests accepted from c+1 on. A request waiting for a walk keeps its own
context, so a later CSR write never changes its answer.

Ready
~~~~~

Each port's ``ready`` leaves a register of the block. Its value for cycle c
is decided at the end of cycle c-1, and it is high in c when all of these
hold:

* a miss slot was free for the port in c-1 and was not taken by a request
  accepted in c-1 (four slots for the fetch port, eight shared by load and
  store). A slot freed by an answer loaded in c-1 counts from c+1. When
  exactly one of the eight is free, the load and store ports take turns for
  it cycle by cycle, the store port in the second cycle after reset, so
  each of them counts it only in every other cycle,
* the outstanding total, as it stood at the end of cycle c-2, is below 235,
* no missed request of the port is in the answer cycle of its L2 lookup in
  c (its compare cycle was c-1), and no walk result reaches one in c (it
  was announced in c-1),
* in c-1 at most one missed request of the port could be answered (held
  finished answers, lookups in their answer cycle, walk results reaching
  it), and none was a request whose address is out of range being coded as
  a fault. A request that waits behind an older unanswered request of the
  port on its page (see `Responses`_) counts here only when each such older
  request could be answered in c-1 as well.

``ready`` is low in reset and in the first cycle after it, and a request
presented in the first cycle after reset is taken in the second. ``ready``
never depends on ``valid`` or the request of the same cycle.

The outstanding total counts a response from the cycle after it reaches the
core until its retire token is applied. Requests accepted while the total
was below 235 are still answered, which can take it up to 255 (234, twelve
miss slots, and up to nine requests accepted in the three cycles that the
total takes to reach ``ready``) but never past it.

A port gives at most one response a cycle, so ``ready`` is low in the cycle
before every answer to a missed request, and a hit never meets such an
answer. ``ready`` can also be low in a cycle that no answer follows, for
example when an L2 lookup of one of the port's misses finds no entry, or
when two answers that could have met were not both due.
Answers to missed requests that could go out in one cycle go out one a
cycle, each with ``ready`` low in the cycle before it.

For example, a load that misses in cycle t and hits in the L2 with its lookup
started at once has its answer cycle in t+3. The load port's ``ready`` is low
in t+3 and the answer reaches the core in t+4, when ``ready`` is high again
unless another answer of the port is due. The store port's ``ready`` is not
touched.

Responses
~~~~~~~~~

Responses have no ready, so the core accepts every response. Each port's
response leaves that port's response register, which the block loads with
at most one answer a cycle, and the core sees it in the cycle after the
load. A request accepted in cycle t that hits in its first-level TLB and
passes its permission check is loaded in t and answered in t+1. Any other
request is answered later. Responses to missed requests come in any order
relative to other responses of the same port, and requests of one port
waiting on one 4 KiB page in one translation context, whatever their
privilege, access type and HLVX flag, are answered one a cycle in the order
in which they arrived.

A request that misses in its first-level TLB is looked up in the L2 TLB in
three cycles, the address, compare and answer cycles. The first-level TLB
writes an L2 hit into its array at the end of the answer cycle (the refill)
and loads the answer into the response register in the answer cycle, so it
is answered in the next cycle. When a port has several answers in one cycle,
an L2 hit in its answer cycle goes first, unless an older request of the
port waiting on its page is not yet answered. When two L2 hits of the port have
the same answer cycle, the older goes first and the younger in the next
cycle, ahead of the rest. The held answers and walk results follow, oldest
first, one a cycle. When the L2 lookup is granted at once, the address cycle
is t+1 and the answer cycle t+3, so an L2 hit refills in t+3 and is answered
in t+4. A walk result is loaded in the cycle in which the L2 delivers it to
the slot and answered in the next. See
`Targets`_ for the cases in which the L2 starts a lookup later.

A request of the same page and context accepted in the cycle after the
refill, or in any later cycle, hits in the first-level TLB and is answered
in the next cycle, unless a bump, an invalidation or a context CSR write
comes between. A request of another port accepted in the refill cycle itself
also hits the arriving entry. A lookup in flight when a bump takes effect, or
when an invalidation that covers the request's context is taken, is made
again, which costs at least four cycles. The same holds up to and including
the load cycle for an answer that waits in the block for the response
register (any bump drops an answer from an L2 hit, and a walk result that
waits behind an older request of its page), and for a walk result in the two
cycles before it reaches the request. A context CSR write does not
change a miss in flight.

The table gives the outcome of each event in the cycle c in which a
response would be loaded. A loaded response reaches the core in c+1 and
is never taken back.

.. list-table::
   :header-rows: 1
   :widths: 19 27 27 27

   * - event in c
     - hit accepted in c, or a range fault
     - answer from an L2 hit
     - answer from a walk result
   * - bump of enclave E
     - loaded. The tag names E's epoch before the bump when the tag's
       enclave is E, and the response is counted under E's previous epoch.
     - not loaded, the request is looked up again
     - not loaded when the result waits behind an older request of its page,
       and the request is looked up again. Otherwise it cannot happen,
       because a bump waits until every other checked walk result is loaded
   * - taken invalidation that covers the request's context
     - loaded
     - not loaded, the request is looked up again
     - not loaded, the request is looked up again
   * - taken invalidation that does not cover it
     - loaded
     - loaded
     - loaded
   * - context CSR write
     - loaded, looked up with the CSRs as they stood in c
     - loaded. A request accepted in c+1 misses in its first-level TLB, the
       arriving entry included, when the write changed the enclave ID or the
       MODE, ASID or VMID of satp, vsatp or hgatp. Other writes leave hits as
       they were.
     - loaded
   * - reset
     - lost with the core's reset
     - lost
     - lost

.. list-table::
   :header-rows: 1
   :widths: 18 10 72

   * - field
     - width
     - meaning
   * - ``tag``
     - 6
     - the request's tag
   * - ``fault``
     - 1
     - the request faults
   * - ``paddr``
     - 40
     - physical address, valid without a fault
   * - ``key``
     - 6
     - key index of the data page, from the ownership table
   * - ``pbmt``
     - 2
     - page-based memory type (0 PMA, 1 NC, 2 IO)
   * - ``epoch_tag``
     - 14
     - enclave (6 bits) and epoch (8 bits), see `Epochs and retire tokens`_
   * - ``cause``
     - 5
     - exception code as mcause takes it, valid with a fault
   * - ``tval``
     - 64
     - the request's virtual address, valid with a fault
   * - ``gpa_valid``, ``gpa``
     - 1, 50
     - faulting guest physical address of a guest-page fault (htval holds
       ``gpa >> 2``)
   * - ``implicit``
     - 1
     - the guest-page fault arose on an implicit access, the G-stage
       translation of a VS-stage page-table page

The key index always comes from the data page's ownership entry, never from a
PTE field. The physical address is the host physical page of the largest page
that the block installed for the request, with the low bits from the virtual
address.

Full miss queue
~~~~~~~~~~~~~~~

The L2 TLB holds up to eight walks, and a miss of a page and context that no
walk holds needs a free one. A miss that finds none is refused and waits in
its miss slot. Refused misses are served in the order in which they were
refused, across the three ports. While any refused miss waits, every new miss
that needs a walk is refused too, and each walk that finishes and frees its
place is kept for the oldest refused miss, which is then looked up again. A
miss that no longer needs the kept place when it is looked up again (it now
hits in the L2, or a walk for its page and context has started meanwhile)
passes the place on to the next refused miss.

A refused miss therefore waits for at most R + 1 walks to free their places,
where R is the number of misses refused before it that still wait, and its
new lookup is answered at most 12 cycles after the place is kept for it. A
lookup made again after a bump or an invalidation counts as a new miss. The
order is cleared only by a reset.

Faults
~~~~~~

Faults are precise and come on the response of the request that caused them.
The cause depends on the access type of the request.

.. list-table::
   :header-rows: 1
   :widths: 50 16 16 18

   * - fault
     - execute
     - load
     - store, AMO
   * - access fault
     - 1
     - 5
     - 7
   * - page fault
     - 12
     - 13
     - 15
   * - guest-page fault
     - 20
     - 21
     - 23

Page faults are raised by the stage-1 walk and guest-page faults by the
G-stage walk, each for these reasons: an invalid PTE, a reserved encoding (W
without R, reserved bits 60:54 set, PBMT 3, PBMT nonzero while that stage's
PBMTE is clear, the N bit on anything but a level-0 leaf with PPN[3:0] equal
to 1000b), A, D or U set on a non-leaf PTE, a misaligned superpage, A clear, a
permission failure, a non-canonical virtual address (Sv39, Sv48), and a guest
physical address wider than the G-stage mode allows. A and D are never written
by the block, so D clear on a store is a page fault of the stage that holds
it. A G-stage leaf with U clear is a guest-page fault. A fault in the G-stage
translation of a VS-stage page-table page is a guest-page fault of the
original access type, with ``implicit`` set and the guest physical address
of the VS-stage PTE that was to be read in ``gpa``.

Access faults are raised for a PTE read answered with SLVERR or DECERR, a
physical address wider than 40 bits, and an ownership denial, whether of a
page-table page or of the data page. Page faults take priority over
guest-page faults, and those over access faults on the data page.

Permissions follow the privileged architecture. A user page needs U at
stage 1 for a user request, and a supervisor request to a user page needs SUM
and is never an execute. MXR in vsstatus makes executable pages readable at
the VS stage and MXR in mstatus at both stages, for explicit loads only. The
G-stage check of an implicit read of a VS-stage page-table page needs R and
ignores both MXR bits, as the privileged architecture's hypervisor chapter
limits MXR to explicit loads. HLVX takes read permission from execute
permission at both stages. Every G-stage access is checked as a user access.

Installed size
~~~~~~~~~~~~~~

The block installs the smallest of the stage-1 leaf size, the G-stage leaf
size and the ownership granularity, as the fragment that holds the requested
address. The ownership granularity is 2 MiB for a uniform region and 4 KiB
for a region with a page table. With ownership checking disabled every size
can be installed. A 2 MiB leaf over a region without uniform ownership is thus
cached as 4 KiB fragments, each checked against its own page entry.

Several cached entries can match one address after a partial fence, for
example a 4 KiB entry and a newer 2 MiB entry over it. Every lookup then
returns exactly one of them, chosen by a fixed priority, and never a mix of
their fields. Either translation was valid since the last covering fence.

Superpage replacement
~~~~~~~~~~~~~~~~~~~~~

The L2's 64-entry superpage array holds the 2 MiB, 1 GiB and 512 GiB entries.
A fill into it takes the entry that already holds its page in its context,
else the first invalid entry, else the first entry that has not been used
since the used marks last rolled over, where "first" is the lowest index. An
entry is marked used when a lookup hits it or a fill writes it. When the marks
of a cycle would leave every entry marked, all marks are cleared except those
made in that cycle. For example, after 64 fills into the empty array only the
last entry written is marked, so if the first ten pages filled are then looked
up, the next fill replaces the eleventh.

Epochs and retire tokens
------------------------

Every response, a fault included, carries an epoch tag, and the core returns
exactly one retire token for each response it received, a squashed access
included, on the token channel of the port that answered it. The tag of a
translation names the owner enclave of the data page and that enclave's epoch
at this instance. The tag of a fault names the requesting enclave and its
epoch. Epoch values are private to an instance and never compared across
instances.

The block counts, for every enclave, the accesses outstanding under its
current epoch and under older epochs. A response increments the counter that
its tag names, and a token decrements the current counter if its epoch is the
current one, and the previous counter otherwise. A token that would take a
counter below zero is dropped and sets the sticky error bit ERROR.UNDERFLOW.
Tokens on all three channels can arrive in one cycle.

A bump of enclave E increments E's epoch, adds E's current counter into its
previous counter and clears the current one. In the same cycle it clears
every TLB entry whose owner or requester is E at every level, clears the
stage-1 walk-cache entries of requester E and flushes the ownership cache.
The stage-1 walk cache holds pointers to table pages, so the host's entries
go too, and a table page handed away is never read again through a cached
pointer. No bump clears a G-stage walk-cache entry, because every host page
that such an entry yields is checked again when it is used. When E is not
the host, the bump also makes stale every walk and completion whose
requester is E. A stale walk finishes its outstanding read, installs nothing
and restarts from the root. An L2 hit on its way into an L1 when a bump takes
effect is dropped, and the request is looked up again, also when the answer
is held in the first-level TLB waiting for the response register. So is a
walk result that waits behind an older request of its page (see
`Responses`_). A host bump restarts no walk.

A bump does not take effect at once. It first waits until every walk result
whose checks have finished has been loaded into a response register, other
than one that waits behind an older request of its page, and
meanwhile no ownership check starts and none ends, except a check that was
already sent
again or was already in the checker's pipeline (see `Bump wait`_). Other work
goes on, and results already checked keep moving. A check still in progress
is not waited for. It is marked with the bumped enclave, and when it ends it
is discarded and sent again if what it read may predate a change that the
bump stands for, or dropped if the bump made its walk stale (see `Ownership
checks across a bump`_). So every translation given out after a bump was checked
against table entries that no later bump has made stale, and carries the tag
of the current epoch. A walk that ends in a fault while a bump waits is held
back until the bump has taken effect. How long the wait can last is given
under `Bump wait`_.

A walk of a non-host requester that a host bump leaves running may have
checked a host table page that has changed hands since. The translation it
returns still passes the check of its data page, which is made after the
last bump, so it never grants a page that the table denies to the requester
and never carries a foreign key index.

A bump into epoch 0 or epoch 128 waits until E's previous counter is zero.
Waiting only at the wrap is not enough, because after a wrap the previous
counter can still hold accesses of epoch 255, and 255 quick bumps later a
token of that epoch would be taken for the current one. Waiting at both
half-way points keeps every outstanding tag within 128 bumps of the current
epoch. Such a bump is parked for its enclave and does not hold up bumps of
other enclaves. When the counter drains it goes through the wait above and
takes effect. Retire tokens are registered on entry and applied one cycle
after they arrive.

A response is given to the core when it is loaded into the port's response
register, and its tag is the epoch current in that load cycle: for a hit
accepted in cycle t, the epoch in t, and for a missed request, the epoch in
the cycle in which its answer is loaded. The block counts the response in
the next cycle, when the core sees it, in the counter that its tag names
then. A bump of the tag's enclave in the load cycle therefore gives the
response the old epoch and counts it in the previous counter, with the other
accesses of the old epoch, and a bump in the count cycle moves the current
counter into the previous one before the count is added. The previous
counter of an enclave thus rises only in a cycle in which the enclave is
bumped, or in the cycle after, by the count of a response loaded in the bump
cycle.

An enclave reads as drained to the shootdown only when its previous counter
is zero, it is not bumped in this cycle, no response of it loaded in the
bump cycle is being counted in the cycle after, and no bump of it waits or
is parked. So a response loaded in the bump cycle and
not yet counted holds the shootdown back like a counted one, and a shootdown
never completes while such an access is on its way to the core. For example,
enclave 5's shootdown bump takes effect in cycle c while the load port loads
a hit on an enclave-5 page. The hit reaches the core in c+1 with the old
epoch, the previous counter reads 1 from c+2, and the shootdown's part at
this instance waits for that response's retire token.

Ownership checks across a bump
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A check is in progress from the cycle in which the instance's ownership
checker accepts it until it is answered. It reads a region descriptor and, for
a region with a page table, a word of page entries, each from the ownership
cache or from memory. Every check in progress carries a mark, the set of
enclaves bumped at this instance while it runs. A bump that takes effect
flushes the ownership cache and adds its enclave to the mark of every check in
progress. A table read in flight at that moment is marked too, and so is a
read whose data arrives in the bump's broadcast cycle. A marked read never
fills the cache and no later check merges onto it, but the checks already
waiting on it take its data. In a cycle with both a flush and a fill, the
flush wins. The mark of a check of a page-table page, stage 1 or G-stage,
leaves out the host, so a host bump never discards a table-page check.

When a marked check ends, it is dealt with as follows, in this order:

#. If its requester is an enclave in its mark (never the host), the bump has
   made the walk or completion stale, so the check is dropped. It answers at
   once with a denial that the walk ignores, and the walk restarts from the
   root with new checks.
#. If the entry that it used (the entry of a uniform descriptor, or the
   page's entry in a word of page entries) is owned by an enclave in its
   mark, or its requester is the host and the host is in its mark, the check
   is discarded.
#. If a bump marked it after it had read a descriptor that points to an
   array of page entries and before it had the word of page entries, the
   check is discarded whatever the entry names. A descriptor read in flight
   at the bump counts as read before it, and a word read in flight as not
   yet had. The monitor may reuse the array's page once the shootdown that
   followed the descriptor's change is done, so the word may no longer
   belong to the region.
#. Otherwise the check stands.

A discarded check answers nothing. It is sent again from the start through
the flushed cache, and the walk gets the answer of the check sent again. A
free entry, an invalid or reserved descriptor, a page at or beyond OWN_LIMIT,
a read answered with an error and a check made with checking disabled name
no enclave. A check that stands is right, because software follows every
change of an owned entry with a bump of the owner that the entry named before
the change (see `Ownership table`_). An entry that names no bumped enclave
has therefore not changed since it was read, or has changed only from free. A
check takes a descriptor or entry that names no enclave, and the table
descriptor through which it reached a free entry, only from a table read that
began after the check started. So every check that starts after a free entry
is given out sees the new entry, with or without a bump.

A check is discarded at most once. A check sent again is never marked,
because no bump takes effect while it is in progress (see `Bump wait`_), and
its answer always stands. A discarded check that is due to be sent while a
bump waits is held until that bump has taken effect, so all its reads follow
the bump and the bump does not wait for it. A write to the ownership
registers sends every check in flight back to the start (see `Monitor
registers`_). That is not a discard, and the check keeps its mark and its
single discard.

Seen from the ports, the answer of a walk's ownership check therefore comes
from the table as it stood at some cycle between the start of the check and
its answer. It never comes from an entry that names an enclave bumped at this
instance between the entry's read and the answer, nor for a requester bumped
in that time (the host excepted for table pages in both), nor from a word
read through a descriptor after a bump that came between the two reads. A
check that found an owner that was not bumped answers from that entry even
if the answer comes after the bump.

Bump wait
~~~~~~~~~

A bump from EPOCH_BUMP or from a shootdown's part is taken in one of three
ways. If a bump of the same enclave is already waiting or parked, the new one
joins it, so the epoch rises once for both. If the bump would take the epoch
into 0 or 128 while the previous counter is not zero, it is parked for its
enclave. Otherwise it enters a one-entry wait. From the cycle after it enters,
no ownership check starts and no check in its first pass takes another step,
so only the checks already in the checker's pipeline end, within three
cycles, and their results are waited for. It takes effect two cycles after
entering at the earliest, once every walk result checked earlier has been
loaded into a response register, other than one that waits behind an older
request of its page, and no check sent again is in progress.
Fences are carried out while a bump waits.

The wait depends on memory in one case only, a check sent again that is still
in progress. With S such checks in progress when the bump enters the wait
(at most eight, one per check slot of the ownership checker) and L the
longest read latency of the memory, from the cycle in which the block
presents the read address to the data (so any cycles with ARREADY low count
in L), the wait lasts at most the cycles below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - checks sent again, S
     - bump wait in cycles
   * - 0
     - 32
   * - 1 to 4
     - 3(L + 16) + 32
   * - 5 to 8
     - (2 + ⌈S / 2⌉)(L + 16) + 32

The 32 cycles cover the results checked before the wait on their way to the
core. The checker's pipeline ends its last first-pass check within three
cycles of the hold. Completion slots hand results to the miss queue one a
cycle, resting only in bump and invalidation cycles, and the miss queue
forwards each to its L1 slots in the next cycle, whether or not its L2 fill
has found a RAM port (a fill still waiting when the bump takes effect is
dropped). Each L1 port then answers its slots one a cycle. Eight results with
a rest cycle between each, and eight answers on one data port, fit in 32
cycles.

A table read takes at most L + 16 cycles from the check's miss to its data
reaching the check, and a check sent again needs at most two. The four table
reads in flight when the wait begins end within L + 16 cycles, and no check
in its first pass starts a read during the wait. After that, up to four
checks sent again each have a read slot free, and more of them share the
four, issuing their 2S reads in at most ⌈2S / 4⌉ + 1 more rounds. The four
walkers hold at most four reads, so a table read never waits for a read ID.
At a 40-cycle memory one check sent again gives a bound of 200 cycles.

The wait runs from the cycle in which the bump enters it to its broadcast
cycle. At the monitor port, an EPOCH_BUMP write that finds no bump waiting or
parked ahead of it therefore completes with at most the bump wait plus two
wait states.

A check is sent again only when a bump discards it, and it is waited for only
by a bump that enters the wait before it has finished. So the wait for memory
needs two bumps within the time of one check, the first of them discarding
it by its entry or its descriptor (a check dropped for its requester is not
sent again). A write to the ownership
registers during the wait restarts the checks in flight, and the bound then
counts from that write. Bumps queued behind the first keep checks out, so
each takes effect two or three cycles after the one before. A parked bump
enters the wait once its previous counter reads zero, ahead of new bumps and
lowest enclave first.

Take a 40-cycle memory and an empty ownership cache. In cycle 0 the
completion slot of a walk of enclave 7 at instance 1 starts the check of its
data page, a page that enclave 5 shares with enclave 7 in shared-read, with
its entry in a word of page entries. In cycle 1 the monitor, having made the
page private to enclave 5, writes SHOOTDOWN enc=5 at instance 0, and the last
access of enclave 5 outstanding at instance 1 retires in cycle 6. The command
reaches instance 1 a few cycles after the write, and the bump there enters the
wait with no checked result on its way and no check sent again, so it takes
effect two cycles later, adds enclave 5 to the check's mark and moves the
counter. Instance 1 acknowledges once its previous counter reads zero. DONE
reads 1 within 48 cycles of the write, and when the access retires after that
bump, within 8 cycles of its token. The check still needs its descriptor and
its word, about two reads of L + 16 cycles. The bump came between its
descriptor read, which was in flight, and its word, so when the check ends
near cycle 100 it is discarded, whatever the word names, and sent again.
Near cycle 200 the walk ends with the entry as the monitor rewrote it, here a
denial of enclave 7 (or, had the page been given to enclave 7, a translation
with its new key index). Had the walk been enclave 5's own, the check would
have been dropped at its end and the walk restarted from the root. A second
bump at instance 1 between cycles 100 and 200 waits for the check sent
again, up to 200 cycles.

EPOCH_BUMP holds ``apb_pready_o`` low until the bump that serves it takes
effect, and completes in that bump's broadcast cycle, so a translation
accepted in the next cycle already sees it. That bump may be one that a
shootdown's part started for the same enclave. EPOCH_VALUE shows the old epoch
and counters until the bump takes effect.

A write to EPOCH_BUMP whose bump is parked is not held. The old accesses that
a parked bump waits for can include younger accesses on the monitor's own
core, which cannot retire before the write completes, so holding it could
deadlock that core. The write completes in the cycle after its bump is taken
and parked, which is two wait states when no shootdown part at the instance is
waiting to bump. If the enclave already has a parked bump, the write completes
in its first access cycle and that bump serves it, so the epoch rises once for
both.
The bump takes effect later, as described above. Until then EPOCH_VALUE shows
the old epoch with its parked bit set, and the bit clears when the bump leaves
the park and enters the wait. A SHOOTDOWN of the enclave written after the
write completes is not done before the parked bump has taken effect, because
its part at this instance is served by the parked bump or by a later one.

For example, take enclave 5 at epoch 127 with one access of epoch 126
outstanding on the monitor's core. EPOCH_BUMP enc=5 completes with two wait
states, and EPOCH_VALUE then reads epoch 127, previous counter 1 and the
parked bit set. A second EPOCH_BUMP enc=5 completes without wait states and
changes nothing, and an EPOCH_BUMP of enclave 6 is held only for its own bump
wait. Once the access retires, the parked bit reads 0 and, within the bump
wait, the epoch of enclave 5 becomes 128.

A shootdown's part acknowledges once its bump has taken effect and the
enclave's previous counter has then read zero with no bump of the enclave
waiting or parked at the instance. Meanwhile SD_STATUS reads busy with done
and timeout clear, and the timeout keeps counting, so SD_TIMEOUT must exceed
the wait plus the time that old accesses take to retire. Checks in progress
do not hold the part back, so the shootdown targets hold with checks in
progress at any instance, except that a bump which finds a check sent again
adds up to the bump wait above (see `Targets`_).

Each EPOCH_BUMP of the enclave written while a part waits holds that part
until its own bump has taken effect, so a stream of them delays DONE for as
long as it lasts and never hangs it. Once the last of them has completed,
DONE reads 1 within 48 cycles of that completion, or within 8 cycles of the
last retire token that the shootdown waited for if that comes later, plus
the bump wait of any check sent again.

Fences
------

The fence port takes one request a cycle. The block carries fences out in
order, one at a time, and pulses ``core_fence_done_o`` once for each, in
request order.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - ``kind``
     - effect
   * - 0 ``SFENCE_VMA``, 3 ``SINVAL_VMA``
     - with ``virt`` clear, the stage-1 translations of V=0. With ``virt``
       set (sfence.vma in VS mode), the VS-stage translations of VMID
       ``vmid``. ``addr_valid`` limits it to ``addr``, ``id_valid`` to the
       non-global entries of ASID ``id``.
   * - 1 ``HFENCE_VVMA``, 4 ``HINVAL_VVMA``
     - the VS-stage translations of VMID ``vmid``, with the same address and
       ASID operands
   * - 2 ``HFENCE_GVMA``, 5 ``HINVAL_GVMA``
     - every translation with V set, of VMID ``id`` when ``id_valid`` is set,
       else of every VMID. The address operand (a guest physical address) is
       ignored, and the whole VMID is cleared.
   * - 6 ``W_INVAL`` (sfence.w.inval)
     - nothing to invalidate, done in order
   * - 7 ``INVAL_IR`` (sfence.inval.ir)
     - done once every earlier invalidation is done

A fence makes stale the walks and completions in flight whose context it
covers by its kind, ASID, VMID and V, with the address ignored, and clears
walk-cache entries by the same rule. An L2 hit on its way into an L1, or held
there for its response cycle, is dropped by a fence that covers its context
and is then looked up again. Walks of other contexts run
on, so a stream of fences for other address spaces cannot keep a walk from
finishing. A walk that a fence makes stale restarts and answers its misses
from the new walk.

An address fence clears every entry whose stage-1 leaf covers the address, so
the 4 KiB fragments of a 2 MiB leaf all go with a fence of any address in the
leaf. A fence is done only when no TLB level and no walk cache can return an
entry that it covers, and when no walk or refill that began before it can
still install one. The block may clear more than a fence asks for, never less.
Bumps take priority over fence work but never reorder fences.

Context CSRs
------------

The core writes its copies with ``core_csr_valid_i`` and ``csr_write_t``.

.. list-table::
   :header-rows: 1
   :widths: 10 18 72

   * - select
     - CSR
     - fields taken
   * - 0
     - satp
     - MODE (0 Bare, 8 Sv39, 9 Sv48), ASID, PPN
   * - 1
     - vsatp
     - as satp
   * - 2
     - hgatp
     - MODE (0 Bare, 8 Sv39x4, 9 Sv48x4), VMID, PPN
   * - 3
     - mstatus
     - SUM (bit 18), MXR (bit 19)
   * - 4
     - vsstatus
     - SUM (bit 18), MXR (bit 19)
   * - 5
     - menvcfg
     - PBMTE (bit 62)
   * - 6
     - henvcfg
     - PBMTE (bit 62), in effect only while menvcfg.PBMTE is set
   * - 7
     - enclave context
     - enclave ID in bits 5:0, 0 for the host

A satp or vsatp write with another MODE is ignored whole. The hgatp fields
are WARL in the usual way, so a write with another MODE keeps the old mode and
writes VMID and PPN, and PPN[1:0] always read as zero.
``core_enclave_o`` drives the enclave ID in force. Writing a CSR invalidates
nothing, as in the privileged architecture, and software fences as usual.

Monitor registers
-----------------

The APB4 completer has 32-bit registers at word offsets. ``pstrb`` and
``pprot`` are ignored and every write writes the whole register. Every access
completes in its access phase without wait states, except a write to
EPOCH_BUMP, which holds ``apb_pready_o`` low until its bump takes effect or
is parked (see Bump wait). An access to an unmapped offset, a write to a
read-only register and a refused SHOOTDOWN answer PSLVERR and change nothing.
A read returns a register as it stood in the read's setup cycle, and a read
of a write-only register returns zero without an error. Every register but
ID, NODE and SD_TIMEOUT resets to zero.

.. list-table::
   :header-rows: 1
   :widths: 9 17 8 66

   * - offset
     - register
     - access
     - fields
   * - 0x000
     - ID
     - RO
     - 0x50474F01
   * - 0x004
     - NODE
     - RO
     - [1:0] node ID, [11:8] instances on the ring
   * - 0x010
     - OWN_BASE_LO
     - RW
     - [31:3] ownership table base, PA[31:3]
   * - 0x014
     - OWN_BASE_HI
     - RW
     - [7:0] PA[39:32] of the base
   * - 0x018
     - OWN_LIMIT
     - RW
     - [18:0] number of 2 MiB regions that the table covers
   * - 0x01C
     - OWN_CTRL
     - RW
     - [0] ownership checking enabled
   * - 0x020
     - EPOCH_BUMP
     - WO
     - [5:0] enclave to bump at this instance. The bump takes effect in the
       cycle in which the write completes, unless it is parked, so a request
       accepted in the next cycle sees it.
   * - 0x024
     - EPOCH_SELECT
     - RW
     - [5:0] enclave shown in EPOCH_VALUE
   * - 0x028
     - EPOCH_VALUE
     - RO
     - [7:0] epoch, [15:8] current counter, [23:16] previous counter, [24]
       a bump of the enclave is parked
   * - 0x030
     - SHOOTDOWN
     - WO
     - [5:0] enclave, [8] scope all instances (1) or this one (0)
   * - 0x034
     - SD_STATUS
     - RO
     - [0] busy, [1] done, [2] timeout
   * - 0x038
     - SD_TIMEOUT
     - RW
     - shootdown timeout in cycles, 0 never, reset 0x00010000
   * - 0x040
     - LOG_BASE_LO
     - RW
     - [31:5] log ring base, PA[31:5]
   * - 0x044
     - LOG_BASE_HI
     - RW
     - [7:0] PA[39:32] of the log base
   * - 0x048
     - LOG_SIZE
     - RW
     - [15:0] records in the ring, 0 disables the log
   * - 0x04C
     - LOG_HEAD
     - RO
     - [15:0] index of the next record that the block writes
   * - 0x050
     - LOG_TAIL
     - RW
     - [15:0] index of the next record that software reads
   * - 0x054
     - LOG_OVERFLOW
     - RO
     - [15:0] records dropped because the ring was full
   * - 0x060
     - IRQ_STATUS
     - RW1C
     - [0] log not empty (follows head and tail, ignores writes), [1] log
       write error, [2] counter underflow, [3] shootdown done, [4] shootdown
       timeout
   * - 0x064
     - IRQ_ENABLE
     - RW
     - enables of the IRQ_STATUS bits
   * - 0x068
     - ERROR
     - RW1C
     - [0] counter underflow, [1] log write error

The parked bit sits in EPOCH_VALUE rather than SD_STATUS because bumps are
parked per enclave, and there it is read in one access with the epoch and the
previous counter that the bump waits on.

Bits 1 to 4 of IRQ_STATUS and both ERROR bits are set on the rising edge of
their event. A log write answered with an error sets IRQ_STATUS[1] and
ERROR[1] in the third cycle after its write response is taken. ``irq_o`` is
registered and is high from the cycle after any enabled IRQ_STATUS bit is
set. A write to OWN_BASE_LO, OWN_BASE_HI, OWN_LIMIT
or OWN_CTRL flushes the ownership cache and makes every ownership read and
check in flight stale.

SHOOTDOWN starts a shootdown of the enclave. It is refused while a shootdown
started at this instance is busy, and also until the cycle after this
instance's reset announcement has come back around the ring. SD_STATUS.busy
is set from the accepted write until done or timeout. SD_STATUS.done reads 1
in the cycle after this instance's own part and an acknowledgment from every
other instance are in. SD_STATUS.timeout reads 1 in the cycle after
SD_TIMEOUT cycles have passed since the accepted write, except that it is
held off while the instance's own command is still travelling the ring. Both
stay set until the next SHOOTDOWN is accepted.

Ownership table
---------------

The table has two levels in memory. Region descriptors are 64-bit words at
OWN_BASE + PA[39:21] x 8, one for each 2 MiB region below OWN_LIMIT. Pages of
regions at or beyond the limit are free.

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - descriptor [1:0]
     - kind
     - content
   * - 0
     - invalid
     - every page of the region is free
   * - 1
     - uniform
     - bits [31:16] hold one page entry for all 512 pages
   * - 2
     - table
     - bits [39:12] hold PA[39:12] of an array of 512 16-bit page entries.
       The entry of page i is at array + 2i, four to a 64-bit word.
   * - 3
     - reserved
     - every page of the region is free

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - page entry bits
     - field
   * - 15
     - owned (0: the page is free)
   * - 14:9
     - owner enclave, 0 the host
   * - 8:7
     - state: 0 private, 1 shared-read, 2 shared-write, 3 reserved
   * - 6
     - reserved, zero
   * - 5:0
     - key index

Table reads use key index 0. A read answered with an error denies the page.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - page state
     - requester is the owner
     - requester is another enclave or the host
   * - free
     - denied
     - denied
   * - private
     - read, write, execute
     - denied
   * - shared-read
     - read, write, execute
     - read
   * - shared-write
     - read, write, execute
     - read, write
   * - reserved
     - read, write, execute
     - denied

A stage-1 page-table page must be owned by the requesting enclave and a
G-stage page-table page by the host, in any state but reserved. A table page
is checked before it is read, and the PTE read carries the table page's key
index. After reset checking is disabled, and every page then reads as
private to the host with key 0, so only the host translates.

Software changes an entry in memory, then issues SHOOTDOWN for the enclave.
A change that takes rights away also bumps the previous owner, the host
included. The checks in progress rely on this (see `Ownership checks across a
bump`_): every change of an owned entry, its state and key index included,
must be followed at every instance by a bump of the owner that the entry
named before the change, and only an entry that was free may be given out
without one. A page that held an array of page entries may be used again, as
the array of another region or otherwise, only once the SHOOTDOWN that
followed the change of the descriptor that pointed to it has read DONE.

Violation log
-------------

Every ownership denial answered to the core writes a 32-byte record to the
log ring in memory, at LOG_BASE + LOG_HEAD x 32, as one four-beat burst, and
LOG_HEAD then advances modulo LOG_SIZE. When LOG_HEAD + 1 equals LOG_TAIL the
ring is full, the record is dropped and LOG_OVERFLOW increments, stopping at
0xFFFF. The ring therefore holds at most LOG_SIZE - 1 records. Records wait in
a four-record queue, fetch before load before store when they arrive
together, and a record that finds the queue full is dropped and counted too.
The head advances when the write response returns. A write answered with an
error sets ERROR.LOG_WRITE and the head still advances. With LOG_SIZE 0
records are discarded and not counted.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - word
     - content
   * - 0
     - [5:0] requester enclave, [13:8] owner enclave, [16] owned,
       [18:17] state, [21:20] access type, [22] page-table page,
       [23] G-stage table, [25:24] node ID, other bits zero
   * - 1
     - virtual address
   * - 2
     - guest physical address, by kind of denial (see below)
   * - 3
     - physical address of the denied page

Words 1 to 3 hold whole byte addresses. Word 3 is the physical address of
the access for a data page, and the table page's address (bits 11:0 zero) for
a page-table page. Word 2 depends on which page was denied. With V clear,
guest physical addresses are physical addresses.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - denied page
     - word 2
   * - data page
     - guest physical address of the access
   * - stage-1 page-table page
     - guest physical address of the PTE that was about to be read (the
       table page's address plus the PTE's offset)
   * - G-stage page-table page, on the way to a stage-1 table page
     - guest physical address of the stage-1 PTE being translated
   * - G-stage page-table page, on the final translation
     - guest physical address of the access

Memory interface
----------------

Every read is a single 64-bit beat (ARLEN 0, ARSIZE 3, ARBURST INCR) with the
key index on ARUSER. PTE and ownership-table reads share a pool of eight read
IDs, so up to eight reads are outstanding, each ID carries one read at a time,
and responses may return in any order across IDs. RREADY is low in reset and
in the first cycle after it, and high from then on. Every response is
consumed exactly once. A read answered with SLVERR or DECERR is an access
fault for a PTE and a denial for an ownership-table word.

Log records are written as one four-beat INCR burst of 64-bit beats with all
strobes set and AWUSER 0, with one burst outstanding. A write answered with an
error sets the sticky error bit and the interrupt status. On both address
channels AxLOCK and AxQOS are 0, AxCACHE is 0010b (normal, non-cacheable,
non-bufferable) and AxPROT is 001b (privileged, secure, data). While the
instance is in reset it drives no valid and no ready, and the interconnect
drops its reads in flight. The interconnect also ends a log write in flight.
It completes the burst, with WSTRB clear on any beat that the instance had
not sent, and returns no write response to the instance after its reset.
The instance keeps no state of the write across the reset, so a response
left over from before it would be taken by the next record.

Shootdown ring
--------------

Each instance sends one ``ring_msg_t`` a cycle to its successor and receives
one from its predecessor, with no backpressure. Each instance's ``ring_o``
drives its successor's ``ring_i`` with no register between them, so a
message moves one instance a cycle and a command comes home ``RING_NODES``
cycles after it is sent. A command not home by then counts as lost, and the
shootdown ends by its timeout.

.. list-table::
   :header-rows: 1
   :widths: 20 15 65

   * - field
     - width
     - meaning
   * - ``kind``
     - 2
     - 0 empty slot, 1 command, 2 acknowledgment, 3 announcement
   * - ``initiator``
     - 2
     - node that started the shootdown or sent the announcement
   * - ``responder``
     - 2
     - node that sends the acknowledgment
   * - ``seq``
     - 4
     - sequence number of the initiator's shootdown
   * - ``enclave``
     - 6
     - enclave to bump

A node ignores the fields that a message's kind does not use.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - kind
     - fields used
   * - 1 command
     - initiator, sequence number, enclave
   * - 2 acknowledgment
     - initiator, responder, sequence number
   * - 3 announcement
     - initiator (the announcing node)

A node registers its ring input. In every cycle it either consumes the
message (an acknowledgment addressed to it, or its own command or announcement
coming home) or forwards it unchanged, and it inserts a message of its own
only into an empty slot. Every node keeps one pending command per initiator,
and a new command from that initiator replaces the old one. Nothing is dropped
while every node is out of reset, because each node waits to send only its own
command, its announcement and one acknowledgment per initiator.

A SHOOTDOWN with scope all sends a command around the ring. At every node that
it reaches, the initiator included, the command bumps the enclave, waits until
that enclave's previous counter is zero and then sends an acknowledgment to
the initiator. The initiator ignores an acknowledgment that does not carry its
current sequence number, and also one that arrives before its own command has
come home. A real acknowledgment always follows the command around the ring,
so one that arrives earlier is left over from an older shootdown with the
same sequence number, after timeouts or a reset. For the same reason the
timeout does not expire while the command is still travelling. A SHOOTDOWN
with scope local does the same at this instance alone. EPOCH_BUMP only bumps.

A node leaving reset sends an announcement, and every node that sees it drops
that initiator's pending command and acknowledgment. The node initiates
nothing until one copy of its announcement has come back, and it sends the
announcement again every 64 cycles until one does. This covers a node released
from reset while its neighbours are still in reset, where the first copy is
lost.

``ring_quiesce_i`` must be asserted at least two cycles before the
instance's reset is asserted and held until then. While it is high the node
drives an empty ring output and inserts nothing, so an asynchronous reset
cannot corrupt a message that a running neighbour is capturing.

Requests that meet
------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - case
     - outcome
   * - a load and a store to one page in one cycle
     - both are looked up in that cycle, each against its own access type. If
       both miss, the later slot waits on the earlier one and both are
       answered from one walk.
   * - a bump and a lookup in one cycle
     - a hit is loaded with the epoch tag read in that cycle, answered in
       the next and counted under the previous epoch. An L2 answer arriving
       in that cycle is dropped and the request is looked up again. No walk
       result can arrive in that cycle, because the bump waits until every
       checked result has reached its first-level TLB.
   * - a bump, an invalidation, a context CSR write or a reset in the cycle
       in which a response is loaded
     - as the table under `Responses`_ gives
   * - a bump of the tag's enclave in the cycle after a response is loaded
     - the response is counted after the bump's counter move, in the
       previous counter
   * - a token and a bump in one cycle
     - the token is applied after the bump's counter move, so a token of the
       old epoch decrements the previous counter
   * - a fence with misses and walks in flight
     - the walks whose context the fence covers become stale, install
       nothing and restart, and their misses are answered from the restarted
       walk. Walks of other contexts run on. The fence is done once the
       arrays are clear.
   * - a bump with walks in flight
     - the bump waits for the checked results only. The ownership checks in
       progress are marked and judged when they end (see `Ownership checks
       across a bump`_). Walks whose requester is the bumped enclave (never
       the host) restart, and their checks are dropped. Walks of other
       requesters run on.
   * - two bumps within one ownership check
     - if the first bump discards the check when it ends, the check is sent
       again, and a second bump that comes while the check sent again is in
       progress waits for it. If the check is still in its first pass when
       the second bump takes effect, it is marked with both enclaves,
       neither bump waits for it, and it is discarded at its end if either
       enclave discards it.
   * - a bump that must wait for the wrap, and a bump of another enclave
     - the first is parked until its previous counter drains, and the second
       takes effect meanwhile
   * - an EPOCH_BUMP of an enclave whose bump is parked
     - the write completes in its first access cycle, and the parked bump
       serves it when it takes effect
   * - two shootdowns crossing on the ring
     - both complete. At every node each shootdown is served by a bump of
       the enclave taken after it arrived. When both wait at a node at the
       same time, one bump serves both, as in the ring-and-epoch model, so
       the epoch rises by one or two. Bumps of one enclave add their
       counters, so neither shootdown completes while an access of an old
       epoch is outstanding.
   * - a SHOOTDOWN written while one is busy
     - refused with PSLVERR, the running one is unaffected
   * - a context CSR write with misses queued
     - the queued misses keep the context of their own requests
   * - a context CSR write in the address, compare or answer cycle of an L2
       lookup
     - no effect on the lookup or its answer. A request accepted in the
       cycle after the write misses in its first-level TLB, the arriving
       entry included, when the write changed the enclave ID or the MODE,
       ASID or VMID of satp, vsatp or hgatp. Other writes leave hits as they
       were.
   * - a bump, or an invalidation that covers the request's context, in the
       address, compare or answer cycle of an L2 lookup
     - the lookup is made again after the event, and its answer is valid
       after the event
   * - an invalidation that does not cover the request's context, in any
       cycle of an L2 lookup
     - no effect on the lookup
   * - an L2 lookup while a fence's probe or sweep runs
     - the lookup does not hit an entry that the fence covers
   * - an L2 fill and an L2 lookup of the same set or superpage entry within
       a few cycles, the fill replacing another page
     - the lookup returns the old entry, the new one, or misses and is
       walked again. Its answer never joins fields of two entries, so the
       physical address, key index and epoch tag (with the owner) are those
       of one translation that was valid since the last covering fence.
       A 4 KiB or 64 KiB page whose lookup starts in the cycle after its
       fill's write misses and is walked again (see the design notes'
       The SRAM side).
   * - a bump, or an invalidation that covers the lookup's context (a flush
       included), in the address, compare or answer cycle of an L2 lookup
       that would hit the cleared entry, or the earliest L2 lookup after
       reset
     - the lookup does not hit the cleared entry, and a lookup after reset
       finds the L2 empty. A flush that does not cover the lookup's context
       can leave it a hit or a miss.
   * - a bump or a covering invalidation while a missed request's answer
       waits for the response register
     - the answer is dropped and the request is looked up again
   * - a reset in the address, compare or answer cycle of an L2 lookup
     - the request is lost with the core's own reset and never answered
   * - the fetch, load and store ports missing in one cycle
     - up to two L2 lookups start a cycle, and every miss that hits in the
       L2 refills by the end of t+4 and is answered by t+5, except in the
       cases that `Targets`_ lists
   * - two answers of one port in one cycle
     - one is loaded into the response register, the other in the next
       cycle, and ``ready`` is low in both cycles
   * - a miss while refused misses wait
     - refused too, even when a place in the L2 is free, and served after
       them
   * - two walks for one page and context
     - the second joins the first, and one walk answers both
   * - an ownership-register write during a walk
     - the walk's checks in flight become stale and are sent again

Targets
-------

These are the specification's targets. ``make test`` measures the first
five as stated, and ``make synth`` times the full design at the slow corner
before layout.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - target
     - measurement
   * - L1 hit
     - a request accepted in cycle t answers in t+1, with a load and a store
       accepted every cycle back to back
   * - L2 hit
     - an L1 miss in cycle t refills the L1 by the end of t+4, so a request
       of that page accepted in t+5 hits, for 4 KiB, 64 KiB and superpage
       entries, also while the miss queue is full, when one port misses in
       consecutive cycles, and when the fetch, load and store ports miss in
       the same cycle. A lone miss refills in t+3. The answer is loaded in
       the refill cycle and reaches the core in the next, or later when an
       older L2 hit of the same port has the same answer cycle or an older
       request of the port waiting on the same page is not yet answered. The
       L2 starts at most two lookups and two probes a cycle, and one probe
       in a cycle that it holds for a fill or sweep step, so the target
       holds while the misses of any k consecutive cycles need no more
       lookups and probes than the L2 can start in the k+1 cycles after the
       first of them. The cases beyond
       that miss this target and stand on the known-issues list with their
       figures: three misses of one cycle that need five or six probes (the
       last refills in t+5), misses in consecutive cycles beyond two lookups
       and two probes a cycle (fetch, load and store with four probes in t
       and three in t+1, where one lookup of t+1 refills in t+6, or one
       probe on each port in t, t+1 and t+2, where one lookup of t+2
       refills in t+7), and a hold in t+1 or t+2 while the misses of t need
       four or more probes (refill in t+5, or t+6 with five or six
       probes).
   * - walk throughput
     - against a memory that answers each read 40 cycles after its address
       handshake, independent L2 misses sustain at least one refill every 16
       cycles in Sv39, Sv48, Sv39 over Sv39x4 and Sv48 over Sv48x4, with the
       levels above the stage-1 leaf and the G-stage translation of each leaf
       page hitting in the walk caches and the ownership words not cached
   * - idle shootdown
     - four instances, nothing outstanding: DONE within 48 cycles of the APB
       write to SHOOTDOWN, an epoch wrap included, also with walks and
       ownership checks in progress at every instance. The one exception is
       a bump that finds a check that an earlier bump already sent again,
       which adds up to the bump wait and is measured on its own.
   * - shootdown with traffic
     - DONE within 8 cycles of the last retire token that it waited for, also
       with ownership checks in progress, with the same exception
   * - clock
     - 80 MHz at the slow corner
