Protocol models
===============

The Murphi models in ``model/`` are run with rumur by ``make model``, outside
CI. Each model's C output is compiled with ``-O2 -mcx16``, and a run must end
within five minutes.

Epoch pipeline
--------------

The epoch pipeline model follows one node cycle by cycle, with one rule per
clock edge. Its state is the epoch unit of one enclave (epoch, current and
previous counters, the registered bump broadcast and the flag for a bump in
the previous cycle), two L1 ports with their response registers, one TLB
entry, one miss slot with its L2 lookup or walk and the ownership check of
the walk's data page, the accesses held by the core, and the bump requester
of the ring node. Port 0 can miss and then waits in the slot, and port 1 only
hits. In every cycle the model chooses freely which ports take a request,
whether an L2 hit arrives, whether the walk reaches its check or the check
ends, whether a finished slot answers, whether a bump or a shootdown's bump is
requested, and which accesses retire on the three token channels.

A waiting bump holds off ownership checks, so a walk that reaches its data
page while a bump is requested or in its broadcast cycle waits in the slot,
and a check in its first pass takes no step meanwhile. A check waits for
memory, then passes the checker's pipeline, where it ends or goes back for
another read, and a check that entered the pipeline before the bump was
requested may end during the wait. The bump is taken once the pipeline is
empty, no checked result is still in the slot on its way to the core and no
check that was sent again is in progress. A check in its first pass is not
waited for. The bump's broadcast marks it, and when it ends it is dealt with
by the rules of the specification. The walk is chosen to be E's own or that
of another requester on a page that E shares, and the check's entry to name E
or another owner. A marked check of E's own walk is dropped and the walk
restarts. One whose entry names E is discarded and sent again once, after
the bump that waits, if any, has taken effect. One whose entry names another
owner stands, and its translation, counted under that owner, leaves the
model. A result from an L2 hit is not checked, so it does not hold up a bump,
and one that has not left when the bump takes effect is looked up again. A bump into epoch 0 or
128 with old accesses outstanding waits as before. With one enclave this is
the same as the parked bump of the design, and other enclaves' bumps passing a
parked one are checked by the epoch proof instead (see Formal proofs).

Ghost fields tell the model what is old. An access, response or slot answer
is fresh until a bump passes it, and everything in flight at the end of a
shootdown's broadcast cycle is doomed. The model checks the following:

- every access at the core is held by the counter that its tag names, and the
  tag equals the current epoch exactly when the access is fresh
- a response's tag is the epoch as it stood in the cycle the entry was read
- no token takes a counter below zero, and the core never holds more accesses
  than the outstanding limit allows
- a walk that a bump met never starts its check or installs, no check that
  ran across a shootdown's bump is answered unless it was sent again after
  that bump, and no entry from before a shootdown's bump survives it
- a bump never takes effect while a checked result has not yet been given to
  the core
- a waiting bump is held up for at most one cycle by anything but a checked
  result, a check sent again or its previous counter, so it never waits for a
  check in its first pass that is waiting for memory
- once the ring node has seen prev-zero after a shootdown's bump, nothing
  doomed is left at the core, in a response register or in the slot
- every shootdown can still complete from every reachable state

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - constant
     - model
     - design
   * - epoch modulus
     - 4
     - 256
   * - outstanding limit
     - 2
     - 235
   * - accesses the core can hold
     - 5
     - 255
   * - enclaves
     - 1
     - 64

Results
~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 44 14 14 28

   * - run
     - states
     - time
     - result
   * - as committed
     - 11,300
     - 122 s
     - no error
   * - a bump marks no check, so none is discarded
     - 1,364
     - 22 s
     - a check from before the bump is answered
   * - a bump does not wait for a check sent again
     - 8,107
     - 58 s
     - a check from before the bump is answered
   * - a bump waits for every check in progress, as before
     - 375
     - 5 s
     - a bump waits for an ownership read
   * - a check in its first pass may step while a bump waits
     - 948
     - 15 s
     - old-epoch translation or access at shootdown done
   * - bump ready ignores the checker's pipeline
     - 768
     - 11 s
     - bump takes effect before a checked result reaches the core
   * - bump ready ignores the checked result in the slot
     - 1,364
     - 20 s
     - bump takes effect before a checked result reaches the core
   * - no hold on new checks while a bump waits
     - 11,894
     - 99 s
     - no error
   * - wait bound of 0 cycles instead of 1
     - 296
     - 6 s
     - a bump waits for an ownership read
   * - epoch modulus 8
     - 24,322
     - 18 s
     - no error
   * - outstanding limit 4
     - 14,438
     - 60 s
     - no error
   * - only a bump into epoch 0 waits
     - 3,047
     - 1 s
     - tag aliases the current epoch
   * - prev-zero not held low in a broadcast cycle
     - 212
     - under 1 s
     - old access outstanding at done
   * - prev-zero not held low with a capture into previous
     - 291
     - under 1 s
     - old access outstanding at done
   * - L2 answer installed in a bump cycle
     - 151
     - under 1 s
     - old access outstanding at done
   * - finished slot answer kept across a bump
     - 304
     - under 1 s
     - tag aliases the current epoch

``make model`` runs the first row. The other rows were run by hand on copies
of the model with one constant or one line changed, to see that each rule is
needed and that the checks can fail, and no make target repeats them. The
constants MARK_CHECKS, WAIT_FOR_RESENT, WAIT_FOR_CHECKS and WAIT_BOUND give
the second, third, fourth and last of the rows on the bump wait. The rows on
the bump wait were run on the model as committed, on one thread each, and the
rows from epoch modulus 8 down on the model before the bump wait and the
check were added, and have not been repeated since. A failing run stops at
its first error, so its state count varies with thread timing. In the row
without the wait for a check sent again, the check sent again misses in the
pipeline, waits for memory while the bump takes effect and is then answered
from data that the shootdown's bump has made old.

Holding new checks off during the wait is not needed in the model, because a
check started then cannot step before the bump takes effect and is marked by
it. The design holds both, since its checker would answer a new check from
the cache within three cycles, and in the model both rules come to the same.

The model leaves out the ownership cache, table reads and their merges,
descriptors and ownership-register writes, so the marked reads, the flush
that wins over a fill in a broadcast cycle and the discard of a check that
read a descriptor before a bump and its word after it are not in it. The
ownership proof covers them (see Formal proofs).

What the model found
~~~~~~~~~~~~~~~~~~~~

The wrap rule as first written (only a bump into epoch 0 waits for an empty
previous counter) is not enough. After a wrap, the previous counter holds the
accesses of epoch 255. Nothing stops the next 255 bumps, so the epoch can come
back to 255 while such an access is still outstanding. Its token then
decrements the current counter, and the previous counter never drains. With
an epoch modulus of 4 the counterexample is 15 cycles long. The fix is that a
bump into epoch 0 and a bump into epoch 128 both wait until the previous
counter is zero. Every tag held in the previous counter is then less than 128
epochs behind the current one. The ring-and-epoch model uses the same rule.
The ring node's testbench brings the case back at full size in sdn:
wrap_bump_parks, where a bump into epoch 128 with an access of epoch 127
outstanding must park until that access retires.

Decisions
~~~~~~~~~

- A bump is taken in one cycle and broadcast from a register in the next, and
  the epoch and counters change at the end of the broadcast cycle. The bump
  ready is low in a broadcast cycle, so one bump is taken at most every two
  cycles.
- prev-zero reads 0 for the enclave in its broadcast cycle, because the
  current counter has not yet moved into the previous one. The ring node may
  therefore look at prev-zero from the cycle after the bump is taken.
- In a cycle with a bump, the counter move comes first, then the tokens, each
  to the counter that its tag names after the bump, then the captures. A
  token is checked against the counter after the move and before this
  cycle's captures, because the core cannot retire an access in the cycle
  that it is answered. When several tokens of one counter exceed it, the
  excess is dropped and one underflow is reported.
- A capture and a token never name the same access in one cycle.
- ``pgo_epoch`` registers the tokens where they enter and applies each one in
  the next cycle, to keep the tag compare off the input path. The model
  applies a token in the cycle that it is sent, which covers the design,
  because the core in the model may retire an access in any later cycle.
- A bump waits for a check sent again rather than marking it a second time,
  so a check is discarded at most once and a stream of bumps cannot keep it
  from ending. The wait needs two bumps within one check, and the
  specification bounds it in cycles of memory latency.
- A discarded check is sent again at once when no bump waits. When one does,
  the check stays back until that bump has taken effect, so that the bump does
  not wait for it.
- A check of a walk that the bump made stale is dropped rather than sent
  again, since the walk restarts from the root anyway.
- The outstanding limit compares the counters alone. Up to two responses
  being counted and two requests taken in the same cycle can still be added,
  which sets the model's core capacity at the limit plus three. In the
  design the same margin is 20.

Ring and epochs
---------------

The ring model follows three nodes on a one-way ring, one rule per clock
edge, with nodes 0 and 1 able to initiate and one enclave. Between two edges
any number of other rules can fire: a translation or a retire token at node 0
or node 2 (one access outstanding at each at most), a walk starting or ending
at node 2 (with its one TLB entry of the enclave), EPOCH_BUMP at node 0,
SHOOTDOWN at an initiator, the timeout, and a node's reset or release. Writes,
translations and resets come from per-run budgets, and a run that has spent
them all starts again. A reset takes the node's core with it, so its accesses
disappear, and while in reset the node loses whatever reaches it and sends
nothing.

Each node registers its ring input and either consumes the message or
forwards it, and inserts its own messages only into an empty slot: its
announcement first, then acknowledgments in initiator order, then its own
command. A node that sees a command forwards it, bumps the enclave, waits for
its previous counter to be zero and queues the acknowledgment. The model
checks the following:

- every counter holds exactly the accesses whose tags name it, so no token
  underflows
- at DONE and for as long as DONE reads 1, no node holds an entry, an
  unstale walk or an outstanding access that existed when the SHOOTDOWN was
  written, or that its node translated before its own bump for it
- no acknowledgment is counted twice and no command comes home twice, and a
  message that no state expects fails an assertion
- from every state the ring can become quiet, with every node ready and the
  last shootdown of each initiator ended in DONE, or in a timeout after a
  reset or while some part waited for accesses

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - constant
     - model
     - design
   * - nodes, initiators
     - 3, 2
     - 4, 4
   * - epoch modulus
     - 4
     - 256
   * - accesses per node
     - 1
     - 255
   * - enclaves
     - 1
     - 64
   * - announcement resend interval
     - 4 edges
     - 64 cycles

Results
~~~~~~~

``make model`` runs the first row, and the other rows were run by hand on
copies of the model with one budget or one rule changed. Times are on eight
threads, and the first row was last run on a machine busy with other jobs.
Built for two threads, it takes about two minutes.

.. list-table::
   :header-rows: 1
   :widths: 44 14 14 28

   * - run
     - states
     - time
     - result
   * - as committed: one SHOOTDOWN at each initiator, two resets
     - 2,330,729
     - 107 s
     - no error
   * - two SHOOTDOWNs at node 0, one EPOCH_BUMP, no reset
     - 1,074,183
     - 29 s
     - no error
   * - two SHOOTDOWNs at node 0, one reset
     - 3,383,575
     - 86 s
     - no error
   * - acknowledgments counted before the command is home, one reset
     - 17,956
     - 1 s
     - old-epoch access left at DONE
   * - node ready at release without its announcement, one reset
     - 17,767
     - 1 s
     - command from before the reset taken as the new one
   * - announcement sent once, never again
     - 2,971,714
     - 186 s
     - node never ready
   * - announcement drops no pending command or acknowledgment
     - 2,616,291
     - 69 s
     - no error

Budgets larger than these run past five minutes. The model leaves out a
second enclave (a bump that clears entries by owner or requester only clears
more), the cycle order inside the epoch unit (covered by the epoch pipeline
model), fences, more than one access per node, and sequence numbers. A
wrapping epoch needs more bumps at one node than these budgets give, so the
wrap rule is checked by the epoch pipeline model alone.

What the model found
~~~~~~~~~~~~~~~~~~~~

While the model was written, its first versions carried a one-bit sequence
number and let the timeout expire at any time. Two counterexamples came out
of that. In the first, node 0's SHOOTDOWN timed out while node 1's
acknowledgment was still on the ring, and two more SHOOTDOWNs followed with
two more timeouts. The third had the sequence number of the first, and the
late acknowledgment was counted for it. In the second, node 1 was in reset
when node 0's later commands passed it, so node 2 still held an older
command of node 0. When node 2's access retired it acknowledged that command,
and once the sequence number had wrapped the acknowledgment was counted for a
shootdown that node 2 had never bumped for. A wider sequence number only
makes both rarer.

The fix is that an initiator counts acknowledgments only once its own command
has come home. A real acknowledgment is always sent after the command passed
its node, so it follows the command round the ring and cannot arrive first.
Every acknowledgment sent before the command passed arrives before the
command comes home and is ignored. The second rule is that the timeout cannot
expire while the initiator's own command is on the ring, so an old command
can never come home in place of a new one. The design keeps a 4-bit sequence
number on top of both.

Two tests replay these counterexamples against the RTL. In sdn:
stale_acknowledgment, node 1 is held in reset while node 0 times out sixteen
shootdowns, so node 2 still owes an acknowledgment that carries the current
sequence number when the next command is sent, and DONE must wait for the real
one. In system: dr6_stale_ack_after_initiator_reset, node 0 is reset while
node 3 holds accesses for its shootdown, and the late acknowledgment of that
shootdown must not complete the one that node 0 starts after its release.

The announcement rules are needed as follows. A node that initiates in the
first cycles after its release, before its announcement has returned, can
take its own command from before the reset for the new one. A node whose
announcement reaches a node in reset never becomes ready unless the
announcement is sent again. Dropping the pending command and acknowledgment
of the announcing node is not needed once acknowledgments count only after
the command is home, and it is kept because it costs little.

The bump wait and the parked bump at a wrap leave the
node's behaviour on the ring as the model has it. A part still acknowledges
only once its bump has taken effect and the previous counter is zero, and a
part whose bump must wait stays in its bump phase. The model takes a bump in
the edge in which it is wanted, so it does not hold a bump back for checks,
and the ring proof below lets the epoch unit hold a bump for any number of
cycles instead.

An earlier version of this model also checked that an undisturbed shootdown
ends within a fixed number of edges. On the three-node ring it took more than
12 edges when announcements and the other initiator's messages held the slots
that the command and the acknowledgments needed. That check made the model too
large, and the bound is measured by ``make test`` in the ring node's
testbench instead (sdn: idle_target_across_wraps).

Decisions
~~~~~~~~~

- One bump serves every command that is waiting for one at a node, and the
  node's own part of its shootdown.
- A command replaces its initiator's pending command at every node it passes
  and drops that initiator's queued acknowledgment.
- An acknowledgment that arrives while its initiator is not busy, or before
  the initiator's command is home, is dropped. So is a second copy of a
  node's own announcement.
- The announcement is sent again after an interval at least one ring round
  trip long, so that at most one copy travels at a time.

Formal proofs
-------------

``make formal`` runs every proof in ``formal/`` with SymbiYosys, side by side.
An unbounded proof holds from every reachable state. A bounded one holds for
the stated number of cycles after reset, and its file says why that depth was
chosen. The ownership proof takes the longest. Its last run took 34 minutes
on a machine loaded with other jobs, and the proof runner reported 504 s of
processor time.

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - proof
     - what it shows
     - kind
   * - ``pgo_sdn``
     - three ring nodes: nothing on the ring is lost, doubled or changed, at
       most one command and one announcement of each node and one
       acknowledgment of each pair of nodes travel at a time, and DONE comes
       only after every other node has sent its acknowledgment
     - unbounded (PDR)
   * - ``pgo_sdn_acks``
     - three ring nodes: each node acknowledges each command exactly once, with
       its sequence number, after a bump taken since the command arrived has
       taken effect and the enclave has read drained, and every
       acknowledgment is home by DONE
     - bounded, 30 cycles
   * - ``pgo_sdn_done``
     - three ring nodes: DONE follows within 24 cycles of the later of the
       accept and the last cycle in which some node's epoch unit held a bump
       back, held accesses of the enclave or had an EPOCH_BUMP of the enclave
       waiting (checked for shootdowns accepted in cycles 6 to 8, the first
       that the nodes take)
     - bounded, 34 cycles
   * - ``pgo_epoch``
     - the counters hold exactly the accesses whose tags name them, so no
       legal token underflows, captures less applied tokens equal the counters
       and the running total, drained is never reported while an access with
       an old tag is outstanding or a bump of the enclave is pending, a bump
       takes effect only under the hold with nothing busy, one into epoch 0 or
       128 only with an empty previous counter, and a waiting or parked bump
       takes effect within six cycles once nothing is busy and its previous
       counter is empty, whatever the other enclave's bumps do
     - unbounded (induction)
   * - ``pgo_l2_missq``
     - every queued miss is answered exactly once, each walk is handed out
       once, and a completion is forwarded to every slot that asked for its
       page and to no other
     - unbounded (induction)
   * - ``pgo_own``
     - no check is answered from data read before the latest register write,
       from an entry of an enclave or for a requester bumped since the entry
       was read, or from a word read after a bump that followed its
       descriptor (each for one watched enclave, a free constant), every
       answer closes an open check, and table reads stay within their slots
     - bounded, 14 cycles
   * - ``pgo_axi``
     - the read ID pool
     - unbounded (PDR)

Three faults were planted by hand in copies of the ownership checker and run
against the ownership proof with at most two checks open, an assumption of
those runs only. Without the discard of a check whose word read follows a
bump that came after its descriptor, word_after_descriptor fails at step 13.
Without the discard for an entry of a bumped enclave, answer_after_bump fails
at step 10, and with a fill that outlives the flush of a broadcast cycle, at
step 11. All three fall within the proof's 14 cycles.

The ring proof uses three instances of the ring node and reduces the epoch
unit to its handshake. The abstract unit takes a bump whenever a free input
lets it, marks the enclave pending, and lets one pending bump take effect
whenever another free input says so. It reports the enclave drained only with
no bump pending, outside the broadcast cycle, and while a free flag says that
the previous counter is empty, which may only be raised in the two cycles when
the counter move and the late captures land. The epoch proof shows the real
unit inside these bounds. Timeouts, quiesce, fences and resets after the first
cycle are left out, and enclaves take two values.

The epoch proof drives the real unit with enclaves 0 and 1 and a core of three
accesses, each holding the tag its capture returned, so every token stream is
legal. Its invariants (tags at most 128 epochs behind, the broadcast and wait
registers consistent with the epochs, and tokens in flight matching the
accesses that are retiring) make it inductive, so it covers the wrap and the
parked bumps although these need 128 bumps from reset.

The assertions of the ring and epoch proofs that can be stated at one unit
are also bound to the units for simulation (``pgo_sdn_props`` and
``pgo_epoch_props``). The conservation of ring messages and the DONE bound
need the whole ring and are checked by the proof alone.

