module tb_inpath;
  import mgz_pkg::*;

  localparam int unsigned MAX_BEATS = 1 << 20;
  localparam int unsigned KEY_W = SUBSLOT_W + GROUP_W + CHUNK_W;
  localparam int unsigned DATA_W = CHUNK_LANES * LLR_W;

  // an expected demapper beat; a beat marked payload_free is checked for its
  // lane, kind and last flag only
  typedef struct packed {
    logic payload_free;
    mgz_llr_beat_t beat;
  } expected_llr_t;

  logic clk;
  logic rst_n;
  logic cellin_demap_valid;
  mgz_cell_beat_t cellin_demap_beat;
  logic demap_cellin_cell_room;
  logic demap_cellin_gap_room;
  logic beat_taken;
  logic demap_bitdi_valid;
  mgz_llr_beat_t demap_bitdi_beat;
  logic bitdi_demap_ready;
  logic bitdi_pool_valid;
  mgz_chunk_t bitdi_pool_chunk;
  logic pool_bitdi_ready;
  logic bitdi_seq_ft_hold;
  mgz_err_t bitdi_regs_err;

  mgz_demap u_demap (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .cellin_demap_valid    (cellin_demap_valid),
      .cellin_demap_beat     (cellin_demap_beat),
      .demap_cellin_cell_room(demap_cellin_cell_room),
      .demap_cellin_gap_room (demap_cellin_gap_room),
      .demap_bitdi_valid     (demap_bitdi_valid),
      .demap_bitdi_beat      (demap_bitdi_beat),
      .bitdi_demap_ready     (bitdi_demap_ready)
  );

  mgz_bitdi u_bitdi (
      .clk              (clk),
      .rst_n            (rst_n),
      .demap_bitdi_valid(demap_bitdi_valid),
      .demap_bitdi_beat (demap_bitdi_beat),
      .bitdi_demap_ready(bitdi_demap_ready),
      .bitdi_pool_valid (bitdi_pool_valid),
      .bitdi_pool_chunk (bitdi_pool_chunk),
      .pool_bitdi_ready (pool_bitdi_ready),
      .bitdi_seq_ft_hold(bitdi_seq_ft_hold),
      .bitdi_regs_err   (bitdi_regs_err)
  );

  // the reset falls at time 1, before the first rising edge, as at the top level
  initial clk = 1'b0;
  always #2 clk = !clk;

  // vectors
  string vector_dir;
  int gap_percent;
  int ready_percent;
  int hold_every;
  int no_stall;
  int seed;
  int idle_cycles;
  int close_hold;
  int expect_stall;
  int errors;
  bit final_checks;
  longint cycle;

  mgz_cell_beat_t beats[$];
  int gap_before[int];
  expected_llr_t expected_llrs[2][$];
  mgz_lane_e lane_order[$];
  logic [DATA_W-1:0] expected_chunk[logic [KEY_W-1:0]];
  int seen_chunk[logic [KEY_W-1:0]];
  int expected_end_kind[int];
  int expected_end_code[int];
  int expected_end_count[int];
  int received_count[int];
  int ended_short[int];
  int ends_open;
  int expected_table_errors;
  int table_errors;
  int stalled_cells;
  int llr_beats_checked;
  int chunks_checked;

  // a reset in mid-traffic: the driver stops at beat reset_beat, the reset
  // cuts the frames in flight, and the beats after it start new frames
  int reset_beat;
  int reset_llrs[2];
  int popped_llrs[2];
  int drive_limit;
  logic drive_enable;
  bit reset_done;

  task automatic fail(string message);
    errors++;
    // the checks at the end always print, after any number of beat errors
    if (errors <= 20 || final_checks) begin
      $display("ERROR cycle %0d: %s", cycle, message);
    end
  endtask

  task automatic load_vectors();
    int fd;
    int code;
    string line;
    logic [175:0] value;
    fd = $fopen({vector_dir, "/beats.hex"}, "r");
    if (fd == 0) $fatal(1, "missing beats.hex");
    while ($fgets(
        line, fd
    ) > 0) begin
      if (line.substr(0, 1) == "//") continue;
      code = $sscanf(line, "%h", value);
      if (code == 1) beats.push_back(mgz_cell_beat_t'(value[$bits(mgz_cell_beat_t)-1:0]));
    end
    $fclose(fd);
    fd = $fopen({vector_dir, "/llrs.hex"}, "r");
    if (fd == 0) $fatal(1, "missing llrs.hex");
    while ($fgets(
        line, fd
    ) > 0) begin
      expected_llr_t entry;
      if (line.substr(0, 1) == "//") continue;
      code = $sscanf(line, "%h", value);
      if (code != 1) continue;
      entry = expected_llr_t'(value[$bits(expected_llr_t)-1:0]);
      expected_llrs[entry.beat.lane].push_back(entry);
    end
    $fclose(fd);
    fd = $fopen({vector_dir, "/chunks.hex"}, "r");
    if (fd == 0) $fatal(1, "missing chunks.hex");
    while ($fgets(
        line, fd
    ) > 0) begin
      if (line.substr(0, 1) == "//") continue;
      code = $sscanf(line, "%h", value);
      if (code == 1) expected_chunk[value[KEY_W+DATA_W-1:DATA_W]] = value[DATA_W-1:0];
    end
    $fclose(fd);
    fd = $fopen({vector_dir, "/ends.hex"}, "r");
    if (fd == 0) $fatal(1, "missing ends.hex");
    begin
      logic [31:0] rows[$];
      while ($fgets(
          line, fd
      ) > 0) begin
        if (line.substr(0, 1) == "//") continue;
        code = $sscanf(line, "%h", value);
        if (code == 1) rows.push_back(value[31:0]);
      end
      expected_table_errors = int'(rows.pop_back());
      ends_open = 0;
      foreach (rows[r]) begin
        int subslot;
        subslot = int'(rows[r][28:24]);
        expected_end_code[subslot] = int'(rows[r][23:20]);
        expected_end_kind[subslot] = int'(rows[r][17:16]);
        expected_end_count[subslot] = int'(rows[r][15:0]);
        received_count[subslot] = 0;
        // kind 0 marks a frame that the reset cuts, which has no end
        if (rows[r][17:16] != 2'd0) ends_open++;
      end
    end
    $fclose(fd);
    // idle cycles that the driver keeps before chosen beats
    fd = $fopen({vector_dir, "/gaps.hex"}, "r");
    if (fd != 0) begin
      while ($fgets(
          line, fd
      ) > 0) begin
        logic [31:0] index;
        logic [31:0] idle;
        if (line.substr(0, 1) == "//") continue;
        code = $sscanf(line, "%h %h", index, idle);
        if (code == 2) gap_before[int'(index)] = int'(idle);
      end
      $fclose(fd);
    end
    reset_beat = -1;
    fd = $fopen({vector_dir, "/reset.hex"}, "r");
    if (fd != 0) begin
      logic [31:0] words[3];
      int count;
      count = 0;
      while ($fgets(
          line, fd
      ) > 0 && count < 3) begin
        if (line.substr(0, 1) == "//") continue;
        code = $sscanf(line, "%h", value);
        if (code == 1) begin
          words[count] = value[31:0];
          count++;
        end
      end
      $fclose(fd);
      if (count != 3) $fatal(1, "reset.hex needs three words");
      reset_beat = int'(words[0]);
      reset_llrs[0] = int'(words[1]);
      reset_llrs[1] = int'(words[2]);
    end
  endtask

  // mid-traffic reset: asserted between edges, released on an edge as the
  // reset synchronizer does, with the next beat offered in the first cycle
  task automatic reset_in_traffic();
    wait (beat_index == reset_beat);
    repeat ($urandom_range(12)) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b0;
    drive_enable = 1'b0;
    for (int l = 0; l < 2; l++) begin
      for (int n = popped_llrs[l]; n < reset_llrs[l]; n++) begin
        void'(expected_llrs[l].pop_front());
      end
    end
    foreach (expected_end_kind[subslot]) begin
      if (expected_end_kind[subslot] == 0) expected_end_kind[subslot] = -2;
    end
    lane_order.delete();
    repeat (4) @(posedge clk);
    @(negedge clk);
    drive_limit  = beats.size();
    drive_enable = 1'b1;
    @(posedge clk);
    rst_n <= 1'b1;
    reset_done = 1'b1;
  endtask

  // the cell input's rule: a header or table beat goes on the gap flag, any
  // other beat on the cell flag
  assign beat_taken = cellin_demap_valid && ((cellin_demap_beat.kind == BEAT_HDR
      || cellin_demap_beat.kind == BEAT_TBL) ? demap_cellin_gap_room : demap_cellin_cell_room);

  // cell input driver with random gaps, and fixed gaps before chosen beats
  int beat_index;
  int gap_left;
  int gap_done;

  always @(posedge clk) begin
    if (!drive_enable) begin
      cellin_demap_valid <= 1'b0;
    end else begin
      if (rst_n && cellin_demap_valid && !beat_taken && cellin_demap_beat.kind == BEAT_CELL) begin
        stalled_cells++;
      end
      if (!cellin_demap_valid || beat_taken || !rst_n) begin
        if (beat_index < drive_limit && gap_before.exists(
                beat_index
            ) && gap_done != beat_index + 1) begin
          if (gap_left == 0) begin
            gap_left <= gap_before[beat_index];
          end else if (gap_left == 1) begin
            gap_done <= beat_index + 1;
            gap_left <= 0;
          end else begin
            gap_left <= gap_left - 1;
          end
          cellin_demap_valid <= 1'b0;
          cellin_demap_beat  <= 'x;
        end else if (beat_index < drive_limit && $urandom_range(99) >= gap_percent) begin
          cellin_demap_valid <= 1'b1;
          cellin_demap_beat <= beats[beat_index];
          beat_index <= beat_index + 1;
        end else begin
          cellin_demap_valid <= 1'b0;
          cellin_demap_beat  <= 'x;
        end
      end
    end
  end

  // stall causes inside the bit deinterleaver, reported for diagnosis
  int stall_queue;
  int stall_hazard;
  int stall_close;
  int stall_close_lane[2];
  int stall_column;
  int stall_header;
  int stall_setup;

  always @(posedge clk) begin
    if (rst_n && u_bitdi.in_valid_s0) begin
      if (!u_bitdi.queue_room) stall_queue++;
      if (u_bitdi.hazard_s0) stall_hazard++;
      if (u_bitdi.colrow_stall != '0) stall_column++;
      // an abort that the spare closer takes is no stall
      if (u_bitdi.closes_s0 && u_bitdi.closer_pending[u_bitdi.lane_s0]
          && !(u_bitdi.in_beat_s0.kind == LBEAT_ABORT && u_bitdi.closer_spare[u_bitdi.lane_s0])) begin
        stall_close++;
        stall_close_lane[u_bitdi.lane_s0]++;
      end
      if (u_bitdi.in_beat_s0.kind == LBEAT_HDR && u_bitdi.colrow_cells_pending[u_bitdi.lane_s0]) begin
        stall_header++;
      end
      if (u_bitdi.closes_s0 && u_bitdi.column_row_s0 && u_bitdi.colrow_setup_busy[u_bitdi.lane_s0]) begin
        stall_setup++;
      end
    end
  end

  function automatic int max_of(int a, int b);
    return a > b ? a : b;
  endfunction

  // a frame closed while some of its own parity words still wait to land,
  // and the most parity words that ever waited in one stream's queue
  int own_at_close;
  int wait_peak;
  int drain_before_parity;

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_bitdi.g_colrow[0].u_parity.drain_end && u_bitdi.g_colrow[0].u_parity.behind_q
          && u_bitdi.g_colrow[0].u_parity.begun == '0) begin
        drain_before_parity++;
      end
      if (u_bitdi.g_colrow[1].u_parity.drain_end && u_bitdi.g_colrow[1].u_parity.behind_q
          && u_bitdi.g_colrow[1].u_parity.begun == '0) begin
        drain_before_parity++;
      end
      wait_peak = max_of(wait_peak, int'(u_bitdi.g_colrow[0].u_parity.u_first.wait_count_q));
      wait_peak = max_of(wait_peak, int'(u_bitdi.g_colrow[0].u_parity.u_second.wait_count_q));
      wait_peak = max_of(wait_peak, int'(u_bitdi.g_colrow[1].u_parity.u_first.wait_count_q));
      wait_peak = max_of(wait_peak, int'(u_bitdi.g_colrow[1].u_parity.u_second.wait_count_q));
      if (u_bitdi.g_colrow[0].u_parity.frame_closed
          && (u_bitdi.g_colrow[0].u_parity.u_first.wait_count_q != 0
          || u_bitdi.g_colrow[0].u_parity.u_second.wait_count_q != 0)) begin
        own_at_close++;
      end
      if (u_bitdi.g_colrow[1].u_parity.frame_closed
          && (u_bitdi.g_colrow[1].u_parity.u_first.wait_count_q != 0
          || u_bitdi.g_colrow[1].u_parity.u_second.wait_count_q != 0)) begin
        own_at_close++;
      end
    end
  end

  // a close's part word flushed in the cycle that the next frame starts
  int flush_at_start;

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_bitdi.g_colrow[0].u_parity.u_first.clear && u_bitdi.g_colrow[0].u_parity.u_first.flush
          && u_bitdi.g_colrow[0].u_parity.u_first.stage_q.valid) begin
        flush_at_start++;
      end
      if (u_bitdi.g_colrow[1].u_parity.u_first.clear && u_bitdi.g_colrow[1].u_parity.u_first.flush
          && u_bitdi.g_colrow[1].u_parity.u_first.stage_q.valid) begin
        flush_at_start++;
      end
    end
  end

  // pool ready: random, with long holds that model decoder first-touch reads
  int hold_left;

  always @(posedge clk) begin
    if (!rst_n) begin
      pool_bitdi_ready <= 1'b0;
      hold_left <= 0;
    end else if (close_hold > 0 && u_bitdi.closed_pulse != '0) begin
      pool_bitdi_ready <= 1'b0;
      hold_left <= close_hold;
    end else if (hold_left > 0) begin
      pool_bitdi_ready <= 1'b0;
      hold_left <= hold_left - 1;
    end else if (hold_every > 0 && $urandom_range(hold_every - 1) == 0) begin
      pool_bitdi_ready <= 1'b0;
      hold_left <= $urandom_range(400, 50);
    end else begin
      pool_bitdi_ready <= $urandom_range(99) < ready_percent;
    end
  end

  // demapper input order, kept to check that the lanes leave in it
  always @(posedge clk) begin
    if (rst_n && beat_taken) begin
      lane_order.push_back(cellin_demap_beat.lane);
    end
  end

  // demapper output check
  always @(posedge clk) begin
    if (rst_n && demap_bitdi_valid && bitdi_demap_ready) begin
      expected_llr_t want;
      mgz_llr_beat_t got;
      got = demap_bitdi_beat;
      if (lane_order.size() == 0) begin
        fail($sformatf("lane %0d demapper beat with no beat in the demapper", got.lane));
      end else if (lane_order.pop_front() != got.lane) begin
        fail($sformatf("lane %0d demapper beat out of the input order", got.lane));
      end
      if (expected_llrs[got.lane].size() == 0) begin
        fail("unexpected demapper beat");
      end else begin
        want = expected_llrs[got.lane].pop_front();
        if (want.payload_free) begin
          if (got.lane !== want.beat.lane || got.kind !== want.beat.kind || got.last !== want.beat.last) begin
            fail($sformatf(
                 "lane %0d demapper beat %0d kind %0d last %0d, expected kind %0d last %0d",
                 got.lane,
                 popped_llrs[got.lane],
                 got.kind,
                 got.last,
                 want.beat.kind,
                 want.beat.last
                 ));
          end
        end else if (got !== want.beat) begin
          fail($sformatf(
               "lane %0d demapper beat %0d is %h, expected %h",
               got.lane,
               popped_llrs[got.lane],
               got,
               want.beat
               ));
        end
        popped_llrs[got.lane]++;
        llr_beats_checked++;
      end
    end
  end

  // pool side check
  always @(posedge clk) begin
    if (rst_n && bitdi_pool_valid && pool_bitdi_ready) begin
      logic [KEY_W-1:0] key;
      int subslot;
      key = {bitdi_pool_chunk.subslot, bitdi_pool_chunk.group, bitdi_pool_chunk.chunk};
      subslot = int'(bitdi_pool_chunk.subslot);
      if (!expected_end_kind.exists(subslot)) begin
        fail($sformatf("chunk for unknown subslot %0d", subslot));
      end else if (expected_end_kind[subslot] == -2) begin
        fail($sformatf(
             "subslot %0d, cut by the reset, sent kind %0d after it", subslot, bitdi_pool_chunk.kind
             ));
      end else if (bitdi_pool_chunk.kind == CHUNK_DATA) begin
        if (!expected_chunk.exists(key)) begin
          fail($sformatf(
               "unexpected chunk subslot %0d group %0d chunk %0d",
               subslot,
               bitdi_pool_chunk.group,
               bitdi_pool_chunk.chunk
               ));
        end else if (seen_chunk.exists(key)) begin
          fail($sformatf(
               "duplicate chunk subslot %0d group %0d chunk %0d",
               subslot,
               bitdi_pool_chunk.group,
               bitdi_pool_chunk.chunk
               ));
        end else if (bitdi_pool_chunk.data !== expected_chunk[key]) begin
          fail($sformatf(
               "subslot %0d group %0d chunk %0d data %h, expected %h",
               subslot,
               bitdi_pool_chunk.group,
               bitdi_pool_chunk.chunk,
               bitdi_pool_chunk.data,
               expected_chunk[key]
               ));
        end
        seen_chunk[key] = 1;
        received_count[subslot]++;
        chunks_checked++;
        if (expected_end_kind[subslot] == -1) begin
          fail($sformatf("chunk for subslot %0d after its end", subslot));
        end
      end else begin
        if (expected_end_kind[subslot] == -1) begin
          fail($sformatf("second end for subslot %0d", subslot));
        end else if (expected_end_kind[subslot] == 0) begin
          fail($sformatf("subslot %0d ended before the reset that cuts it", subslot));
        end else begin
          if (int'(bitdi_pool_chunk.kind) != expected_end_kind[subslot]) begin
            fail($sformatf(
                 "subslot %0d ended with kind %0d, expected %0d",
                 subslot,
                 bitdi_pool_chunk.kind,
                 expected_end_kind[subslot]
                 ));
          end
          if (bitdi_pool_chunk.data !== DATA_W'(expected_end_code[subslot])) begin
            fail($sformatf(
                 "subslot %0d end carries %h, expected error code %0d",
                 subslot,
                 bitdi_pool_chunk.data,
                 expected_end_code[subslot]
                 ));
          end
          if (expected_end_kind[subslot] == int'(CHUNK_END_OK)
              && received_count[subslot] != expected_end_count[subslot]) begin
            fail($sformatf(
                 "subslot %0d ended after %0d chunks, expected %0d",
                 subslot,
                 received_count[subslot],
                 expected_end_count[subslot]
                 ));
          end
          if (expected_end_kind[subslot] != int'(CHUNK_END_OK)) begin
            ended_short[subslot] = 1;
          end
          expected_end_kind[subslot] = -1;
          ends_open--;
        end
      end
    end
    if (rst_n && bitdi_regs_err.table_error) begin
      table_errors++;
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  initial begin
    longint limit;
    errors = 0;
    cycle = 0;
    stalled_cells = 0;
    table_errors = 0;
    llr_beats_checked = 0;
    chunks_checked = 0;
    if (!$value$plusargs("vectors=%s", vector_dir)) $fatal(1, "no +vectors=DIR");
    if (!$value$plusargs("gap=%d", gap_percent)) gap_percent = 0;
    if (!$value$plusargs("ready=%d", ready_percent)) ready_percent = 100;
    if (!$value$plusargs("hold=%d", hold_every)) hold_every = 0;
    if (!$value$plusargs("no_stall=%d", no_stall)) no_stall = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("idle=%d", idle_cycles)) idle_cycles = 0;
    if (!$value$plusargs("close_hold=%d", close_hold)) close_hold = 0;
    if (!$value$plusargs("expect_stall=%d", expect_stall)) expect_stall = 0;
    void'($urandom(seed));
    load_vectors();
    limit = 64'(beats.size()) * 64 + 100000;
    beat_index = 0;
    gap_left = 0;
    gap_done = -1;
    popped_llrs = '{0, 0};
    reset_done = 1'b0;
    drive_limit = (reset_beat >= 0) ? reset_beat : beats.size();
    drive_enable = 1'b0;
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (5) @(posedge clk);
    @(negedge clk);
    drive_enable = idle_cycles == 0;
    @(posedge clk);
    rst_n <= 1'b1;
    // an idle start keeps the checkers armed over the reset state alone
    if (idle_cycles != 0) begin
      repeat (idle_cycles) @(posedge clk);
      drive_enable = 1'b1;
    end
    if (reset_beat >= 0) begin
      fork
        reset_in_traffic();
      join_none
    end
    while ((beat_index < beats.size() || ends_open > 0) && cycle < limit) begin
      @(posedge clk);
    end
    // idle tail: the checkers stay armed with nothing to do
    repeat (2000) @(posedge clk);
    final_checks = 1'b1;
    if (reset_beat >= 0 && !reset_done) fail("the mid-traffic reset never happened");
    if (cycle >= limit) fail("watchdog: the bench ran out of cycles");
    if (ends_open != 0) fail($sformatf("%0d frames never ended", ends_open));
    for (int l = 0; l < 2; l++) begin
      if (expected_llrs[l].size() != 0) begin
        fail($sformatf("lane %0d: %0d demapper beats missing", l, expected_llrs[l].size()));
      end
    end
    begin
      int missing;
      missing = 0;
      foreach (expected_chunk[key]) begin
        int subslot;
        subslot = int'(key[KEY_W-1:GROUP_W+CHUNK_W]);
        if (!seen_chunk.exists(
                key
            ) && missing < 5 && received_count[subslot] > 0 && expected_end_kind[subslot] == -1 &&
                !ended_short.exists(
                subslot
            )) begin
          missing++;
          $display("missing chunk subslot %0d group %0d chunk %0d", subslot,
                   key[GROUP_W+CHUNK_W-1:CHUNK_W], key[CHUNK_W-1:0]);
        end
      end
    end
    if (table_errors != expected_table_errors) begin
      fail($sformatf("%0d table error pulses, expected %0d", table_errors, expected_table_errors));
    end
    if (no_stall != 0 && stalled_cells != 0) begin
      fail($sformatf("%0d cycles with a cell refused at full pool rate", stalled_cells));
    end
    // at full pool rate the column-row unit never holds a cell, even where a
    // queue in front of the bit deinterleaver hides the cycle from the port
    if (no_stall != 0 && stall_column != 0) begin
      fail($sformatf(
           "%0d cycles with a cell held by the column-row unit at full pool rate", stall_column));
    end
    // the runs that exist to reach a guard fail when it was never reached
    if (expect_stall[0] && stall_hazard == 0) fail("the parity band guard was never reached");
    if (expect_stall[1] && stall_column == 0) fail("the column-row unit never held a cell");
    if (expect_stall[2] && stall_header == 0) fail("no header waited for the lane's last cells");
    if (expect_stall[3] && stall_setup == 0) fail("no close waited for the column setup");
    if (expect_stall[4] && flush_at_start == 0)
      fail("no close flushed a part word at a frame start");
    if (expect_stall[5] && stall_close == 0) fail("no close waited for the lane's previous close");
    if (expect_stall[6] && drain_before_parity == 0)
      fail("no drain ended before the next frame's first parity llr");
    if (expect_stall[7] && (stall_close_lane[0] == 0 || stall_close_lane[1] == 0))
      fail($sformatf(
           "a close waited for its lane's previous close %0d times on the memory lane and %0d on the satellite lane",
           stall_close_lane[0],
           stall_close_lane[1]
           ));
    $display(
        "bit deinterleaver stall cycles: queue %0d, tile %0d, close %0d, column %0d, header %0d, setup %0d",
        stall_queue, stall_hazard, stall_close, stall_column, stall_header, stall_setup);
    $display(
        "parity part-word flushes at a frame start %0d, closes with own words waiting %0d, queue peak %0d words, drains ending before the next frame's parity %0d",
        flush_at_start, own_at_close, wait_peak, drain_before_parity);
    $display(
        "%s: %0d beats, %0d llr beats and %0d chunks checked, %0d stalled cell cycles, %0d cycles",
        vector_dir, beats.size(), llr_beats_checked, chunks_checked, stalled_cells, cycle);
    if (errors == 0) begin
      $display("RESULT PASS");
    end else begin
      $display("RESULT FAIL %0d errors", errors);
    end
    $finish;
  end

endmodule
