[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top pgo_axi_formal pgo_pkg.sv pgo_axi.sv pgo_axi_formal.sv
prep -top pgo_axi_formal

[files]
../rtl/pgo_pkg.sv
../rtl/pgo_axi.sv
pgo_axi_formal.sv
