// backdoor write mirrored in the expected memory
task automatic poke(longint unsigned addr, logic [31:0] value);
  longint unsigned key = addr / BEAT_BYTES;
  logic [DATA_W-1:0] beat = expected_beat(addr);
  beat[32*((addr/4)%(DATA_W/32))+:32] = value;
  shadow[key] = beat;
  u_lpddr.poke_cell(longint'(addr), value);
endtask

task automatic wait_count(ref longint unsigned log[$], input int unsigned size, input string what,
                          input int limit = 5000);
  int waited = 0;
  while (log.size() < size && waited < limit) begin
    @(posedge clk);
    waited++;
  end
  if (log.size() < size) error($sformatf("no %s within %0d cycles", what, limit));
endtask

// one read alone on the port, with its handshake and first valid cycle
task automatic isolated_read(longint unsigned addr, output longint unsigned accept,
                             output longint unsigned first);
  int unsigned ars = ar_log.size();
  int unsigned firsts = r_first_log.size();
  read_burst(addr);
  wait_count(r_first_log, firsts + 1, "read data");
  wait_idle();
  accept = ar_log.size() > ars ? ar_log[ars] : 0;
  first  = r_first_log.size() > firsts ? r_first_log[firsts] : 0;
endtask

// one write alone on the port, optionally with its data ahead of its request,
// accepted once both its request and its last beat are
task automatic isolated_write(longint unsigned addr, bit data_first, output longint unsigned accept,
                              output longint unsigned response);
  int unsigned aws = aw_log.size();
  int unsigned lasts = wlast_log.size();
  int unsigned bs = b_log.size();
  aw_hold = data_first;
  write_burst(addr, random_burst());
  if (data_first) begin
    wait_count(wlast_log, lasts + 1, "write data");
    cycles($urandom_range(12, 1));
    aw_hold = 1'b0;
  end
  wait_count(b_log, bs + 1, "write response");
  wait_idle();
  accept = 0;
  if (aw_log.size() > aws && wlast_log.size() > lasts) begin
    accept = aw_log[aws] > wlast_log[lasts] ? aw_log[aws] : wlast_log[lasts];
  end
  response = b_log.size() > bs ? b_log[bs] : 0;
endtask

function automatic bit refresh_at(longint unsigned at, longint unsigned period,
                                  longint unsigned length);
  return at % period >= period - length;
endfunction

// long random traffic with stalls everywhere, reads of backdoor data during
// the writes, then every written burst and some unwritten ones read back
task automatic test_patterns();
  longint unsigned written[$];
  longint unsigned write_base = 'h0010_0000;
  longint unsigned poke_base = 'h0020_0000;
  longint unsigned blank_base = 'h0030_0000;
  int unsigned reads = 0;
  begin_test("patterns");
  stalls(30);
  for (int unsigned n = 0; n < 64 * 16; n++) poke(poke_base + 4 * n, $urandom);
  fork
    for (int n = 0; n < 300; n++) begin
      longint unsigned addr = write_base + $urandom_range(4095, 0) * BURST_BYTES;
      write_burst(addr, random_burst());
      written.push_back(addr);
      if ($urandom_range(3, 0) == 0) cycles($urandom_range(8, 1));
    end
    for (int n = 0; n < 150; n++) begin
      read_burst(poke_base + $urandom_range(63, 0) * BURST_BYTES);
      reads++;
      if ($urandom_range(3, 0) == 0) cycles($urandom_range(8, 1));
    end
  join
  wait_idle();
  written.shuffle();
  foreach (written[n]) begin
    read_burst(written[n]);
    reads++;
    if (n % 10 == 0) begin
      read_burst(blank_base + $urandom_range(4095, 0) * BURST_BYTES);
      reads++;
    end
  end
  wait_idle();
  if (u_lpddr.bursts_written != 300) error($sformatf("%0d bursts written", u_lpddr.bursts_written));
  if (u_lpddr.bytes_written != 300 * BURST_BYTES) begin
    error($sformatf("%0d bytes written", u_lpddr.bytes_written));
  end
  if (u_lpddr.bursts_read != reads) begin
    error($sformatf("%0d bursts read, expected %0d", u_lpddr.bursts_read, reads));
  end
  if (u_lpddr.bytes_read != reads * BURST_BYTES) begin
    error($sformatf("%0d bytes read, expected %0d", u_lpddr.bytes_read, reads * BURST_BYTES));
  end
  if (u_lpddr.row_hits + u_lpddr.row_misses != 300 + reads) begin
    error(
        $sformatf(
        "%0d hits and %0d misses for %0d bursts", u_lpddr.row_hits, u_lpddr.row_misses, 300 + reads
        ));
  end
  end_test();
endtask

task automatic test_backdoor();
  burst_data_t data = random_burst();
  longint unsigned base = 'h0040_0000;
  longint unsigned blank = 'h0050_0000;
  begin_test("backdoor");
  write_burst(base, data);
  wait_idle();
  for (int unsigned n = 0; n < 16; n++) begin
    logic [31:0] value = u_lpddr.peek_cell(longint'(base + 4 * n));
    if (value !== data[n/4][32*(n%4)+:32]) error($sformatf("peek of cell %0d: 0x%0h", n, value));
  end
  poke(base + 4, 32'h1234_5678);
  poke(base + 60, 32'h9ABC_DEF0);
  poke(blank + 20, 32'h0BAD_F00D);
  read_burst(base);
  read_burst(blank);
  wait_idle();
  if (u_lpddr.peek_cell(longint'(blank + 24)) !== {8'hDD, 24'((blank + 24) >> 2)}) begin
    error("unwritten cell does not hold its fill");
  end
  if (u_lpddr.peek_cell(longint'(base + 5)) !== 32'h1234_5678)
    error("peek of an unaligned address");
  end_test();
endtask

// isolated bursts, each answered exactly at its hit or miss latency, and the
// counts against the bench's own row bookkeeping
task automatic test_latency_rows();
  longint unsigned base = 'h0100_0000;
  longint unsigned accept;
  longint unsigned done;
  int unsigned hit_cycles;
  int unsigned miss_cycles;
  begin_test("latency_rows");
  reset_pulse();
  bench_rows_close();
  bench_hits   = 0;
  bench_misses = 0;
  for (int pass = 0; pass < 2; pass++) begin
    hit_cycles  = pass == 0 ? 20 : 3;
    miss_cycles = pass == 0 ? 40 : 11;
    u_lpddr.set_latency(hit_cycles, miss_cycles);
    for (int n = 0; n < 80; n++) begin
      longint unsigned addr = row_address(
          base, $urandom_range(2, 0), $urandom_range(3, 0), $urandom_range(31, 0)
      );
      bit hit = bench_access(addr);
      longint unsigned expected = (hit ? hit_cycles : miss_cycles) + 1;
      string kind;
      if ($urandom_range(1, 0) == 0) begin
        isolated_read(addr, accept, done);
        kind = "read";
      end else begin
        isolated_write(addr, $urandom_range(1, 0), accept, done);
        kind = "write";
      end
      if (done - accept != expected) begin
        error($sformatf(
              "%s 0x%0h (%s) answered after %0d cycles, expected %0d",
              kind,
              addr,
              hit ? "hit" : "miss",
              done - accept,
              expected
              ));
      end
    end
  end
  if (u_lpddr.row_hits != bench_hits || u_lpddr.row_misses != bench_misses) begin
    error($sformatf(
          "%0d hits and %0d misses, the bench counted %0d and %0d",
          u_lpddr.row_hits,
          u_lpddr.row_misses,
          bench_hits,
          bench_misses
          ));
  end
  if (bench_hits < 20 || bench_misses < 20) begin
    error($sformatf("only %0d hits and %0d misses", bench_hits, bench_misses));
  end
  end_test();
endtask

// pipelined bursts under stalls, where each direction starts in order, so the
// counts follow from the order of the requests
task automatic test_row_counts();
  longint unsigned base = 'h0200_0000;
  longint unsigned addrs[$];
  begin_test("row_counts");
  reset_pulse();
  bench_rows_close();
  bench_hits   = 0;
  bench_misses = 0;
  stalls(25);
  for (int n = 0; n < 200; n++) begin
    longint unsigned addr = row_address(
        base, $urandom_range(3, 0), $urandom_range(7, 0), $urandom_range(31, 0)
    );
    // runs in one row make hits likely
    if (n > 0 && $urandom_range(1, 0) == 0)
      addr = (addrs[$] & ~longint'(ROW_BYTES - 1)) + $urandom_range(31, 0) * BURST_BYTES;
    addrs.push_back(addr);
    write_burst(addr, random_burst());
    void'(bench_access(addr));
  end
  wait_idle();
  addrs.shuffle();
  foreach (addrs[n]) begin
    read_burst(addrs[n]);
    void'(bench_access(addrs[n]));
  end
  wait_idle();
  if (u_lpddr.row_hits != bench_hits || u_lpddr.row_misses != bench_misses) begin
    error($sformatf(
          "%0d hits and %0d misses, the bench counted %0d and %0d",
          u_lpddr.row_hits,
          u_lpddr.row_misses,
          bench_hits,
          bench_misses
          ));
  end
  if (bench_hits < 50 || bench_misses < 50) begin
    error($sformatf("only %0d hits and %0d misses", bench_hits, bench_misses));
  end
  end_test();
endtask

// isolated reads at every phase of the refresh period, then a steady
// stream whose data stops around every window
task automatic test_refresh();
  longint unsigned base = 'h0300_0000;
  longint unsigned period = 300;
  longint unsigned length = 40;
  longint unsigned accept;
  longint unsigned first;
  longint unsigned previous_start;
  int unsigned delayed = 0;
  int unsigned closed_misses = 0;
  int unsigned beat_start;
  int unsigned gaps;
  int unsigned windows;
  int unsigned phases[64] = '{default: 0};
  begin_test("refresh");
  reset_pulse();
  bench_rows_close();
  bench_hits   = 0;
  bench_misses = 0;
  u_lpddr.set_refresh(int'(period), int'(length));
  previous_start = now;
  for (int n = 0; n < 900; n++) begin
    longint unsigned addr = row_address(
        base, $urandom_range(1, 0), $urandom_range(1, 0), $urandom_range(31, 0)
    );
    longint unsigned start;
    bit closed = 1'b0;
    bit hit;
    // then a short period, so that reads are taken at every phase
    if (n == 100) begin
      period = 64;
      length = 8;
      u_lpddr.set_refresh(int'(period), int'(length));
      // windows of the old period may have closed rows until now, and the
      // next window of the new one closes them all
      cycles(2 * int'(period));
      bench_rows_close();
      previous_start = now;
    end
    cycles($urandom_range(n < 100 ? 40 : 7, 0));
    isolated_read(addr, accept, first);
    if (n >= 100) phases[accept%period]++;
    start = accept;
    while (refresh_at(start, period, length)) start++;
    for (longint unsigned at = previous_start + 1; at < start; at++) begin
      if (refresh_at(at, period, length)) closed = 1'b1;
    end
    if (closed) bench_rows_close();
    hit = bench_access(addr);
    if (start != accept) delayed++;
    if (closed && !hit) closed_misses++;
    if (first != start + (hit ? 20 : 40) + 1) begin
      error($sformatf(
            "read accepted at %0d: data at %0d, expected %0d",
            accept,
            first,
            start + (hit ? 20 : 40) + 1
            ));
    end
    previous_start = start;
  end
  foreach (phases[phase]) begin
    if (phases[phase] == 0 && (phase + 1 >= period - length || phase == 0)) begin
      error($sformatf("no read taken at phase %0d, at the edge of a window", phase));
    end
  end
  if (delayed < 5 || closed_misses < 5) begin
    error($sformatf("only %0d reads delayed and %0d rows closed by refresh", delayed, closed_misses
          ));
  end
  if (u_lpddr.row_hits != bench_hits || u_lpddr.row_misses != bench_misses) begin
    error($sformatf(
          "%0d hits and %0d misses, the bench counted %0d and %0d",
          u_lpddr.row_hits,
          u_lpddr.row_misses,
          bench_hits,
          bench_misses
          ));
  end

  // one read every 6 cycles uses two thirds of the data channel
  period = 500;
  length = 80;
  for (int pass = 0; pass < 2; pass++) begin
    u_lpddr.set_refresh(pass == 0 ? int'(period) : 0, int'(length));
    beat_start = r_beat_log.size();
    for (int n = 0; n < 800; n++) begin
      read_burst(row_address(base, 0, 2, n % 32));
      cycles(6);
    end
    wait_idle();
    gaps = 0;
    windows = 0;
    for (int unsigned n = beat_start; n + 1 < r_beat_log.size(); n++) begin
      longint unsigned gap = r_beat_log[n+1] - r_beat_log[n] - 1;
      if (gap >= 12) begin
        longint unsigned window = r_beat_log[n] - r_beat_log[n] % period + period - length;
        gaps++;
        // the gap starts around a window, in the data of bursts started before it
        if (window > r_beat_log[n] + 8) window -= period;
        if (pass == 1 || r_beat_log[n] > window + 40 + 12) begin
          error($sformatf("gap of %0d cycles after a beat at %0d", gap, r_beat_log[n]));
        end
      end
    end
    if (pass == 0) begin
      // no burst starts in a window, so its middle is silent
      for (
          longint unsigned window = r_beat_log[beat_start] - r_beat_log[beat_start] % period +
               period - length;
          window + length + 200 < r_beat_log[$];
          window += period
      ) begin
        if (window < r_beat_log[beat_start] + 50) continue;
        windows++;
        for (int unsigned n = beat_start; n < r_beat_log.size(); n++) begin
          if (r_beat_log[n] >= window + 40 + 12 && r_beat_log[n] <= window + length + 20) begin
            error($sformatf("read beat at %0d, in the window from %0d", r_beat_log[n], window));
            break;
          end
        end
      end
      if (windows < 6 || gaps < windows) begin
        error($sformatf("%0d gaps for %0d windows", gaps, windows));
      end
    end
  end
  u_lpddr.set_refresh(0, 0);
  end_test();
endtask

// every channel held in turn while its traffic waits
task automatic test_holds();
  longint unsigned base = 'h0400_0000;
  int unsigned aws;
  int unsigned ws;
  int unsigned ars;
  int unsigned bs;
  longint unsigned valids;
  begin_test("holds");
  for (int channel = 0; channel < 5; channel++) begin
    @(negedge clk);
    case (channel)
      0: u_lpddr.hold_aw = 1'b1;
      1: u_lpddr.hold_w = 1'b1;
      2: u_lpddr.hold_ar = 1'b1;
      3: u_lpddr.hold_r = 1'b1;
      default: u_lpddr.hold_b = 1'b1;
    endcase
    cycles(2);
    aws = aw_log.size();
    ws = w_beats_taken;
    ars = ar_log.size();
    bs = b_log.size();
    valids = channel == 3 ? rvalid_cycles : bvalid_cycles;
    for (int n = 0; n < 3; n++) begin
      if (channel == 2 || channel == 3) read_burst(base + (channel * 8 + n) * BURST_BYTES);
      else write_burst(base + (channel * 8 + n) * BURST_BYTES, random_burst());
    end
    cycles(300);
    case (channel)
      0: begin
        if (aw_log.size() != aws) error("write request taken under hold_aw");
        if (w_beats_taken != ws + 12) error("write data not taken ahead of its request");
      end
      1: begin
        if (w_beats_taken != ws) error("write data taken under hold_w");
        if (aw_log.size() != aws + 3) error("write requests not taken under hold_w");
      end
      2: if (ar_log.size() != ars) error("read request taken under hold_ar");
      3: begin
        if (rvalid_cycles != valids) error("read data offered under hold_r");
        if (ar_log.size() != ars + 3) error("read requests not taken under hold_r");
      end
      default: begin
        if (bvalid_cycles != valids) error("write response offered under hold_b");
        if (w_beats_taken != ws + 12 || aw_log.size() != aws + 3) begin
          error("write not taken under hold_b");
        end
      end
    endcase
    if (b_log.size() != bs) error("write response under a hold");
    @(negedge clk);
    u_lpddr.hold_aw = 1'b0;
    u_lpddr.hold_w  = 1'b0;
    u_lpddr.hold_ar = 1'b0;
    u_lpddr.hold_r  = 1'b0;
    u_lpddr.hold_b  = 1'b0;
    wait_idle();
  end
  for (int n = 0; n < 40; n++) read_burst(base + n * BURST_BYTES);
  end_test();
endtask

task automatic test_errors_by_address();
  longint unsigned base = 'h0500_0000;
  burst_data_t data = random_burst();
  logic [DATA_W-1:0] old_beat;
  begin_test("errors_by_address");
  stalls(20);
  u_lpddr.inject_write_error(longint'(base + 3 * BURST_BYTES + 20));
  u_lpddr.inject_read_error(longint'(base + 5 * BURST_BYTES + 48));
  old_beat = expected_beat(base + 3 * BURST_BYTES + 16);
  for (int n = 0; n < 8; n++) begin
    write_burst(base + n * BURST_BYTES, n == 3 ? data : random_burst(), n == 3 ? SLVERR : OKAY);
  end
  wait_idle();
  // a failed write leaves memory as it was
  if ({u_lpddr.peek_cell(
          longint'(base + 3 * BURST_BYTES + 28)
      ), u_lpddr.peek_cell(
          longint'(base + 3 * BURST_BYTES + 24)
      ), u_lpddr.peek_cell(
          longint'(base + 3 * BURST_BYTES + 20)
      ), u_lpddr.peek_cell(
          longint'(base + 3 * BURST_BYTES + 16)
      )} !== old_beat) begin
    error("failed write changed memory");
  end
  for (int n = 0; n < 8; n++) read_burst(base + n * BURST_BYTES, n == 5 ? SLVERR : OKAY);
  wait_idle();
  // each injection answers once
  write_burst(base + 3 * BURST_BYTES, data);
  read_burst(base + 5 * BURST_BYTES);
  wait_idle();
  read_burst(base + 3 * BURST_BYTES);
  end_test();
endtask

task automatic test_errors_by_count();
  longint unsigned base = 'h0600_0000;
  begin_test("errors_by_count");
  stalls(20);
  u_lpddr.inject_write_error_nth(3);
  u_lpddr.inject_read_error_nth(5);
  u_lpddr.inject_read_error_nth(6);
  fork
    for (int n = 0; n < 6; n++) begin
      write_burst(base + n * BURST_BYTES, random_burst(), n == 2 ? SLVERR : OKAY);
    end
    for (int n = 0; n < 8; n++) begin
      read_burst(base + 'h1000 + n * BURST_BYTES, n == 4 || n == 5 ? SLVERR : OKAY);
    end
  join
  wait_idle();
  for (int n = 0; n < 6; n++) read_burst(base + n * BURST_BYTES);
  end_test();
endtask

// each rule broken once, reported and counted by the model without stopping
task automatic test_violations();
  longint unsigned base = 'h0700_0000;
  request_t request;
  burst_data_t data = random_burst();
  logic [DATA_W/8-1:0] strobe[4] = '{default: '1};
  begin_test("violations");
  u_lpddr.expect_violations = 1'b1;

  // misaligned read and write
  send_read(burst_request(base + 'h10), 4, OKAY);
  expected_rules[RULE_ALIGN]++;
  send_write(burst_request(base + 'h120), data, strobe, 4, OKAY);
  expected_rules[RULE_ALIGN]++;
  wait_idle();
  if (u_lpddr.peek_cell(
          longint'(base + 'h120)
      ) !== data[0][31:0] || u_lpddr.peek_cell(
          longint'(base + 'h15C)
      ) !== data[3][127:96]) begin
    error("misaligned write not stored at its beats");
  end

  // wrong lengths
  request = burst_request(base + 'h300);
  request.len = 8'd1;
  send_write(request, data, strobe, 2, OKAY);
  expected_rules[RULE_LEN]++;
  expected_rules[RULE_LAST]++;
  wait_idle();
  send_read(request, 2, OKAY);
  expected_rules[RULE_LEN]++;
  read_burst(base + 'h300);

  // partial strobes
  strobe[1] = 16'h00FF;
  strobe[3] = 16'hF0F0;
  send_write(burst_request(base + 'h400), random_burst(), strobe, 4, OKAY);
  expected_rules[RULE_STROBE]++;
  wait_idle();
  read_burst(base + 'h400);

  // burst type, size and a second id
  request = burst_request(base + 'h500);
  request.burst = 2'b00;
  send_read(request, 4, OKAY);
  expected_rules[RULE_BURST]++;
  request = burst_request(base + 'h500);
  request.size = 3'd3;
  send_read(request, 4, OKAY);
  expected_rules[RULE_SIZE]++;
  request = burst_request(base + 'h500);
  request.id = 4'd3;
  send_read(request, 4, OKAY);
  expected_rules[RULE_ID]++;
  wait_idle();
  u_lpddr.expect_violations = 1'b0;
  end_test();
endtask

task automatic test_outstanding();
  longint unsigned base = 'h0800_0000;
  int unsigned ars;
  begin_test("outstanding");
  for (int unsigned n = 0; n < 80 * 16; n++) poke(base + 4 * n, $urandom);
  rready_hold = 1'b1;
  ars = ar_log.size();
  for (int n = 0; n < 80; n++) read_burst(base + n * BURST_BYTES);
  cycles(400);
  if (ar_log.size() - ars != 64) error($sformatf("%0d reads accepted", ar_log.size() - ars));
  if (u_lpddr.reads_outstanding != 64) begin
    error($sformatf("%0d reads outstanding", u_lpddr.reads_outstanding));
  end
  rready_hold = 1'b0;
  wait_idle();
  if (ar_log.size() - ars != 80) error($sformatf("%0d reads accepted", ar_log.size() - ars));
  end_test();
endtask

// a reset drops the bursts in flight and keeps the memory
task automatic test_reset();
  longint unsigned base = 'h0900_0000;
  longint unsigned addrs[$];
  burst_data_t datas[$];
  int unsigned bs;
  int unsigned answered;
  begin_test("reset");
  stalls(30);
  bs = b_log.size();
  for (int n = 0; n < 40; n++) begin
    addrs.push_back(base + n * BURST_BYTES);
    datas.push_back(random_burst());
    write_burst(addrs[$], datas[$]);
    read_burst(base + 'h10000 + n * BURST_BYTES);
  end
  cycles(150);
  answered = b_log.size() - bs;
  reset_pulse();
  if (!u_lpddr.idle()) error("bursts left after reset");
  if (answered == 0 || answered == 40)
    error($sformatf("%0d writes answered before reset", answered));
  for (int unsigned n = 0; n < answered; n++) begin
    for (int unsigned word = 0; word < 16; word++) begin
      if (u_lpddr.peek_cell(
              longint'(addrs[n] + 4 * word)
          ) !== datas[n][word/4][32*(word%4)+:32]) begin
        error($sformatf("write %0d lost in reset", n));
        break;
      end
    end
  end
  for (int n = 0; n < 10; n++) begin
    write_burst(base + 'h20000 + n * BURST_BYTES, random_burst());
  end
  wait_idle();
  for (int n = 0; n < 10; n++) read_burst(base + 'h20000 + n * BURST_BYTES);
  for (int unsigned n = 0; n < answered; n++) read_burst(addrs[n]);
  end_test();
endtask

// a write and a read of the same burst taken in one cycle, where the write
// starts first and the read returns the new data
task automatic test_same_cycle();
  longint unsigned base = 'h0A00_0000;
  int unsigned aws;
  int unsigned ars;
  int unsigned lasts;
  begin_test("same_cycle");
  for (int n = 0; n < 20; n++) begin
    longint unsigned addr = base + n * BURST_BYTES;
    aws = aw_log.size();
    ars = ar_log.size();
    lasts = wlast_log.size();
    aw_hold = 1'b1;
    write_burst(addr, random_burst());
    wait_count(wlast_log, lasts + 1, "write data");
    aw_hold = 1'b0;
    read_burst(addr);
    wait_idle();
    if (aw_log.size() != aws + 1 || ar_log.size() != ars + 1 || aw_log[aws] != ar_log[ars]) begin
      error("write request and read not taken in the same cycle");
    end
  end
  end_test();
endtask

// reads and writes at once under stalls and refresh, with every start
// worked out from the handshake times by the bench's own rules: in order in
// each direction, one a cycle, none in a window, and a write ahead of a read
task automatic test_mixed_rows();
  longint unsigned base = 'h0B00_0000;
  longint unsigned period = 250;
  longint unsigned length = 30;
  longint unsigned write_addrs[$];
  longint unsigned read_addrs[$];
  longint unsigned write_starts[$];
  longint unsigned read_starts[$];
  longint unsigned previous;
  int unsigned aws;
  int unsigned lasts;
  int unsigned ars;
  int unsigned firsts;
  int unsigned bs;
  int unsigned next_write = 0;
  int unsigned next_read = 0;
  begin_test("mixed_rows");
  reset_pulse();
  bench_rows_close();
  bench_hits   = 0;
  bench_misses = 0;
  stalls(20);
  u_lpddr.set_refresh(int'(period), int'(length));
  aws = aw_log.size();
  lasts = wlast_log.size();
  ars = ar_log.size();
  firsts = r_first_log.size();
  bs = b_log.size();
  previous = now;
  fork
    for (int n = 0; n < 300; n++) begin
      longint unsigned addr = row_address(
          base, $urandom_range(3, 0), $urandom_range(3, 0), $urandom_range(31, 0)
      );
      write_addrs.push_back(addr);
      write_burst(addr, random_burst());
      if ($urandom_range(3, 0) == 0) cycles($urandom_range(6, 1));
    end
    for (int n = 0; n < 300; n++) begin
      longint unsigned addr = row_address(
          base + 'h10_0000, $urandom_range(3, 0), $urandom_range(3, 0), $urandom_range(31, 0)
      );
      read_addrs.push_back(addr);
      read_burst(addr);
      if ($urandom_range(3, 0) == 0) cycles($urandom_range(6, 1));
    end
  join
  wait_idle();

  // starts in each direction
  for (int unsigned n = 0; n < 300; n++) begin
    longint unsigned start = aw_log[aws+n] > wlast_log[lasts+n] ? aw_log[aws+n] :
        wlast_log[lasts+n];
    if (n > 0 && start <= write_starts[n-1]) start = write_starts[n-1] + 1;
    while (refresh_at(start, period, length)) start++;
    write_starts.push_back(start);
    start = ar_log[ars+n];
    if (n > 0 && start <= read_starts[n-1]) start = read_starts[n-1] + 1;
    while (refresh_at(start, period, length)) start++;
    read_starts.push_back(start);
  end

  // both directions merged, rows closed by every window between starts
  while (next_write < 300 || next_read < 300) begin
    bit take_write = next_read == 300 ||
        (next_write < 300 && write_starts[next_write] <= read_starts[next_read]);
    longint unsigned start = take_write ? write_starts[next_write] : read_starts[next_read];
    longint unsigned latency;
    for (longint unsigned at = previous + 1; at < start; at++) begin
      if (refresh_at(at, period, length)) begin
        bench_rows_close();
        break;
      end
    end
    latency = bench_access(take_write ? write_addrs[next_write] : read_addrs[next_read]) ? 20 : 40;
    // no answer ahead of its latency
    if (take_write && b_log[bs+next_write] < start + latency + 1) begin
      error($sformatf(
            "write %0d answered at %0d, started at %0d", next_write, b_log[bs+next_write], start));
    end
    if (!take_write && r_first_log[firsts+next_read] < start + latency + 1) begin
      error($sformatf(
            "read %0d answered at %0d, started at %0d",
            next_read,
            r_first_log[firsts+next_read],
            start
            ));
    end
    previous = start;
    if (take_write) next_write++;
    else next_read++;
  end
  if (u_lpddr.row_hits != bench_hits || u_lpddr.row_misses != bench_misses) begin
    error($sformatf(
          "%0d hits and %0d misses, the bench counted %0d and %0d",
          u_lpddr.row_hits,
          u_lpddr.row_misses,
          bench_hits,
          bench_misses
          ));
  end
  u_lpddr.set_refresh(0, 0);
  end_test();
endtask

initial begin
  if (!$value$plusargs("seed=%d", seed)) seed = 1;
  void'($urandom(seed));
  rst_n = 1'b0;
  cycles(4);
  @(negedge clk);
  rst_n = 1'b1;
  cycles(2);
  if (u_lpddr.cycle != now) begin
    $display("FAIL setup: model cycle %0d, bench cycle %0d", u_lpddr.cycle, now);
    failed++;
  end

  test_patterns();
  test_backdoor();
  test_latency_rows();
  test_row_counts();
  test_mixed_rows();
  test_refresh();
  test_holds();
  test_errors_by_address();
  test_errors_by_count();
  test_violations();
  test_outstanding();
  test_reset();
  test_same_cycle();

  $display("%0d passed, %0d failed", passed, failed);
  if (failed != 0) $fatal(1, "lpddr model tests failed");
  $finish;
end
