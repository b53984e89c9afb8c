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

No release has been made. On commit 05f5db4, `make synth` and `make pnr`
pass: every unit and part meets the 80 MHz clock at both corners with every
port timed against its own clock tree, none has a slew, capacitance or
fanout violation, and the layout report passes (see the clock rows of
Results), and `make gate` passes on that commit's netlist. The known
issues still list missed targets and the two changes of the architecture's
review that are not built yet (UC-4 and UC-5).

## Features

The design as written provides:

- Sv39 and Sv48 stage 1 over Bare, Sv39x4 and Sv48x4 G-stage, with 4 KiB,
  64 KiB (Svnapot), 2 MiB, 1 GiB and 512 GiB pages and Svpbmt.
- A 32-entry instruction TLB, a 48-entry data TLB with a load and a store
  lookup every cycle, a 1,024-entry 4-way L2 TLB in dual-port SRAM with a
  64-entry superpage array, and an 8-entry miss queue that merges misses.
  Every response to the core leaves a per-port response register, tagged
  from the first-level TLB's own copy of the epochs, and ready is a register
  too. The L2 looks up in three cycles (address, compare, answer), with each
  of its three channels holding two requests and its SRAM pins driven from
  registers through the grant's port select. A lone L2 hit refills the L1 in
  its answer cycle and reaches the core in the next. Misses refused by a full
  queue are served in the order of refusal. Misses of one port on one page
  and context are answered in the order in which they were accepted,
  whatever becomes of each, and misses that differ only in privilege share
  one walk.
- Four nested walkers with a 32-entry stage-1 non-leaf cache and a 64-entry
  G-stage cache.
- An ownership checker with a 64-entry cache over a two-level table in memory.
  A descriptor or page entry that names no enclave is taken only from a read
  made after the check started, so a free page given out without a bump is
  granted to the next check.
- Per-enclave 8-bit epochs with outstanding-access counters fed by retire
  tokens. A bump waits only until the results already checked have reached
  the core, and drops one that waits behind an older miss of its page. Ownership checks in progress are marked with the bumped enclave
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
missing test. The tests of a bench share simulations of up to eight tests
(`TEST_GROUP`), because the simulator spends several seconds on each start,
and as many simulations run at once as the machine has cores (`TEST_JOBS`).
Every test resets the design first. The tests that need a fresh simulation
(a random start state or other parameters) are named with their reason in
their bench's `bench.mk`, every known issue runs alone, and the tests left
when a simulation stops early run again in a new one. `BENCH` narrows a run
to some benches (`BENCH="dv/system dv/progress"`) and `TESTCASE` to a
comma-separated list of tests, which may come from several of them and are
grouped into simulations as above. `dv/layout` runs the top-level tests
that depend on the unit sizes again on the build at the layout sizes
(`PGO_LAYOUT_SIZES`, see below), and its `bench.mk` gives the reason for
each test it leaves out. `make formal` runs the
SymbiYosys proofs side by side, `make coverage` reruns a named list of tests
of the four-node benches on Verilator, from one shared build, for line and
branch coverage, the test plan's cover points and the covergroups of the
parameter range in `dv/cover/`, and `make mutants` runs the table of
deliberate one-line RTL faults in `dv/mutants/mutants.tsv` against copies of
the RTL. `dv/coverage.mk` gives the list, its reason and how it was picked
(`make coverage-choose`). The mutant runner takes the unmutated result of a test
from `make test` when it ran after the last source change, and it checks the
line of a mutant proved equivalent without running it. It ends with a line that
counts each status over the whole table, and `UNITS` narrows a run to some units
or row ids. The table's header gives its rules for rows that leave and come back,
and which rows have moved, changed their test or been drawn again. `make model` runs the Murphi models of the
shootdown protocol and the epoch pipeline, `make iss` the QEMU cross-check
of the reference model, `make synth` synthesizes the full design, and
`make mutant-equiv` and `make mutant-proof-ID` prove the equivalent mutants
(`make mutant-equiv-controls` and `make mutant-proof-controls` run the killed
rows, and the faults planted in copies, that each set-up must find different),
`make pnr` lays out each unit at both corners and proves each routed netlist
equal to its RTL, and `make gate` runs the synthesized netlist from unknown
state through reset and one top-level test, all outside CI. QEMU stands in for Spike, for which the
project's package sources have no package. Which tool runs each step, and its version, is listed in `tools/`.
Since the L2 array gained its ports' valid copies, ABC takes about half an
hour to find the plain L2 array miter's control m06 different (1,850 s on
commit 7504c6f, on a machine loaded with other runs, against 217 s before),
inside the hour that `MUTANT_PROOF_SECONDS` gives each proof.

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
| L2 hit after a lone L1 miss in cycle t (4 KiB, 64 KiB, 2 MiB, 1 GiB), and after one port missing on three pages in consecutive cycles | refill by the end of t+4, answer in the cycle after the refill | refill in t+3, answer in t+4, each size and each of the three misses | `make test` (top: l2_hit_target) |
| L2 hit, fetch, load and store missing in one cycle (4 KiB, 2 MiB, 1 GiB), and consecutive misses beside a woken refused miss | refill by the end of t+4, answer in the cycle after the refill | refill by t+4, answer by t+5 | `make test` (top: l2_hit_target) |
| L2 hit while the miss queue is full | refill by the end of t+4, answer in the cycle after the refill | refill in t+3, answer in t+4 | `make test` (top: l2_hit_target) |
| L2 hit, three misses of one cycle needing five or six probes (three 64 KiB pages among them), and misses of consecutive cycles past the two SRAM ports (seven probes in two cycles, nine lookups in three) | refill by the end of t+4 | not met: refill in t+5, answer in t+6 (see known issues) | `make test` (top: l2_hit_target, l2tlb: three_lanes_probe_counts, three_ports_consecutive_cycles) |
| L2 hit, three misses of one cycle needing four to six probes with a fill's or a sweep's hold cycle in t+1 or t+2 | refill by the end of t+4, answer in the cycle after the refill | not met: refill in t+5 and answer in t+6 with four or five probes, refill in t+6 and answer in t+7 with six (see known issues) | `make test` (l2tlb: hold_in_probe_window_target) |
| Refill interval, 40-cycle memory, Sv39 and Sv48 | at most 16 cycles | 12.9 cycles | `make test` (top: walk_throughput) |
| Refill interval, Sv39 over Sv39x4 and Sv48 over Sv48x4 | at most 16 cycles | 13.4 cycles each | `make test` (top: walk_throughput) |
| Idle four-instance shootdown, every initiator, epoch wrap included, no ownership check in progress | 48 cycles | 15 to 16 cycles, also with walks in flight held at a PTE read | `make test` (top: shootdown_idle_target, system: idle_shootdown_target, progress: shootdown_targets_with_walks) |
| Idle shootdown with ownership checks in progress on every instance, 40 and 200 cycles of memory latency | 48 cycles | 16 cycles; 18 cycles with a data-page check at another instance (the L2-5 case) | `make test` (progress: shootdown_targets_with_walks, system: l2_5_check_across_shootdown) |
| Bump wait at the monitor port, with no check sent again, with one, and with four at once (five to eight are not reached, see known issues) | 32 and 3(L + 16) + 32 cycles, plus two wait states | 3 wait states; 48 and 208 wait states at 40 and 200 cycles of memory latency, with one and with four | `make test` (system: two_bumps_in_one_check, bump_wait_with_checks_sent_again) |
| DONE after a stream of EPOCH_BUMPs of the shot-down enclave on every instance | 48 cycles after the last one completes | DONE came within the stream, 59 and 299 cycles before its end | `make test` (system: done_stream) |
| Shootdown with accesses outstanding, after the last retire token | 8 cycles | 4 to 8 cycles, also with walks running, with ownership checks in progress on every instance, in the L2-5 case with another enclave parked at its wrap, and for translations loaded into a response register in the bump cycle | `make test` (top: shootdown_traffic_target, system: traffic_shootdown_target, l2_5_check_across_shootdown, progress: shootdown_targets_with_walks, parked_wrap_lets_others_pass, top: rt4_shootdown_waits_for_loaded_translation) |
| Walks while two monitors hand host pages out, nine mode pairs on four nodes | every walk finishes, none restarted | all finish, none restarted; worst walk 2,522 and 10,837 cycles, worst bump wait 105 and 413, worst DONE 118 and 436, at 40 and 200 cycles of memory latency | `make test` (progress: handout_storm_latency40, handout_storm_latency200) |
| Walks under fences of other contexts every 50 cycles | none restarted | none restarted, worst walk 1,356 cycles, worst fence 132 cycles | `make test` (progress: other_context_fences) |
| Clock, each unit laid out, slow and fast corners | 80 MHz, no negative setup or hold slack, no slew, capacitance or fanout violation | met by every unit and part at both corners with every port timed against its own clock tree, with no slew, capacitance or fanout violation, and the layout report passes (table below), on commit 05f5db4 | `make pnr` |
| Clock, full design, slow corner, before layout | 80 MHz (12.5 ns) | layout estimate met with 0.06 ns to spare, its latest path from the core's load request into an SRAM-side channel register (known issue l1-through-paths); worst slack before repair -4.128 ns, from the SRAM side's background wait counter through the lookup grant to the macros' address pins, on commit 05f5db4, the same figures as on commit 20ac0ea | `make synth` |
| Synthesized netlist from unknown state | every control output known through reset, one top-level test passes | 31 control outputs known in each of 4 reset cycles and the 64 cycles after, and first_cycle_after_reset passes on four instances, on the netlist of commit 05f5db4 | `make gate` |
| Line and branch coverage of the RTL, and the test plan's cover points | 90%, every cover point | 94.6% of lines and 95.2% of branches, no exclusions, 23 of 23 cover points, on the named list of thirteen tests in `dv/coverage.mk`, in the CI run of commit 8f7dc5e | `make coverage` |
| Covergroups of the run-time parameter range | every bin hit or excluded with a reason | 188 of 188 bins hit, 2 impossible crosses excluded with their reasons, on the same list, commit 8f7dc5e | `make coverage` |
| Deliberate one-line RTL faults | each killed, proved equivalent or waived, at most two waived | 33 rows (the 30 drawn rows and m16, m17 and m28, which had left undecided with their lines and came back on the lines that now do their jobs): 24 killed, 8 proved equivalent, 1 waived (m41, a macro pin that no RTL bench builds), none surviving, in the CI run of commit 8f7dc5e, where m32 follows its line in the L1 slots to line 233. After the L2 lookup change, the rows on its files were run again: m06 and m37 killed on commit 400563a, and the miter proofs on commit 7504c6f, whose RTL 400563a keeps (m09 by an invariant miter of the L2 array in 205 s, m40 by the L2 array miter in 440 s, and m16, m17 and m28 by a miter of the L2's SRAM side in 55, 36 and 43 s, and again in 62, 16 and 21 s on commit 7f66c2c, after each L2 channel's ready became a register of its own and the SRAM fill came from the miss queue only), with every control found different. The equivalence checker proved m16, m17 and m28 again on the RTL of commit 400563a, in 2,105, 910 and 1,368 s of its own wall-clock count, and found m22 different, but was not run on the SRAM side of 7f66c2c. The other proofs ran outside CI on the RTL of commit 10b70c3, whose units they cover have not changed since: m21 and m36 by the L1 array miter at both L1 sizes, and m20 by the equivalence checker. m21 counted as killed until its miter proved it equivalent, because the test's failure on it came from the simulator (see `tools/`) | `make mutants`, `make mutants UNITS="m06 m37"`, `make mutant-equiv-ID`, `make mutant-equiv-control-m22`, `make mutant-proof-ID`, `make mutant-proof-control-ID` |
| Protocol models | no error | no error (2,330,729 and 6,524 states) | `make model` |
| Formal proofs | pass | 8 of 8 pass: AXI ID pool, miss queue, epoch unit and ring message conservation unbounded; ring acknowledgments bounded at 30 cycles, the ring's 24-cycle DONE bound checked to a depth of 34 cycles for shootdowns accepted in cycles 6 to 8, ownership staleness, marked checks and the freshness of every answer naming no enclave bounded at 14 (a check merged onto an older read answers past that depth, see known issues), the epoch proof with the rule that a previous counter rises only in its bump cycle or by a translation loaded then, and a cover run of the ownership harness that reaches its four freshness covers at a depth of 15, in the CI run of commit 8f7dc5e | `make formal` |
| CI run time on a clean clone with an empty HOME | 30 minutes on an idle 8-core machine, 75 minutes held to two cores | 22.2 minutes (1,330 s of steps) on the idle 8-core machine, and 43.8 minutes (2,623 s of steps) held to two cores with the other six idle, both on commit 8f7dc5e and passing (see CI time) | `env -i PATH="$PATH" HOME= CI=true bash .ci/run`, the two-core run under `taskset -c 0,1` |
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
cells after layout at those sizes, so it is also laid out in three pieces:
one walker with its G-stage translator alone at full size
(`pgo_ptw_walker`), the walk caches at the layout sizes (`pgo_pwc`), and
the rest (completion slots and arbiters) with the walkers and walk caches
cut out as ports, also at the layout sizes (`pgo_ptw_rest`). The ports
between those three pieces have budgets of their own, but no layout times
a walker's lookup through the walk caches whole. The two L1s are laid out
whole at the layout sizes, although they too hold more than 40,000 cells
after layout. The L2 TLB is laid out at full size in four parts
(`pnr/units.mk`), cut at registers: the SRAM side (channels, grant, fill and
sweep registers, the 18 dual-port SRAM macros, the way compare and its
outcome registers), the superpage array with its outcome registers, the
answer stage with the miss queue, and the rest with the other three cut out
as ports.

Every port of a unit or part laid out alone, the block's own ports
included, is timed against that unit's own clock tree: its delays count
from the clock pin of one of its flops, which the layout moves, once the
tree is built and again on the global routes, to the flop nearest the
middle of the flops at its ports. The SDC gives every port between two
units, and between two parts of the L2, the budget of its register split,
with a 0.10 ns bound on the skew between two units' references added to
the receiving side (the design notes' Clock section explains it).
`make pnr-report` lists every port's delays and reference, each unit's
reference arrival at both corners and the spread between them, and the
shares of every cut between units, between the L2's parts and between the
walkers' pieces. It takes every unit and part of `pnr/units.mk`, and it
fails on any of them with:

- a step (synthesis, layout or equivalence check) that did not run in the
  latest `make pnr`, a layout that failed or timed out, or a sign-off
  figure, constraint or netlist that is missing or not understood
- negative setup or hold slack at the slow or fast corner (a slack printed
  as -0.000 included), a setup or hold TNS other than zero, or no timed path
- a clock period, in the SDC or at sign-off, other than the required 80 MHz
- a clock uncertainty or transition at sign-off other than the SDC's, or a
  unit signed off on the ideal clock (its clock not propagated, or fewer
  registers at sign-off than flops, latches and macros in its netlist)
- a command in a unit's sign-off constraints that the SDC does not state,
  such as a timing exception or a design rule limit, an output load or
  input driving cell other than the SDC's, or a port delay on one edge only
- any maximum slew, capacitance or fanout violation at either corner, in
  the sign-off reports or in the timer's own counts, or a list of violating
  pins that disagrees with the sign-off figures
- any router DRC violation, unrouted net or open in the routed wiring
- a routed netlist that was not proved equal to its RTL
- a port, other than the clock, without a maximum or a minimum delay or
  counted from another origin, or no reference register
- cut shares that do not add up, bit by bit, a cut port on no laid-out
  unit or part, a port whose width in the top differs from its own
  layout's, a part of a unit laid out in parts without a layout result, or
  the L2 answer's status bits without their own time
- a skew between the units' references over the SDC's bound

Every step of a unit first removes what it and the later steps wrote
before and stamps the token of its `make pnr` pass, so the report never
reads a figure of an earlier run. A narrower `PNR_UNITS` lays out fewer
units, and the report then fails on the others.
Antennas are repaired by the flow but not checked by the report.

The references spread from 0.33 to 1.55 ns at the slow corner. Balanced at
the slow corner, they leave 0.030 ns of skew between units at the fast one,
within the 0.10 ns bound (`make pnr-report`). No layout of the assembled
block checks that its tree balances them within the bound, so that balance
is an assumption of laying the block out unit by unit.

| unit | size | setup slow (ns) | hold slow (ns) | setup fast (ns) | hold fast (ns) | cells | area (um2) | macros | commit |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| pgo_itlb | layout size | 0.160 | 0.470 | 1.493 | 0.182 | 49,238 | 663,267 | 0 | 05f5db4 |
| pgo_dtlb | layout size | 0.185 | 0.458 | 1.479 | 0.170 | 57,541 | 698,972 | 0 | 05f5db4 |
| pgo_epoch | full | 0.015 | 0.410 | 1.399 | 0.181 | 29,964 | 356,257 | 0 | 05f5db4 |
| pgo_ptw (with walk caches) | layout size | 0.995 | 0.525 | 1.573 | 0.153 | 53,486 | 799,026 | 0 | 05f5db4 |
| pgo_ptw_walker | full, alone | 0.074 | 0.474 | 0.557 | 0.184 | 6,631 | 92,157 | 0 | 05f5db4 |
| pgo_pwc | layout size | 0.850 | 0.433 | 1.517 | 0.175 | 17,974 | 281,709 | 0 | 05f5db4 |
| pgo_ptw_rest | layout size | 0.049 | 0.463 | 0.542 | 0.152 | 31,404 | 421,908 | 0 | 05f5db4 |
| pgo_own | layout size | 0.121 | 0.467 | 0.572 | 0.190 | 38,582 | 575,528 | 0 | 05f5db4 |
| pgo_sdn | full | 0.310 | 0.325 | 1.055 | 0.194 | 3,877 | 54,621 | 0 | 05f5db4 |
| pgo_axi | full | 0.252 | 0.348 | 0.913 | 0.195 | 3,559 | 52,198 | 0 | 05f5db4 |
| pgo_regs | full | 0.693 | 0.412 | 1.456 | 0.193 | 3,188 | 47,307 | 0 | 05f5db4 |
| pgo_fault | full | 0.789 | 0.448 | 1.490 | 0.179 | 7,626 | 111,342 | 0 | 05f5db4 |
| pgo_l2tlb rest | full | 0.077 | 0.044 | 0.324 | 0.018 | 2,263 | 21,958 | 0 | 05f5db4 |
| pgo_l2tlb answer stage | full | 0.234 | 0.402 | 1.361 | 0.165 | 28,038 | 422,129 | 0 | 05f5db4 |
| pgo_l2tlb SRAM side | full | 0.361 | 0.364 | 1.348 | 0.115 | 181,741 | 4,158,037 | 18 | 05f5db4 |
| pgo_l2tlb superpage array | full | 0.399 | 0.441 | 1.434 | 0.166 | 140,705 | 1,664,961 | 0 | 05f5db4 |

Every row comes from one clean run on commit 05f5db4, `make synth` and then
`make pnr`, which took 9 and 32 minutes of wall time on an 8-core machine.
The commits after it change only the layout report, the checkers, the
testbench and the documents, which no layout reads, so no unit was laid out
again after them. The layout report as it now stands, which pairs every bit
of a cut between units and reads each unit's sign-off constraints whole,
was run on that run's layouts and top netlist with the arguments of
`make pnr-report` and passes too.
Every routed unit and part has no router DRC violation, no unrouted net and
no open in its wiring, and none has a maximum slew, capacitance or fanout
violation at either corner. The equivalence checker found each routed
netlist equal to its RTL at the ports, the parts of the L2 and of the
walkers' unit compared with the other pieces at their pins and the SRAM
macros at theirs. That check pairs registers freely and lets the RTL's
registers start in any state, so it says nothing about the state after
reset, which `make gate` covers for the full netlist.

The instruction TLB's worst path (+0.160 ns) runs from the core's fetch
request through a compare to the offer of a new miss, one of the two paths
with logic on both sides of a unit boundary (known issue l1-through-paths).
The data TLB's worst path (+0.185 ns) runs from an entry bit of the L2
answer through a compare to the same offer, so the other such path, from
the answer's status to the offer, keeps at least as much.

The SRAM side's worst path (+0.361 ns) runs from the instruction TLB's
offer into a channel's entry register. Every read-data pin of its macros
stays within its capacitance limit at both corners, since the floorplan
keeps a strip of cell rows open below each macro for the first buffers of
those pins (the design notes give the reason). The smallest capacitance
margin in the part's final report from the flow is 0.006 pF, on a pin
whose limit is 0.3 pF.

`make synth` reports 626,113 cells, 78,212 registers and 10,935,256 um2 for
the full design before layout, on commit 05f5db4, the same figures as on
commit 20ac0ea. Its worst slack is taken with ideal clocks and wires by
fan-out before any buffering: -4.128 ns, from the SRAM side's background
wait counter (`u_l2tlb.u_sram.u_issue.wait_q[0]`) through the lookup grant
to the address pins of the 18 macros. In the SRAM side's layout, which
buffers that fan-out, no path into a macro misses. The layout estimate,
which counts wires, the clock tree and repair, meets 12.5 ns with 0.06 ns
to spare, and its latest path runs from the core's load request into an
SRAM-side channel's entry register, one of the two paths with logic on both
sides of a unit boundary (known issue l1-through-paths). It turns 367
register bits into constants by its own count, 430 by its register record,
and the design notes' Constant registers section gives each group and its
reason. `make gate` passes on this netlist (2 of 2 tests).

### CI time

`.ci/run` prints each step's wall and CPU time (user and system). Both runs
below are of commit 8f7dc5e on a clean clone with an empty HOME (`git clone`,
then `env -i PATH="$PATH" HOME= CI=true bash .ci/run`) on an 8-core machine
with nothing else running. The two-core run was held to two cores with
`taskset -c 0,1` while the other six stayed idle. From start to end, install
included, they took 1,332 s and 2,626 s. Both passed, each with 678 tests
passed and none failed, 8 of 8 proofs, the coverage figures of the Results
table and 33 mutant rows decided.

| step | 8 cores: wall (s) | CPU (s) | two cores: wall (s) | CPU (s) |
| --- | --- | --- | --- | --- |
| lint | 16 | 50 | 31 | 57 |
| elab | 1 | 2 | 2 | 2 |
| test | 308 | 2,289 | 1,170 | 2,334 |
| formal | 637 | 1,273 | 593 | 1,048 |
| coverage | 342 | 1,309 | 761 | 1,471 |
| mutants | 26 | 171 | 66 | 126 |
| all | 1,330 | 5,094 | 2,623 | 5,038 |

## Known issues

The project keeps one known-issues list, `dv/known_issues.txt`, with a line
and a reason for each failing test, surviving mutant, missed target, part
not built yet and known weakness of the design. Failing tests and surviving
mutants on it are reported on every run and do not fail it.
