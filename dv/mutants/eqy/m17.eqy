# The array, superpage array, miss queue and sweep are the same in both designs, so they are
# read as black boxes and only the fill port choice of the mutated module is compared.
[gold]
read_slang --top pgo_l2tlb --blackboxed-module pgo_l2_array --blackboxed-module pgo_l2_missq --blackboxed-module pgo_l2_super --blackboxed-module pgo_l2_sweep rtl/pgo_pkg.sv rtl/pgo_l2_pkg.sv rtl/pgo_ram_2p.sv rtl/pgo_l2_array.sv rtl/pgo_l2_super.sv rtl/pgo_l2_missq.sv rtl/pgo_l2_sweep.sv rtl/pgo_l2tlb.sv
prep -top pgo_l2tlb

[gate]
read_slang --top pgo_l2tlb --blackboxed-module pgo_l2_array --blackboxed-module pgo_l2_missq --blackboxed-module pgo_l2_super --blackboxed-module pgo_l2_sweep rtl/pgo_pkg.sv rtl/pgo_l2_pkg.sv rtl/pgo_ram_2p.sv rtl/pgo_l2_array.sv rtl/pgo_l2_super.sv rtl/pgo_l2_missq.sv rtl/pgo_l2_sweep.sv build/mutants/m17/rtl/pgo_l2tlb.sv
prep -top pgo_l2tlb

# The default port is used only when no port is free, and then neither a read nor a write goes
# out, so the port and the read and write strobes are compared together through what they drive
[match pgo_l2tlb]
gold-nomatch fill_port
gold-nomatch fill_read
gold-nomatch fill_write
gate-nomatch fill_port
gate-nomatch fill_read
gate-nomatch fill_write

[strategy sat]
use sat
depth 2
