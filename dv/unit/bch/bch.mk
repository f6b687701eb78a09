BCH_BUILD ?= $(or $(BUILD),build)/bch
BCH_SEED ?= 1
BCH_VERILATOR ?= verilator
BCH_PYTHON ?= python3
BCH_SLANG ?= $(or $(SLANG),slang)

BCH_RTL := \
  rtl/common/mgz_pkg.sv \
  rtl/common/mgz_ram_pkg.sv \
  rtl/common/mgz_ram_1r1w.sv \
  rtl/bch/mgz_bch_gf_pkg.sv \
  rtl/common/mgz_fifo.sv \
  rtl/bch/mgz_bch_syndrome.sv \
  rtl/bch/mgz_bch_bm.sv \
  rtl/bch/mgz_bch_chien.sv \
  rtl/bch/mgz_bch_search.sv \
  rtl/bch/mgz_bch_correct.sv \
  rtl/bch/mgz_bch.sv

BCH_TB := rtl/common/mgz_fifo_chk.sv rtl/common/mgz_ram_1r1w_chk.sv rtl/bch/mgz_bch_chk.sv dv/unit/bch/tb_bch.sv

BCH_SIM_FLAGS := --binary --timing --assert --x-initial unique --x-assign unique \
  -Wno-fatal -Wno-lint -Wno-style --top-module tb_bch -j 2 --output-split 3000 $(VERILATOR_SPLIT)

# build name, LANES, CHIEN_PAR, ready percentages of the read port and the output
BCH_RUNS := large:360:90:70:60 small:90:30:50:35 large_full:360:90:100:100

.PHONY: test-bch lint-bch

TEST_VECTORS += $(BCH_BUILD)/vectors.txt $(BCH_BUILD)/bm_vectors.txt
TEST_PREPARE += $(BCH_BUILD)/vectors.txt $(BCH_BUILD)/bm_vectors.txt $(BCH_BUILD)/large/Vtb_bch \
  $(BCH_BUILD)/small/Vtb_bch $(BCH_BUILD)/bm/Vtb_bch_bm

# the unit alone in both builds, as the lint target sees it
lint-bch:
	$(BCH_VERILATOR) --lint-only -Wall -Wno-UNUSEDPARAM --top-module mgz_bch $(BCH_RTL)
	$(BCH_VERILATOR) --lint-only -Wall -Wno-UNUSEDPARAM --top-module mgz_bch -GLANES=90 -GCHIEN_PAR=30 -GSLOTS=3 $(BCH_RTL)
	$(BCH_SLANG) --quiet --top mgz_bch $(BCH_RTL)
	$(BCH_SLANG) --quiet --top mgz_bch -GLANES=90 -GCHIEN_PAR=30 -GSLOTS=3 $(BCH_RTL)

# made under a lock, and only if still out of date once the lock is held, so
# that steps running side by side make it once; it takes gigabytes of memory
$(BCH_BUILD)/vectors.txt: dv/unit/bch/bch_vectors.py
ifeq ($(VECTOR_LOCKED),1)
	$(BCH_PYTHON) dv/unit/bch/bch_vectors.py --seed $(BCH_SEED) --out $@.tmp > $(BCH_BUILD)/vectors.log
	mv $@.tmp $@
else
	@mkdir -p $(BCH_BUILD)
	flock $(BCH_BUILD)/vectors.lock $(MAKE) --no-print-directory VECTOR_LOCKED=1 $@
endif

# syndrome sets drawn directly, so that Berlekamp-Massey also ends with L above t
BCH_BM_RTL := rtl/common/mgz_pkg.sv rtl/bch/mgz_bch_gf_pkg.sv rtl/bch/mgz_bch_bm.sv
BCH_BM_TB := dv/unit/bch/tb_bch_bm.sv

$(BCH_BUILD)/bm_vectors.txt: dv/unit/bch/bm_vectors.py
	@mkdir -p $(BCH_BUILD)
	$(BCH_PYTHON) dv/unit/bch/bm_vectors.py --seed $(BCH_SEED) --out $@.tmp > $(BCH_BUILD)/bm_vectors.log
	mv $@.tmp $@

$(BCH_BUILD)/bm/Vtb_bch_bm: $(BCH_BM_RTL) $(BCH_BM_TB)
	@mkdir -p $(BCH_BUILD)
	$(BCH_VERILATOR) --binary --timing --assert --x-initial unique --x-assign unique \
	  -Wno-fatal -Wno-lint -Wno-style --top-module tb_bch_bm -j 2 $(VERILATOR_SPLIT) --Mdir $(BCH_BUILD)/bm \
	  $(BCH_BM_RTL) $(BCH_BM_TB) > $(BCH_BUILD)/bm.build.log

$(BCH_BUILD)/large/Vtb_bch: $(BCH_RTL) $(BCH_TB)
	@mkdir -p $(BCH_BUILD)
	$(BCH_VERILATOR) $(BCH_SIM_FLAGS) $(COV_VFLAGS) -GLANES=360 -GCHIEN_PAR=90 --Mdir $(BCH_BUILD)/large \
	  $(BCH_RTL) $(BCH_TB) > $(BCH_BUILD)/large.build.log

$(BCH_BUILD)/small/Vtb_bch: $(BCH_RTL) $(BCH_TB)
	@mkdir -p $(BCH_BUILD)
	$(BCH_VERILATOR) $(BCH_SIM_FLAGS) $(COV_VFLAGS) -GLANES=90 -GCHIEN_PAR=30 -GSLOTS=3 --Mdir $(BCH_BUILD)/small \
	  $(BCH_RTL) $(BCH_TB) > $(BCH_BUILD)/small.build.log

test-bch: $(BCH_BUILD)/vectors.txt $(BCH_BUILD)/large/Vtb_bch $(BCH_BUILD)/small/Vtb_bch \
  $(BCH_BUILD)/bm_vectors.txt $(BCH_BUILD)/bm/Vtb_bch_bm
	@status=0; passed=0; failed=0; \
	for run in $(BCH_RUNS); do \
	  name=$$(echo $$run | cut -d: -f1); build=$$(echo $$name | sed 's/_.*//'); \
	  hd=$$(echo $$run | cut -d: -f4); out=$$(echo $$run | cut -d: -f5); \
	  log=$(BCH_BUILD)/$$name.log; \
	  $(BCH_BUILD)/$$build/Vtb_bch +vectors=$(BCH_BUILD)/vectors.txt +seed=$(BCH_SEED) \
	    +hd_ready_pct=$$hd +out_ready_pct=$$out +verilator+rand+reset+2 $(call cov_file,$(BCH_BUILD)/$$name.cov.dat) \
	    +verilator+seed+$(BCH_SEED) > $$log 2>&1; rc=$$?; \
	  grep -E "^(ERROR|FAIL)|Assertion|%Error" $$log | sed "s/^FAIL /FAIL $$name-/" | head -40; \
	  line=$$(grep -E "^[0-9]+ passed, [0-9]+ failed" $$log | tail -n 1); \
	  run_passed=$$(echo "$$line" | cut -s -d' ' -f1); run_failed=$$(echo "$$line" | cut -s -d' ' -f3); \
	  if [ -z "$$line" ]; then \
	    echo "FAIL $$name-run: no result line (exit $$rc)"; run_passed=0; run_failed=1; \
	  elif [ $$rc -ne 0 ] && [ $$run_failed -eq 0 ]; then \
	    echo "FAIL $$name-run: exit $$rc"; run_failed=1; \
	  fi; \
	  echo "bch $$name: $$run_passed passed, $$run_failed failed"; \
	  passed=$$((passed + run_passed)); failed=$$((failed + run_failed)); \
	  [ $$rc -eq 0 ] || status=1; \
	done; \
	log=$(BCH_BUILD)/bm.log; \
	$(BCH_BUILD)/bm/Vtb_bch_bm +vectors=$(BCH_BUILD)/bm_vectors.txt +verilator+rand+reset+2 \
	  +verilator+seed+$(BCH_SEED) > $$log 2>&1; rc=$$?; \
	grep -E "^(FAIL)|Assertion|%Error" $$log | sed "s/^FAIL /FAIL bm-/" | head -40; \
	line=$$(grep -E "^[0-9]+ passed, [0-9]+ failed" $$log | tail -n 1); \
	run_passed=$$(echo "$$line" | cut -s -d' ' -f1); run_failed=$$(echo "$$line" | cut -s -d' ' -f3); \
	if [ -z "$$line" ]; then \
	  echo "FAIL bm-run: no result line (exit $$rc)"; run_passed=0; run_failed=1; \
	elif [ $$rc -ne 0 ] && [ $$run_failed -eq 0 ]; then \
	  echo "FAIL bm-run: exit $$rc"; run_failed=1; \
	fi; \
	echo "bch bm: $$run_passed passed, $$run_failed failed"; \
	passed=$$((passed + run_passed)); failed=$$((failed + run_failed)); \
	[ $$rc -eq 0 ] || status=1; \
	echo "$$passed passed, $$failed failed"; \
	[ $$status -eq 0 ] && [ $$failed -eq 0 ]
