# Equivalence proofs of surviving mutants with SymbiYosys, one folder per task

MUTANT_PROOF_DIR := build/equiv_l1/formal

# sby exits non-zero on a failed, undecided or timed-out proof, so each of them fails the target.
define mutant_proof_run
@mkdir -p $(MUTANT_PROOF_DIR)
@cd formal/mutants && start=$$(date +%s); \
	sby -f -d ../../$(MUTANT_PROOF_DIR)/$(2) $(1).sby $(3) > ../../$(MUTANT_PROOF_DIR)/$(2).log 2>&1; status=$$?; \
	grep -E 'summary: (successful|engine_0 .* returned|failed)|DONE' ../../$(MUTANT_PROOF_DIR)/$(2).log | tail -4; \
	if [ $$status -ne 0 ]; then echo "mutant-proof $(2): failed (exit status $$status), see $(MUTANT_PROOF_DIR)/$(2).log"; exit 1; fi; \
	echo "mutant-proof $(2): proved in $$(( $$(date +%s) - start )) s"
endef

.PHONY: mutant-proof-lanes

# L2 facts that the miters assume
mutant-proof-lanes:
	$(call mutant_proof_run,pgo_l2_lanes,pgo_l2_lanes)
