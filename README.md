# Poggio-MMU

Poggio-MMU is the memory management unit beside each RV64 core with the
hypervisor extension in a security module's controller chip. It translates
fetch, load and store addresses in two stages, checks every page that a walk
touches against an ownership table in memory, tags each translation with its
owner enclave's epoch, and joins the other instances in a shootdown ring.

```
            fetch        load   store         retire tokens   fence   CSRs
              |            |      |                 |           |       |
          +---v---+    +---v------v---+        +----v----+  +---v---+   |
          | ITLB  |    |     DTLB     |<------>|  epoch  |<-|  sdn  |<--+-- ring in/out
          | 32    |    | 48, 2 ports  |        | 64 x 8b |  | ring, |
          +---+---+    +------+-------+        +----+----+  | fences|
              |   L1 misses   |    bump broadcast   |       +---+---+
          +---v---------------v---+ <---------------+-----------+ invalidations
          |        L2 TLB         |
          | 256x4 SRAM + 64 super |
          | miss queue of 8       |
          +-----------+-----------+
                      | walks
          +-----------v-----------+      +-----------+      +---------+
          | 4 nested walkers      |----->| ownership |      |  regs   |<-- APB monitor
          | walk caches, 8 slots  |      | checker   |      | (APB4)  |
          +-----------+-----------+      +-----+-----+      +---------+
                      |  PTE reads            | table reads
                  +---v-----------------------v---+   +--------+
                  |         AXI4 manager          |<--| fault  |
                  |     8 read IDs, log writes    |   | log    |
                  +---------------+---------------+   +--------+
                                  |
                               memory
```

## Features

The design as written provides:

- Sv39 and Sv48 stage 1 over Bare, Sv39x4 and Sv48x4 G-stage, with 4 KiB,
  64 KiB (Svnapot), 2 MiB, 1 GiB and 512 GiB pages and Svpbmt.
- A 32-entry instruction TLB, a 48-entry data TLB with a load and a store
  lookup every cycle, a 1,024-entry 4-way L2 TLB in dual-port SRAM with a
  64-entry superpage array, and an 8-entry miss queue that merges misses.
- Four nested walkers with a 32-entry stage-1 non-leaf cache and a 64-entry
  G-stage cache.
- An ownership checker with a 64-entry cache over a two-level table in memory.
- Per-enclave 8-bit epochs with outstanding-access counters fed by retire
  tokens.
- A shootdown ring node, a fence sequencer for sfence.vma, hfence.vvma,
  hfence.gvma and the Svinval forms, an APB4 register block, an AXI4 manager
  and an ownership-violation log ring.

The ports and registers are specified in `doc/interface.rst`, the
microarchitecture in `doc/design.rst`, and the review findings in
`doc/design_review.rst`. Software sees the block through `include/pgo_regs.h`.

## Building and testing

The test command, which CI runs through `.ci/run`, is:

```
make lint elab test formal coverage mutants
```

`make lint` runs Verilator and slang on the design and the bound checkers,
`make elab` runs the synthesis tool's lint against latches, loops, undriven
and multiply driven nets, and `make test` runs every cocotb bench on the
simulator and fails on any failed or missing test. `make formal` runs the
SymbiYosys proofs, `make coverage` reruns the benches on Verilator for line
and branch coverage and the test plan's cover points, and `make mutants`
runs the table of deliberate one-line RTL faults in `dv/mutants/mutants.tsv`
against copies of the RTL. `make model` runs the Murphi models of the
shootdown protocol and the epoch pipeline, `make iss` the QEMU cross-check
of the reference model, and `make synth` synthesizes the full design, all
outside CI. QEMU stands in for Spike, which no package source here serves.
Which tool runs each step is listed in `tools/README.rst`.

Known-failing tests and listed mutant survivors are in
`dv/known_issues.txt`. They are reported on every run and do not fail it.

## Results

Only figures measured in this repository are listed, each with the make
target that measured it. The tests print every target as a `TARGET` line.

| figure | target | measured | make target |
| --- | --- | --- | --- |
| L1 hit latency, load and store accepted every cycle | answer in t+1 | t+1, 64 of 64 pairs in one cycle | `make test` (top: l1_hit_target) |
| L2 hit answered after an L1 miss in cycle t (4 KiB, 64 KiB, 2 MiB, 1 GiB) | by t+5 | t+3 | `make test` (top: l2_hit_target) |
| L2 hit, fetch, load and store missing in one cycle | by t+5 | t+4 (4 KiB, 2 MiB), t+5 (64 KiB) | `make test` (top: l2_hit_target) |
| L2 hit while the miss queue is full | by t+5 | t+3 | `make test` (top: l2_hit_target) |
| Refill interval, 40-cycle memory, Sv39 and Sv48 | at most 16 cycles | 12.9 cycles | `make test` (top: walk_throughput) |
| Refill interval, Sv39 over Sv39x4 and Sv48 over Sv48x4 | at most 16 cycles | 13.4 cycles | `make test` (top: walk_throughput) |
| Idle four-instance shootdown, every initiator, epoch wrap included | 48 cycles | 14 cycles | `make test` (top and system: idle shootdown tests) |
| Shootdown with accesses outstanding, after the last retire token | 8 cycles | 5 to 8 cycles | `make test` (top: shootdown_traffic_target, system: traffic_shootdown_target) |
| Clock, full design, slow corner, before layout | 80 MHz (12.5 ns) | not met: worst setup slack -3.18 ns | `make synth` |
| Protocol models | no error | no error (2,330,729 and 5,632 states) | `make model` |
| Formal proofs (AXI ID pool unbounded, ownership staleness 14 cycles, miss queue 8 cycles) | pass | pass | `make formal` |
| Reference model against QEMU | agree | 729 of 733 accesses agree, 4 are QEMU departures from the privileged specification | `make iss` |

`make synth` reports 627,863 cells, 72,899 registers and 10.6 mm2 for the
full design before layout. Layout (`make pnr`) and the equivalence check have
not been run.

## Known issues

- The full design misses 80 MHz before layout: `make synth` reports a worst
  setup slack of -3.18 ns on the path from a data-TLB miss slot through the
  L2 port grant to the address pins of the 18 SRAM macros. Two rounds of
  timing work on each of the L1 and L2 TLBs closed the L1s when synthesized
  alone and moved the L2's own worst path from -6.91 ns to the cross-unit path
  above. A registered L2 request would fix it at the cost of the L2-hit
  latency in its worst case, which is exactly at the target.
- Layout (`make pnr`), the equivalence check of the routed netlist and the
  gate-level test from unknown state have not been run.
- Every fence and every bump makes all walks in flight stale and restarts
  them. A cold Sv48 over Sv48x4 walk needs about 50 serial reads, so fences
  or bumps more often than about every 1,500 cycles can stop walks from
  finishing. Nothing guarantees forward progress under such a load.
- A bump into epoch 0 or 128 that waits for old accesses holds the node's
  single bump port, so bumps of other enclaves at that node wait behind it.
- The overlap test after a partial fence always saw the older entry win, so
  the fixed-priority select between two matching entries has not been
  stressed.
- The formal proof of the miss queue is bounded at 8 cycles, and the
  ownership proof at 14 cycles.
- The walker and L2 TLB benches keep models of their own beside the reference
  model in `dv/model`.
- The ring-and-epoch model leaves out a second enclave, fences and more than
  one access per node, and it does not reach an epoch wrap, which only the
  epoch pipeline model checks.
- A request with an out-of-range virtual address still sends an L2 request,
  although its own L1 slot answers the fault.
