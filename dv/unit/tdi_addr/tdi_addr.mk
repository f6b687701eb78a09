TDI_ADDR_DIR := dv/unit/tdi_addr
TDI_ADDR_BUILD ?= $(BUILD)/tdi_addr
TDI_ADDR_SEED ?= 1

TDI_ADDR_RTL := \
  rtl/common/mgz_pkg.sv \
  rtl/tdi/mgz_tdi_pkg.sv \
  rtl/tdi/mgz_tdi_addr.sv

TDI_READOUT_RTL := \
  rtl/common/mgz_pkg.sv \
  rtl/common/mgz_ram_pkg.sv \
  rtl/tdi/mgz_tdi_pkg.sv \
  rtl/common/mgz_ram_1r1w.sv \
  rtl/common/mgz_fifo.sv \
  rtl/tdi/mgz_tdi_addr.sv \
  rtl/tdi/mgz_tdi_readout.sv

TDI_ADDR_TB_addr := $(TDI_ADDR_DIR)/tb_tdi_addr.sv
TDI_ADDR_TB_readout := rtl/common/mgz_fifo_chk.sv rtl/common/mgz_ram_1r1w_chk.sv $(TDI_ADDR_DIR)/tb_tdi_readout.sv
TDI_ADDR_SRC_addr := $(TDI_ADDR_RTL)
TDI_ADDR_SRC_readout := $(TDI_READOUT_RTL)

# testbench style warnings are not lint findings of the design
TDI_ADDR_VFLAGS := --binary --build-jobs 2 $(VERILATOR_SPLIT) --timing --assert -Wno-fatal -Wno-lint \
  -Wno-style --x-initial unique --x-assign unique -I$(TDI_ADDR_DIR)

.PHONY: test-tdi-addr lint-tdi-addr

TEST_VECTORS += $(TDI_ADDR_BUILD)/vectors.txt
TEST_PREPARE += $(TDI_ADDR_BUILD)/vectors.txt $(TDI_ADDR_BUILD)/addr/Vtb_tdi_addr \
  $(TDI_ADDR_BUILD)/readout/Vtb_tdi_readout

$(TDI_ADDR_BUILD)/vectors.txt: $(TDI_ADDR_DIR)/tdi_addr_vectors.py dv/model/mgzmodel/timeinterleave.py
	@mkdir -p $(TDI_ADDR_BUILD)
	$(PYTHON) $(TDI_ADDR_DIR)/tdi_addr_vectors.py --seed $(TDI_ADDR_SEED) --out $@.tmp \
	  > $(TDI_ADDR_BUILD)/vectors.log
	mv $@.tmp $@

define TDI_ADDR_BENCH
$(TDI_ADDR_BUILD)/$(1)/Vtb_tdi_$(1): $(TDI_ADDR_SRC_$(1)) $(TDI_ADDR_TB_$(1)) $(TDI_ADDR_DIR)/tb_tdi_case.svh
	@mkdir -p $(TDI_ADDR_BUILD)/$(1)
	verilator $(TDI_ADDR_VFLAGS) $$(COV_VFLAGS) --top-module tb_tdi_$(1) --Mdir $(TDI_ADDR_BUILD)/$(1) \
	  $(TDI_ADDR_SRC_$(1)) $(TDI_ADDR_TB_$(1)) > $(TDI_ADDR_BUILD)/$(1)/verilate.log 2>&1 \
	  || (tail -n 30 $(TDI_ADDR_BUILD)/$(1)/verilate.log; exit 1)
endef

$(foreach bench,addr readout,$(eval $(call TDI_ADDR_BENCH,$(bench))))

# the generator alone and inside the read-out, on the same jobs; a vector or
# build error, or a run without its closing line, counts as a failure
test-tdi-addr:
	@passed=0; failed=0; \
	if ! $(MAKE) --no-print-directory $(TDI_ADDR_BUILD)/vectors.txt; then \
	  echo "FAIL tdi-addr: no vectors"; failed=1; \
	else for bench in addr readout; do \
	  log=$(TDI_ADDR_BUILD)/$$bench/run.log; \
	  if $(MAKE) --no-print-directory $(TDI_ADDR_BUILD)/$$bench/Vtb_tdi_$$bench; then \
	    $(TDI_ADDR_BUILD)/$$bench/Vtb_tdi_$$bench +vectors=$(TDI_ADDR_BUILD)/vectors.txt +seed=$(TDI_ADDR_SEED) \
	      +verilator+rand+reset+2 +verilator+seed+$(TDI_ADDR_SEED) \
	      $(call cov_file,$(TDI_ADDR_BUILD)/$$bench/run.cov.dat) > $$log 2>&1; rc=$$?; \
	    grep -E '^(FAIL)|^  |Assertion|%Error' $$log | sed -E "s/^FAIL /FAIL $$bench-/" | head -40; \
	    line=$$(grep -E '^[0-9]+ passed, [0-9]+ failed' $$log | tail -n 1); \
	    p=$$(sed -nE 's/^([0-9]+) passed, ([0-9]+) failed.*/\1/p' <<<"$$line"); \
	    f=$$(sed -nE 's/^([0-9]+) passed, ([0-9]+) failed.*/\2/p' <<<"$$line"); \
	    if [ -z "$$p" ]; then \
	      echo "FAIL tdi-$$bench: no result line (exit $$rc)"; tail -n 20 $$log; p=0; f=1; \
	    elif [ $$rc -ne 0 ] && [ $$f -eq 0 ]; then \
	      echo "FAIL tdi-$$bench: exit $$rc"; f=1; \
	    fi; \
	    echo "tdi-$$bench: $$p passed, $$f failed"; \
	    passed=$$((passed + p)); failed=$$((failed + f)); \
	  else \
	    echo "FAIL tdi-$$bench: build error"; failed=$$((failed + 1)); \
	  fi; \
	done; fi; \
	echo "$$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

# the generator alone and with the read-out, Verilator and slang
lint-tdi-addr:
	verilator --lint-only -Wall rtl/lint/waivers.vlt $(TDI_ADDR_DIR)/tdi_addr_lint.vlt $(TDI_ADDR_RTL) \
	  --top-module mgz_tdi_addr
	verilator --lint-only -Wall rtl/lint/waivers.vlt $(TDI_ADDR_DIR)/tdi_addr_lint.vlt $(TDI_READOUT_RTL) \
	  --top-module mgz_tdi_readout
	slang --quiet -Werror $(TDI_ADDR_RTL) --top mgz_tdi_addr
	slang --quiet -Werror $(TDI_READOUT_RTL) --top mgz_tdi_readout
