# Formal proofs with SymbiYosys, one folder per proof under build/formal

FORMAL_DIR := build/formal
FORMAL_PROOFS := $(basename $(notdir $(wildcard formal/*.sby)))
FORMAL_JOBS ?= $(shell nproc)

.PHONY: formal

# The proofs are independent, so they run side by side.
formal:
	@$(MAKE) --no-print-directory -j$(FORMAL_JOBS) $(addprefix formal-,$(FORMAL_PROOFS))
	@echo "formal: $(words $(FORMAL_PROOFS)) proofs passed"

# sby exits non-zero on a failed, undecided or broken proof, so each of them fails the target.
formal-%: formal/%.sby
	@mkdir -p $(FORMAL_DIR)
	@cd formal && sby -f -d ../$(FORMAL_DIR)/$* $*.sby > ../$(FORMAL_DIR)/$*.log 2>&1; status=$$?; \
	grep -E 'summary:|DONE' ../$(FORMAL_DIR)/$*.log | tail -4; \
	if [ $$status -ne 0 ]; then echo "formal $*: failed (exit status $$status), see $(FORMAL_DIR)/$*.log"; exit 1; fi
