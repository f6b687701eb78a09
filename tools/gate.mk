# gate-level runs of the small build's synthesized netlist in the project's
# simulator, four-state with the ASAP7 cell models and the macro models; both
# run outside CI (make synth-top-small first)

GATE_NETLIST ?= $(SYNTH_DIR)/small/top/mgz_top.v
GATE_CELL_DIR = $(ASAP7_PLATFORM)/verilog/stdcell
GATE_CELLS = $(wildcard $(GATE_CELL_DIR)/*RVT*.v) $(GATE_CELL_DIR)/empty.v
GATE_DIR := $(abspath $(BUILD))/gate
GATE_TIMEOUT ?= 86400
GATE_WATCHDOG ?= 2000000

# the testbench sees the build's sizes as parameters of its own
GATE_PARAMS = $(shell grep -E '^-G' rtl/mgz_small.f)
GATE_RUN = $(POPPY) sim --top tb --timescale 1ps/1ps -nospecify --threads 2 --build-threads 2 \
	+define+MGZ_GATE_LEVEL $(GATE_PARAMS) \
	$(GATE_CELLS) $(sort $(wildcard rtl/common/macros/*.sv)) $(abspath $(GATE_NETLIST)) \
	rtl/common/mgz_pkg.sv +incdir+dv/tb -F dv/tb/tb_gate.f \
	+WATCHDOG=$(GATE_WATCHDOG) +DUMP_DIR=$(GATE_DIR)/logs

.PHONY: gate-check gate-reset gate-sim

gate-check: synth-check-platform
	@test -f $(GATE_NETLIST) || { echo "no netlist $(GATE_NETLIST): run make synth-top-small"; exit 1; }

# control outputs known after reset, every flop and macro word unknown at
# the start
gate-reset: gate-check
	@$(call tb_run,$(GATE_RUN),$(TOP_SIM_SEED),$(GATE_DIR)/logs,) reset_outputs_known

# one frame test on the netlist, every flop and macro word unknown at the
# start; GATE_START=random:N starts the flops from random values instead
GATE_START ?=

gate-sim: gate-check tb-vectors
	@$(call tb_run,$(GATE_RUN)$(if $(GATE_START), -initreg $(GATE_START)),$(TOP_SIM_SEED),$(GATE_DIR)/logs,) mem_qpsk

gate-reset gate-sim: TB_TIMEOUT = $(GATE_TIMEOUT)
