POOLOUT_DIR := dv/unit/poolout
POOLOUT_BUILD ?= $(BUILD)/poolout$(if $(filter 1,$(RAM_MACROS)),-macros)
POOLOUT_SEED ?= 1
POOLOUT_FRAMES ?= 60

POOLOUT_RTL := \
  rtl/common/mgz_pkg.sv \
  rtl/common/mgz_ram_pkg.sv \
  rtl/common/mgz_ram_sp.sv \
  rtl/common/mgz_ram_1r1w.sv \
  rtl/pool/mgz_pool_alloc.sv \
  rtl/pool/mgz_pool_llr.sv \
  rtl/pool/mgz_pool_hd.sv \
  rtl/pool/mgz_pool.sv \
  rtl/out/mgz_out_pack.sv \
  rtl/out/mgz_out.sv

POOLOUT_TB := rtl/common/mgz_ram_1r1w_chk.sv rtl/pool/mgz_pool_order_pkg.sv rtl/pool/mgz_pool_order_chk.sv rtl/pool/mgz_pool_chk.sv \
  rtl/out/mgz_out_chk.sv $(POOLOUT_DIR)/tb_poolout.sv
POOLOUT_INC := $(wildcard $(POOLOUT_DIR)/*.svh)

# bench style warnings are not design lint findings; the design is linted by make lint
POOLOUT_VFLAGS := --binary -j 2 $(VERILATOR_SPLIT) --timing --assert -Wno-fatal -Wno-lint -Wno-style \
  --x-initial unique --x-assign unique --timescale 1ns/1ps -I$(POOLOUT_DIR) --top-module tb_poolout

.PHONY: test-poolout test-poolout-large test-poolout-small

TEST_PREPARE += $(POOLOUT_BUILD)/large/Vtb_poolout $(POOLOUT_BUILD)/small/Vtb_poolout

$(POOLOUT_BUILD)/%/Vtb_poolout: $(POOLOUT_RTL) $(POOLOUT_TB) $(POOLOUT_INC)
	mkdir -p $(POOLOUT_BUILD)/$*
	verilator $(POOLOUT_VFLAGS) $(COV_VFLAGS) $(SIM_RAM_FLAGS) \
	  $(if $(filter small,$*),-GSTREAMS=2 -GSLOTS=3,-GSTREAMS=8 -GSLOTS=6) \
	  --Mdir $(POOLOUT_BUILD)/$* $(POOLOUT_RTL) $(POOLOUT_TB) \
	  > $(POOLOUT_BUILD)/$*.verilate.log 2>&1 || (cat $(POOLOUT_BUILD)/$*.verilate.log; exit 1)

test-poolout-large test-poolout-small: test-poolout-%: $(POOLOUT_BUILD)/%/Vtb_poolout
	set -o pipefail; $< +seed=$(POOLOUT_SEED) +frames=$(POOLOUT_FRAMES) +verilator+rand+reset+2 $(call cov_file,$(POOLOUT_BUILD)/$*.cov.dat) \
	  +verilator+seed+$(POOLOUT_SEED) | tee $(POOLOUT_BUILD)/$*.log

# both builds; prints one closing line over both
test-poolout:
	@rm -f $(POOLOUT_BUILD)/large.log $(POOLOUT_BUILD)/small.log; \
	$(MAKE) --no-print-directory test-poolout-large > /dev/null 2>&1; large=$$?; \
	$(MAKE) --no-print-directory test-poolout-small > /dev/null 2>&1; small=$$?; \
	p=0; f=0; \
	for b in large small; do \
	  log=$(POOLOUT_BUILD)/$$b.log; \
	  grep -E '^(PASS|FAIL) ' $$log 2>/dev/null | sed "s/^\([A-Z]*\) /\1 $$b-/"; \
	  line=$$(grep -E '^[0-9]+ passed, [0-9]+ failed' $$log 2>/dev/null | tail -n 1); \
	  if [ -z "$$line" ]; then echo "FAIL $$b-bench: no result line, see $$log"; f=$$((f + 1)); \
	  else p=$$((p + $${line%% passed*})); n=$${line#*passed, }; f=$$((f + $${n%% failed*})); fi; \
	done; \
	echo "$$p passed, $$f failed"; \
	[ $$f -eq 0 ] && [ $$large -eq 0 ] && [ $$small -eq 0 ]
