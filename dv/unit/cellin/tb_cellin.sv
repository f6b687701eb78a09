`timescale 1ps / 1ps

module tb_cellin #(
    parameter int unsigned STREAMS = 8,
    parameter int unsigned SLOTS   = 6
);
  import mgz_pkg::*;

  localparam int unsigned CORE_PERIOD = 2222;
  localparam int unsigned SAT_PERIOD = 4450;
  localparam longint unsigned WATCHDOG_CYCLES = 4_000_000;

  // clocks and resets, released as in the top level
  logic clk = 1'b0;
  logic sat_clk = 1'b0;
  logic rst_n_raw = 1'b1;
  logic sat_rst_n_raw = 1'b1;
  logic rst_n;
  logic sat_rst_n;

  // the core clock can be held low to let the port overrun the crossing
  bit   core_clock_run = 1'b1;

  always #(CORE_PERIOD / 2) clk = core_clock_run && !clk;
  always #(SAT_PERIOD / 2) sat_clk = !sat_clk;

  // the synchronizer outputs start high so that the first reset is an edge
  // even when the simulator starts registers at random values
  logic core_meta = 1'b1;
  logic sat_meta = 1'b1;

  initial begin
    rst_n = 1'b1;
    sat_rst_n = 1'b1;
  end

  always @(posedge clk or negedge rst_n_raw) begin
    if (!rst_n_raw) begin
      core_meta <= 1'b0;
      rst_n <= 1'b0;
    end else begin
      core_meta <= 1'b1;
      rst_n <= core_meta;
    end
  end

  always @(posedge sat_clk or negedge rst_n_raw or negedge sat_rst_n_raw) begin
    if (!rst_n_raw || !sat_rst_n_raw) begin
      sat_meta  <= 1'b0;
      sat_rst_n <= 1'b0;
    end else begin
      sat_meta  <= 1'b1;
      sat_rst_n <= sat_meta;
    end
  end

  // design ports
  logic [31:0] s_axis_tdata;
  logic [SAT_TUSER_W-1:0] s_axis_tuser;
  logic s_axis_tvalid;
  logic s_axis_tready;
  logic [AXI_ID_W-1:0] m_axi_arid;
  logic [AXI_ADDR_W-1:0] m_axi_araddr;
  logic [7:0] m_axi_arlen;
  logic [2:0] m_axi_arsize;
  logic [1:0] m_axi_arburst;
  logic [3:0] m_axi_arcache;
  logic [2:0] m_axi_arprot;
  logic m_axi_arvalid;
  logic m_axi_arready;
  logic [AXI_ID_W-1:0] m_axi_rid;
  logic [AXI_DATA_W-1:0] m_axi_rdata;
  logic [1:0] m_axi_rresp;
  logic m_axi_rlast;
  logic m_axi_rvalid;
  logic m_axi_rready;
  mgz_global_cfg_t global_cfg;
  mgz_stream_cfg_t [STREAMS-1:0] stream_cfg;
  logic [CODE_W-1:0] code_slot;
  mgz_code_hdr_t code_hdr;
  logic code_bank;
  logic [TSET_W-1:0] table_set;
  logic table_bank;
  logic [MODCOD_W-1:0] modcod;
  mgz_modcod_entry_t modcod_entry;
  logic tbl_rd_valid;
  logic [TSET_W+TWORD_W:0] tbl_rd_addr;
  logic [31:0] tbl_rd_data;
  mgz_bank_use_t bank_admit;
  logic [STREAMS-1:0][INDEX_W-1:0] desc_rd_index;
  logic [STREAMS-1:0][INDEX_W-1:0] next_index_out;
  logic [STREAMS-1:0] ring_error;
  logic [STREAMS-1:0] stream_busy;
  logic cellin_idle;
  mgz_stat_evt_t [1:0] evt;
  mgz_err_t err;
  logic alloc_valid;
  mgz_alloc_req_t alloc_req;
  logic alloc_ready;
  logic alloc_rsp_valid;
  mgz_alloc_rsp_t alloc_rsp;
  logic [STREAMS-1:0] stream_room;
  logic demap_valid;
  mgz_cell_beat_t demap_beat;
  logic demap_cell_room;
  logic demap_gap_room;
  logic demap_take;

  mgz_cellin #(
      .STREAMS(STREAMS),
      .SLOTS  (SLOTS)
  ) dut (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .sat_clk                    (sat_clk),
      .sat_rst_n                  (sat_rst_n),
      .s_axis_tdata               (s_axis_tdata),
      .s_axis_tuser               (s_axis_tuser),
      .s_axis_tvalid              (s_axis_tvalid),
      .s_axis_tready              (s_axis_tready),
      .m_axi_arid                 (m_axi_arid),
      .m_axi_araddr               (m_axi_araddr),
      .m_axi_arlen                (m_axi_arlen),
      .m_axi_arsize               (m_axi_arsize),
      .m_axi_arburst              (m_axi_arburst),
      .m_axi_arcache              (m_axi_arcache),
      .m_axi_arprot               (m_axi_arprot),
      .m_axi_arvalid              (m_axi_arvalid),
      .m_axi_arready              (m_axi_arready),
      .m_axi_rid                  (m_axi_rid),
      .m_axi_rdata                (m_axi_rdata),
      .m_axi_rresp                (m_axi_rresp),
      .m_axi_rlast                (m_axi_rlast),
      .m_axi_rvalid               (m_axi_rvalid),
      .m_axi_rready               (m_axi_rready),
      .regs_all_global_cfg        (global_cfg),
      .regs_all_stream_cfg        (stream_cfg),
      .cellin_regs_code_slot      (code_slot),
      .regs_cellin_code_hdr       (code_hdr),
      .regs_cellin_code_bank      (code_bank),
      .cellin_regs_table_set      (table_set),
      .regs_cellin_table_bank     (table_bank),
      .cellin_regs_modcod         (modcod),
      .regs_cellin_modcod_entry   (modcod_entry),
      .cellin_regs_tbl_rd_valid   (tbl_rd_valid),
      .cellin_regs_tbl_rd_addr    (tbl_rd_addr),
      .regs_cellin_tbl_rd_data    (tbl_rd_data),
      .cellin_regs_bank_admit     (bank_admit),
      .cellin_regs_desc_rd_index  (desc_rd_index),
      .cellin_regs_next_index     (next_index_out),
      .cellin_regs_ring_error     (ring_error),
      .cellin_regs_stream_busy    (stream_busy),
      .cellin_regs_idle           (cellin_idle),
      .cellin_regs_evt            (evt),
      .cellin_regs_err            (err),
      .cellin_pool_alloc_valid    (alloc_valid),
      .cellin_pool_alloc_req      (alloc_req),
      .pool_cellin_alloc_ready    (alloc_ready),
      .pool_cellin_alloc_rsp_valid(alloc_rsp_valid),
      .pool_cellin_alloc_rsp      (alloc_rsp),
      .pool_cellin_stream_room    (stream_room),
      .cellin_demap_valid         (demap_valid),
      .cellin_demap_beat          (demap_beat),
      .demap_cellin_cell_room     (demap_cell_room),
      .demap_cellin_gap_room      (demap_gap_room)
  );

  longint unsigned cycle = 0;
  int unsigned seed = 1;
  int passed = 0;
  int failed = 0;
  string current_test = "";
  int next_index[STREAMS];
  int test_errors = 0;

  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL %s: cycle watchdog expired", current_test);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "watchdog");
    end
  end

  task automatic error(string message);
    test_errors++;
    if (test_errors <= 8) begin
      $display("  error in %s at cycle %0d: %s", current_test, cycle, message);
    end
  endtask

  // register block model
  mgz_modcod_entry_t modcod_map[MODCOD_ENTRIES];
  mgz_code_hdr_t code_hdrs[CODE_SLOTS][2];
  logic code_active[CODE_SLOTS];
  logic table_active[TABLE_SETS];
  logic [31:0] tables[2][TABLE_SETS][TABLE_WORDS];
  logic [31:0] tbl_pipe[TBL_RD_LATENCY];
  logic tbl_pipe_valid[TBL_RD_LATENCY];

  assign modcod_entry = modcod_map[modcod];
  assign code_hdr = code_hdrs[code_slot][code_active[code_slot]];
  assign code_bank = code_active[code_slot];
  assign table_bank = table_active[table_set];
  assign tbl_rd_data = tbl_pipe[TBL_RD_LATENCY-1];

  always @(posedge clk) begin
    tbl_pipe[0] <= tbl_rd_valid ? tables[tbl_rd_addr[11]][tbl_rd_addr[10:6]][tbl_rd_addr[5:0]]
        : 32'hDEAD_BEEF;
    tbl_pipe_valid[0] <= tbl_rd_valid;
    for (int stage = 1; stage < TBL_RD_LATENCY; stage++) begin
      tbl_pipe[stage] <= tbl_pipe_valid[stage-1] ? tbl_pipe[stage-1] : 32'hDEAD_BEEF;
      tbl_pipe_valid[stage] <= tbl_pipe_valid[stage-1];
    end
  end

  function automatic logic [31:0] table_word(int bank, int set, int word, int bits);
    if (word == 0) begin
      return 32'h0000_0401 | 32'(bits << 4);
    end
    return {8'(bank), 8'(set), 8'(word), 8'hA5 ^ 8'(set * 7 + word)};
  endfunction

  task automatic load_table(int set, int bank, int bits);
    for (int word = 0; word < TABLE_WORDS; word++) begin
      tables[bank][set][word] = table_word(bank, set, word, bits);
    end
  endtask

  task automatic load_code(int slot, int bank, bit valid, bit is_short, int k_groups);
    code_hdrs[slot][bank] = '0;
    code_hdrs[slot][bank].valid = valid;
    code_hdrs[slot][bank].is_short = is_short;
    code_hdrs[slot][bank].k_groups = GROUP_W'(k_groups);
    code_hdrs[slot][bank].desc_base = DESC_ADDR_W'(slot * 100);
    code_hdrs[slot][bank].desc_count = (DESC_ADDR_W + 1)'(50 + slot);
    code_hdrs[slot][bank].n_bch = 16'(1000 + slot);
    code_hdrs[slot][bank].t = 4'd12;
  endtask

  // pool model, answers one cycle after acceptance
  typedef struct {
    bit granted;
    mgz_drop_e cause;
  } pool_answer_t;

  pool_answer_t pool_script[$];
  mgz_alloc_req_t accepted_frames[$];
  int alloc_ready_percent = 100;
  int next_subslot = 0;
  logic [SUBSLOT_W-1:0] granted_subslots[$];

  always @(posedge clk) begin
    alloc_ready <= rst_n && (($urandom % 100) < alloc_ready_percent);
  end

  always @(posedge clk) begin
    alloc_rsp_valid <= 1'b0;
    if (rst_n && alloc_valid && alloc_ready) begin
      pool_answer_t answer;
      answer = '{granted: 1'b1, cause: DROP_NO_SLOT};
      if (pool_script.size() != 0) begin
        answer = pool_script.pop_front();
      end
      accepted_frames.push_back(alloc_req);
      alloc_rsp_valid   <= 1'b1;
      alloc_rsp.granted <= answer.granted;
      alloc_rsp.cause   <= answer.cause;
      alloc_rsp.subslot <= SUBSLOT_W'(next_subslot);
      if (answer.granted) begin
        granted_subslots.push_back(SUBSLOT_W'(next_subslot));
        next_subslot = (next_subslot + 1) % 24;
      end
    end
  end

  // statistics, errors and bank use seen at the register side
  mgz_stat_evt_t events[$];
  mgz_bank_use_t bank_uses[$];
  int err_counts[ERR_CAUSES];

  always @(posedge clk) begin
    if (rst_n) begin
      for (int slot = 0; slot < 2; slot++) begin
        if (evt[slot].valid) events.push_back(evt[slot]);
      end
      if (bank_admit.valid) bank_uses.push_back(bank_admit);
      for (int bit_index = 0; bit_index < ERR_CAUSES; bit_index++) begin
        if (err[bit_index]) err_counts[bit_index]++;
      end
    end
  end

  // demapper sink
  int demap_ready_percent = 100;
  int demap_gap_percent = 100;
  mgz_cell_beat_t beats[2][$];
  longint unsigned beat_cycles[2][$];

  // the two flags are drawn apart, so that a beat of one kind waits while
  // the other kind would be taken; a header or table beat goes on the gap
  // flag, any other beat on the cell flag
  always @(posedge clk) begin
    demap_cell_room <= ($urandom % 100) < demap_ready_percent;
    demap_gap_room <= ($urandom % 100) < (demap_gap_percent < demap_ready_percent ?
        demap_gap_percent : demap_ready_percent);
  end

  assign demap_take = demap_valid
      && ((demap_beat.kind == BEAT_HDR || demap_beat.kind == BEAT_TBL) ? demap_gap_room
      : demap_cell_room);

  always @(posedge clk) begin
    if (rst_n && demap_take) begin
      beats[demap_beat.lane].push_back(demap_beat);
      beat_cycles[demap_beat.lane].push_back(cycle);
    end
  end

  // memory slave with random latency, in order per id
  typedef struct {
    logic [AXI_ID_W-1:0] id;
    logic [AXI_ADDR_W-1:0] addr;
    int beats;
    longint unsigned ready_cycle;
  } burst_t;

  logic [AXI_DATA_W-1:0] memory[logic [AXI_ADDR_W-5:0]];
  bit error_beats[logic [AXI_ADDR_W-5:0]];
  burst_t bursts[2][$];
  burst_t ar_log[$];
  int arready_percent = 100;
  int latency_min = 4;
  int latency_max = 40;
  int rvalid_percent = 100;
  int beat_in_burst[2];
  int active_id = -1;

  always @(posedge clk) begin
    m_axi_arready <= rst_n && (($urandom % 100) < arready_percent);
  end

  bit trace = 1'b0;

  always @(posedge clk) begin
    if (trace && m_axi_arvalid && m_axi_arready)
      $display("%0d AR id %0d addr %h len %0d", cycle, m_axi_arid, m_axi_araddr, m_axi_arlen);
    if (trace && m_axi_rvalid && m_axi_rready)
      $display("%0d R id %0d last %0d resp %0d", cycle, m_axi_rid, m_axi_rlast, m_axi_rresp);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      bursts[0].delete();
      bursts[1].delete();
    end else if (m_axi_arvalid && m_axi_arready) begin
      burst_t burst;
      burst.id = m_axi_arid;
      burst.addr = m_axi_araddr;
      burst.beats = int'(m_axi_arlen) + 1;
      burst.ready_cycle = cycle + longint'(latency_min)
          + longint'($urandom % (latency_max - latency_min + 1));
      ar_log.push_back(burst);
      if (m_axi_arid < 2) bursts[m_axi_arid].push_back(burst);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      m_axi_rvalid <= 1'b0;
      active_id = -1;
      beat_in_burst[0] = 0;
      beat_in_burst[1] = 0;
    end else begin
      if (m_axi_rvalid && m_axi_rready) begin
        m_axi_rvalid <= 1'b0;
        beat_in_burst[active_id]++;
        if (m_axi_rlast) begin
          void'(bursts[active_id].pop_front());
          beat_in_burst[active_id] = 0;
          active_id = -1;
        end
      end
      if (!m_axi_rvalid || m_axi_rready) begin
        if (active_id < 0) begin
          int first;
          int id;
          first = $urandom % 2;
          for (int pick = 0; pick < 2; pick++) begin
            id = (first + pick) % 2;
            if (active_id < 0 && bursts[id].size() != 0 && bursts[id][0].ready_cycle <= cycle) begin
              active_id = id;
            end
          end
        end
        if (active_id >= 0 && (($urandom % 100) < rvalid_percent)) begin
          logic [AXI_ADDR_W-5:0] key;
          key = bursts[active_id][0].addr[AXI_ADDR_W-1:4] + (AXI_ADDR_W - 4)'(beat_in_burst[active_id]);
          m_axi_rvalid <= 1'b1;
          m_axi_rid <= AXI_ID_W'(active_id);
          m_axi_rdata <= memory.exists(key) ? memory[key] : '0;
          m_axi_rresp <= error_beats.exists(key) ? 2'b10 : 2'b00;
          m_axi_rlast <= (beat_in_burst[active_id] == bursts[active_id][0].beats - 1);
        end
      end
    end
  end

  // satellite source
  typedef struct {
    int stream;
    int modcod;
    int cells;
    int send;
    int gap_at;
    int gap_cycles;
  } sat_frame_t;

  logic [31:0] sat_cells[$];
  int sat_idle_percent = 0;

  initial begin
    s_axis_tvalid = 1'b0;
    s_axis_tdata  = '0;
    s_axis_tuser  = '0;
  end

  function automatic logic [31:0] cell_value(int stream, int frame, int index);
    return {8'(index * 3 + frame), 12'(index ^ (stream << 9)), 12'(index + frame * 17)};
  endfunction

  // sends the first `send` cells of a frame, returns the cells it sent
  task automatic sat_send(sat_frame_t frame, int frame_tag, output logic [31:0] sent[$]);
    sent.delete();
    for (int index = 0; index < frame.send; index++) begin
      if (index == frame.gap_at) begin
        s_axis_tvalid <= 1'b0;
        repeat (frame.gap_cycles) @(posedge sat_clk);
      end
      while (($urandom % 100) < sat_idle_percent) begin
        s_axis_tvalid <= 1'b0;
        @(posedge sat_clk);
      end
      s_axis_tvalid <= 1'b1;
      s_axis_tdata  <= cell_value(frame.stream, frame_tag, index);
      s_axis_tuser  <= {3'(frame.stream), 7'(frame.modcod), index == 0};
      @(posedge sat_clk);
      if (s_axis_tready) sent.push_back(cell_value(frame.stream, frame_tag, index));
    end
    s_axis_tvalid <= 1'b0;
  endtask

  // frame starts of the given stream fields back to back, each followed by
  // cells - 1 more cells, from one loop; Verilator's scheduler loses the
  // first cell of a sat_send call made from a loop
  task automatic sat_send_starts(int fields[$], int cells, int modcod);
    foreach (fields[n]) begin
      for (int index = 0; index < cells; index++) begin
        s_axis_tvalid <= 1'b1;
        s_axis_tdata  <= cell_value(fields[n], n, index);
        s_axis_tuser  <= {3'(fields[n]), 7'(modcod), index == 0};
        @(posedge sat_clk);
      end
    end
    s_axis_tvalid <= 1'b0;
  endtask

  // cells presented at the port, so a test can tell that each cell it sent
  // was there
  int unsigned sat_cells_presented = 0;

  always @(posedge sat_clk) begin
    if (s_axis_tvalid) sat_cells_presented++;
  end

  task automatic sat_stray_cell();
    s_axis_tvalid <= 1'b1;
    s_axis_tdata  <= 32'h1234_5678;
    s_axis_tuser  <= '0;
    @(posedge sat_clk);
    s_axis_tvalid <= 1'b0;
  endtask

  // a cell as the demapper must see it: [11:0] I and [31:24] its weight from
  // the received cell, [23:12] Q and [39:32] its weight from the received cell
  // after it in a rotated memory frame (the first for the last), else from
  // the same cell
  function automatic logic [BEAT_PAYLOAD_W-1:0] expected_cell(logic [31:0] cells[$], int position,
                                                              bit rotated);
    logic [31:0] own;
    logic [31:0] partner;
    own = cells[position];
    partner = rotated ? cells[(position+1)%cells.size()] : own;
    return {partner[31:24], own[31:24], partner[23:12], own[11:0]};
  endfunction

  // expected beat streams
  task automatic expect_frame(mgz_lane_e lane, int stream, int subslot, bit is_short, int k_groups,
                              int noise, int set, int bank, logic [31:0] cells[$], bit aborted,
                              int abort_err, int exact_cells);
    mgz_cell_beat_t beat;
    mgz_frame_hdr_t hdr;
    mgz_tbl_word_t word;
    int seen;
    bit rotated;
    rotated = (lane == LANE_MEM) && (tables[bank][set][0][1:0] == 2'd2);
    if (beats[lane].size() == 0) begin
      error($sformatf("lane %0d: no header", lane));
      return;
    end
    beat = beats[lane].pop_front();
    void'(beat_cycles[lane].pop_front());
    hdr = mgz_frame_hdr_t'(beat.payload);
    if (beat.kind != BEAT_HDR)
      error($sformatf("lane %0d: expected HDR, got kind %0d", lane, beat.kind));
    if (hdr.stream != STREAM_W'(stream) || hdr.subslot != SUBSLOT_W'(subslot)
        || hdr.is_short != is_short || hdr.k_groups != GROUP_W'(k_groups)
        || hdr.noise_scale != NOISE_W'(noise) || hdr.reserved != '0) begin
      error($sformatf(
            "lane %0d: header stream %0d subslot %0d short %0d k %0d noise %0d, expected stream %0d subslot %0d short %0d k %0d noise %0d",
            lane,
            hdr.stream,
            hdr.subslot,
            hdr.is_short,
            hdr.k_groups,
            hdr.noise_scale,
            stream,
            subslot,
            is_short,
            k_groups,
            noise
            ));
    end
    for (int index = 0; index < TABLE_WORDS; index++) begin
      if (beats[lane].size() == 0) begin
        error($sformatf("lane %0d: table word %0d missing", lane, index));
        return;
      end
      beat = beats[lane].pop_front();
      void'(beat_cycles[lane].pop_front());
      word = mgz_tbl_word_t'(beat.payload);
      if (beat.kind != BEAT_TBL || word.addr != TWORD_W'(index)
          || word.data != tables[bank][set][index] || beat.last) begin
        error($sformatf(
              "lane %0d: table word %0d is kind %0d addr %0d data %h, expected %h",
              lane,
              index,
              beat.kind,
              word.addr,
              word.data,
              tables[bank][set][index]
              ));
      end
    end
    seen = 0;
    while (beats[lane].size() != 0 && beats[lane][0].kind == BEAT_CELL) begin
      beat = beats[lane].pop_front();
      void'(beat_cycles[lane].pop_front());
      if (seen >= cells.size()) begin
        error($sformatf("lane %0d: cell %0d beyond the %0d sent", lane, seen, cells.size()));
      end else if (beat.payload != expected_cell(cells, seen, rotated)) begin
        error($sformatf(
              "lane %0d: cell %0d is %h, expected %h",
              lane,
              seen,
              beat.payload,
              expected_cell(
                  cells, seen, rotated
              )
              ));
      end
      if (beat.last != (!aborted && seen == cells.size() - 1)) begin
        error($sformatf("lane %0d: cell %0d last flag %0d", lane, seen, beat.last));
      end
      seen++;
    end
    if (aborted) begin
      if (beats[lane].size() == 0 || beats[lane][0].kind != BEAT_ABORT) begin
        error($sformatf("lane %0d: abort missing after %0d cells", lane, seen));
      end else begin
        beat = beats[lane].pop_front();
        void'(beat_cycles[lane].pop_front());
        if (beat.payload[3:0] != 4'(abort_err)) begin
          error($sformatf(
                "lane %0d: abort error code %0d, expected %0d", lane, beat.payload[3:0], abort_err
                ));
        end
      end
      if (exact_cells >= 0 && seen != exact_cells) begin
        error($sformatf(
              "lane %0d: %0d cells before the abort, expected %0d", lane, seen, exact_cells));
      end
    end else if (seen != cells.size()) begin
      error($sformatf("lane %0d: %0d cells, expected %0d", lane, seen, cells.size()));
    end
  endtask

  task automatic expect_event(int kind, int stream, int cause);
    int found;
    found = -1;
    foreach (events[index]) begin
      if (found < 0 && events[index].kind == mgz_evt_e'(kind) && events[index].stream == STREAM_W'(stream)
          && (kind != EVT_DROP || events[index].cause == mgz_drop_e'(cause))) begin
        found = index;
      end
    end
    if (found < 0) begin
      error($sformatf("event kind %0d stream %0d cause %0d not seen", kind, stream, cause));
    end else begin
      events.delete(found);
    end
  endtask

  task automatic expect_alloc(int stream, mgz_lane_e lane, int index, int modcod, int slot, int set,
                              int noise);
    mgz_frame_t frame;
    if (accepted_frames.size() == 0) begin
      error($sformatf("no slot request for stream %0d index %0d", stream, index));
      return;
    end
    frame = accepted_frames.pop_front().frame;
    if (frame.stream != STREAM_W'(stream) || frame.lane != lane || frame.index != INDEX_W'(index)
        || frame.modcod != MODCOD_W'(modcod) || frame.code_slot != CODE_W'(slot)
        || frame.table_set != TSET_W'(set) || frame.noise_scale != NOISE_W'(noise)
        || frame.code_bank != code_active[slot] || frame.table_bank != table_active[set]
        || frame.code != code_hdrs[slot][code_active[slot]]
        || frame.iter_cap != stream_cfg[stream].iter_cap
        || frame.iter_budget != stream_cfg[stream].iter_budget
        || frame.bypass != stream_cfg[stream].bypass) begin
      error($sformatf(
            "slot request stream %0d lane %0d index %0d modcod %0d slot %0d set %0d noise %0d, expected stream %0d lane %0d index %0d modcod %0d slot %0d set %0d noise %0d",
            frame.stream,
            frame.lane,
            frame.index,
            frame.modcod,
            frame.code_slot,
            frame.table_set,
            frame.noise_scale,
            stream,
            lane,
            index,
            modcod,
            slot,
            set,
            noise
            ));
    end
  endtask

  task automatic expect_quiet();
    if (beats[0].size() != 0 || beats[1].size() != 0) begin
      error($sformatf(
            "unexpected beats left: %0d memory, %0d satellite", beats[0].size(), beats[1].size()));
    end
    if (events.size() != 0) begin
      error($sformatf("unexpected events left: first %p", events[0]));
    end
    if (accepted_frames.size() != 0) begin
      error($sformatf("unexpected slot requests left: first %p", accepted_frames[0]));
    end
  endtask

  task automatic wait_idle(int limit = 200000);
    int quiet;
    quiet = 0;
    for (int step = 0; step < limit && quiet < 64; step++) begin
      @(posedge clk);
      quiet = cellin_idle ? quiet + 1 : 0;
    end
    if (quiet < 64) error("engine never went idle");
  endtask

  task automatic clear_logs();
    beats[0].delete();
    beats[1].delete();
    beat_cycles[0].delete();
    beat_cycles[1].delete();
    events.delete();
    accepted_frames.delete();
    bank_uses.delete();
    granted_subslots.delete();
    pool_script.delete();
    ar_log.delete();
    for (int bit_index = 0; bit_index < ERR_CAUSES; bit_index++) err_counts[bit_index] = 0;
  endtask

  task automatic begin_test(string name);
    current_test = name;
    test_errors  = 0;
    clear_logs();
  endtask

  task automatic end_test();
    expect_quiet();
    for (int s = 0; s < STREAMS; s++) begin
      if (next_index_out[s] != INDEX_W'(next_index[s])) begin
        error($sformatf(
              "stream %0d next index %0d, expected %0d", s, next_index_out[s], next_index[s]));
      end
    end
    if (test_errors == 0) begin
      passed++;
      $display("PASS %s", current_test);
    end else begin
      failed++;
      $display("FAIL %s: %0d errors", current_test, test_errors);
    end
  endtask

  `include "tb_cellin_tests.svh"

endmodule
