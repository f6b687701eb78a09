`timescale 1ps / 1ps

module tb_lpddr_selftest;

  localparam int unsigned ID_W = 4;
  localparam int unsigned ADDR_W = 40;
  localparam int unsigned DATA_W = 128;
  localparam int unsigned BANKS = 8;
  localparam int unsigned ROW_BYTES = 2048;
  localparam int unsigned CORE_PERIOD = 2222;
  localparam longint unsigned WATCHDOG_CYCLES = 3_000_000;
  localparam int unsigned BEAT_BYTES = DATA_W / 8;
  localparam int unsigned BURST_BYTES = 4 * BEAT_BYTES;
  localparam longint unsigned BANK_SPAN = longint'(ROW_BYTES) * BANKS;
  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;

  // rule numbers of the model's violation counters
  localparam int RULE_BURST = 0;
  localparam int RULE_LEN = 1;
  localparam int RULE_SIZE = 2;
  localparam int RULE_ALIGN = 3;
  localparam int RULE_STROBE = 4;
  localparam int RULE_LAST = 5;
  localparam int RULE_ID = 6;
  localparam int RULES = 9;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #(CORE_PERIOD / 2) clk = !clk;

  logic [ID_W-1:0] awid;
  logic [ADDR_W-1:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic awvalid;
  logic awready;
  logic [DATA_W-1:0] wdata;
  logic [DATA_W/8-1:0] wstrb;
  logic wlast;
  logic wvalid;
  logic wready;
  logic [ID_W-1:0] bid;
  logic [1:0] bresp;
  logic bvalid;
  logic bready;
  logic [ID_W-1:0] arid;
  logic [ADDR_W-1:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic arvalid;
  logic arready;
  logic [ID_W-1:0] rid;
  logic [DATA_W-1:0] rdata;
  logic [1:0] rresp;
  logic rlast;
  logic rvalid;
  logic rready;

  tb_lpddr #(
      .ID_W     (ID_W),
      .ADDR_W   (ADDR_W),
      .DATA_W   (DATA_W),
      .BANKS    (BANKS),
      .ROW_BYTES(ROW_BYTES)
  ) u_lpddr (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_ddr_awid   (awid),
      .s_ddr_awaddr (awaddr),
      .s_ddr_awlen  (awlen),
      .s_ddr_awsize (awsize),
      .s_ddr_awburst(awburst),
      .s_ddr_awcache(4'b0011),
      .s_ddr_awprot (3'b000),
      .s_ddr_awvalid(awvalid),
      .s_ddr_awready(awready),
      .s_ddr_wdata  (wdata),
      .s_ddr_wstrb  (wstrb),
      .s_ddr_wlast  (wlast),
      .s_ddr_wvalid (wvalid),
      .s_ddr_wready (wready),
      .s_ddr_bid    (bid),
      .s_ddr_bresp  (bresp),
      .s_ddr_bvalid (bvalid),
      .s_ddr_bready (bready),
      .s_ddr_arid   (arid),
      .s_ddr_araddr (araddr),
      .s_ddr_arlen  (arlen),
      .s_ddr_arsize (arsize),
      .s_ddr_arburst(arburst),
      .s_ddr_arcache(4'b0011),
      .s_ddr_arprot (3'b000),
      .s_ddr_arvalid(arvalid),
      .s_ddr_arready(arready),
      .s_ddr_rid    (rid),
      .s_ddr_rdata  (rdata),
      .s_ddr_rresp  (rresp),
      .s_ddr_rlast  (rlast),
      .s_ddr_rvalid (rvalid),
      .s_ddr_rready (rready)
  );

  typedef logic [3:0][DATA_W-1:0] burst_data_t;

  typedef struct {
    logic [ID_W-1:0]   id;
    logic [ADDR_W-1:0] addr;
    logic [7:0]        len;
    logic [2:0]        size;
    logic [1:0]        burst;
  } request_t;

  typedef struct {
    logic [DATA_W-1:0]   data;
    logic [DATA_W/8-1:0] strobe;
    logic                last;
  } write_beat_t;

  typedef struct {
    logic [ID_W-1:0] id;
    int unsigned     beats;
    burst_data_t     data;
    logic [1:0]      resp;
    bit              check_data;
  } read_expect_t;

  typedef struct {
    logic [ID_W-1:0] id;
    logic [1:0]      resp;
    longint unsigned addr;
    int unsigned     beats;
  } write_expect_t;

  // master behaviour
  int unsigned aw_gap_pct = 0;
  int unsigned w_gap_pct = 0;
  int unsigned ar_gap_pct = 0;
  int unsigned rready_low_pct = 0;
  int unsigned bready_low_pct = 0;
  bit aw_hold = 1'b0;
  bit rready_hold = 1'b0;

  request_t aw_pending[$];
  write_beat_t w_pending[$];
  request_t ar_pending[$];
  read_expect_t r_expect[$];
  write_expect_t b_expect[$];
  int unsigned r_beat = 0;
  bit r_first_seen = 1'b0;

  // handshake times, in edges since time 0 as the model counts them
  longint unsigned now = 0;
  longint unsigned aw_log[$];
  longint unsigned wlast_log[$];
  longint unsigned ar_log[$];
  longint unsigned r_first_log[$];
  longint unsigned r_beat_log[$];
  longint unsigned b_log[$];
  longint unsigned w_beats_taken = 0;
  longint unsigned read_bursts_done = 0;
  longint unsigned rvalid_cycles = 0;
  longint unsigned bvalid_cycles = 0;
  longint unsigned beats_checked = 0;

  // expected memory, one entry a beat, absent where never written
  logic [DATA_W-1:0] shadow[longint unsigned];
  bit unknown_beat[longint unsigned];

  int unsigned seed = 1;
  int passed = 0;
  int failed = 0;
  int test_errors = 0;
  string current_test = "";
  int violations_start = 0;
  int rules_start[RULES];
  int expected_rules[RULES];

  always @(posedge clk) now <= now + 1;

  always @(posedge clk) begin
    if (now > WATCHDOG_CYCLES) begin
      $display("FAIL %s: cycle watchdog expired", current_test);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "watchdog");
    end
  end

  task automatic error(string message);
    test_errors++;
    if (test_errors <= 10) $display("  error in %s at cycle %0d: %s", current_test, now, message);
  endtask

  function automatic bit chance(int unsigned pct);
    if (pct == 0) return 1'b0;
    return $urandom_range(99, 0) < pct;
  endfunction

  // the fill of never written memory, as the model documents it
  function automatic logic [DATA_W-1:0] fill_beat(longint unsigned addr);
    logic [DATA_W-1:0] beat;
    for (int unsigned word = 0; word < DATA_W / 32; word++) begin
      longint unsigned byte_addr = (addr / BEAT_BYTES) * BEAT_BYTES + 4 * word;
      beat[32*word+:32] = {8'hDD, 24'(byte_addr >> 2)};
    end
    return beat;
  endfunction

  function automatic logic [DATA_W-1:0] expected_beat(longint unsigned addr);
    longint unsigned key = addr / BEAT_BYTES;
    return shadow.exists(key) ? shadow[key] : fill_beat(addr);
  endfunction

  function automatic logic [DATA_W-1:0] random_beat();
    logic [DATA_W-1:0] beat;
    for (int unsigned word = 0; word < DATA_W / 32; word++) beat[32*word+:32] = $urandom;
    return beat;
  endfunction

  function automatic burst_data_t random_burst();
    burst_data_t data;
    for (int n = 0; n < 4; n++) data[n] = random_beat();
    return data;
  endfunction

  // master and monitors
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      awvalid <= 1'b0;
      wvalid  <= 1'b0;
      arvalid <= 1'b0;
      rready  <= 1'b0;
      bready  <= 1'b0;
      r_beat = 0;
      r_first_seen = 1'b0;
    end else begin
      if (awvalid && awready) begin
        void'(aw_pending.pop_front());
        aw_log.push_back(now);
      end
      if (!awvalid || awready) begin
        if (aw_pending.size() != 0 && !aw_hold && !chance(aw_gap_pct)) begin
          awvalid <= 1'b1;
          awid <= aw_pending[0].id;
          awaddr <= aw_pending[0].addr;
          awlen <= aw_pending[0].len;
          awsize <= aw_pending[0].size;
          awburst <= aw_pending[0].burst;
        end else begin
          awvalid <= 1'b0;
        end
      end

      if (wvalid && wready) begin
        void'(w_pending.pop_front());
        w_beats_taken++;
        if (wlast) wlast_log.push_back(now);
      end
      if (!wvalid || wready) begin
        if (w_pending.size() != 0 && !chance(w_gap_pct)) begin
          wvalid <= 1'b1;
          wdata  <= w_pending[0].data;
          wstrb  <= w_pending[0].strobe;
          wlast  <= w_pending[0].last;
        end else begin
          wvalid <= 1'b0;
        end
      end

      if (arvalid && arready) begin
        void'(ar_pending.pop_front());
        ar_log.push_back(now);
      end
      if (!arvalid || arready) begin
        if (ar_pending.size() != 0 && !chance(ar_gap_pct)) begin
          arvalid <= 1'b1;
          arid <= ar_pending[0].id;
          araddr <= ar_pending[0].addr;
          arlen <= ar_pending[0].len;
          arsize <= ar_pending[0].size;
          arburst <= ar_pending[0].burst;
        end else begin
          arvalid <= 1'b0;
        end
      end

      if (rvalid) rvalid_cycles++;
      if (rvalid && !r_first_seen) begin
        r_first_log.push_back(now);
        r_first_seen = 1'b1;
      end
      if (rvalid && rready) begin
        r_beat_log.push_back(now);
        if (r_expect.size() == 0) begin
          error("read beat with no read outstanding");
        end else begin
          read_expect_t expect_burst;
          expect_burst = r_expect[0];
          if (rid !== expect_burst.id)
            error($sformatf("rid %0d, expected %0d", rid, expect_burst.id));
          if (rresp !== expect_burst.resp) begin
            error($sformatf("rresp %0d, expected %0d on beat %0d", rresp, expect_burst.resp, r_beat
                  ));
          end
          if (rlast !== (r_beat + 1 == expect_burst.beats)) begin
            error($sformatf("rlast %0b on beat %0d of %0d", rlast, r_beat, expect_burst.beats));
          end
          if (expect_burst.check_data) begin
            beats_checked++;
            if (rdata !== expect_burst.data[r_beat]) begin
              error($sformatf(
                    "read beat %0d: 0x%0h, expected 0x%0h", r_beat, rdata, expect_burst.data[r_beat]
                    ));
            end
          end
          r_beat++;
          if (r_beat == expect_burst.beats) begin
            void'(r_expect.pop_front());
            r_beat = 0;
            r_first_seen = 1'b0;
            read_bursts_done++;
          end
        end
      end
      rready <= !rready_hold && !chance(rready_low_pct);

      if (bvalid) bvalid_cycles++;
      if (bvalid && bready) begin
        b_log.push_back(now);
        if (b_expect.size() == 0) begin
          error("write response with no write outstanding");
        end else begin
          write_expect_t expect_resp;
          expect_resp = b_expect.pop_front();
          if (bresp !== expect_resp.resp) begin
            error(
                $sformatf(
                "bresp %0d, expected %0d (response %0d)", bresp, expect_resp.resp, b_log.size() - 1
                ));
          end
          if (bid !== expect_resp.id)
            error($sformatf("bid %0d, expected %0d", bid, expect_resp.id));
        end
      end
      bready <= !chance(bready_low_pct);
    end
  end

  // traffic
  function automatic request_t burst_request(longint unsigned addr);
    request_t request;
    request.id = '0;
    request.addr = ADDR_W'(addr);
    request.len = 8'd3;
    request.size = 3'd4;
    request.burst = 2'b01;
    return request;
  endfunction

  task automatic send_write(request_t request, burst_data_t data, logic [DATA_W/8-1:0] strobe[4],
                            int unsigned beats, logic [1:0] resp);
    write_expect_t expect_resp;
    aw_pending.push_back(request);
    for (int unsigned n = 0; n < beats; n++) begin
      write_beat_t beat;
      longint unsigned key = ((longint'(request.addr) / BEAT_BYTES) + n);
      beat.data   = data[n];
      beat.strobe = strobe[n];
      beat.last   = n + 1 == beats;
      w_pending.push_back(beat);
      if (resp == OKAY && strobe[n] == '1) begin
        shadow[key] = data[n];
        if (unknown_beat.exists(key)) unknown_beat.delete(key);
      end else if (resp == OKAY && !unknown_beat.exists(key)) begin
        logic [DATA_W-1:0] merged = expected_beat(key * BEAT_BYTES);
        for (int unsigned lane = 0; lane < BEAT_BYTES; lane++) begin
          if (strobe[n][lane]) merged[8*lane+:8] = data[n][8*lane+:8];
        end
        shadow[key] = merged;
      end
    end
    expect_resp.id = request.id;
    expect_resp.resp = resp;
    expect_resp.addr = longint'(request.addr);
    expect_resp.beats = beats;
    b_expect.push_back(expect_resp);
  endtask

  task automatic write_burst(longint unsigned addr, burst_data_t data, logic [1:0] resp = OKAY);
    logic [DATA_W/8-1:0] strobe[4] = '{default: '1};
    send_write(burst_request(addr), data, strobe, 4, resp);
  endtask

  task automatic send_read(request_t request, int unsigned beats, logic [1:0] resp);
    read_expect_t expect_burst;
    expect_burst.id = request.id;
    expect_burst.beats = beats;
    expect_burst.resp = resp;
    expect_burst.check_data = resp == OKAY;
    for (int unsigned n = 0; n < beats && n < 4; n++) begin
      longint unsigned addr = (longint'(request.addr) / BEAT_BYTES + n) * BEAT_BYTES;
      if (unknown_beat.exists(addr / BEAT_BYTES)) expect_burst.check_data = 1'b0;
      expect_burst.data[n] = expected_beat(addr);
    end
    ar_pending.push_back(request);
    r_expect.push_back(expect_burst);
  endtask

  task automatic read_burst(longint unsigned addr, logic [1:0] resp = OKAY);
    send_read(burst_request(addr), 4, resp);
  endtask

  function automatic bit traffic_done();
    return aw_pending.size() == 0 && w_pending.size() == 0 && ar_pending.size() == 0 &&
        r_expect.size() == 0 && b_expect.size() == 0 && u_lpddr.idle();
  endfunction

  task automatic wait_idle(int limit = 200000);
    int waited = 0;
    while (!traffic_done() && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (!traffic_done()) begin
      error($sformatf(
            "traffic not done after %0d cycles (%0d writes, %0d reads due)",
            limit,
            b_expect.size(),
            r_expect.size()
            ));
    end
    repeat (2) @(posedge clk);
  endtask

  task automatic cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic quiet();
    u_lpddr.set_stalls(0, 0, 0, 0, 0);
    aw_gap_pct = 0;
    w_gap_pct = 0;
    ar_gap_pct = 0;
    rready_low_pct = 0;
    bready_low_pct = 0;
  endtask

  task automatic stalls(int pct);
    u_lpddr.set_stalls(pct, pct, pct, pct, pct);
    aw_gap_pct = pct;
    w_gap_pct = pct;
    ar_gap_pct = pct;
    rready_low_pct = pct;
    bready_low_pct = pct;
  endtask

  // in-flight bursts are lost in a reset, so their beats are no longer known
  task automatic reset_pulse();
    @(negedge clk);
    rst_n = 1'b0;
    foreach (b_expect[n]) begin
      for (int unsigned beat = 0; beat < b_expect[n].beats; beat++) begin
        unknown_beat[b_expect[n].addr/BEAT_BYTES+beat] = 1'b1;
      end
    end
    aw_pending.delete();
    w_pending.delete();
    ar_pending.delete();
    r_expect.delete();
    b_expect.delete();
    cycles(3);
    @(negedge clk);
    rst_n = 1'b1;
    cycles(2);
  endtask

  // independent open-row bookkeeping
  bit bench_row_open[BANKS];
  longint unsigned bench_row[BANKS];
  longint unsigned bench_hits = 0;
  longint unsigned bench_misses = 0;

  function automatic void bench_rows_close();
    foreach (bench_row_open[bank]) bench_row_open[bank] = 1'b0;
  endfunction

  function automatic bit bench_access(longint unsigned addr);
    int unsigned bank = int'((addr / ROW_BYTES) % BANKS);
    longint unsigned row = addr / BANK_SPAN;
    if (bench_row_open[bank] && bench_row[bank] == row) begin
      bench_hits++;
      return 1'b1;
    end
    bench_row_open[bank] = 1'b1;
    bench_row[bank] = row;
    bench_misses++;
    return 1'b0;
  endfunction

  function automatic longint unsigned row_address(longint unsigned base, int unsigned row,
                                                  int unsigned bank, int unsigned column);
    return base + row * BANK_SPAN + bank * ROW_BYTES + column * BURST_BYTES;
  endfunction

  task automatic begin_test(string name);
    current_test = name;
    test_errors = 0;
    violations_start = u_lpddr.violations;
    for (int rule = 0; rule < RULES; rule++) begin
      rules_start[rule] = u_lpddr.rule_violations[rule];
      expected_rules[rule] = 0;
    end
    quiet();
    u_lpddr.set_latency(20, 40);
    u_lpddr.set_refresh(0, 0);
    u_lpddr.clear_counters();
  endtask

  task automatic end_test();
    int total = 0;
    wait_idle();
    for (int rule = 0; rule < RULES; rule++) begin
      total += expected_rules[rule];
      if (u_lpddr.rule_violations[rule] - rules_start[rule] != expected_rules[rule]) begin
        error($sformatf(
              "rule %0d: %0d violations, expected %0d",
              rule,
              u_lpddr.rule_violations[rule] - rules_start[rule],
              expected_rules[rule]
              ));
      end
    end
    if (u_lpddr.violations - violations_start != total) begin
      error($sformatf("%0d violations, expected %0d", u_lpddr.violations - violations_start, total
            ));
    end
    if (test_errors == 0) begin
      passed++;
      $display("PASS %s", current_test);
    end else begin
      failed++;
      $display("FAIL %s: %0d errors", current_test, test_errors);
    end
  endtask

  `include "tb_lpddr_tests.svh"

endmodule
