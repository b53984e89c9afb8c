# Three ring nodes as in pgo_sdn.sby: every responder acknowledges each command exactly once,
# after its bump has drained, every acknowledgment is home by DONE, and DONE follows within
# the harness's bound. Bounded: 30 cycles from reset, which holds two shootdowns of one
# initiator back to back with those of the other two crossing them. The announcements take
# the first five cycles, so the 24-cycle DONE bound is checked only for a shootdown accepted
# in the first cycle that allows one.
[options]
mode bmc
depth 30

[engines]
smtbmc bitwuzla

[script]
read_slang -D RING_BOUNDED --top pgo_sdn_formal pgo_pkg.sv pgo_sdn_ring.sv pgo_sdn_bump.sv pgo_sdn_fence.sv pgo_sdn.sv pgo_sdn_formal.sv
prep -top pgo_sdn_formal

[files]
../rtl/pgo_pkg.sv
../rtl/pgo_sdn_ring.sv
../rtl/pgo_sdn_bump.sv
../rtl/pgo_sdn_fence.sv
../rtl/pgo_sdn.sv
pgo_sdn_formal.sv
