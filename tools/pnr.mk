# layout runs: synthesis with stages, the stock OpenROAD flow under laypnr,
# eqcheck of the routed netlist against the RTL and one figure table a run

LAYPNR ?= laypnr
EQCHECK ?= eqcheck
PNR_DIR := $(BUILD)/pnr
PNR_CORES ?= 3
PNR_SYNTH_THREADS ?= 2
PNR_EQ_WALL_S ?= 3600
PNR_EQ_THREADS ?= 2
# make pnr lays out the whole small build alone on PNR_SMALL_CORES, because
# it needs up to 13 GB of memory, then PNR_JOBS units side by side
PNR_SMALL_CORES ?= 6
PNR_JOBS ?= 3
# PNR_KEEP_DATABASES=1 keeps every stage's database of a run
PNR_KEEP_DATABASES ?= 0
# longest first, so that the short runs fill in beside them
PNR_UNITS := ldpc bitdi pool bch regs demap cellin seq out tdi
PNR_RUNS := small $(PNR_UNITS)

pnr_top = $(if $(filter small,$(1)),mgz_top,mgz_$(1))
pnr_list = $(if $(filter small,$(1)),rtl/mgz_small.f,$(if $(filter tdi,$(1)),rtl/tdi/mgz_tdi.f,rtl/mgz_large.f))
pnr_synth_dir = $(if $(filter small,$(1)),$(PNR_DIR)/synth/small/top,$(PNR_DIR)/synth/$(1))
pnr_synth_target = $(if $(filter small,$(1)),synth-top-small,synth-$(1))
pnr_two_clocks = $(filter small cellin,$(1))
comma := ,
empty :=
space := $(empty) $(empty)
pnr_yaml_list = $(subst $(space),$(comma)$(space),$(patsubst %,'%',$(strip $(1))))

.PHONY: pnr $(addprefix pnr-,$(PNR_RUNS)) $(addprefix pnr-layout-,$(PNR_RUNS)) pnr-check-platform

pnr-check-platform: synth-check-platform
	@test -f $(FLOW_HOME)/Makefile \
		|| { echo "OpenROAD-flow-scripts not found in '$(FLOW_HOME)': set FLOW_HOME"; exit 1; }
	@command -v $(LAYPNR) >/dev/null || { echo "$(LAYPNR) not found"; exit 1; }
	@command -v $(EQCHECK) >/dev/null || { echo "$(EQCHECK) not found"; exit 1; }

# one run in build/pnr/<run>/: layout, figures and equivalence; every step
# that fails fails the run
$(addprefix pnr-,$(PNR_RUNS)): pnr-%:
	@$(MAKE) --no-print-directory pnr-layout-$*; layout=$$?; \
	if [ -f $(PNR_DIR)/$*/flow/results/asap7/$(call pnr_top,$*)/base/6_final.v ]; then \
	  $(MAKE) --no-print-directory pnr-eq-$*; eq=$$?; else eq=1; fi; \
	echo "run $* finished $$(date -u +%H:%M:%S)"; \
	[ $$layout -eq 0 ] && [ $$eq -eq 0 ]

# synthesis, reference, layout and figures
$(addprefix pnr-layout-,$(PNR_RUNS)): pnr-layout-%: pnr-check-platform
	@rm -rf $(PNR_DIR)/$* $(call pnr_synth_dir,$*)
	@mkdir -p $(PNR_DIR)/$*/eq/in $(call pnr_synth_dir,$*)
	@echo "layout of $(call pnr_top,$*) from $(call pnr_list,$*), started $$(date -u +%H:%M:%S)"
	@SYNTH_STAGES=$(abspath $(call pnr_synth_dir,$*))/stages \
		$(MAKE) --no-print-directory $(call pnr_synth_target,$*) \
		SYNTH_DIR=$(PNR_DIR)/synth SYNTH_THREADS=$(PNR_SYNTH_THREADS)
	@$(GATESYN) ref --top $(call pnr_top,$*) $(addprefix --lib ,$(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)) \
		-D MGZ_RAM_MACROS --ignore-assertions --findings $(PNR_DIR)/$*/eq/in/ref.findings \
		-o $(PNR_DIR)/$*/eq/in/ref.v -F $(call pnr_list,$*) >$(PNR_DIR)/$*/ref.log 2>&1 \
		|| { echo "FAILED $*: reference for the equivalence check, see $(PNR_DIR)/$*/ref.log"; exit 1; }
	@$(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/config.mk) \
		DESIGN_NAME=$(call pnr_top,$*) DESIGN_NICKNAME=$(call pnr_top,$*) \
		WORK_HOME=$(abspath $(PNR_DIR)/$*/flow) \
		SYNTH_NETLIST_FILES=$(abspath $(call pnr_synth_dir,$*))/$(call pnr_top,$*).v \
		OPENROAD_EXE=$$(command -v $(LAYPNR)) NUM_CORES=$(PNR_CORES) finish \
		>$(PNR_DIR)/$*/flow.log 2>&1 \
		|| { echo "FAILED $*: layout, see $(PNR_DIR)/$*/flow.log"; tail -n 5 $(PNR_DIR)/$*/flow.log; exit 1; }
	@echo "layout of $* done $$(date -u +%H:%M:%S)"
	@$(PYTHON) syn/pnr_report.py $*=$(PNR_DIR)/$*/flow >$(PNR_DIR)/$*/figures.txt; \
		rc=$$?; cat $(PNR_DIR)/$*/figures.txt; [ $$rc -eq 0 ]
	@# the stage databases go once the figures are read; reports, logs and the
	@# routed netlist stay
	@if [ "$(PNR_KEEP_DATABASES)" != 1 ]; then \
	  find $(PNR_DIR)/$*/flow \( -name '*.odb' -o -name '*.gds' -o -name '*.def' -o -name '*.spef' \) -delete; \
	  echo "stage databases of $* removed, $$(du -sh $(PNR_DIR)/$* | cut -f1) left"; fi

# the routed netlist against the RTL, macros compared at their pins; the
# checker wants its inputs one folder below the folder that it runs in
.PHONY: $(addprefix pnr-eq-,$(PNR_RUNS))
$(addprefix pnr-eq-,$(PNR_RUNS)): pnr-eq-%:
	@rm -rf $(PNR_DIR)/$*/eq/in/stages $(PNR_DIR)/$*/eq/in/net.v
	@cp -r $(call pnr_synth_dir,$*)/stages $(PNR_DIR)/$*/eq/in/stages
	@cp $(PNR_DIR)/$*/flow/results/asap7/$(call pnr_top,$*)/base/6_final.v $(PNR_DIR)/$*/eq/in/net.v
	@{ echo "input_paths:"; \
	   echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	   echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
	   echo "verilog_design1_top: '$(call pnr_top,$*)'"; \
	   echo "verilog_design2_top: '$(call pnr_top,$*)'"; \
	   echo "liberty_files: [$(call pnr_yaml_list,$(abspath $(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)))]"; \
	   echo "mode: replace"; \
	   if grep -qE '^(x|undriven|full_case|parallel_case) ' $(PNR_DIR)/$*/eq/in/ref.findings; then \
	     echo "golden_x: dont_care"; else echo "golden_x: free"; fi; \
	   echo "coarse_cells: true"; \
	   if [ -n "$(call pnr_two_clocks,$*)" ]; then \
	     echo "clock: ['clk', 'sat_clk']"; echo "control_rule: off"; \
	   else echo "clock: ['clk']"; fi; \
	   echo "hints: ['in/stages']"; \
	   echo "threads: $(PNR_EQ_THREADS)"; \
	   echo "budget_wall_s: $(PNR_EQ_WALL_S)"; \
	   echo "report_json: 'report.json'"; \
	 } >$(PNR_DIR)/$*/eq/job.yaml
	@echo "equivalence of $* started $$(date -u +%H:%M:%S)"
	@grep -E '^(x|undriven|full_case|parallel_case) ' $(PNR_DIR)/$*/eq/in/ref.findings \
		| sed 's/^/reference finding, x taken as any value: /' || true
	@cd $(PNR_DIR)/$*/eq && $(EQCHECK) --config job.yaml >eq.log 2>&1; rc=$$?; \
		grep -E 'Verdict' eq.log | tail -n 1; \
		echo "equivalence $*: exit $$rc"; rm -rf in/stages; [ $$rc -eq 0 ]

# each run with its log in build/pnr/<run>.log, then one table; a run that
# fails is listed and fails the target. A run's own make is serial, because
# the flow's make file does not build its stages in parallel.
.PHONY: $(addprefix pnr-logged-,$(PNR_RUNS))
$(addprefix pnr-logged-,$(PNR_RUNS)): pnr-logged-%:
	@mkdir -p $(PNR_DIR)
	@$(MAKE) -j1 --no-print-directory pnr-$* >$(PNR_DIR)/$*.log 2>&1; rc=$$?; \
	echo "run $*: exit $$rc $$(date -u +%H:%M:%S), see $(PNR_DIR)/$*.log"; [ $$rc -eq 0 ]

.PHONY: pnr-units
pnr-units:
	@$(MAKE) --no-print-directory -k -j $(PNR_JOBS) $(addprefix pnr-logged-,$(PNR_UNITS))

pnr:
	@failed=0; \
	$(MAKE) --no-print-directory pnr-logged-small PNR_CORES=$(PNR_SMALL_CORES) || failed=1; \
	$(MAKE) --no-print-directory pnr-units || failed=1; \
	$(PYTHON) syn/pnr_report.py $(foreach run,$(PNR_RUNS),$(run)=$(PNR_DIR)/$(run)/flow) \
		>$(PNR_DIR)/summary.txt || failed=1; \
	cat $(PNR_DIR)/summary.txt; \
	[ $$failed -eq 0 ]
