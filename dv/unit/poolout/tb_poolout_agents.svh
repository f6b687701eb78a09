// stand-in controls
bit seq_hold = 0;
bit bch_hold = 0;
bit axi_stall = 0;
bit split_hd_writes = 0;
bit expect_drop[SUBSLOTS];
int next_index[STREAMS];

// frames and slot requests
function automatic mgz_frame_t make_frame(input int stream, input bit is_short,
                                          input mgz_lane_e lane, input bit bypass);
  mgz_frame_t frame;
  int k_groups;
  frame = '0;
  frame.stream = STREAM_W'(stream);
  frame.lane = lane;
  frame.index = INDEX_W'(next_index[stream]);
  frame.modcod = MODCOD_W'($urandom_range(0, 127));
  frame.is_short = is_short;
  frame.bypass = bypass;
  frame.code_slot = CODE_W'($urandom_range(0, 31));
  frame.code_bank = 1'($urandom_range(0, 1));
  frame.table_set = TSET_W'($urandom_range(0, 31));
  frame.table_bank = 1'($urandom_range(0, 1));
  frame.noise_scale = NOISE_W'($urandom);
  frame.iter_cap = ITER_W'($urandom_range(1, 50));
  frame.iter_budget = ITER_W'($urandom_range(1, 50));
  k_groups = is_short ? $urandom_range(20, 40) : $urandom_range(90, 170);
  frame.code.valid = 1'b1;
  frame.code.is_short = is_short;
  frame.code.k_groups = GROUP_W'(k_groups);
  frame.code.n_bch = BCH_LEN_W'(k_groups * CIRC_SIZE);
  frame.code.k_bch = BCH_LEN_W'(k_groups * CIRC_SIZE - $urandom_range(0, 400));
  frame.code.t = BCH_T_W'($urandom_range(8, 12));
  return frame;
endfunction

// one slot request, checked against the placement model; called at a falling edge
task automatic request_slot(input mgz_frame_t frame, input plan_e plan, output bit granted,
                            output int subslot);
  bit model_granted;
  mgz_drop_e model_cause;
  int model_subslot;
  alloc_valid = 1'b1;
  alloc_req.frame = frame;
  do @(posedge clk); while (!alloc_ready);
  model_alloc(frame, model_granted, model_cause, model_subslot);
  @(negedge clk);
  alloc_valid = 1'b0;
  @(posedge clk);
  granted = 0;
  subslot = -1;
  if (!alloc_rsp_valid) begin
    fail("slot request answered later than one cycle");
  end else begin
    granted = alloc_rsp.granted;
    subslot = int'(alloc_rsp.subslot);
    if (granted != model_granted || (granted && subslot != model_subslot) ||
          (!granted && alloc_rsp.cause != model_cause)) begin
      fail($sformatf(
           "stream %0d short %0d lane %0d: pool gave %0d/%0d/%0d, model %0d/%0d/%0d",
           frame.stream,
           frame.is_short,
           frame.lane,
           granted,
           subslot,
           alloc_rsp.cause,
           model_granted,
           model_subslot,
           model_cause
           ));
    end
  end
  @(negedge clk);
  if (granted) begin
    next_index[frame.stream]++;
    tb_busy[subslot] = 1;
    tb_frame[subslot] = frame;
    tb_plan[subslot] = plan;
    tb_err[subslot] = ERR_NONE;
    tb_iterations[subslot] = '0;
    tb_stop[subslot] = STOP_NONE;
    tb_corrections[subslot] = 0;
    tb_fail[subslot] = 0;
    tb_flip_count[subslot] = 0;
    for (int g = 0; g < GROUPS_NORMAL; g++) tb_filled[subslot][g] = 0;
    release_expect[release_key(frame)]++;
  end
endtask

// chunks, sent from a falling edge
task automatic send_chunk(input mgz_chunk_t value);
  chunk_valid = 1'b1;
  chunk = value;
  do @(posedge clk); while (!chunk_ready);
  @(negedge clk);
  chunk_valid = 1'b0;
endtask

// every bit set, so that no check depends on what the store held before
function automatic logic [CIRC_SIZE*LLR_W-1:0] random_group();
  logic [GROUP_RANDOM_WORDS*32-1:0] words;
  for (int w = 0; w < GROUP_RANDOM_WORDS; w++) words[32*w+:32] = $urandom;
  return words[CIRC_SIZE*LLR_W-1:0];
endfunction

function automatic logic [CIRC_SIZE-1:0] random_lanes();
  logic [LANE_RANDOM_WORDS*32-1:0] words;
  for (int w = 0; w < LANE_RANDOM_WORDS; w++) words[32*w+:32] = $urandom;
  return words[CIRC_SIZE-1:0];
endfunction

task automatic fill_group(input int sub, input int group);
  logic [CIRC_SIZE*LLR_W-1:0] data;
  mgz_chunk_t value;
  data = random_group();
  tb_llr[sub][group] = data;
  tb_filled[sub][group] = 1;
  for (int c = 0; c < CHUNKS_PER_GROUP; c++) begin
    value = '0;
    value.kind = CHUNK_DATA;
    value.subslot = SUBSLOT_W'(sub);
    value.group = GROUP_W'(group);
    value.chunk = CHUNK_W'(c);
    value.data = data[c*CHUNK_LANES*LLR_W+:CHUNK_LANES*LLR_W];
    send_chunk(value);
    if ($urandom_range(0, 3) == 0) @(negedge clk);
  end
endtask

// an error end carries its code in data[3:0], where ERR_NONE stands for ERR_TABLE
task automatic end_frame(input int sub, input mgz_chunk_e kind, input logic [3:0] code = 4'd0);
  mgz_chunk_t value;
  value = '0;
  value.kind = kind;
  value.subslot = SUBSLOT_W'(sub);
  value.data = {(CHUNK_LANES * LLR_W / 32) {$urandom}};
  if (kind == CHUNK_END_ERROR) value.data[3:0] = code;
  if (kind == CHUNK_END_ABORT) expect_drop[sub] = 1;
  send_chunk(value);
endtask

// fill the first groups, the last group and a random one, or every group
task automatic fill_frame(input int sub, input bit every_group);
  int groups;
  groups = groups_of(tb_frame[sub]);
  for (int g = 0; g < groups; g++) begin
    if (every_group || g < 2 || g == groups - 1 || $urandom_range(0, 40) == 0) begin
      fill_group(sub, g);
    end
  end
endtask

// admits a frame (retrying while refused) and fills it, an aborted frame only
// its first group; finish_frame ends it by plan
task automatic start_frame(input int stream, input bit is_short, input plan_e plan,
                           input bit every_group, output int sub);
  mgz_frame_t frame;
  bit granted;
  int tries;
  tries = 0;
  do begin
    frame = make_frame(stream, is_short, LANE_MEM, plan == PLAN_BYPASS);
    request_slot(frame, plan, granted, sub);
    if (!granted) repeat ($urandom_range(5, 40)) @(negedge clk);
    tries++;
  end while (!granted && tries < 2000);
  if (!granted) begin
    fail($sformatf("stream %0d never got a slot", stream));
    return;
  end
  if (plan == PLAN_ABORT) begin
    fill_group(sub, 0);
    return;
  end
  fill_frame(sub, every_group);
endtask

task automatic finish_frame(input int sub);
  logic [3:0] error_code;
  plan_e plan;
  int stream;
  if (sub < 0) return;
  plan   = tb_plan[sub];
  stream = int'(tb_frame[sub].stream);
  if (plan == PLAN_ABORT) begin
    end_frame(sub, CHUNK_END_ABORT);
    return;
  end
  error_code = 4'd0;
  if (plan == PLAN_BITDI_ERROR) begin
    error_code  = 4'($urandom_range(0, 4));
    tb_err[sub] = error_code == 4'(ERR_NONE) ? ERR_TABLE : mgz_frame_err_e'(error_code);
    expect_frame_error++;
  end
  if (plan == PLAN_LOST) begin
    lost_plan[stream*65536+int'(tb_frame[sub].index)] = 1;
    expect_record_lost++;
  end
  expect_records[stream].push_back(sub);
  end_frame(sub, plan == PLAN_BITDI_ERROR ? CHUNK_END_ERROR : CHUNK_END_OK, error_code);
endtask

task automatic run_frame(input int stream, input bit is_short, input plan_e plan,
                         input bit every_group, output int sub);
  start_frame(stream, is_short, plan, every_group, sub);
  finish_frame(sub);
endtask

// decoder stand-in: first-touch reads, hard decisions, decoded report
logic [CIRC_SIZE-1:0] hd_write_mask[HD_WORDS];
// first-touch cycles that take the group held since their run's read
int ft_runs_held = 0;

initial begin
  for (int w = 0; w < HD_WORDS; w++) begin
    for (int l = 0; l < CIRC_SIZE; l++) hd_write_mask[w][l] = (l % HD_WORDS) == w;
  end
end

task automatic seq_loop();
  int sub;
  int groups;
  logic [CIRC_SIZE-1:0] value;
  logic [CIRC_SIZE-1:0] noise;
  forever begin
    @(negedge clk);
    if (seq_hold || !seq_valid) continue;
    repeat ($urandom_range(0, 3)) @(negedge clk);
    seq_ready = 1;
    @(posedge clk);
    sub = int'(seq_frame.subslot);
    if (!seq_valid) fail("decode queue withdrew its frame");
    if (seq_frame.frame != tb_frame[sub] || !tb_busy[sub]) begin
      fail($sformatf("decoder got subslot %0d that the bench did not fill", sub));
    end
    if (tb_plan[sub] inside {PLAN_BITDI_ERROR, PLAN_ABORT}) begin
      fail($sformatf("decoder got subslot %0d whose frame had no OK end", sub));
    end
    @(negedge clk);
    seq_ready = 0;
    groups = groups_of(tb_frame[sub]);

    for (int g = 0; g < groups; g++) begin
      if (tb_filled[sub][g]) begin
        // a run reads in its first cycle and takes the held group after it
        ft_valid   = 1;
        ft_read    = 1;
        ft_subslot = SUBSLOT_W'(sub);
        ft_group   = GROUP_W'(g);
        @(negedge clk);
        ft_read = 0;
        repeat ($urandom_range(
            0, 1
        ) == 0 ? 0 : $urandom_range(
            1, 7
        )) begin
          ft_runs_held++;
          @(negedge clk);
        end
        ft_valid = 0;
        if ($urandom_range(0, 2) == 0) @(negedge clk);
      end
    end

    for (int g = 0; g < groups; g++) begin
      value = random_lanes();
      tb_hd[sub][g] = value;
      if (split_hd_writes && $urandom_range(0, 1) == 0) begin
        for (int w = HD_WORDS - 1; w >= 0; w--) begin
          noise = random_lanes();
          hd_valid = 1;
          hd_subslot = SUBSLOT_W'(sub);
          hd_group = GROUP_W'(g);
          hd_mask = HD_WORDS'(1 << w);
          hd_data = (value & hd_write_mask[w]) | (noise & ~hd_write_mask[w]);
          @(negedge clk);
        end
      end else begin
        hd_valid = 1;
        hd_subslot = SUBSLOT_W'(sub);
        hd_group = GROUP_W'(g);
        hd_mask = '1;
        hd_data = value;
        @(negedge clk);
      end
      hd_valid = 0;
      if ($urandom_range(0, 7) == 0) @(negedge clk);
    end

    tb_iterations[sub] = ITER_W'($urandom_range(1, 60));
    tb_stop[sub] = mgz_stop_e'($urandom_range(0, 2));
    tb_err[sub] = tb_plan[sub] == PLAN_SEQ_ERROR ? ERR_TABLE : ERR_NONE;
    if (tb_plan[sub] == PLAN_SEQ_ERROR) expect_frame_error++;
    decoded_valid = 1;
    decoded.subslot = SUBSLOT_W'(sub);
    decoded.status = '0;
    decoded.status.iterations = tb_iterations[sub];
    decoded.status.stop = tb_stop[sub];
    decoded.status.err = tb_err[sub];
    decoded.status.bch_corrections = 4'hf;
    decoded.status.bch_fail = 1'b1;
    @(negedge clk);
    decoded_valid = 0;
    if (tb_err[sub] == ERR_NONE) bch_expect.push_back(sub);
  end
endtask

// every stand-in drops what it was doing when the reset is asserted
initial begin
  forever begin
    seq_ready = 0;
    ft_valid = 0;
    ft_read = 0;
    hd_valid = 0;
    decoded_valid = 0;
    wait (rst_n);
    fork
      seq_loop();
      @(negedge rst_n);
    join_any
    disable fork;
  end
end

// first-touch data two cycles after the request
logic ft_pipe_valid[2] = '{1'b0, 1'b0};
int   ft_pipe_sub  [2];
int   ft_pipe_group[2];
int   ft_reads = 0;

always @(posedge clk) begin
  ft_pipe_valid[0] <= rst_n && ft_valid;
  ft_pipe_sub[0]   <= int'(ft_subslot);
  ft_pipe_group[0] <= int'(ft_group);
  ft_pipe_valid[1] <= ft_pipe_valid[0];
  ft_pipe_sub[1]   <= ft_pipe_sub[0];
  ft_pipe_group[1] <= ft_pipe_group[0];
  if (rst_n && ft_pipe_valid[1]) begin
    ft_reads++;
    if (ft_data !== tb_llr[ft_pipe_sub[1]][ft_pipe_group[1]]) begin
      fail($sformatf(
           "first-touch read of subslot %0d group %0d returned other LLRs",
           ft_pipe_sub[1],
           ft_pipe_group[1]
           ));
    end
  end
end

// hard-decision reads of the BCH stand-in, one a cycle
logic hd_pipe_valid[2] = '{1'b0, 1'b0};
int hd_pipe_group[2];
logic [CIRC_SIZE-1:0] hd_read_buffer[GROUPS_NORMAL];
int hd_reads_back = 0;

always @(posedge clk) begin
  hd_pipe_valid[0] <= rst_n && hd_rd_valid && hd_rd_ready;
  hd_pipe_group[0] <= int'(hd_rd_group);
  hd_pipe_valid[1] <= hd_pipe_valid[0];
  hd_pipe_group[1] <= hd_pipe_group[0];
  if (rst_n && hd_pipe_valid[1]) begin
    hd_read_buffer[hd_pipe_group[1]] = hd_rd_data;
    hd_reads_back++;
  end
end

task automatic read_hd_groups(input int sub, input int groups);
  int start;
  start = hd_reads_back;
  for (int g = 0; g < groups; g++) begin
    hd_rd_valid   = 1;
    hd_rd_subslot = SUBSLOT_W'(sub);
    hd_rd_group   = GROUP_W'(g);
    do @(posedge clk); while (!hd_rd_ready);
    @(negedge clk);
    hd_rd_valid = 0;
    if ($urandom_range(0, 5) == 0) @(negedge clk);
  end
  while (hd_reads_back - start < groups) @(negedge clk);
endtask

function automatic int payload_groups(input int sub);
  if (tb_frame[sub].bypass) return groups_of(tb_frame[sub]);
  return (int'(tb_frame[sub].code.k_bch) + CIRC_SIZE - 1) / CIRC_SIZE;
endfunction

// BCH stand-in: syndrome pass, result, then the corrected stream on request
task automatic serve_syndrome();
  mgz_frame_t frame;
  int sub;
  int expected;
  int groups;
  repeat ($urandom_range(0, 2)) @(negedge clk);
  bch_ready = 1;
  @(posedge clk);
  sub   = int'(bch_frame.subslot);
  frame = bch_frame.frame;
  @(negedge clk);
  bch_ready = 0;
  if (bch_expect.size() == 0) begin
    fail($sformatf("BCH offered subslot %0d with no decoded frame waiting", sub));
    return;
  end
  expected = bch_expect.pop_front();
  if (sub != expected || frame != tb_frame[sub]) begin
    fail($sformatf("BCH got subslot %0d, expected %0d", sub, expected));
  end
  groups = payload_groups(sub);
  read_hd_groups(sub, groups);
  for (int g = 0; g < groups; g++) begin
    if (hd_read_buffer[g] !== tb_hd[sub][g]) begin
      fail($sformatf("hard decisions of subslot %0d group %0d differ", sub, g));
    end
  end
  tb_flip_count[sub] = 0;
  tb_fail[sub] = 0;
  if (tb_frame[sub].bypass) begin
    tb_corrections[sub] = 0;
  end else if (tb_plan[sub] == PLAN_BCH_FAIL) begin
    tb_fail[sub] = 1;
    tb_corrections[sub] = 0;
  end else begin
    tb_flip_count[sub] = $urandom_range(0, 4);
    for (int f = 0; f < tb_flip_count[sub]; f++) begin
      case ($urandom_range(
          0, 3
      ))
        0: tb_flip[sub][f] = 0;
        1: tb_flip[sub][f] = int'(tb_frame[sub].code.k_bch) - 1;
        default: tb_flip[sub][f] = $urandom_range(0, int'(tb_frame[sub].code.k_bch) - 1);
      endcase
    end
    tb_corrections[sub] = tb_flip_count[sub];
  end
  result_valid = 1;
  result.subslot = SUBSLOT_W'(sub);
  result.corrections = BCH_T_W'(tb_corrections[sub]);
  result.fail = tb_fail[sub];
  @(negedge clk);
  result_valid = 0;
endtask

task automatic serve_correction();
  int sub;
  int groups;
  logic [CIRC_SIZE-1:0] value;
  corr_req_ready = 1;
  @(posedge clk);
  sub = int'(corr_req.subslot);
  @(negedge clk);
  corr_req_ready = 0;
  if (!tb_busy[sub] || corr_req.frame != tb_frame[sub]) begin
    fail($sformatf("output asked for subslot %0d with another frame", sub));
  end
  groups = payload_groups(sub);
  read_hd_groups(sub, groups);
  for (int g = 0; g < groups; g++) begin
    value = hd_read_buffer[g];
    if (!tb_frame[sub].bypass && !tb_fail[sub]) begin
      for (int f = 0; f < tb_flip_count[sub]; f++) begin
        if (tb_flip[sub][f] / CIRC_SIZE == g) begin
          value[tb_flip[sub][f]%CIRC_SIZE] = !value[tb_flip[sub][f]%CIRC_SIZE];
        end
      end
    end
    if ($urandom_range(0, 3) == 0) @(negedge clk);
    corr_valid = 1;
    corr_data  = value;
    corr_last  = g == groups - 1;
    do @(posedge clk); while (!corr_ready);
    @(negedge clk);
    corr_valid = 0;
    corr_last  = 0;
  end
endtask

task automatic bch_loop();
  forever begin
    @(negedge clk);
    if (corr_req_valid) serve_correction();
    else if (bch_valid && !bch_hold) serve_syndrome();
  end
endtask

initial begin
  forever begin
    bch_ready = 0;
    hd_rd_valid = 0;
    result_valid = 0;
    corr_req_ready = 0;
    corr_valid = 0;
    corr_last = 0;
    wait (rst_n);
    fork
      bch_loop();
      @(negedge rst_n);
    join_any
    disable fork;
  end
end

// memory: random ready on every channel, write errors by plan
typedef struct {
  logic [AXI_ADDR_W-1:0] addr;
  int beats;
} burst_t;

burst_t aw_queue[$];
logic [1:0] b_queue[$];
logic [AXI_DATA_W-1:0] memory[longint];
int w_beat = 0;
bit burst_lost = 0;

always @(negedge clk) begin
  awready = rst_n && !axi_stall && $urandom_range(0, 3) != 0;
  wready  = rst_n && !axi_stall && aw_queue.size() > 0 && $urandom_range(0, 4) != 0;
end

always @(posedge clk) begin
  if (rst_n) begin
    if (awvalid && awready) aw_queue.push_back('{awaddr, int'(awlen) + 1});
    if (wvalid && wready) begin
      logic [AXI_ADDR_W-1:0] addr;
      addr = aw_queue[0].addr + AXI_ADDR_W'(16 * w_beat);
      memory[longint'(addr>>4)] = wdata;
      if (addr[12:0] == '0) begin
        burst_lost = lost_plan.exists(int'(wdata[18:16]) * 65536 + int'(wdata[15:0]));
      end
      w_beat++;
      if (wlast) begin
        if (w_beat != aw_queue[0].beats) fail("write burst length differs from its address");
        b_queue.push_back(burst_lost ? 2'b10 : 2'b00);
        burst_lost = 0;
        void'(aw_queue.pop_front());
        w_beat = 0;
      end
    end
  end else begin
    aw_queue.delete();
    b_queue.delete();
    w_beat = 0;
    burst_lost = 0;
  end
end

task automatic response_loop();
  forever begin
    @(negedge clk);
    if (b_queue.size() > 0 && !axi_stall && $urandom_range(0, 2) == 0) begin
      bvalid = 1;
      bresp  = b_queue[0];
      do @(posedge clk); while (!bready);
      void'(b_queue.pop_front());
      @(negedge clk);
      bvalid = 0;
    end
  end
endtask

// the memory drops its transactions with the core reset
initial begin
  bid = '0;
  forever begin
    bvalid = 0;
    bresp  = '0;
    wait (rst_n);
    fork
      response_loop();
      @(negedge rst_n);
    join_any
    disable fork;
  end
end

// records checked at completion against the bench's own expectation
task automatic check_record(input int stream);
  int sub;
  int beats;
  longint base;
  if (expect_records[stream].size() == 0) begin
    fail($sformatf("stream %0d completed a record the bench did not expect", stream));
    return;
  end
  sub = expect_records[stream].pop_front();
  if (!free_valid || int'(free_subslot) != sub) begin
    fail($sformatf("stream %0d record of subslot %0d completed without its slot free", stream, sub
         ));
  end
  base  = longint'(stream_cfg[stream].out_ring_base >> 4) + longint'(tb_wr_index[stream]) * 512;
  beats = record_beats(sub);
  for (int b = 0; b < 512; b++) begin
    if (b < beats) begin
      if (!memory.exists(base + b)) begin
        fail($sformatf("stream %0d index %0d: beat %0d not written", stream, tb_frame[sub].index, b
             ));
      end else if (memory[base+b] !== record_beat(sub, b)) begin
        fail($sformatf(
             "stream %0d index %0d: beat %0d is %h, expected %h",
             stream,
             tb_frame[sub].index,
             b,
             memory[base+b],
             record_beat(
                 sub, b
             )
             ));
      end
    end else if (memory.exists(base + b)) begin
      fail($sformatf(
           "stream %0d index %0d: beat %0d written past the record", stream, tb_frame[sub].index, b
           ));
    end
    memory.delete(base + b);
  end
  records_checked++;
  frames_out[stream]++;
  tb_wr_index[stream] = (tb_wr_index[stream] + 1) % int'(stream_cfg[stream].out_ring_size);
endtask

int chunk_blocked = 0;
int readback_waits = 0;
int deep_done_queue = 0;
int both_reads = 0;
// chunk writes to the slot of a first-touch run in its cycles after the read
int run_writes = 0;
// frame ends that enter the decode queue in the cycle it hands on a frame,
// with one frame in it and with several
int decode_pass_one = 0;
int decode_pass_more = 0;
int pending_free = -1;
bit pending_out_free = 0;
bit check_index = 0;

always @(posedge clk) begin
  if (rst_n) begin
    cycle++;
    for (int s = 0; s < STREAMS; s++) begin
      if (complete[s]) check_record(s);
    end
    if (evt.valid) begin
      case (evt.kind)
        EVT_FRAME_OUT: evt_frame_out++;
        EVT_RECORD_LOST: evt_record_lost++;
        EVT_FRAME_ERROR: evt_frame_error++;
        default: fail($sformatf("unexpected event kind %0d", evt.kind));
      endcase
    end
    if (out_err.record_write) err_record_write++;
    if (bank_release.valid) begin
      int key;
      key = {
        bank_release.code_slot,
        bank_release.code_bank,
        bank_release.table_set,
        bank_release.table_bank
      };
      releases_seen++;
      if (!release_expect.exists(key) || release_expect[key] == 0) begin
        fail("bank release of banks that no frame held");
      end else begin
        release_expect[key]--;
      end
    end
    pending_free = u_pool.release_valid_p0 ? int'(u_pool.release_subslot_p0) : -1;
    pending_out_free = free_valid;
    if (u_pool.release_valid_p0 && free_valid &&
          int'(u_pool.release_subslot_p0) != int'(free_subslot)) begin
      fail("slot freed by the output is not the one released");
    end
    check_index = |complete;
    if (u_pool.chunk_head_valid && u_pool.chunk_head.kind == CHUNK_DATA && !u_pool.chunk_write_p0) begin
      chunk_blocked++;
    end
    if (rb_valid && !rb_ready) readback_waits++;
    if ($countones(head_valid) > 1) deep_done_queue++;
    if (ft_read && u_pool.chunk_write_p0) both_reads++;
    if (ft_valid && !ft_read && u_pool.chunk_write_p0 &&
        ft_subslot[SUBSLOT_W-1:2] == u_pool.chunk_head.subslot[SUBSLOT_W-1:2]) begin
      run_writes++;
    end
    if (u_pool.decode_push_p0 && u_pool.decode_pop_p0) begin
      if (u_pool.decode_count_q == 1) decode_pass_one++;
      else decode_pass_more++;
    end
  end
end

// bench occupancy follows the pool's frees after the edge, as the pool does
always @(negedge clk) begin
  if (pending_free >= 0) begin
    if (!pending_out_free) begin
      if (!expect_drop[pending_free]) begin
        fail($sformatf("subslot %0d freed without output, abort or flush", pending_free));
      end
      expect_drop[pending_free] = 0;
    end
    tb_busy[pending_free] = 0;
    pending_free = -1;
  end
  if (check_index) begin
    for (int s = 0; s < STREAMS; s++) begin
      if (int'(wr_index[s]) != tb_wr_index[s]) begin
        fail($sformatf("stream %0d write index %0d, expected %0d", s, wr_index[s], tb_wr_index[s]));
      end
    end
    check_index = 0;
  end
  for (int s = 0; s < STREAMS; s++) begin
    if (!ring_frozen[s]) stream_cfg[s].out_rd_index = INDEX_W'(tb_wr_index[s]);
  end
end
