TDI_DIR := dv/unit/tdi
TDI_BUILD ?= $(BUILD)/tdi
TDI_SEED ?= 1
TDI_CASES := dv/tests/cases/tdi/tdi_unit.json
TDI_VECTORS := $(TDI_BUILD)/vectors/.complete

# the unit's file list, whose paths are relative to its own folder
TDI_RTL_LIST := rtl/tdi/mgz_tdi.f
TDI_RTL ?= $(addprefix rtl/tdi/,$(shell cat $(TDI_RTL_LIST) 2>/dev/null))

# the unit's own checker is bound where it exists
TDI_CHECKERS ?= rtl/common/mgz_fifo_chk.sv rtl/common/mgz_ram_1r1w_chk.sv rtl/tdi/mgz_tdi_order_chk.sv rtl/tdi/mgz_tdi_chk.sv
TDI_LPDDR ?= dv/tb/tb_lpddr.sv
TDI_TB := $(TDI_CHECKERS) $(TDI_LPDDR) $(TDI_DIR)/tb_tdi.sv

# testbench style warnings are not lint findings of the design
TDI_VFLAGS := --binary --build-jobs 2 $(VERILATOR_SPLIT) --timing --assert -Wno-fatal -Wno-lint -Wno-style \
  --x-initial unique --x-assign unique -Wno-TIMESCALEMOD -I$(TDI_DIR) --top-module tb_tdi
TDI_PARAMS_large := -GSTREAMS=8
TDI_PARAMS_small := -GSTREAMS=2

.PHONY: test-tdi tdi-vectors

TEST_PREPARE += $(TDI_VECTORS) $(TDI_BUILD)/large/Vtb_tdi $(TDI_BUILD)/small/Vtb_tdi
TEST_VECTORS += $(TDI_VECTORS)

# the stamp is written only when every case was generated
$(TDI_VECTORS): $(TDI_CASES) $(MODEL_DIR)/mgzmodel/tdi_vectors.py $(MODEL_DIR)/mgzmodel/timeinterleave.py
	@mkdir -p $(TDI_BUILD)/vectors
	@rm -f $@
	cd $(MODEL_DIR) && $(PYTHON) -m mgzmodel.tdi_vectors $(abspath $(TDI_CASES)) \
	  --into $(abspath $(TDI_BUILD)/vectors) > $(abspath $(TDI_BUILD))/vectors.log
	@touch $@

tdi-vectors: $(TDI_VECTORS)

$(TDI_BUILD)/%/Vtb_tdi: $(wildcard $(TDI_RTL_LIST)) $(TDI_RTL) $(TDI_TB) $(TDI_DIR)/tb_tdi_agents.svh $(TDI_DIR)/tb_tdi_tests.svh
	@mkdir -p $(TDI_BUILD)/$*
	verilator $(TDI_VFLAGS) $(COV_VFLAGS) $(TDI_PARAMS_$*) --Mdir $(TDI_BUILD)/$* $(TDI_RTL) $(TDI_TB) \
	  > $(TDI_BUILD)/$*/verilate.log 2>&1 || (tail -n 30 $(TDI_BUILD)/$*/verilate.log; exit 1)

# sources that a build needs and cannot find; a pattern rule with one of them
# missing would leave an older binary in place
TDI_MISSING = $(if $(TDI_RTL),,$(TDI_RTL_LIST)) $(filter-out $(wildcard $(TDI_RTL) $(TDI_TB)),$(TDI_RTL) $(TDI_TB))

# both builds; a build error, a missing source, a vector error or a run
# without its closing line counts as a failure
test-tdi:
	@passed=0; failed=0; \
	if [ -n "$(strip $(TDI_MISSING))" ]; then \
	  echo "FAIL tdi-build: missing $(strip $(TDI_MISSING))"; failed=$$((failed + 1)); \
	elif ! $(MAKE) --no-print-directory $(TDI_VECTORS); then \
	  echo "FAIL tdi-vectors: the model's vectors were not written"; failed=$$((failed + 1)); \
	else \
	for cfg in large small; do \
	  if $(MAKE) --no-print-directory $(TDI_BUILD)/$$cfg/Vtb_tdi; then \
	    $(TDI_BUILD)/$$cfg/Vtb_tdi +seed=$(TDI_SEED) +vectors=$(TDI_BUILD)/vectors +verilator+rand+reset+2 \
	      $(call cov_file,$(TDI_BUILD)/$$cfg/run.cov.dat) +verilator+seed+$(TDI_SEED) >$(TDI_BUILD)/$$cfg/run.log 2>&1; \
	    rc=$$?; \
	    grep -E '^(PASS|FAIL)|^  ' $(TDI_BUILD)/$$cfg/run.log \
	      | sed -E "s/^(PASS|FAIL) ([^ :]+)/\1 \2-$$cfg/"; \
	    line=$$(grep -E '^[0-9]+ passed, [0-9]+ failed' $(TDI_BUILD)/$$cfg/run.log | tail -n 1); \
	    p=$$(sed -nE 's/^([0-9]+) passed, ([0-9]+) failed.*/\1/p' <<<"$$line"); \
	    f=$$(sed -nE 's/^([0-9]+) passed, ([0-9]+) failed.*/\2/p' <<<"$$line"); \
	    if [ -z "$$p" ]; then \
	      echo "FAIL tdi-$$cfg: no result line (exit $$rc)"; tail -n 20 $(TDI_BUILD)/$$cfg/run.log; \
	      failed=$$((failed + 1)); \
	    else \
	      passed=$$((passed + p)); failed=$$((failed + f)); \
	      if [ $$rc -ne 0 ] && [ $$f -eq 0 ]; then echo "FAIL tdi-$$cfg: exit $$rc"; failed=$$((failed + 1)); fi; \
	    fi; \
	  else \
	    echo "FAIL tdi-$$cfg: build error"; failed=$$((failed + 1)); \
	  fi; \
	done; \
	fi; \
	echo "test-tdi: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]
