# Three ring nodes as in pgo_sdn.sby: DONE follows within 24 cycles of the later of the
# accept and the last cycle in which a node's epoch unit held a bump back, held accesses of
# the enclave, or had an EPOCH_BUMP of the enclave waiting. Bounded: 34 cycles from reset.
# The announcements come home by cycle 5, so the bound is checked for shootdowns accepted in
# cycles 6 to 8, the first that the nodes take.
[options]
mode bmc
depth 34

[engines]
smtbmc bitwuzla

[script]
read_slang -D RING_BOUNDED -D RING_DONE --top pgo_sdn_formal pgo_pkg.sv pgo_sdn_ring.sv pgo_sdn_bump.sv pgo_sdn_fence.sv pgo_sdn.sv pgo_sdn_formal.sv
prep -top pgo_sdn_formal

[files]
../rtl/pgo_pkg.sv
../rtl/pgo_sdn_ring.sv
../rtl/pgo_sdn_bump.sv
../rtl/pgo_sdn_fence.sv
../rtl/pgo_sdn.sv
pgo_sdn_formal.sv
