# Miter of the L2 array and its mutated copy, as AIGER for ABC. The RAM is taken out of
# both: its read data becomes one input that both designs share, and its write data and
# mask become outputs that the miter compares. Registers without a reset start at zero.
read_slang --top pgo_l2_array --blackboxed-module pgo_ram_2p rtl/pgo_pkg.sv rtl/pgo_l2_pkg.sv rtl/pgo_ram_2p.sv rtl/pgo_l2_array.sv
hierarchy -top pgo_l2_array
proc; flatten; delete pgo_l2_array/u_ram
expose -input pgo_l2_array/w:row_rdata
expose pgo_l2_array/w:row_wdata pgo_l2_array/w:row_wmask
opt -fast; async2sync; dffunmap
rename pgo_l2_array gold
design -stash gold
read_slang --top pgo_l2_array --blackboxed-module pgo_ram_2p rtl/pgo_pkg.sv rtl/pgo_l2_pkg.sv rtl/pgo_ram_2p.sv @MUTANT@
hierarchy -top pgo_l2_array
proc; flatten; delete pgo_l2_array/u_ram
expose -input pgo_l2_array/w:row_rdata
expose pgo_l2_array/w:row_wdata pgo_l2_array/w:row_wmask
opt -fast; async2sync; dffunmap
rename pgo_l2_array gate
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
