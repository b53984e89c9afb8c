# Unbounded: k-induction on the miter, whose assertions pair every register of the two designs
[tasks]
m02_itlb m02 itlb
m02_dtlb m02 dtlb
m05_itlb m05 itlb
m05_dtlb m05 dtlb

[options]
mode prove
depth 2
timeout 1800

[engines]
smtbmc bitwuzla

[script]
m02_itlb: read_slang -G MUTANT=2 -G IS_DTLB=0 --top pgo_l1_miss_miter pgo_pkg.sv pgo_l1_answer.sv pgo_l1_fill.sv pgo_l1_slots.sv pgo_l1_miss.sv pgo_l1_slots_mutant.sv pgo_l1_miss_mutant.sv pgo_l1_miss_miter.sv
m02_dtlb: read_slang -G MUTANT=2 -G IS_DTLB=1 --top pgo_l1_miss_miter pgo_pkg.sv pgo_l1_answer.sv pgo_l1_fill.sv pgo_l1_slots.sv pgo_l1_miss.sv pgo_l1_slots_mutant.sv pgo_l1_miss_mutant.sv pgo_l1_miss_miter.sv
m05_itlb: read_slang -G MUTANT=5 -G IS_DTLB=0 --top pgo_l1_miss_miter pgo_pkg.sv pgo_l1_answer.sv pgo_l1_fill.sv pgo_l1_slots.sv pgo_l1_miss.sv pgo_l1_slots_mutant.sv pgo_l1_miss_mutant.sv pgo_l1_miss_miter.sv
m05_dtlb: read_slang -G MUTANT=5 -G IS_DTLB=1 --top pgo_l1_miss_miter pgo_pkg.sv pgo_l1_answer.sv pgo_l1_fill.sv pgo_l1_slots.sv pgo_l1_miss.sv pgo_l1_slots_mutant.sv pgo_l1_miss_mutant.sv pgo_l1_miss_miter.sv
prep -top pgo_l1_miss_miter

[files]
../../rtl/pgo_pkg.sv
../../rtl/pgo_l1_answer.sv
../../rtl/pgo_l1_fill.sv
../../rtl/pgo_l1_slots.sv
../../rtl/pgo_l1_miss.sv
m02: ../../build/equiv_l1/miter/m02/pgo_l1_slots_mutant.sv
m02: ../../build/equiv_l1/miter/m02/pgo_l1_miss_mutant.sv
m05: ../../build/equiv_l1/miter/m05/pgo_l1_slots_mutant.sv
m05: ../../build/equiv_l1/miter/m05/pgo_l1_miss_mutant.sv
pgo_l1_miss_miter.sv
