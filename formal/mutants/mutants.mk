# Equivalence proofs of surviving mutants with SymbiYosys, one folder per task

MUTANT_PROOF_DIR := build/equiv_l1/formal
MUTANT_PROOF_MUTANTS := m02 m05
MUTANT_PROOF_UNITS := itlb dtlb

# Mutated copy of the tree by the mutant runner's own functions, then the mutated slots and
# the miss path module around them under names of their own, so that both designs load together
define mutant_proof_copy
@$(PYTHON) -c 'import sys; from pathlib import Path; sys.path.insert(0, "dv/mutants"); import run; \
	run.BUILD = Path("build/equiv_l1/miter"); rows = [row for row in run.read_table()[1] if row["id"] == "$(1)"]; \
	root, where = run.make_copy(rows[0]) if rows else (None, "no such row"); \
	print(f"mutant-proof $(1): {where}"); sys.exit(root is None)'
@sed 's/^module pgo_l1_slots\b/module pgo_l1_slots_mutant/' build/equiv_l1/miter/$(1)/rtl/pgo_l1_slots.sv \
	> build/equiv_l1/miter/$(1)/pgo_l1_slots_mutant.sv
@sed -e 's/^module pgo_l1_miss\b/module pgo_l1_miss_mutant/' \
	-e 's/^\(\s*\)pgo_l1_slots #(/\1pgo_l1_slots_mutant #(/' rtl/pgo_l1_miss.sv \
	> build/equiv_l1/miter/$(1)/pgo_l1_miss_mutant.sv
@test $$(diff rtl/pgo_l1_slots.sv build/equiv_l1/miter/$(1)/pgo_l1_slots_mutant.sv | grep -c '^>') -eq 2 && \
	test $$(grep -c '_mutant\b' build/equiv_l1/miter/$(1)/pgo_l1_miss_mutant.sv) -eq 2 || \
	{ echo "mutant-proof $(1): the renamed copies do not hold exactly the one mutated line"; exit 1; }
endef

# sby exits non-zero on a failed, undecided or timed-out proof, so each of them fails the target.
define mutant_proof_run
@mkdir -p $(MUTANT_PROOF_DIR)
@cd formal/mutants && start=$$(date +%s); \
	sby -f -d ../../$(MUTANT_PROOF_DIR)/$(2) $(1).sby $(3) > ../../$(MUTANT_PROOF_DIR)/$(2).log 2>&1; status=$$?; \
	grep -E 'summary: (successful|engine_0 .* returned|failed)|DONE' ../../$(MUTANT_PROOF_DIR)/$(2).log | tail -4; \
	if [ $$status -ne 0 ]; then echo "mutant-proof $(2): failed (exit status $$status), see $(MUTANT_PROOF_DIR)/$(2).log"; exit 1; fi; \
	echo "mutant-proof $(2): proved in $$(( $$(date +%s) - start )) s"
endef

.PHONY: mutant-proofs mutant-proof-lanes

mutant-proofs: $(addprefix mutant-proof-,$(MUTANT_PROOF_MUTANTS))
	@echo "mutant-proofs: $(words $(MUTANT_PROOF_MUTANTS)) mutants proved equivalent"

# L2 facts that the miters assume
mutant-proof-lanes:
	$(call mutant_proof_run,pgo_l2_lanes,pgo_l2_lanes)

mutant-proof-copy-%:
	$(call mutant_proof_copy,$*)

# Miter of the mutant against the unmutated design, in the instruction and in the data TLB
$(foreach mutant,$(MUTANT_PROOF_MUTANTS),$(foreach unit,$(MUTANT_PROOF_UNITS),\
	$(eval mutant-proof-$(mutant)_$(unit): mutant-proof-copy-$(mutant) ; \
		$$(call mutant_proof_run,pgo_l1_equiv,$(mutant)_$(unit),$(mutant)_$(unit)))))

mutant-proof-%: mutant-proof-lanes mutant-proof-%_itlb mutant-proof-%_dtlb
	@echo "mutant-proof $*: equivalent in both TLBs, under L2 facts proved by mutant-proof-lanes"
