# Line and branch coverage of the RTL on Verilator

COVERAGE_DIR := build/coverage
COVERAGE_JOBS ?= $(shell nproc)
COVERAGE_TARGET ?= 90

# Coverage is measured on a subset of the benches, because rerunning every bench on Verilator
# took most of the CI time. The top-level, system and unit benches hold the line and branch
# targets and every covergroup bin without the corner, progress and stress benches, and progress
# is kept for one cover point, an invalidation that drops a waiting fill, which no other bench of
# the subset reaches and its test waiting_fill_dropped_by_bump_and_fence does. Corner and stress
# still run in make test, and COVERAGE_BENCHES can name them. The largest bench comes first, so
# that its tests start first.
COVERAGE_BENCHES ?= top system progress l2tlb ptw sdn
coverage_bench_dir = $(COVERAGE_DIR)/$(BENCH_NAME)

# The generated code of the coverage builds is compiled at -O1, which compiles in well under
# half the time of Verilator's default of -Os.
COVERAGE_OPT ?= -O1

# Benches with the same top level, files and options share one build, named by their digest.
coverage_key = $(shell $(PYTHON) dv/scripts/coverage.py key --filelist $(BENCH_FILELIST) -- \
	$(BENCH_TOPLEVEL) $(BENCH_RANDOM_START) $(BENCH_DEFINES) $(BENCH_PARAMS) $(COVERAGE_OPT))
coverage_build_dir = $(COVERAGE_DIR)/builds/$(coverage_key)

verilator_cocotb_lib = $$($(cocotb_config) --lib-dir)
verilator_cocotb_main = $$($(cocotb_config) --share)/lib/verilator/verilator.cpp

# Verilated bench with coverage
# A random start covers the whole model (+verilator+rand+reset+2), where the simulator
# randomizes BENCH_RANDOM_START alone, because Verilator sets every initial value alike.
# Initial edges are kept so that a reset that starts low still resets asynchronously.
coverage_verilate = verilator -cc --exe -Mdir $(coverage_build_dir)/obj \
	--top-module $(BENCH_TOPLEVEL) --prefix Vtop -o Vtop \
	--vpi --public-flat-rw --timescale 1ns/1ps \
	--assert --coverage-line --coverage-user \
	-Wno-fatal -Wno-lint -Wno-style rtl/lint_waivers.vlt rtl/lint_waivers_checkers.vlt \
	$(if $(BENCH_RANDOM_START),--x-assign unique --x-initial unique --x-initial-edge) \
	$(addprefix -D,$(BENCH_DEFINES)) $(addprefix -G,$(BENCH_PARAMS)) \
	-f $(BENCH_FILELIST) $(if $(BENCH_RANDOM_START),-DCOVERAGE_START_UNIT=$(BENCH_RANDOM_START) dv/coverage_start.sv) \
	-LDFLAGS "-Wl,-rpath,$(verilator_cocotb_lib) -L$(verilator_cocotb_lib) -lcocotbvpi_verilator" \
	$(verilator_cocotb_main)

# Each run writes its own results file, and its coverage data goes beside it.
coverage_sim = PYGPI_PYTHON_BIN="$$($(cocotb_config) --python-bin)" \
	GPI_USERS="$$($(cocotb_config) --libpython);$$($(cocotb_config) --pygpi-entry-point)" \
	$(coverage_build_dir)/obj/Vtop +verilator+seed+$(bench_seed) \
	$(if $(BENCH_RANDOM_START),+verilator+rand+reset+2) \
	+verilator+coverage+file+$${COCOTB_RESULTS_FILE%.xml}.dat

.PHONY: coverage coverage-build coverage-verilate

# The coverage script builds the benches one after another and runs the tests of each, one to a
# simulation and COVERAGE_JOBS at a time, as soon as its build is done, each from the bench's
# seed. A bench that fails to build writes no bench.txt, and the summary fails on that. The
# build stamps are removed first, so that every build is made again from the sources.
coverage:
	@rm -rf $(COVERAGE_DIR)/merged.dat $(COVERAGE_DIR)/annotated $(COVERAGE_DIR)/*/bench.txt \
		$(COVERAGE_DIR)/*/outcome.json $(COVERAGE_DIR)/*/*.dat $(COVERAGE_DIR)/*/tests \
		$(COVERAGE_DIR)/builds/*/built
	@$(PYTHON) dv/scripts/coverage.py --build $(COVERAGE_DIR) --jobs $(COVERAGE_JOBS) --make "$(MAKE)" \
		--known dv/known_issues.txt \
		--design $(DESIGN_FILES) --exclusions dv/coverage_exclusions.txt \
		--covers rtl/checkers/pgo_cover.sv --target $(COVERAGE_TARGET) $(COVERAGE_BENCHES)

coverage-build-%:
	@$(MAKE) --no-print-directory coverage-build BENCH_NAME=$*

# The lock lets one of the benches that share a build make it while the others wait.
coverage-build:
	@mkdir -p $(coverage_bench_dir) $(coverage_build_dir)
	@flock $(coverage_build_dir)/lock $(MAKE) --no-print-directory coverage-verilate \
		BENCH_NAME=$(BENCH_NAME)
	@printf '%s\n' "module $(BENCH_MODULE)" "toplevel $(BENCH_TOPLEVEL)" "filelist $(BENCH_FILELIST)" "seed $(bench_seed)" \
		"timeout $(or $(BENCH_TIMEOUT),600)" 'command $(coverage_sim)' > $(coverage_bench_dir)/bench.txt

coverage-verilate:
	@if [ -f $(coverage_build_dir)/built ]; then echo "coverage: $(BENCH_NAME) shares the build in $(coverage_build_dir)"; exit 0; fi; \
	echo "coverage: building $(BENCH_NAME) in $(coverage_build_dir)"; \
	$(coverage_verilate) > $(coverage_build_dir)/build.log 2>&1 \
		&& $(MAKE) --no-print-directory -C $(coverage_build_dir)/obj -f Vtop.mk OPT_FAST=$(COVERAGE_OPT) \
			>> $(coverage_build_dir)/build.log 2>&1 \
		|| { tail -n 30 $(coverage_build_dir)/build.log; echo "coverage: $(BENCH_NAME) did not build, see $(coverage_build_dir)/build.log"; exit 1; }; \
	touch $(coverage_build_dir)/built
