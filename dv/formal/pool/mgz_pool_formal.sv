// The harness drives every input of the pool freely within the rules its
// neighbours keep, and holds reset for the first cycle through an initial
// value, which the formal tools honour.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off PROCASSINIT */
/* verilator lint_off SYNCASYNCNET */
module mgz_pool_formal
  import mgz_pkg::*;
  import mgz_pool_order_pkg::*;
#(
    parameter  int unsigned STREAMS  = 2,
    parameter  int unsigned SLOTS    = 3,
    localparam int unsigned SUBSLOTS = 4 * SLOTS,
    localparam int unsigned STREAM_IDX_W = (STREAMS > 1) ? $clog2(STREAMS) : 1
) (
    input logic                            clk,
    input mgz_stream_cfg_t [  STREAMS-1:0] regs_all_stream_cfg,
    input logic                            cellin_pool_alloc_valid,
    input mgz_alloc_req_t                  cellin_pool_alloc_req,
    input logic                            bitdi_pool_valid,
    input mgz_chunk_t                      bitdi_pool_chunk,
    input logic                            seq_pool_ready,
    input logic                            seq_pool_decoded_valid,
    input mgz_decoded_t                    seq_pool_decoded,
    input logic                            bch_pool_ready,
    input logic                            bch_pool_result_valid,
    input mgz_bch_result_t                 bch_pool_result,
    input logic                            out_pool_pop_valid,
    input logic            [ STREAM_W-1:0] out_pool_pop_stream,
    input logic                            out_pool_free_valid,
    input logic            [SUBSLOT_W-1:0] out_pool_free_subslot
);

  localparam int unsigned BCH_FRAMES = 3;
  localparam int unsigned BCH_W = $clog2(BCH_FRAMES + 1);

  logic rst_n;
  logic pool_cellin_alloc_ready;
  logic pool_cellin_alloc_rsp_valid;
  mgz_alloc_rsp_t pool_cellin_alloc_rsp;
  logic [STREAMS-1:0] pool_cellin_stream_room;
  logic pool_bitdi_ready;
  logic pool_seq_valid;
  mgz_slot_frame_t pool_seq_frame;
  logic pool_seq_slot_free;
  logic [CIRC_SIZE*LLR_W-1:0] pool_ldpc_ft_data;
  logic pool_bch_valid;
  mgz_slot_frame_t pool_bch_frame;
  logic pool_bch_hd_rd_ready;
  logic [CIRC_SIZE-1:0] pool_bch_hd_rd_data;
  logic [STREAMS-1:0] pool_out_head_valid;
  mgz_done_t pool_out_head;
  mgz_bank_use_t pool_regs_bank_release;
  logic pool_regs_rb_ready;
  logic pool_regs_rb_rvalid;
  logic [31:0] pool_regs_rb_rdata;
  logic [STREAMS-1:0] pool_regs_stream_busy;
  logic pool_regs_idle;

  // the stores, the readback window and the first-touch and hard-decision
  // ports move data only, so they stay idle
  mgz_pool #(
      .STREAMS(STREAMS),
      .SLOTS  (SLOTS),
      .LANES  (90)
  ) u_pool (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .regs_all_global_cfg        ('0),
      .regs_all_stream_cfg        (regs_all_stream_cfg),
      .cellin_pool_alloc_valid    (cellin_pool_alloc_valid),
      .cellin_pool_alloc_req      (cellin_pool_alloc_req),
      .pool_cellin_alloc_ready    (pool_cellin_alloc_ready),
      .pool_cellin_alloc_rsp_valid(pool_cellin_alloc_rsp_valid),
      .pool_cellin_alloc_rsp      (pool_cellin_alloc_rsp),
      .pool_cellin_stream_room    (pool_cellin_stream_room),
      .bitdi_pool_valid           (bitdi_pool_valid),
      .bitdi_pool_chunk           (bitdi_pool_chunk),
      .pool_bitdi_ready           (pool_bitdi_ready),
      .pool_seq_valid             (pool_seq_valid),
      .pool_seq_frame             (pool_seq_frame),
      .seq_pool_ready             (seq_pool_ready),
      .pool_seq_slot_free         (pool_seq_slot_free),
      .seq_pool_ft_valid          (1'b0),
      .seq_pool_ft_read           (1'b0),
      .seq_pool_ft_subslot        ('0),
      .seq_pool_ft_group          ('0),
      .pool_ldpc_ft_data          (pool_ldpc_ft_data),
      .ldpc_pool_hd_valid         (1'b0),
      .ldpc_pool_hd_subslot       ('0),
      .ldpc_pool_hd_group         ('0),
      .ldpc_pool_hd_mask          ('0),
      .ldpc_pool_hd_data          ('0),
      .seq_pool_decoded_valid     (seq_pool_decoded_valid),
      .seq_pool_decoded           (seq_pool_decoded),
      .pool_bch_valid             (pool_bch_valid),
      .pool_bch_frame             (pool_bch_frame),
      .bch_pool_ready             (bch_pool_ready),
      .bch_pool_hd_rd_valid       (1'b0),
      .bch_pool_hd_rd_subslot     ('0),
      .bch_pool_hd_rd_group       ('0),
      .pool_bch_hd_rd_ready       (pool_bch_hd_rd_ready),
      .pool_bch_hd_rd_data        (pool_bch_hd_rd_data),
      .bch_pool_result_valid      (bch_pool_result_valid),
      .bch_pool_result            (bch_pool_result),
      .pool_out_head_valid        (pool_out_head_valid),
      .pool_out_head              (pool_out_head),
      .out_pool_pop_valid         (out_pool_pop_valid),
      .out_pool_pop_stream        (out_pool_pop_stream),
      .out_pool_free_valid        (out_pool_free_valid),
      .out_pool_free_subslot      (out_pool_free_subslot),
      .pool_regs_bank_release     (pool_regs_bank_release),
      .regs_pool_rb_valid         (1'b0),
      .regs_pool_rb_req           ('0),
      .pool_regs_rb_ready         (pool_regs_rb_ready),
      .pool_regs_rb_rvalid        (pool_regs_rb_rvalid),
      .pool_regs_rb_rdata         (pool_regs_rb_rdata),
      .pool_regs_stream_busy      (pool_regs_stream_busy),
      .pool_regs_idle             (pool_regs_idle)
  );

  mgz_pool_order_chk #(
      .STREAMS(STREAMS),
      .SLOTS  (SLOTS)
  ) u_chk (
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

  // reset in the first cycle only
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  assign rst_n = started_q;

  // requests and chunks stay put until taken; settings stay put after reset
  logic alloc_hold_q;
  mgz_alloc_req_t alloc_req_q;
  logic chunk_hold_q;
  mgz_chunk_t chunk_q;
  mgz_stream_cfg_t [STREAMS-1:0] stream_cfg_q;

  always_ff @(posedge clk) begin
    alloc_hold_q <= rst_n && cellin_pool_alloc_valid && !pool_cellin_alloc_ready;
    alloc_req_q  <= cellin_pool_alloc_req;
    chunk_hold_q <= rst_n && bitdi_pool_valid && !pool_bitdi_ready;
    chunk_q      <= bitdi_pool_chunk;
    stream_cfg_q <= regs_all_stream_cfg;
  end

  // a stream's frames end in the order they were granted, because one lane
  // carries each stream and the lane assembles one frame at a time; the
  // ownership proof drops this rule (POOL_ANY_END_ORDER) to keep its cone small
  logic chunk_filling;
  logic chunk_first;

  always_comb begin
    chunk_filling = 1'b0;
    chunk_first   = 1'b1;
    if (32'(bitdi_pool_chunk.subslot) < SUBSLOTS) begin
      chunk_filling = u_chk.track_q[bitdi_pool_chunk.subslot].state == ST_FILLING;
`ifndef POOL_ANY_END_ORDER
      for (int i = 0; i < SUBSLOTS; i++) begin
        if ((u_chk.track_q[i].state == ST_FILLING) &&
            (u_chk.track_q[i].stream == u_chk.track_q[bitdi_pool_chunk.subslot].stream) &&
            u_chk.admit_before_q[i][bitdi_pool_chunk.subslot]) begin
          chunk_first = 1'b0;
        end
      end
`endif
    end
  end

  // frames in the BCH unit, which answers in the order it took them
  logic [BCH_FRAMES-1:0][SUBSLOT_W-1:0] bch_fifo_q;
  logic [BCH_W-1:0] bch_held;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bch_held <= '0;
    end else begin
      if (bch_pool_result_valid) begin
        for (int k = 0; k + 1 < BCH_FRAMES; k++) bch_fifo_q[k] <= bch_fifo_q[k+1];
      end
      if (pool_bch_valid && bch_pool_ready) begin
        bch_fifo_q[bch_held-BCH_W'(bch_pool_result_valid)] <= pool_bch_frame.subslot;
      end
      bch_held <= bch_held + BCH_W'(pool_bch_valid && bch_pool_ready) - BCH_W'(bch_pool_result_valid);
    end
  end

  always_comb begin
    if (alloc_hold_q) begin
      assume (cellin_pool_alloc_valid && (cellin_pool_alloc_req == alloc_req_q));
    end
    if (chunk_hold_q) begin
      assume (bitdi_pool_valid && (bitdi_pool_chunk == chunk_q));
    end
    if (rst_n) begin
      assume (regs_all_stream_cfg == stream_cfg_q);
    end
    assume (32'(cellin_pool_alloc_req.frame.stream) < STREAMS);
    if (bitdi_pool_valid) begin
      assume (chunk_filling);
      if (bitdi_pool_chunk.kind != CHUNK_DATA) assume (chunk_first);
    end
    if (seq_pool_decoded_valid) begin
      assume (32'(seq_pool_decoded.subslot) < SUBSLOTS);
      assume (u_chk.track_q[seq_pool_decoded.subslot].state == ST_DECODING);
    end
    if (bch_held == BCH_W'(BCH_FRAMES)) assume (!bch_pool_ready);
    if (bch_pool_result_valid) begin
      assume ((bch_held != '0) && (bch_pool_result.subslot == bch_fifo_q[0]));
    end
    if (out_pool_pop_valid) begin
      assume (32'(out_pool_pop_stream) < STREAMS);
      assume (pool_out_head_valid[STREAM_IDX_W'(out_pool_pop_stream)]);
    end
    if (out_pool_free_valid) begin
      assume (32'(out_pool_free_subslot) < SUBSLOTS);
      assume (u_chk.track_q[out_pool_free_subslot].state == ST_DRAINING);
    end
  end

  // fields that only ride along with a frame are held at zero; a frame keeps
  // its stream, size and a short index, and a stream its enable, source and
  // quota (no flush, pause or bypass)
  for (genvar t = 0; t < STREAMS; t++) begin : g_stream_cfg
    mgz_stream_cfg_t used;

    always_comb begin
      used = '0;
      used.enable = regs_all_stream_cfg[t].enable;
      used.source = regs_all_stream_cfg[t].source;
      used.slot_quota = regs_all_stream_cfg[t].slot_quota;
      assume (regs_all_stream_cfg[t] == used);
    end
  end

  mgz_alloc_req_t alloc_used;
  mgz_chunk_t chunk_used;

  always_comb begin
    alloc_used = '0;
    alloc_used.frame.stream = cellin_pool_alloc_req.frame.stream;
    alloc_used.frame.lane = cellin_pool_alloc_req.frame.lane;
    alloc_used.frame.is_short = cellin_pool_alloc_req.frame.is_short;
    alloc_used.frame.index[3:0] = cellin_pool_alloc_req.frame.index[3:0];
    assume (cellin_pool_alloc_req == alloc_used);
    chunk_used = '0;
    chunk_used.kind = bitdi_pool_chunk.kind;
    chunk_used.subslot = bitdi_pool_chunk.subslot;
    assume (bitdi_pool_chunk == chunk_used);
    assume (seq_pool_decoded.status == '0);
    assume (bch_pool_result.corrections == '0);
  end

  // helper invariants, which tie the pool to the checker's record of each frame
  localparam int unsigned QUEUE_W = $clog2(SUBSLOTS);
  localparam int unsigned POS_W = $clog2(SUBSLOTS + 2);
  localparam logic [2:0] POOL_FREE = 3'd0;
  localparam logic [2:0] POOL_FILLING = 3'd1;
  localparam logic [2:0] POOL_READY = 3'd2;
  localparam logic [2:0] POOL_DECODING = 3'd3;
  localparam logic [2:0] POOL_DECODED = 3'd4;
  localparam logic [2:0] POOL_CORRECTED = 3'd5;
  localparam logic [2:0] POOL_DRAINING = 3'd6;

  // stages of a frame in the pool, oldest first
  typedef enum logic [2:0] {
    STAGE_DONE,
    STAGE_ORDER,
    STAGE_DECODE,
    STAGE_CHUNK,
    STAGE_FILLING
  } stage_e;

  function automatic logic [QUEUE_W-1:0] queue_index(input logic [QUEUE_W-1:0] pointer,
                                                     input int unsigned offset);
    return QUEUE_W'((32'(pointer) + offset >= SUBSLOTS) ?
        32'(pointer) + offset - SUBSLOTS : 32'(pointer) + offset);
  endfunction

  // a frame the output unit has still to take, as the checker defines it
  function automatic logic live_frame(input sub_track_t entry);
    return (entry.state != ST_FREE) && (entry.state != ST_ABORTED) && !entry.discardable &&
        (entry.state != ST_DRAINING);
  endfunction

  // where each subslot sits in the chunk, decode, order and done queues
  logic [SUBSLOTS-1:0] granting;
  logic [SUBSLOTS-1:0] in_chunk;
  logic [SUBSLOTS-1:0][1:0] chunk_kind;
  logic [SUBSLOTS-1:0] in_decode;
  logic [SUBSLOTS-1:0] in_order;
  logic [SUBSLOTS-1:0] in_done;
  logic [SUBSLOTS-1:0] in_bch;
  logic [SUBSLOTS-1:0][POS_W-1:0] chunk_pos;
  logic [SUBSLOTS-1:0][POS_W-1:0] decode_pos;
  logic [SUBSLOTS-1:0][POS_W-1:0] order_pos;
  logic [SUBSLOTS-1:0] done_found;
  logic [SUBSLOTS-1:0][POS_W-1:0] done_pos;
  logic [STREAMS-1:0][POS_W-1:0] done_length_q;
  logic [SUBSLOTS-1:0][2:0] places;
  logic [POS_W-1:0] order_passed;
  mgz_chunk_t [1:0] chunk_entry;
  logic [1:0] chunk_entry_valid;
  logic [SUBSLOTS-1:0][QUEUE_W-1:0] decode_entry;
  logic [SUBSLOTS-1:0][QUEUE_W-1:0] order_entry;

  assign order_passed = POS_W'(u_pool.order_count_q - u_pool.order_wait_q);

  always_comb begin
    chunk_entry[0] = u_pool.chunk_head;
    chunk_entry[1] = '0;
    chunk_entry[1].kind = u_pool.chunk_tag_q[!u_pool.chunk_rd_ptr_q].kind;
    chunk_entry[1].subslot = u_pool.chunk_tag_q[!u_pool.chunk_rd_ptr_q].subslot;
    chunk_entry_valid[0] = u_pool.chunk_count_q != '0;
    chunk_entry_valid[1] = u_pool.chunk_count_q == 2'd2;
    for (int k = 0; k < SUBSLOTS; k++) begin
      decode_entry[k] = u_pool.decode_q[queue_index(u_pool.decode_rd_q, k)];
      order_entry[k]  = u_pool.order_q[queue_index(u_pool.order_rd_q, k)];
    end
    for (int i = 0; i < SUBSLOTS; i++) begin
      granting[i] = pool_cellin_alloc_rsp_valid && pool_cellin_alloc_rsp.granted &&
          (pool_cellin_alloc_rsp.subslot == SUBSLOT_W'(i));
      in_chunk[i] = 1'b0;
      chunk_kind[i] = CHUNK_DATA;
      chunk_pos[i] = '0;
      for (int k = 0; k < 2; k++) begin
        if (chunk_entry_valid[k] && (chunk_entry[k].kind != CHUNK_DATA) &&
            (chunk_entry[k].subslot == SUBSLOT_W'(i))) begin
          in_chunk[i]   = 1'b1;
          chunk_kind[i] = chunk_entry[k].kind;
          chunk_pos[i]  = POS_W'(k);
        end
      end
      in_decode[i]  = 1'b0;
      decode_pos[i] = '0;
      in_order[i]   = 1'b0;
      order_pos[i]  = '0;
      for (int k = 0; k < SUBSLOTS; k++) begin
        if ((32'(u_pool.decode_count_q) > k) && (decode_entry[k] == QUEUE_W'(i))) begin
          in_decode[i]  = 1'b1;
          decode_pos[i] = POS_W'(k);
        end
        if ((32'(u_pool.order_count_q) > k) && (order_entry[k] == QUEUE_W'(i))) begin
          in_order[i]  = 1'b1;
          order_pos[i] = POS_W'(k);
        end
      end
      // a corrected frame past the order queue waits in its stream's done list
      in_done[i] = (3'(u_pool.sub_state_q[i]) == POOL_CORRECTED) && !in_order[i];
      in_bch[i]  = 1'b0;
      for (int k = 0; k < BCH_FRAMES; k++) begin
        if ((32'(bch_held) > k) && (bch_fifo_q[k] == SUBSLOT_W'(i))) in_bch[i] = 1'b1;
      end
      places[i] = 3'(in_chunk[i]) + 3'(in_decode[i]) + 3'(in_order[i]) + 3'(in_done[i]);
    end
  end

  // the pool's state of a subslot, as the checker's record allows it
  logic [SUBSLOTS-1:0] state_agrees;

  always_comb begin
    for (int i = 0; i < SUBSLOTS; i++) begin
      logic [2:0] state;
      logic skip;
      logic wait_bch;
      logic nowhere;
      state = 3'(u_pool.sub_state_q[i]);
      skip = u_pool.sub_skip_bch_q[i];
      wait_bch = in_order[i] && (order_pos[i] >= order_passed);
      nowhere = places[i] == '0;
      case (u_chk.track_q[i].state)
        ST_FREE:
        state_agrees[i] = nowhere && (granting[i] ? (state == POOL_FILLING) : (state == POOL_FREE));
        ST_FILLING: state_agrees[i] = nowhere && !granting[i] && (state == POOL_FILLING);
        ST_ABORTED:
        state_agrees[i] = (in_chunk[i] && (chunk_kind[i] == CHUNK_END_ABORT) && !granting[i] &&
                           (state == POOL_FILLING)) ||
            (nowhere && (granting[i] ? (state == POOL_FILLING) : (state == POOL_FREE)));
        ST_ENDED:
        state_agrees[i] = !granting[i] && !skip &&
            ((in_chunk[i] && (chunk_kind[i] == CHUNK_END_OK) && (state == POOL_FILLING)) ||
             (in_decode[i] && (state == POOL_READY)));
        ST_ENDED_ERROR:
        state_agrees[i] = !granting[i] &&
            ((in_chunk[i] && (chunk_kind[i] == CHUNK_END_ERROR) && (state == POOL_FILLING) && !skip) ||
             (in_decode[i] && (state == POOL_READY) && skip) ||
             (in_order[i] && (state == POOL_DECODED) && skip) ||
             (in_done[i] && (state == POOL_CORRECTED) && skip));
        ST_DECODING:
        state_agrees[i] = !granting[i] && !skip && wait_bch && (state == POOL_DECODING);
        ST_DECODED: state_agrees[i] = !granting[i] && !skip && wait_bch && (state == POOL_DECODED);
        ST_BCH:
        state_agrees[i] = !granting[i] && !skip && in_order[i] && !wait_bch && in_bch[i] &&
            (state == POOL_DECODED);
        ST_CORRECTED:
        state_agrees[i] = !granting[i] && !skip && ((in_order[i] && !wait_bch) || in_done[i]) &&
            (state == POOL_CORRECTED);
        ST_DRAINING: state_agrees[i] = nowhere && !granting[i] && (state == POOL_DRAINING);
        default: state_agrees[i] = 1'b0;
      endcase
      if ((state == POOL_FILLING) && skip) state_agrees[i] = 1'b0;
    end
  end

  // ranks by stage and position, for the order of ends, decodes and admits
  logic [SUBSLOTS-1:0][2+POS_W:0] rank;

  always_comb begin
    for (int i = 0; i < SUBSLOTS; i++) begin
      if (in_done[i]) rank[i] = {STAGE_DONE, done_pos[i]};
      else if (in_order[i]) rank[i] = {STAGE_ORDER, order_pos[i]};
      else if (in_decode[i]) rank[i] = {STAGE_DECODE, decode_pos[i]};
      else if (in_chunk[i]) rank[i] = {STAGE_CHUNK, chunk_pos[i]};
      else rank[i] = {STAGE_FILLING, POS_W'(0)};
    end
  end

  // queue fill levels as counts of their members, which spares the solver a
  // pigeonhole argument when a queue nears its depth
  logic [POS_W-1:0] decode_members;
  logic [POS_W-1:0] order_members;
  logic [POS_W-1:0] done_members;
  logic [POS_W-1:0] done_total;

  always_comb begin
    decode_members = '0;
    order_members  = '0;
    done_members   = '0;
    for (int i = 0; i < SUBSLOTS; i++) begin
      decode_members = decode_members + POS_W'(in_decode[i]);
      order_members  = order_members + POS_W'(in_order[i]);
      done_members   = done_members + POS_W'(in_done[i]);
    end
    done_total = '0;
    for (int t = 0; t < STREAMS; t++) done_total = done_total + done_length_q[t];
  end

  always_comb begin
    if (rst_n) begin
      i_queue_counts :
      assert ((decode_members == POS_W'(u_pool.decode_count_q)) &&
              (order_members == POS_W'(u_pool.order_count_q)) && (done_members == done_total));
      i_flush_none : assert ((u_chk.flush_q == '0) && (u_pool.sub_discard_q == '0));
      i_chunk_count : assert (u_pool.chunk_count_q <= 2'd2);
      i_chunk_pointers :
      assert (u_pool.chunk_wr_ptr_q == (u_pool.chunk_rd_ptr_q ^ u_pool.chunk_count_q[0]));
      i_decode_pointers :
      assert ((32'(u_pool.decode_count_q) <= SUBSLOTS) && (32'(u_pool.decode_rd_q) < SUBSLOTS) &&
              (u_pool.decode_wr_q == queue_index(
          u_pool.decode_rd_q, 32'(u_pool.decode_count_q)
      )));
      i_order_pointers :
      assert ((32'(u_pool.order_count_q) <= SUBSLOTS) && (32'(u_pool.order_rd_q) < SUBSLOTS) &&
              (u_pool.order_wait_q <= u_pool.order_count_q) &&
              (u_pool.order_wr_q == queue_index(
          u_pool.order_rd_q, 32'(u_pool.order_count_q)
      )) && (u_pool.order_bch_q == queue_index(
          u_pool.order_rd_q, 32'(order_passed)
      )));
      i_order_head : assert (u_pool.order_head_q == u_pool.order_q[u_pool.order_rd_q]);
      i_decode_head : assert (u_pool.decode_head_q == u_pool.decode_q[u_pool.decode_rd_q]);
      i_bch_count : assert (32'(bch_held) <= BCH_FRAMES);
      i_answer : assert (pool_cellin_alloc_rsp_valid == u_chk.alloc_take_q);
      i_answer_range :
      assert (!pool_cellin_alloc_rsp.granted || (32'(pool_cellin_alloc_rsp.subslot) < SUBSLOTS));
      i_chunk_distinct :
      assert (!chunk_entry_valid[1] || (chunk_entry[0].kind == CHUNK_DATA) ||
              (chunk_entry[1].kind == CHUNK_DATA) ||
              (chunk_entry[0].subslot != chunk_entry[1].subslot));
    end
  end

  // a normal frame holds quarter 0 of a slot alone, short frames the others
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    always_comb begin
      if (rst_n && u_pool.sub_busy[4*slot] && !u_pool.sub_short[4*slot]) begin
        i_normal_alone : assert (u_pool.sub_busy[4*slot+1+:3] == '0);
      end
      if (rst_n) begin
        i_short_quarters :
        assert ((u_pool.sub_short[4*slot+1+:3] | ~u_pool.sub_busy[4*slot+1+:3]) == '1);
      end
    end
  end

  for (genvar k = 0; k < 2; k++) begin : g_chunk_entry
    always_comb begin
      if (rst_n && chunk_entry_valid[k]) begin
        i_chunk_range : assert (32'(chunk_entry[k].subslot) < SUBSLOTS);
      end
    end
  end

  // queue entries lie in the pool and name distinct subslots
  for (genvar k = 0; k < SUBSLOTS; k++) begin : g_entry
    always_comb begin
      if (rst_n && (32'(u_pool.decode_count_q) > k)) begin
        i_decode_range : assert (32'(decode_entry[k]) < SUBSLOTS);
      end
      if (rst_n && (32'(u_pool.order_count_q) > k)) begin
        i_order_range : assert (32'(order_entry[k]) < SUBSLOTS);
      end
    end

    for (genvar m = 0; m < k; m++) begin : g_before
      always_comb begin
        if (rst_n && (32'(u_pool.decode_count_q) > k)) begin
          i_decode_distinct : assert (decode_entry[k] != decode_entry[m]);
        end
        if (rst_n && (32'(u_pool.order_count_q) > k)) begin
          i_order_distinct : assert (order_entry[k] != order_entry[m]);
        end
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      i_bch_range :
      assert (((bch_held < 2'd1) || (32'(bch_fifo_q[0]) < SUBSLOTS)) &&
              ((bch_held < 2'd2) || (32'(bch_fifo_q[1]) < SUBSLOTS)) &&
              ((bch_held < 2'd3) || (32'(bch_fifo_q[2]) < SUBSLOTS)));
      i_bch_distinct :
      assert (((bch_held < 2'd2) || (bch_fifo_q[0] != bch_fifo_q[1])) &&
              ((bch_held < 2'd3) || ((bch_fifo_q[0] != bch_fifo_q[2]) &&
                                     (bch_fifo_q[1] != bch_fifo_q[2]))));
    end
  end

  // a copy of each stream's done list, kept beside the pool's links
  logic [STREAMS-1:0][SUBSLOTS-1:0][QUEUE_W-1:0] done_list_q;
  logic [STREAMS-1:0] done_push;
  logic [STREAMS-1:0] done_pop;

  always_comb begin
    for (int t = 0; t < STREAMS; t++) begin
      done_push[t] = u_pool.order_pop_p0 && (u_pool.done_push_stream == STREAM_IDX_W'(t));
      done_pop[t]  = out_pool_pop_valid && (out_pool_pop_stream == STREAM_W'(t));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_length_q <= '0;
    end else begin
      for (int t = 0; t < STREAMS; t++) begin
        done_length_q[t] <= done_length_q[t] + POS_W'(done_push[t]) - POS_W'(done_pop[t]);
        if (done_pop[t]) begin
          for (int k = 0; k + 1 < SUBSLOTS; k++) done_list_q[t][k] <= done_list_q[t][k+1];
        end
        if (done_push[t]) begin
          done_list_q[t][done_length_q[t]-POS_W'(done_pop[t])] <= u_pool.order_head;
        end
      end
    end
  end

  always_comb begin
    for (int i = 0; i < SUBSLOTS; i++) begin
      done_found[i] = 1'b0;
      done_pos[i]   = '0;
      for (int t = 0; t < STREAMS; t++) begin
        for (int k = 0; k < SUBSLOTS; k++) begin
          if ((32'(done_length_q[t]) > k) && (done_list_q[t][k] == QUEUE_W'(i))) begin
            done_found[i] = 1'b1;
            done_pos[i]   = POS_W'(k);
          end
        end
      end
    end
  end

  for (genvar t = 0; t < STREAMS; t++) begin : g_done
    always_comb begin
      if (rst_n) begin
        i_done_length :
        assert ((32'(done_length_q[t]) <= SUBSLOTS) &&
                (u_pool.done_valid_q[t] == (done_length_q[t] != '0)));
      end
      if (rst_n && u_pool.done_valid_q[t]) begin
        i_done_ends :
        assert ((u_pool.done_head_q[t] == done_list_q[t][0]) &&
                (u_pool.done_tail_q[t] == done_list_q[t][done_length_q[t]-1'b1]));
      end
    end

    for (genvar k = 0; k < SUBSLOTS; k++) begin : g_entry
      logic [QUEUE_W-1:0] entry;

      assign entry = done_list_q[t][k];

      always_comb begin
        if (rst_n && (32'(done_length_q[t]) > k)) begin
          i_done_entry :
          assert ((32'(entry) < SUBSLOTS) && in_done[entry] &&
                  (u_pool.sub_frame_q[entry].stream == STREAM_W'(t)));
        end
      end

      if (k + 1 < SUBSLOTS) begin : g_link
        always_comb begin
          if (rst_n && (32'(done_length_q[t]) > k + 1)) begin
            i_done_next : assert (u_pool.done_next_q[entry] == done_list_q[t][k+1]);
          end
        end
      end

      for (genvar m = 0; m < k; m++) begin : g_before
        always_comb begin
          if (rst_n && (32'(done_length_q[t]) > k)) begin
            i_done_distinct : assert (entry != g_entry[m].entry);
          end
        end
      end
    end
  end

  for (genvar i = 0; i < SUBSLOTS; i++) begin : g_subslot
    always_comb begin
      if (rst_n) begin
        i_state : assert (state_agrees[i]);
        i_one_place : assert (places[i] <= 3'd1);
        i_done_found : assert (done_found[i] == in_done[i]);
        i_bch_state : assert (in_bch[i] == (u_chk.track_q[i].state == ST_BCH));
      end
      if (rst_n && (u_chk.track_q[i].state != ST_FREE) && (u_chk.track_q[i].state != ST_ABORTED)) begin
        i_frame :
        assert ((u_pool.sub_frame_q[i].stream == u_chk.track_q[i].stream) &&
                (u_pool.sub_frame_q[i].is_short == u_chk.track_q[i].is_short) &&
                (u_pool.sub_frame_q[i].index == u_chk.track_q[i].index) &&
                (32'(u_chk.track_q[i].stream) < STREAMS) && !u_chk.track_q[i].discardable);
      end
      if (rst_n && granting[i]) begin
        i_frame_granting :
        assert ((u_pool.sub_frame_q[i].stream == u_chk.alloc_req_q.frame.stream) &&
                (u_pool.sub_frame_q[i].is_short == u_chk.alloc_req_q.frame.is_short) &&
                (u_pool.sub_frame_q[i].index == u_chk.alloc_req_q.frame.index) &&
                (32'(u_chk.alloc_req_q.frame.stream) < STREAMS));
      end
    end
  end

`ifndef POOL_ANY_END_ORDER
  for (genvar i = 0; i < SUBSLOTS; i++) begin : g_frame
    logic ended;
    logic decoding;
    logic live;

    assign ended = u_chk.track_q[i].state == ST_ENDED;
    assign decoding = (u_chk.track_q[i].state == ST_DECODING) ||
        (u_chk.track_q[i].state == ST_DECODED);
    assign live = live_frame(u_chk.track_q[i]);

    // no subslot is older than itself
    always_comb begin
      if (rst_n) begin
        i_order_self :
        assert (!u_chk.end_before_q[i][i] && !u_chk.decode_before_q[i][i] &&
                !u_chk.admit_before_q[i][i]);
      end
    end
  end

  // the checker's order of ends, decodes and admissions against the queues
  for (genvar i = 0; i < SUBSLOTS; i++) begin : g_first
    for (genvar j = 0; j < SUBSLOTS; j++) begin : g_second
      if (i != j) begin : g_pair
        always_comb begin
          if (rst_n && g_frame[i].ended && g_frame[j].ended && (rank[i] < rank[j])) begin
            i_end_order : assert (u_chk.end_before_q[i][j] && !u_chk.end_before_q[j][i]);
          end
          if (rst_n && g_frame[i].decoding && g_frame[j].decoding &&
              (order_pos[i] < order_pos[j])) begin
            i_decode_order : assert (u_chk.decode_before_q[i][j] && !u_chk.decode_before_q[j][i]);
          end
          if (rst_n && g_frame[i].live && g_frame[j].live) begin
            i_admit_pair : assert (u_chk.admit_before_q[i][j] != u_chk.admit_before_q[j][i]);
          end
          if (rst_n && g_frame[i].live && g_frame[j].live &&
              (u_chk.track_q[i].stream == u_chk.track_q[j].stream) && (rank[i] < rank[j])) begin
            i_admit_order : assert (u_chk.admit_before_q[i][j]);
          end
        end
      end
    end
  end
`endif

endmodule
/* verilator lint_on SYNCASYNCNET */
/* verilator lint_on PROCASSINIT */
/* verilator lint_on UNUSEDSIGNAL */
