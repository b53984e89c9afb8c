# gatesyn script for one synthesis run at the slow corner
# Words: top, file list, constraints, output folder, then NAME=VALUE defines.

lassign $argv top file_list sdc_file out_dir
set defines [lrange $argv 4 end]

set pdk $::env(PDK_ROOT)/ihp-sg13g2/libs.ref
set cells $pdk/sg13g2_stdcell
set sram $pdk/sg13g2_sram
set ram_macro RM_IHPSG13_2P_256x32_c2_bm_bist

file mkdir $out_dir
set_thread_count [expr {[info exists ::env(SYNTH_THREADS)] ? $::env(SYNTH_THREADS) : 2}]

# Libraries, standard cells first because the first file sets the units
read_liberty -dont_use {sg13g2_lgcp_1 sg13g2_sighold sg13g2_slgcp_1 sg13g2_dfrbp_2} \
  $cells/lib/sg13g2_stdcell_slow_1p08V_125C.lib
read_liberty $sram/lib/${ram_macro}_slow_1p08V_125C.lib
read_lef -tech $cells/lef/sg13g2_tech.lef
read_lef -library $cells/lef/sg13g2_stdcell.lef
read_lef -library $sram/lef/${ram_macro}.lef

# Design
set rtl_options [list -top $top]
foreach define $defines {
  lappend rtl_options -define $define
}
if {[info exists ::env(SYNTH_BLACKBOXES)]} {
  foreach box $::env(SYNTH_BLACKBOXES) {
    lappend rtl_options -blackbox $box
  }
}

# The file list is read here so that its paths count from the repository root.
set sources {}
set handle [open $file_list]
foreach line [split [read $handle] "\n"] {
  set line [string trim [regsub {//.*$} $line ""]]
  if {$line ne ""} {
    lappend sources $line
  }
}
close $handle
read_rtl {*}$rtl_options {*}$sources

set_reset_inputs rst_ni
set_design_rules -same_polarity
set_tie_cells -high {sg13g2_tiehi L_HI} -low {sg13g2_tielo L_LO}
link_design $top
read_sdc $sdc_file

synthesize -effort high

write_verilog $out_dir/$top.v
write_register_record -declared $out_dir/registers.tsv

# Reports
report_results
report_checks -path_count 20 -format end
report_checks
report_checks -from [all_registers -clock_pins] -to [all_registers -data_pins] -path_count 20 -format end
report_checks -from [all_registers -clock_pins] -to [all_registers -data_pins]
report_design_area
report_cell_usage
report_memories

# Worst endpoints inside each instance named, so that one failing unit does not hide the rest
if {[info exists ::env(SYNTH_GROUPS)]} {
  foreach group $::env(SYNTH_GROUPS) {
    set ends [get_pins -quiet -hierarchical ${group}.*/D]
    if {[llength $ends] > 0} {
      puts "Group $group"
      report_checks -to $ends -path_count 5 -format end
    }
  }
}

