# Unbounded, by k-induction of depth 3 over the harness's invariants: the live entries and the
# open L1 slots agree, live entries ask for different pages, the walk and announcement
# registers name the entries they belong to, and the refused slots and the queue's list agree.
[options]
mode prove
depth 3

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
