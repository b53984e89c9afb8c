# Three ring nodes as in pgo_sdn.sby: every responder acknowledges each command exactly once,
# with its sequence number, after a bump taken since the command arrived has taken effect
# and the enclave has read drained, and every acknowledgment is home by DONE. Bounded: 30
# cycles from reset, which holds two shootdowns of one initiator back to back with those of
# the other two crossing them.
[options]
mode bmc
depth 30

[engines]
smtbmc bitwuzla

[script]
read_slang -D RING_BOUNDED -D RING_ACKS --top pgo_sdn_formal pgo_pkg.sv pgo_sdn_ring.sv pgo_sdn_bump.sv pgo_sdn_fence.sv pgo_sdn.sv pgo_sdn_formal.sv
prep -top pgo_sdn_formal

[files]
../rtl/pgo_pkg.sv
../rtl/pgo_sdn_ring.sv
../rtl/pgo_sdn_bump.sv
../rtl/pgo_sdn_fence.sv
../rtl/pgo_sdn.sv
pgo_sdn_formal.sv
