CELLIN_DIR := dv/unit/cellin
CELLIN_BUILD ?= $(BUILD)/cellin
CELLIN_SEED ?= 1

CELLIN_RTL := \
  rtl/common/mgz_pkg.sv \
  rtl/common/mgz_ram_pkg.sv \
  rtl/cellin/mgz_cellin_pkg.sv \
  rtl/common/mgz_ram_1r1w.sv \
  rtl/common/mgz_sync.sv \
  rtl/common/mgz_rst_sync.sv \
  rtl/common/mgz_afifo.sv \
  rtl/cellin/mgz_cellin_buffer.sv \
  rtl/cellin/mgz_cellin_loss.sv \
  rtl/cellin/mgz_cellin_lane_out.sv \
  rtl/cellin/mgz_cellin_admit.sv \
  rtl/cellin/mgz_cellin_sat_fifo.sv \
  rtl/cellin/mgz_cellin_sat_lane.sv \
  rtl/cellin/mgz_cellin_mem_ring.sv \
  rtl/cellin/mgz_cellin_mem_cells.sv \
  rtl/cellin/mgz_cellin.sv

CELLIN_TB := rtl/common/mgz_ram_1r1w_chk.sv rtl/cellin/mgz_cellin_chk.sv $(CELLIN_DIR)/tb_cellin.sv

# testbench style warnings are not lint findings of the design
CELLIN_VFLAGS := --binary --build-jobs 2 $(VERILATOR_SPLIT) --timing --assert -Wno-fatal -Wno-lint -Wno-style \
  --x-initial unique --x-assign unique -Wno-TIMESCALEMOD -I$(CELLIN_DIR) --top-module tb_cellin
CELLIN_PARAMS_large := -GSTREAMS=8 -GSLOTS=6
CELLIN_PARAMS_small := -GSTREAMS=2 -GSLOTS=3

.PHONY: test-cellin lint-cellin

TEST_PREPARE += $(CELLIN_BUILD)/large/Vtb_cellin $(CELLIN_BUILD)/small/Vtb_cellin

$(CELLIN_BUILD)/%/Vtb_cellin: $(CELLIN_RTL) $(CELLIN_TB) $(CELLIN_DIR)/tb_cellin_tests.svh
	@mkdir -p $(CELLIN_BUILD)/$*
	verilator $(CELLIN_VFLAGS) $(COV_VFLAGS) $(CELLIN_PARAMS_$*) --Mdir $(CELLIN_BUILD)/$* $(CELLIN_RTL) $(CELLIN_TB) \
	  > $(CELLIN_BUILD)/$*/verilate.log 2>&1 || (tail -n 30 $(CELLIN_BUILD)/$*/verilate.log; exit 1)

# both builds; a build error or a run without its closing line counts as a failure
test-cellin:
	@passed=0; failed=0; \
	for cfg in large small; do \
	  if $(MAKE) --no-print-directory $(CELLIN_BUILD)/$$cfg/Vtb_cellin; then \
	    $(CELLIN_BUILD)/$$cfg/Vtb_cellin +seed=$(CELLIN_SEED) +verilator+rand+reset+2 $(call cov_file,$(CELLIN_BUILD)/$$cfg/run.cov.dat) \
	      +verilator+seed+$(CELLIN_SEED) >$(CELLIN_BUILD)/$$cfg/run.log 2>&1; \
	    grep -E '^(PASS|FAIL)|^  ' $(CELLIN_BUILD)/$$cfg/run.log \
	      | sed -E "s/^(PASS|FAIL) ([^ :]+)/\1 \2-$$cfg/"; \
	    line=$$(grep -E '^[0-9]+ passed, [0-9]+ failed' $(CELLIN_BUILD)/$$cfg/run.log | tail -n 1); \
	    p=$$(sed -nE 's/^([0-9]+) passed, ([0-9]+) failed.*/\1/p' <<<"$$line"); \
	    f=$$(sed -nE 's/^([0-9]+) passed, ([0-9]+) failed.*/\2/p' <<<"$$line"); \
	    if [ -z "$$p" ]; then \
	      echo "FAIL cellin-$$cfg: no result line"; tail -n 20 $(CELLIN_BUILD)/$$cfg/run.log; \
	      failed=$$((failed + 1)); \
	    else passed=$$((passed + p)); failed=$$((failed + f)); fi; \
	  else \
	    echo "FAIL cellin-$$cfg: build error"; failed=$$((failed + 1)); \
	  fi; \
	done; \
	echo "test-cellin: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

# both shipped builds, Verilator and slang
lint-cellin:
	verilator --lint-only -Wall $(CELLIN_DIR)/cellin_lint.vlt $(CELLIN_RTL) --top-module mgz_cellin -GSTREAMS=8 -GSLOTS=6
	verilator --lint-only -Wall $(CELLIN_DIR)/cellin_lint.vlt $(CELLIN_RTL) --top-module mgz_cellin -GSTREAMS=2 -GSLOTS=3
	slang --quiet $(CELLIN_RTL) rtl/cellin/mgz_cellin_chk.sv --top mgz_cellin -G STREAMS=8 -G SLOTS=6
	slang --quiet $(CELLIN_RTL) rtl/cellin/mgz_cellin_chk.sv --top mgz_cellin -G STREAMS=2 -G SLOTS=3
