# the C register header against the register map of the testbench package

HEADER_BUILD := $(BUILD)/header
HEADER_FILE ?= include/mgz_regs.h
HEADER_PACKAGE ?= dv/tb/tb_pkg.sv
HEADER_CC ?= gcc

.PHONY: test-header

test-header:
	@mkdir -p $(HEADER_BUILD)
	@$(PYTHON) dv/header/check_header.py --header $(HEADER_FILE) --package $(HEADER_PACKAGE) \
	  --build $(HEADER_BUILD) --cc $(HEADER_CC) --slang $(SLANG)
