# Top-level failures seen on the design

Each case: stimulus, expected (from the reference model or the specification), seen. Test names
are functions of dv/top/test_top.py.

## F1 Guest-page fault reports the GPA without its page offset (fault_causes)
- Stimulus: node 0, V=1, vsatp Sv39, hgatp Sv39x4. VA 0x60000000 maps (stage 1, 4 KiB) to GPA
  0x40000000, whose G-stage leaf has U=0. Fetch of VA 0x600005f0.
- Expected: fault, cause 20, tval 0x600005f0, gpa_valid 1, gpa 0x400005f0 (the faulting guest
  physical address), implicit 0.
- Seen: cause 20, tval 0x600005f0, gpa_valid 1, gpa 0x40000000 (page offset cleared). Same for a
  G-stage leaf missing on a final GPA (walk_modes saw gpa 0x12a441000 for GPA 0x12a441200).
- Status: fault_causes passes on the later RTL; not seen again.

## F2 APB access whose setup phase is the first cycle after reset never completes (first_cycle_after_reset)
- Stimulus: node 0 reset (rst_ni low for 3 cycles). PSEL is raised at the clock edge that starts
  the cycle in which rst_ni is released (setup phase in the first cycle out of reset), PENABLE in
  the next cycle; read of ID (0x000).
- Expected: PREADY within a few cycles, PRDATA 0x50474f01.
- Seen: PREADY stays low (watched for 200 cycles) with PSEL and PENABLE held. The same read with
  its setup phase one, two or three cycles later completes normally. Seen on a build in which
  pgo_epoch and pgo_sdn were testbench stand-ins (they were not yet in rtl/).
  dr6_resets hit the same hang with a SHOOTDOWN write (0x030) whose setup phase is the first
  cycle after node 1's reset: cocotbext-apb reported no PREADY within 1000 cycles.
- Status: both pass once pgo_epoch is in the build, and on the full design; not seen again, so
  the hang may have come from the stand-ins.

## F3 VS-stage permission fault replaced by a guest-page fault (fault_priority, random traffic)
- Stimulus: node 1, V=1, vsatp Sv39 ASID 3, hgatp Sv39x4 VMID 6. VA 0x61000000 has a 4 KiB
  VS-stage leaf with R, W, A, D and no X, pointing to GPA 0x40000000, which has no G-stage leaf.
  Fetch of VA 0x61000010.
- Expected: cause 12 (instruction page fault), tval 0x61000010, gpa_valid 0. The VS-stage leaf
  is checked for the access before the final GPA goes through the G-stage.
- Seen: cause 20 (instruction guest-page fault), gpa 0x40000000. The random traffic hits the same
  with a 64 KiB NAPOT VS-stage leaf without X whose GPA page lacks a G-stage leaf.
- Status: fault_priority passes on the later RTL; not seen again.

## F4 Ports take requests with 239 or more accesses outstanding (outstanding_limit)
- Stimulus: node 0, three warm pages (one per port), retire tokens held. 100 requests on each of
  the fetch, load and store ports from one cycle on, all L1 hits.
- Expected: a port is ready only while the total outstanding is below 239, so with three ports
  taking one request each in the last ready cycle at most 241 accesses are outstanding.
- Seen: three ports accept in each cycle up to cycle 590, when 240 hits are already answered and
  unretired; the ports stop at 243 outstanding, and EPOCH_VALUE then reads current count 243. No
  counter passes 255, so this is a one-cycle lag against the interface text (Ready) rather than
  an overflow. Either the ready rule or the text needs to change. Seen on the full design.
- Status: the interface now stops the ports at 235 counted responses and allows up to 255;
  outstanding_limit checks that window and passes (peak 240).
