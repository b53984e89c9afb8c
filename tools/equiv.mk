# Mutant equivalence: gatesyn netlist of the mutated unit, proved by eqcheck against the unmutated RTL

EQUIV_DIR := build/equiv
EQUIV_THREADS ?= 2
EQUIV_WALL ?= 3600
EQUIV_MUTANTS := m16 m17 m20 m28
EQUIV_CONTROLS := m12 m22

equiv_cells := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell
equiv_lib := $(equiv_cells)/lib/sg13g2_stdcell_slow_1p08V_125C.lib
equiv_sources = $(synth_packages) $(synth_modules)

# A mutant may set its own sources, threads and wall-clock budget
equiv_files = $(or $(equiv_sources_$(1)),$(equiv_sources))
equiv_threads = $(or $(equiv_threads_$(1)),$(EQUIV_THREADS))
equiv_wall = $(or $(equiv_wall_$(1)),$(EQUIV_WALL))

# Unit of each mutant and the submodules left as black boxes
# The boxes are the same in both designs and are compared at their pins, so a
# proof holds whatever they do.
equiv_top_m09 := pgo_l2_array
equiv_boxes_m09 := pgo_ram_2p
equiv_top_m40 := pgo_l2_array
equiv_boxes_m40 := pgo_ram_2p
equiv_top_m20 := pgo_ptw
equiv_boxes_m20 := pgo_pwc pgo_ptw_arb pgo_ptw_walker pgo_ptw_complete

# The L2's SRAM side for the three rows of its grant unit. It keeps the fill and
# sweep registers, because m16's wait count differs only until the first clock
# edge after reset, where both of them show no background work.
equiv_top_m16 := pgo_l2_sram
equiv_boxes_m16 := pgo_l2_array
equiv_top_m17 := pgo_l2_sram
equiv_boxes_m17 := pgo_l2_array
equiv_top_m28 := pgo_l2_sram
equiv_boxes_m28 := pgo_l2_array

# Killed mutants in the same set-ups, which the check must find different
equiv_top_m12 := pgo_ptw
equiv_boxes_m12 := $(equiv_boxes_m20)
equiv_top_m22 := pgo_l2_sram
equiv_boxes_m22 := pgo_l2_array

# Mutated copy of the tree by the mutant runner's own functions
equiv_copy = $(PYTHON) -c 'import sys; from pathlib import Path; sys.path.insert(0, "dv/mutants"); import run; \
	run.BUILD = Path("$(EQUIV_DIR)"); rows = [row for row in run.read_table()[1] if row["id"] == "$(1)"]; \
	root, where = run.make_copy(rows[0]) if rows else (None, "no such row"); \
	print(f"mutant-equiv $(1): {where}"); sys.exit(root is None)'

equiv_boxes = $(addprefix --blackbox ,$(equiv_boxes_$(1))) --boxes-by-parameters

# One check: mutant, the verdict that passes and its exit status
# The reference is the unmutated RTL and the netlist is built from the copy.
# eqcheck refuses inputs in its working folder, so they go one folder below it.
define equiv_run
@test -n "$(equiv_top_$(1))" || { echo "mutant-equiv $(1): no unit is set for it in tools/equiv.mk"; exit 1; }
@$(call equiv_copy,$(1))
@mkdir -p $(EQUIV_DIR)/$(1)/check/in
@gatesyn ref --top $(equiv_top_$(1)) --lib $(equiv_lib) $(call equiv_boxes,$(1)) \
	--findings $(EQUIV_DIR)/$(1)/check/in/ref.findings -o $(EQUIV_DIR)/$(1)/check/in/ref.v $(call equiv_files,$(1)) \
	> $(EQUIV_DIR)/$(1)/check/ref.log 2>&1 || \
	{ echo "mutant-equiv $(1): the reference was not written, see $(EQUIV_DIR)/$(1)/check/ref.log"; exit 1; }
@$(synth_env) gatesyn --top $(equiv_top_$(1)) --lib $(equiv_lib) \
	--lef $(equiv_cells)/lef/sg13g2_tech.lef --lef $(equiv_cells)/lef/sg13g2_stdcell.lef \
	--dont-use sg13g2_lgcp_1 --dont-use sg13g2_sighold --dont-use sg13g2_slgcp_1 --dont-use sg13g2_dfrbp_2 \
	--tie-cells sg13g2_tielo L_LO sg13g2_tiehi L_HI --reset rst_ni --same-polarity --sdc $(SYNTH_SDC) \
	$(call equiv_boxes,$(1)) --threads $(call equiv_threads,$(1)) --stages $(EQUIV_DIR)/$(1)/check/in/stages \
	-o $(EQUIV_DIR)/$(1)/check/in/net.v $(addprefix $(EQUIV_DIR)/$(1)/,$(call equiv_files,$(1))) \
	> $(EQUIV_DIR)/$(1)/check/synth.log 2>&1 || \
	{ echo "mutant-equiv $(1): synthesis failed, see $(EQUIV_DIR)/$(1)/check/synth.log"; exit 1; }
@sed -e 's|@TOP@|$(equiv_top_$(1))|' -e 's|@LIB@|$(equiv_lib)|' -e 's|@WALL@|$(call equiv_wall,$(1))|' \
	-e 's|@THREADS@|$(call equiv_threads,$(1))|' tools/equiv/job.yaml > $(EQUIV_DIR)/$(1)/check/job.yaml
@cd $(EQUIV_DIR)/$(1)/check && eqcheck --config job.yaml > eqcheck.out 2>&1; status=$$?; \
	grep -o 'Verdict: .*' eqcheck.out; \
	if [ $$status -ne $(3) ] || ! grep -q 'Verdict: $(2) ' eqcheck.out; then \
		echo "mutant-equiv $(1): expected $(2) (exit status $(3)), got exit status $$status, see $(EQUIV_DIR)/$(1)/check"; exit 1; fi; \
	echo "mutant-equiv $(1): $(equiv_top_$(1)) against the unmutated RTL from reset, $(2) as expected"
endef

.PHONY: mutant-equiv mutant-equiv-controls

mutant-equiv: $(addprefix mutant-equiv-,$(EQUIV_MUTANTS))
	@echo "mutant-equiv: $(words $(EQUIV_MUTANTS)) mutants proved equivalent"

mutant-equiv-controls: $(addprefix mutant-equiv-control-,$(EQUIV_CONTROLS))
	@echo "mutant-equiv-controls: $(words $(EQUIV_CONTROLS)) killed mutants found different"

mutant-equiv-control-%:
	$(call equiv_run,$*,NOT-EQUIVALENT,1)

mutant-equiv-%:
	$(call equiv_run,$*,EQUIVALENT,0)
