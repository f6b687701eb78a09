module mgz_lane_out_miter
  import mgz_pkg::*;
#(
    parameter  bit        SAT  = 1'b0,
    localparam mgz_lane_e LANE = SAT ? LANE_SAT : LANE_MEM
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           lane_out_push,
    input mgz_beat_e                      lane_out_kind,
    input logic                           lane_out_last,
    input logic      [BEAT_PAYLOAD_W-1:0] lane_out_payload,
    input logic                           lane_out_tbl_start,
    input logic      [        TSET_W-1:0] lane_out_tbl_set,
    input logic                           lane_out_tbl_bank,
    input logic                           regs_out_tbl_rd_grant,
    input logic      [              31:0] regs_out_tbl_rd_data,
    input logic                           demap_out_ready
);

  typedef struct packed {
    logic                    push_ready;
    logic                    tbl_busy;
    logic                    tbl_rd_req;
    logic [TSET_W+TWORD_W:0] tbl_rd_addr;
    logic                    demap_valid;
    mgz_cell_beat_t          demap_beat;
    logic                    empty;
  } out_t;

  out_t original;
  out_t mutant;

  mgz_cellin_lane_out #(
      .LANE(LANE)
  ) u_original (
      .clk                  (clk),
      .rst_n                (rst_n),
      .lane_out_push        (lane_out_push),
      .lane_out_kind        (lane_out_kind),
      .lane_out_last        (lane_out_last),
      .lane_out_payload     (lane_out_payload),
      .out_lane_push_ready  (original.push_ready),
      .lane_out_tbl_start   (lane_out_tbl_start),
      .lane_out_tbl_set     (lane_out_tbl_set),
      .lane_out_tbl_bank    (lane_out_tbl_bank),
      .out_lane_tbl_busy    (original.tbl_busy),
      .out_regs_tbl_rd_req  (original.tbl_rd_req),
      .out_regs_tbl_rd_addr (original.tbl_rd_addr),
      .regs_out_tbl_rd_grant(regs_out_tbl_rd_grant),
      .regs_out_tbl_rd_data (regs_out_tbl_rd_data),
      .out_demap_valid      (original.demap_valid),
      .out_demap_beat       (original.demap_beat),
      .demap_out_ready      (demap_out_ready),
      .out_lane_empty       (original.empty)
  );

  mgz_cellin_lane_out_mutant #(
      .LANE(LANE)
  ) u_mutant (
      .clk                  (clk),
      .rst_n                (rst_n),
      .lane_out_push        (lane_out_push),
      .lane_out_kind        (lane_out_kind),
      .lane_out_last        (lane_out_last),
      .lane_out_payload     (lane_out_payload),
      .out_lane_push_ready  (mutant.push_ready),
      .lane_out_tbl_start   (lane_out_tbl_start),
      .lane_out_tbl_set     (lane_out_tbl_set),
      .lane_out_tbl_bank    (lane_out_tbl_bank),
      .out_lane_tbl_busy    (mutant.tbl_busy),
      .out_regs_tbl_rd_req  (mutant.tbl_rd_req),
      .out_regs_tbl_rd_addr (mutant.tbl_rd_addr),
      .regs_out_tbl_rd_grant(regs_out_tbl_rd_grant),
      .regs_out_tbl_rd_data (regs_out_tbl_rd_data),
      .out_demap_valid      (mutant.demap_valid),
      .out_demap_beat       (mutant.demap_beat),
      .demap_out_ready      (demap_out_ready),
      .out_lane_empty       (mutant.empty)
  );

  // both copies leave the same reset with the same contents in the storage
  // that has none
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  logic storage_equal;

  always_comb begin
    storage_equal = (u_original.tbl_set_q == u_mutant.tbl_set_q)
        && (u_original.tbl_bank_q == u_mutant.tbl_bank_q)
        && (u_original.hold_i_q == u_mutant.hold_i_q)
        && (u_original.hold_csi_q == u_mutant.hold_csi_q)
        && (u_original.first_q_q == u_mutant.first_q_q)
        && (u_original.first_csi_q == u_mutant.first_csi_q);
    for (int k = 0; k < 8; k++) begin
      storage_equal = storage_equal && (u_original.prefetch_q[k] == u_mutant.prefetch_q[k]);
    end
    for (int k = 0; k < 4; k++) begin
      storage_equal = storage_equal && (u_original.fifo_q[k] == u_mutant.fifo_q[k]);
    end
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
      assume (storage_equal);
    end
  end

  // The lanes start every frame with a header and end it with its last cell
  // or an abort, and they are reset with this unit, so no cell comes during a
  // reset or after it before a beat of another kind. The copy that is not mutated would pass such a cell straight on,
  // where the cell input's bound checker fails it (lane_beats_in_order).
  logic framed_q;
  logic lane_take;

  assign lane_take = lane_out_push && original.push_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      framed_q <= 1'b0;
    end else if (lane_take && (lane_out_kind != BEAT_CELL)) begin
      framed_q <= 1'b1;
    end
  end

  always_comb begin
    if (lane_out_push && (lane_out_kind == BEAT_CELL)) assume (framed_q);
  end

  outputs_equal :
  assert property (@(posedge clk) !started || (original == mutant));

  // helper invariants for the induction: the copies differ at most in the
  // mutated register, and there only until the lane's first beat after a
  // reset
  logic control_equal;

  assign control_equal = (u_original.tbl_active_q == u_mutant.tbl_active_q)
      && (u_original.tbl_hdr_sent_q == u_mutant.tbl_hdr_sent_q)
      && (u_original.tbl_issue_word_q == u_mutant.tbl_issue_word_q)
      && (u_original.tbl_move_word_q == u_mutant.tbl_move_word_q)
      && (u_original.tbl_pipe_q == u_mutant.tbl_pipe_q)
      && (u_original.prefetch_head_q == u_mutant.prefetch_head_q)
      && (u_original.prefetch_tail_q == u_mutant.prefetch_tail_q)
      && (u_original.prefetch_count_q == u_mutant.prefetch_count_q)
      && (u_original.hold_valid_q == u_mutant.hold_valid_q)
      && (u_original.hold_last_q == u_mutant.hold_last_q)
      && (u_original.fifo_head_q == u_mutant.fifo_head_q)
      && (u_original.fifo_tail_q == u_mutant.fifo_tail_q)
      && (u_original.fifo_count_q == u_mutant.fifo_count_q);

  helper_control :
  assert property (@(posedge clk) !started || !rst_n || control_equal);
  helper_storage :
  assert property (@(posedge clk) !started || storage_equal);
  helper_rotated :
  assert property (@(posedge clk) !started || !rst_n || !framed_q
      || (u_original.rotated_q == u_mutant.rotated_q));

endmodule
