# Poggio-MMU timing constraints, one 80 MHz core clock at the slow corner

set clock_period 12.5
set setup_uncertainty 0.30
set clock_port [get_ports clk_i]

create_clock -name clk_i -period $clock_period $clock_port

# Clock quality before the clock tree is built
# The setup uncertainty covers the core clock's jitter and the skew that the
# clock tree will add. Hold keeps a smaller margin for skew only.
set_clock_uncertainty -setup $setup_uncertainty [get_clocks clk_i]
set_clock_uncertainty -hold 0.10 [get_clocks clk_i]
set_clock_transition 0.20 [get_clocks clk_i]

# Port electrical environment
# Each input is driven by a small buffer at the neighbour's boundary, and each
# output drives a short route and a few gate inputs (about 20 fF).
set data_inputs [all_inputs -no_clocks]
set_driving_cell -lib_cell sg13g2_buf_2 -pin X $data_inputs
set_load 0.020 [all_outputs]

# Unit reference register
# A unit laid out alone has a clock tree of its own, which the block's tree
# balances against the other units' trees. So every port delay of a unit
# counts from the clock pin of one of its registers (-reference_pin), and
# the timer adds that pin's propagated arrival to the delay, the late one
# for setup and the early one for hold, at each corner. Before the clock
# tree is built every register sees the ideal clock, so we name the register
# that sorts first here. Once the tree is built, and again on the global
# routes, the layout moves every port to the flop whose arrival is nearest
# the middle of the flops at the unit's ports. A unit without registers
# (the rest of the L2) keeps the ideal clock, which cancels out for a
# signal that only passes through it. Synthesis runs before any tree and
# sets PGO_IDEAL_CLOCK, so it reads every budget on the ideal clock, which
# gives the same times and leaves any line it cannot apply in plain sight.
set unit_reference {}
set register_clocks {}
foreach pin [all_registers -clock_pins] {
  set name [get_full_name $pin]
  if {[string match */CLK $name]} {
    lappend register_clocks $name
  }
}
set unit_has_registers [expr {[llength $register_clocks] > 0}]
if {$unit_has_registers && ![info exists ::env(PGO_IDEAL_CLOCK)]} {
  set unit_reference [list -reference_pin [get_pins [lindex [lsort $register_clocks] 0]]]
}

# Skew between two units' references
# The block's tree balances the units' reference registers to within this
# bound, which no layout of one unit can see. It goes into the uncertainty
# of every cut between two units, or two parts of the L2, as a later setup
# arrival and an earlier hold arrival at the receiving side. A side without
# registers passes its inputs on, so the bound is taken where they end.
set skew_bound 0.10
set receiving_skew [expr {$unit_has_registers ? $skew_bound : 0.0}]

proc input_budget {latest earliest ports} {
  global unit_reference
  if {[llength $ports] > 0} {
    set_input_delay -max $latest -clock clk_i {*}$unit_reference $ports
    set_input_delay -min $earliest -clock clk_i {*}$unit_reference $ports
  }
}

proc output_budget {latest earliest ports} {
  global unit_reference
  if {[llength $ports] > 0} {
    set_output_delay -max $latest -clock clk_i {*}$unit_reference $ports
    set_output_delay -min $earliest -clock clk_i {*}$unit_reference $ports
  }
}

# Earliest arrival on every port
# A flop's clock-to-output right at the boundary, which the budgets below keep.
set earliest_in 0.20
set earliest_out -0.10
set_input_delay -min $earliest_in -clock clk_i {*}$unit_reference $data_inputs
set_output_delay -min $earliest_out -clock clk_i {*}$unit_reference [all_outputs]

# Core requests, retire tokens, fences and context writes
# The core launches these from the register at the end of its address stage,
# so they arrive after clock-to-output and the route into the block.
set core_inputs [get_ports -quiet core_*_i]
input_budget 2.50 $earliest_in $core_inputs

# Core responses, ready and enclave ID
# Responses and ready feed the core's own memory-stage selection and stall logic,
# which needs about 40% of the cycle before its registers.
set core_outputs [get_ports -quiet core_*_o]
output_budget [expr {$clock_period * 0.40}] $earliest_out $core_outputs

# Monitor port
# The APB bridge decodes the address and selects among its completers before
# PSEL and the write data reach us, and muxes PRDATA back on the return path.
set apb_inputs [get_ports -quiet apb_*_i]
input_budget 4.00 $earliest_in $apb_inputs
set apb_outputs [get_ports -quiet apb_*_o]
output_budget 4.00 $earliest_out $apb_outputs

# Memory port
# The interconnect places a register slice at each manager port, so both
# directions see a flop with its route and the slice's handshake logic. The
# patterns name the five AXI channels only, not the manager's internal ports.
set axi_inputs [get_ports -quiet {axi_a*_i axi_w*_i axi_b*_i axi_r*_i}]
input_budget 3.00 $earliest_in $axi_inputs
set axi_outputs [get_ports -quiet {axi_a*_o axi_w*_o axi_b*_o axi_r*_o}]
output_budget 3.00 $earliest_out $axi_outputs

# Shootdown ring
# Each link runs from one instance's output register to the next one's input
# register, across the die. We give each side 40% for the long route.
set ring_inputs [get_ports -quiet {ring_i ring_quiesce_i}]
input_budget [expr {$clock_period * 0.40}] $earliest_in $ring_inputs
set ring_outputs [get_ports -quiet ring_o]
output_budget [expr {$clock_period * 0.40}] $earliest_out $ring_outputs

# Node ID strap
# The strap is tied at integration and never changes while the block runs, but
# we still time it with a small budget instead of cutting its paths.
set strap_inputs [get_ports -quiet node_id_i]
input_budget 1.00 0.00 $strap_inputs

# Reset
# The reset is released by a synchronizer flop outside the block on this clock,
# so its release is timed as a recovery check like a data input.
set reset_inputs [get_ports -quiet rst_ni]
input_budget 2.50 $earliest_in $reset_inputs

# Interrupt
# The platform's interrupt controller registers the line after a route.
set irq_outputs [get_ports -quiet irq_o]
output_budget 3.00 $earliest_out $irq_outputs

# Budgets between units
# These apply when a unit is synthesized or laid out alone, where its ports
# face other units, and the full design times the same paths whole. Each
# signal between two units is one path cut at the port. The time given is
# when the signal is valid at the boundary, after the driving unit's
# reference. The rest of the period less the setup uncertainty becomes the
# driving unit's output delay, and the receiving unit takes the time plus
# the skew bound as its input delay. The timer takes the clock uncertainty
# off both sides, so the driving share (the time given) and the receiving
# share add up to exactly one period less the clock uncertainty and the skew
# bound. A signal that passes through a unit arrives later on its way out,
# so the chains below are read in order. Names are given without their _i
# or _o suffix, with both sides' spellings where they differ.
set path_time [expr {$clock_period - $setup_uncertainty}]

proc cut_budget {arrival outputs inputs} {
  global path_time earliest_in earliest_out receiving_skew
  output_budget [expr {$path_time - $arrival}] $earliest_out [get_ports -quiet $outputs]
  input_budget [expr {$arrival + $receiving_skew}] [expr {$earliest_in - $receiving_skew}] \
    [get_ports -quiet $inputs]
}

proc boundary {arrival names} {
  foreach name $names {
    cut_budget $arrival ${name}_o ${name}_i
  }
}

# Lanes and L1 slots
# A port's width in bits, counted on its bit ports
proc port_bits {name} {
  set count 0
  while {[llength [get_ports -quiet "${name}\[$count\]"]] > 0} {
    incr count
  }
  return $count
}

# The L2's lanes, from a port with one valid bit or two status bits a lane
proc lane_count {} {
  foreach {name bits_per_lane} {l2_tlb_lookup_valid_i 1 l2_tlb_lookup_valid_o 1 lane_valid_i 1
                                from_u_answer_answer_status_o 2} {
    set bits [port_bits $name]
    if {$bits > 0} {
      return [expr {$bits / $bits_per_lane}]
    }
  }
  error "no port gives the number of L2 lanes"
}

# One L1 slot's width, from a port with one slot a lane
proc slot_bits {} {
  foreach name {l2_tlb_compare_i l2_tlb_compare_o answer_slot_o from_u_answer_answer_slot_o} {
    set bits [port_bits $name]
    if {$bits > 0} {
      return [expr {$bits / [lane_count]}]
    }
  }
  error "no port gives the width of an L1 slot"
}

# A register's output at a port is valid after its clock-to-output (about
# 0.5 ns at the slow corner) and the output buffer and route to the edge of
# its unit. A register that feeds several units gets more for the longer net.
set register_out 2.00
set register_broadcast 2.50

# Context CSRs and monitor commands from the register block
# Every one of these leaves a register of the block (csr_q, the monitor
# registers, the APB access registers) through at most one gate. They feed
# the L1s' lookup context, the ownership checker's table address, the ring
# node's command registers, the epoch read-back select and the log writer.
boundary $register_broadcast regs_tlb_csr
boundary $register_out {regs_own_config regs_epoch_enclave regs_fault_config}
boundary $register_out {regs_sdn_bump_valid regs_sdn_bump_enclave regs_sdn_shootdown_valid}
boundary $register_out {regs_sdn_shootdown regs_sdn_timeout}

# The flush leaves the access and address-decode registers through the
# commit term. That term also takes the ring node's bump ready, which cannot
# change a flush because EPOCH_BUMP and the ownership registers decode
# different addresses, so that path is cut in the register block alone.
boundary 3.00 regs_own_flush
set bump_ready_in [get_ports -quiet sdn_regs_bump_ready_i]
set flush_out [get_ports -quiet regs_own_flush_o]
if {[llength $bump_ready_in] > 0 && [llength $flush_out] > 0} {
  set_false_path -from $bump_ready_in -to $flush_out
}

# Ring node to the register block and the epoch unit
# Bump ready is decided in the cycle of the monitor's offer (its enclave,
# parked or not) and feeds APB PREADY, so it gets 2.5 ns after the offer.
# Shootdown accept is the initiator's busy register, or its own command
# arriving in the same cycle. Status and the bump to the epoch unit are
# registers.
boundary 4.50 sdn_regs_bump_ready
boundary 3.50 sdn_regs_shootdown_accept
boundary $register_out {sdn_regs_status sdn_epoch_bump_valid sdn_epoch_bump_enclave}

# Epoch unit to the ring node and the register block
# Bump ready reads the offered enclave's previous counter and wrap state in
# the cycle of the offer, 4.5 ns after the offer's registers. The drained
# flags also count this cycle's captures of an old epoch, so they are given
# with the capture chain below. Read-back is the monitor's enclave select
# through the 64-way epoch and counter read.
boundary 6.50 epoch_sdn_bump_ready
boundary 5.50 epoch_regs_readback
boundary $register_out {epoch_parked epoch_regs_parked epoch_sdn_parked epoch_regs_underflow}

# Bump broadcast, hold and the busy flags
# The bump leaves registers and reaches every TLB level, the walkers, the
# ownership checker and the ring node. The busy flags, and the ownership
# checker's flag of checks sent again, are decodes of state registers, which
# the epoch unit registers after an OR.
boundary $register_broadcast {epoch_bump_valid epoch_bump}
boundary $register_out {epoch_hold epoch_tlb_accept l2_epoch_busy}
boundary 3.00 {own_epoch_busy own_epoch_resent ptw_epoch_busy tlb_epoch_busy itlb_epoch_busy dtlb_epoch_busy}

# Invalidations
# The fence queue's head entry is read through its pointer, and the L2's
# ready and busy are sweep state registers. Valid, command and ready reach
# both L1s, the L2 and the walkers, where each decides staleness from them.
boundary $register_broadcast {sdn_inval_valid sdn_inval l2_sdn_inval_ready}
boundary $register_out l2_sdn_inval_busy

# L1 offers to the L2 channels
# A new miss is offered in the cycle that it misses, so the offer follows
# the core request (2.5 ns), the compare with every entry and the merge with
# waiting slots, 5.5 ns in the L1. The L2 takes it into its channel's queue
# and reads its set's 64 KiB flag (a 256-to-1 read) in the remaining 4.2 ns.
boundary 8.00 {tlb_l2_req_valid itlb_l2_req_valid dtlb_l2_req_valid}
boundary 8.00 {tlb_l2_req itlb_l2_req dtlb_l2_req}

# L2 ready, compare, announcement, walk result and wake-up
# Ready is a compare of the channel's count register. The compare cycle's
# lane, the walk result and the wake-up leave registers, and the
# announcement reads the finished entry's slot masks through its index. The
# L1 turns them into its ports' ready and its slot state.
boundary $register_out {l2_tlb_req_ready l2_itlb_req_ready l2_dtlb_req_ready}
boundary $register_out {l2_tlb_compare_valid l2_tlb_compare l2_tlb_lookup_valid}
boundary $register_out {l2_tlb_walk_valid l2_tlb_walk_resp l2_tlb_wake_valid l2_tlb_wake}
boundary $register_broadcast {l2_tlb_announce_valid l2_tlb_announce}

# Answer cycle and counts
# The L2's answer status follows the bump and invalidation broadcast and the
# outcome registers of its parts through the stale check and the miss
# queue's join, take or refuse, and is valid 5.5 ns in. The entry is one
# select of the two outcome registers and the slot is a register, so they
# are valid 3.5 ns in. The superpage hit drives the select of every entry
# bit, and in the first layout of the rest that fan-out needed 1.2 ns. The L1 decodes the status, checks the entry, picks
# each port's answer, reads the tag from its own copy of the epochs and
# loads the response register in the time left. It also compares the entry
# with that cycle's requests and lets the status free or keep a slot on the
# way to a new miss offer, which is due at 8.0 ns (below). The response
# register feeds the core and, in the next cycle, the epoch unit's count,
# and the drained flags to the ring node decode the epoch unit's counter and
# bump registers.
set answer_status_time 5.50
boundary $answer_status_time l2_tlb_lookup_resp
boundary $register_broadcast {tlb_epoch_count_valid tlb_epoch_count_tag}
# The L1s drive that count from their core response ports, so those ports
# leave the response register by the count's time, earlier than the core
# needs them.
cut_budget $register_broadcast {core_fetch_resp_valid_o core_fetch_resp_o core_load_resp_valid_o
  core_load_resp_o core_store_resp_valid_o core_store_resp_o} {}
boundary 5.00 epoch_sdn_prev_zero

# Each lane of the answer holds an L1 slot (the TLB bit and the slot
# number), the two status bits and the entry, from the top down, and all
# but the status get the entry's earlier time. The status bits are found
# from the lane count and the width of a port that carries one slot per
# lane, so that no slot width is written here twice.
set answer_entry_time 3.50
set answer_status_bits 2
set answer_bits [port_bits l2_tlb_lookup_resp_o]
set answer_name l2_tlb_lookup_resp_o
if {$answer_bits == 0} {
  set answer_bits [port_bits l2_tlb_lookup_resp_i]
  set answer_name l2_tlb_lookup_resp_i
}
if {$answer_bits > 0} {
  set lane_bits [expr {$answer_bits / [lane_count]}]
  set status_low [expr {$lane_bits - [slot_bits] - $answer_status_bits}]
  for {set index 0} {$index < $answer_bits} {incr index} {
    set offset [expr {$index % $lane_bits}]
    if {$offset < $status_low || $offset >= $status_low + $answer_status_bits} {
      cut_budget $answer_entry_time "l2_tlb_lookup_resp_o\[$index\]" "l2_tlb_lookup_resp_i\[$index\]"
    }
  }
}

# Violation log records
# The L1 registers each record a cycle after its faulting response, and the
# log writer queues it in registers of its own.
boundary $register_out {tlb_fault_log_valid itlb_fault_log_valid dtlb_fault_log_valid}
boundary $register_out {tlb_fault_log itlb_fault_log dtlb_fault_log}

# Miss queue and walkers
# The miss queue picks the walk to start among its entries and reads it out
# of their registers, 4.0 ns in. The walkers' ready follows their idle and
# restart state, and a finished walk is picked among the completion slots
# and read out of them, held off in bump and invalidation cycles, before the
# miss queue registers it.
boundary 4.00 {l2_ptw_walk_valid l2_ptw_walk_req}
boundary 5.00 ptw_l2_walk_ready
boundary 6.00 {ptw_l2_walk_valid ptw_l2_walk_resp}

# Walkers and the ownership checker
# Requests leave the walkers' two-entry buffer, read through its head
# pointer, and answers leave the checker's response registers. Ready is a
# free check slot and no hold.
boundary $register_out {ptw_own_req_valid own_ptw_resp_valid own_ptw_resp}
boundary 2.50 ptw_own_req
boundary 3.00 own_ptw_req_ready

# Reads to the AXI manager
# A walker's read is granted among the walkers and its address read out of
# the granted walker. The ownership checker reads its issue queue's head.
# The manager's ready for either follows its free read IDs and the other
# requester's valid, and its responses and write handshakes are registers.
boundary 4.50 ptw_axi_read_valid
boundary 6.00 ptw_axi_read
boundary $register_out own_axi_read_valid
boundary 3.50 own_axi_read
boundary 6.00 {axi_ptw_read_ready axi_own_read_ready}
boundary $register_out {axi_ptw_resp_valid axi_ptw_resp axi_own_resp_valid axi_own_resp}
boundary $register_out {fault_axi_write_valid fault_axi_write axi_fault_write_done}
boundary $register_out {axi_fault_write_error fault_regs_status}
boundary 2.50 axi_fault_write_ready

# Parts of the L2 TLB
# These apply when the L2 is laid out in parts. The SRAM side, the
# superpage array and the answer stage are laid out alone with their own
# port names, and the rest of the L2 meets them on ports named after the
# part's instance and pin (from_ for the part's outputs, to_ for its
# inputs). Each line gives the time at the cut, then the driving side's
# ports and the receiving side's. A signal between two parts passes
# through the rest on its way, and we give the rest 0.5 ns for those
# buffers and routes, so such a signal has two lines. A signal that goes
# straight out of the L2, or comes straight in, keeps the L2's own budget
# above. Like a unit, each part counts its delays from its own reference
# register, and the rest, which has no registers, passes the references
# through on the ideal clock.
set rest_passage 0.50

# Channel heads to the superpage compare
# The oldest request of each channel is a register of its queue. The
# superpage array compares it with every entry and registers its first match.
cut_budget $register_out head_req_o from_u_sram_head_req_o
cut_budget [expr {$register_out + $rest_passage}] {to_u_super_probe_vpn_i to_u_super_probe_ctx_i} \
  {probe_vpn_i probe_ctx_i}

# Lanes in their compare cycle
# The lane registers of the SRAM side reach the L1 as the compare cycle's
# slot, so the SRAM side gives them by the L2's register budget. Valid goes
# straight to the other parts. The rest passes the request, stale mark and
# channel on to the superpage search and the answer stage's registers.
cut_budget $register_out lane_valid_o {search_valid_i lane_valid_i}
cut_budget $register_out {lane_req_o lane_stale_o lane_channel_o} \
  {from_u_sram_lane_req_o from_u_sram_lane_stale_o from_u_sram_lane_channel_o}
cut_budget [expr {$register_out + $rest_passage}] \
  {to_u_answer_lane_req_i to_u_answer_lane_stale_i to_u_super_search_skip_i to_u_super_search_channel_i} \
  {lane_req_i lane_stale_i search_skip_i search_channel_i}

# The port bit and the L1 slot at the top of each lane's request also form
# the L2's compare port, so they leave the SRAM side on the L2's own wires
# and reach the answer stage with no buffer of the rest between, like valid.
set lane_bits [expr {[port_bits lane_req_i] / max(1, [port_bits lane_valid_i])}]
for {set index 0} {$index < [port_bits lane_req_i]} {incr index} {
  if {$index % $lane_bits >= $lane_bits - [slot_bits]} {
    cut_budget $register_out {} "lane_req_i\[$index\]"
  }
}

# Outcomes in the answer cycle
# Both outcomes leave registers. The answer stage decides the status from
# their hit bits, and the rest selects the superpage entry ahead of the
# SRAM one for the L2's answer port.
cut_budget $register_out {hit_o entry_o} \
  {from_u_sram_hit_o from_u_sram_entry_o from_u_super_hit_o from_u_super_entry_o}
cut_budget [expr {$register_out + $rest_passage}] {to_u_answer_sram_hit_i to_u_answer_super_hit_i} \
  {sram_hit_i super_hit_i}

# Answer status
# The answer stage follows the hit bits and that cycle's bump or
# invalidation through the stale check and the miss queue's join, take or
# refuse, 2.5 ns after the hit bits arrive. The rest passes the status to
# the L2's answer port in what is left of its budget. Valid and the slot
# are registers.
cut_budget $register_out answer_valid_o {}
cut_budget $register_out answer_slot_o from_u_answer_answer_slot_o
cut_budget 5.00 answer_status_o from_u_answer_answer_status_o

# Fills
# The miss queue's fill flags are decodes of its entry registers and the
# entries are registers. The SRAM side and the superpage array each pick
# the oldest fill of their own kind, load it into their fill registers and
# free the queue entry in the same cycle. The SRAM side also picks a walk
# result in the cycle that it arrives (6.0 ns in), so its free follows that
# pick by 1.5 ns. The pick is held off by the broadcast, and the rest ORs the
# two frees before the queue registers them.
cut_budget $register_out {fill_sram_o fill_super_o} {from_u_answer_fill_sram_o from_u_answer_fill_super_o}
cut_budget [expr {$register_out + $rest_passage}] {to_u_sram_fill_sram_i to_u_super_fill_super_i} \
  {fill_sram_i fill_super_i}
cut_budget $register_out fill_entry_o from_u_answer_fill_entry_o
cut_budget [expr {$register_out + $rest_passage}] {to_u_sram_fill_entry_i to_u_super_fill_entry_i} \
  fill_entry_i
cut_budget 7.50 fill_release_o {from_u_sram_fill_release_o from_u_super_fill_release_o}
cut_budget [expr {7.50 + $rest_passage}] to_u_answer_fill_release_i fill_release_i

# Bumps and invalidations
# The broadcast reaches every part straight from the L2's ports, and the
# SRAM side's invalidation ready is a sweep register that the L2 also
# drives out, so these part inputs take the L2's own budgets.
boundary $register_broadcast {bump_valid bump inval}
cut_budget $register_broadcast {} inval_ready_i

# Pieces of the walkers' unit
# These apply when one walker (with its G-stage translator) and the walk
# caches are laid out alone and the rest of the walkers' unit (arbiters,
# ownership buffer, completion slots) meets them on ports named after the
# instance and pin, as the L2's parts do. The rest has registers of its
# own, so it counts from its own reference like any unit. The whole unit's
# layout times the same paths without the cuts.
proc piece_budget {arrival instance names} {
  foreach name $names {
    cut_budget $arrival [list ${name}_o to_${instance}_${name}_i] [list from_${instance}_${name}_o ${name}_i]
  }
}
set walker gen_walker_*_u_walker

# Walker requests and handover
# The idle flag, the walk cache lookup, the ownership check, the PTE read
# and the handover to a completion slot are decodes of the walker's state
# register and selects of its registers.
piece_budget $register_out $walker {walker_ptw_idle walker_pwc_lookup_valid walker_pwc_lookup}
piece_budget $register_out $walker {walker_own_req_valid walker_own_req walker_read_valid walker_read}
piece_budget $register_out $walker {walker_slot_valid walker_slot}

# Walker starts and staleness
# A walk starts in the cycle that the miss queue offers it (4.0 ns at the
# unit's port), on the lowest idle walker, and its request is that offer or
# a completion slot's restart. A walker's staleness compares its own
# context with that cycle's bump and invalidation (2.5 ns), and the walker
# ORs it with its stale register on the way to the fill drop and the slot.
piece_budget 5.00 $walker {ptw_walker_start_valid ptw_walker_start_req}
piece_budget 4.50 $walker ptw_walker_stale
piece_budget 5.50 $walker walker_ptw_stale

# Grants and answers to a walker
# The walk cache grant is a round-robin pick among the walkers' requests,
# and the ownership grant a pick among the walkers and the completion slots
# that also follows the fill of the two-entry buffer. The read grant
# follows the memory port's ready (6.0 ns). Each answer's valid decodes the
# tag of a register (the walk caches', the ownership checker's or the
# memory port's), and the answer passes through the rest's buffers to
# every walker.
piece_budget 3.50 $walker pwc_walker_lookup_grant
piece_budget 5.00 $walker own_walker_req_grant
piece_budget 7.00 $walker read_walker_grant
piece_budget 3.50 $walker {pwc_walker_resp_valid own_walker_resp_valid read_walker_resp_valid}
piece_budget 3.00 $walker {pwc_walker_resp own_walker_resp read_walker_resp}

# Walk cache fills
# A stage-1 fill follows the ownership answer (3.0 ns at the walker)
# through the table check, and a G-stage fill decodes the walker's PTE
# register. The G-stage leaf keeps its old value in a stale walker, so its
# fill data also follows the walker's staleness (4.5 ns) through a select
# of every leaf bit, which takes 1.5 ns with the buffers of that fan-out.
# The rest ORs the valids, which also select the fill of the one walker
# that makes it across every fill bit, and drops it when that walker is
# stale (5.5 ns). The walk caches only register the fill.
piece_budget 4.50 $walker {walker_pwc_s1_fill_valid walker_pwc_s1_fill walker_pwc_g_fill_valid}
piece_budget 6.00 $walker walker_pwc_g_fill
piece_budget 6.00 u_pwc {ptw_pwc_s1_fill_valid ptw_pwc_g_fill_valid}
piece_budget 6.50 u_pwc {ptw_pwc_s1_fill_drop ptw_pwc_g_fill_drop}
piece_budget 7.00 u_pwc {ptw_pwc_s1_fill ptw_pwc_g_fill}

# Walk cache lookups and answers
# The lookup is the round-robin pick among the walkers' requests and the
# picked walker's request, which the walk caches register. The answer
# leaves their registers.
piece_budget 3.50 u_pwc ptw_pwc_lookup_valid
piece_budget 4.00 u_pwc ptw_pwc_lookup
piece_budget $register_out u_pwc {pwc_ptw_resp_valid pwc_ptw_resp}

# Bumps and invalidations to the walk caches
# The walkers' unit ANDs the invalidation's valid with the L2's ready, and
# buffers the broadcast on its way to the walk caches and the walkers, so
# the walk caches alone (known by their lookup port) take these 1.0 ns
# after the broadcast.
set piece_broadcast [expr {$register_broadcast + 1.00}]
piece_budget $piece_broadcast u_pwc sdn_inval_taken
cut_budget $piece_broadcast {to_u_pwc_epoch_bump_i to_u_pwc_sdn_inval_i} {}
if {[llength [get_ports -quiet ptw_pwc_lookup_valid_i]] > 0} {
  boundary $piece_broadcast {epoch_bump sdn_inval}
}
