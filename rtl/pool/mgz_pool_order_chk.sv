// Owner, order and loss checks of the pool, seen at its ports only. The pool's
// bound checker instantiates this module in simulation, and the formal harness
// instantiates it directly.
/* verilator lint_off UNUSEDSIGNAL */
module mgz_pool_order_chk
  import mgz_pkg::*;
  import mgz_pool_order_pkg::*;
#(
    parameter int unsigned STREAMS = 8,
    parameter int unsigned SLOTS = 6,
    localparam int unsigned SUBSLOTS = 4 * SLOTS,
    localparam int unsigned STREAM_IDX_W = (STREAMS > 1) ? $clog2(STREAMS) : 1
) (
    input logic                            clk,
    input logic                            rst_n,
    input mgz_stream_cfg_t [  STREAMS-1:0] regs_all_stream_cfg,
    input logic                            cellin_pool_alloc_valid,
    input mgz_alloc_req_t                  cellin_pool_alloc_req,
    input logic                            pool_cellin_alloc_ready,
    input logic                            pool_cellin_alloc_rsp_valid,
    input mgz_alloc_rsp_t                  pool_cellin_alloc_rsp,
    input logic                            bitdi_pool_valid,
    input mgz_chunk_t                      bitdi_pool_chunk,
    input logic                            pool_bitdi_ready,
    input logic                            pool_seq_valid,
    input mgz_slot_frame_t                 pool_seq_frame,
    input logic                            seq_pool_ready,
    input logic                            seq_pool_decoded_valid,
    input mgz_decoded_t                    seq_pool_decoded,
    input logic                            pool_bch_valid,
    input mgz_slot_frame_t                 pool_bch_frame,
    input logic                            bch_pool_ready,
    input logic                            bch_pool_result_valid,
    input mgz_bch_result_t                 bch_pool_result,
    input logic            [  STREAMS-1:0] pool_out_head_valid,
    input mgz_done_t                       pool_out_head,
    input logic                            out_pool_pop_valid,
    input logic            [ STREAM_W-1:0] out_pool_pop_stream,
    input logic                            out_pool_free_valid,
    input logic            [SUBSLOT_W-1:0] out_pool_free_subslot
);

  // bit [i][j] of each order matrix is set when subslot j was admitted, ended
  // or taken by the decoder after subslot i. Unlike a wrapping sequence
  // number, the pair order stays right however long a frame waits.
  localparam int unsigned SUB_IDX_W = $clog2(SUBSLOTS);
  typedef logic [SUBSLOTS-1:0][SUBSLOTS-1:0] pair_order_t;

  sub_track_t [SUBSLOTS-1:0] track_q;
  pair_order_t admit_before_q;
  pair_order_t end_before_q;
  pair_order_t decode_before_q;
  logic alloc_take_q;
  mgz_alloc_req_t alloc_req_q;
  logic [1:0][STREAMS-1:0] flush_q;

  // handshakes at the ports
  logic alloc_take;
  logic chunk_take;
  logic chunk_end;
  logic seq_take;
  logic bch_take;
  logic grant;
  logic [SUBSLOT_W-1:0] grant_sub;
  logic [SUBSLOT_W-1:0] chunk_sub;
  logic [SUBSLOT_W-1:0] seq_sub;
  logic [SUBSLOT_W-1:0] bch_sub;
  logic [SUBSLOT_W-1:0] head_sub;
  logic head_shown;

  assign alloc_take = cellin_pool_alloc_valid && pool_cellin_alloc_ready;
  assign chunk_take = bitdi_pool_valid && pool_bitdi_ready;
  assign chunk_end = chunk_take && (bitdi_pool_chunk.kind != CHUNK_DATA);
  assign seq_take = pool_seq_valid && seq_pool_ready;
  assign bch_take = pool_bch_valid && bch_pool_ready;
  assign grant = pool_cellin_alloc_rsp_valid && pool_cellin_alloc_rsp.granted;
  assign grant_sub = pool_cellin_alloc_rsp.subslot;
  assign chunk_sub = bitdi_pool_chunk.subslot;
  assign seq_sub = pool_seq_frame.subslot;
  assign bch_sub = pool_bch_frame.subslot;
  assign head_sub = pool_out_head.subslot;
  assign head_shown = (32'(out_pool_pop_stream) < STREAMS) && pool_out_head_valid[STREAM_IDX_W'(out_pool_pop_stream)];

  function automatic logic in_range(input logic [SUBSLOT_W-1:0] subslot);
    return 32'(subslot) < SUBSLOTS;
  endfunction

  // the subslot becomes the youngest of its matrix
  function automatic pair_order_t stamp_last(input pair_order_t order,
                                             input logic [SUB_IDX_W-1:0] subslot);
    pair_order_t stamped;
    stamped = order;
    for (int i = 0; i < SUBSLOTS; i++) begin
      stamped[subslot][i] = 1'b0;
      stamped[i][subslot] = 32'(i) != 32'(subslot);
    end
    return stamped;
  endfunction

  // a subslot that holds no frame, or one that the pool may have let go of
  // without a sign at its ports (an aborted or a flushed frame)
  function automatic logic vacant(input sub_track_t entry);
    return (entry.state == ST_FREE) || (entry.state == ST_ABORTED) || entry.discardable;
  endfunction

  // a frame that the output has still to write, and may not be passed
  function automatic logic live(input sub_track_t entry);
    return !vacant(entry) && (entry.state != ST_DRAINING);
  endfunction

  // owner tracking
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_q <= '0;
      admit_before_q <= '0;
      end_before_q <= '0;
      decode_before_q <= '0;
      alloc_take_q <= 1'b0;
      alloc_req_q <= '0;
      flush_q <= '0;
    end else begin
      alloc_take_q <= alloc_take;
      alloc_req_q  <= cellin_pool_alloc_req;
      for (int t = 0; t < STREAMS; t++) begin
        flush_q[0][t] <= regs_all_stream_cfg[t].flush;
      end
      flush_q[1] <= flush_q[0];

      // a flush may discard the stream's frames that wait for the decoder,
      // and frames that end while it takes effect
      for (int i = 0; i < SUBSLOTS; i++) begin
        if ((regs_all_stream_cfg[STREAM_IDX_W'(track_q[i].stream)].flush ||
             flush_q[0][STREAM_IDX_W'(track_q[i].stream)] ||
             flush_q[1][STREAM_IDX_W'(track_q[i].stream)]) &&
            ((track_q[i].state == ST_ENDED) || (track_q[i].state == ST_ENDED_ERROR))) begin
          track_q[i].discardable <= 1'b1;
        end
      end

      if (grant && in_range(grant_sub)) begin
        track_q[grant_sub].state <= ST_FILLING;
        track_q[grant_sub].discardable <= 1'b0;
        track_q[grant_sub].stream <= alloc_req_q.frame.stream;
        track_q[grant_sub].is_short <= alloc_req_q.frame.is_short;
        track_q[grant_sub].index <= alloc_req_q.frame.index;
        admit_before_q <= stamp_last(admit_before_q, SUB_IDX_W'(grant_sub));
      end

      if (chunk_end && in_range(chunk_sub)) begin
        case (bitdi_pool_chunk.kind)
          CHUNK_END_ABORT: track_q[chunk_sub].state <= ST_ABORTED;
          CHUNK_END_ERROR: track_q[chunk_sub].state <= ST_ENDED_ERROR;
          default:         track_q[chunk_sub].state <= ST_ENDED;
        endcase
        end_before_q <= stamp_last(end_before_q, SUB_IDX_W'(chunk_sub));
      end

      if (seq_take && in_range(seq_sub)) begin
        track_q[seq_sub].state <= ST_DECODING;
        track_q[seq_sub].discardable <= 1'b0;
        decode_before_q <= stamp_last(decode_before_q, SUB_IDX_W'(seq_sub));
      end

      if (seq_pool_decoded_valid && in_range(seq_pool_decoded.subslot)) begin
        track_q[seq_pool_decoded.subslot].state <=
            (seq_pool_decoded.status.err == ERR_NONE) ? ST_DECODED : ST_DECODED_ERROR;
      end

      if (bch_take && in_range(bch_sub)) begin
        track_q[bch_sub].state <= ST_BCH;
      end

      if (bch_pool_result_valid && in_range(bch_pool_result.subslot)) begin
        track_q[bch_pool_result.subslot].state <= ST_CORRECTED;
      end

      if (out_pool_pop_valid && head_shown && in_range(head_sub)) begin
        track_q[head_sub].state <= ST_DRAINING;
      end

      if (out_pool_free_valid && in_range(out_pool_free_subslot)) begin
        track_q[out_pool_free_subslot].state  <= ST_FREE;
        track_q[out_pool_free_subslot].reused <= 1'b1;
      end

    end
  end

  // grant: a free subslot, and a whole free slot for a normal frame
  logic grant_vacant;
  logic grant_shape;
  sub_state_e grant_state;

  always_comb begin
    grant_vacant = 1'b1;
    grant_shape  = 1'b1;
    grant_state  = ST_FREE;
    if (in_range(grant_sub)) begin
      grant_vacant = vacant(track_q[grant_sub]);
      grant_state  = track_q[grant_sub].state;
      if (!alloc_req_q.frame.is_short) begin
        grant_shape = grant_sub[1:0] == 2'd0;
        for (int q = 1; q < 4; q++) begin
          if (!vacant(track_q[SUBSLOT_W'(grant_sub|SUBSLOT_W'(q))])) grant_shape = 1'b0;
        end
      end else begin
        grant_shape = vacant(track_q[{grant_sub[SUBSLOT_W-1:2], 2'b00}]) ||
            track_q[{grant_sub[SUBSLOT_W-1:2], 2'b00}].is_short;
      end
    end
  end

  // decoder: the oldest frame whose last chunk was written, ended without error
  logic seq_oldest;
  logic seq_fields;

  always_comb begin
    seq_oldest = in_range(seq_sub) && (track_q[seq_sub].state == ST_ENDED);
    seq_fields = 1'b0;
    if (in_range(seq_sub)) begin
      seq_fields = (pool_seq_frame.frame.stream == track_q[seq_sub].stream) &&
          (pool_seq_frame.frame.index == track_q[seq_sub].index) &&
          (pool_seq_frame.frame.is_short == track_q[seq_sub].is_short);
      for (int i = 0; i < SUBSLOTS; i++) begin
        if ((track_q[i].state == ST_ENDED) && !track_q[i].discardable &&
            end_before_q[i][SUB_IDX_W'(seq_sub)]) begin
          seq_oldest = 1'b0;
        end
      end
    end
  end

  // BCH: decoded frames in the order the decoder took them
  logic bch_oldest;
  logic bch_fields;

  always_comb begin
    bch_oldest = in_range(bch_sub) &&
        ((track_q[bch_sub].state == ST_DECODED) || (track_q[bch_sub].state == ST_DECODED_ERROR));
    bch_fields = 1'b0;
    if (in_range(bch_sub)) begin
      bch_fields = (pool_bch_frame.frame.stream == track_q[bch_sub].stream) &&
          (pool_bch_frame.frame.index == track_q[bch_sub].index);
      for (int i = 0; i < SUBSLOTS; i++) begin
        if (((track_q[i].state == ST_DECODING) || (track_q[i].state == ST_DECODED)) &&
            decode_before_q[i][SUB_IDX_W'(bch_sub)]) begin
          bch_oldest = 1'b0;
        end
      end
    end
  end

  // output: a finished frame of the named stream, and no older frame of that
  // stream still held, so nothing is lost, duplicated or overtaken
  logic head_ready;
  logic head_fields;
  logic head_oldest;
  sub_track_t head_entry;

  always_comb begin
    head_entry = in_range(head_sub) ? track_q[head_sub] : '0;
    head_ready = in_range(head_sub) &&
        ((head_entry.state == ST_CORRECTED) || (head_entry.state == ST_ENDED_ERROR) ||
         (head_entry.state == ST_DECODED_ERROR));
    head_fields = in_range(head_sub) && (head_entry.stream == out_pool_pop_stream) &&
        (pool_out_head.frame.stream == out_pool_pop_stream) &&
        (pool_out_head.frame.index == head_entry.index) &&
        (pool_out_head.frame.is_short == head_entry.is_short);
    head_oldest = 1'b1;
    if (in_range(head_sub)) begin
      for (int i = 0; i < SUBSLOTS; i++) begin
        if (live(
                track_q[i]
            ) && (track_q[i].stream == out_pool_pop_stream) &&
                admit_before_q[i][SUB_IDX_W'(head_sub)]) begin
          head_oldest = 1'b0;
        end
      end
    end
  end

  // properties, as one clocked expression each for the proofs and as
  // implications for the simulator
`ifdef FORMAL
  a_alloc_answer :
  assert property (@(posedge clk) !rst_n || (pool_cellin_alloc_rsp_valid == alloc_take_q));
  a_grant_range :
  assert property (@(posedge clk) !rst_n || !grant || in_range(grant_sub));
  a_grant_free :
  assert property (@(posedge clk) !rst_n || !grant || grant_vacant);
  a_grant_shape :
  assert property (@(posedge clk) !rst_n || !grant || grant_shape);
  a_decode_order :
  assert property (@(posedge clk) !rst_n || !pool_seq_valid || seq_oldest);
  a_decode_frame :
  assert property (@(posedge clk) !rst_n || !pool_seq_valid || seq_fields);
  a_bch_order :
  assert property (@(posedge clk) !rst_n || !pool_bch_valid || bch_oldest);
  a_bch_frame :
  assert property (@(posedge clk) !rst_n || !pool_bch_valid || bch_fields);
  a_out_ready :
  assert property (@(posedge clk) !rst_n || !head_shown || head_ready);
  a_out_frame :
  assert property (@(posedge clk) !rst_n || !head_shown || head_fields);
  a_out_order :
  assert property (@(posedge clk) !rst_n || !(head_shown && out_pool_pop_valid) || head_oldest);
`else
  a_alloc_answer :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_take |=> pool_cellin_alloc_rsp_valid);
  a_alloc_answer_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    pool_cellin_alloc_rsp_valid |-> alloc_take_q);
  a_grant_range :
  assert property (@(posedge clk) disable iff (!rst_n) grant |-> in_range(grant_sub));
  a_grant_free :
  assert property (@(posedge clk) disable iff (!rst_n) grant |-> grant_vacant);
  a_grant_shape :
  assert property (@(posedge clk) disable iff (!rst_n) grant |-> grant_shape);
  a_decode_order :
  assert property (@(posedge clk) disable iff (!rst_n) pool_seq_valid |-> seq_oldest);
  a_decode_frame :
  assert property (@(posedge clk) disable iff (!rst_n) pool_seq_valid |-> seq_fields);
  a_bch_order :
  assert property (@(posedge clk) disable iff (!rst_n) pool_bch_valid |-> bch_oldest);
  a_bch_frame :
  assert property (@(posedge clk) disable iff (!rst_n) pool_bch_valid |-> bch_fields);
  a_out_ready :
  assert property (@(posedge clk) disable iff (!rst_n) head_shown |-> head_ready);
  a_out_frame :
  assert property (@(posedge clk) disable iff (!rst_n) head_shown |-> head_fields);
  a_out_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    head_shown && out_pool_pop_valid |-> head_oldest);
`endif

  // cases each bound must reach
  logic seq_waiting;
  logic bch_waiting;
  logic out_waiting;

  always_comb begin
    seq_waiting = 1'b0;
    bch_waiting = 1'b0;
    out_waiting = 1'b0;
    for (int i = 0; i < SUBSLOTS; i++) begin
      if (seq_take && (32'(i) != 32'(seq_sub)) && (track_q[i].state == ST_ENDED))
        seq_waiting = 1'b1;
      if (bch_take && (32'(i) != 32'(bch_sub)) &&
          ((track_q[i].state == ST_DECODING) || (track_q[i].state == ST_DECODED))) begin
        bch_waiting = 1'b1;
      end
      if (head_shown && out_pool_pop_valid && (32'(i) != 32'(head_sub)) && live(
              track_q[i]
          ) && (track_q[i].stream == out_pool_pop_stream)) begin
        out_waiting = 1'b1;
      end
    end
  end

  c_decode_behind :
  cover property (@(posedge clk) rst_n && seq_waiting);
  c_short_grant :
  cover property (@(posedge clk) rst_n && grant && alloc_req_q.frame.is_short && (grant_sub[1:0] != 2'd0));
  c_abort_regrant :
  cover property (@(posedge clk) rst_n && grant && in_range(
      grant_sub
  ) && (grant_state == ST_ABORTED));
  c_bch_behind :
  cover property (@(posedge clk) rst_n && bch_waiting);
  c_pop :
  cover property (@(posedge clk) rst_n && head_shown && out_pool_pop_valid);
  c_pop_behind :
  cover property (@(posedge clk) rst_n && out_waiting);
  c_free :
  cover property (@(posedge clk) rst_n && out_pool_free_valid);
  c_free_regrant :
  cover property (@(posedge clk) rst_n && grant && in_range(
      grant_sub
  ) && (grant_state == ST_FREE) && track_q[grant_sub].reused);

endmodule
/* verilator lint_on UNUSEDSIGNAL */
