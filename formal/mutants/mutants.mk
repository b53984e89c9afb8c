# Equivalence proofs of mutants with Yosys and ABC, for rows that the synthesis-based check
# did not decide and as a second proof of the L2 grant unit's rows. Yosys builds a miter of
# the unit and its mutated copy, and ABC's dprove proves from the start state that the
# miter's output never rises.

MUTANT_PROOF_DIR := build/mutant_proof
MUTANT_PROOFS := m09 m21 m36 m40
MUTANT_PROOF_CONTROLS := m06 planted-l1 invariant-m06 broken-m09
MUTANT_PROOF_SECONDS ?= 3600

# Miter of each mutant, and its sizes where the unit has several (one proof each)
mutant_miter_m36 := pgo_l1_array
mutant_sizes_m36 := itlb dtlb
mutant_miter_m40 := pgo_l2_array
mutant_miter_m21 := pgo_l1_array
mutant_sizes_m21 := itlb dtlb

# Killed mutants in the same miters, which must be found different. The L1 array has no
# killed row left, so its miter's control is a fault planted in a copy: reset sets every
# valid bit instead of clearing it.
mutant_miter_m06 := pgo_l2_array
mutant_miter_planted-l1 := pgo_l1_array
mutant_sizes_planted-l1 := itlb dtlb
mutant_planted_l1 := s/^\(      valid_q   <= \)\x270;$$/\1\x271;/

# Mutants whose miter needs an invariant to close, with the unit whose invariant harness
# (formal/mutants/<unit>_invariant.sv and .ys) proves them. The killed m06 must be found
# different by the same harness, and so must m09 once the harness compares the written-entry
# registers in every cycle.
mutant_invariant_m09 := pgo_l2_array
mutant_invariant_m06 := pgo_l2_array
mutant_invariant_break := /Registers read only while loaded/,$$ s/if (gold.written_q\[port\]) begin/begin/

# ABC sweeps the invariant miter for nets equal in every state, merges the flops that
# signal correspondence proves equal from the start state, and proves what is left.
MUTANT_INVARIANT_ABC := &get -n; &fraig -x; &scorr; &ps; &put; dprove

# The L2's SRAM side with its array taken out, for the three rows of its channel and grant
# unit. It keeps the fill and sweep registers, whose reset values make m16 harmless, and m22
# of its sweep is the killed row that it must find different.
MUTANT_PROOFS += m16 m17 m28
MUTANT_PROOF_CONTROLS += m22
mutant_miter_m16 := pgo_l2_sram
mutant_miter_m17 := pgo_l2_sram
mutant_miter_m28 := pgo_l2_sram
mutant_miter_m22 := pgo_l2_sram

# First-level TLB array sizes as pgo_itlb and pgo_dtlb instantiate it
mutant_params_itlb := -G ENTRIES=32 -G LOOKUPS=1 -G WRITES=1 -G PROBES=2
mutant_params_dtlb := -G ENTRIES=48 -G LOOKUPS=2 -G WRITES=2 -G PROBES=3

# The mutated copy comes from the mutant runner's own functions, in a folder of its own
# where two jobs of one mutant may run at once
mutant_proof_copy = $(PYTHON) -c 'import sys; from pathlib import Path; sys.path.insert(0, "dv/mutants"); import run; \
	run.BUILD = Path("$(MUTANT_PROOF_DIR)/$(or $(2),trees)"); rows = [row for row in run.read_table()[1] if row["id"] == "$(1)"]; \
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

# One invariant miter: mutant, harness, job name and the verdict that passes, matched
# without case as above. A time limit that is hit fails both a proof and a control, and says so.
define mutant_invariant_run
@test -n "$(mutant_invariant_$(1))" || { echo "mutant-proof $(1): no invariant harness is set for it in formal/mutants/mutants.mk"; exit 1; }
@mkdir -p $(MUTANT_PROOF_DIR)
@$(call mutant_proof_copy,$(1),$(3)_tree)
@sed -e 's|@MUTANT@|$(MUTANT_PROOF_DIR)/$(3)_tree/$(1)/rtl/$(mutant_invariant_$(1)).sv|' -e 's|@HARNESS@|$(2)|' \
	-e 's|@AIGER@|$(MUTANT_PROOF_DIR)/$(3).aig|' formal/mutants/$(mutant_invariant_$(1))_invariant.ys \
	> $(MUTANT_PROOF_DIR)/$(3).ys
@start=$$(date +%s); \
	timeout $(MUTANT_PROOF_SECONDS) yosys -q -l $(MUTANT_PROOF_DIR)/$(3).log $(MUTANT_PROOF_DIR)/$(3).ys > /dev/null 2>&1; status=$$?; \
	if [ $$status -eq 124 ]; then echo "mutant-proof $(1): the miter was not built within the limit of $(MUTANT_PROOF_SECONDS) s"; exit 1; fi; \
	if [ $$status -ne 0 ]; then echo "mutant-proof $(1): the miter was not built, see $(MUTANT_PROOF_DIR)/$(3).log"; exit 1; fi; \
	timeout $(MUTANT_PROOF_SECONDS) yosys-abc -c "read_aiger $(MUTANT_PROOF_DIR)/$(3).aig; strash; print_stats; $(MUTANT_INVARIANT_ABC)" \
	> $(MUTANT_PROOF_DIR)/$(3).abc 2>&1; status=$$?; \
	grep -E 'Networks are|i/o =' $(MUTANT_PROOF_DIR)/$(3).abc | tail -3; \
	if [ $$status -eq 124 ]; then echo "mutant-proof $(1): no verdict from ABC within the limit of $(MUTANT_PROOF_SECONDS) s, which fails"; exit 1; fi; \
	if ! grep -qi '$(4)' $(MUTANT_PROOF_DIR)/$(3).abc; then \
		echo "mutant-proof $(1): no '$(4)' from ABC (exit status $$status), see $(MUTANT_PROOF_DIR)/$(3).abc"; exit 1; fi; \
	echo "mutant-proof $(1): '$(4)' in $$(( $$(date +%s) - start )) s"
endef

.PHONY: mutant-proof mutant-proof-controls

mutant-proof: $(addprefix mutant-proof-,$(MUTANT_PROOFS))
	@echo "mutant-proof: $(words $(MUTANT_PROOFS)) mutants proved equivalent"

mutant-proof-controls: $(addprefix mutant-proof-control-,$(MUTANT_PROOF_CONTROLS))
	@echo "mutant-proof-controls: $(words $(MUTANT_PROOF_CONTROLS)) controls found different"

mutant-proof-control-%:
	$(call mutant_proof_run,$*,Networks are not equivalent)

mutant-proof-control-invariant-%:
	$(call mutant_invariant_run,$*,formal/mutants/$(mutant_invariant_$*)_invariant.sv,$*_invariant,Networks are not equivalent)

# A planted change: control, source, sed expression and the copy it writes. It must change
# exactly one line of the source, or the control fails.
define mutant_plant
@mkdir -p $(dir $(4))
@sed -e '$(3)' $(2) > $(4)
@test "$$(diff $(2) $(4) | grep -c '^<')" = 1 \
	|| { echo "mutant-proof $(1): the planted change did not change exactly one line of $(2)"; exit 1; }
endef

# The planted break goes into a copy of the harness, at the guard of the written-entry
# comparisons.
mutant-proof-control-broken-%:
	$(call mutant_plant,$*,formal/mutants/$(mutant_invariant_$*)_invariant.sv,$(mutant_invariant_break),$(MUTANT_PROOF_DIR)/$*_broken.sv)
	$(call mutant_invariant_run,$*,$(MUTANT_PROOF_DIR)/$*_broken.sv,$*_broken,Networks are not equivalent)

# The planted L1 fault goes into a copy of the array, which the L1 miter reads at each size
define mutant_planted_run
$(call mutant_plant,$(1),rtl/pgo_l1_array.sv,$(mutant_planted_l1),$(MUTANT_PROOF_DIR)/trees/$(1)/rtl/pgo_l1_array.sv)
$(foreach size,$(mutant_sizes_$(1)),$(call mutant_proof_miter,$(1),$(size),Networks are not equivalent)
)
endef

mutant-proof-control-planted-l1:
	$(call mutant_planted_run,planted-l1)

mutant-proof-%:
	$(if $(mutant_invariant_$*),$(call mutant_invariant_run,$*,formal/mutants/$(mutant_invariant_$*)_invariant.sv,$*_invariant,Networks are equivalent),$(call mutant_proof_run,$*,Networks are equivalent))
