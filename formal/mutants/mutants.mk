# Equivalence proofs of mutants with Yosys and ABC, for rows that the synthesis-based check
# did not decide and as a second proof of the L2 grant unit's rows. Yosys builds a miter of
# the unit and its mutated copy, and ABC's dprove proves from the start state that the
# miter's output never rises.

MUTANT_PROOF_DIR := build/mutant_proof
MUTANT_PROOFS := m09 m36 m40
MUTANT_PROOF_CONTROLS := m06 m21
MUTANT_PROOF_SECONDS ?= 3600

# Miter of each mutant, and its sizes where the unit has several (one proof each)
mutant_miter_m09 := pgo_l2_array
mutant_miter_m36 := pgo_l1_array
mutant_sizes_m36 := itlb dtlb
mutant_miter_m40 := pgo_l2_array

# The L2's SRAM side with its array taken out, for the three rows of its channel and grant
# unit. It keeps the fill and sweep registers, whose reset values make m16 harmless, and m22
# of its sweep is the killed row that it must find different.
MUTANT_PROOFS += m16 m17 m28
MUTANT_PROOF_CONTROLS += m22
mutant_miter_m16 := pgo_l2_sram
mutant_miter_m17 := pgo_l2_sram
mutant_miter_m28 := pgo_l2_sram

# Killed mutants in the same miters, which must be found different
mutant_miter_m06 := pgo_l2_array
mutant_miter_m21 := pgo_l1_array
mutant_sizes_m21 := dtlb
mutant_miter_m22 := pgo_l2_sram

# First-level TLB array sizes as pgo_itlb and pgo_dtlb instantiate it
mutant_params_itlb := -G ENTRIES=32 -G LOOKUPS=1 -G WRITES=1 -G PROBES=2
mutant_params_dtlb := -G ENTRIES=48 -G LOOKUPS=2 -G WRITES=2 -G PROBES=3

# The mutated copy comes from the mutant runner's own functions
mutant_proof_copy = $(PYTHON) -c 'import sys; from pathlib import Path; sys.path.insert(0, "dv/mutants"); import run; \
	run.BUILD = Path("$(MUTANT_PROOF_DIR)/trees"); rows = [row for row in run.read_table()[1] if row["id"] == "$(1)"]; \
	root, where = run.make_copy(rows[0]) if rows else (None, "no such row"); \
	print(f"mutant-proof $(1): {where}"); sys.exit(root is None)'

# One miter: mutant, size (or "all") and the verdict that passes. ABC prints "Networks are
# equivalent" for a proof, and for a difference "Networks are not equivalent" or "Networks
# are NOT EQUIVALENT", by the step that finds it, so the verdict is matched without case.
# Anything else, a time-out included, fails both a proof and a control.
define mutant_proof_miter
@sed -e 's|@PARAMS@|$(mutant_params_$(2))|g' -e 's|@MUTANT@|$(MUTANT_PROOF_DIR)/trees/$(1)/rtl/$(mutant_miter_$(1)).sv|' \
	-e 's|@TREE@|$(MUTANT_PROOF_DIR)/trees/$(1)/rtl|g' \
	-e 's|@AIGER@|$(MUTANT_PROOF_DIR)/$(1)_$(2).aig|' formal/mutants/$(mutant_miter_$(1))_miter.ys \
	> $(MUTANT_PROOF_DIR)/$(1)_$(2).ys
@start=$$(date +%s); \
	timeout $(MUTANT_PROOF_SECONDS) yosys -q -l $(MUTANT_PROOF_DIR)/$(1)_$(2).log $(MUTANT_PROOF_DIR)/$(1)_$(2).ys \
	> /dev/null 2>&1 || { echo "mutant-proof $(1) ($(2)): the miter was not built, see $(MUTANT_PROOF_DIR)/$(1)_$(2).log"; exit 1; }; \
	timeout $(MUTANT_PROOF_SECONDS) yosys-abc -c "read_aiger $(MUTANT_PROOF_DIR)/$(1)_$(2).aig; strash; print_stats; dprove" \
	> $(MUTANT_PROOF_DIR)/$(1)_$(2).abc 2>&1; status=$$?; \
	grep -E 'Networks are|print_stats|i/o =' $(MUTANT_PROOF_DIR)/$(1)_$(2).abc | tail -3; \
	if ! grep -qi '$(3)' $(MUTANT_PROOF_DIR)/$(1)_$(2).abc; then \
		echo "mutant-proof $(1) ($(2)): no '$(3)' from ABC (exit status $$status), see $(MUTANT_PROOF_DIR)/$(1)_$(2).abc"; exit 1; fi; \
	echo "mutant-proof $(1) ($(2)): '$(3)' in $$(( $$(date +%s) - start )) s"
endef

define mutant_proof_run
@test -n "$(mutant_miter_$(1))" || { echo "mutant-proof $(1): no miter is set for it in formal/mutants/mutants.mk"; exit 1; }
@mkdir -p $(MUTANT_PROOF_DIR)
@$(call mutant_proof_copy,$(1))
$(foreach size,$(or $(mutant_sizes_$(1)),all),$(call mutant_proof_miter,$(1),$(size),$(2))
)
endef

.PHONY: mutant-proof mutant-proof-controls

mutant-proof: $(addprefix mutant-proof-,$(MUTANT_PROOFS))
	@echo "mutant-proof: $(words $(MUTANT_PROOFS)) mutants proved equivalent"

mutant-proof-controls: $(addprefix mutant-proof-control-,$(MUTANT_PROOF_CONTROLS))
	@echo "mutant-proof-controls: $(words $(MUTANT_PROOF_CONTROLS)) killed mutants found different"

mutant-proof-control-%:
	$(call mutant_proof_run,$*,Networks are not equivalent)

mutant-proof-%:
	$(call mutant_proof_run,$*,Networks are equivalent)
