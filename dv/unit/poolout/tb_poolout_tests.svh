int passed = 0;
int failed = 0;
int test_errors = 0;
int errors_in_tests = 0;

string current_test = "reset";
longint unsigned test_start = 0;

// a test that stops making progress fails here rather than hanging the run
always @(posedge clk) begin
  if (cycle - test_start > WATCHDOG_CYCLES) begin
    $display("FAIL %s watchdog after %0d cycles", current_test, WATCHDOG_CYCLES);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "watchdog");
  end
end

task automatic begin_test(input string name);
  current_test = name;
  test_start   = cycle;
  test_errors  = errors;
  $display("-- %s", name);
endtask

task automatic end_test(input string name);
  errors_in_tests += errors - test_errors;
  if (errors == test_errors) begin
    passed++;
    $display("PASS %s", name);
  end else begin
    failed++;
    $display("FAIL %s (%0d errors)", name, errors - test_errors);
  end
endtask

task automatic configure();
  global_cfg = '0;
  global_cfg.enable = 1'b1;
  for (int s = 0; s < STREAMS; s++) begin
    stream_cfg[s] = '0;
    stream_cfg[s].enable = 1'b1;
    stream_cfg[s].source = LANE_MEM;
    stream_cfg[s].slot_quota = QUOTA_W'(QUOTA_MAX);
    stream_cfg[s].out_ring_base = RING_BASE + AXI_ADDR_W'(s) * 40'h100_0000;
    stream_cfg[s].out_ring_size = INDEX_W'(RING_SIZE);
    stream_cfg[s].out_rd_index = INDEX_W'(tb_wr_index[s]);
    ring_frozen[s] = 0;
  end
endtask

function automatic bit all_drained();
  for (int s = 0; s < STREAMS; s++) begin
    if (expect_records[s].size() != 0) return 0;
  end
  for (int i = 0; i < SUBSLOTS; i++) begin
    if (tb_busy[i]) return 0;
  end
  return bch_expect.size() == 0 && pool_idle && out_idle;
endfunction

task automatic wait_drained(input string name);
  longint unsigned start;
  start = cycle;
  while (!all_drained()) begin
    @(negedge clk);
    if (cycle - start > WATCHDOG_CYCLES) begin
      fail($sformatf("%s: watchdog, the pool did not drain", name));
      $display("FAIL %s watchdog", name);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "watchdog");
    end
  end
  repeat (4) @(negedge clk);
  foreach (release_expect[key]) begin
    if (release_expect[key] != 0) fail($sformatf("%s: banks %h never released", name, key));
  end
  if (evt_frame_out != records_checked) begin
    fail($sformatf("%s: %0d frame-out events for %0d records", name, evt_frame_out, records_checked
         ));
  end
  if (evt_record_lost != expect_record_lost || err_record_write != expect_record_lost) begin
    fail($sformatf(
         "%s: %0d lost events and %0d error pulses for %0d lost records",
         name,
         evt_record_lost,
         err_record_write,
         expect_record_lost
         ));
  end
  if (evt_frame_error != expect_frame_error) begin
    fail($sformatf(
         "%s: %0d frame-error events for %0d error records",
         name,
         evt_frame_error,
         expect_frame_error
         ));
  end
endtask

// slot placement and quotas against the model, frames ended by abort
task automatic test_alloc_rules();
  int held_subslots[$];
  begin_test("alloc_rules");
  for (int round = 0; round < 6; round++) begin
    for (int s = 0; s < STREAMS; s++) begin
      stream_cfg[s].slot_quota = QUOTA_W'($urandom_range(0, 7));
      stream_cfg[s].source = (round % 2 == 1 && s == 0) ? LANE_SAT : LANE_MEM;
    end
    for (int op = 0; op < 120; op++) begin
      if (held_subslots.size() == 0 || $urandom_range(0, 9) < 6) begin
        mgz_frame_t frame;
        bit granted;
        int sub;
        frame = make_frame(
            $urandom_range(
                0, STREAMS - 1
            ),
            $urandom_range(
                0, 3
            ) != 0,
            mgz_lane_e'($urandom_range(
                0, 1
            )),
            1'b0
        );
        request_slot(frame, PLAN_ABORT, granted, sub);
        if (granted) held_subslots.push_back(sub);
      end else begin
        int pick;
        pick = $urandom_range(0, held_subslots.size() - 1);
        end_frame(held_subslots[pick], CHUNK_END_ABORT);
        held_subslots.delete(pick);
      end
      repeat (3) @(negedge clk);
      for (int s = 0; s < STREAMS; s++) begin
        if (stream_room[s] != model_below_quota(s)) begin
          fail($sformatf("stream %0d room %0d, model %0d", s, stream_room[s], model_below_quota(s)
               ));
        end
      end
      if (slot_free != !all_slots_taken()) begin
        fail($sformatf(
             "whole-slot-free flag %0d with every slot taken %0d", slot_free, all_slots_taken()));
      end
    end
  end
  while (held_subslots.size() != 0) begin
    end_frame(held_subslots.pop_front(), CHUNK_END_ABORT);
  end
  configure();
  wait_drained("alloc_rules");
  end_test("alloc_rules");
endtask

function automatic bit all_slots_taken();
  for (int s = 0; s < SLOTS; s++) begin
    bit any;
    any = 0;
    for (int q = 0; q < 4; q++) any |= tb_busy[4*s+q];
    if (!any) return 0;
  end
  return 1;
endfunction

// mixed frames through decoder, BCH and output, every record compared
task automatic test_flow(input int frames);
  int sub;
  begin_test("flow_mixed");
  split_hd_writes = 1;
  for (int n = 0; n < frames; n++) begin
    plan_e plan;
    case ($urandom_range(
        0, 19
    ))
      0: plan = PLAN_BITDI_ERROR;
      1: plan = PLAN_SEQ_ERROR;
      2: plan = PLAN_ABORT;
      3: plan = PLAN_BYPASS;
      4: plan = PLAN_LOST;
      5: plan = PLAN_BCH_FAIL;
      default: plan = PLAN_GOOD;
    endcase
    run_frame($urandom_range(0, STREAMS - 1), $urandom_range(0, 2) != 0, plan, 1'b0, sub);
    if ($urandom_range(0, 3) == 0) repeat ($urandom_range(1, 200)) @(negedge clk);
  end
  wait_drained("flow_mixed");
  split_hd_writes = 0;
  end_test("flow_mixed");
endtask

// one record of every kind on fixed streams
task automatic test_error_records();
  int sub;
  begin_test("error_records");
  run_frame(0, 1'b0, PLAN_BITDI_ERROR, 1'b0, sub);
  run_frame(STREAMS - 1, 1'b1, PLAN_SEQ_ERROR, 1'b0, sub);
  run_frame(0, 1'b0, PLAN_BYPASS, 1'b0, sub);
  run_frame(STREAMS - 1, 1'b1, PLAN_BYPASS, 1'b0, sub);
  run_frame(0, 1'b1, PLAN_LOST, 1'b0, sub);
  run_frame(STREAMS - 1, 1'b0, PLAN_BCH_FAIL, 1'b0, sub);
  run_frame(0, 1'b1, PLAN_ABORT, 1'b0, sub);
  run_frame(0, 1'b1, PLAN_GOOD, 1'b0, sub);
  wait_drained("error_records");
  end_test("error_records");
endtask

// every group of a normal and of a short frame through the LLR banks
task automatic test_full_groups();
  int sub;
  begin_test("full_groups");
  run_frame(0, 1'b0, PLAN_GOOD, 1'b1, sub);
  run_frame(STREAMS - 1, 1'b1, PLAN_GOOD, 1'b1, sub);
  wait_drained("full_groups");
  end_test("full_groups");
endtask

// register readback of a frame held in its done queue
task automatic readback(input mgz_readback_req_t request, output logic [31:0] data);
  longint unsigned accepted;
  rb_valid = 1;
  rb_req   = request;
  do @(posedge clk); while (!rb_ready);
  accepted = cycle;
  @(negedge clk);
  rb_valid = 0;
  do @(posedge clk); while (!rb_rvalid);
  if (cycle - accepted != 3)
    fail($sformatf("readback answered after %0d cycles", cycle - accepted));
  data = rb_rdata;
  @(negedge clk);
endtask

bit side_done;

task automatic test_readback();
  int sub;
  int stream;
  mgz_readback_req_t request;
  logic [31:0] data;
  logic [31:0] expected;
  begin_test("readback");
  stream = STREAMS - 1;
  ring_frozen[stream] = 1;
  stream_cfg[stream].out_rd_index = INDEX_W'((tb_wr_index[stream] + 1) % RING_SIZE);
  run_frame(stream, 1'b1, PLAN_GOOD, 1'b0, sub);
  while (!head_valid[stream]) @(negedge clk);
  // a second frame runs meanwhile, so readback meets first-touch and BCH reads
  side_done = 0;
  fork
    begin
      int side;
      run_frame(0, 1'b0, PLAN_GOOD, 1'b1, side);
      while (expect_records[0].size() != 0) @(negedge clk);
      side_done = 1;
    end
  join_none
  for (int n = 0; n < 20000 && (n < 60 || !side_done); n++) begin
    int group;
    group = n < 30 ? 0 : groups_of(tb_frame[sub]) - 1;
    request = '0;
    request.subslot = SUBSLOT_W'(sub);
    request.group = GROUP_W'(group);
    if (n % 2 == 0) begin
      int word;
      word = $urandom_range(0, (1 << $bits(request.word)) - 1);
      request.word = word;
      readback(request, data);
      expected = '0;
      for (int l = 0; l < 5; l++) begin
        if (5 * word + l < CIRC_SIZE) expected[6*l+:6] = tb_llr[sub][group][(5*word+l)*6+:6];
      end
    end else begin
      int word;
      word = $urandom_range(0, 15);
      request.word = word;
      request.hard_decisions = 1;
      readback(request, data);
      expected = '0;
      for (int l = 0; l < 32; l++) begin
        if (32 * word + l < CIRC_SIZE) expected[l] = tb_hd[sub][group][32*word+l];
      end
    end
    if (data !== expected) begin
      fail($sformatf(
           "readback hd %0d group %0d word %0d gave %h, expected %h",
           request.hard_decisions,
           group,
           request.word,
           data,
           expected
           ));
    end
  end
  request = '0;
  request.subslot = SUBSLOT_W'(SUBSLOTS);
  readback(request, data);
  if (data !== '0) fail("readback of a subslot past the pool is not 0");
  request.subslot = SUBSLOT_W'(1);
  request.group   = GROUP_W'(GROUPS_NORMAL - 1);
  readback(request, data);
  if (data !== '0) fail("readback past the last group row is not 0");
  ring_frozen[stream] = 0;
  wait_drained("readback");
  end_test("readback");
endtask

// flush drops the frames that wait for the decoder, apart from the one on offer
task automatic test_flush();
  int subs[3];
  int stream;
  begin_test("flush");
  stream   = STREAMS > 1 ? 1 : 0;
  seq_hold = 1;
  for (int n = 0; n < 3; n++) run_frame(stream, 1'b1, PLAN_GOOD, 1'b0, subs[n]);
  repeat (10) @(negedge clk);
  for (int n = 1; n < 3; n++) begin
    expect_drop[subs[n]] = 1;
    void'(expect_records[stream].pop_back());
  end
  stream_cfg[stream].flush = 1'b1;
  @(negedge clk);
  stream_cfg[stream].flush = 1'b0;
  repeat (10) @(negedge clk);
  seq_hold = 0;
  wait_drained("flush");
  if (frames_out[stream] == 0) fail("flush: the frame on offer did not complete");
  end_test("flush");
endtask

// short frames of several streams: quota keeps a whole slot for a normal frame
task automatic test_short_quota();
  int users;
  int refused_round;
  int subs[$];
  int stalled;
  int sub;
  begin_test("short_quota");
  users = STREAMS < 4 ? STREAMS : 4;
  stalled = users - 1;
  ring_frozen[stalled] = 1;
  stream_cfg[stalled].out_rd_index = INDEX_W'((tb_wr_index[stalled] + 1) % RING_SIZE);
  seq_hold = 1;
  refused_round = 0;
  while (refused_round < users) begin
    refused_round = 0;
    for (int s = 0; s < users; s++) begin
      mgz_frame_t frame;
      bit granted;
      frame = make_frame(s, 1'b1, LANE_MEM, 1'b0);
      request_slot(frame, PLAN_GOOD, granted, sub);
      if (granted) begin
        fill_group(sub, 0);
        expect_records[s].push_back(sub);
        end_frame(sub, CHUNK_END_OK);
      end else begin
        refused_round++;
      end
    end
  end
  for (int s = 0; s < users; s++) begin
    if (slots_held(s) > QUOTA_MAX) fail($sformatf("stream %0d holds %0d slots", s, slots_held(s)));
  end
  seq_hold = 0;
  while (expect_records[0].size() != 0 || (users > 2 && expect_records[1].size() != 0) ||
           (users > 3 && expect_records[2].size() != 0) || bch_expect.size() != 0) begin
    @(negedge clk);
  end
  repeat (200) @(negedge clk);
  if (slots_held(stalled) > QUOTA_MAX || all_slots_taken()) begin
    fail("the stalled stream pins every normal slot");
  end
  run_frame(0, 1'b0, PLAN_GOOD, 1'b0, sub);
  while (expect_records[0].size() != 0) @(negedge clk);
  if (expect_records[stalled].size() == 0)
    fail("the stalled stream drained while its ring was full");
  ring_frozen[stalled] = 0;
  wait_drained("short_quota");
  end_test("short_quota");
endtask

// one satellite frame of the stream, admitted and aborted, or refused with
// its index spent as the cell input does; returns whether it was admitted
task automatic satellite_pass(input int stream, output bit admitted);
  mgz_frame_t frame;
  int sub;
  frame = make_frame(stream, $urandom_range(0, 3) != 0, LANE_SAT, 1'b0);
  request_slot(frame, PLAN_ABORT, admitted, sub);
  if (!admitted) begin
    next_index[stream]++;
    return;
  end
  fill_group(sub, 0);
  end_frame(sub, CHUNK_END_ABORT);
endtask

// A done frame waits behind a full output ring while more than 32 frames of
// its stream are admitted and aborted, so that an admission number modulo 32
// would wrap. A second frame is admitted 17 admissions after the first, so
// that such a number would also put it ahead of the first when the ring opens.
task automatic test_long_wait();
  localparam int unsigned BEFORE_SECOND = 16;
  localparam int unsigned AFTER_SECOND = 24;
  int stream;
  int subs[3];
  int admitted;
  int refused;
  int out_before;
  bit granted;
  begin_test("long_wait");
  stream = STREAMS - 1;
  stream_cfg[stream].source = LANE_SAT;
  stream_cfg[stream].slot_quota = QUOTA_W'(1);
  ring_frozen[stream] = 1;
  stream_cfg[stream].out_rd_index = INDEX_W'((tb_wr_index[stream] + 1) % RING_SIZE);
  out_before = frames_out[stream];
  admitted = 0;
  refused = 0;

  run_satellite_frame(stream, subs[0]);
  while (!head_valid[stream]) @(negedge clk);

  while (admitted < BEFORE_SECOND) begin
    satellite_pass(stream, granted);
    if (granted) admitted++;
    else refused++;
  end
  run_satellite_frame(stream, subs[1]);
  admitted++;
  while (admitted < BEFORE_SECOND + 1 + AFTER_SECOND) begin
    satellite_pass(stream, granted);
    if (granted) admitted++;
    else refused++;
  end
  run_satellite_frame(stream, subs[2]);
  admitted++;
  // frames are corrected in order, so the last frame's result closes the wait
  do @(posedge clk); while (!(result_valid && int'(result.subslot) == subs[2]));
  repeat (100) @(negedge clk);

  $display("%0d admissions and %0d refusals of stream %0d while its first frame waited", admitted,
           refused, stream);
  if (admitted <= 32) fail($sformatf("only %0d admissions during the wait", admitted));
  if (frames_out[stream] != out_before) fail("a frame left while the output ring was full");
  if (!head_valid[stream]) fail("the stream shows no finished frame while it waits");
  ring_frozen[stream] = 0;
  wait_drained("long_wait");
  if (frames_out[stream] != out_before + 3) begin
    fail($sformatf("%0d frames left after the wait, expected 3", frames_out[stream] - out_before));
  end
  configure();
  $display("long_wait ran %0d cycles", cycle - test_start);
  end_test("long_wait");
endtask

// a good short satellite frame, filled and ended; a refusal spends its index
task automatic run_satellite_frame(input int stream, output int sub);
  mgz_frame_t frame;
  bit granted;
  int tries;
  tries = 0;
  do begin
    frame = make_frame(stream, 1'b1, LANE_SAT, 1'b0);
    request_slot(frame, PLAN_GOOD, granted, sub);
    if (!granted) begin
      next_index[stream]++;
      repeat ($urandom_range(5, 40)) @(negedge clk);
    end
    tries++;
  end while (!granted && tries < 2000);
  if (!granted) begin
    fail($sformatf("satellite frame of stream %0d never got a slot", stream));
    return;
  end
  fill_frame(sub, 1'b0);
  expect_records[stream].push_back(sub);
  end_frame(sub, CHUNK_END_OK);
endtask

// bench view of a pool and output unit that start empty
task automatic bench_after_reset();
  for (int i = 0; i < SUBSLOTS; i++) begin
    tb_busy[i] = 0;
    expect_drop[i] = 0;
  end
  for (int s = 0; s < STREAMS; s++) begin
    expect_records[s].delete();
    tb_wr_index[s] = 0;
    next_index[s] = 0;
    stream_cfg[s].out_rd_index = '0;
  end
  bch_expect.delete();
  release_expect.delete();
  lost_plan.delete();
  memory.delete();
  evt_frame_out = 0;
  evt_record_lost = 0;
  evt_frame_error = 0;
  err_record_write = 0;
  expect_record_lost = 0;
  expect_frame_error = 0;
  records_checked = 0;
  pending_free = -1;
  check_index = 0;
endtask

// core reset in the middle of traffic, then a request in the first cycle after it
task automatic test_reset();
  int sub;
  int records_before;
  longint unsigned released;
  begin_test("reset_mid_traffic");
  records_before = records_checked;
  fork
    begin
      int side;
      for (int n = 0; n < 1000; n++) begin
        run_frame($urandom_range(0, STREAMS - 1), $urandom_range(0, 2) != 0, PLAN_GOOD, 1'b0, side);
      end
    end
  join_none
  while (records_checked < records_before + 3 || !(u_out.record_state_q != 0 && seq_frame_busy())) begin
    @(negedge clk);
  end
  repeat ($urandom_range(0, 200)) @(negedge clk);
  begin
    int busy;
    busy = 0;
    for (int i = 0; i < SUBSLOTS; i++) busy += int'(tb_busy[i]);
    $display("reset asserted with %0d subslots taken and %0d write responses due", busy,
             b_queue.size() + aw_queue.size());
  end
  #0.3 rst_n = 0;
  disable fork;
  alloc_valid = 0;
  chunk_valid = 0;
  rb_valid = 0;
  repeat (4) @(negedge clk);
  for (int s = 0; s < STREAMS; s++) begin
    if (wr_index[s] != '0) fail($sformatf("stream %0d write index %0d in reset", s, wr_index[s]));
  end
  if (alloc_ready || chunk_ready || seq_valid || bch_valid || awvalid || wvalid || bready ||
      corr_req_valid || pop_valid || free_valid || rb_ready) begin
    fail("a port offers or accepts a transfer in reset");
  end
  bench_after_reset();
  rst_n = 1;
  released = cycle;
  run_frame(0, 1'b1, PLAN_GOOD, 1'b0, sub);
  for (int n = 0; n < 8; n++) begin
    run_frame($urandom_range(0, STREAMS - 1), $urandom_range(0, 1), PLAN_GOOD, 1'b0, sub);
  end
  wait_drained("reset_mid_traffic");
  if (records_checked != 9)
    fail($sformatf("%0d records after the reset, expected 9", records_checked));
  end_test("reset_mid_traffic");
endtask

// frames ended back to back, so that a frame enters the decode queue in the
// cycle it hands one on: behind a single frame, which a bit deinterleaver
// error leaves at once, and behind several, while the decoder takes a held
// frame with such errors queued behind it
task automatic test_back_to_back_ends();
  int subs[$];
  int sub;
  int one_before;
  int more_before;
  begin_test("back_to_back_ends");
  one_before  = decode_pass_one;
  more_before = decode_pass_more;
  for (int n = 0; n < 6; n++) begin
    start_frame(n % STREAMS, 1'b1, n == 5 ? PLAN_GOOD : PLAN_BITDI_ERROR, 1'b0, sub);
    subs.push_back(sub);
  end
  foreach (subs[n]) finish_frame(subs[n]);
  wait_drained("back_to_back_ends");

  // the decoder's take is some cycles late, so the rounds repeat until a
  // frame end meets a hand-on from a queue of several
  for (int round = 0; round < 8 && decode_pass_more == more_before; round++) begin
    subs.delete();
    seq_hold = 1;
    run_frame(0, 1'b1, PLAN_GOOD, 1'b0, sub);
    for (int n = 0; n < 3; n++) run_frame(n % STREAMS, 1'b1, PLAN_BITDI_ERROR, 1'b0, sub);
    for (int n = 0; n < 4; n++) begin
      start_frame((n + 1) % STREAMS, 1'b1, n % 2 == 0 ? PLAN_GOOD : PLAN_BITDI_ERROR, 1'b0, sub);
      subs.push_back(sub);
    end
    seq_hold = 0;
    foreach (subs[n]) finish_frame(subs[n]);
    wait_drained("back_to_back_ends");
  end
  if (decode_pass_one == one_before) fail("no frame end met a hand-on from a queue of one");
  if (decode_pass_more == more_before) fail("no frame end met a hand-on from a queue of several");
  end_test("back_to_back_ends");
endtask

function automatic bit seq_frame_busy();
  return ft_valid || hd_valid || !pool_idle;
endfunction

initial begin
  int frames;
  if (!$value$plusargs("frames=%d", frames)) frames = 60;
  alloc_valid = 0;
  alloc_req = '0;
  chunk_valid = 0;
  chunk = '0;
  rb_valid = 0;
  rb_req = '0;
  awready = 0;
  wready = 0;
  for (int s = 0; s < STREAMS; s++) begin
    tb_wr_index[s] = 0;
    next_index[s]  = 0;
    frames_out[s]  = 0;
  end
  for (int i = 0; i < SUBSLOTS; i++) begin
    tb_busy[i] = 0;
    expect_drop[i] = 0;
  end
  configure();
  // an edge on the reset, so the asynchronous reset acts before the first clock
  #0.5 rst_n = 0;
  repeat (5) @(negedge clk);
  rst_n = 1;
  repeat (3) @(negedge clk);

  test_alloc_rules();
  test_full_groups();
  test_error_records();
  test_readback();
  test_flush();
  test_short_quota();
  test_long_wait();
  test_flow(frames);
  test_reset();
  test_back_to_back_ends();

  $display("records checked %0d, first-touch reads %0d, releases %0d", records_checked, ft_reads,
           releases_seen);
  $display("cycles: chunk held by first touch %0d, chunk and first touch together %0d,",
           chunk_blocked, both_reads);
  $display("        first touch on the held group %0d, chunk written to that slot meanwhile %0d,",
           ft_runs_held, run_writes);
  $display("        readback waiting %0d, several streams with done frames %0d", readback_waits,
           deep_done_queue);
  $display("        frame end beside a hand-on from the decode queue of one %0d, of several %0d",
           decode_pass_one, decode_pass_more);
  if (errors != errors_in_tests) begin
    failed++;
    $display("FAIL bench_checks (%0d errors outside the tests)", errors - errors_in_tests);
  end
  $display("%0d passed, %0d failed", passed, failed);
  if (failed != 0) $fatal(1, "poolout bench failed");
  $finish;
end
