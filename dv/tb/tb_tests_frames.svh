// frame tests, included in tb

localparam longint unsigned FRAME_CYCLES = 400_000;

function automatic int unsigned frames_of(int unsigned stream);
  int unsigned count = 0;
  foreach (frames[n]) if (frames[n].stream == stream) count++;
  return count;
endfunction

function automatic void expect_all();
  foreach (frames[n]) u_score.expect_record(frames[n].stream, frames[n].index);
endfunction

task automatic start_case(input string name, input int unsigned out_records, output bit ok);
  power_on_reset();
  load_case(name, ok);
  if (!ok) return;
  setup_case_streams(out_records);
  u_score.open_dump($sformatf("%s/records_%s.txt", dump_dir, test_name));
  enable_engine();
endtask

// offer every frame of one lane in list order
task automatic offer_lane(input int unsigned lane, output bit ok);
  ok = 1'b1;
  foreach (frames[n]) begin
    if (frames[n].lane != lane) continue;
    post_frame(n, ok);
    if (!ok) return;
  end
endtask

// with the reset coalescing count of 1 every completion raises the stream's
// interrupt, and writing 1 clears it
task automatic check_stream_interrupt(input int unsigned stream);
  tb_check(u_irq.stream_rises[stream] != 0, $sformatf("irq_stream[%0d] never rose", stream));
  u_axil.reg_check(stream_reg(stream, SC_IRQ_STATUS), 32'h1);
  tb_check_eq(64'(irq_stream[stream]), 1, $sformatf("irq_stream[%0d] with PENDING set", stream));
  u_axil.reg_write(stream_reg(stream, SC_IRQ_STATUS), 32'h1);
  u_axil.reg_check(stream_reg(stream, SC_IRQ_STATUS), 32'h0);
  repeat (4) @(posedge clk);
  tb_check_eq(64'(irq_stream[stream]), 0, $sformatf("irq_stream[%0d] after PENDING cleared", stream
              ));
endtask

// every frame in, every record out, then the counters and an idle engine
task automatic run_whole_case(input longint unsigned max_cycles);
  bit ok_memory;
  bit ok_sat;
  bit ok;
  expect_all();
  fork
    offer_lane(0, ok_memory);
    offer_lane(1, ok_sat);
  join
  if (!ok_memory || !ok_sat) return;
  collect_all(max_cycles, ok);
  if (!ok) return;
  for (int unsigned s = 0; s < STREAMS; s++) begin
    if (frames_of(s) != 0) begin
      check_stream_counts(s, frames_of(s), frames_of(s));
      check_stream_interrupt(s);
    end
  end
  wait_idle(200, ok);
  tb_check(u_sat.cells_lost == 0, "satellite cells presented while tready was low");
endtask

task automatic test_case_frames(input string name);
  bit ok;
  start_case(name, 8, ok);
  if (!ok) return;
  run_whole_case(FRAME_CYCLES * frames.size());
endtask

task automatic test_axi_random();
  bit ok;
  start_case("mem2", 4, ok);
  if (!ok) return;
  u_mem.set_random(55, 1, 60, 1'b1);
  u_axil.max_delay = 3;
  run_whole_case(3 * FRAME_CYCLES * frames.size());
  tb_info($sformatf(
          "memory: %0d read bursts, %0d write bursts", u_mem.read_bursts, u_mem.write_bursts));
endtask

// the index of the n-th frame of a stream in the list
function automatic int frame_number(int unsigned stream, int unsigned nth);
  int unsigned seen = 0;
  foreach (frames[n]) begin
    if (frames[n].stream != stream) continue;
    if (seen == nth) return n;
    seen++;
  end
  return -1;
endfunction

task automatic wait_out_wr(input int unsigned stream, input int unsigned value, output bit ok);
  u_axil.reg_poll(stream_reg(stream, SC_OUT_WR), value, 32'hFFFF, 4000, ok);
  if (!ok) tb_error($sformatf("stream %0d OUT_WR never reached %0d", stream, value));
endtask

task automatic wait_drop(input int unsigned stream, input int unsigned cause,
                         input int unsigned count, output bit ok);
  u_axil.reg_poll(stream_reg(stream, SC_DROPS + 4 * cause), count, '1, 4000, ok);
  if (!ok) tb_error($sformatf("stream %0d drop cause %0d never counted %0d", stream, cause, count));
endtask

task automatic wait_sat_sent(input int unsigned max_cycles, output bit ok);
  u_sat.wait_idle(max_cycles, ok);
  if (!ok) tb_error("satellite source did not finish");
endtask

// SLOTS - 1 memory frames of stream 0 hold their slots behind a full output
// ring, stream 1's first satellite frame passes, its second takes the last
// slot and its third finds none and is dropped with its index spent
task automatic test_sat_drop_noslot();
  bit ok;
  int memory_frame;
  int sat_frame[4];
  start_case("top_drop", 2, ok);
  if (!ok) return;
  for (int unsigned n = 0; n < 4; n++) begin
    sat_frame[n] = frame_number(1, n);
    if (sat_frame[n] < 0 || frames[sat_frame[n]].lane != 1) begin
      tb_error("case top_drop needs four satellite frames on stream 1");
      return;
    end
  end
  for (int unsigned n = 0; n < SLOTS; n++) begin
    memory_frame = frame_number(0, n);
    if (memory_frame < 0 || frames[memory_frame].lane != 0) begin
      tb_error($sformatf("case top_drop needs %0d memory frames on stream 0", SLOTS));
      return;
    end
    u_score.expect_record(0, frames[memory_frame].index);
    post_memory_frame(memory_frame, ok);
    if (!ok) return;
  end

  // stream 0: one record out, the rest held in the pool
  wait_out_wr(0, 1, ok);
  if (!ok) return;
  u_axil.reg_poll(stream_reg(0, SC_FRAMES_IN), SLOTS, '1, 4000, ok);
  tb_check(ok, "stream 0 did not admit its memory frames");

  u_score.expect_record(1, frames[sat_frame[0]].index);
  post_sat_frame(sat_frame[0], 0, 0, ok);
  wait_out_wr(1, 1, ok);
  if (!ok) return;
  repeat (200) @(posedge clk);
  u_score.expect_record(1, frames[sat_frame[1]].index);
  post_sat_frame(sat_frame[1], 0, 0, ok);
  post_sat_frame(sat_frame[2], 0, 0, ok);
  wait_sat_sent(32'(FRAME_CYCLES), ok);
  wait_drop(1, DROP_NO_SLOT, 1, ok);
  u_axil.reg_check(REG_ERR_CAUSE, 32'h1 << ERRB_SAT_DROP, 32'h1 << ERRB_SAT_DROP);
  u_axil.reg_check(stream_reg(1, SC_NEXT_INDEX), frames[sat_frame[2]].index + 1, 32'hFFFF);

  // free the rings; the next frame gets the index after the dropped one
  collect_all(FRAME_CYCLES * SLOTS, ok);
  u_score.expect_record(1, frames[sat_frame[3]].index);
  post_sat_frame(sat_frame[3], 0, 0, ok);
  collect_all(FRAME_CYCLES * 2, ok);
  u_axil.reg_check(stream_reg(1, SC_FRAMES_IN), 3);
  u_axil.reg_check(stream_reg(1, SC_FRAMES_OUT), 3);
  u_axil.reg_check(stream_reg(1, SC_DROPS + 4 * DROP_NO_SLOT), 1);
  u_axil.reg_check(stream_reg(0, SC_FRAMES_OUT), SLOTS);
  for (int unsigned cause = 0; cause < DROP_CAUSES; cause++) begin
    if (cause != DROP_NO_SLOT) u_axil.reg_check(stream_reg(1, SC_DROPS + 4 * cause), 0);
  end
  wait_idle(200, ok);
endtask

// a satellite frame cut short; with early set the next frame start follows
// at once, otherwise the gap timeout ends it
task automatic test_sat_cut(input bit early);
  bit ok;
  int sat_frame[3];
  int unsigned cause = early ? DROP_EARLY_START : DROP_GAP;
  start_case("top_sat", 8, ok);
  if (!ok) return;
  for (int unsigned n = 0; n < 3; n++) begin
    sat_frame[n] = frame_number(1, n);
    if (sat_frame[n] < 0) begin
      tb_error("case top_sat needs three frames on stream 1");
      return;
    end
  end
  // short gaps between cells stay far below the timeout
  u_axil.reg_write(REG_SAT_GAP_TIMEOUT, 32'd3000);
  u_sat.max_gap = 2;
  u_score.expect_record(1, frames[sat_frame[0]].index);
  u_score.expect_record(1, frames[sat_frame[2]].index);
  post_sat_frame(sat_frame[0], 0, 0, ok);
  post_sat_frame(sat_frame[1], frames[sat_frame[1]].cells / 2 + 1, 0, ok);
  if (!early) begin
    wait_sat_sent(32'(FRAME_CYCLES), ok);
    wait_drop(1, DROP_GAP, 1, ok);
    if (!ok) return;
  end
  post_sat_frame(sat_frame[2], 0, early ? 0 : 50, ok);
  collect_all(FRAME_CYCLES * 3, ok);
  u_axil.reg_check(stream_reg(1, SC_DROPS + 4 * cause), 1);
  u_axil.reg_check(stream_reg(1, SC_FRAMES_OUT), 2);
  u_axil.reg_check(stream_reg(1, SC_NEXT_INDEX), frames[sat_frame[2]].index + 1, 32'hFFFF);
  u_axil.reg_check(REG_ERR_CAUSE, 32'h1 << ERRB_SAT_DROP, 32'h1 << ERRB_SAT_DROP);
  for (int unsigned other = 0; other < DROP_CAUSES; other++) begin
    if (other != cause) u_axil.reg_check(stream_reg(1, SC_DROPS + 4 * other), 0);
  end

  // a flush of the stream leaves it idle
  u_axil.reg_write(stream_reg(1, SC_FLUSH), 32'h1);
  u_axil.reg_poll(stream_reg(1, SC_STATUS), 32'h1, 32'h1, 200, ok);
  tb_check(ok, "stream 1 not idle after flush");
  wait_idle(200, ok);
endtask

// a core reset in mid-traffic, an access in the first cycle after it, and
// the whole case again from index 0
task automatic test_reset_core_traffic();
  bit ok;
  bit ok_memory;
  bit ok_sat;
  logic [31:0] data;
  logic [1:0] resp;
  start_case("top_mixed", 8, ok);
  if (!ok) return;
  fork
    offer_lane(0, ok_memory);
    offer_lane(1, ok_sat);
  join
  if (!ok_memory || !ok_sat) return;

  // reset once the second satellite frame is on its way
  wait (u_sat.frames_started >= 2);
  repeat ($urandom_range(3000, 500)) @(posedge clk);
  tb_info("core reset in mid-traffic");
  #($urandom_range(2 * CORE_HALF_PS - 1, 1));
  rst_n = 1'b0;
  u_sat.flush();
  repeat (20) @(posedge clk);
  #($urandom_range(2 * CORE_HALF_PS - 2, 1));
  rst_n = 1'b1;
  u_axil.reg_read_raw(REG_ID, data, resp);
  tb_check_eq(64'(resp), 64'(RESP_OKAY), "read in the first cycle after core reset, response");
  tb_check_eq(64'(data), 64'(ID_VALUE), "read in the first cycle after core reset, data");
  u_sat.wait_idle(100000, ok);
  check_global_reset_values();
  for (int unsigned s = 0; s < STREAMS; s++) check_stream_reset_values(s);

  // the engine starts again from nothing
  u_sat.cells_lost = 0;
  load_case("top_mixed", ok);
  if (!ok) return;
  setup_case_streams(8);
  enable_engine();
  run_whole_case(FRAME_CYCLES * frames.size());
endtask

// a core reset while cell reads are outstanding: the memory end is reset
// with the block and drops them, no request follows before the engine is
// set up again, and the whole case then runs from index 0
task automatic test_reset_core_reads();
  bit ok;
  int unsigned second_bursts = 0;
  int unsigned dropped_before;
  int unsigned requests = 0;
  logic [AXI_ADDR_W-1:0] second_buffer;
  start_case("top_mem_qpsk", 8, ok);
  if (!ok) return;
  if (frames.size() < 2 || frames[0].lane != 0 || frames[1].lane != 0) begin
    tb_error("case top_mem_qpsk needs two memory frames first");
    return;
  end
  second_buffer = cell_buffer_base(1);

  // a long read latency keeps several cell bursts open at once
  u_mem.read_latency_min = 40;
  u_mem.read_latency_max = 80;
  offer_lane(0, ok);
  if (!ok) return;

  // reset just after a cell read request of the second frame is taken,
  // while the first frame is in the pool
  while (second_bursts < 8) begin
    @(posedge clk);
    if (m_axi_arvalid && m_axi_arready && m_axi_arid == AXI_ID_W'(1) &&
          m_axi_araddr >= second_buffer && m_axi_araddr < second_buffer + CELL_BUFFER_STRIDE) begin
      second_bursts++;
    end
  end
  dropped_before = u_mem.dropped_by_reset;
  #($urandom_range(2 * CORE_HALF_PS - 1, 1));
  tb_check(u_cover.reads_open != 0, "no memory read outstanding when the core reset starts");
  tb_info($sformatf("core reset with %0d memory reads outstanding", u_cover.reads_open));
  rst_n = 1'b0;
  repeat (20) @(posedge clk);
  #($urandom_range(2 * CORE_HALF_PS - 2, 1));
  rst_n = 1'b1;
  tb_check(u_mem.dropped_by_reset > dropped_before, "the memory end dropped no transaction");

  // every frame was dropped and the engine is off, so the master stays quiet
  repeat (2) @(posedge clk);
  repeat (2000) begin
    @(posedge clk);
    if (m_axi_arvalid || m_axi_awvalid || m_axi_wvalid) requests++;
  end
  tb_check_eq(64'(requests), 0, "memory requests after the core reset, before any set-up");
  check_global_reset_values();
  for (int unsigned s = 0; s < STREAMS; s++) check_stream_reset_values(s);
  tb_check_eq(64'(irq_stream), 0, "irq_stream after the core reset");
  tb_check_eq(64'(irq_error), 0, "irq_error after the core reset");

  // the engine starts again from nothing
  u_mem.read_latency_min = 4;
  u_mem.read_latency_max = 4;
  load_case("top_mem_qpsk", ok);
  if (!ok) return;
  setup_case_streams(8);
  enable_engine();
  run_whole_case(FRAME_CYCLES * frames.size());
endtask

// a satellite reset in the middle of a satellite frame while memory frames
// run on; a cell in the first cycle after it is not taken
task automatic test_reset_sat_traffic();
  bit ok;
  bit ok_memory;
  int sat_frame[3];
  int unsigned taken_before;
  start_case("top_mixed", 8, ok);
  if (!ok) return;
  for (int unsigned n = 0; n < 3; n++) begin
    sat_frame[n] = frame_number(1, n);
    if (sat_frame[n] < 0 || frames[sat_frame[n]].lane != 1) begin
      tb_error("case top_mixed needs three satellite frames on stream 1");
      return;
    end
  end
  foreach (frames[n]) if (frames[n].stream == 0) u_score.expect_record(0, frames[n].index);
  u_score.expect_record(1, frames[sat_frame[0]].index);
  u_score.expect_record(1, frames[sat_frame[2]].index);
  fork
    offer_lane(0, ok_memory);
    begin
      post_sat_frame(sat_frame[0], 0, 0, ok);
      post_sat_frame(sat_frame[1], 0, 0, ok);
      taken_before = frames[sat_frame[0]].cells + frames[sat_frame[1]].cells / 2;
      wait (u_sat.cells_taken >= taken_before);
      tb_info("satellite reset in mid-frame");
      #($urandom_range(2 * SAT_HALF_PS - 1, 1));
      sat_rst_n = 1'b0;
      u_sat.flush();
      repeat (12) @(posedge sat_clk);
      u_axil.reg_check(REG_STATUS, 32'h2, 32'h2);
      #($urandom_range(2 * SAT_HALF_PS - 2, 1));
      sat_rst_n = 1'b1;
      taken_before = u_sat.cells_taken;
      u_sat.push_cell(32'h0, 11'(1 | (1 << 8)), 0);
      repeat (6) @(posedge sat_clk);
      tb_check(u_sat.cells_taken == taken_before,
               "satellite cell taken in the first cycle after reset");
      u_sat.cells_lost = 0;
      post_sat_frame(sat_frame[2], 0, 0, ok);
    end
  join
  if (!ok_memory) return;
  collect_all(FRAME_CYCLES * frames.size(), ok);
  if (!ok) return;
  u_axil.reg_check(stream_reg(1, SC_DROPS + 4 * DROP_SAT_RESET), 1);
  u_axil.reg_check(stream_reg(1, SC_FRAMES_OUT), 2);
  u_axil.reg_check(stream_reg(0, SC_FRAMES_OUT), frames_of(0));
  u_axil.reg_check(stream_reg(1, SC_NEXT_INDEX), frames[sat_frame[2]].index + 1, 32'hFFFF);
  tb_check(u_sat.cells_lost == 0, "satellite cells lost after the reset");
  wait_idle(200, ok);
endtask

// a frame held in the pool keeps its banks: after a commit they are the
// shadow banks and still refuse writes until the frame's slot is freed
task automatic test_refuse_inflight();
  bit ok;
  int first;
  int second;
  int unsigned slot;
  int unsigned set;
  logic [31:0] active;
  logic [31:0] header1;
  logic [31:0] data;
  logic [1:0] resp;
  int unsigned bank;
  int unsigned table_bank;
  start_case("top_mixed", 2, ok);
  if (!ok) return;
  first  = frame_number(0, 0);
  second = frame_number(0, 1);
  if (first < 0 || second < 0) begin
    tb_error("case top_mixed needs two frames on stream 0");
    return;
  end
  slot = frames[second].code_slot;
  set  = frames[second].table_set;
  u_axil.reg_read(REG_CODE_ACTIVE, active, resp);
  bank = 32'(active[slot]);
  u_axil.reg_read(REG_TABLE_ACTIVE, active, resp);
  table_bank = 32'(active[set]);
  u_axil.reg_read(header_reg(slot, bank, 1), header1, resp);
  tb_check_eq(64'(resp), 64'(RESP_OKAY), "header read of the frame's code slot");

  u_score.expect_record(0, frames[first].index);
  u_score.expect_record(0, frames[second].index);
  post_memory_frame(first, ok);
  post_memory_frame(second, ok);
  wait_out_wr(0, 1, ok);
  if (!ok) return;
  u_axil.reg_poll(stream_reg(0, SC_FRAMES_IN), 2, '1, 4000, ok);
  repeat (100) @(posedge clk);
  u_axil.reg_check(code_inflight_reg(slot, bank), 1);
  u_axil.reg_check(table_inflight_reg(set, table_bank), 1);

  // swap the banks; the frame's banks are now shadow but in use
  u_axil.reg_write(REG_CODE_COMMIT, slot);
  u_axil.reg_write(REG_TABLE_COMMIT, set);
  u_axil.reg_write(header_reg(slot, bank, 0), 32'h0, RESP_SLVERR);
  u_axil.reg_write(table_reg(set, table_bank, 0), 32'h0, RESP_SLVERR);
  u_axil.reg_write(desc_reg(32'(header1[13:0])), 32'h0, RESP_SLVERR);
  u_axil.reg_write(desc_reg(32'(header1[13:0]) + 32'(header1[30:16]) - 1), 32'h0, RESP_SLVERR);
  u_axil.reg_check(REG_REFUSED_WRITES, 4);

  // the held frame drains and decodes with its own banks
  collect_all(FRAME_CYCLES * 2, ok);
  if (!ok) return;
  repeat (100) @(posedge clk);
  u_axil.reg_check(code_inflight_reg(slot, bank), 0);
  u_axil.reg_check(table_inflight_reg(set, table_bank), 0);
  u_axil.reg_read(header_reg(slot, bank, 0), data, resp);
  u_axil.reg_write(header_reg(slot, bank, 0), data, RESP_OKAY);
  u_axil.reg_check(REG_REFUSED_WRITES, 4);
endtask

// error responses from memory: a cell read error ends its frame with
// ERROR CELL_READ, a record write error loses the record but OUT_WR moves
// on, and a descriptor read error stops the ring until a flush
task automatic test_axi_errors();
  bit ok;
  int frame[3];
  logic [AXI_ADDR_W-1:0] entry;
  start_case("top_mixed", 8, ok);
  if (!ok) return;
  for (int unsigned n = 0; n < 3; n++) begin
    frame[n] = frame_number(0, n);
    if (frame[n] < 0 || frames[frame[n]].lane != 0) begin
      tb_error("case top_mixed needs three memory frames on stream 0");
      return;
    end
  end

  // cell read error in the middle of the first frame's buffer
  u_mem.add_error_region(cell_buffer_base(frame[0]) + 40'h400, 64, 1'b0, RESP_SLVERR);
  u_score.expect_error(0, frames[frame[0]].index, 4'd2);
  u_score.expect_record(0, frames[frame[0]].index);
  post_memory_frame(frame[0], ok);
  collect_all(FRAME_CYCLES, ok);
  if (!ok) return;
  u_axil.reg_check(REG_ERR_CAUSE, 32'h1 << ERRB_CELL_READ, 32'h1 << ERRB_CELL_READ);
  u_axil.reg_check(stream_reg(0, SC_FRAME_ERRORS), 1);

  // record write error on the second ring entry
  u_mem.clear_error_regions();
  u_mem.add_error_region(out_ring_base(0) + 40'(RECORD_BYTES), longint'(RECORD_BYTES), 1'b1,
                         RESP_SLVERR);
  lost_position[0][1] = 1'b1;
  u_score.expect_record(0, frames[frame[1]].index);
  post_memory_frame(frame[1], ok);
  collect_all(FRAME_CYCLES, ok);
  if (!ok) return;
  u_axil.reg_check(stream_reg(0, SC_RECORDS_LOST), 1);
  u_axil.reg_check(REG_ERR_CAUSE, 32'h1 << ERRB_RECORD_WRITE, 32'h1 << ERRB_RECORD_WRITE);

  // descriptor read error on the third ring entry, then a flush
  u_mem.clear_error_regions();
  entry = desc_ring_base(0) + AXI_ADDR_W'(DESC_ENTRY_BYTES * desc_wr[0]);
  u_mem.add_error_region(entry, longint'(DESC_ENTRY_BYTES), 1'b0, RESP_SLVERR);
  post_memory_frame(frame[2], ok);
  u_axil.reg_poll(stream_reg(0, SC_STATUS), 32'h2, 32'h2, 400, ok);
  tb_check(ok, "RING_STOPPED not set after a descriptor read error");
  u_axil.reg_check(REG_ERR_CAUSE, 32'h1 << ERRB_DESC_READ, 32'h1 << ERRB_DESC_READ);
  u_mem.clear_error_regions();
  u_axil.reg_write(stream_reg(0, SC_FLUSH), 32'h1);
  u_axil.reg_poll(stream_reg(0, SC_STATUS), 32'h1, 32'h3, 400, ok);
  tb_check(ok, "stream 0 not idle with RING_STOPPED clear after the flush");
  u_axil.reg_check(stream_reg(0, SC_DESC_RD), desc_wr[0], 32'hFFFF);

  // a descriptor that could not be read gave no frame, so the retried
  // frame takes the next index
  u_score.expect_record(0, frames[frame[2]].index);
  post_memory_frame(frame[2], ok);
  collect_all(FRAME_CYCLES, ok);
  if (!ok) return;
  u_axil.reg_check(stream_reg(0, SC_FRAME_ERRORS), 1);
  u_axil.reg_check(stream_reg(0, SC_RECORDS_LOST), 1);
  u_axil.reg_check(stream_reg(0, SC_NEXT_INDEX), frames[frame[2]].index + 1, 32'hFFFF);
  wait_idle(200, ok);
endtask

// the memory holds every write for thousands of cycles while the satellite
// port keeps sending; no record completes early and no cell is lost
task automatic test_out_backpressure();
  bit ok;
  bit ok_memory;
  bit ok_sat;
  start_case("top_mixed", 8, ok);
  if (!ok) return;
  u_mem.aw_ready_pct = 0;
  u_mem.w_ready_pct  = 0;
  expect_all();
  fork
    offer_lane(0, ok_memory);
    offer_lane(1, ok_sat);
  join
  if (!ok_memory || !ok_sat) return;
  wait_sat_sent(32'(FRAME_CYCLES), ok);
  repeat (5000) @(posedge clk);
  tb_check(u_mem.write_bursts == 0, "a write burst completed while the memory held writes");
  for (int unsigned s = 0; s < 2; s++) begin
    u_axil.reg_check(stream_reg(s, SC_OUT_WR), 0);
    for (int unsigned cause = 0; cause < DROP_CAUSES; cause++) begin
      u_axil.reg_check(stream_reg(s, SC_DROPS + 4 * cause), 0);
    end
  end
  u_mem.aw_ready_pct = 100;
  u_mem.w_ready_pct  = 100;
  collect_all(FRAME_CYCLES * frames.size(), ok);
  if (!ok) return;
  for (int unsigned s = 0; s < 2; s++) check_stream_counts(s, frames_of(s), frames_of(s));
  tb_check(u_sat.cells_lost == 0, "satellite cells presented while tready was low");
  wait_idle(200, ok);
endtask

task automatic run_frames_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "regs_reset": test_regs_reset();
    "regs_access": test_regs_access();
    "regs_refuse": test_regs_refuse();
    "reset_core_access": test_reset_core_access();
    "reset_sat_access": test_reset_sat_access();
    "mem_qpsk": test_case_frames("top_mem_qpsk");
    "sat_frames": begin
      // idle cycles between cells, with the gap timeout off
      u_sat.max_gap = 3;
      test_case_frames("top_sat");
    end
    "sat_qpsk": test_case_frames("top_sat_qpsk");
    "both_lanes": test_case_frames("top_mixed");
    "axi_random": test_axi_random();
    "sat_drop_noslot": test_sat_drop_noslot();
    "sat_gap_cut": test_sat_cut(1'b0);
    "sat_early_start": test_sat_cut(1'b1);
    "reset_core_traffic": test_reset_core_traffic();
    "reset_core_reads": test_reset_core_reads();
    "reset_sat_traffic": test_reset_sat_traffic();
    "refuse_inflight": test_refuse_inflight();
    "axi_errors": test_axi_errors();
    "out_backpressure": test_out_backpressure();
    default: found = 1'b0;
  endcase
endtask
