# Gate-level runs of the synthesized full design on Poppy, from unknown state

GATE_DIR := build/gate
GATE_NETLIST ?= $(SYNTH_DIR)/$(TOP)/$(TOP).v
GATE_TIMEOUT ?= 3600

gate_cells := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog

# The ring wrapper sets the top's ring size, which the netlist no longer has
# as a parameter, so the netlist's top gets it back. It was synthesized at the
# default of four nodes, and the wrapper elaborates only at that size.
gate_parameter := \#(parameter int unsigned RING_NODES = 4)

# No start values, timing checks or delays: every register starts unknown
sim_gate = PYGPI_PYTHON_BIN="$$($(cocotb_config) --python-bin)" \
	GPI_USERS="$$($(cocotb_config) --libpython);$$($(cocotb_config) --pygpi-entry-point)" \
	poppy sim -f $(GATE_DIR)/gate.f --top pgo_tb_ring --timescale 1ns/1ps --seed $(bench_seed) \
	--stop-after-errors 1 -nospecify -vpi "$$($(cocotb_config) --lib-name-path vpi icarus)"

.PHONY: gate gate-files

gate-files:
	@test -f $(GATE_NETLIST) || { echo "gate: no netlist at $(GATE_NETLIST), run make synth"; exit 1; }
	@mkdir -p $(GATE_DIR)
	@sed -e '0,/^module $(TOP)\b/s//module $(TOP) $(gate_parameter)/' $(GATE_NETLIST) > $(GATE_DIR)/$(TOP).v
	@grep -q '^module $(TOP) #(parameter' $(GATE_DIR)/$(TOP).v || \
		{ echo "gate: the module $(TOP) was not found in $(GATE_NETLIST)"; exit 1; }
	@printf '%s\n' rtl/pgo_pkg.sv $(gate_cells)/sg13g2_udp.v $(gate_cells)/sg13g2_stdcell.v \
		dv/gate/RM_IHPSG13_2P_256x32_c2_bm_bist.sv $(GATE_DIR)/$(TOP).v dv/top/pgo_tb_ring.sv > $(GATE_DIR)/gate.f

# One compile serves both tests, because the netlist of four instances takes long to build.
gate: gate-files
	@rm -f build/test/gate/outcome.json
	-@$(PYTHON) dv/scripts/regress.py run --bench dv/gate --module test_gate --toplevel pgo_tb_ring \
		--seed $(bench_seed) --known dv/known_issues.txt --timeout $(GATE_TIMEOUT) \
		--build build/test/gate --command '$(sim_gate)'
	@$(PYTHON) dv/scripts/regress.py report --known dv/known_issues.txt gate
