# Three ring nodes with abstract epoch units, every node running from reset: nothing on the
# ring is lost, doubled or changed, and DONE comes only with every acknowledgment sent.
# Unbounded. The acknowledgment and DONE-bound properties are in pgo_sdn_acks.sby and
# pgo_sdn_done.sby.
[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top pgo_sdn_formal pgo_pkg.sv pgo_sdn_ring.sv pgo_sdn_bump.sv pgo_sdn_fence.sv pgo_sdn.sv pgo_sdn_formal.sv
prep -top pgo_sdn_formal

[files]
../rtl/pgo_pkg.sv
../rtl/pgo_sdn_ring.sv
../rtl/pgo_sdn_bump.sv
../rtl/pgo_sdn_fence.sv
../rtl/pgo_sdn.sv
pgo_sdn_formal.sv
