// Lint waivers for Verilator, each with its reason
`verilator_config

// The package serves every unit, so each unit leaves some of its constants unused
lint_off -rule UNUSEDPARAM -file "*/pgo_pkg.sv"

// Package functions take whole entries and contexts and read only the fields each rule needs
lint_off -rule UNUSEDSIGNAL -file "*/pgo_pkg.sv"
