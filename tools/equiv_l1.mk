# L1 mutants at the scope of pgo_top, by the recipe of equiv.mk

EQUIV_L1_MUTANTS := m02 m05

# Both TLBs and the L2 control stay in, because the status codes and the one-cycle lane
# answer that the two mutants rely on come from the L2 and its miss queue. The other units
# and the arrays are boxes, the same in both designs and compared at their pins.
equiv_l1_boxes := pgo_ptw pgo_own pgo_epoch pgo_sdn pgo_axi pgo_regs pgo_fault \
	pgo_l2_array pgo_l2_super pgo_ram_2p

$(foreach mutant,$(EQUIV_L1_MUTANTS),$(eval equiv_top_$(mutant) = $$(TOP)) \
	$(eval equiv_boxes_$(mutant) := $(equiv_l1_boxes)) \
	$(eval equiv_sources_$(mutant) = $$(shell cat $$(DESIGN_FILES))) \
	$(eval equiv_threads_$(mutant) := 4) $(eval equiv_wall_$(mutant) := 1800))

# The checker gave no answer within the budget for either mutant (verdicts in
# equiv_l1/pgo_top.log), so this target fails as things stand.
.PHONY: mutant-equiv-l1

mutant-equiv-l1: $(addprefix mutant-equiv-,$(EQUIV_L1_MUTANTS))
	@echo "mutant-equiv-l1: $(words $(EQUIV_L1_MUTANTS)) mutants proved equivalent"
