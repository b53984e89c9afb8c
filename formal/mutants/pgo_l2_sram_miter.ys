# Miter of the SRAM side of the L2 TLB and its mutated copy, as AIGER for ABC. The array is
# taken out of both: its outputs become inputs that both designs share, and the signals
# that drive it become outputs that the miter compares. Registers without a reset start at
# zero.
read_slang --top pgo_l2_sram --blackboxed-module pgo_l2_array rtl/pgo_pkg.sv rtl/pgo_l2_pkg.sv rtl/pgo_ram_2p.sv rtl/pgo_l2_array.sv rtl/pgo_l2_issue.sv rtl/pgo_l2_sweep.sv rtl/pgo_l2_sram.sv
hierarchy -top pgo_l2_sram
proc; flatten; delete pgo_l2_sram/u_array
expose -input pgo_l2_sram/w:read_set pgo_l2_sram/w:read_valid pgo_l2_sram/w:read_entry pgo_l2_sram/w:flag pgo_l2_sram/w:query_victim
expose pgo_l2_sram/w:array_enable pgo_l2_sram/w:array_write pgo_l2_sram/w:array_set pgo_l2_sram/w:source_set pgo_l2_sram/w:port_source pgo_l2_sram/w:array_ways pgo_l2_sram/w:array_entry pgo_l2_sram/w:stale pgo_l2_sram/w:flag_set pgo_l2_sram/w:fill_large_pending pgo_l2_sram/w:fill_set_q pgo_l2_sram/w:touch_valid pgo_l2_sram/w:touch_set pgo_l2_sram/w:touch_way pgo_l2_sram/w:flush pgo_l2_sram/w:sweep_clear
opt -fast; async2sync; dffunmap
rename pgo_l2_sram gold
design -stash gold
read_slang --top pgo_l2_sram --blackboxed-module pgo_l2_array rtl/pgo_pkg.sv rtl/pgo_l2_pkg.sv rtl/pgo_ram_2p.sv rtl/pgo_l2_array.sv @TREE@/pgo_l2_issue.sv @TREE@/pgo_l2_sweep.sv @TREE@/pgo_l2_sram.sv
hierarchy -top pgo_l2_sram
proc; flatten; delete pgo_l2_sram/u_array
expose -input pgo_l2_sram/w:read_set pgo_l2_sram/w:read_valid pgo_l2_sram/w:read_entry pgo_l2_sram/w:flag pgo_l2_sram/w:query_victim
expose pgo_l2_sram/w:array_enable pgo_l2_sram/w:array_write pgo_l2_sram/w:array_set pgo_l2_sram/w:source_set pgo_l2_sram/w:port_source pgo_l2_sram/w:array_ways pgo_l2_sram/w:array_entry pgo_l2_sram/w:stale pgo_l2_sram/w:flag_set pgo_l2_sram/w:fill_large_pending pgo_l2_sram/w:fill_set_q pgo_l2_sram/w:touch_valid pgo_l2_sram/w:touch_set pgo_l2_sram/w:touch_way pgo_l2_sram/w:flush pgo_l2_sram/w:sweep_clear
opt -fast; async2sync; dffunmap
rename pgo_l2_sram gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
miter -equiv -flatten gold gate miter
hierarchy -top miter
setundef -undriven -init -zero
opt -fast
techmap
dffunmap
techmap
aigmap
opt_clean
stat
write_aiger -zinit @AIGER@
