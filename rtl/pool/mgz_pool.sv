module mgz_pool
  import mgz_pkg::*;
#(
    parameter int unsigned STREAMS = 8,
    parameter int unsigned SLOTS   = 6,
    // verilator lint_off UNUSEDPARAM
    // the pool always stores and returns whole groups, whatever the core width
    parameter int unsigned LANES   = 360
    // verilator lint_on UNUSEDPARAM
) (
    input logic clk,
    input logic rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // only the per-stream fields below are used by the pool
    input mgz_global_cfg_t regs_all_global_cfg,
    input mgz_stream_cfg_t [STREAMS-1:0] regs_all_stream_cfg,
    // verilator lint_on UNUSEDSIGNAL
    input logic cellin_pool_alloc_valid,
    input mgz_alloc_req_t cellin_pool_alloc_req,
    output logic pool_cellin_alloc_ready,
    output logic pool_cellin_alloc_rsp_valid,
    output mgz_alloc_rsp_t pool_cellin_alloc_rsp,
    output logic [STREAMS-1:0] pool_cellin_stream_room,
    input logic bitdi_pool_valid,
    input mgz_chunk_t bitdi_pool_chunk,
    output logic pool_bitdi_ready,
    output logic pool_seq_valid,
    output mgz_slot_frame_t pool_seq_frame,
    input logic seq_pool_ready,
    output logic pool_seq_slot_free,
    input logic seq_pool_ft_valid,
    input logic seq_pool_ft_read,
    input logic [SUBSLOT_W-1:0] seq_pool_ft_subslot,
    input logic [GROUP_W-1:0] seq_pool_ft_group,
    output logic [CIRC_SIZE*LLR_W-1:0] pool_ldpc_ft_data,
    input logic ldpc_pool_hd_valid,
    input logic [SUBSLOT_W-1:0] ldpc_pool_hd_subslot,
    input logic [GROUP_W-1:0] ldpc_pool_hd_group,
    input logic [HD_WORDS-1:0] ldpc_pool_hd_mask,
    input logic [CIRC_SIZE-1:0] ldpc_pool_hd_data,
    input logic seq_pool_decoded_valid,
    input mgz_decoded_t seq_pool_decoded,
    output logic pool_bch_valid,
    output mgz_slot_frame_t pool_bch_frame,
    input logic bch_pool_ready,
    input logic bch_pool_hd_rd_valid,
    input logic [SUBSLOT_W-1:0] bch_pool_hd_rd_subslot,
    input logic [GROUP_W-1:0] bch_pool_hd_rd_group,
    output logic pool_bch_hd_rd_ready,
    output logic [CIRC_SIZE-1:0] pool_bch_hd_rd_data,
    input logic bch_pool_result_valid,
    input mgz_bch_result_t bch_pool_result,
    output logic [STREAMS-1:0] pool_out_head_valid,
    output mgz_done_t pool_out_head,
    input logic out_pool_pop_valid,
    input logic [STREAM_W-1:0] out_pool_pop_stream,
    input logic out_pool_free_valid,
    input logic [SUBSLOT_W-1:0] out_pool_free_subslot,
    output mgz_bank_use_t pool_regs_bank_release,
    input logic regs_pool_rb_valid,
    input mgz_readback_req_t regs_pool_rb_req,
    output logic pool_regs_rb_ready,
    output logic pool_regs_rb_rvalid,
    output logic [31:0] pool_regs_rb_rdata,
    output logic [STREAMS-1:0] pool_regs_stream_busy,
    output logic pool_regs_idle
);

  localparam int unsigned SUBSLOTS = 4 * SLOTS;
  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam int unsigned SUB_IDX_W = $clog2(SUBSLOTS);
  localparam int unsigned STREAM_IDX_W = $clog2(STREAMS);
  localparam int unsigned ADDR_W = $clog2(GROUPS_NORMAL);
  localparam int unsigned QPTR_W = $clog2(SUBSLOTS);
  localparam int unsigned QCOUNT_W = $clog2(SUBSLOTS + 1);
  localparam int unsigned RB_WORD_W = $bits(regs_pool_rb_req.word);
  localparam int unsigned CHUNK_DEPTH = 2;

  typedef enum logic [2:0] {
    SUB_FREE,
    SUB_FILLING,
    SUB_READY,
    SUB_DECODING,
    SUB_DECODED,
    SUB_CORRECTED,
    SUB_DRAINING
  } sub_state_e;

  function automatic logic [SLOT_W-1:0] slot_of(input logic [SUBSLOT_W-1:0] subslot);
    return SLOT_W'(subslot >> 2);
  endfunction

  // row of a group within its slot's banks
  function automatic logic [ADDR_W-1:0] row_of(input logic [1:0] quarter,
                                               input logic [GROUP_W-1:0] group);
    return ADDR_W'(32'(quarter) * GROUPS_SHORT + 32'(group));
  endfunction

  function automatic logic [QPTR_W-1:0] qptr_next(input logic [QPTR_W-1:0] ptr);
    return (32'(ptr) == SUBSLOTS - 1) ? '0 : ptr + 1'b1;
  endfunction

  // subslot state
  sub_state_e [SUBSLOTS-1:0] sub_state_q;
  mgz_frame_t [SUBSLOTS-1:0] sub_frame_q;
  mgz_status_t [SUBSLOTS-1:0] sub_status_q;
  logic [SUBSLOTS-1:0] sub_skip_bch_q;
  logic [SUBSLOTS-1:0] sub_discard_q;
  logic [SUBSLOTS-1:0] sub_busy;
  logic [SUBSLOTS-1:0] sub_short;
  logic [SUBSLOTS-1:0][STREAM_W-1:0] sub_stream;

  logic alloc_grant_p0;
  logic [SUBSLOT_W-1:0] alloc_subslot_p0;
  logic alloc_slot_free;

  // chunk queue, its tag (kind and subslot) apart from the body
  typedef struct packed {
    mgz_chunk_e kind;
    logic [SUBSLOT_W-1:0] subslot;
  } chunk_tag_t;

  typedef struct packed {
    logic [GROUP_W-1:0] group;
    logic [CHUNK_W-1:0] chunk;
    logic [CHUNK_LANES*LLR_W-1:0] data;
  } chunk_body_t;

  chunk_tag_t [CHUNK_DEPTH-1:0] chunk_tag_q;
  chunk_body_t [CHUNK_DEPTH-1:0] chunk_body_q;
  logic chunk_wr_ptr_q;
  logic chunk_rd_ptr_q;
  logic [1:0] chunk_count_q;
  logic chunk_push_p0;
  logic chunk_pop_p0;
  mgz_chunk_t chunk_head;
  logic chunk_head_valid;
  logic chunk_write_p0;
  logic [SLOT_W-1:0] ft_slot_p0;
  logic [SLOT_W-1:0] chunk_slot_p0;
  logic chunk_end_ok_p0;
  logic chunk_end_error_p0;
  logic chunk_abort_p0;

  // decode queue
  logic [SUBSLOTS-1:0][SUB_IDX_W-1:0] decode_q;
  logic [QPTR_W-1:0] decode_wr_q;
  logic [QPTR_W-1:0] decode_rd_q;
  logic [QCOUNT_W-1:0] decode_count_q;
  logic [SUB_IDX_W-1:0] decode_head;
  logic [SUB_IDX_W-1:0] decode_head_q;
  logic [SUB_IDX_W-1:0] decode_second;
  logic decode_bypass;
  logic decode_push_p0;
  logic decode_pop_p0;
  logic decode_discard_p0;
  logic decode_to_seq_p0;
  logic decode_skip_p0;

  // order queue behind the decoder, with the BCH pointer inside it
  logic [SUBSLOTS-1:0][SUB_IDX_W-1:0] order_q;
  logic [QPTR_W-1:0] order_wr_q;
  logic [QPTR_W-1:0] order_bch_q;
  logic [QPTR_W-1:0] order_rd_q;
  logic [QCOUNT_W-1:0] order_count_q;
  logic [QCOUNT_W-1:0] order_wait_q;
  logic [SUB_IDX_W-1:0] order_bch_entry;
  logic [SUB_IDX_W-1:0] order_head;
  logic [SUB_IDX_W-1:0] order_head_q;
  logic [QPTR_W-1:0] order_head_ptr;
  logic order_push_p0;
  logic order_bch_step_p0;
  logic order_bch_skip_p0;
  logic order_pop_p0;

  // per-stream done queues as linked lists
  logic [SUBSLOTS-1:0][SUB_IDX_W-1:0] done_next_q;
  logic [STREAMS-1:0][SUB_IDX_W-1:0] done_head_q;
  logic [STREAMS-1:0][SUB_IDX_W-1:0] done_tail_q;
  logic [STREAMS-1:0] done_valid_q;
  logic [STREAM_IDX_W-1:0] done_push_stream;
  logic [SUB_IDX_W-1:0] out_pop_subslot;

  // bank release, one a cycle
  logic release_valid_p0;
  logic [SUB_IDX_W-1:0] release_subslot_p0;

  // readback
  logic [SLOT_W-1:0] rb_slot_p0;
  logic [ADDR_W-1:0] rb_addr_p0;
  logic rb_in_range_p0;
  logic rb_llr_p0;
  logic rb_hd_p0;
  logic rb_zero_p0;
  logic rb_zero_p1;
  logic rb_zero_p2;
  logic rb_zero_p3;
  logic rb_llr_valid_p3;
  logic rb_hd_valid_p3;
  logic [31:0] rb_llr_data_p3;
  logic [31:0] rb_hd_data_p3;
  logic ready_q;
  logic [2**STREAM_W-1:0] stream_flush;

  always_comb begin
    stream_flush = '0;
    for (int t = 0; t < STREAMS; t++) begin
      stream_flush[t] = regs_all_stream_cfg[t].flush;
    end
  end

  always_comb begin
    for (int i = 0; i < SUBSLOTS; i++) begin
      sub_busy[i]   = sub_state_q[i] != SUB_FREE;
      sub_short[i]  = sub_frame_q[i].is_short;
      sub_stream[i] = sub_frame_q[i].stream;
    end
  end

  // allocation
  mgz_pool_alloc #(
      .STREAMS(STREAMS),
      .SLOTS  (SLOTS)
  ) u_alloc (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .regs_all_stream_cfg        (regs_all_stream_cfg),
      .core_alloc_busy            (sub_busy),
      .core_alloc_short           (sub_short),
      .core_alloc_stream          (sub_stream),
      .cellin_pool_alloc_valid    (cellin_pool_alloc_valid),
      .cellin_pool_alloc_req      (cellin_pool_alloc_req),
      .pool_cellin_alloc_ready    (pool_cellin_alloc_ready),
      .pool_cellin_alloc_rsp_valid(pool_cellin_alloc_rsp_valid),
      .pool_cellin_alloc_rsp      (pool_cellin_alloc_rsp),
      .pool_cellin_stream_room    (pool_cellin_stream_room),
      .alloc_core_grant_p0        (alloc_grant_p0),
      .alloc_core_subslot_p0      (alloc_subslot_p0),
      .alloc_core_slot_free       (alloc_slot_free)
  );

  assign pool_seq_slot_free = alloc_slot_free;

  // chunk queue
  assign pool_bitdi_ready = ready_q && chunk_count_q != 2'(CHUNK_DEPTH);
  assign chunk_push_p0 = bitdi_pool_valid && pool_bitdi_ready;
  assign chunk_head = '{
          kind: chunk_tag_q[chunk_rd_ptr_q].kind,
          subslot: chunk_tag_q[chunk_rd_ptr_q].subslot,
          group: chunk_body_q[chunk_rd_ptr_q].group,
          chunk: chunk_body_q[chunk_rd_ptr_q].chunk,
          data: chunk_body_q[chunk_rd_ptr_q].data
      };
  assign chunk_head_valid = chunk_count_q != '0;

  // a first-touch read holds a chunk write to the same slot
  assign ft_slot_p0 = slot_of(seq_pool_ft_subslot);
  assign chunk_slot_p0 = slot_of(chunk_head.subslot);
  assign chunk_write_p0 = chunk_head_valid && chunk_head.kind == CHUNK_DATA &&
      !(seq_pool_ft_read && ft_slot_p0 == chunk_slot_p0);
  assign chunk_end_ok_p0 = chunk_head_valid && chunk_head.kind == CHUNK_END_OK;
  assign chunk_end_error_p0 = chunk_head_valid && chunk_head.kind == CHUNK_END_ERROR;
  assign chunk_abort_p0 = chunk_head_valid && chunk_head.kind == CHUNK_END_ABORT &&
      !out_pool_free_valid;
  assign chunk_pop_p0 = chunk_write_p0 || chunk_end_ok_p0 || chunk_end_error_p0 || chunk_abort_p0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chunk_wr_ptr_q <= 1'b0;
      chunk_rd_ptr_q <= 1'b0;
      chunk_count_q  <= '0;
    end else begin
      if (chunk_push_p0) begin
        chunk_wr_ptr_q <= ~chunk_wr_ptr_q;
      end
      if (chunk_pop_p0) begin
        chunk_rd_ptr_q <= ~chunk_rd_ptr_q;
      end
      if (chunk_push_p0 != chunk_pop_p0) begin
        chunk_count_q <= chunk_push_p0 ? chunk_count_q + 1'b1 : chunk_count_q - 1'b1;
      end
    end
  end

  // Queue entries that name a subslot are reset, although the logic never acts
  // on one before it is written. Gate-level models of the subslot state logic
  // otherwise turn an unwritten entry into an unknown state.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chunk_tag_q <= '0;
    end else if (chunk_push_p0) begin
      chunk_tag_q[chunk_wr_ptr_q] <= '{
          kind: bitdi_pool_chunk.kind,
          subslot: bitdi_pool_chunk.subslot
      };
    end
  end

  always_ff @(posedge clk) begin
    if (chunk_push_p0) begin
      chunk_body_q[chunk_wr_ptr_q] <= '{
          group: bitdi_pool_chunk.group,
          chunk: bitdi_pool_chunk.chunk,
          data: bitdi_pool_chunk.data
      };
    end
  end

  // decode queue, in order of frame end
  assign decode_push_p0 = chunk_end_ok_p0 || chunk_end_error_p0;
  assign decode_head = decode_head_q;
  assign decode_discard_p0 = decode_count_q != '0 && sub_discard_q[decode_head] &&
      !out_pool_free_valid && !chunk_abort_p0;
  assign decode_skip_p0 = decode_count_q != '0 && !sub_discard_q[decode_head] &&
      sub_skip_bch_q[decode_head];
  assign pool_seq_valid = decode_count_q != '0 && !sub_discard_q[decode_head] &&
      !sub_skip_bch_q[decode_head];
  assign pool_seq_frame.subslot = SUBSLOT_W'(decode_head);
  assign pool_seq_frame.frame = sub_frame_q[decode_head];
  assign decode_to_seq_p0 = pool_seq_valid && seq_pool_ready;
  assign decode_pop_p0 = decode_to_seq_p0 || decode_skip_p0 || decode_discard_p0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decode_wr_q <= '0;
      decode_rd_q <= '0;
      decode_count_q <= '0;
    end else begin
      if (decode_push_p0) begin
        decode_wr_q <= qptr_next(decode_wr_q);
      end
      if (decode_pop_p0) begin
        decode_rd_q <= qptr_next(decode_rd_q);
      end
      if (decode_push_p0 != decode_pop_p0) begin
        decode_count_q <= decode_push_p0 ? decode_count_q + 1'b1 : decode_count_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decode_q <= '0;
    end else if (decode_push_p0) begin
      decode_q[decode_wr_q] <= SUB_IDX_W'(chunk_head.subslot);
    end
  end

  // The head entry is kept in its own register, as the order queue's is. Both
  // candidates for the next head are read from registers, so that the pop,
  // which the head itself decides, only selects between them.
  assign decode_second = decode_q[qptr_next(decode_rd_q)];
  assign decode_bypass = decode_push_p0 && (decode_pop_p0 ? decode_wr_q == qptr_next(
      decode_rd_q
  ) : decode_wr_q == decode_rd_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decode_head_q <= '0;
    end else if (decode_bypass) begin
      decode_head_q <= SUB_IDX_W'(chunk_head.subslot);
    end else if (decode_pop_p0) begin
      decode_head_q <= decode_second;
    end
  end

  // order queue: frames after the decode queue, BCH in order, then done
  assign order_bch_entry = order_q[order_bch_q];
  assign order_head = order_head_q;
  assign order_push_p0 = decode_to_seq_p0 || decode_skip_p0;
  assign order_bch_skip_p0 = order_wait_q != '0 && sub_state_q[order_bch_entry] == SUB_DECODED &&
      sub_skip_bch_q[order_bch_entry];
  assign pool_bch_valid = order_wait_q != '0 && sub_state_q[order_bch_entry] == SUB_DECODED &&
      !sub_skip_bch_q[order_bch_entry];
  assign pool_bch_frame.subslot = SUBSLOT_W'(order_bch_entry);
  assign pool_bch_frame.frame = sub_frame_q[order_bch_entry];
  assign order_bch_step_p0 = order_bch_skip_p0 || (pool_bch_valid && bch_pool_ready);
  assign order_pop_p0 = order_count_q != order_wait_q &&
      (sub_state_q[order_head] == SUB_CORRECTED ||
       (sub_skip_bch_q[order_head] && sub_state_q[order_head] == SUB_DECODED));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_wr_q <= '0;
      order_bch_q <= '0;
      order_rd_q <= '0;
      order_count_q <= '0;
      order_wait_q <= '0;
    end else begin
      if (decode_to_seq_p0 || decode_skip_p0) begin
        order_wr_q <= qptr_next(order_wr_q);
      end
      if (order_bch_step_p0) begin
        order_bch_q <= qptr_next(order_bch_q);
      end
      if (order_pop_p0) begin
        order_rd_q <= qptr_next(order_rd_q);
      end
      if ((decode_to_seq_p0 || decode_skip_p0) != order_pop_p0) begin
        order_count_q <= order_pop_p0 ? order_count_q - 1'b1 : order_count_q + 1'b1;
      end
      if ((decode_to_seq_p0 || decode_skip_p0) != order_bch_step_p0) begin
        order_wait_q <= order_bch_step_p0 ? order_wait_q - 1'b1 : order_wait_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_q <= '0;
    end else if (order_push_p0) begin
      order_q[order_wr_q] <= decode_head;
    end
  end

  // the head entry is kept in its own register, so that the done queues do
  // not wait for a read of the order queue
  assign order_head_ptr = order_pop_p0 ? qptr_next(order_rd_q) : order_rd_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_head_q <= '0;
    end else if (order_push_p0 && order_wr_q == order_head_ptr) begin
      order_head_q <= decode_head;
    end else begin
      order_head_q <= order_q[order_head_ptr];
    end
  end

  // done queues
  assign done_push_stream = STREAM_IDX_W'(sub_frame_q[order_head].stream);
  assign out_pop_subslot = done_head_q[STREAM_IDX_W'(out_pool_pop_stream)];
  assign pool_out_head_valid = done_valid_q;
  assign pool_out_head.subslot = SUBSLOT_W'(out_pop_subslot);
  assign pool_out_head.frame = sub_frame_q[out_pop_subslot];
  assign pool_out_head.status = sub_status_q[out_pop_subslot];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_head_q  <= '0;
      done_tail_q  <= '0;
      done_valid_q <= '0;
    end else begin
      for (int t = 0; t < STREAMS; t++) begin
        logic push;
        logic pop;
        logic single;
        push   = order_pop_p0 && done_push_stream == STREAM_IDX_W'(t);
        pop    = out_pool_pop_valid && out_pool_pop_stream == STREAM_W'(t);
        single = done_head_q[t] == done_tail_q[t];
        if (pop) begin
          done_head_q[t] <= done_next_q[done_head_q[t]];
          if (single && !push) begin
            done_valid_q[t] <= 1'b0;
          end
        end
        if (push) begin
          done_tail_q[t]  <= order_head;
          done_valid_q[t] <= 1'b1;
          if (!done_valid_q[t] || (pop && single)) begin
            done_head_q[t] <= order_head;
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_next_q <= '0;
    end else if (order_pop_p0 && done_valid_q[done_push_stream]) begin
      done_next_q[done_tail_q[done_push_stream]] <= order_head;
    end
  end

  // bank release: out first, then an abort, then a flushed frame
  always_comb begin
    release_valid_p0   = 1'b1;
    release_subslot_p0 = SUB_IDX_W'(out_pool_free_subslot);
    if (out_pool_free_valid) begin
      release_subslot_p0 = SUB_IDX_W'(out_pool_free_subslot);
    end else if (chunk_abort_p0) begin
      release_subslot_p0 = SUB_IDX_W'(chunk_head.subslot);
    end else if (decode_discard_p0) begin
      release_subslot_p0 = decode_head;
    end else begin
      release_valid_p0 = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pool_regs_bank_release <= '0;
    end else begin
      pool_regs_bank_release.valid <= release_valid_p0;
      if (release_valid_p0) begin
        pool_regs_bank_release.code_slot  <= sub_frame_q[release_subslot_p0].code_slot;
        pool_regs_bank_release.code_bank  <= sub_frame_q[release_subslot_p0].code_bank;
        pool_regs_bank_release.table_set  <= sub_frame_q[release_subslot_p0].table_set;
        pool_regs_bank_release.table_bank <= sub_frame_q[release_subslot_p0].table_bank;
      end
    end
  end

  // subslot states, one event per subslot and cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sub_state_q <= {SUBSLOTS{SUB_FREE}};
      sub_skip_bch_q <= '0;
      sub_discard_q <= '0;
    end else begin
      for (int i = 0; i < SUBSLOTS; i++) begin
        if (alloc_grant_p0 && alloc_subslot_p0 == SUBSLOT_W'(i)) begin
          sub_state_q[i] <= SUB_FILLING;
          sub_skip_bch_q[i] <= 1'b0;
          sub_discard_q[i] <= 1'b0;
        end
        if (chunk_head.subslot == SUBSLOT_W'(i)) begin
          if (chunk_end_ok_p0) begin
            sub_state_q[i] <= SUB_READY;
          end
          if (chunk_end_error_p0) begin
            sub_state_q[i] <= SUB_READY;
            sub_skip_bch_q[i] <= 1'b1;
          end
          if (chunk_abort_p0) begin
            sub_state_q[i] <= SUB_FREE;
          end
        end
        if (decode_head == SUB_IDX_W'(i)) begin
          if (decode_to_seq_p0) begin
            sub_state_q[i] <= SUB_DECODING;
          end
          if (decode_skip_p0) begin
            sub_state_q[i] <= SUB_DECODED;
          end
          if (decode_discard_p0) begin
            sub_state_q[i] <= SUB_FREE;
          end
        end
        // flush drops frames still waiting, apart from the one on offer
        if (sub_state_q[i] == SUB_READY && stream_flush[sub_frame_q[i].stream] &&
            !(decode_count_q != '0 && decode_head == SUB_IDX_W'(i))) begin
          sub_discard_q[i] <= 1'b1;
        end
        if (seq_pool_decoded_valid && seq_pool_decoded.subslot == SUBSLOT_W'(i)) begin
          sub_state_q[i] <= SUB_DECODED;
          if (seq_pool_decoded.status.err != ERR_NONE) begin
            sub_skip_bch_q[i] <= 1'b1;
          end
        end
        if (bch_pool_result_valid && bch_pool_result.subslot == SUBSLOT_W'(i)) begin
          sub_state_q[i] <= SUB_CORRECTED;
        end
        if (order_pop_p0 && order_head == SUB_IDX_W'(i)) begin
          sub_state_q[i] <= SUB_CORRECTED;
        end
        if (out_pool_pop_valid && out_pop_subslot == SUB_IDX_W'(i)) begin
          sub_state_q[i] <= SUB_DRAINING;
        end
        if (out_pool_free_valid && out_pool_free_subslot == SUBSLOT_W'(i)) begin
          sub_state_q[i] <= SUB_FREE;
        end
      end
    end
  end

  // frame and status stores
  always_ff @(posedge clk) begin
    for (int i = 0; i < SUBSLOTS; i++) begin
      if (alloc_grant_p0 && alloc_subslot_p0 == SUBSLOT_W'(i)) begin
        sub_frame_q[i] <= cellin_pool_alloc_req.frame;
        sub_status_q[i] <= '{
            iterations: '0,
            stop: STOP_NONE,
            bch_corrections: '0,
            bch_fail: 1'b0,
            err: ERR_NONE
        };
      end
      if (chunk_end_error_p0 && chunk_head.subslot == SUBSLOT_W'(i)) begin
        sub_status_q[i].err <= (chunk_head.data[3:0] == ERR_NONE) ? ERR_TABLE
            : mgz_frame_err_e'(chunk_head.data[3:0]);
      end
      if (seq_pool_decoded_valid && seq_pool_decoded.subslot == SUBSLOT_W'(i)) begin
        sub_status_q[i].iterations <= seq_pool_decoded.status.iterations;
        sub_status_q[i].stop <= seq_pool_decoded.status.stop;
        sub_status_q[i].err <= seq_pool_decoded.status.err;
      end
      if (bch_pool_result_valid && bch_pool_result.subslot == SUBSLOT_W'(i)) begin
        sub_status_q[i].bch_corrections <= bch_pool_result.corrections;
        sub_status_q[i].bch_fail <= bch_pool_result.fail;
      end
    end
  end

  // LLR store
  mgz_pool_llr #(
      .SLOTS (SLOTS),
      .WORD_W(RB_WORD_W)
  ) u_llr (
      .clk              (clk),
      .rst_n            (rst_n),
      .ft_valid_p0      (seq_pool_ft_read),
      .ft_slot_p0       (ft_slot_p0),
      .ft_addr_p0       (row_of(seq_pool_ft_subslot[1:0], seq_pool_ft_group)),
      .pool_ldpc_ft_data(pool_ldpc_ft_data),
      .wr_valid_p0      (chunk_write_p0),
      .wr_slot_p0       (chunk_slot_p0),
      .wr_addr_p0       (row_of(chunk_head.subslot[1:0], chunk_head.group)),
      .wr_chunk_p0      (chunk_head.chunk),
      .wr_data_p0       (chunk_head.data),
      .rb_valid_p0      (rb_llr_p0),
      .rb_slot_p0       (rb_slot_p0),
      .rb_addr_p0       (rb_addr_p0),
      .rb_word_p0       (regs_pool_rb_req.word),
      .rb_valid_p3      (rb_llr_valid_p3),
      .rb_data_p3       (rb_llr_data_p3)
  );

  // hard-decision store
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  assign pool_bch_hd_rd_ready = ready_q;

  mgz_pool_hd #(
      .SLOTS (SLOTS),
      .WORD_W(RB_WORD_W)
  ) u_hd (
      .clk                (clk),
      .rst_n              (rst_n),
      .wr_valid_p0        (ldpc_pool_hd_valid),
      .wr_slot_p0         (slot_of(ldpc_pool_hd_subslot)),
      .wr_addr_p0         (row_of(ldpc_pool_hd_subslot[1:0], ldpc_pool_hd_group)),
      .wr_mask_p0         (ldpc_pool_hd_mask),
      .wr_data_p0         (ldpc_pool_hd_data),
      .rd_valid_p0        (bch_pool_hd_rd_valid && ready_q),
      .rd_slot_p0         (slot_of(bch_pool_hd_rd_subslot)),
      .rd_addr_p0         (row_of(bch_pool_hd_rd_subslot[1:0], bch_pool_hd_rd_group)),
      .pool_bch_hd_rd_data(pool_bch_hd_rd_data),
      .rb_valid_p0        (rb_hd_p0),
      .rb_slot_p0         (rb_slot_p0),
      .rb_addr_p0         (rb_addr_p0),
      .rb_word_p0         (regs_pool_rb_req.word),
      .rb_valid_p3        (rb_hd_valid_p3),
      .rb_data_p3         (rb_hd_data_p3)
  );

  // Readback on free cycles; an address outside the store reads 0. A
  // readback waits for the whole of a first-touch run, whose later cycles
  // take the group from the read register that a readback would load.
  assign rb_slot_p0 = slot_of(regs_pool_rb_req.subslot);
  assign rb_addr_p0 = row_of(regs_pool_rb_req.subslot[1:0], regs_pool_rb_req.group);
  assign rb_in_range_p0 = 32'(regs_pool_rb_req.subslot) < SUBSLOTS &&
      32'(regs_pool_rb_req.subslot[1:0]) * GROUPS_SHORT + 32'(regs_pool_rb_req.group) < GROUPS_NORMAL;
  assign rb_zero_p0 = regs_pool_rb_valid && ready_q && !rb_in_range_p0;
  assign rb_llr_p0 = regs_pool_rb_valid && ready_q && rb_in_range_p0 &&
      !regs_pool_rb_req.hard_decisions &&
      !seq_pool_ft_valid && !(chunk_write_p0 && chunk_slot_p0 == rb_slot_p0);
  assign rb_hd_p0 = regs_pool_rb_valid && ready_q && rb_in_range_p0 &&
      regs_pool_rb_req.hard_decisions && !bch_pool_hd_rd_valid;
  assign pool_regs_rb_ready = rb_zero_p0 || rb_llr_p0 || rb_hd_p0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rb_zero_p1 <= 1'b0;
      rb_zero_p2 <= 1'b0;
      rb_zero_p3 <= 1'b0;
    end else begin
      rb_zero_p1 <= rb_zero_p0;
      rb_zero_p2 <= rb_zero_p1;
      rb_zero_p3 <= rb_zero_p2;
    end
  end

  assign pool_regs_rb_rvalid = rb_zero_p3 || rb_llr_valid_p3 || rb_hd_valid_p3;
  assign pool_regs_rb_rdata = rb_llr_valid_p3 ? rb_llr_data_p3 :
      rb_hd_valid_p3 ? rb_hd_data_p3 : '0;

  // busy and idle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pool_regs_stream_busy <= '0;
      pool_regs_idle <= 1'b0;
    end else begin
      for (int t = 0; t < STREAMS; t++) begin
        pool_regs_stream_busy[t] <= 1'b0;
        for (int i = 0; i < SUBSLOTS; i++) begin
          if (sub_busy[i] && sub_stream[i] == STREAM_W'(t)) begin
            pool_regs_stream_busy[t] <= 1'b1;
          end
        end
      end
      pool_regs_idle <= !(|sub_busy) && !chunk_head_valid;
    end
  end

endmodule
