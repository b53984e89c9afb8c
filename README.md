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
  tokens. A bump waits until the ownership checks in progress and the
  results already checked have reached the core, and a bump that must wait
  for an epoch wrap is parked for its enclave while others pass it.
- Walks that keep going under fences and bumps: a fence restarts only the
  walks whose context it covers, a bump of an enclave only that enclave's
  walks, and a host bump none.
- A shootdown ring node, a fence sequencer for sfence.vma, hfence.vvma,
  hfence.gvma and the Svinval forms, an APB4 register block, an AXI4 manager
  and an ownership-violation log ring.

The ports and registers are specified in the interface specification, the
microarchitecture in the design notes, the review findings in the design
review and the protocol models on their own page, all in `doc/`. Software
sees the block through the register header in `include/`.

## Building and testing

The test command is below. CI runs its six targets one after another
through `.ci/run`, which first installs the Python packages of
`dv/requirements.txt`.

```
make lint elab test formal coverage mutants
```

`make lint` runs Verilator and slang on the design and the bound checkers,
`make elab` runs the synthesis tool's lint against latches, loops, undriven
and multiply driven nets, and `make test` runs the reference model's unit
tests and every cocotb bench on the simulator and fails on any failed or
missing test. Each test runs in a simulation of its own, as many at once as
the machine has cores (`TEST_JOBS`). `make formal` runs the
SymbiYosys proofs, `make coverage` reruns the benches on Verilator for line
and branch coverage, the test plan's cover points and the covergroups of the
parameter range in `dv/cover/`, and `make mutants`
runs the table of deliberate one-line RTL faults in `dv/mutants/mutants.tsv`
against copies of the RTL. `make model` runs the Murphi models of the
shootdown protocol and the epoch pipeline, `make iss` the QEMU cross-check
of the reference model, `make synth` synthesizes the full design, and
`make mutant-equiv` and `make mutant-proofs` prove the equivalent mutants,
`make pnr` lays out each unit at both corners and proves each routed netlist
equal to its RTL, and `make gate` runs the synthesized netlist from unknown
state through reset and one top-level test, all outside CI. QEMU stands in for Spike, which no package source here
serves. Which tool runs each step, and its version, is listed in `tools/`.

The covergroups are bound into every `pgo_top`, so they are compiled in each
bench that contains the top level, on the simulator as well as on Verilator,
but only the Verilator runs of `make coverage` count their bins. A bin that
cannot be reached is listed with its reason in `dv/coverage_exclusions.txt`,
and any other empty bin fails `make coverage`.

## Results

Only figures measured in this repository are listed, each with the make
target that measured it. The tests print every target as a `TARGET` line.

| figure | target | measured | make target |
| --- | --- | --- | --- |
| L1 hit latency, load and store accepted every cycle | answer in t+1 | t+1, 64 of 64 pairs in one cycle | `make test` (top: l1_hit_target) |
| L2 hit answered after an L1 miss in cycle t (4 KiB, 64 KiB, 2 MiB, 1 GiB) | refill by the end of t+4, answer by t+5 | t+3 | `make test` (top: l2_hit_target) |
| L2 hit, fetch, load and store missing in one cycle | refill by the end of t+4, answer by t+5 | t+4 (4 KiB, 2 MiB), t+5 (64 KiB) | `make test` (top: l2_hit_target) |
| L2 hit while the miss queue is full | refill by the end of t+4, answer by t+5 | t+3 | `make test` (top: l2_hit_target) |
| Refill interval, 40-cycle memory, Sv39 and Sv48 | at most 16 cycles | 12.9 cycles | `make test` (top: walk_throughput) |
| Refill interval, Sv39 over Sv39x4 and Sv48 over Sv48x4 | at most 16 cycles | 13.4 cycles | `make test` (top: walk_throughput) |
| Idle four-instance shootdown, every initiator, epoch wrap included | 48 cycles | 14 cycles | `make test` (top: shootdown_idle_target, system: idle_shootdown_target) |
| Shootdown with accesses outstanding, after the last retire token | 8 cycles | 4 to 8 cycles | `make test` (top: shootdown_traffic_target, system: traffic_shootdown_target) |
| Clock, full design, slow corner, before layout | 80 MHz (12.5 ns) | not shown: the layout estimate meets 12.5 ns with 0.02 ns to spare, the worst slack before repair is -6.74 ns, and no layout has been run | `make synth` |
| Line and branch coverage of the RTL, and the test plan's cover points | 90%, every cover point | 96.3% of lines, 97.9% of branches, no exclusions, 21 of 21 cover points | `make coverage` |
| Deliberate one-line RTL faults | each killed, proved equivalent or waived, at most two waived | 30 rows: 23 killed, 6 proved equivalent, 1 waived | `make mutants`, `make mutant-equiv`, `make mutant-proofs` |
| Protocol models | no error | no error (2,330,729 and 5,632 states) | `make model` |
| Formal proofs (AXI ID pool unbounded, ownership staleness 14 cycles, miss queue 8 cycles) | pass | pass | `make formal` |
| Reference model against QEMU | agree | 729 of 733 accesses agree, 4 are QEMU departures from the privileged specification | `make iss` |

`make synth` reports 599,402 cells, 72,947 registers and 10.4 mm2 for the
full design before layout. Its worst slack is taken with ideal clocks and
wires by fan-out before any buffering, so one unbuffered gate driving an
address pin of all 18 SRAM macros costs 3.6 ns of it, while the layout
estimate counts wires, the clock tree and repair. There is no layout target
yet, so neither layout nor the equivalence check of a routed netlist has been
run.

## Known issues

The project keeps one known-issues list, `dv/known_issues.txt`, with a line
and a reason for each failing test, surviving mutant, missed target, part
not built yet and known weakness of the design. Failing tests and surviving
mutants on it are reported on every run and do not fail it.
