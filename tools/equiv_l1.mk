# L1 mutants at the scope of pgo_top: gatesyn netlist of the mutated design, checked by eqcheck against the unmutated RTL

EQUIV_L1_DIR := build/equiv_l1
EQUIV_L1_THREADS ?= 4
EQUIV_L1_WALL ?= 1800
EQUIV_L1_MUTANTS := m02 m05

equiv_l1_cells := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell
equiv_l1_lib := $(equiv_l1_cells)/lib/sg13g2_stdcell_slow_1p08V_125C.lib
equiv_l1_sources = $(shell cat $(DESIGN_FILES))

# Both TLBs and the L2 control stay in, because the status codes and the one-cycle lane
# answer that the two mutants rely on come from the L2 and its miss queue. The other units
# and the arrays are boxes, the same in both designs and compared at their pins.
equiv_l1_boxes := pgo_ptw pgo_own pgo_epoch pgo_sdn pgo_axi pgo_regs pgo_fault \
	pgo_l2_array pgo_l2_super pgo_ram_2p
equiv_l1_box_options = $(addprefix --blackbox ,$(equiv_l1_boxes)) --boxes-by-parameters

# Mutated copy of the tree by the mutant runner's own functions
equiv_l1_copy = $(PYTHON) -c 'import sys; from pathlib import Path; sys.path.insert(0, "dv/mutants"); import run; \
	run.BUILD = Path("$(EQUIV_L1_DIR)"); rows = [row for row in run.read_table()[1] if row["id"] == "$(1)"]; \
	root, where = run.make_copy(rows[0]) if rows else (None, "no such row"); \
	print(f"mutant-equiv-l1 $(1): {where}"); sys.exit(root is None)'

# One check from reset, registers free; only exit status 0 with an EQUIVALENT verdict passes.
# eqcheck refuses inputs in its working folder, so they go one folder below it.
define equiv_l1_run
@$(call equiv_l1_copy,$(1))
@mkdir -p $(EQUIV_L1_DIR)/$(1)/check/in
@gatesyn ref --top $(TOP) --lib $(equiv_l1_lib) $(equiv_l1_box_options) \
	--findings $(EQUIV_L1_DIR)/$(1)/check/in/ref.findings -o $(EQUIV_L1_DIR)/$(1)/check/in/ref.v $(equiv_l1_sources) \
	> $(EQUIV_L1_DIR)/$(1)/check/ref.log 2>&1 || \
	{ echo "mutant-equiv-l1 $(1): the reference was not written, see $(EQUIV_L1_DIR)/$(1)/check/ref.log"; exit 1; }
@gatesyn --top $(TOP) --lib $(equiv_l1_lib) \
	--lef $(equiv_l1_cells)/lef/sg13g2_tech.lef --lef $(equiv_l1_cells)/lef/sg13g2_stdcell.lef \
	--dont-use sg13g2_lgcp_1 --dont-use sg13g2_sighold --dont-use sg13g2_slgcp_1 --dont-use sg13g2_dfrbp_2 \
	--tie-cells sg13g2_tielo L_LO sg13g2_tiehi L_HI --reset rst_ni --same-polarity --sdc $(SYNTH_SDC) \
	$(equiv_l1_box_options) --threads $(EQUIV_L1_THREADS) --stages $(EQUIV_L1_DIR)/$(1)/check/in/stages \
	-o $(EQUIV_L1_DIR)/$(1)/check/in/net.v $(addprefix $(EQUIV_L1_DIR)/$(1)/,$(equiv_l1_sources)) \
	> $(EQUIV_L1_DIR)/$(1)/check/synth.log 2>&1 || \
	{ echo "mutant-equiv-l1 $(1): synthesis failed, see $(EQUIV_L1_DIR)/$(1)/check/synth.log"; exit 1; }
@sed -e 's|@TOP@|$(TOP)|' -e 's|@LIB@|$(equiv_l1_lib)|' -e 's|@WALL@|$(EQUIV_L1_WALL)|' \
	-e 's|@THREADS@|$(EQUIV_L1_THREADS)|' tools/equiv_l1/job.yaml > $(EQUIV_L1_DIR)/$(1)/check/job.yaml
@cd $(EQUIV_L1_DIR)/$(1)/check && eqcheck --config job.yaml > eqcheck.out 2>&1; status=$$?; \
	grep -o 'Verdict: .*' eqcheck.out; \
	if [ $$status -ne 0 ] || ! grep -q 'Verdict: EQUIVALENT ' eqcheck.out; then \
		echo "mutant-equiv-l1 $(1): not proved (exit status $$status), see $(EQUIV_L1_DIR)/$(1)/check"; exit 1; fi; \
	echo "mutant-equiv-l1 $(1): $(TOP) against the unmutated RTL from reset, equivalent"
endef

.PHONY: mutant-equiv-l1

mutant-equiv-l1: $(addprefix mutant-equiv-l1-,$(EQUIV_L1_MUTANTS))
	@echo "mutant-equiv-l1: $(words $(EQUIV_L1_MUTANTS)) mutants proved equivalent"

mutant-equiv-l1-%:
	$(call equiv_l1_run,$*)
