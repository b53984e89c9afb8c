# Layout unit by unit: gatesyn netlist, the stock OpenROAD flow run on laypnr, eqcheck of the routed netlist

PNR_DIR := build/pnr
PNR_CORES ?= $(shell nproc)
PNR_TIMEOUT ?= 3600
pnr_timeout = $(or $(PNR_TIMEOUT_$(1)),$(PNR_TIMEOUT))
PNR_EQUIV_WALL ?= 1800

pnr_kit := $(PDK_ROOT)/ihp-sg13g2/libs.ref
pnr_cells := $(pnr_kit)/sg13g2_stdcell
pnr_macro := $(pnr_kit)/sg13g2_sram/lib/RM_IHPSG13_2P_256x32_c2_bm_bist
pnr_libs := $(pnr_cells)/lib/sg13g2_stdcell_slow_1p08V_125C.lib $(pnr_macro)_slow_1p08V_125C.lib
pnr_lefs := $(pnr_cells)/lef/sg13g2_tech.lef $(pnr_cells)/lef/sg13g2_stdcell.lef \
	$(pnr_kit)/sg13g2_sram/lef/RM_IHPSG13_2P_256x32_c2_bm_bist.lef
pnr_sources = $(synth_packages) $(synth_modules)
pnr_comma := ,
pnr_lib_list := $(subst ' ','$(pnr_comma) ',$(patsubst %,'%',$(pnr_libs)))

# Units, size sets and parts come from pnr/units.mk. A part cut out of a
# larger unit is synthesized as that unit with its other parts as black boxes,
# which pnr/carve.py then turns into ports, and it is put back together with
# the boxes for the equivalence check.
pnr_defines = $(PNR_DEFINES) $(if $(filter $(1),$(PNR_REDUCED_UNITS)),$(PNR_REDUCED_DEFINE))
pnr_top = $(or $(PNR_TOP_$(1)),$(1))
pnr_boxes = $(PNR_BOXES_$(1))
pnr_parts = $(or $(PNR_PARTS_$(1)),$(1))
pnr_box_sources = $(foreach box,$(call pnr_boxes,$(1)),rtl/$(box).sv)

pnr_unit_dir = $(PNR_DIR)/$(1)

# Each pass of make pnr gets a token of its own. Every stage of a unit
# stamps the token of the pass it ran in, after clearing what it and the
# later stages wrote before, and the report takes only the stamps of the
# latest pass. A stage run alone joins the latest pass.
pnr_pass := $(PNR_DIR)/pass.txt
define pnr_stamp
@test -f $(pnr_pass) || { mkdir -p $(PNR_DIR) && date +%s.%N > $(pnr_pass); }
@cp $(pnr_pass) $(call pnr_unit_dir,$(1))/$(2).pass
endef

# Kit and flow the layout needs
define pnr_need_kit
@test -n "$(PDK_ROOT)" -a -d "$(PDK_ROOT)/ihp-sg13g2" || { echo "pnr: PDK_ROOT does not name a folder with ihp-sg13g2"; exit 1; }
endef

pnr_results = $(PNR_DIR)/$(1)/flow/results/ihp-sg13g2/$(1)/base
pnr_reports = $(PNR_DIR)/$(1)/flow/reports/ihp-sg13g2/$(1)/base

.PHONY: pnr pnr-report pnr-wiring

# Every unit is tried, and the report then fails on any unit that did not pass.
pnr:
	@mkdir -p $(PNR_DIR)
	@date +%s.%N > $(pnr_pass)
	-@$(MAKE) --no-print-directory -k $(addprefix pnr-,$(PNR_UNITS))
	@$(MAKE) --no-print-directory pnr-report

# The rest of a unit laid out in parts or pieces, with boxes for the others,
# carries the map of their cuts, whose budgets the report checks against the SDC's skew
# bound. The packages and the reduced units give the report the layout of
# the L2's answer at each unit's sizes.
pnr_cut_rests = $(foreach unit,$(pnr_all_units),$(foreach part,$(call pnr_parts,$(unit)),$(if $(PNR_BOXES_$(part)),$(part))))

# The top with every unit as a black box, whose wiring pairs the ports of
# the cuts between units for the report
pnr-wiring:
	$(pnr_need_kit)
	@rm -rf $(PNR_DIR)/wiring
	@mkdir -p $(PNR_DIR)/wiring
	@$(synth_env) gatesyn --top $(TOP) $(addprefix --blackbox ,$(SYNTH_UNITS)) $(addprefix --lib ,$(pnr_libs)) \
		$(addprefix --lef ,$(pnr_lefs)) --same-polarity $(addprefix -D,$(PNR_DEFINES)) -o $(PNR_DIR)/wiring/$(TOP).v \
		$(pnr_sources) rtl/$(TOP).sv > $(PNR_DIR)/wiring/synth.log 2>&1 || \
		{ echo "pnr: the top's wiring was not synthesized, see $(PNR_DIR)/wiring/synth.log"; exit 1; }

pnr-report: pnr-wiring
	@$(PYTHON) pnr/report.py --dir $(PNR_DIR) --sdc $(SYNTH_SDC) $(addprefix --package ,$(synth_packages)) \
		--wiring $(PNR_DIR)/wiring/$(TOP).v --pass $(pnr_pass) $(addprefix --define ,$(PNR_DEFINES)) \
		$(addprefix --reduced ,$(PNR_REDUCED_UNITS)) --reduced-define $(PNR_REDUCED_DEFINE) \
		$(addprefix --cut-rest ,$(pnr_cut_rests)) $(foreach unit,$(pnr_all_units),$(call pnr_parts,$(unit)))

# A unit laid out in parts is done when every part is.
define pnr_split_rule
pnr-$(1): $(addprefix pnr-,$(PNR_PARTS_$(1)))
	@echo "pnr $(1): every part laid out and checked"
endef
$(foreach unit,$(PNR_UNITS),$(if $(PNR_PARTS_$(unit)),$(eval $(call pnr_split_rule,$(unit)))))

# The stages run in order and stop at the first that fails, also under -j or -k.
pnr-%:
	@$(MAKE) --no-print-directory pnr-synth-$* && $(MAKE) --no-print-directory pnr-layout-$* && \
		$(MAKE) --no-print-directory pnr-equiv-$*
	@echo "pnr $*: synthesis, layout and equivalence check done"

# Synthesis at the slow corner, with the stage hints that the equivalence check reads
pnr-synth-%:
	@rm -rf $(call pnr_unit_dir,$*)
	@mkdir -p $(call pnr_unit_dir,$*)/synth $(call pnr_unit_dir,$*)/check/in
	$(call pnr_stamp,$*,synth)
	$(pnr_need_kit)
	@test -f rtl/$(call pnr_top,$*).sv || { echo "pnr $*: rtl/$(call pnr_top,$*).sv is not written"; exit 1; }
	@$(synth_env) gatesyn --top $(call pnr_top,$*) $(addprefix --blackbox ,$(call pnr_boxes,$*)) \
		$(addprefix --lib ,$(pnr_libs)) $(addprefix --lef ,$(pnr_lefs)) \
		--dont-use sg13g2_lgcp_1 --dont-use sg13g2_sighold --dont-use sg13g2_slgcp_1 --dont-use sg13g2_dfrbp_2 \
		--tie-cells sg13g2_tielo L_LO sg13g2_tiehi L_HI --reset rst_ni --same-polarity --sdc $(SYNTH_SDC) \
		$(addprefix -D,$(call pnr_defines,$*)) --threads $(PNR_CORES) \
		--stages $(call pnr_unit_dir,$*)/check/in/stages -o $(call pnr_unit_dir,$*)/synth/$*.whole.v $(pnr_sources) \
		> $(call pnr_unit_dir,$*)/synth/synth.log 2>&1 || \
		{ grep -E '^(ERROR|Error)' $(call pnr_unit_dir,$*)/synth/synth.log | head; \
		echo "pnr $*: synthesis failed, see $(call pnr_unit_dir,$*)/synth/synth.log"; exit 1; }
	@if grep -q 'SDC-002' $(call pnr_unit_dir,$*)/synth/synth.log; then \
		grep 'SDC-002' $(call pnr_unit_dir,$*)/synth/synth.log; \
		echo "pnr $*: a constraint was not applied in synthesis"; exit 1; fi
	@if [ -n "$(call pnr_boxes,$*)" ]; then \
		$(PYTHON) pnr/carve.py cut $(addprefix --box ,$(call pnr_boxes,$*)) --rtl $(call pnr_box_sources,$*) \
			--map $(call pnr_unit_dir,$*)/synth/carve.json \
			$(call pnr_unit_dir,$*)/synth/$*.whole.v $(call pnr_unit_dir,$*)/synth/$*.v || exit 1; \
	else mv $(call pnr_unit_dir,$*)/synth/$*.whole.v $(call pnr_unit_dir,$*)/synth/$*.v; fi
	@echo "pnr $*: synthesized, $$(grep -c '^ *sg13g2_\|^ *RM_IHPSG13' $(call pnr_unit_dir,$*)/synth/$*.v) cell instances"

# Layout from the netlist to the final GDS
# Every stage is redone from the netlist, so the flow's folder starts empty.
# The exit status goes to a file of its own, which the report reads, and 124
# there is a time-out.
pnr-layout-%:
	@rm -rf $(call pnr_unit_dir,$*)/flow $(addprefix $(call pnr_unit_dir,$*)/,layout.status layout.pass \
		equivalence.status equiv.pass)
	@test -f $(call pnr_unit_dir,$*)/synth/$*.v || { echo "pnr $*: no netlist, run make pnr-synth-$*"; exit 1; }
	@test -d "$(FLOW_HOME)" || { echo "pnr $*: FLOW_HOME does not name the flow's folder"; exit 1; }
	@mkdir -p $(call pnr_unit_dir,$*)/flow
	$(call pnr_stamp,$*,layout)
	@echo "pnr $*: layout on $(PNR_CORES) cores, log in $(call pnr_unit_dir,$*)/flow/flow.log"
	@timeout -k 60 $(call pnr_timeout,$*) env -u MAKEFLAGS -u MFLAGS PNR_WIRING_TCL=$(CURDIR)/tools/pnr/wiring.tcl \
		$(MAKE) -f $(FLOW_HOME)/Makefile \
		DESIGN_CONFIG=$(CURDIR)/pnr/config.mk PNR_ROOT=$(CURDIR) PNR_UNIT=$* PNR_TOP=$(call pnr_top,$*) \
		PNR_NETLIST=$(CURDIR)/$(call pnr_unit_dir,$*)/synth/$*.v \
		WORK_HOME=$(CURDIR)/$(call pnr_unit_dir,$*)/flow \
		OPENROAD_EXE=$$(command -v laypnr) NUM_CORES=$(PNR_CORES) finish \
		> $(call pnr_unit_dir,$*)/flow/flow.log 2>&1; status=$$?; \
		echo $$status > $(call pnr_unit_dir,$*)/layout.status; \
		if [ $$status -eq 124 ]; then echo "pnr $*: layout timed out after $(call pnr_timeout,$*) s"; exit 1; fi; \
		if [ $$status -ne 0 ]; then tail -n 20 $(call pnr_unit_dir,$*)/flow/flow.log; \
			echo "pnr $*: layout failed (exit status $$status)"; exit 1; fi
	@echo "pnr $*: routed, figures in $(call pnr_reports,$*)/signoff.txt"

# Equivalence of the routed netlist with the RTL
# eqcheck refuses inputs in its working folder, so they go one folder below
# it. The verdict goes to a file of its own for the report.
pnr-equiv-%:
	@rm -f $(call pnr_unit_dir,$*)/equivalence.status $(call pnr_unit_dir,$*)/equiv.pass
	@rm -rf $(call pnr_unit_dir,$*)/check/in/ref.* $(call pnr_unit_dir,$*)/check/in/net.v
	@test -f $(call pnr_unit_dir,$*)/layout.status || { echo "pnr $*: no layout, run make pnr-layout-$*"; exit 1; }
	@test -f $(call pnr_results,$*)/6_final.v || { echo "pnr $*: no routed netlist, run make pnr-layout-$*"; exit 1; }
	@mkdir -p $(call pnr_unit_dir,$*)/check/in
	$(call pnr_stamp,$*,equiv)
	@gatesyn ref --top $(call pnr_top,$*) $(addprefix --blackbox ,$(call pnr_boxes,$*)) \
		$(addprefix --lib ,$(pnr_libs)) $(addprefix -D,$(call pnr_defines,$*)) \
		--findings $(call pnr_unit_dir,$*)/check/in/ref.findings -o $(call pnr_unit_dir,$*)/check/in/ref.v $(pnr_sources) \
		> $(call pnr_unit_dir,$*)/check/ref.log 2>&1 || \
		{ echo "failed: no reference" > $(call pnr_unit_dir,$*)/equivalence.status; \
		echo "pnr $*: the reference was not written, see $(call pnr_unit_dir,$*)/check/ref.log"; exit 1; }
	@if [ -n "$(call pnr_boxes,$*)" ]; then \
		$(PYTHON) pnr/carve.py restore --map $(call pnr_unit_dir,$*)/synth/carve.json \
			--reference $(call pnr_unit_dir,$*)/check/in/ref.v \
			$(call pnr_results,$*)/6_final.v $(call pnr_unit_dir,$*)/check/in/net.v || exit 1; \
	else cp $(call pnr_results,$*)/6_final.v $(call pnr_unit_dir,$*)/check/in/net.v; fi
	@sed -e 's|@TOP@|$(call pnr_top,$*)|' -e "s|@LIBS@|$(pnr_lib_list)|" \
		-e 's|@WALL@|$(PNR_EQUIV_WALL)|' -e 's|@THREADS@|$(PNR_CORES)|' \
		tools/pnr/equiv.yaml > $(call pnr_unit_dir,$*)/check/job.yaml
	@cd $(call pnr_unit_dir,$*)/check && eqcheck --config job.yaml > eqcheck.out 2>&1; status=$$?; \
		grep -o 'Verdict: .*' eqcheck.out; \
		if [ $$status -ne 0 ] || ! grep -q 'Verdict: EQUIVALENT' eqcheck.out; then \
			echo "failed: exit status $$status" > ../equivalence.status; \
			echo "pnr $*: the routed netlist was not proved equal to the RTL, see $(call pnr_unit_dir,$*)/check"; exit 1; fi; \
		echo "equivalent" > ../equivalence.status; \
		echo "pnr $*: routed netlist proved equal to the RTL"
