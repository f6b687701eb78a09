// verilator lint_off UNUSEDSIGNAL
// verilator lint_off SYNCASYNCNET
// a checker reads only the fields it checks, and samples the reset as data
module mgz_pool_chk
  import mgz_pkg::*;
#(
    parameter int unsigned STREAMS = 8,
    parameter int unsigned SLOTS = 6,
    localparam int unsigned SUBSLOTS = 4 * SLOTS,
    localparam int unsigned SUB_IDX_W = $clog2(SUBSLOTS),
    localparam int unsigned QPTR_W = $clog2(SUBSLOTS),
    localparam int unsigned QCOUNT_W = $clog2(SUBSLOTS + 1),
    localparam int unsigned STREAM_IDX_W = (STREAMS > 1) ? $clog2(STREAMS) : 1
) (
    input logic clk,
    input logic rst_n,
    input logic [SUBSLOTS-1:0][SUB_IDX_W-1:0] order_q,
    input logic [QPTR_W-1:0] order_rd_q,
    input logic [QCOUNT_W-1:0] order_count_q,
    input logic [SUB_IDX_W-1:0] order_head_q,
    input logic [SUBSLOTS-1:0][SUB_IDX_W-1:0] decode_q,
    input logic [QPTR_W-1:0] decode_rd_q,
    input logic [SUB_IDX_W-1:0] decode_head_q,
    input mgz_stream_cfg_t [STREAMS-1:0] regs_all_stream_cfg,
    input logic cellin_pool_alloc_valid,
    input mgz_alloc_req_t cellin_pool_alloc_req,
    input logic pool_cellin_alloc_ready,
    input logic pool_cellin_alloc_rsp_valid,
    input mgz_alloc_rsp_t pool_cellin_alloc_rsp,
    input logic bitdi_pool_valid,
    input mgz_chunk_t bitdi_pool_chunk,
    input logic pool_bitdi_ready,
    input logic pool_seq_valid,
    input mgz_slot_frame_t pool_seq_frame,
    input logic seq_pool_ready,
    input logic seq_pool_ft_valid,
    input logic seq_pool_ft_read,
    input logic [SUBSLOT_W-1:0] seq_pool_ft_subslot,
    input logic [GROUP_W-1:0] seq_pool_ft_group,
    input logic ldpc_pool_hd_valid,
    input logic [SUBSLOT_W-1:0] ldpc_pool_hd_subslot,
    input logic seq_pool_decoded_valid,
    input mgz_decoded_t seq_pool_decoded,
    input logic pool_bch_valid,
    input mgz_slot_frame_t pool_bch_frame,
    input logic bch_pool_ready,
    input logic bch_pool_result_valid,
    input mgz_bch_result_t bch_pool_result,
    input logic [STREAMS-1:0] pool_out_head_valid,
    input mgz_done_t pool_out_head,
    input logic out_pool_pop_valid,
    input logic [STREAM_W-1:0] out_pool_pop_stream,
    input logic out_pool_free_valid,
    input logic [SUBSLOT_W-1:0] out_pool_free_subslot,
    input mgz_bank_use_t pool_regs_bank_release,
    input logic regs_pool_rb_valid,
    input mgz_readback_req_t regs_pool_rb_req,
    input logic pool_regs_rb_ready,
    input logic pool_regs_rb_rvalid,
    input logic bch_pool_hd_rd_valid,
    input logic rb_zero_p3,
    input logic rb_llr_valid_p3,
    input logic rb_hd_valid_p3,
    input logic [SUBSLOTS-1:0][2:0] sub_state_q,
    input mgz_frame_t [SUBSLOTS-1:0] sub_frame_q,
    input logic alloc_grant_p0,
    input logic [SUBSLOT_W-1:0] alloc_subslot_p0,
    input logic chunk_write_p0,
    input logic chunk_pop_p0,
    input mgz_chunk_t chunk_head,
    input logic release_valid_p0,
    input logic [SUB_IDX_W-1:0] release_subslot_p0,
    input logic decode_discard_p0,
    input logic decode_skip_p0
);

  // subslot state codes, as in mgz_pool
  localparam logic [2:0] FREE = 3'd0;
  localparam logic [2:0] FILLING = 3'd1;
  localparam logic [2:0] READY = 3'd2;
  localparam logic [2:0] DECODING = 3'd3;
  localparam logic [2:0] DECODED = 3'd4;
  localparam logic [2:0] CORRECTED = 3'd5;
  localparam logic [2:0] DRAINING = 3'd6;

  logic [STREAMS-1:0][3:0] held;
  logic [STREAMS-1:0][QUOTA_W-1:0] limit;
  logic [SUBSLOTS-1:0][3:0] events;
  logic [STREAM_W-1:0] request_stream;
  logic [QUOTA_W-1:0] request_limit;
  logic [3:0] request_held;
  logic [STREAMS-1:0][INDEX_W-1:0] seq_last_index;
  logic [STREAMS-1:0] seq_seen;
  logic [STREAMS-1:0][INDEX_W-1:0] bch_last_index;
  logic [STREAMS-1:0] bch_seen;
  logic [STREAMS-1:0][INDEX_W-1:0] out_last_index;
  logic [STREAMS-1:0] out_seen;
  logic [2:0] grant_state;
  logic [3:0] held_before;
  logic [QUOTA_W-1:0] limit_before;
  logic [STREAM_W-1:0] stream_before;
  logic quota_kept;
  logic alloc_accept;
  logic answer_valid;
  logic release_pulse;
  logic seq_wait_q;
  logic seq_held;
  mgz_slot_frame_t seq_offer_q;
  logic bch_wait_q;
  logic bch_held;
  mgz_slot_frame_t bch_offer_q;
  logic [INDEX_W-1:0] seq_step;
  logic [INDEX_W-1:0] bch_step;
  logic [INDEX_W-1:0] out_step;
  logic grant_quarters_free;
  logic [2:0] chunk_state;
  logic [2:0] seq_state;
  logic [2:0] decoded_state;
  logic [2:0] bch_state;
  logic [2:0] result_state;
  logic [2:0] pop_state;
  logic [2:0] free_state;
  logic [2:0] hd_state;
  logic [2:0] release_state;
  logic same_slot_write;
  logic readback_taken;
  logic [2:0] readback_sources;
  logic [STREAM_W-1:0] seq_stream;
  logic [STREAM_W-1:0] bch_stream;
  logic [STREAM_W-1:0] out_stream;
  logic [STREAM_IDX_W-1:0] seq_stream_idx;
  logic [STREAM_IDX_W-1:0] bch_stream_idx;
  logic [STREAM_IDX_W-1:0] out_stream_idx;
  logic [STREAM_IDX_W-1:0] pop_stream_idx;
  logic seq_in_order;
  logic bch_in_order;
  logic out_in_order;

  function automatic logic [SUB_IDX_W-1:0] sub(input logic [SUBSLOT_W-1:0] subslot);
    return SUB_IDX_W'(subslot);
  endfunction

  // normal slots held per stream
  always_comb begin
    for (int t = 0; t < STREAMS; t++) begin
      held[t] = '0;
      limit[t] = regs_all_stream_cfg[t].slot_quota < QUOTA_W'(SLOTS - 1) ?
          regs_all_stream_cfg[t].slot_quota : QUOTA_W'(SLOTS - 1);
      for (int s = 0; s < SLOTS; s++) begin
        logic holds;
        holds = 1'b0;
        for (int q = 0; q < 4; q++) begin
          if (sub_state_q[4*s+q] != FREE && 32'(sub_frame_q[4*s+q].stream) == t) begin
            holds = 1'b1;
          end
        end
        held[t] = held[t] + 4'(holds);
      end
    end
  end

  assign request_stream = cellin_pool_alloc_req.frame.stream;
  assign request_limit  = 32'(request_stream) < STREAMS ? limit[request_stream] : '0;
  assign request_held   = 32'(request_stream) < STREAMS ? held[request_stream] : '0;

  // state-changing events per subslot
  always_comb begin
    events = '0;
    for (int i = 0; i < SUBSLOTS; i++) begin
      if (alloc_grant_p0 && sub(alloc_subslot_p0) == SUB_IDX_W'(i)) begin
        events[i] = events[i] + 1'b1;
      end
      if (chunk_pop_p0 && !chunk_write_p0 && sub(chunk_head.subslot) == SUB_IDX_W'(i)) begin
        events[i] = events[i] + 1'b1;
      end
      if (pool_seq_valid && seq_pool_ready && sub(pool_seq_frame.subslot) == SUB_IDX_W'(i)) begin
        events[i] = events[i] + 1'b1;
      end
      if (seq_pool_decoded_valid && sub(seq_pool_decoded.subslot) == SUB_IDX_W'(i)) begin
        events[i] = events[i] + 1'b1;
      end
      if (bch_pool_result_valid && sub(bch_pool_result.subslot) == SUB_IDX_W'(i)) begin
        events[i] = events[i] + 1'b1;
      end
      if (out_pool_pop_valid && sub(pool_out_head.subslot) == SUB_IDX_W'(i)) begin
        events[i] = events[i] + 1'b1;
      end
      if (out_pool_free_valid && sub(out_pool_free_subslot) == SUB_IDX_W'(i)) begin
        events[i] = events[i] + 1'b1;
      end
    end
  end

  // state seen by each event
  always_comb begin
    grant_state = sub_state_q[sub(alloc_subslot_p0)];
    grant_quarters_free = 1'b1;
    for (int q = 1; q < 4; q++) begin
      if (sub_state_q[sub(alloc_subslot_p0)+SUB_IDX_W'(q)] != FREE) begin
        grant_quarters_free = 1'b0;
      end
    end
    chunk_state = sub_state_q[sub(chunk_head.subslot)];
    seq_state = sub_state_q[sub(pool_seq_frame.subslot)];
    decoded_state = sub_state_q[sub(seq_pool_decoded.subslot)];
    bch_state = sub_state_q[sub(pool_bch_frame.subslot)];
    result_state = sub_state_q[sub(bch_pool_result.subslot)];
    pop_state = sub_state_q[sub(pool_out_head.subslot)];
    free_state = sub_state_q[sub(out_pool_free_subslot)];
    hd_state = sub_state_q[sub(ldpc_pool_hd_subslot)];
    release_state = sub_state_q[release_subslot_p0];
    same_slot_write = seq_pool_ft_subslot[SUBSLOT_W-1:2] == chunk_head.subslot[SUBSLOT_W-1:2];
  end

  // the quota holds after a grant, unless the frame joined a slot the stream already held
  always_ff @(posedge clk) begin
    held_before   <= request_held;
    limit_before  <= request_limit;
    stream_before <= request_stream;
  end

  assign quota_kept = held[stream_before] <= 4'(limit_before) || held[stream_before] == held_before;
  assign alloc_accept = cellin_pool_alloc_valid && pool_cellin_alloc_ready;
  assign answer_valid = pool_cellin_alloc_rsp_valid;
  assign release_pulse = pool_regs_bank_release.valid;
  assign seq_held = pool_seq_valid && pool_seq_frame == seq_offer_q;
  assign bch_held = pool_bch_valid && pool_bch_frame == bch_offer_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_wait_q <= 1'b0;
      bch_wait_q <= 1'b0;
    end else begin
      seq_wait_q <= pool_seq_valid && !seq_pool_ready;
      bch_wait_q <= pool_bch_valid && !bch_pool_ready;
    end
  end

  always_ff @(posedge clk) begin
    seq_offer_q <= pool_seq_frame;
    bch_offer_q <= pool_bch_frame;
  end

  // allocation
  a_alloc_answer :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_accept |=> answer_valid);
  a_alloc_answer_once :
  assert property (@(posedge clk) disable iff (!rst_n) answer_valid |-> $past(alloc_accept));
  a_grant_free :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_grant_p0 |-> grant_state == FREE);
  a_grant_normal_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
    alloc_grant_p0 && !cellin_pool_alloc_req.frame.is_short |->
      alloc_subslot_p0[1:0] == 2'd0 && grant_quarters_free);
  a_grant_quota :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_grant_p0 |=> quota_kept);

  // one owner: each event finds its subslot in the state it expects
  for (genvar i = 0; i < SUBSLOTS; i++) begin : g_owner
    a_one_event :
    assert property (@(posedge clk) disable iff (!rst_n) events[i] <= 4'd1);
    if (i % 4 != 0) begin : g_quarter
      a_short_quarters :
      assert property (@(posedge clk) disable iff (!rst_n)
        sub_state_q[i] != FREE |-> sub_frame_q[i].is_short);
    end else begin : g_whole
      a_normal_alone :
      assert property (@(posedge clk) disable iff (!rst_n)
        sub_state_q[i] != FREE && !sub_frame_q[i].is_short |->
          sub_state_q[i+1] == FREE && sub_state_q[i+2] == FREE && sub_state_q[i+3] == FREE);
    end
  end

  a_chunk_filling :
  assert property (@(posedge clk) disable iff (!rst_n) chunk_pop_p0 |-> chunk_state == FILLING);
  a_seq_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pool_seq_valid |-> seq_state == READY);
  a_decoded_decoding :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_pool_decoded_valid |-> decoded_state == DECODING);
  a_bch_decoded :
  assert property (@(posedge clk) disable iff (!rst_n) pool_bch_valid |-> bch_state == DECODED);
  a_result_decoded :
  assert property (@(posedge clk) disable iff (!rst_n)
    bch_pool_result_valid |-> result_state == DECODED);
  a_pop_corrected :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_pool_pop_valid |-> 32'(out_pool_pop_stream) < STREAMS && pool_out_head_valid[pop_stream_idx]
      && pop_state == CORRECTED);
  a_free_draining :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_pool_free_valid |-> free_state == DRAINING);
  a_hd_write_decoding :
  assert property (@(posedge clk) disable iff (!rst_n) ldpc_pool_hd_valid |-> hd_state == DECODING);
  a_skip_or_discard :
  assert property (@(posedge clk) disable iff (!rst_n) !(decode_skip_p0 && decode_discard_p0));

  // store ports
  a_ft_before_chunk :
  assert property (@(posedge clk) disable iff (!rst_n)
    chunk_write_p0 && seq_pool_ft_read |-> !same_slot_write);
  a_ft_read_in_run :
  assert property (@(posedge clk) disable iff (!rst_n) seq_pool_ft_read |-> seq_pool_ft_valid);
  // a first-touch cycle without a read takes the group read for its run
  a_ft_run_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_pool_ft_valid && !seq_pool_ft_read |->
      $past(
      seq_pool_ft_valid
  ) && $stable(
      seq_pool_ft_subslot
  ) && $stable(
      seq_pool_ft_group
  ));
  a_readback_free_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
    regs_pool_rb_valid && pool_regs_rb_ready && !regs_pool_rb_req.hard_decisions |->
      !seq_pool_ft_valid);
  a_readback_hd_free_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
    regs_pool_rb_valid && pool_regs_rb_ready && regs_pool_rb_req.hard_decisions |->
      !bch_pool_hd_rd_valid);

  // readback answers, three cycles after the request is taken
  assign readback_taken   = regs_pool_rb_valid && pool_regs_rb_ready;
  assign readback_sources = {rb_zero_p3, rb_llr_valid_p3, rb_hd_valid_p3};

  a_readback_answer :
  assert property (@(posedge clk) disable iff (!rst_n) readback_taken |-> ##3 pool_regs_rb_rvalid);
  a_readback_answer_once :
  assert property (@(posedge clk) disable iff (!rst_n) pool_regs_rb_rvalid |-> $past(
      readback_taken, 3
  ));
  a_readback_one_source :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(readback_sources));
  a_release_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) release_pulse == $past(release_valid_p0));
  a_release_drained :
  assert property (@(posedge clk) disable iff (!rst_n)
    release_valid_p0 |-> release_state inside {DRAINING, FILLING, READY});

  // nothing is offered or accepted in reset
  // a flop whose asynchronous reset starts low without an edge only takes its
  // reset value at the first clock edge, so that edge is skipped
  bit clk_seen;

  initial clk_seen = 1'b0;

  always @(posedge clk) clk_seen <= 1'b1;

  a_quiet_in_reset :
  assert property (@(posedge clk)
    clk_seen && !rst_n |-> !pool_bitdi_ready && !pool_cellin_alloc_ready && !pool_seq_valid &&
      !pool_bch_valid && !pool_regs_rb_ready);

  // handshakes hold until taken
  a_seq_hold :
  assert property (@(posedge clk) disable iff (!rst_n) seq_wait_q |-> seq_held);
  a_bch_hold :
  assert property (@(posedge clk) disable iff (!rst_n) bch_wait_q |-> bch_held);
  a_chunk_ready_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(pool_bitdi_ready));

  // per-stream order at the decoder, the BCH and the output

  assign seq_stream = pool_seq_frame.frame.stream;
  assign bch_stream = pool_bch_frame.frame.stream;
  assign out_stream = pool_out_head.frame.stream;
  assign seq_stream_idx = STREAM_IDX_W'(seq_stream);
  assign bch_stream_idx = STREAM_IDX_W'(bch_stream);
  assign out_stream_idx = STREAM_IDX_W'(out_stream);
  assign pop_stream_idx = STREAM_IDX_W'(out_pool_pop_stream);
  assign seq_step = pool_seq_frame.frame.index - seq_last_index[seq_stream_idx];
  assign seq_in_order = 32'(seq_stream) < STREAMS
      && (!seq_seen[seq_stream_idx] || (seq_step != '0 && !seq_step[INDEX_W-1]));
  assign bch_step = pool_bch_frame.frame.index - bch_last_index[bch_stream_idx];
  assign bch_in_order = 32'(bch_stream) < STREAMS
      && (!bch_seen[bch_stream_idx] || (bch_step != '0 && !bch_step[INDEX_W-1]));
  assign out_step = pool_out_head.frame.index - out_last_index[out_stream_idx];
  assign out_in_order = 32'(out_stream) < STREAMS
      && (!out_seen[out_stream_idx] || (out_step != '0 && !out_step[INDEX_W-1]));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_seen <= '0;
      bch_seen <= '0;
      out_seen <= '0;
    end else begin
      if (pool_seq_valid && seq_pool_ready) begin
        seq_seen[seq_stream_idx] <= 1'b1;
        seq_last_index[seq_stream_idx] <= pool_seq_frame.frame.index;
      end
      if (pool_bch_valid && bch_pool_ready) begin
        bch_seen[bch_stream_idx] <= 1'b1;
        bch_last_index[bch_stream_idx] <= pool_bch_frame.frame.index;
      end
      if (out_pool_pop_valid) begin
        out_seen[out_stream_idx] <= 1'b1;
        out_last_index[out_stream_idx] <= pool_out_head.frame.index;
      end
    end
  end

  a_order_seq :
  assert property (@(posedge clk) disable iff (!rst_n)
    pool_seq_valid && seq_pool_ready |-> seq_in_order);
  a_order_bch :
  assert property (@(posedge clk) disable iff (!rst_n)
    pool_bch_valid && bch_pool_ready |-> bch_in_order);
  a_order_out :
  assert property (@(posedge clk) disable iff (!rst_n) out_pool_pop_valid |-> out_in_order);

  // the registered heads of the order and decode queues
  a_order_head :
  assert property (@(posedge clk) disable iff (!rst_n)
    order_count_q != '0 |-> order_head_q == order_q[order_rd_q]);
  a_decode_head :
  assert property (@(posedge clk) disable iff (!rst_n) decode_head_q == decode_q[decode_rd_q]);

  // owner, order and loss properties of the formal harness
  mgz_pool_order_chk #(
      .STREAMS(STREAMS),
      .SLOTS  (SLOTS)
  ) u_order (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .regs_all_stream_cfg        (regs_all_stream_cfg),
      .cellin_pool_alloc_valid    (cellin_pool_alloc_valid),
      .cellin_pool_alloc_req      (cellin_pool_alloc_req),
      .pool_cellin_alloc_ready    (pool_cellin_alloc_ready),
      .pool_cellin_alloc_rsp_valid(pool_cellin_alloc_rsp_valid),
      .pool_cellin_alloc_rsp      (pool_cellin_alloc_rsp),
      .bitdi_pool_valid           (bitdi_pool_valid),
      .bitdi_pool_chunk           (bitdi_pool_chunk),
      .pool_bitdi_ready           (pool_bitdi_ready),
      .pool_seq_valid             (pool_seq_valid),
      .pool_seq_frame             (pool_seq_frame),
      .seq_pool_ready             (seq_pool_ready),
      .seq_pool_decoded_valid     (seq_pool_decoded_valid),
      .seq_pool_decoded           (seq_pool_decoded),
      .pool_bch_valid             (pool_bch_valid),
      .pool_bch_frame             (pool_bch_frame),
      .bch_pool_ready             (bch_pool_ready),
      .bch_pool_result_valid      (bch_pool_result_valid),
      .bch_pool_result            (bch_pool_result),
      .pool_out_head_valid        (pool_out_head_valid),
      .pool_out_head              (pool_out_head),
      .out_pool_pop_valid         (out_pool_pop_valid),
      .out_pool_pop_stream        (out_pool_pop_stream),
      .out_pool_free_valid        (out_pool_free_valid),
      .out_pool_free_subslot      (out_pool_free_subslot)
  );

endmodule
// verilator lint_on SYNCASYNCNET
// verilator lint_on UNUSEDSIGNAL

bind mgz_pool mgz_pool_chk #(
    .STREAMS(STREAMS),
    .SLOTS  (SLOTS)
) u_pool_chk (.*);
