# Poggio-MMU build and checks

include tools/tools.mk
include tools/synth.mk
include tools/equiv.mk
include pnr/units.mk
include tools/pnr.mk
include tools/gate.mk
include formal/formal.mk
include formal/mutants/mutants.mk

TOP := pgo_top
DESIGN_FILES := rtl/pgo.f
CHECKER_FILES := rtl/pgo_checkers.f

.DEFAULT_GOAL := test
.PHONY: lint elab test test-setup bench model mutants iss

# Lint
# Besides the simulated build, the build with the SRAM macros that synthesis and
# layout take, and the reduced sizes that the layout of the largest units takes.
# The reduced-size build binds the checkers too.
lint_builds := design checkers macros layout
design_filelists := $(DESIGN_FILES)
design_waivers := rtl/lint_waivers.vlt
checkers_filelists := $(DESIGN_FILES) $(CHECKER_FILES)
checkers_waivers := rtl/lint_waivers.vlt rtl/lint_waivers_checkers.vlt
macros_filelists := dv/gate/macros.f $(DESIGN_FILES)
macros_waivers := rtl/lint_waivers.vlt dv/gate/lint_waivers.vlt
macros_defines := PGO_SRAM_MACROS
layout_filelists := $(DESIGN_FILES) $(CHECKER_FILES)
layout_waivers := rtl/lint_waivers.vlt rtl/lint_waivers_checkers.vlt
layout_defines := PGO_LAYOUT_SIZES

lint: $(addprefix lint-verilator-,$(lint_builds)) $(addprefix lint-slang-,$(lint_builds))

lint-verilator-%:
	verilator --lint-only -Wall --top-module $(TOP) $(addprefix -D,$($*_defines)) $($*_waivers) $(addprefix -f ,$($*_filelists))

lint-slang-%:
	slang --quiet -Wextra -Werror --top $(TOP) $(addprefix -D,$($*_defines)) -f rtl/lint_waivers.f $(addprefix -f ,$($*_filelists))

# Synthesis lint
ELAB_TOP := $(TOP)
ELAB_FILELIST := $(DESIGN_FILES)
ELAB_BLACKBOX :=

elab:
	$(elab_recipe)

# cocotb benches
benches := $(patsubst dv/%/bench.mk,%,$(wildcard dv/*/bench.mk))
BENCH ?= $(benches)
bench_names := $(patsubst dv/%,%,$(patsubst %/,%,$(BENCH)))
TEST_JOBS ?= $(shell nproc)

# The reference model's unit tests run with every bench, not with a chosen one.
model_unit_tests := $(if $(filter command line environment,$(origin BENCH)),,dv/model)

# The simulator compiles the design for several seconds before the first cycle of each
# simulation, so the tests of a bench share simulations of up to TEST_GROUP tests, TEST_JOBS
# simulations at a time across all benches. Every test resets the design first.
# A bench's BENCH_ALONE names the tests that need a simulation of their own, and its
# BENCH_GROUP can set fewer tests to a simulation where the tests are long. Each known issue
# runs alone too, because a failed assertion stops the simulation. When a simulation stops
# early, the tests that had not started run again in a new one.
# A bench can run the tests of another bench's module (BENCH_SOURCE, its folder) on another
# build, and then names the tests it runs in BENCH_TESTS and the rest in BENCH_LEFT_OUT.
# A bench that cannot be set up is reported by the summary, so its error is ignored here.
TEST_GROUP ?= 8

test: $(addprefix test-setup-,$(bench_names))
	@$(PYTHON) dv/scripts/regress.py test --build build/test --jobs $(TEST_JOBS) --group $(TEST_GROUP) \
		--known dv/known_issues.txt $(if $(TESTCASE),--testcase $(TESTCASE)) \
		$(if $(model_unit_tests),--pytest $(model_unit_tests)) $(bench_names)

test-setup-%:
	@rm -f build/test/$*/bench.txt
	-@$(MAKE) --no-print-directory test-setup BENCH_NAME=$*

test-setup:
	@mkdir -p build/test/$(BENCH_NAME)
	@printf '%s\n' "module $(BENCH_MODULE)" "toplevel $(BENCH_TOPLEVEL)" "seed $(bench_seed)" \
		"timeout $(or $(BENCH_TIMEOUT),600)" "alone $(BENCH_ALONE)" "group $(BENCH_GROUP)" \
		"source $(bench_source)" "tests $(BENCH_TESTS)" "leftout $(BENCH_LEFT_OUT)" \
		'command $(sim_cocotb)' \
		> build/test/$(BENCH_NAME)/bench.txt

ifdef BENCH_NAME
include dv/$(BENCH_NAME)/bench.mk
endif
bench_seed = $(or $(SEED),$(BENCH_SEED),1)
bench_source = $(or $(BENCH_SOURCE),dv/$(BENCH_NAME))

# One bench in one simulation, as the mutant runner uses it
bench:
	@mkdir -p build/test/$(BENCH_NAME)
	@$(PYTHON) dv/scripts/regress.py run --bench dv/$(BENCH_NAME) --source $(bench_source) --module $(BENCH_MODULE) \
		--toplevel $(BENCH_TOPLEVEL) --seed $(bench_seed) --known dv/known_issues.txt \
		--timeout $(or $(BENCH_TIMEOUT),600) $(if $(TESTCASE),--testcase $(TESTCASE)) \
		--build build/test/$(BENCH_NAME) --command '$(sim_cocotb)'

# Murphi models, outside CI
models := $(basename $(notdir $(wildcard model/*.m)))
model_seconds := 300

model: $(addprefix model-,$(models))
	@test -n "$(models)" || { echo "model: no Murphi model in model/"; exit 1; }

model-%:
	@mkdir -p build/model
	rumur --output build/model/$*.c model/$*.m
	cc -O2 -mcx16 -o build/model/$* build/model/$*.c -lpthread
	@timeout $(model_seconds) build/model/$* > build/model/$*.log 2>&1; status=$$?; tail -n 12 build/model/$*.log; \
	if [ $$status -eq 124 ]; then echo "model $*: ran past $(model_seconds) s"; exit 1; fi; \
	if [ $$status -ne 0 ] || ! grep -q 'No error found' build/model/$*.log; then \
		echo "model $*: failed (exit status $$status)"; exit 1; fi

# RTL mutants
mutants:
	$(PYTHON) dv/mutants/run.py $(if $(JOBS),--jobs $(JOBS)) $(UNITS)

# Cross-check of the reference model against the instruction-set simulator, outside CI
iss:
	@if [ ! -f dv/iss/Makefile ]; then \
		echo "iss: the instruction-set simulator cross-check is not present (no dv/iss/Makefile)"; exit 1; fi
	$(MAKE) -C dv/iss

include dv/coverage.mk
