# Simulator and synthesis command lines

PYTHON ?= python3
cocotb_config = $(PYTHON) -m cocotb_tools.config

# cocotb bench on the simulator
# The simulator stops at its first error, so that a failed concurrent assertion
# fails the test that was running. Without it the failure is only logged and
# every test still passes.
sim_cocotb = PYGPI_PYTHON_BIN="$$($(cocotb_config) --python-bin)" \
	GPI_USERS="$$($(cocotb_config) --libpython);$$($(cocotb_config) --pygpi-entry-point)" \
	poppy sim -f $(BENCH_FILELIST) --top $(BENCH_TOPLEVEL) \
	--timescale 1ns/1ps --seed $(bench_seed) --stop-after-errors 1 \
	$(addprefix -D,$(BENCH_DEFINES)) $(addprefix -G,$(BENCH_PARAMS)) \
	$(if $(BENCH_RANDOM_START),--two-state=random:$(bench_seed) --two-state-module $(BENCH_RANDOM_START)) \
	-vpi "$$($(cocotb_config) --lib-name-path vpi icarus)"

# Synthesis lint
# The exit status covers every refusal, and a warning is taken as a refusal too
# because undriven bits and loops are first reported as warnings.
define elab_recipe
@mkdir -p build/elab
@gatesyn lint --top $(ELAB_TOP) --rules chip --no-latches \
	$(addprefix --blackbox ,$(ELAB_BLACKBOX)) -f $(ELAB_FILELIST) \
	> build/elab/lint.log 2>&1; status=$$?; cat build/elab/lint.log; \
	if [ $$status -ne 0 ] || grep -q '^Warning:' build/elab/lint.log; then \
		echo "elab: synthesis lint failed, refused the design or warned (exit status $$status)"; exit 1; fi; \
	echo "elab: $(ELAB_TOP) passed synthesis lint"
endef
