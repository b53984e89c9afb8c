# Unbounded: k-induction, since each lane is loaded from the channel register that it grants
[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang --top pgo_l2_lanes_formal --blackboxed-module pgo_l2_array --blackboxed-module pgo_l2_super --blackboxed-module pgo_l2_sweep pgo_pkg.sv pgo_l2_pkg.sv pgo_ram_2p.sv pgo_l2_array.sv pgo_l2_super.sv pgo_l2_sweep.sv pgo_l2_missq.sv pgo_l2_issue.sv pgo_l2tlb.sv pgo_l2_lanes_formal.sv
hierarchy -top pgo_l2_lanes_formal
cutpoint -blackbox
prep -top pgo_l2_lanes_formal

[files]
../../rtl/pgo_pkg.sv
../../rtl/pgo_l2_pkg.sv
../../rtl/pgo_ram_2p.sv
../../rtl/pgo_l2_array.sv
../../rtl/pgo_l2_super.sv
../../rtl/pgo_l2_sweep.sv
../../rtl/pgo_l2_missq.sv
../../rtl/pgo_l2_issue.sv
../../rtl/pgo_l2tlb.sv
pgo_l2_lanes_formal.sv
