# Miter of the first-level TLB array and its mutated copy at one size, as AIGER for ABC.
# Registers without a reset start at zero in both designs.
read_slang @PARAMS@ --top pgo_l1_array rtl/pgo_pkg.sv rtl/pgo_l1_array.sv
hierarchy -top pgo_l1_array
proc; flatten; opt -fast; async2sync; dffunmap
rename pgo_l1_array gold
design -stash gold
read_slang @PARAMS@ --top pgo_l1_array rtl/pgo_pkg.sv @MUTANT@
hierarchy -top pgo_l1_array
proc; flatten; opt -fast; async2sync; dffunmap
rename pgo_l1_array gate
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
