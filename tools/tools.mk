# synthesis-tool lint of each build: no latch, loop, undriven or multiply
# driven net
GATESYN ?= gatesyn
POPPY ?= poppy
# one thread a run: runs go side by side, and a second thread took as much
# CPU again for the same wall time
POPPY_THREADS ?= --threads 1 --build-threads 1

include tools/sim.mk
include tools/gate.mk

.PHONY: elab $(addprefix elab-,$(BUILDS))

elab: $(addprefix elab-,$(BUILDS)) elab-tdi

$(addprefix elab-,$(BUILDS)): elab-%: rtl/mgz_%.f
	$(GATESYN) lint --top mgz_top --rules chip --no-latches --clock clk --reset rst_n -F $<

# the time deinterleaver, in neither build yet
.PHONY: elab-tdi
elab-tdi: rtl/tdi/mgz_tdi.f
	$(GATESYN) lint --top mgz_tdi --rules chip --no-latches --clock clk --reset rst_n -F $<
include tools/synth.mk
include tools/pnr.mk

# top-level tests in the project's simulator, from the same sources
TOP_SIM_STATE = --two-state=random:1 --two-state-module mgz_top
TOP_SIM_RUN = $(POPPY) sim $(POPPY_THREADS) --top tb --timescale 1ps/1ps $(TOP_SIM_STATE)
TOP_SIM_SEED = --seed 
# a later random-state option overrides the one above, so a test can start
# the design from a state of its own seed
TOP_SIM_STATE_SEED = --two-state=random:

# the same tests as one batch, which compiles the design once for every set
# of tests with the same build options. The random-state options go with
# each test, because given with the command they make every test compile
# apart. Without --calls-out the batch refuses a test that starts a program,
# so such a test fails unless it runs alone. An empty TOP_SIM_BATCH runs a
# process a test.
TOP_SIM_BATCH = tools/sim_batch.sh $(POPPY) batch --plain $(POPPY_THREADS) --top tb --timescale 1ps/1ps
TOP_SIM_TEST_OPTIONS = $(TOP_SIM_STATE)

# the tools of this folder that the CI steps call must be on the path
.PHONY: tools-check
tools-check:
	@for tool in "$(GATESYN)" "$(POPPY)"; do \
	  [ -n "$$tool" ] && command -v $$tool >/dev/null || { echo "missing tool: '$$tool'"; exit 1; }; \
	done
