// Lint waivers for Verilator in the build with the bound checkers
`verilator_config

// The checkers name the asynchronous reset in disable iff, which Verilator
// counts as a synchronous use. The design build still checks this rule.
lint_off -rule SYNCASYNCNET
