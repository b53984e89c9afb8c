// Lint waivers for the SRAM macro model, each with its reason
`verilator_config

// The model has the macro's full pin list but does not model BIST, which the design ties off
lint_off -rule UNUSEDSIGNAL -file "*/RM_IHPSG13_2P_256x32_c2_bm_bist.sv" -match "*BIST*"
