# Bounded: 14 cycles from reset, which covers a check that needs a descriptor read and a
# page-entry read with flushes anywhere between them. Stale data can reach an answer only
# through a cache line, a table read in flight, a slot's carried data or a pipeline stage,
# and each of these is cleared or marked stale by the flush itself, so every failing case
# is one check's path with one flush placed on it, and all eight slots and four table
# reads can be in use within the depth. The cache cannot fill its 64 lines in 14 cycles,
# but an eviction only drops data and a flush clears every line. This is an argument, not
# a proof: induction was not reached, because the invariants over the cache and slot data
# are wide.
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
