# Synthesis and timing at the slow corner with gatesyn

SYNTH_DIR := build/syn
SYNTH_SDC := syn/pgo.sdc

# gatesyn flags every -reference_pin with SDC-002 and shows at most 20 notes of
# one code, so a line it could not apply could hide behind them. Before the
# clock tree the reference's clock is the ideal one anyway, so every gatesyn
# run sets PGO_IDEAL_CLOCK, the constraints then give no reference, and any
# SDC-002 fails the run.
synth_env := PGO_IDEAL_CLOCK=1

SYNTH_DEFINES := PGO_SRAM_MACROS
SYNTH_THREADS ?= 2
SYNTH_TOP_GROUPS := u_itlb u_dtlb u_l2tlb u_ptw u_own u_epoch u_sdn u_axi u_regs u_fault
SYNTH_UNITS ?= pgo_axi pgo_regs pgo_own pgo_fault pgo_itlb pgo_dtlb pgo_l2tlb pgo_ptw pgo_epoch pgo_sdn

# Units read every RTL file but the top, packages first, so that a new file is
# picked up without a list of its own. The top is built from the design list.
synth_packages = rtl/pgo_pkg.sv $(filter-out rtl/pgo_pkg.sv,$(wildcard rtl/*_pkg.sv))
synth_modules = $(filter-out $(synth_packages) rtl/pgo_top.sv,$(wildcard rtl/*.sv))

.PHONY: synth synth-units $(SYNTH_DIR)/units.f

# One run: top, file list, instances to report apart
# The summary line is cut from gatesyn's own report_results lines.
define synth_run
@mkdir -p $(SYNTH_DIR)/$(1)
@$(synth_env) SYNTH_THREADS=$(SYNTH_THREADS) SYNTH_GROUPS="$(3)" gatesyn tools/synth.tcl $(1) $(2) $(SYNTH_SDC) $(SYNTH_DIR)/$(1) \
	$(SYNTH_DEFINES) > $(SYNTH_DIR)/$(1)/synth.log 2>&1; status=$$?; \
	if [ $$status -ne 0 ]; then grep -E '^(ERROR|Error)' $(SYNTH_DIR)/$(1)/synth.log | head -20; \
		echo "synth $(1): gatesyn failed (exit status $$status), see $(SYNTH_DIR)/$(1)/synth.log"; exit 1; fi; \
	if grep -q 'SDC-002' $(SYNTH_DIR)/$(1)/synth.log; then \
		grep 'SDC-002' $(SYNTH_DIR)/$(1)/synth.log; \
		echo "synth $(1): a constraint was not applied"; exit 1; fi; \
	awk -v top=$(1) '/^cells /{c=$$2} /^registers /{r=$$2} /^area /{a=$$2} /^worst slack /{s=$$3} \
		/\[FLOW-040\]/ {e=$$0; sub(/.*; /, "", e); sub(/, by an estimate.*/, "", e)} \
		END {if (s == "" || e == "") {print "synth " top ": no slack or layout estimate in the report"; exit 1} \
		printf "%-10s worst setup slack %s ns before repair, %s cells (%s registers), area %s um2\n", top, s, c, r, a; \
		printf "%-10s layout estimate: %s\n", top, e}' \
		$(SYNTH_DIR)/$(1)/synth.log > $(SYNTH_DIR)/$(1)/summary.txt; status=$$?; \
	if [ $$status -eq 0 ]; then awk -v top=$(1) 'FNR == NR {if (/\[FLOW-050\]/) {sub(/.*\[FLOW-050\] /, ""); noted = $$1}; next} \
		FNR > 2 {split($$0, field, "\t"); if (field[6] ~ /^constant/) record++} \
		END {if (FNR < 2) {print "synth " top ": the register record is empty"; exit 1} \
		printf "%-10s register bits made constant: %d in the note FLOW-050, %d in the register record\n", top, noted, record}' \
		$(SYNTH_DIR)/$(1)/synth.log $(SYNTH_DIR)/$(1)/registers.tsv >> $(SYNTH_DIR)/$(1)/summary.txt; status=$$?; fi; \
		cat $(SYNTH_DIR)/$(1)/summary.txt; exit $$status
endef

# Full design from the design file list
synth:
	@test -f $(DESIGN_FILES) || { echo "synth: $(DESIGN_FILES) is missing, so the full design cannot be synthesized"; exit 1; }
	$(call synth_run,$(TOP),$(DESIGN_FILES),$(SYNTH_TOP_GROUPS))

# Each unit alone
synth-units: $(addprefix synth-,$(SYNTH_UNITS))

$(SYNTH_DIR)/units.f:
	@mkdir -p $(SYNTH_DIR)
	@printf '%s\n' $(synth_packages) $(synth_modules) > $@

synth-%: $(SYNTH_DIR)/units.f
	@test -f rtl/$*.sv || { echo "synth $*: rtl/$*.sv is not written yet"; exit 1; }
	$(call synth_run,$*,$<)
