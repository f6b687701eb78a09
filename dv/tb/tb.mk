# top-level testbench: one build a configuration, one run a test

TB_CONFIG ?= small
# TB_RAM_MACROS=1 maps the RAM wrappers to the PDK's macros, as synthesis
# does, and simulates them with their models in rtl/common/macros
TB_RAM_MACROS ?= 0
TB_VARIANT = $(TB_CONFIG)$(if $(filter 1,$(TB_RAM_MACROS)),-macros)
TB_DIR := $(abspath $(BUILD))/tb
TB_OBJ = $(TB_DIR)/verilator-$(TB_VARIANT)
TB_VECTORS := $(abspath $(BUILD))/model/vectors
TB_SOURCES := $(wildcard dv/tb/*.sv dv/tb/*.svh dv/tb/*.f)
TB_TIMEOUT ?= 1800

TOP_TESTS := \
	regs_reset \
	regs_access \
	regs_refuse \
	reset_core_access \
	reset_sat_access \
	mem_qpsk \
	sat_frames \
	sat_qpsk \
	both_lanes \
	axi_random \
	sat_drop_noslot \
	sat_gap_cut \
	sat_early_start \
	reset_core_traffic \
	reset_core_reads \
	reset_sat_traffic \
	refuse_inflight \
	axi_errors \
	out_backpressure

# each further test file lists its own tests
include $(sort $(wildcard dv/tb/tests_*.mk))

# the same file list for Verilator and for the project's simulator
tb_files = $(if $(filter 1,$(TB_RAM_MACROS)),+define+MGZ_RAM_MACROS $(sort $(wildcard rtl/common/macros/*.sv))) \
	-F rtl/mgz_$(1).f -F rtl/sim_checkers.f +incdir+dv/tb -F dv/tb/tb.f

# random delays in the testbench are never zero, so the zero-delay scheduler
# is not needed; lint of the design is the lint target's job
TB_VERILATOR_FLAGS = --binary --timing --assert --no-sched-zero-delay \
	--x-initial unique --x-assign unique --timescale 1ps/1ps \
	-Wno-fatal -Wno-lint -Wno-style --top-module tb -j 0 $(VERILATOR_SPLIT)

TEST_VECTORS += tb-vectors-strict
TEST_PREPARE += tb-vectors

.PHONY: lint-tb tb-build tb-vectors tb-vectors-strict test-top test-top-verilator test-top-large test-top-sim test-top-macros test-top-macros-run test-top-macros-large $(addprefix test-top-,$(TOP_TESTS))

# the binary takes the time the build started, so a source edited during
# the long C++ compile makes the next run build again
$(TB_DIR)/verilator-%/Vtb: $(TB_SOURCES) $(wildcard rtl/*.f rtl/*.sv rtl/*/*.sv rtl/common/macros/*.sv)
	@mkdir -p $(@D)
	@touch $(@D)/build.start
	$(VERILATOR) $(TB_VERILATOR_FLAGS) -Mdir $(@D) \
	  $(call tb_files,$(TB_CONFIG)) > $(@D)/build.log 2>&1 || \
	  { tail -n 20 $(@D)/build.log; rm -f $@; exit 1; }
	@touch -r $(@D)/build.start $@

tb-build:
	-@$(MAKE) --no-print-directory $(TB_OBJ)/Vtb

# steps that run side by side take the lock in turn, so the vectors are
# made once; the tests fail by themselves without them, while test-vectors
# fails at once
tb-vectors-strict:
	@mkdir -p $(TB_DIR)
	@flock $(TB_DIR)/vectors.lock $(MAKE) --no-print-directory $(MODEL_VECTOR_STAMP) > $(TB_DIR)/vectors.log 2>&1 || \
	  { echo "vector generation failed, see $(TB_DIR)/vectors.log"; exit 1; }

tb-vectors:
	-@$(MAKE) --no-print-directory tb-vectors-strict

# Verilator's run and the project simulator's run of the same sources;
# TOP_SIM_RUN and TOP_SIM_SEED, the project simulator's command and seed
# option, come from the tool settings in tools/
TB_VERILATOR_RUN = $(TB_OBJ)/Vtb +verilator+rand+reset+2 +DUMP_DIR=$(TB_DIR)/logs-$(TB_VARIANT)
TB_SIM_RUN = $(TOP_SIM_RUN) $(call tb_files,$(TB_CONFIG)) +DUMP_DIR=$(TB_DIR)/sim-logs-$(TB_VARIANT)
TB_SIM_BATCH = $(if $(TOP_SIM_BATCH),$(TOP_SIM_BATCH) $(call tb_files,$(TB_CONFIG)) +DUMP_DIR=$(TB_DIR)/sim-logs-$(TB_VARIANT))

# $(1) run command, $(2) seed option, $(3) log folder, $(4) random-state
# option, $(5) batch command and $(6) the options it gives every test
tb_run = TB_RUN="$(1)" TB_SEED_OPTION="$(2)" TB_VECTORS=$(TB_VECTORS) \
	TB_TIMEOUT=$(TB_TIMEOUT) TB_STATE_OPTION="$(4)" TB_STATE_TESTS="$(TOP_STATE_TESTS)" \
	TB_BATCH="$(5)" TB_TEST_OPTIONS="$(6)" TB_ALONE_TESTS="$(TOP_ALONE_TESTS)" dv/tb/run_top.sh $(3)

# a batch keeps the files that a test writes in a folder of its own while it
# runs, so a test that runs a program on its own dumps runs as a process of
# its own
TOP_ALONE_TESTS := modes_parity

# the project's simulator compiles the design in seconds where Verilator
# takes many minutes, so the default runs use it when the tool settings
# name it (decided when the recipe runs, since those settings are read after
# this file), as one batch where they name one; test-top-verilator stays
# for coverage
TB_SIM_TESTS = $(call tb_run,$(TB_SIM_RUN),$(TOP_SIM_SEED),$(TB_DIR)/sim-logs-$(TB_VARIANT),$(TOP_SIM_STATE_SEED),$(TB_SIM_BATCH),$(if $(TB_SIM_BATCH),$(TOP_SIM_TEST_OPTIONS)))
TB_DEFAULT_RUN = $(if $(TOP_SIM_RUN),$(TB_SIM_TESTS),$(call tb_run,$(TB_VERILATOR_RUN),+verilator+seed+,$(TB_DIR)/logs-$(TB_VARIANT)))

test-top:
	@$(MAKE) --no-print-directory $(if $(TOP_SIM_RUN),test-top-sim,test-top-verilator)

# a build error or missing vectors leave every test to fail by itself
test-top-verilator: tb-vectors
	-@$(MAKE) --no-print-directory $(TB_OBJ)/Vtb
	@$(call tb_run,$(TB_VERILATOR_RUN),+verilator+seed+,$(TB_DIR)/logs-$(TB_VARIANT)) $(TOP_TESTS)

test-top-sim: tb-vectors
	@$(TB_SIM_TESTS) $(TOP_TESTS)

test-top-large:
	@$(MAKE) --no-print-directory test-top TB_CONFIG=large

# a few tests on the macro mapping of the RAM wrappers, whose models leave
# read data unknown wherever the PDK's views do
TOP_MACRO_TESTS ?= mem_qpsk both_lanes modes_psk readback

test-top-macros:
	@$(MAKE) --no-print-directory TB_RAM_MACROS=1 test-top-macros-run

test-top-macros-run: tb-vectors
	$(if $(TOP_SIM_RUN),,-@$(MAKE) --no-print-directory $(TB_OBJ)/Vtb)
	@$(TB_DEFAULT_RUN) $(TOP_MACRO_TESTS)

test-top-macros-large:
	@$(MAKE) --no-print-directory test-top-macros TB_CONFIG=large

# one test alone; vectors are made only when out of date
$(addprefix test-top-,$(TOP_TESTS)): test-top-%:
	@$(MAKE) --no-print-directory tb-vectors
	$(if $(TOP_SIM_RUN),,-@$(MAKE) --no-print-directory $(TB_OBJ)/Vtb)
	@$(TB_DEFAULT_RUN) $*

# lint of the testbench itself on both builds, with its own waivers; the
# sequencer's checker is read too, because the performance monitor takes the
# stall class from it
lint-tb:
	@for config in $(BUILDS); do \
	  $(VERILATOR) --lint-only -Wall --timing --no-sched-zero-delay --timescale 1ps/1ps \
	    --top-module tb rtl/lint/waivers.vlt dv/tb/tb_waivers.vlt \
	    -F rtl/mgz_$$config.f rtl/seq/mgz_seq_chk.sv +incdir+dv/tb -F dv/tb/tb.f || exit 1; \
	  $(SLANG) --quiet --top tb --timescale 1ps/1ps \
	    -F rtl/mgz_$$config.f rtl/seq/mgz_seq_chk.sv +incdir+dv/tb -F dv/tb/tb.f || exit 1; \
	done
