# Poggio-MMU timing constraints, one 80 MHz core clock at the slow corner

set clock_period 12.5
set clock_port [get_ports clk_i]

create_clock -name clk_i -period $clock_period $clock_port

# Clock quality before the clock tree is built
# The setup uncertainty covers the core clock's jitter and the skew that the
# clock tree will add. Hold keeps a smaller margin for skew only.
set_clock_uncertainty -setup 0.30 [get_clocks clk_i]
set_clock_uncertainty -hold 0.10 [get_clocks clk_i]
set_clock_transition 0.20 [get_clocks clk_i]

# Port electrical environment
# Each input is driven by a small buffer at the neighbour's boundary, and each
# output drives a short route and a few gate inputs (about 20 fF).
set data_inputs [all_inputs -no_clocks]
set_driving_cell -lib_cell sg13g2_buf_2 -pin X $data_inputs
set_load 0.020 [all_outputs]

# Default budget between units
# This applies only when one unit is synthesized alone, where each port faces
# another unit of the block. We assume the other side spends a third of the
# period on its own logic, so a path through the unit keeps a third for itself.
# The earliest arrival is a flop's clock-to-output right at the boundary.
set_input_delay -max [expr {$clock_period * 0.33}] -clock clk_i $data_inputs
set_input_delay -min 0.20 -clock clk_i $data_inputs
set_output_delay -max [expr {$clock_period * 0.33}] -clock clk_i [all_outputs]
set_output_delay -min -0.10 -clock clk_i [all_outputs]

# The budgets below replace the default on the ports of the whole block.

# Core requests, retire tokens, fences and context writes
# The core launches these from the register at the end of its address stage,
# so they arrive after clock-to-output and the route into the block.
set core_inputs [get_ports -quiet core_*_i]
if {[llength $core_inputs] > 0} {
  set_input_delay -max 2.50 -clock clk_i $core_inputs
  set_input_delay -min 0.20 -clock clk_i $core_inputs
}

# Core responses, ready and enclave ID
# Responses and ready feed the core's own memory-stage selection and stall logic,
# which needs about 40% of the cycle before its registers.
set core_outputs [get_ports -quiet core_*_o]
if {[llength $core_outputs] > 0} {
  set_output_delay -max [expr {$clock_period * 0.40}] -clock clk_i $core_outputs
  set_output_delay -min -0.10 -clock clk_i $core_outputs
}

# Monitor port
# The APB bridge decodes the address and selects among its completers before
# PSEL and the write data reach us, and muxes PRDATA back on the return path.
set apb_inputs [get_ports -quiet apb_*_i]
if {[llength $apb_inputs] > 0} {
  set_input_delay -max 4.00 -clock clk_i $apb_inputs
  set_input_delay -min 0.20 -clock clk_i $apb_inputs
}
set apb_outputs [get_ports -quiet apb_*_o]
if {[llength $apb_outputs] > 0} {
  set_output_delay -max 4.00 -clock clk_i $apb_outputs
  set_output_delay -min -0.10 -clock clk_i $apb_outputs
}

# Memory port
# The interconnect places a register slice at each manager port, so both
# directions see a flop with its route and the slice's handshake logic.
set axi_inputs [get_ports -quiet axi_*_i]
if {[llength $axi_inputs] > 0} {
  set_input_delay -max 3.00 -clock clk_i $axi_inputs
  set_input_delay -min 0.20 -clock clk_i $axi_inputs
}
set axi_outputs [get_ports -quiet axi_*_o]
if {[llength $axi_outputs] > 0} {
  set_output_delay -max 3.00 -clock clk_i $axi_outputs
  set_output_delay -min -0.10 -clock clk_i $axi_outputs
}

# Shootdown ring
# Each link runs from one instance's output register to the next one's input
# register, across the die. We give each side 40% for the long route.
set ring_inputs [get_ports -quiet {ring_i ring_quiesce_i}]
if {[llength $ring_inputs] > 0} {
  set_input_delay -max [expr {$clock_period * 0.40}] -clock clk_i $ring_inputs
  set_input_delay -min 0.20 -clock clk_i $ring_inputs
}
set ring_outputs [get_ports -quiet ring_o]
if {[llength $ring_outputs] > 0} {
  set_output_delay -max [expr {$clock_period * 0.40}] -clock clk_i $ring_outputs
  set_output_delay -min -0.10 -clock clk_i $ring_outputs
}

# Node ID strap
# The strap is tied at integration and never changes while the block runs, but
# we still time it with a small budget instead of cutting its paths.
set strap_inputs [get_ports -quiet node_id_i]
if {[llength $strap_inputs] > 0} {
  set_input_delay -max 1.00 -clock clk_i $strap_inputs
  set_input_delay -min 0.00 -clock clk_i $strap_inputs
}

# Reset
# The reset is released by a synchronizer flop outside the block on this clock,
# so its release is timed as a recovery check like a data input.
set reset_inputs [get_ports -quiet rst_ni]
if {[llength $reset_inputs] > 0} {
  set_input_delay -max 2.50 -clock clk_i $reset_inputs
  set_input_delay -min 0.20 -clock clk_i $reset_inputs
}

# Interrupt
# The platform's interrupt controller registers the line after a route.
set irq_outputs [get_ports -quiet irq_o]
if {[llength $irq_outputs] > 0} {
  set_output_delay -max 3.00 -clock clk_i $irq_outputs
  set_output_delay -min -0.10 -clock clk_i $irq_outputs
}
