CELLIN_DIR := dv/unit/cellin
CELLIN_BUILD ?= $(BUILD)/cellin
CELLIN_SEED ?= 1

CELLIN_RTL := \
  rtl/common/mgz_pkg.sv \
  rtl/cellin/mgz_cellin_pkg.sv \
  rtl/common/mgz_ram_1r1w.sv \
  rtl/common/mgz_sync.sv \
  rtl/common/mgz_rst_sync.sv \
  rtl/common/mgz_afifo.sv \
  rtl/cellin/mgz_cellin_buffer.sv \
  rtl/cellin/mgz_cellin_lane_out.sv \
  rtl/cellin/mgz_cellin_admit.sv \
  rtl/cellin/mgz_cellin_sat_fifo.sv \
  rtl/cellin/mgz_cellin_sat_lane.sv \
  rtl/cellin/mgz_cellin_mem_ring.sv \
  rtl/cellin/mgz_cellin_mem_cells.sv \
  rtl/cellin/mgz_cellin.sv

CELLIN_TB := rtl/cellin/mgz_cellin_chk.sv $(CELLIN_DIR)/tb_cellin.sv

# testbench style warnings are not lint findings of the design
CELLIN_VFLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
  --x-initial unique --x-assign unique -Wno-TIMESCALEMOD -I$(CELLIN_DIR) --top-module tb_cellin

.PHONY: test-cellin lint-cellin

$(CELLIN_BUILD)/obj/Vtb_cellin: $(CELLIN_RTL) $(CELLIN_TB) $(CELLIN_DIR)/tb_cellin_tests.svh
	mkdir -p $(CELLIN_BUILD)
	verilator $(CELLIN_VFLAGS) $(COV_VFLAGS) --Mdir $(CELLIN_BUILD)/obj $(CELLIN_RTL) $(CELLIN_TB) \
	  > $(CELLIN_BUILD)/verilate.log 2>&1 || (cat $(CELLIN_BUILD)/verilate.log; exit 1)

test-cellin: $(CELLIN_BUILD)/obj/Vtb_cellin
	$(CELLIN_BUILD)/obj/Vtb_cellin +seed=$(CELLIN_SEED) +verilator+rand+reset+2 $(COV_RUN) \
	  +verilator+seed+$(CELLIN_SEED)

# both shipped builds, Verilator and slang
lint-cellin:
	verilator --lint-only -Wall $(CELLIN_DIR)/cellin_lint.vlt $(CELLIN_RTL) --top-module mgz_cellin -GSTREAMS=8 -GSLOTS=6
	verilator --lint-only -Wall $(CELLIN_DIR)/cellin_lint.vlt $(CELLIN_RTL) --top-module mgz_cellin -GSTREAMS=2 -GSLOTS=3
	slang --quiet $(CELLIN_RTL) rtl/cellin/mgz_cellin_chk.sv --top mgz_cellin -G STREAMS=8 -G SLOTS=6
	slang --quiet $(CELLIN_RTL) rtl/cellin/mgz_cellin_chk.sv --top mgz_cellin -G STREAMS=2 -G SLOTS=3
