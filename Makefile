SHELL := /bin/bash
BUILD ?= build
PYTHON ?= python3
VERILATOR ?= verilator
SLANG ?= slang
BUILDS := large small

# one C++ file for each piece of Verilator's output, so that a model's
# compiles spread over the cores; with build jobs given, Verilator otherwise
# merges them into one file a job, and one such file of the decoder bench
# compiled for over 20 minutes. The runtime files that every model compiles
# are cached in the build folder (dv/runtime_cache.mk).
VERILATOR_SPLIT := --output-groups 0 --output-split-cfuncs 20000 -MAKEFLAGS --file=$(abspath dv/runtime_cache.mk)
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache

VERIBLE_FORMAT ?= verible-verilog-format
FORMAT_FLAGS := rtl/lint/verible_format.flags
SV_SOURCES = $(sort $(shell find rtl dv -name '*.sv' -o -name '*.svh'))

.PHONY: all lint test elab format lint-format $(addprefix lint-,$(BUILDS))

all: lint test elab

lint: lint-format $(addprefix lint-,$(BUILDS)) lint-tdi

# every SystemVerilog file must be what the formatter makes of it
lint-format:
	@bad=0; for file in $(SV_SOURCES); do \
	  $(VERIBLE_FORMAT) --flagfile $(FORMAT_FLAGS) --verify $$file >/dev/null 2>&1 || \
	    { echo "not formatted: $$file"; bad=1; }; \
	done; exit $$bad

format:
	@for file in $(SV_SOURCES); do $(VERIBLE_FORMAT) --flagfile $(FORMAT_FLAGS) --inplace $$file || exit 1; done

# each build with its checkers bound, as the simulations read it
$(addprefix lint-,$(BUILDS)): lint-%: rtl/mgz_%.f rtl/sim_checkers.f
	$(VERILATOR) --lint-only -Wall --top-module mgz_top rtl/lint/waivers.vlt -F $< -F rtl/sim_checkers.f
	$(SLANG) --quiet -Werror --top mgz_top -F $< -F rtl/sim_checkers.f

# the time deinterleaver, in neither build yet, at both builds' stream counts
# with its checkers bound
.PHONY: lint-tdi
lint-tdi: rtl/tdi/mgz_tdi.f rtl/tdi/mgz_tdi_chk.f
	$(VERILATOR) --lint-only -Wall --top-module mgz_tdi -GSTREAMS=8 rtl/lint/waivers.vlt -F $< -F rtl/tdi/mgz_tdi_chk.f
	$(VERILATOR) --lint-only -Wall --top-module mgz_tdi -GSTREAMS=2 rtl/lint/waivers.vlt -F $< -F rtl/tdi/mgz_tdi_chk.f
	$(SLANG) --quiet -Werror --top mgz_tdi -G STREAMS=8 -F $< -F rtl/tdi/mgz_tdi_chk.f
	$(SLANG) --quiet -Werror --top mgz_tdi -G STREAMS=2 -F $< -F rtl/tdi/mgz_tdi_chk.f

# every suite prints its own "N passed, N failed" line; the runner adds them up
# and starts the longest suites first
TEST_SUITES ?= test-top-large test-top test-tdi test-bch test-decoder-issue test-decoder-hazard test-decoder \
	test-decoder-small test-top-macros-large test-top-macros test-inpath test-cellin test-poolout \
	test-regs test-header test-ram sim-ram test-tdi-addr test-lpddr model-test

test:
	@BUILD=$(BUILD) dv/run_tests.sh $(TEST_SUITES)

-include dv/model/model.mk
-include dv/tb/tb.mk
-include dv/formal/formal.mk
-include dv/header/header.mk
-include $(wildcard dv/unit/*/*.mk)
-include dv/coverage/coverage.mk
include tools/tools.mk

# deliberate test bugs of the units whose own tests pass, or only the rows
# named in MUTANT_IDS
MUTANT_UNITS ?=
MUTANT_IDS ?=

.PHONY: mutants mutants-equiv
# a row that make mutants-equiv proves equivalent can only survive its bench,
# so make mutants leaves it to that proof
mutants:
	BUILD=$(BUILD) MUTANTS_PROVED="$(MUTANTS_EQUIVALENT)" MUTANT_IDS="$(MUTANT_IDS)" dv/mutants/run.sh $(MUTANT_UNITS)

# surviving mutants proved equivalent to the design by a SymbiYosys miter
MUTANTS_EQUIVALENT := M07 M19 M21 M26 M47 M48 M52 M58 M61 M76

mutants-equiv:
	BUILD=$(BUILD) dv/mutants/equiv.sh $(MUTANTS_EQUIVALENT)

# the builds and vector sets the suites share, made before the suites run
.PHONY: test-prepare test-vectors
test-prepare: $(TEST_PREPARE)

test-vectors: $(TEST_VECTORS)
