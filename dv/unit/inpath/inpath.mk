INPATH_DIR := dv/unit/inpath
INPATH_OUT := $(BUILD)/inpath

INPATH_RTL := \
  rtl/common/mgz_pkg.sv \
  rtl/common/mgz_ram_pkg.sv \
  rtl/bitdi/mgz_bitdi_pkg.sv \
  rtl/demap/mgz_demap_pkg.sv \
  rtl/common/mgz_ram_1r1w.sv \
  rtl/common/mgz_fifo.sv \
  rtl/demap/mgz_demap.sv \
  rtl/demap/mgz_demap_minima.sv \
  rtl/demap/mgz_demap_rotated.sv \
  rtl/demap/mgz_demap_rotated_side.sv \
  rtl/demap/mgz_demap_scale.sv \
  rtl/bitdi/mgz_bitdi_plan.sv \
  rtl/bitdi/mgz_bitdi_queue.sv \
  rtl/bitdi/mgz_bitdi_rows.sv \
  rtl/bitdi/mgz_bitdi_parity.sv \
  rtl/bitdi/mgz_bitdi_colrow.sv \
  rtl/bitdi/mgz_bitdi_geometry.sv \
  rtl/bitdi/mgz_bitdi_merge.sv \
  rtl/bitdi/mgz_bitdi_natural.sv \
  rtl/bitdi/mgz_bitdi.sv

INPATH_CHK := rtl/common/mgz_fifo_chk.sv rtl/common/mgz_ram_1r1w_chk.sv rtl/demap/mgz_demap_chk.sv \
  rtl/demap/mgz_demap_rotated_side_chk.sv rtl/bitdi/mgz_bitdi_chk.sv rtl/bitdi/mgz_bitdi_parity_chk.sv \
  rtl/bitdi/mgz_bitdi_rows_chk.sv rtl/bitdi/mgz_bitdi_merge_chk.sv

# testbench style warnings are not lint findings of the design
INPATH_VFLAGS := --binary $(VERILATOR_SPLIT) --timing --assert -Wno-fatal -Wno-lint -Wno-style \
  --x-initial unique --x-assign unique --top-module tb_inpath

# scenario:seed:plusargs; no_stall=1 runs hold the pool ready and require one
# cell every cycle, idle=N runs keep the checkers armed over N cycles of the
# reset state before the first beat, and reset_mid resets in mid-traffic;
# close_hold=N holds the pool for N cycles at every frame close, and
# expect_stall names the guards a run must reach (1 parity band guard, 2
# column-row slot-full stall, 4 header held for a lane's last cells, 8 close
# held for the column setup, 16 a close's part word flushed as the next frame
# starts, 32 a close held while the lane's previous close drains, 64 a drain
# that ends after the next frame's start and before its first parity llr, 128
# such a held close on each lane).
# The mutant runs stop at the first failing run, so the runs that failed
# first under the mutants of the table come first
INPATH_RUNS := \
  qpsk_seq:1:+no_stall=1 \
  rot_short:45:+no_stall=1 \
  rot_lanes:49:+ready=55+hold=3000+gap=15 \
  colrow_setup_close:33:+no_stall=1+expect_stall=8 \
  table_refused:40:+ready=80+hold=5000 \
  qpsk_par:2:+no_stall=1 \
  qpsk_lanes_abort:3:+no_stall=1 \
  qpsk_lanes_abort:4:+ready=55+hold=3000+gap=15 \
  qam:5:+no_stall=1 \
  qam:6:+ready=50+hold=2000+gap=0 \
  apsk:7:+no_stall=1 \
  apsk:8:+ready=70+hold=4000+gap=30 \
  table_error:9:+ready=80+hold=5000 \
  column_row:10:+no_stall=1 \
  column_row:11:+ready=60+hold=3000+gap=10 \
  column_row_parity:12:+no_stall=1 \
  column_row_parity:13:+ready=60+hold=3000+gap=10 \
  column_row_parity_limits:14:+no_stall=1 \
  error_codes:15:+no_stall=1 \
  error_codes:16:+ready=60+hold=3000+gap=10 \
  reset_idle:17:+idle=3000 \
  reset_idle:18:+idle=3000+ready=70 \
  reset_idle:19:+idle=3000+no_stall=1 \
  reset_mid:20:+no_stall=1 \
  reset_mid:21:+ready=60+hold=3000+gap=10 \
  colrow_back_to_back:30:+close_hold=600+expect_stall=4 \
  column_row_pieces:31:+no_stall=1 \
  column_row_pieces:39:+ready=50+hold=2000+gap=5 \
  column_row_run_ends:32:+no_stall=1 \
  parity_guard:34:+ready=45+expect_stall=1 \
  colrow_flush_start:41:+no_stall=1+expect_stall=16 \
  colrow_back_to_back:38:+no_stall=1 \
  colrow_short_behind:43:+no_stall=1 \
  colrow_drain_abort:44:+ready=50+expect_stall=96 \
  parity_drain_lanes:64:+no_stall=1 \
  parity_drain_lanes:76:+no_stall=1 \
  drain_beside_strided:7:+no_stall=1 \
  drain_beside_strided:19:+no_stall=1 \
  drain_beside_strided:2:+no_stall=1 \
  abort_behind_drain:83:+no_stall=1 \
  abort_behind_drain:80:+no_stall=1 \
  abort_behind_drain_next:90:+ready=50+hold=3000+gap=10 \
  abort_behind_drain_next:100:+no_stall=1 \
  abort_behind_drain_lanes:110:+expect_stall=160 \
  abort_behind_drain_lanes:111:+ready=60+hold=3000+gap=10 \
  rot_short:46:+ready=60+hold=3000+gap=10 \
  rot_normal:47:+no_stall=1 \
  rot_lanes:48:+no_stall=1 \
  rot_table_error:50:+ready=80+hold=5000 \
  rot_reset_mid:51:+no_stall=1 \
  rot_reset_mid:52:+ready=60+hold=3000+gap=10 \
  rot_shift_ends:53:+no_stall=1 \
  rot_shift_ends:54:+ready=60+hold=3000+gap=10 \
  rot_scale_max:55:+no_stall=1 \
  colrow_rows_wrap16:124:+no_stall=1 \
  table_columns_edges:125:+ready=80+hold=5000 \
  table_twist_edges:126:+ready=80+hold=5000 \
  table_demux_edges:127:+ready=80+hold=5000 \
  table_groups_edges:128:+ready=80+hold=5000 \
  table_class_edges:129:+ready=80+hold=5000 \
  rot_basis_wrap:130:+ready=80+hold=5000 \
  colrow_rows_wrap:120:+no_stall=1 \
  colrow_rows_wrap:121:+ready=60+hold=3000+gap=10 \
  colrow_rows_wrap_short:122:+no_stall=1 \
  colrow_rows_wrap_short:123:+ready=60+hold=3000+gap=10

# runs that fail today and are listed in the known issues; they run in
# test-inpath only, so that the mutant runs in the simulator never count a
# failure that is already there as a kill
INPATH_KNOWN_RUNS := \
  colrow_wide_lanes:2:+no_stall=1 \
  colrow_wide_lanes:3:+no_stall=1

.PHONY: test-inpath lint-inpath inpath-refs

TEST_PREPARE += $(INPATH_OUT)/obj/Vtb_inpath inpath-refs
TEST_VECTORS += inpath-refs

# reference vectors of every scenario, in a folder a run; they depend on the
# reference and the model alone, so test-inpath, sim-inpath and every mutant
# run read the same set, made once
INPATH_REF := $(INPATH_OUT)/ref
inpath_name = $(word 1,$(subst :, ,$(1)))-$(word 2,$(subst :, ,$(1)))
INPATH_REFS := $(foreach run,$(INPATH_RUNS) $(INPATH_KNOWN_RUNS),$(INPATH_REF)/$(call inpath_name,$(run))/.complete)
inpath_seed = $(lastword $(subst -, ,$(1)))

$(INPATH_REF)/%/.complete: $(INPATH_DIR)/inpath_ref.py $(MODEL_SOURCES)
	@rm -rf $(@D); mkdir -p $(INPATH_REF)
	@python3 $(INPATH_DIR)/inpath_ref.py $(patsubst %-$(call inpath_seed,$*),%,$*) $(@D) --seed $(call inpath_seed,$*) \
	  >$(@D).log 2>&1 || { cat $(@D).log; exit 1; }
	@touch $@

# steps that run side by side take the lock in turn, so each set is made once
inpath-refs:
	@mkdir -p $(INPATH_OUT)
	@flock $(INPATH_OUT)/ref.lock $(MAKE) -s --no-print-directory $(INPATH_REFS)

# the scenarios spend most of their time in the model's fast-path C++, so
# that part is compiled at -O1, as for the decoder bench, and the rest
# without optimization
INPATH_COV := --coverage-line --coverage-user -MAKEFLAGS OPT_FAST=-O1

$(INPATH_OUT)/obj/Vtb_inpath: $(INPATH_RTL) $(INPATH_CHK) $(INPATH_DIR)/tb_inpath.sv
	mkdir -p $(INPATH_OUT)
	verilator $(INPATH_VFLAGS) $(INPATH_COV) --Mdir $(INPATH_OUT)/obj $(INPATH_RTL) $(INPATH_CHK) \
	  $(INPATH_DIR)/tb_inpath.sv > $(INPATH_OUT)/verilate.log 2>&1 \
	  || (cat $(INPATH_OUT)/verilate.log; exit 1)

# the runs go side by side, INPATH_JOBS at a time
INPATH_JOBS ?= $(shell nproc)

test-inpath: $(INPATH_OUT)/obj/Vtb_inpath inpath-refs
	@INPATH_JOBS=$(INPATH_JOBS) $(INPATH_DIR)/run.sh $< $(INPATH_OUT) $(INPATH_REF) $(INPATH_RUNS) $(INPATH_KNOWN_RUNS)

# both units alone, Verilator and slang; they have no build parameters
lint-inpath:
	verilator --lint-only -Wall $(INPATH_DIR)/inpath_lint.vlt $(INPATH_RTL) --top-module mgz_demap
	verilator --lint-only -Wall $(INPATH_DIR)/inpath_lint.vlt $(INPATH_RTL) --top-module mgz_bitdi
	slang --quiet $(INPATH_RTL) $(INPATH_CHK) --top mgz_demap --top mgz_bitdi
