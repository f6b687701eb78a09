# register block unit bench, run in the large and the small build

REGS_BUILD := $(BUILD)/regs
REGS_RTL := rtl/common/mgz_pkg.sv rtl/common/mgz_ram_pkg.sv rtl/regs/mgz_regs_pkg.sv rtl/common/mgz_ram_sp.sv \
	rtl/common/mgz_ram_1r1w.sv rtl/regs/mgz_regs_axil.sv rtl/regs/mgz_regs_bank.sv \
	rtl/regs/mgz_regs_mem.sv rtl/regs/mgz_regs_stream.sv rtl/regs/mgz_regs.sv \
	rtl/regs/mgz_regs_chk.sv rtl/common/mgz_ram_1r1w_chk.sv
REGS_TB := dv/tb/tb_pkg.sv dv/unit/regs/tb_regs.sv
REGS_SEED ?= 7
REGS_VFLAGS := --binary --build-jobs 2 $(VERILATOR_SPLIT) --timing --assert --x-initial unique --x-assign unique \
	-Wno-fatal -Wno-lint -Wno-style --timescale 1ns/1ps --top-module tb_regs
REGS_PARAMS_large :=
REGS_PARAMS_small := -GSTREAMS=2 -GSLOTS=3 -GLANES=90 -GCHIEN_PAR=30

.PHONY: test-regs

TEST_PREPARE += $(REGS_BUILD)/large/Vtb_regs $(REGS_BUILD)/small/Vtb_regs

$(REGS_BUILD)/%/Vtb_regs: $(REGS_RTL) $(REGS_TB)
	@mkdir -p $(REGS_BUILD)/$*
	$(VERILATOR) $(REGS_VFLAGS) $(COV_VFLAGS) $(REGS_PARAMS_$*) -Mdir $(REGS_BUILD)/$* \
		$(REGS_RTL) $(REGS_TB) >$(REGS_BUILD)/$*/build.log 2>&1 \
		|| { tail -n 30 $(REGS_BUILD)/$*/build.log; exit 1; }

# a build that does not finish or a run without its closing line counts as a failure
test-regs:
	@passed=0; failed=0; \
	for cfg in large small; do \
	  if $(MAKE) --no-print-directory $(REGS_BUILD)/$$cfg/Vtb_regs; then \
	    $(REGS_BUILD)/$$cfg/Vtb_regs +verilator+seed+$(REGS_SEED) +verilator+rand+reset+2 $(call cov_file,$(REGS_BUILD)/$$cfg/run.cov.dat) \
	      >$(REGS_BUILD)/$$cfg/run.log 2>&1; \
	    grep -E '^(PASS|FAIL)|^  ' $(REGS_BUILD)/$$cfg/run.log \
	      | sed -E "s/^(PASS|FAIL) ([^ :]+)/\1 \2-$$cfg/"; \
	    line=$$(grep -E 'passed, [0-9]+ failed' $(REGS_BUILD)/$$cfg/run.log | tail -n 1); \
	    p=$$(sed -nE 's/.*: ([0-9]+) passed, ([0-9]+) failed.*/\1/p' <<<"$$line"); \
	    f=$$(sed -nE 's/.*: ([0-9]+) passed, ([0-9]+) failed.*/\2/p' <<<"$$line"); \
	    if [ -z "$$p" ]; then \
	      echo "FAIL regs-$$cfg: no result line"; tail -n 20 $(REGS_BUILD)/$$cfg/run.log; \
	      failed=$$((failed + 1)); \
	    else passed=$$((passed + p)); failed=$$((failed + f)); fi; \
	  else \
	    echo "FAIL regs-$$cfg: build error"; failed=$$((failed + 1)); \
	  fi; \
	done; \
	echo "test-regs: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]
