DECODER_DIR := dv/unit/decoder
DECODER_OUT := $(BUILD)/decoder
DECODER_RTL := rtl/common/mgz_pkg.sv \
  rtl/common/mgz_ram_pkg.sv \
  rtl/common/mgz_ram_1r1w.sv \
  rtl/seq/mgz_seq_fetch.sv \
  rtl/seq/mgz_seq_hazard.sv \
  rtl/seq/mgz_seq_report.sv \
  rtl/seq/mgz_seq_scan.sv \
  rtl/seq/mgz_seq.sv \
  rtl/ldpc/mgz_ldpc_issue_decode.sv \
  rtl/ldpc/mgz_ldpc_rotate.sv \
  rtl/ldpc/mgz_ldpc_correct.sv \
  rtl/ldpc/mgz_ldpc_cnu.sv \
  rtl/ldpc/mgz_ldpc_min_gen.sv \
  rtl/ldpc/mgz_ldpc_commit.sv \
  rtl/ldpc/mgz_ldpc.sv
DECODER_CHK := rtl/common/mgz_ram_1r1w_chk.sv rtl/seq/mgz_seq_chk.sv \
  rtl/ldpc/mgz_ldpc_chk.sv \
  rtl/ldpc/mgz_ldpc_rotate_chk.sv
DECODER_SRC := $(DECODER_RTL) $(DECODER_CHK) $(DECODER_DIR)/tb_decoder.sv
DECODER_GEN := $(DECODER_DIR)/gen_vectors.py $(DECODER_DIR)/ref_decoder.py \
  $(wildcard dv/model/mgzmodel/*.py)
DECODER_SEED ?= 1
DECODER_JOBS ?= 2
DECODER_VLT := verilator --binary --assert --x-initial unique --x-assign unique \
  -Wno-fatal -j $(DECODER_JOBS) $(VERILATOR_SPLIT) --top-module tb_decoder

# throughput runs: every frame back to back, no mid-run reset, and the
# requirement's limits on the hazard share (at most) and issue share (at least)
DECODER_PERF := +reset_at=0 +no_gaps
DECODER_HAZARD_LIMIT := 8
DECODER_ISSUE_LIMIT := 92
DECODER_HAZARD := $(DECODER_PERF) +hazard_limit=$(DECODER_HAZARD_LIMIT)
DECODER_ISSUE := $(DECODER_PERF) +issue_limit=$(DECODER_ISSUE_LIMIT)

.PHONY: test-decoder test-decoder-small test-decoder-hazard test-decoder-issue

TEST_VECTORS += $(DECODER_OUT)/vectors/count.txt $(DECODER_OUT)/hazard/count.txt $(DECODER_OUT)/issue/count.txt
TEST_PREPARE += $(DECODER_OUT)/vectors/count.txt $(DECODER_OUT)/hazard/count.txt $(DECODER_OUT)/issue/count.txt \
  $(DECODER_OUT)/large/Vtb_decoder $(DECODER_OUT)/small/Vtb_decoder

# each vector set is made under a lock, as the BCH set is
$(DECODER_OUT)/vectors/count.txt: $(DECODER_GEN)
ifeq ($(VECTOR_LOCKED),1)
	python3 $(DECODER_DIR)/gen_vectors.py --set directed $(DECODER_OUT)/vectors
else
	@mkdir -p $(DECODER_OUT)
	flock $(DECODER_OUT)/vectors.lock $(MAKE) --no-print-directory VECTOR_LOCKED=1 $@
endif

$(DECODER_OUT)/hazard/count.txt: $(DECODER_GEN)
ifeq ($(VECTOR_LOCKED),1)
	python3 $(DECODER_DIR)/gen_vectors.py --set hazard $(DECODER_OUT)/hazard
else
	@mkdir -p $(DECODER_OUT)
	flock $(DECODER_OUT)/hazard.lock $(MAKE) --no-print-directory VECTOR_LOCKED=1 $@
endif

$(DECODER_OUT)/issue/count.txt: $(DECODER_GEN)
ifeq ($(VECTOR_LOCKED),1)
	python3 $(DECODER_DIR)/gen_vectors.py --set issue $(DECODER_OUT)/issue
else
	@mkdir -p $(DECODER_OUT)
	flock $(DECODER_OUT)/issue.lock $(MAKE) --no-print-directory VECTOR_LOCKED=1 $@
endif

# the throughput runs simulate 40 frames each, so the decoder's C++ is
# optimized, unlike the other benches' coverage builds. Only the fast-path
# files get -O1, because a -CFLAGS level would also reach the large
# initialization files. Verilator's default of -Os took five times the CPU
# time to compile the large build, and its runs were twice as slow.
DECODER_COV := --coverage-line --coverage-user
DECODER_OPT := -MAKEFLAGS OPT_FAST=-O1

$(DECODER_OUT)/large/Vtb_decoder: $(DECODER_SRC)
	$(DECODER_VLT) $(DECODER_COV) $(DECODER_OPT) -GLANES=360 -Mdir $(DECODER_OUT)/large $(DECODER_SRC)

$(DECODER_OUT)/small/Vtb_decoder: $(DECODER_SRC)
	$(DECODER_VLT) $(DECODER_COV) $(DECODER_OPT) -GLANES=90 -Mdir $(DECODER_OUT)/small $(DECODER_SRC)

# $(1) build, $(2) vector set, $(3) log name, $(4) extra options
define decoder_exec
	$(DECODER_OUT)/$(1)/Vtb_decoder +verilator+rand+reset+2 $(call cov_file,$(DECODER_OUT)/$(3).cov.dat) +verilator+seed+$(DECODER_SEED) \
	  +seed=$(DECODER_SEED) +vectors=$(DECODER_OUT)/$(2) $(4) >$(DECODER_OUT)/$(3).log 2>&1; \
	  echo "run $(3) exit $$?" >>$(DECODER_OUT)/$(3).log

endef

# the verdict is each log's last "N passed, N failed" line; a run that stops
# before printing one, or exits non-zero, fails
define decoder_total
	@passed=0; failed=0; \
	for name in $(2); do \
	  log=$(DECODER_OUT)/$$name.log; \
	  grep -E '^(FAIL|issue share|  *code|  *[a-z_0-9]+  *[0-9]+  *[0-9]+)' $$log; \
	  line=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $$log | tail -n 1); \
	  p=$$(sed -nE 's/^([0-9]+) passed, ([0-9]+) failed$$/\1/p' <<<"$$line"); \
	  f=$$(sed -nE 's/^([0-9]+) passed, ([0-9]+) failed$$/\2/p' <<<"$$line"); \
	  if [ -z "$$p" ] || { ! grep -q ' exit 0$$' $$log && [ "$$f" -eq 0 ]; }; then \
	    echo "FAIL $$name: no result or non-zero exit, see $$log"; failed=$$((failed + 1)); \
	  else passed=$$((passed + p)); failed=$$((failed + f)); fi; \
	done; \
	echo "$(1): $$passed passed, $$failed failed"; [ $$failed -eq 0 ]
endef

# the second run raises the chunk queue's first-touch hold in a quarter of
# the cycles at random
test-decoder: $(DECODER_OUT)/vectors/count.txt $(DECODER_OUT)/large/Vtb_decoder
	$(call decoder_exec,large,vectors,large,)
	$(call decoder_exec,large,vectors,large-hold,+ft_hold=25)
	$(call decoder_total,test-decoder,large large-hold)

test-decoder-small: $(DECODER_OUT)/vectors/count.txt $(DECODER_OUT)/small/Vtb_decoder
	$(call decoder_exec,small,vectors,small,)
	$(call decoder_total,test-decoder-small,small)

test-decoder-hazard: $(DECODER_OUT)/hazard/count.txt $(DECODER_OUT)/large/Vtb_decoder \
  $(DECODER_OUT)/small/Vtb_decoder
	$(call decoder_exec,large,hazard,hazard-large,$(DECODER_HAZARD))
	$(call decoder_exec,small,hazard,hazard-small,$(DECODER_HAZARD))
	$(call decoder_total,test-decoder-hazard,hazard-large hazard-small)

test-decoder-issue: $(DECODER_OUT)/issue/count.txt $(DECODER_OUT)/large/Vtb_decoder \
  $(DECODER_OUT)/small/Vtb_decoder
	$(call decoder_exec,large,issue,issue-large,$(DECODER_ISSUE))
	$(call decoder_exec,small,issue,issue-small,$(DECODER_ISSUE))
	$(call decoder_total,test-decoder-issue,issue-large issue-small)
