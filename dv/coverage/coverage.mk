# line and branch coverage of the RTL in Verilator: the unit benches and a few
# top-level tests of the small build, merged into one report

COV_DIR ?= $(abspath $(BUILD))/coverage
COV_DATA = $(COV_DIR)/data
COV_JOBS ?= 2
COV_TOP_TESTS ?= mem_qpsk sat_qpsk both_lanes
COV_UNIT_SUITES ?= test-ram test-regs test-cellin test-inpath test-poolout test-decoder \
	test-decoder-small test-bch
COV_TB = $(COV_DIR)/tb/verilator-small

# with COVERAGE=1 every unit bench builds with coverage and each run writes
# its own data file, named by target and start time
COV_VFLAGS = $(if $(filter 1,$(COVERAGE)),--coverage-line --coverage-user -j $(COV_JOBS) --build-jobs $(COV_JOBS))
COV_RUN = $(if $(filter 1,$(COVERAGE)),+verilator+coverage+file+$(COV_DATA)/$@-$$(date +%s%N).dat)

.PHONY: coverage coverage-units coverage-top coverage-report test-verilator

# the report also fails the run when a bench or test failed unexpectedly
coverage:
	@rm -rf $(COV_DATA) $(COV_DIR)/report.txt $(COV_DIR)/*.status
	@mkdir -p $(COV_DATA)
	@$(MAKE) --no-print-directory coverage-units; echo $$? > $(COV_DIR)/units.status
	@$(MAKE) --no-print-directory coverage-top; echo $$? > $(COV_DIR)/top.status
	@$(MAKE) --no-print-directory coverage-report

# the benches build in a folder of their own; MAKEFLAGS is cleared so that a
# BUILD given on the command line does not reach them
coverage-units:
	@mkdir -p $(COV_DIR)/units $(COV_DATA)
	@set -o pipefail; env -u MAKEFLAGS -u MAKELEVEL COVERAGE=1 COV_DIR=$(COV_DIR) \
	  BUILD=$(COV_DIR)/units dv/run_tests.sh $(COV_UNIT_SUITES) | tee $(COV_DIR)/units.log

# the top-level build runs a few tests only, so its C++ is compiled without
# optimization, which takes a fraction of the time of the default
COV_TB_CFLAGS ?= -O0

$(COV_TB)/Vtb: $(TB_SOURCES) $(wildcard rtl/*.f rtl/*.sv rtl/*/*.sv)
	@mkdir -p $(@D)
	@touch $(@D)/build.start
	$(VERILATOR) $(TB_VERILATOR_FLAGS) --coverage-line --coverage-user -j $(COV_JOBS) \
	  --build-jobs $(COV_JOBS) -CFLAGS $(COV_TB_CFLAGS) -Mdir $(@D) \
	  $(call tb_files,small) > $(@D)/build.log 2>&1 || \
	  { tail -n 20 $(@D)/build.log; rm -f $@; exit 1; }
	@touch -r $(@D)/build.start $@

# a build error leaves every test to fail by itself
coverage-top: tb-vectors
	-@$(MAKE) --no-print-directory $(COV_TB)/Vtb
	@mkdir -p $(COV_DATA); passed=0; failed=0; unexpected=0; \
	for test in $(COV_TOP_TESTS); do \
	  TB_RUN="$(COV_TB)/Vtb +verilator+rand+reset+2 +DUMP_DIR=$(COV_DIR)/top-logs \
	    +verilator+coverage+file+$(COV_DATA)/top-$$test.dat" TB_SEED_OPTION=+verilator+seed+ \
	    TB_VECTORS=$(TB_VECTORS) TB_TIMEOUT=$(TB_TIMEOUT) \
	    dv/tb/run_top.sh $(COV_DIR)/top-logs $$test > $(COV_DIR)/top-$$test.out 2>&1 \
	    || unexpected=$$((unexpected + 1)); \
	  grep -E '^(PASS|FAIL) ' $(COV_DIR)/top-$$test.out; \
	  if grep -q "^PASS $$test " $(COV_DIR)/top-$$test.out; then passed=$$((passed + 1)); \
	  else failed=$$((failed + 1)); fi; \
	done; \
	echo "coverage-top: $$passed passed, $$failed failed" | tee $(COV_DIR)/top.log; \
	[ $$unexpected -eq 0 ]

# merges the data files and writes the report; a missing or unreadable
# input fails the run
coverage-report:
	@ls $(COV_DATA)/*.dat >/dev/null 2>&1 || { echo "coverage: no data files in $(COV_DATA)"; exit 1; }
	verilator_coverage --write $(COV_DIR)/merged.dat $(COV_DATA)/*.dat
	@rm -rf $(COV_DIR)/annotated
	verilator_coverage --annotate $(COV_DIR)/annotated --annotate-min 1 $(COV_DIR)/merged.dat > /dev/null
	@$(PYTHON) dv/coverage/report.py --data $(COV_DIR)/merged.dat \
	  --exclusions dv/coverage/exclusions.txt --plan doc/verification.rst \
	  --known doc/known_issues.rst --runs $(COV_DIR)/units $(COV_DIR)/top \
	  --out $(COV_DIR)/report.txt

# one frame test on the Verilator build of the small top, which CI runs to keep
# the testbench building and running in Verilator
test-verilator:
	@$(MAKE) --no-print-directory coverage-top COV_TOP_TESTS=mem_qpsk
