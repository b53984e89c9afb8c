# Line and branch coverage of the RTL on Verilator

COVERAGE_DIR := build/coverage
COVERAGE_JOBS ?= $(shell nproc)
COVERAGE_TARGET ?= 90

# Coverage is taken on the named tests below, because every test of every bench on Verilator
# took 51 minutes on three jobs (147 CPU-minutes). With all of them, lines reached 96.8% and
# branches 97.3%, with every cover point and every covergroup bin hit. The list holds every
# cover point and bin of that run and at least 94% of lines and of branches, which leaves room
# above the target for design lines added later. It was picked by
# `dv/scripts/coverage.py choose` from that run, among the ring benches only, so that a single
# build serves it. A test added later is not in it until it is added here. A whole bench is
# named by its name alone (COVERAGE_TESTS=corner). The longest tests come first, so that they
# start first.
COVERAGE_TESTS ?= \
	top:fence_scopes \
	top:walk_modes \
	top:outcomes_by_access \
	top:apb_registers \
	top:violation_log \
	top:early_node_announcement \
	system:crossing_shootdowns_during_gvma \
	system:walk_faults_on_every_walker \
	system:parked_bump_frees_apb \
	stress:superpage_remap_seed_b \
	stress:reset_mid_random_traffic \
	progress:waiting_fill_dropped_by_bump_and_fence \
	corner:reserved_encodings_two_stages
coverage_bench_dir = $(COVERAGE_DIR)/$(BENCH_NAME)

# A new list is picked from a run of whole benches (make coverage COVERAGE_TESTS="top system
# progress corner stress", then make coverage-choose).
COVERAGE_CHOOSE_TARGET ?= 94
COVERAGE_CHOOSE_BENCHES ?= top system progress corner stress

# The generated code of the coverage builds is compiled at -O1, which compiles in well under
# half the time of Verilator's default of -Os.
COVERAGE_OPT ?= -O1

# Every bench of the four-node ring is built once, from the top-level bench's file list, which
# holds all of their design, checker and testbench files. The build can start from a random
# state, and only the benches that ask for one get it at run time. The system bench's assertion
# control is left out, because with it in the build the top-level tests failed at time zero: the
# control's own time-zero run undid the hold of the random start. dr4_underflow, the one test
# that drives the control, cannot run on this build and is not in the list.
ring_filelist := dv/top/top.f
ring_start := pgo_top
ring_bench = $(filter pgo_tb_ring,$(BENCH_TOPLEVEL))
coverage_filelist = $(if $(ring_bench),$(ring_filelist),$(BENCH_FILELIST))
coverage_start = $(if $(ring_bench),$(ring_start),$(BENCH_RANDOM_START))

# Benches with the same top level, files and options share one build, named by their digest.
coverage_key = $(shell $(PYTHON) dv/scripts/coverage.py key --filelist $(coverage_filelist) -- \
	$(BENCH_TOPLEVEL) $(coverage_start) $(BENCH_DEFINES) $(BENCH_PARAMS) $(COVERAGE_OPT))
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
	$(if $(coverage_start),--x-assign unique --x-initial unique --x-initial-edge) \
	$(addprefix -D,$(BENCH_DEFINES)) $(addprefix -G,$(BENCH_PARAMS)) \
	-f $(coverage_filelist) $(if $(coverage_start),-DCOVERAGE_START_UNIT=$(coverage_start) dv/coverage_start.sv) \
	-LDFLAGS "-Wl,-rpath,$(verilator_cocotb_lib) -L$(verilator_cocotb_lib) -lcocotbvpi_verilator" \
	$(verilator_cocotb_main)

# Each run writes its own results file, and its coverage data goes beside it.
coverage_sim = PYGPI_PYTHON_BIN="$$($(cocotb_config) --python-bin)" \
	GPI_USERS="$$($(cocotb_config) --libpython);$$($(cocotb_config) --pygpi-entry-point)" \
	$(coverage_build_dir)/obj/Vtop +verilator+seed+$(bench_seed) \
	$(if $(BENCH_RANDOM_START),+verilator+rand+reset+2) \
	+verilator+coverage+file+$${COCOTB_RESULTS_FILE%.xml}.dat

.PHONY: coverage coverage-choose coverage-build coverage-verilate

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
		--covers rtl/checkers/pgo_cover.sv --target $(COVERAGE_TARGET) $(COVERAGE_TESTS)

coverage-choose:
	@$(PYTHON) dv/scripts/coverage.py choose --build $(COVERAGE_DIR) --design $(DESIGN_FILES) \
		--exclusions dv/coverage_exclusions.txt --covers rtl/checkers/pgo_cover.sv \
		--target $(COVERAGE_CHOOSE_TARGET) $(COVERAGE_CHOOSE_BENCHES)

coverage-build-%:
	@$(MAKE) --no-print-directory coverage-build BENCH_NAME=$*

# The lock lets one of the benches that share a build make it while the others wait.
coverage-build:
	@mkdir -p $(coverage_bench_dir) $(coverage_build_dir)
	@flock $(coverage_build_dir)/lock $(MAKE) --no-print-directory coverage-verilate \
		BENCH_NAME=$(BENCH_NAME)
	@printf '%s\n' "module $(BENCH_MODULE)" "toplevel $(BENCH_TOPLEVEL)" "filelist $(coverage_filelist)" "seed $(bench_seed)" \
		"timeout $(or $(BENCH_TIMEOUT),600)" 'command $(coverage_sim)' > $(coverage_bench_dir)/bench.txt

coverage-verilate:
	@if [ -f $(coverage_build_dir)/built ]; then echo "coverage: $(BENCH_NAME) shares the build in $(coverage_build_dir)"; exit 0; fi; \
	echo "coverage: building $(BENCH_NAME) in $(coverage_build_dir)"; \
	$(coverage_verilate) > $(coverage_build_dir)/build.log 2>&1 \
		&& $(MAKE) --no-print-directory -C $(coverage_build_dir)/obj -f Vtop.mk OPT_FAST=$(COVERAGE_OPT) \
			>> $(coverage_build_dir)/build.log 2>&1 \
		|| { tail -n 30 $(coverage_build_dir)/build.log; echo "coverage: $(BENCH_NAME) did not build, see $(coverage_build_dir)/build.log"; exit 1; }; \
	touch $(coverage_build_dir)/built
