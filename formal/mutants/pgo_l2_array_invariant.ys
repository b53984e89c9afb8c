# Invariant miter of the L2 array and its mutated copy, as AIGER for ABC. Both copies lose
# their RAM and have their registers exposed as output ports, and the mutated copy reads
# them through cuts that the harness fills. A register missing from the two lists fails
# the check in each copy. The harness's assertions become one output, and every register
# starts at zero.
read_slang --top pgo_l2_array --blackboxed-module pgo_ram_2p rtl/pgo_pkg.sv rtl/pgo_l2_pkg.sv rtl/pgo_ram_2p.sv rtl/pgo_l2_array.sv
hierarchy -top pgo_l2_array
proc
flatten
delete pgo_l2_array/u_ram
select -set shared pgo_l2_array/w:valid_q pgo_l2_array/w:large_q pgo_l2_array/w:enclave_q pgo_l2_array/w:owner_q pgo_l2_array/w:plru_q pgo_l2_array/w:flag_q pgo_l2_array/w:read_set_q pgo_l2_array/w:copy_q pgo_l2_array/w:written_q pgo_l2_array/w:written_stale_q pgo_l2_array/w:touch_valid_q
select -set loaded pgo_l2_array/w:written_set_q pgo_l2_array/w:written_way_q pgo_l2_array/w:written_large_q pgo_l2_array/w:written_enclave_q pgo_l2_array/w:written_owner_q pgo_l2_array/w:touch_set_q pgo_l2_array/w:touch_way_q
select -assert-none pgo_l2_array/t:$*dff* @shared @loaded %u %ci1:+[Q] %d
expose -input pgo_l2_array/w:row_rdata
expose pgo_l2_array/w:row_wdata pgo_l2_array/w:row_wmask @shared @loaded
design -stash gold
read_slang --top pgo_l2_array --blackboxed-module pgo_ram_2p rtl/pgo_pkg.sv rtl/pgo_l2_pkg.sv rtl/pgo_ram_2p.sv @MUTANT@
hierarchy -top pgo_l2_array
proc
flatten
delete pgo_l2_array/u_ram
select -set shared pgo_l2_array/w:valid_q pgo_l2_array/w:large_q pgo_l2_array/w:enclave_q pgo_l2_array/w:owner_q pgo_l2_array/w:plru_q pgo_l2_array/w:flag_q pgo_l2_array/w:read_set_q pgo_l2_array/w:copy_q pgo_l2_array/w:written_q pgo_l2_array/w:written_stale_q pgo_l2_array/w:touch_valid_q
select -set loaded pgo_l2_array/w:written_set_q pgo_l2_array/w:written_way_q pgo_l2_array/w:written_large_q pgo_l2_array/w:written_enclave_q pgo_l2_array/w:written_owner_q pgo_l2_array/w:touch_set_q pgo_l2_array/w:touch_way_q
select -assert-none pgo_l2_array/t:$*dff* @shared @loaded %u %ci1:+[Q] %d
expose -input pgo_l2_array/w:row_rdata
expose pgo_l2_array/w:row_wdata pgo_l2_array/w:row_wmask
expose -cut -sep _ @shared @loaded
design -stash mutant
design -copy-from gold -as pgo_l2_array_gold pgo_l2_array
design -copy-from mutant -as pgo_l2_array_mutant pgo_l2_array
read_slang --top pgo_l2_array_invariant rtl/pgo_pkg.sv rtl/pgo_l2_pkg.sv @HARNESS@
hierarchy -top pgo_l2_array_invariant
proc
flatten
async2sync
miter -assert pgo_l2_array_invariant
hierarchy -top pgo_l2_array_invariant
setundef -undriven -init -zero
opt -fast
techmap
dffunmap
techmap
aigmap
opt_clean
stat
write_aiger -zinit @AIGER@
