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
            older(
                u_chk.track_q[i].admit_seq,
                u_chk.track_q[bitdi_pool_chunk.subslot].admit_seq,
                u_chk.admit_count_q[STREAM_IDX_W'(u_chk.track_q[i].stream)]
            )) begin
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

endmodule
/* verilator lint_on SYNCASYNCNET */
/* verilator lint_on PROCASSINIT */
/* verilator lint_on UNUSEDSIGNAL */
