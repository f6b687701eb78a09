// cycles allowed for a case: copy, fill and read-out of every cell with room
// for the random gaps
function automatic longint case_limit();
  return 8 * case_cells() + 100_000;
endfunction

// cycles a test waits for its set-up step, far more than the copy, write and
// fill of its TI blocks take
localparam longint SETUP_CYCLES = 300_000;

// full-rate settings: TI blocks waiting, pool room and ready held high
task automatic full_rate_knobs();
  ready_pct = 100;
  lane_take_pct = 100;
  lane_lock_max = 1;
  lane_return_pct = 0;
  reserve_pct = 100;
  copy_gap_pct = 0;
  take_gap_max = 0;
  u_lpddr.set_stalls(0, 0, 0, 0, 0);
endtask

// LPDDR bytes a cell of the model, by tile height
task automatic report_bytes_per_cell();
  foreach (blocks[i]) begin
    if (blocks[i].err == ERR_NONE && blocks[i].cells.size() > 0)
      $display(
          "  TI block %0d: B %0d, %.4f bytes written and %.4f read a cell, model %.4f and %.4f",
          i,
          blocks[i].tile,
          real'(blocks[i].bytes_written) / blocks[i].cells.size(),
          real'(blocks[i].bytes_read) / blocks[i].cells.size(),
          real'(blocks[i].written) / blocks[i].cells.size(),
          real'(blocks[i].read) / blocks[i].cells.size()
      );
  end
  $display("  LPDDR counted %0d bytes written and %0d read", u_lpddr.bytes_written,
           u_lpddr.bytes_read);
endtask

// every admitted FEC block left one cell a cycle; returns cells a cycle over
// the first count FEC blocks
function automatic real check_rate(int count);
  longint window;
  longint cells;
  if (fec_first_cycle.size() < count || fec_last_cycle.size() < count) begin
    error($sformatf(
          "only %0d FEC blocks read out, %0d needed for the rate", fec_last_cycle.size(), count));
    return 0.0;
  end
  cells = 0;
  for (int i = 0; i < count; i++) begin
    if (fec_last_cycle[i] - fec_first_cycle[i] + 1 != fec_cells[i])
      error($sformatf(
            "FEC block %0d: %0d cells in %0d cycles with ready held high",
            i,
            fec_cells[i],
            fec_last_cycle[i] - fec_first_cycle[i] + 1
            ));
    cells += fec_cells[i];
  end
  window = fec_last_cycle[count-1] - fec_first_cycle[0] + 1;
  return real'(cells) / real'(window);
endfunction

// one TI block of one short FEC block, the least that passes every stage
task automatic test_single();
  begin_test("single", "single");
  run_case(case_limit(), 1'b1);
  end_test();
endtask

task automatic test_t2_sizes();
  begin_test("t2_sizes", "t2_sizes");
  run_case(case_limit(), 1'b1);
  report_bytes_per_cell();
  end_test();
endtask

task automatic test_nfec_edges();
  begin_test("nfec_edges", "nfec_edges");
  run_case(case_limit(), 1'b1);
  end_test();
endtask

task automatic test_nc_cols1();
  begin_test("nc_cols1", "nc_cols1");
  lane_lock_max = 2;
  run_case(case_limit(), 1'b1);
  report_bytes_per_cell();
  end_test();
endtask

task automatic test_nc_cols5();
  begin_test("nc_cols5", "nc_cols5");
  lane_lock_max = 2;
  run_case(case_limit(), 1'b1);
  report_bytes_per_cell();
  end_test();
endtask

task automatic test_nr_odd();
  begin_test("nr_odd", "nr_odd");
  run_case(case_limit(), 1'b1);
  end_test();
endtask

// the smallest TI buffer takes short 256-QAM N_FEC 275, one burst less refuses it
task automatic test_min_buffer();
  begin_test("min_buffer", "min_buffer");
  if (blocks.size() != 2 || blocks[0].err != ERR_NONE || blocks[1].err != ERR_TABLE ||
      blocks[0].written != 64'd2245632 || blocks[1].frames != 275)
    error("vectors do not hold the minimum TI buffer and its refusal");
  lane_lock_max = 2;
  run_case(case_limit(), 1'b1);
  report_bytes_per_cell();
  end_test();
endtask

task automatic test_cols1_stream();
  real rate;
  begin_test("cols1_stream", "cols1_stream");
  full_rate_knobs();
  run_case(case_limit(), 1'b1);
  rate = check_rate(blocks.size());
  $display("  COLS 1, N_FEC 1: %.3f cells a cycle over %0d TI blocks", rate, blocks.size());
  end_test();
endtask

task automatic test_refusals();
  begin_test("refusals", "refusals");
  run_case(case_limit(), 1'b1);
  end_test();
endtask

// a refused TI block's error frames wait for the FEC block ahead of them in
// their stream, which is still being filled
task automatic test_refusal_behind_fill();
  begin_test("refusal_behind_fill", "refusal_behind_fill");
  run_case(case_limit(), 1'b1);
  end_test();
endtask

// waits for a condition on the unit's offer, up to limit cycles
task automatic wait_offer_of(int stream, longint limit, string what);
  longint start;
  start = longint'(cycle);
  while (!(tdi_cellin_offer_valid && int'(tdi_cellin_offer.stream) == stream) &&
         longint'(cycle) - start < limit)
    @(negedge clk);
  if (!(tdi_cellin_offer_valid && int'(tdi_cellin_offer.stream) == stream))
    error($sformatf("no offer of stream %0d %0s", stream, what));
endtask

// stream A fills both FEC buffers while the lane leaves it alone; then A
// loses its pool room and B gains it, which must withdraw A's offer and drop
// the FEC block after it
task automatic withdraw_case(string name, bit while_filling);
  int a;
  int b;
  longint per_fec;
  longint start;
  begin_test(name, name);
  a = blocks[0].stream;
  b = blocks[1].stream;
  per_fec = blocks[0].read / blocks[0].n_fec;
  room[a] = 1'b1;
  room[b] = 1'b0;
  lane_hold[a] = 1'b1;
  lane_return_pct = 0;
  queue_blocks();
  wait_offer_of(a, SETUP_CYCLES, "before the withdrawal");
  if (while_filling) repeat (200) @(negedge clk);
  else repeat (4000) @(negedge clk);
  if (while_filling && u_lpddr.bytes_read >= 2 * per_fec)
    error($sformatf("FEC block 1 of stream %0d already read when its room went", a));
  if (!while_filling && u_lpddr.bytes_read < 2 * per_fec)
    error($sformatf("FEC block 1 of stream %0d not yet read when its room went", a));
  room[a] = 1'b0;
  room[b] = 1'b1;
  lane_hold[a] = 1'b0;
  start = longint'(cycle);
  while (withdrawals[a] == 0 && longint'(cycle) - start < 20000) @(negedge clk);
  if (withdrawals[a] == 0) error($sformatf("offer of stream %0d not withdrawn", a));
  else
    $display(
        "  withdrawn at cycle %0d with %0d bytes read, %0d per FEC block of stream %0d",
        withdraw_cycle,
        withdraw_bytes_read,
        per_fec,
        a
    );
  if (while_filling && withdraw_bytes_read >= 2 * per_fec)
    error("the withdrawal came after the other buffer had filled");
  start = longint'(cycle);
  while (!blocks[1].ended && longint'(cycle) - start < SETUP_CYCLES) @(negedge clk);
  room[a] = 1'b1;
  wait_done(case_limit());
  end_checks(1'b0);
  end_test();
endtask

task automatic test_ddr_read_error();
  begin_test("ddr_read_error", "ddr_read_error");
  run_case(case_limit(), 1'b0);
  end_test();
endtask

task automatic test_ddr_write_error();
  begin_test("ddr_write_error", "ddr_write_error");
  run_case(case_limit(), 1'b0);
  end_test();
endtask

task automatic test_copy_error();
  begin_test("copy_error", "copy_error");
  reserve_pct = 100;
  read_latency_min = 60;
  run_case(case_limit(), 1'b0);
  end_test();
endtask

// each LPDDR channel in turn makes no progress for thousands of cycles
task automatic test_lpddr_hold();
  begin_test("lpddr_hold", "lpddr_hold");
  queue_blocks();
  fork
    begin
      repeat (3000) @(negedge clk);
      u_lpddr.hold_aw = 1'b1;
      repeat (4000) @(negedge clk);
      u_lpddr.hold_aw = 1'b0;
      u_lpddr.hold_w  = 1'b1;
      repeat (4000) @(negedge clk);
      u_lpddr.hold_w = 1'b0;
      u_lpddr.hold_b = 1'b1;
      repeat (4000) @(negedge clk);
      u_lpddr.hold_b = 1'b0;
      while (u_lpddr.bytes_read == 0) @(negedge clk);
      u_lpddr.hold_ar = 1'b1;
      repeat (4000) @(negedge clk);
      u_lpddr.hold_ar = 1'b0;
      repeat (500) @(negedge clk);
      u_lpddr.hold_r = 1'b1;
      repeat (4000) @(negedge clk);
      u_lpddr.hold_r = 1'b0;
    end
  join_none
  wait_done(case_limit());
  end_checks(1'b1);
  end_test();
endtask

// a lone stream at full rate over 40 FEC blocks
task automatic lone_rate_case(string name);
  real rate;
  begin_test(name, name);
  full_rate_knobs();
  run_case(case_limit(), 1'b1);
  rate = check_rate(40);
  $display("  lone stream: %.3f cells a cycle over 40 FEC blocks of %0d cells", rate,
           blocks[0].n_cells);
  if (rate < 0.8) error($sformatf("%.3f cells a cycle, below 0.8", rate));
  end_test();
endtask

task automatic test_mixed();
  begin_test("mixed", "mixed");
  room_flip_per_mille = 2;
  lane_unroomed_take_pct = 20;
  lane_return_pct = 10;
  lane_lock_max = 6;
  ready_pct = 70;
  u_lpddr.set_stalls(20, 20, 20, 20, 20);
  u_lpddr.set_refresh(3000, 60);
  run_case(case_limit(), 1'b0);
  $display("  %0d FEC blocks admitted, %0d dropped, %0d returned", admitted_count, dropped_count,
           returned_count);
  end_test();
endtask

// a reset while the first TI block is written or its first FEC block fills,
// then the second TI block taken in the first cycle after the reset
task automatic reset_case(string name, bit during_fill);
  longint start;
  begin_test(name, "reset");
  take_q.push_back(blocks[0]);
  start = longint'(cycle);
  if (during_fill) begin
    while (u_lpddr.bytes_read == 0 && longint'(cycle) - start < SETUP_CYCLES) @(negedge clk);
    if (u_lpddr.bytes_read == 0) error("no fill started");
  end else begin
    while (blocks[0].reserved < blocks[0].beats / 2 && longint'(cycle) - start < SETUP_CYCLES)
    @(negedge clk);
    if (blocks[0].reserved < blocks[0].beats / 2) error("the copy did not start");
  end
  @(negedge clk);
  take_at_release = 1'b1;
  take_q.push_back(blocks[1]);
  reset_req = 1'b1;
  repeat (3) @(negedge clk);
  u_lpddr.clear_counters();
  reset_req = 1'b0;
  wait_done(case_limit());
  end_checks(1'b1);
  if (!blocks[1].ended) error("TI block after the reset did not end");
  end_test();
endtask

// copies that end early with copy_last and no error beat: one beat short in
// the last band for 1,350, 2,025, 6,075 (N_FEC 3) and 2,700 (N_FEC 2) cells,
// short by the whole last band, and ending before the last band
string short_copies[] = '{
    "copy_short_1350",
    "copy_short_2025",
    "copy_short_6075",
    "copy_short_2700",
    "copy_short_band",
    "copy_short_early"
};

// COLS values that refuse a TI block of 5,400 cells
int refused_cols[] = '{9, 10, 12, 15, 0, 11, 13, 14};

initial begin
  string only;
  string vectors;
  regs_tdi_cfg = '0;
  regs_tdi_gen = '0;
  regs_tdi_gen_valid = '0;
  take_desc = '0;
  cellin_tdi_copy_beats = '0;
  cellin_tdi_copy_data = '0;
  cellin_tdi_offer_outcome = TDI_ADMIT;
  if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
  if ($value$plusargs("vectors=%s", vectors)) vector_dir = vectors;
  if (!$value$plusargs("only=%s", only)) only = "";
  verbose = $test$plusargs("verbose");
  void'($value$plusargs("progress=%d", progress_every));
  repeat (4) @(negedge clk);
  if (only == "" || only == "single") test_single();
  if (only == "" || only == "t2_sizes") test_t2_sizes();
  if (only == "" || only == "nfec_edges") test_nfec_edges();
  if (only == "" || only == "nc_cols1") test_nc_cols1();
  if (only == "" || only == "nc_cols5") test_nc_cols5();
  if (only == "" || only == "nr_odd") test_nr_odd();
  if (only == "" || only == "min_buffer") test_min_buffer();
  if (only == "" || only == "cols1_stream") test_cols1_stream();
  if (only == "" || only == "refusals") test_refusals();
  if (only == "" || only == "refusal_behind_fill") test_refusal_behind_fill();
  if (only == "" || only == "withdraw_holds") withdraw_case("withdraw_holds", 1'b0);
  if (only == "" || only == "withdraw_fills") withdraw_case("withdraw_fills", 1'b1);
  if (only == "" || only == "ddr_read_error") test_ddr_read_error();
  if (only == "" || only == "ddr_write_error") test_ddr_write_error();
  if (only == "" || only == "copy_error") test_copy_error();
  if (only == "" || only == "lpddr_hold") test_lpddr_hold();
  if (only == "" || only == "lone_rate_normal") lone_rate_case("lone_rate_normal");
  if (only == "" || only == "lone_rate_short") lone_rate_case("lone_rate_short");
  if (only == "" || only == "mixed") test_mixed();
  if (only == "" || only == "reset_write") reset_case("reset_write", 1'b0);
  if (only == "" || only == "reset_fill") reset_case("reset_fill", 1'b1);
  if (only == "" || only == "bits_other") test_bits_other();
  if (only == "" || only == "write_error_last") test_write_error_last();
  for (int delay = 0; delay < 3; delay++) begin
    if (only == "" || only == $sformatf("withdraw_setup_%0d", delay)) withdraw_setup_case(delay);
  end
  foreach (short_copies[i]) begin
    if (only == "" || only == short_copies[i]) short_copy_case(short_copies[i]);
  end
  if (only == "" || only == "copy_short_then_whole") test_copy_short_then_whole();
  if (only == "" || only == "release_cycle") test_release_cycle();
  foreach (refused_cols[i]) begin
    if (only == "" || only == $sformatf("cols_refused_%0d", refused_cols[i]))
      cols_refused_case(refused_cols[i]);
  end
  $display("%0d passed, %0d failed", passed, failed);
  $finish;
end

// cover points of the unit's test plan
covergroup tdi_tile_cg with function sample (logic [TDI_TILE_W-1:0] tile);
  cp_tdi_tile: coverpoint tile {bins b16 = {16}; bins b8 = {8}; bins b4 = {4};}
endgroup

covergroup tdi_refusal_cg with function sample (logic [3:0] code);
  cp_tdi_refusal: coverpoint code {
    bins code_invalid = {ERR_CODE_INVALID};
    bins table_check = {ERR_TABLE};
    bins cell_count = {ERR_CELL_COUNT};
  }
endgroup

covergroup tdi_error_cg with function sample (logic [3:0] code);
  cp_tdi_error: coverpoint code {
    bins code_invalid = {ERR_CODE_INVALID};
    bins table_check = {ERR_TABLE};
    bins cell_count = {ERR_CELL_COUNT};
    bins cell_read = {ERR_CELL_READ};
    bins ddr_write = {ERR_DDR_WRITE};
    bins ddr_read = {ERR_DDR_READ};
  }
endgroup

tdi_tile_cg tdi_tile_cover = new();
tdi_refusal_cg tdi_refusal_cover = new();
tdi_error_cg tdi_error_cover = new();

// a TI block's record as the take leaves it, and the error events
always @(posedge clk) begin
  if (rst_n && dut.take_blocks_valid) begin
    if (dut.take_blocks_block.err == ERR_NONE)
      tdi_tile_cover.sample(dut.take_blocks_block.shape.tile);
    else tdi_refusal_cover.sample(4'(dut.take_blocks_block.err));
  end
  if (rst_n && tdi_regs_evt.err_valid) tdi_error_cover.sample(4'(tdi_regs_evt.err));
end

// the other FEC buffer still filling or already full at a withdrawal
c_tdi_withdraw_filling :
cover property (@(posedge clk) rst_n && dut.u_mgz_tdi_chk.u_order.withdrawn &&
                (dut.u_mgz_tdi_chk.u_order.open_q != '0));
c_tdi_withdraw_full :
cover property (@(posedge clk) rst_n && dut.u_mgz_tdi_chk.u_order.withdrawn &&
                (dut.u_mgz_tdi_chk.u_order.full_q == '1));

// a withdrawal that drops a fill still being set up
c_tdi_withdraw_in_setup :
cover property (@(posedge clk) rst_n && dut.u_fill.setup_drop && !dut.u_fill.setup_dropped_q);

// an address held back because the read-out's skid buffer is full
c_tdi_skid_full :
cover property (@(posedge clk) rst_n && dut.u_readout.addr_valid && !dut.u_readout.issue);

// BITS of 3, 5, 9 and 10, and 12 in a normal frame, which no other case takes;
// the two normal frames of 3 and 5 are refused for a count one off N_cells
task automatic test_bits_other();
  begin_test("bits_other", "bits_other");
  run_case(case_limit(), 1'b1);
  end_test();
endtask

// an error response on the last write burst of a TI block, which arrives
// after every other burst of the block has been sent
task automatic test_write_error_last();
  begin_test("write_error_last", "write_error_last");
  run_case(case_limit(), 1'b0);
  end_test();
endtask

// as withdraw_holds, but the lane leaves an offer of stream A that comes
// while it reads out the FEC block before, and A loses its room delay cycles
// after the fill of the buffer that read-out frees is handed over, so that
// the withdrawal drops a fill still being set up
task automatic withdraw_setup_case(int delay);
  int a;
  int b;
  longint start;
  begin_test($sformatf("withdraw_setup_%0d", delay), "withdraw_holds");
  a = blocks[0].stream;
  b = blocks[1].stream;
  room[a] = 1'b1;
  room[b] = 1'b0;
  lane_return_pct = 0;
  queue_blocks();
  start = longint'(cycle);
  while (!(tdi_cellin_offer_valid && int'(tdi_cellin_offer.stream) == a && !locked &&
           cell_q.size() > 0) && longint'(cycle) - start < case_limit())
    @(negedge clk);
  lane_hold[a] = 1'b1;
  while (!dut.u_fill.job_take && longint'(cycle) - start < case_limit()) @(negedge clk);
  if (!dut.u_fill.job_take || !tdi_cellin_offer_valid)
    error("no fill handed over while an offer of stream A was open");
  repeat (delay) @(negedge clk);
  room[a] = 1'b0;
  room[b] = 1'b1;
  start   = longint'(cycle);
  while (withdrawals[a] == 0 && longint'(cycle) - start < 20000) @(negedge clk);
  if (withdrawals[a] == 0) error($sformatf("offer of stream %0d not withdrawn", a));
  lane_hold[a] = 1'b0;
  start = longint'(cycle);
  while (!blocks[1].ended && longint'(cycle) - start < case_limit()) @(negedge clk);
  room[a] = 1'b1;
  wait_done(case_limit());
  end_checks(1'b0);
  end_test();
endtask


// a lone short copy
task automatic short_copy_case(string name);
  begin_test(name, name);
  if (blocks.size() != 1 || blocks[0].inject != INJECT_SHORT_COPY ||
      blocks[0].reserve_limit >= blocks[0].beats)
    error("vectors do not hold one short copy");
  run_case(case_limit(), 1'b1);
  end_test();
endtask

// the TI blocks after a short copy on the same stream are served as usual
task automatic test_copy_short_then_whole();
  begin_test("copy_short_then_whole", "copy_short_then_whole");
  if (blocks.size() != 3 || blocks[0].inject != INJECT_SHORT_COPY || blocks[1].inject != 0 ||
      blocks[1].stream != blocks[0].stream)
    error("vectors do not hold a short copy and whole ones on its stream");
  run_case(case_limit(), 1'b1);
  if (admitted_count != 3) error($sformatf("%0d FEC blocks admitted, expected 3", admitted_count));
  end_test();
endtask

// COLS 0 and above 8 refuse a TI block of 5,400 cells with TABLE, also where
// COLS divides it; two such takes hold both entries of the stream, and a
// COLS 8 TI block is taken after them

task automatic cols_refused_case(int cols);
  ti_blk refused[$];
  ti_blk accepted;
  int stream;
  longint start;
  begin_test($sformatf("cols_refused_%0d", cols), "cols_refused");
  held_both_checks = 0;
  foreach (blocks[i]) begin
    if (blocks[i].err == ERR_TABLE && int'(blocks[i].cfg.cols) == cols)
      refused.push_back(blocks[i]);
    if (blocks[i].err == ERR_NONE) accepted = blocks[i];
  end
  if (refused.size() != 2 || accepted == null || refused[0].frames != 2) begin
    error($sformatf("vectors do not hold two TABLE refusals of COLS %0d and a TI block taken", cols
          ));
  end else begin
    stream = refused[0].stream;
    lane_hold[stream] = 1'b1;
    take_q.push_back(refused[0]);
    take_q.push_back(refused[1]);
    start = longint'(cycle);
    while (!refused[1].answered && longint'(cycle) - start < SETUP_CYCLES) @(negedge clk);
    repeat (4) @(negedge clk);
    if (tdi_cellin_ti_free[stream])
      error($sformatf("stream %0d: entry shown free while two refused TI blocks hold both", stream
            ));
    lane_hold[stream] = 1'b0;
    wait_done(SETUP_CYCLES);
    if (u_lpddr.bursts_written != 0 || u_lpddr.bursts_read != 0)
      error($sformatf(
            "%0d write and %0d read bursts for refused TI blocks",
            u_lpddr.bursts_written,
            u_lpddr.bursts_read
            ));
    if (held_both_checks == 0) error("no refused TI block left while both entries were held");
    take_q.push_back(accepted);
    wait_done(case_limit());
  end
  end_checks(1'b1);
  end_test();
endtask

// bank take, error events, N_cells of error frames, bank release, block event
// and free entry in the cycles that doc/tdi.rst gives them
task automatic test_release_cycle();
  begin_test("release_cycle", "refusals");
  release_exact = 1'b1;
  run_case(case_limit(), 1'b1);
  end_test();
endtask
