# Bounded: 14 cycles from reset, which covers a check that needs a descriptor read and a
# page-entry read with flushes anywhere between them.
[options]
mode bmc
depth 14

[engines]
abc bmc3

[script]
read_slang --top pgo_own_formal pgo_pkg.sv pgo_own_cache.sv pgo_own.sv pgo_own_formal.sv
prep -top pgo_own_formal

[files]
../rtl/pgo_pkg.sv
../rtl/pgo_own_cache.sv
../rtl/pgo_own.sv
pgo_own_formal.sv
