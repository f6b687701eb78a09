# RAM wrapper bench: behavioural and macro builds of each wrapper side by side

# RAM_MACROS=1 runs a bench on the macro tiling with the macro models, for
# benches that add $(SIM_RAM_FLAGS) to their simulator's command line
RAM_MACROS ?= 0
SIM_RAM_FLAGS = $(if $(filter 1,$(RAM_MACROS)),-DMGZ_RAM_MACROS $(wildcard rtl/common/macros/*.sv))

RAM_BUILD := $(BUILD)/ram
RAM_RTL := rtl/common/mgz_ram_pkg.sv rtl/common/mgz_ram_sp.sv rtl/common/mgz_ram_1r1w.sv $(wildcard rtl/common/macros/*.sv)
RAM_TB := rtl/common/mgz_ram_1r1w_chk.sv dv/unit/ram/tb_ram_sp_pair.sv dv/unit/ram/tb_ram_1r1w_pair.sv dv/unit/ram/tb_ram.sv
RAM_SEED ?= 7
RAM_VFLAGS := --binary --build-jobs 2 $(VERILATOR_SPLIT) --timing --assert --x-initial unique --x-assign unique \
	-Wno-fatal -Wno-lint -Wno-style --timescale 1ns/1ps --top-module tb_ram

.PHONY: test-ram

TEST_PREPARE += $(RAM_BUILD)/Vtb_ram

$(RAM_BUILD)/Vtb_ram: $(RAM_RTL) $(RAM_TB)
	@mkdir -p $(RAM_BUILD)
	$(VERILATOR) $(RAM_VFLAGS) $(COV_VFLAGS) -Mdir $(RAM_BUILD) $(RAM_RTL) $(RAM_TB) >$(RAM_BUILD)/build.log 2>&1 \
		|| { tail -n 30 $(RAM_BUILD)/build.log; exit 1; }

# a build error or a run without its closing line counts as a failure
test-ram:
	@if $(MAKE) --no-print-directory $(RAM_BUILD)/Vtb_ram; then \
	  $(RAM_BUILD)/Vtb_ram +verilator+seed+$(RAM_SEED) +verilator+rand+reset+2 $(call cov_file,$(RAM_BUILD)/run.cov.dat) \
	    >$(RAM_BUILD)/run.log 2>&1; \
	  grep -E '^(PASS|FAIL)|^  ' $(RAM_BUILD)/run.log; \
	  line=$$(grep -E '^ram: [0-9]+ passed, [0-9]+ failed' $(RAM_BUILD)/run.log | tail -n 1); \
	  if [ -z "$$line" ]; then \
	    echo "FAIL ram: no result line"; tail -n 20 $(RAM_BUILD)/run.log; \
	    echo "test-ram: 0 passed, 1 failed"; exit 1; \
	  fi; \
	  echo "test-$$line"; \
	  grep -qE ' 0 failed' <<<"$$line"; \
	else \
	  echo "FAIL ram: build error"; echo "test-ram: 0 passed, 1 failed"; exit 1; \
	fi
