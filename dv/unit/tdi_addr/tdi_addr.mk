TDI_ADDR_DIR := dv/unit/tdi_addr
TDI_ADDR_BUILD ?= $(BUILD)/tdi_addr
TDI_ADDR_SEED ?= 1

TDI_ADDR_RTL := \
  rtl/common/mgz_pkg.sv \
  rtl/tdi/mgz_tdi_pkg.sv \
  rtl/tdi/mgz_tdi_addr.sv

TDI_ADDR_TB := $(TDI_ADDR_DIR)/tb_tdi_addr.sv

# testbench style warnings are not lint findings of the design
TDI_ADDR_VFLAGS := --binary --build-jobs 2 $(VERILATOR_SPLIT) --timing --assert -Wno-fatal -Wno-lint \
  -Wno-style --x-initial unique --x-assign unique --top-module tb_tdi_addr

.PHONY: test-tdi-addr lint-tdi-addr

TEST_VECTORS += $(TDI_ADDR_BUILD)/vectors.txt
TEST_PREPARE += $(TDI_ADDR_BUILD)/vectors.txt $(TDI_ADDR_BUILD)/Vtb_tdi_addr

$(TDI_ADDR_BUILD)/vectors.txt: $(TDI_ADDR_DIR)/tdi_addr_vectors.py dv/model/mgzmodel/timeinterleave.py
	@mkdir -p $(TDI_ADDR_BUILD)
	$(PYTHON) $(TDI_ADDR_DIR)/tdi_addr_vectors.py --seed $(TDI_ADDR_SEED) --out $@.tmp \
	  > $(TDI_ADDR_BUILD)/vectors.log
	mv $@.tmp $@

$(TDI_ADDR_BUILD)/Vtb_tdi_addr: $(TDI_ADDR_RTL) $(TDI_ADDR_TB)
	@mkdir -p $(TDI_ADDR_BUILD)
	verilator $(TDI_ADDR_VFLAGS) $(COV_VFLAGS) --Mdir $(TDI_ADDR_BUILD) $(TDI_ADDR_RTL) $(TDI_ADDR_TB) \
	  > $(TDI_ADDR_BUILD)/verilate.log 2>&1 || (tail -n 30 $(TDI_ADDR_BUILD)/verilate.log; exit 1)

# a vector or build error, or a run without its closing line, counts as a failure
test-tdi-addr:
	@passed=0; failed=0; log=$(TDI_ADDR_BUILD)/run.log; \
	if $(MAKE) --no-print-directory $(TDI_ADDR_BUILD)/vectors.txt $(TDI_ADDR_BUILD)/Vtb_tdi_addr; then \
	  $(TDI_ADDR_BUILD)/Vtb_tdi_addr +vectors=$(TDI_ADDR_BUILD)/vectors.txt +seed=$(TDI_ADDR_SEED) \
	    +verilator+rand+reset+2 +verilator+seed+$(TDI_ADDR_SEED) \
	    $(call cov_file,$(TDI_ADDR_BUILD)/run.cov.dat) > $$log 2>&1; rc=$$?; \
	  grep -E '^(FAIL)|^  |Assertion|%Error' $$log | head -40; \
	  line=$$(grep -E '^[0-9]+ passed, [0-9]+ failed' $$log | tail -n 1); \
	  p=$$(sed -nE 's/^([0-9]+) passed, ([0-9]+) failed.*/\1/p' <<<"$$line"); \
	  f=$$(sed -nE 's/^([0-9]+) passed, ([0-9]+) failed.*/\2/p' <<<"$$line"); \
	  if [ -z "$$p" ]; then \
	    echo "FAIL tdi-addr: no result line (exit $$rc)"; tail -n 20 $$log; failed=1; \
	  else \
	    passed=$$p; failed=$$f; \
	    if [ $$rc -ne 0 ] && [ $$f -eq 0 ]; then echo "FAIL tdi-addr: exit $$rc"; failed=1; fi; \
	  fi; \
	else \
	  echo "FAIL tdi-addr: build error"; failed=1; \
	fi; \
	echo "$$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

lint-tdi-addr:
	verilator --lint-only -Wall rtl/lint/waivers.vlt $(TDI_ADDR_DIR)/tdi_addr_lint.vlt $(TDI_ADDR_RTL) \
	  --top-module mgz_tdi_addr
	slang --quiet -Werror $(TDI_ADDR_RTL) --top mgz_tdi_addr
