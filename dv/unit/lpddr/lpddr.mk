LPDDR_DIR := dv/unit/lpddr
LPDDR_BUILD ?= $(BUILD)/lpddr
LPDDR_SEED ?= 1

LPDDR_TB := dv/tb/tb_lpddr.sv $(LPDDR_DIR)/tb_lpddr_selftest.sv

# testbench style warnings are not lint findings of the design
LPDDR_VFLAGS := --binary --build-jobs 2 --timing --assert -Wno-fatal -Wno-lint -Wno-style \
  --x-initial unique --x-assign unique -Wno-TIMESCALEMOD -I$(LPDDR_DIR) --top-module tb_lpddr_selftest

.PHONY: test-lpddr

$(LPDDR_BUILD)/Vtb_lpddr_selftest: $(LPDDR_TB) $(LPDDR_DIR)/tb_lpddr_tests.svh
	@mkdir -p $(LPDDR_BUILD)
	verilator $(LPDDR_VFLAGS) $(COV_VFLAGS) --Mdir $(LPDDR_BUILD) $(LPDDR_TB) \
	  > $(LPDDR_BUILD)/verilate.log 2>&1 || (tail -n 30 $(LPDDR_BUILD)/verilate.log; exit 1)

# the model's $error stops a run only through the closing line, so every
# unexpected violation is reported as a failed test
test-lpddr:
	@passed=0; failed=0; \
	if $(MAKE) --no-print-directory $(LPDDR_BUILD)/Vtb_lpddr_selftest; then \
	  $(LPDDR_BUILD)/Vtb_lpddr_selftest +seed=$(LPDDR_SEED) +verilator+rand+reset+2 \
	    +verilator+seed+$(LPDDR_SEED) +verilator+error+limit+1000 $(call cov_file,$(LPDDR_BUILD)/run.cov.dat) \
	    >$(LPDDR_BUILD)/run.log 2>&1; \
	  grep -E '^(PASS|FAIL)|^  ' $(LPDDR_BUILD)/run.log; \
	  line=$$(grep -E '^[0-9]+ passed, [0-9]+ failed' $(LPDDR_BUILD)/run.log | tail -n 1); \
	  p=$$(sed -nE 's/^([0-9]+) passed, ([0-9]+) failed.*/\1/p' <<<"$$line"); \
	  f=$$(sed -nE 's/^([0-9]+) passed, ([0-9]+) failed.*/\2/p' <<<"$$line"); \
	  if [ -z "$$p" ]; then \
	    echo "FAIL lpddr: no result line"; tail -n 20 $(LPDDR_BUILD)/run.log; failed=1; \
	  else passed=$$p; failed=$$f; fi; \
	else \
	  echo "FAIL lpddr: build error"; failed=1; \
	fi; \
	echo "test-lpddr: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

# bugs planted one at a time in copies of the model, each of which must fail
# a test of the bench
.PHONY: test-lpddr-planted
test-lpddr-planted:
	python3 $(LPDDR_DIR)/planted.py --build $(LPDDR_BUILD)/planted --seed $(LPDDR_SEED)
