# synthesis of each unit and of the whole large build at the slow corner

SYNTH_UNITS := regs cellin demap bitdi pool seq ldpc bch out tdi
# units also run with the small build's parameters, and the parameters they take
SMALL_UNITS := seq ldpc
SMALL_UNIT_PARAMETERS := LANES
SYNTH_DIR := $(BUILD)/synth
SYNTH_LIST ?= rtl/mgz_large.f
SYNTH_THREADS ?= $(shell nproc)
ASAP7_PLATFORM ?= $(FLOW_HOME)/platforms/asap7
ASAP7_LIB_DIR := $(ASAP7_PLATFORM)/lib/NLDM

# slow-corner RVT cells first, since the first library sets the time unit
SYNTH_CELL_LIBS := $(addprefix $(ASAP7_LIB_DIR)/asap7sc7p5t_, \
	AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz \
	SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz)
# every macro that the RAM wrappers can pick
SYNTH_MACROS := fakeram7_2048x39 fakeram7_256x32 fakeram_256x64 fakeram7_256x256 \
	fakeregfile_32x46 fakeregfile_64x64
SYNTH_MACRO_LIBS := $(addprefix $(ASAP7_LIB_DIR)/,$(addsuffix .lib,$(SYNTH_MACROS)))

# one constraint file for every top; it finds the satellite clock by its port
SYNTH_SDC := syn/mgz.sdc
synth_sdc = $(SYNTH_SDC)
synth_top = $(if $(filter top,$(1)),mgz_top,mgz_$(1))

.PHONY: synth synth-units synth-top synth-top-small $(addprefix synth-,$(SYNTH_UNITS)) synth-check-platform
.PHONY: $(addsuffix -small,$(addprefix synth-,$(SMALL_UNITS)))

synth-check-platform:
	@test -f $(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
		|| { echo "ASAP7 platform not found in '$(ASAP7_PLATFORM)': set FLOW_HOME or ASAP7_PLATFORM"; exit 1; }

# one run: netlist, log and a one-line summary in build/synth/<name>/
$(addprefix synth-,$(SYNTH_UNITS) top): synth-%: synth-check-platform
	@mkdir -p $(SYNTH_DIR)/$*
	@echo "synthesis of $(call synth_top,$*) from $(SYNTH_LIST)"
	@$(GATESYN) tools/synth.tcl $(call synth_top,$*) $(SYNTH_LIST) $(call synth_sdc,$*) \
		$(SYNTH_DIR)/$* $(SYNTH_THREADS) $(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS) \
		>$(SYNTH_DIR)/$*/synth.log 2>&1; \
	rc=$$?; \
	$(PYTHON) tools/synth_summary.py $*=$(SYNTH_DIR)/$*/synth.log >$(SYNTH_DIR)/$*/summary.txt; \
	parsed=$$?; \
	cat $(SYNTH_DIR)/$*/summary.txt; \
	if [ $$rc -ne 0 ]; then \
	  echo "FAILED $*: synthesis exited $$rc, see $(SYNTH_DIR)/$*/synth.log"; \
	  grep -E '^ERROR' $(SYNTH_DIR)/$*/synth.log | head -n 5; exit 1; \
	fi; \
	exit $$parsed

# the time deinterleaver is in neither build yet, so it has a list of its own
synth-tdi: SYNTH_LIST := rtl/tdi/mgz_tdi.f

# the whole small build, in build/synth/small/top/
synth-top-small:
	@$(MAKE) --no-print-directory SYNTH_LIST=rtl/mgz_small.f SYNTH_DIR=$(SYNTH_DIR)/small synth-top

# a unit with the small build's parameters, in build/synth/small/<unit>/
$(addsuffix -small,$(addprefix synth-,$(SMALL_UNITS))): synth-%-small:
	@SYNTH_UNIT_PARAMETERS="$(SMALL_UNIT_PARAMETERS)" $(MAKE) --no-print-directory \
		SYNTH_LIST=rtl/mgz_small.f SYNTH_DIR=$(SYNTH_DIR)/small synth-$*

# worst ideal-clock paths into and out of the decoder's units in the netlist
# of a whole-build run (synth-top or synth-top-small first)
PATH_UNITS := u_seq u_ldpc

.PHONY: synth-top-paths synth-top-small-paths
synth-top-paths synth-top-small-paths: synth-%-paths: synth-check-platform
	@dir=$(if $(filter top-small,$*),$(SYNTH_DIR)/small/top,$(SYNTH_DIR)/top); \
	test -f $$dir/mgz_top.v || { echo "no netlist in $$dir: run make synth-$* first"; exit 1; }; \
	$(GATESYN) tools/synth_paths.tcl mgz_top $$dir/mgz_top.v $(SYNTH_SDC) $(SYNTH_THREADS) \
		"$(PATH_UNITS)" $(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS) >$$dir/paths.log 2>&1 || \
		{ echo "FAILED: see $$dir/paths.log"; exit 1; }; \
	grep -E '^(== |Endpoint|Startpoint)' $$dir/paths.log; \
	n=$$(grep -c '^Endpoint' $$dir/paths.log); \
	[ $$n -eq $$((2 * $(words $(PATH_UNITS)))) ] || { echo "FAILED: $$n of $$((2 * $(words $(PATH_UNITS)))) paths reported"; exit 1; }

# every unit, then one table; a unit that fails is listed and fails the target
synth-units:
	@failed=0; \
	for unit in $(SYNTH_UNITS); do \
	  $(MAKE) --no-print-directory synth-$$unit >/dev/null 2>&1 || failed=1; \
	done; \
	$(PYTHON) tools/synth_summary.py $(foreach u,$(SYNTH_UNITS),$(u)=$(SYNTH_DIR)/$(u)/synth.log) \
		>$(SYNTH_DIR)/units.txt || failed=1; \
	cat $(SYNTH_DIR)/units.txt; \
	[ $$failed -eq 0 ]

# both whole builds and every unit, SYNTH_JOBS at a time with
# SYNTH_JOB_THREADS each
SYNTH_JOBS ?= 3
SYNTH_JOB_THREADS ?= 2

synth:
	@mkdir -p $(SYNTH_DIR)
	@failed=0; \
	$(MAKE) --no-print-directory -k -j $(SYNTH_JOBS) SYNTH_THREADS=$(SYNTH_JOB_THREADS) \
		$(addprefix synth-,top top-small $(SYNTH_UNITS)) >$(SYNTH_DIR)/runs.log 2>&1 || failed=1; \
	$(PYTHON) tools/synth_summary.py top=$(SYNTH_DIR)/top/synth.log small=$(SYNTH_DIR)/small/top/synth.log \
		$(foreach u,$(SYNTH_UNITS),$(u)=$(SYNTH_DIR)/$(u)/synth.log) \
		>$(SYNTH_DIR)/summary.txt || failed=1; \
	cat $(SYNTH_DIR)/summary.txt; \
	[ $$failed -eq 0 ]

# worst ideal-clock path of each port class of a unit's netlist from its
# synthesis run (make synth-<unit> first)
.PHONY: $(addprefix synth-ports-,$(SYNTH_UNITS))
$(addprefix synth-ports-,$(SYNTH_UNITS)): synth-ports-%: synth-check-platform
	@dir=$(SYNTH_DIR)/$*; \
	test -f $$dir/$(call synth_top,$*).v || { echo "no netlist in $$dir: run make synth-$* first"; exit 1; }; \
	$(GATESYN) tools/synth_ports.tcl $(call synth_top,$*) $$dir/$(call synth_top,$*).v $(SYNTH_SDC) $(SYNTH_THREADS) \
		$(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS) >$$dir/ports.log 2>&1 || \
		{ echo "FAILED: see $$dir/ports.log"; exit 1; }; \
	grep -E '^(== |Endpoint|no path)' $$dir/ports.log; \
	n=$$(grep -cE '^(Endpoint|no path)' $$dir/ports.log); \
	[ $$n -eq 4 ] || { echo "FAILED: $$n of 4 port classes reported in $$dir/ports.log"; exit 1; }
