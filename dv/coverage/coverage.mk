# line and branch coverage of the RTL in Verilator: the unit benches and a set
# of top-level tests of the small build, merged into one report

COV_DIR ?= $(abspath $(BUILD))/coverage
COV_JOBS ?= 2
COV_UNIT_SUITES ?= test-ram test-regs test-cellin test-inpath test-poolout test-decoder \
	test-decoder-small test-decoder-hazard test-decoder-issue test-bch test-tdi test-tdi-addr
COV_TB = $(COV_DIR)/tb/verilator-small

# the shortest set of top-level tests that reaches every cover point of the
# test plan that the unit benches cannot see, with mem_qpsk, the frame test of
# test-verilator; sat_drop_unmapped sends a satellite frame through a valid
# map entry to an invalid code-slot header, where stats sends one with no
# map entry; rotated_count (decoded, CELL_COUNT and CELL_READ) and
# rotated_sat (TABLE), the shortest pair of short-frame rotated tests, reach
# the four bins of cp_rotated
COV_TOP_TESTS ?= mem_qpsk bypass error_irq frame_errors modes_budget stats axi_errors \
	out_backpressure regs_access reset_core_traffic reset_core_reads reset_sat_traffic \
	sat_drop_unmapped rotated_count rotated_sat
COV_TOP_JOBS ?= $(shell nproc)

# the unit benches are built once, with coverage, for make test and make
# coverage alike; their runs take seconds, and a coverage build with its C++
# at -O0 compiles in half the time of a plain build at Verilator's default
UNIT_CFLAGS ?= -O0
COV_VFLAGS = --coverage-line --coverage-user -CFLAGS $(UNIT_CFLAGS)
# each run writes its data beside its log, under a name of its own
cov_file = +verilator+coverage+file+$(1)

# files whose own figures and unhit lines and branches the report lists
COV_FILES ?= rtl/demap/mgz_demap.sv rtl/demap/mgz_demap_rotated.sv rtl/demap/mgz_demap_rotated_side.sv \
	rtl/demap/mgz_demap_scale.sv rtl/common/mgz_fifo.sv rtl/cellin/mgz_cellin_lane_out.sv \
	rtl/bitdi/mgz_bitdi.sv $(COV_TDI_FILES)

# the time deinterleaver's design files, which only its own benches reach;
# the package and the unit top, which is wiring only, hold no points
COV_TDI_FILES := $(filter-out %_chk.sv %_pkg.sv rtl/tdi/mgz_tdi.sv,$(wildcard rtl/tdi/*.sv))

# headings of the cover point tables in the test plan
COV_TABLES := 'Cover points' 'Time deinterleaver cover points'

.PHONY: coverage coverage-units coverage-top coverage-report test-verilator coverage-tdi \
	coverage-tdi-report

# COV_UNITS_FROM=FILE takes the unit benches' data and verdicts from a make
# test that started after FILE was written, instead of running the benches
# again. CI gives the file it writes before its steps start.
COV_UNITS_FROM ?=

# the report also fails the run when a bench or test failed unexpectedly
coverage:
	@rm -rf $(COV_DIR)/report.txt $(COV_DIR)/*.status $(COV_DIR)/unit-data.txt
	@mkdir -p $(COV_DIR)
	@touch $(if $(COV_UNITS_FROM),-r $(COV_UNITS_FROM)) $(COV_DIR)/units.start
	@$(MAKE) --no-print-directory coverage-units; echo $$? > $(COV_DIR)/units.status
	@$(MAKE) --no-print-directory coverage-top; echo $$? > $(COV_DIR)/top.status
	@$(MAKE) --no-print-directory coverage-report

# the benches run again on the builds of make test, and only data files
# written by these runs are merged. With COV_UNITS_FROM the runner judges
# make test's own runs instead, and a suite with no record after the stamp
# fails.
coverage-units:
	@mkdir -p $(COV_DIR)
	@set -o pipefail; BUILD=$(BUILD) $(if $(COV_UNITS_FROM),RUN_TESTS_FROM=$(COV_DIR)/units.start) \
	  dv/run_tests.sh $(COV_UNIT_SUITES) | tee $(COV_DIR)/units.log

# the top-level build's C++ is compiled without optimization, which takes a
# fraction of the time of the default, except for the files that evaluate the
# design, where the tests spend their time (fast_path.mk)
COV_TB_MAKEFILE := dv/coverage/fast_path.mk

$(COV_TB)/Vtb: $(TB_SOURCES) $(wildcard rtl/*.f rtl/*.sv rtl/*/*.sv) $(COV_TB_MAKEFILE)
	@mkdir -p $(@D)
	@touch $(@D)/build.start
	$(VERILATOR) $(TB_VERILATOR_FLAGS) --coverage-line --coverage-user -j $(COV_JOBS) \
	  --build-jobs $(COV_JOBS) -MAKEFLAGS --file=$(abspath $(COV_TB_MAKEFILE)) -Mdir $(@D) \
	  $(call tb_files,small) > $(@D)/build.log 2>&1 || \
	  { tail -n 20 $(@D)/build.log; rm -f $@; exit 1; }
	@touch -r $(@D)/build.start $@

# one top-level test on the coverage build; its verdict and data are kept
# until the build or the vectors change, so test-verilator's run serves
# make coverage too
$(COV_DIR)/top/%.out: $(COV_TB)/Vtb $(MODEL_VECTOR_STAMP)
	@mkdir -p $(@D)
	@rm -f $(@D)/$*.dat
	-@TB_RUN="$(COV_TB)/Vtb +verilator+rand+reset+2 +DUMP_DIR=$(COV_DIR)/top-logs \
	  +verilator+coverage+file+$(@D)/$*.dat" TB_SEED_OPTION=+verilator+seed+ \
	  TB_VECTORS=$(TB_VECTORS) TB_TIMEOUT=$(TB_TIMEOUT) \
	  dv/tb/run_top.sh $(COV_DIR)/top-logs $* > $@.tmp 2>&1
	@mv $@.tmp $@

# a build error leaves every test to fail by itself; the build starts before
# the vectors are made, which another step may be doing
coverage-top:
	-@$(MAKE) --no-print-directory $(COV_TB)/Vtb
	@$(MAKE) --no-print-directory tb-vectors
	-@$(MAKE) --no-print-directory -j $(COV_TOP_JOBS) $(patsubst %,$(COV_DIR)/top/%.out,$(COV_TOP_TESTS))
	@passed=0; failed=0; unexpected=0; \
	for test in $(COV_TOP_TESTS); do \
	  out=$(COV_DIR)/top/$$test.out; \
	  grep -sE '^(PASS|FAIL) ' $$out; \
	  if grep -qs "^PASS $$test " $$out; then passed=$$((passed + 1)); \
	  else \
	    failed=$$((failed + 1)); \
	    grep -qs "(1 of the failures known)" $$out || unexpected=$$((unexpected + 1)); \
	    [ -e $$out ] || echo "FAIL $$test: not run"; \
	  fi; \
	done; \
	echo "coverage-top: $$passed passed, $$failed failed" | tee $(COV_DIR)/top.log; \
	[ $$unexpected -eq 0 ]

# merges the data files and writes the report; a missing or unreadable
# input fails the run
coverage-report:
	@find $(abspath $(BUILD)) \( -path $(COV_DIR) -o -path $(abspath $(BUILD))/mutants \) -prune \
	  -o -name '*.cov.dat' -newer $(COV_DIR)/units.start -print | sort > $(COV_DIR)/unit-data.txt
	@[ -s $(COV_DIR)/unit-data.txt ] || { echo "coverage: no unit bench data newer than $(COV_DIR)/units.start"; exit 1; }
	@echo "coverage: $$(wc -l < $(COV_DIR)/unit-data.txt) unit bench data files, $(words $(COV_TOP_TESTS)) top-level tests"
	@for test in $(COV_TOP_TESTS); do \
	  [ -s $(COV_DIR)/top/$$test.dat ] || { echo "coverage: no data from top-level test $$test"; exit 1; }; \
	done
	verilator_coverage --write $(COV_DIR)/merged.dat $$(cat $(COV_DIR)/unit-data.txt) \
	  $(patsubst %,$(COV_DIR)/top/%.dat,$(COV_TOP_TESTS))
	@rm -rf $(COV_DIR)/annotated
	verilator_coverage --annotate $(COV_DIR)/annotated --annotate-min 1 $(COV_DIR)/merged.dat > /dev/null
	@$(PYTHON) dv/coverage/report.py --data $(COV_DIR)/merged.dat \
	  --exclusions dv/coverage/exclusions.txt --plan doc/verification.rst --tables $(COV_TABLES) \
	  --known doc/known_issues.rst --runs $(COV_DIR)/units $(COV_DIR)/top \
	  $(if $(COV_FILES),--files $(COV_FILES)) --out $(COV_DIR)/report.txt

# one frame test on the Verilator build of the small top, which CI runs to keep
# the testbench building and running in Verilator
test-verilator:
	@$(MAKE) --no-print-directory coverage-top COV_TOP_TESTS=mem_qpsk

# the time deinterleaver's figures and cover points from its own benches
# alone, which is all that reaches it while it is in neither build
COV_TDI_DIR = $(COV_DIR)/tdi
COV_TDI_SUITES := test-tdi test-tdi-addr

coverage-tdi:
	@rm -rf $(COV_TDI_DIR)
	@mkdir -p $(COV_TDI_DIR)
	@touch $(COV_TDI_DIR)/start
	@for suite in $(COV_TDI_SUITES); do \
	  $(MAKE) --no-print-directory $$suite > $(COV_TDI_DIR)/$$suite.log 2>&1; \
	  echo $$? > $(COV_TDI_DIR)/$$suite.status; \
	  grep -E '^FAIL' $(COV_TDI_DIR)/$$suite.log; tail -n 1 $(COV_TDI_DIR)/$$suite.log; \
	done
	@$(MAKE) --no-print-directory coverage-tdi-report

# the two benches of test-tdi-addr and the two builds of test-tdi each write
# one data file; one missing or older than the runs fails the report
coverage-tdi-report:
	@find $(abspath $(TDI_BUILD)) $(abspath $(TDI_ADDR_BUILD)) -name '*.cov.dat' \
	  -newer $(COV_TDI_DIR)/start -print | sort > $(COV_TDI_DIR)/data.txt
	@[ $$(wc -l < $(COV_TDI_DIR)/data.txt) -eq 4 ] || \
	  { echo "coverage-tdi: $$(wc -l < $(COV_TDI_DIR)/data.txt) data files newer than the runs, 4 expected"; exit 1; }
	verilator_coverage --write $(COV_TDI_DIR)/merged.dat $$(cat $(COV_TDI_DIR)/data.txt)
	@$(PYTHON) dv/coverage/report.py --data $(COV_TDI_DIR)/merged.dat \
	  --exclusions dv/coverage/exclusions.txt --plan doc/verification.rst \
	  --tables 'Time deinterleaver cover points' --known doc/known_issues.rst \
	  --runs $(addprefix $(COV_TDI_DIR)/,$(COV_TDI_SUITES)) --units tdi \
	  --files $(COV_TDI_FILES) --out $(COV_TDI_DIR)/report.txt
