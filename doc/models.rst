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
entry, one miss slot with its L2 lookup or walk, the accesses held by the
core, and the bump requester of the ring node. Port 0 can miss and then waits
in the slot; port 1 only hits. In every cycle the model chooses freely which
ports take a request, whether an L2 answer arrives, whether a finished slot
answers, whether a bump or a shootdown's bump is requested, and which
accesses retire on the three token channels.

Ghost fields tell the model what is old. An access, response or slot answer
is fresh until a bump passes it, and everything in flight at the end of a
shootdown's broadcast cycle is doomed. The model checks the following:

- every access at the core is held by the counter that its tag names, and the
  tag equals the current epoch exactly when the access is fresh
- a response's tag is the epoch as it stood in the cycle the entry was read
- no token takes a counter below zero, and the core never holds more accesses
  than the outstanding limit allows
- a walk that a bump met never installs, and no entry from before a
  shootdown's bump survives it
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
     - 5,632
     - 5 s
     - no error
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

The runs after the first were made on copies with one constant or one line
changed, to see that each rule is needed and that the checks can fail.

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
- The outstanding limit compares the counters alone. Up to two responses
  being counted and two requests taken in the same cycle can still be added,
  which sets the model's core capacity at the limit plus three. In the
  design the same margin is 16.
