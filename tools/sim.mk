# unit benches in the project's simulator, from the same sources as their
# Verilator targets; each prints one "N passed, N failed" line

SIM_BUILD = $(BUILD)/sim
SIM_SEED ?= 1
# random start state for the unit under test
SIM_RANDOM = --two-state=random:$(SIM_SEED)

.PHONY: sim-ram sim-regs sim-cellin sim-decoder sim-bch sim-inpath

# $(1) run name, $(2) top, $(3) random-state module or none, $(4) options and
# files
# with SIM_STOP_FIRST=1 (the mutant runs) a target stops at its first failing
# run
define sim_run
	@mkdir -p $(SIM_BUILD); rm -f $(SIM_BUILD)/$(1).log
	@if [ "$(SIM_STOP_FIRST)" != 1 ] || [ ! -e $(SIM_BUILD)/$@.stop ]; then \
	  $(POPPY) sim $(POPPY_THREADS) --top $(2) --seed $(SIM_SEED) $(if $(filter-out none,$(3)),$(SIM_RANDOM) --two-state-module $(3)) $(4) \
	    >$(SIM_BUILD)/$(1).log 2>&1; rc=$$?; echo "run $(1) exit $$rc" >>$(SIM_BUILD)/$(1).log; \
	  if [ $$rc -ne 0 ] || ! grep -qE '(^|[^0-9])0 failed' $(SIM_BUILD)/$(1).log; then touch $(SIM_BUILD)/$@.stop; fi; \
	fi

endef

# adds up the closing lines of the runs; a run without one, or one that
# exits non-zero, counts as a failure. A run that did not build gives no
# closing line at all, so a mutant that does not build is never counted as
# caught.
SIM_BUILD_ERROR := ^[^ :]+:[0-9]+: error:
define sim_total
	@passed=0; failed=0; \
	for log in $(addprefix $(SIM_BUILD)/,$(addsuffix .log,$(2))); do \
	  if [ -e $$log ] && grep -qE "$(SIM_BUILD_ERROR)" $$log; then \
	    echo "$(1): no result, $$(basename $$log .log) did not build"; rm -f $(SIM_BUILD)/$@.stop; exit 1; \
	  fi; \
	  if [ "$(SIM_STOP_FIRST)" = 1 ] && [ -e $(SIM_BUILD)/$@.stop ] && [ ! -e $$log ]; then \
	    echo "$$(basename $$log .log): not run after the first failing run"; continue; \
	  fi; \
	  grep -E '^(PASS|FAIL)' $$log; \
	  line=$$(grep -E '([0-9]+) passed, ([0-9]+) failed' $$log | tail -n 1); \
	  p=$$(sed -nE 's/.*\b([0-9]+) passed, ([0-9]+) failed.*/\1/p' <<<"$$line"); \
	  f=$$(sed -nE 's/.*\b([0-9]+) passed, ([0-9]+) failed.*/\2/p' <<<"$$line"); \
	  if [ -z "$$p" ] || { ! grep -q ' exit 0$$' $$log && [ "$$f" -eq 0 ]; }; then \
	    echo "FAIL $$(basename $$log .log): no result or non-zero exit"; failed=$$((failed + 1)); \
	  else passed=$$((passed + p)); failed=$$((failed + f)); fi; \
	done; \
	rm -f $(SIM_BUILD)/$@.stop; \
	echo "$(1): $$passed passed, $$failed failed"; [ $$failed -eq 0 ]
endef

# four states, so that the bench sees the unknown read data outside each
# wrapper's contract
sim-ram:
	$(call sim_run,ram,tb_ram,none,--timescale 1ns/1ps $(RAM_RTL) $(RAM_TB))
	$(call sim_total,sim-ram,ram)

sim-regs:
	$(call sim_run,regs-large,tb_regs,mgz_regs,--timescale 1ns/1ps $(REGS_RTL) $(REGS_TB))
	$(call sim_run,regs-small,tb_regs,mgz_regs,--timescale 1ns/1ps $(REGS_PARAMS_small) $(REGS_RTL) $(REGS_TB))
	$(call sim_total,sim-regs,regs-large regs-small)

sim-cellin:
	$(call sim_run,cellin-large,tb_cellin,mgz_cellin,+incdir+$(CELLIN_DIR) $(CELLIN_PARAMS_large) +seed=$(SIM_SEED) $(CELLIN_RTL) $(CELLIN_TB))
	$(call sim_run,cellin-small,tb_cellin,mgz_cellin,+incdir+$(CELLIN_DIR) $(CELLIN_PARAMS_small) +seed=$(SIM_SEED) $(CELLIN_RTL) $(CELLIN_TB))
	$(call sim_total,sim-cellin,cellin-large cellin-small)

sim-decoder: $(DECODER_OUT)/vectors/count.txt
	$(call sim_run,decoder-large,tb_decoder,mgz_ldpc,-GLANES=360 +seed=$(SIM_SEED) +vectors=$(DECODER_OUT)/vectors $(DECODER_SRC))
	$(call sim_run,decoder-small,tb_decoder,mgz_ldpc,-GLANES=90 +seed=$(SIM_SEED) +vectors=$(DECODER_OUT)/vectors $(DECODER_SRC))
	$(call sim_total,sim-decoder,decoder-large decoder-small)

sim-bch: $(BCH_BUILD)/vectors.txt $(BCH_BUILD)/bm_vectors.txt
	$(call sim_run,bch-large,tb_bch,mgz_bch,-GLANES=360 -GCHIEN_PAR=90 +vectors=$(BCH_BUILD)/vectors.txt +seed=$(SIM_SEED) +hd_ready_pct=70 +out_ready_pct=60 $(BCH_RTL) $(BCH_TB))
	$(call sim_run,bch-small,tb_bch,mgz_bch,-GLANES=90 -GCHIEN_PAR=30 -GSLOTS=3 +vectors=$(BCH_BUILD)/vectors.txt +seed=$(SIM_SEED) +hd_ready_pct=50 +out_ready_pct=35 $(BCH_RTL) $(BCH_TB))
	$(call sim_run,bch-bm,tb_bch_bm,mgz_bch_bm,+vectors=$(BCH_BUILD)/bm_vectors.txt $(BCH_BM_RTL) $(BCH_BM_TB))
	$(call sim_total,sim-bch,bch-large bch-small bch-bm)

.PHONY: sim-poolout sim-inpath

sim-poolout:
	$(call sim_run,poolout-large,tb_poolout,mgz_pool,--timescale 1ns/1ps +incdir+$(POOLOUT_DIR) -GSTREAMS=8 -GSLOTS=6 +seed=$(SIM_SEED) +frames=$(POOLOUT_FRAMES) $(POOLOUT_RTL) $(POOLOUT_TB))
	$(call sim_run,poolout-small,tb_poolout,mgz_pool,--timescale 1ns/1ps +incdir+$(POOLOUT_DIR) -GSTREAMS=2 -GSLOTS=3 +seed=$(SIM_SEED) +frames=$(POOLOUT_FRAMES) $(POOLOUT_RTL) $(POOLOUT_TB))
	$(call sim_total,sim-poolout,poolout-large poolout-small)

# one run a scenario, each on its reference vectors from inpath-refs; a run
# passes on its RESULT PASS line
sim-inpath: inpath-refs
	@mkdir -p $(SIM_BUILD)/inpath; passed=0; failed=0; \
	for run in $(INPATH_RUNS); do \
	  if [ "$(SIM_STOP_FIRST)" = 1 ] && [ $$failed -gt 0 ]; then echo "later runs not run after the first failing run"; break; fi; \
	  IFS=: read -r scenario seed args <<<"$$run"; \
	  name=$$scenario-$$seed; dir=$(SIM_BUILD)/inpath/$$name; \
	  if ! $(POPPY) sim $(POPPY_THREADS) --top tb_inpath --seed $$seed --two-state=random:$$seed --two-state-module mgz_bitdi \
	      $(INPATH_RTL) $(INPATH_CHK) $(INPATH_DIR)/tb_inpath.sv +vectors=$(INPATH_REF)/$$name +seed=$$seed $${args//+/ +} \
	      > $$dir.log 2>&1 \
	    || ! grep -q '^RESULT PASS' $$dir.log; then \
	    if grep -qE "$(SIM_BUILD_ERROR)" $$dir.log; then \
	      echo "sim-inpath: no result, $$name did not build (see $$dir.log)"; exit 1; \
	    fi; \
	    failed=$$((failed + 1)); echo "FAIL $$name (see $$dir.log)"; \
	  else \
	    passed=$$((passed + 1)); echo "PASS $$name"; \
	  fi; \
	done; \
	echo "sim-inpath: $$passed passed, $$failed failed"; [ $$failed -eq 0 ]

.PHONY: sim-decoder-hazard sim-decoder-issue

sim-decoder-hazard: $(DECODER_OUT)/hazard/count.txt
	$(call sim_run,decoder-hazard-large,tb_decoder,mgz_ldpc,-GLANES=360 +seed=$(SIM_SEED) +vectors=$(DECODER_OUT)/hazard $(DECODER_HAZARD) $(DECODER_SRC))
	$(call sim_run,decoder-hazard-small,tb_decoder,mgz_ldpc,-GLANES=90 +seed=$(SIM_SEED) +vectors=$(DECODER_OUT)/hazard $(DECODER_HAZARD) $(DECODER_SRC))
	$(call sim_total,sim-decoder-hazard,decoder-hazard-large decoder-hazard-small)

sim-decoder-issue: $(DECODER_OUT)/issue/count.txt
	$(call sim_run,decoder-issue-large,tb_decoder,mgz_ldpc,-GLANES=360 +seed=$(SIM_SEED) +vectors=$(DECODER_OUT)/issue $(DECODER_ISSUE) $(DECODER_SRC))
	$(call sim_run,decoder-issue-small,tb_decoder,mgz_ldpc,-GLANES=90 +seed=$(SIM_SEED) +vectors=$(DECODER_OUT)/issue $(DECODER_ISSUE) $(DECODER_SRC))
	$(call sim_total,sim-decoder-issue,decoder-issue-large decoder-issue-small)

.PHONY: sim-tdi sim-tdi-addr

# the model's vectors are a prerequisite, so a run without them fails before
# it starts
sim-tdi: $(TDI_VECTORS)
	$(call sim_run,tdi-large,tb_tdi,mgz_tdi,--timescale 1ps/1ps +incdir+$(TDI_DIR) $(TDI_PARAMS_large) +seed=$(SIM_SEED) +vectors=$(TDI_BUILD)/vectors $(TDI_RTL) $(TDI_TB))
	$(call sim_run,tdi-small,tb_tdi,mgz_tdi,--timescale 1ps/1ps +incdir+$(TDI_DIR) $(TDI_PARAMS_small) +seed=$(SIM_SEED) +vectors=$(TDI_BUILD)/vectors $(TDI_RTL) $(TDI_TB))
	$(call sim_total,sim-tdi,tdi-large tdi-small)

sim-tdi-addr: $(TDI_ADDR_BUILD)/vectors.txt
	$(call sim_run,tdi-addr,tb_tdi_addr,mgz_tdi_addr,+incdir+$(TDI_ADDR_DIR) +vectors=$(TDI_ADDR_BUILD)/vectors.txt +seed=$(SIM_SEED) $(TDI_ADDR_SRC_addr) $(TDI_ADDR_TB_addr))
	$(call sim_run,tdi-readout,tb_tdi_readout,mgz_tdi_readout,+incdir+$(TDI_ADDR_DIR) +vectors=$(TDI_ADDR_BUILD)/vectors.txt +seed=$(SIM_SEED) $(TDI_ADDR_SRC_readout) $(TDI_ADDR_TB_readout))
	$(call sim_total,sim-tdi-addr,tdi-addr tdi-readout)
