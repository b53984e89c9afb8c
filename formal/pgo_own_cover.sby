# Witnesses for the ownership proof's freshness check, one cycle deeper than the proof, since
# a free entry from a word of page entries is first answered in step 14 (a check reads its
# descriptor, then its word, and each read wakes it to run the pipeline again). Reached on
# the RTL of commit 6f322b0 in these steps: a slot going back (8), a free answer (10), a
# free answer to a check that started after a table read (13) and a free answer from a word
# (14). Every cover must be reached, so a change that puts the check's antecedent out of
# reach fails.
[options]
mode cover
depth 15

[engines]
smtbmc yices

[script]
read_slang --top pgo_own_formal pgo_pkg.sv pgo_own_cache.sv pgo_own.sv pgo_own_formal.sv
prep -top pgo_own_formal

[files]
../rtl/pgo_pkg.sv
../rtl/pgo_own_cache.sv
../rtl/pgo_own.sv
pgo_own_formal.sv
