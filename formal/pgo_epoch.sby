# Unbounded, by k-induction of depth 8 over the harness's invariants, with enclaves 0 and 1
# active and a core of three accesses. The invariants keep every old tag within the epochs
# since the last bump into epoch 0 or 128, so the proof covers the wrap and parked bumps,
# which need 128 bumps from reset. The depth is longer than the pending-bump bound of six
# cycles, which no shorter induction proves.
[options]
mode prove
depth 8

[engines]
smtbmc bitwuzla

[script]
read_slang --top pgo_epoch_formal pgo_pkg.sv pgo_epoch.sv pgo_epoch_formal.sv
prep -top pgo_epoch_formal

[files]
../rtl/pgo_pkg.sv
../rtl/pgo_epoch.sv
pgo_epoch_formal.sv
