# Bounded: 8 cycles from reset, which covers an allocation, merges from both lanes, the walk,
# its completion and the forward. Deeper runs did not finish in ten minutes.
[options]
mode bmc
depth 8

[engines]
smtbmc bitwuzla

[script]
read_slang --top pgo_l2_missq_formal pgo_pkg.sv pgo_l2_pkg.sv pgo_l2_missq.sv pgo_l2_missq_formal.sv
prep -top pgo_l2_missq_formal

[files]
../rtl/pgo_pkg.sv
../rtl/pgo_l2_pkg.sv
../rtl/pgo_l2_missq.sv
pgo_l2_missq_formal.sv
