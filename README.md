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
  The L2 looks up in three cycles (address, compare, answer), and the L1
  answers a missed request from the L2's registered outcome in the answer
  cycle. Misses refused by a full queue are served in the order of refusal.
- Four nested walkers with a 32-entry stage-1 non-leaf cache and a 64-entry
  G-stage cache.
- An ownership checker with a 64-entry cache over a two-level table in memory.
- Per-enclave 8-bit epochs with outstanding-access counters fed by retire
  tokens. A bump waits only until the results already checked have reached
  the core. Ownership checks in progress are marked with the bumped enclave
  and, when their data may be old, discarded and sent again once, and a
  bump waits for memory only for a check already sent again. A bump that
  must wait for an epoch wrap is parked for its enclave while others pass it. The
  monitor's write of such a bump completes at once, and EPOCH_VALUE shows
  the parked bump until it takes effect.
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
and on the builds with the SRAM macros and at the layout sizes,
`make elab` runs the synthesis tool's lint against latches, loops, undriven
and multiply driven nets, and `make test` runs the reference model's unit
tests and every cocotb bench on the simulator and fails on any failed or
missing test. Each test runs in a simulation of its own, as many at once as
the machine has cores (`TEST_JOBS`). `make formal` runs the
SymbiYosys proofs side by side, `make coverage` reruns the top-level,
system, progress and unit benches on Verilator for line and branch coverage,
the test plan's cover points and the covergroups of the parameter range in
`dv/cover/`, and `make mutants` runs the table of deliberate one-line RTL
faults in `dv/mutants/mutants.tsv` against copies of the RTL. Coverage leaves
out the corner and stress benches to keep CI short, and `dv/coverage.mk`
gives the reason. The mutant runner takes the unmutated result of a test
from `make test` when it ran after the last source change, and it checks the
line of a mutant proved equivalent without running it. `make model` runs the Murphi models of the
shootdown protocol and the epoch pipeline, `make iss` the QEMU cross-check
of the reference model, `make synth` synthesizes the full design, and
`make mutant-equiv` proves the equivalent mutants,
`make pnr` lays out each unit at both corners and proves each routed netlist
equal to its RTL, and `make gate` runs the synthesized netlist from unknown
state through reset and one top-level test, all outside CI. QEMU stands in for Spike, for which the
project's package sources have no package. Which tool runs each step, and its version, is listed in `tools/`.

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
| Refill interval, Sv39 over Sv39x4 and Sv48 over Sv48x4 | at most 16 cycles | 13.3 and 13.4 cycles | `make test` (top: walk_throughput) |
| Idle four-instance shootdown, every initiator, epoch wrap included, no ownership check in progress | 48 cycles | 15 to 16 cycles, also with walks in flight held at a PTE read | `make test` (top: shootdown_idle_target, system: idle_shootdown_target, progress: shootdown_targets_with_walks) |
| Idle shootdown with ownership checks in progress on every instance, 40 and 200 cycles of memory latency | 48 cycles | 16 cycles; 18 cycles with a data-page check at another instance (the L2-5 case) | `make test` (progress: shootdown_targets_with_walks, system: l2_5_check_across_shootdown) |
| Bump wait at the monitor port, with no check sent again and with one check sent again | 32 and 3(L + 16) + 32 cycles, plus two wait states | 3 wait states; 47 and 207 wait states at 40 and 200 cycles of memory latency | `make test` (system: two_bumps_in_one_check) |
| DONE after a stream of EPOCH_BUMPs of the shot-down enclave on every instance | 48 cycles after the last one completes | DONE came within the stream, 59 and 299 cycles before its end | `make test` (system: done_stream) |
| Shootdown with accesses outstanding, after the last retire token | 8 cycles | 4 to 8 cycles, also with walks running, with ownership checks in progress on every instance, in the L2-5 case and with another enclave parked at its wrap | `make test` (top: shootdown_traffic_target, system: traffic_shootdown_target, l2_5_check_across_shootdown, progress: shootdown_targets_with_walks, parked_wrap_lets_others_pass) |
| Walks while two monitors hand host pages out, nine mode pairs on four nodes | every walk finishes, none restarted | all finish, none restarted; worst walk 2,517 and 10,836 cycles, worst bump wait 104 and 411, worst DONE 118 and 440, at 40 and 200 cycles of memory latency | `make test` (progress: handout_storm_latency40, handout_storm_latency200) |
| Walks under fences of other contexts every 50 cycles | none restarted | none restarted, worst walk 1,354 cycles, worst fence 132 cycles | `make test` (progress: other_context_fences) |
| Clock, each unit laid out, slow and fast corners | 80 MHz, no negative setup or hold slack | both L1 TLBs met on commit e190d18 and seven other units met under the earlier constraints (table below); the L2 TLB, laid out in four parts, misses at the slow corner in every part, its rest by 3.286 ns (commit 47e1417, also 3.065 ns at the fast corner), its array by 3.002 ns (bdafc39), its superpage array by 0.955 ns and its miss queue by 0.026 ns (a9c5eab) (see known issues) | `make pnr`, `make pnr-pgo_itlb`, `make pnr-pgo_dtlb`, `make pnr-pgo_l2tlb` |
| Clock, full design, slow corner, before layout | 80 MHz (12.5 ns) | layout estimate missed by 0.12 ns, worst slack before repair -3.214 ns, from the L2 array's written-entry register to address pin `B_ADDR[6]` of the macros, on commit 09ea597 (-3.342 ns and 0.26 ns on commit d008380) | `make synth` |
| Synthesized netlist from unknown state | every control output known through reset, one top-level test passes | 31 control outputs known in each of 4 reset cycles and the 64 cycles after, and first_cycle_after_reset passes on four instances, on the netlist of commit 3f91082 | `make gate` |
| Line and branch coverage of the RTL, and the test plan's cover points | 90%, every cover point | 95.4% of lines and 96.0% of branches, no exclusions, 23 of 23 cover points, on the coverage subset (top, system, progress, l2tlb, ptw and sdn benches), in the CI run on commit 09ea597 | `make coverage` |
| Covergroups of the run-time parameter range | every bin hit or excluded with a reason | 188 of 188 bins hit, 2 impossible crosses excluded with their reasons, on the coverage subset, commit 09ea597 | `make coverage` |
| Deliberate one-line RTL faults | each killed, proved equivalent or waived, at most two waived | not met: 30 rows, 22 killed, 1 proved equivalent, 2 waived, and 5 surviving (m09, m17, m26, m36, m37), each listed as a known issue, commit 09ea597 | `make mutants`, `make mutant-equiv` |
| Protocol models | no error | no error (2,330,729 and 6,524 states) | `make model` |
| Formal proofs | pass | 7 of 7 pass: AXI ID pool, miss queue, epoch unit and ring message conservation unbounded; ring acknowledgments bounded at 30 cycles, the ring's 24-cycle DONE bound checked to a depth of 34 cycles for shootdowns accepted in cycles 6 to 8, ownership staleness and marked checks bounded at 14 | `make formal` |
| CI run time on a clean clone with an empty HOME | 30 minutes on an idle 8-core machine, 100 minutes held to two cores | 22.8 minutes (1,369 s) and 122 CPU-minutes on 8 cores with no other run on the machine, commit 09ea597; the run held to two cores has not been measured | `env -i PATH="$PATH" HOME= bash .ci/run` |
| Reference model against QEMU | agree | 729 of 733 accesses agree, 4 are QEMU departures from the privileged specification | `make iss` |

`make pnr` lays out every unit with logic, each from the same flow
configuration (`pnr/config.mk`) and SDC (`syn/pgo.sdc`), at IHP SG13G2's slow
and fast corners, and proves each routed netlist equal to its RTL. The
register block, epoch unit, fault log, AXI manager and ring node are laid
out whole at full size. The instruction TLB, data TLB, ownership checker and
walkers' unit (`pgo_ptw`, with the walk caches) are past 40,000 cells at full
size, so they are laid out at the package's layout sizes (`PGO_LAYOUT_SIZES`:
16 instruction-TLB entries, 8 data-TLB entries and 4 miss slots, an ownership
cache of 32, 2 walkers with walk caches of 8 and 16), and their full-size
timing is shown only by `make synth`. The walkers' unit is still past 40,000
cells after layout at those sizes, so the walkers are also laid out unit by
unit. One walker with its G-stage translator (`pgo_ptw_walker`) is laid out
alone at full size by `make pnr-pgo_ptw_walker`, built as each of the four
walkers of the full design is, but for its index. The rest of the walkers'
unit (walk caches, completion slots and arbiters) has no layout of its own.
The L2 TLB is laid out at full size in four parts (`pnr/units.mk`): the array
with its 18 dual-port SRAM macros, the superpage array, the miss queue, and
the rest of the L2 with the other three cut out as ports, because as a whole
its detailed routing had not finished after three hours. The SDC gives every
port between two units, and between two parts of the L2, the budget of its
register split (the design notes' Clock section explains it).

| unit | size | setup slow (ns) | hold slow (ns) | setup fast (ns) | hold fast (ns) | cells | area (um2) | macros |
| --- | --- | --- | --- | --- | --- | --- | --- | --- |
| pgo_itlb | layout size | 0.152 | 0.044 | 0.180 | 0.018 | 45,510 | 604,672 | 0 |
| pgo_dtlb | layout size | 0.151 | 0.044 | 0.180 | 0.018 | 51,183 | 615,847 | 0 |
| pgo_ptw (with walk caches) | layout size | 2.186 | 0.375 | 3.204 | 0.175 | 54,057 | 810,952 | 0 |
| pgo_ptw_walker | full, alone | 2.281 | 0.394 | 3.262 | 0.177 | 6,537 | 89,617 | 0 |
| pgo_own | layout size | 2.439 | 0.368 | 3.664 | 0.180 | 33,319 | 498,702 | 0 |
| pgo_epoch | full | 0.497 | 0.458 | 2.517 | 0.183 | 29,846 | 354,815 | 0 |
| pgo_sdn | full | 1.437 | 0.389 | 1.885 | 0.189 | 3,832 | 54,332 | 0 |
| pgo_axi | full | 4.388 | 0.408 | 4.791 | 0.186 | 3,609 | 51,923 | 0 |
| pgo_regs | full | 2.982 | 0.357 | 3.539 | 0.184 | 3,367 | 48,067 | 0 |
| pgo_fault | full | 2.920 | 0.398 | 5.947 | 0.185 | 7,546 | 110,238 | 0 |
| pgo_l2tlb rest | full | -3.286 | 0.362 | -3.065 | 0.155 | 25,646 | 320,900 | 0 |
| pgo_l2tlb array | full | -3.002 | 0.575 | 0.188 | 0.171 | 173,791 | 4,097,418 | 18 |
| pgo_l2tlb superpage array | full | -0.955 | 0.565 | 1.954 | 0.183 | 154,170 | 1,804,239 | 0 |
| pgo_l2tlb miss queue | full | -0.026 | 0.432 | 1.340 | 0.186 | 28,442 | 403,914 | 0 |

Every routed unit and part has no router DRC violation and no unrouted net,
and the equivalence checker found its routed netlist equal to its RTL at the
ports, the rest of the L2 with the other three parts compared at their pins.
That check pairs registers freely and lets the RTL's registers start in any
state, so it says nothing about the state after reset, which `make gate`
covers for the full netlist. The instruction TLB, data TLB and the L2's
parts were laid out on the three-cycle L2 RTL, the TLBs on commit e190d18.
The L2's parts were laid out a second time after their internal cuts were
moved to where the first layouts put their logic, the superpage array and
miss queue on a9c5eab, the array on bdafc39 with a 3000 um die, since on
2200 um its global routing found half of the die short of tracks, and the
rest a third time on 47e1417. These commits hold the same RTL. The other
units were laid out under the earlier SDC, which gave each side of every
unit port a third of the period, and have not been laid out again with the
present budgets: the ring node and register block on commit 4aa3e7a, the
lone walker on the walker RTL of commit df8bfef, and the rest earlier. The
epoch unit and ownership checker have changed since their layouts.

`make synth` reports 628,075 cells, 75,845 registers and 10,897,481 um2 for
the full design before layout, on commit d008380. Its worst slack is taken
with ideal clocks and wires by fan-out before any buffering. The worst path
runs from the L2's round-robin pointer (`u_l2tlb.u_issue.pointer_q[1]`)
through the grant to a channel's 64 KiB flag register
(`u_l2tlb.u_issue.flag_q[0]`, -3.342 ns), and the same grant reaches the
address pin `B_ADDR[6]` of all 18 macros (-3.111 ns). One unbuffered NAND
that drives 22 pins costs 2.65 ns of it. The layout estimate counts wires, the
clock tree and repair, and its latest path runs from a data-TLB slot's
leader register (`u_dtlb.u_tlb.u_miss.u_slots.leader_q[19]`) to the load
response. The worst register inputs of the other units before repair are in
the walkers (-2.171 ns), the epoch unit (-1.632 ns), the instruction TLB
(-1.194 ns), the data TLB (-1.183 ns), the ring node (-0.517 ns) and the log
writer (-0.508 ns), and those of the ownership checker, register block and
AXI manager have positive slack. `make gate` was not run on this netlist.

### CI time

`.ci/run` prints each step's wall and CPU time (user and system). The run
below is of commit 09ea597 on a clean clone with an empty HOME (`git clone`,
then `env -i PATH="$PATH" HOME= bash .ci/run`), on an 8-core machine with no
other run on it. The earlier figures are of commit 08a0878, timed step by step
with `/usr/bin/time` on the same machine while other runs shared it, so only
their CPU time compares.

| step | 08a0878: wall (s) | 08a0878: CPU (s) | 09ea597: wall (s) | 09ea597: CPU (s) |
| --- | --- | --- | --- | --- |
| lint | 35 | 36 | 17 | 53 |
| elab | 1 | 1 | 1 | 1 |
| test | 551 | 2,449 | 266 | 2,069 |
| formal | 117 | 318 | 305 | 557 |
| coverage | stopped after 39 minutes | not measured | 732 | 4,400 |
| mutants | not run | not measured | 48 | 260 |
| all | | | 1,369 | 7,340 |

The CI preloads the overflow count of `log_overflow_saturates`, which alone
ran for 1,480 s on Verilator before, measures coverage on a subset of the
benches (`dv/coverage.mk` gives the reason), takes the unmutated result of
each mutant's test from `make test`, does not run the mutants proved
equivalent, and lints the builds side by side. The run held to two cores has
not been made. Its CPU time is 122 minutes, so it cannot take less than
about 61 minutes, and the longest single steps (the ownership proof and the
top-level coverage build) add to that.

## Known issues

The project keeps one known-issues list, `dv/known_issues.txt`, with a line
and a reason for each failing test, surviving mutant, missed target, part
not built yet and known weakness of the design. Failing tests and surviving
mutants on it are reported on every run and do not fail it.
