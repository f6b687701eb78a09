module mgz_sat_lane_miter
  import mgz_pkg::*;
  import mgz_cellin_pkg::*;
#(
    parameter int unsigned STREAMS = 2
) (
    input logic                  clk,
    input logic                  rst_n,
    input mgz_global_cfg_t       regs_all_global_cfg,
    input logic                  fifo_lane_head_valid,
    input mgz_cellin_sat_entry_t fifo_lane_head,
    input logic                  fifo_lane_sat_reset,
    input logic                  admit_sat_done,
    input mgz_cellin_grant_t     admit_lane_grant,
    input logic                  out_lane_push_ready,
    input logic                  out_lane_tbl_busy
);

  typedef struct packed {
    logic                      fifo_pop;
    logic                      admit_req;
    mgz_cellin_sat_req_t       admit_req_data;
    logic                      push;
    mgz_beat_e                 kind;
    logic                      last;
    logic [BEAT_PAYLOAD_W-1:0] payload;
    logic                      tbl_start;
    logic [TSET_W-1:0]         tbl_set;
    logic                      tbl_bank;
    mgz_stat_evt_t             evt;
    logic                      sat_drop;
    logic                      sat_protocol;
    logic [STREAMS-1:0]        stream_busy;
    logic                      idle;
  } lane_out_t;

  lane_out_t original;
  lane_out_t mutant;

  mgz_cellin_sat_lane #(
      .STREAMS(STREAMS)
  ) u_original (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .regs_all_global_cfg   (regs_all_global_cfg),
      .fifo_lane_head_valid  (fifo_lane_head_valid),
      .fifo_lane_head        (fifo_lane_head),
      .lane_fifo_pop         (original.fifo_pop),
      .fifo_lane_sat_reset   (fifo_lane_sat_reset),
      .sat_admit_req         (original.admit_req),
      .sat_admit_req_data    (original.admit_req_data),
      .admit_sat_done        (admit_sat_done),
      .admit_lane_grant      (admit_lane_grant),
      .lane_out_push         (original.push),
      .lane_out_kind         (original.kind),
      .lane_out_last         (original.last),
      .lane_out_payload      (original.payload),
      .out_lane_push_ready   (out_lane_push_ready),
      .lane_out_tbl_start    (original.tbl_start),
      .lane_out_tbl_set      (original.tbl_set),
      .lane_out_tbl_bank     (original.tbl_bank),
      .out_lane_tbl_busy     (out_lane_tbl_busy),
      .lane_regs_evt         (original.evt),
      .lane_regs_sat_drop    (original.sat_drop),
      .lane_regs_sat_protocol(original.sat_protocol),
      .lane_regs_stream_busy (original.stream_busy),
      .lane_idle             (original.idle)
  );

  mgz_cellin_sat_lane_mutant #(
      .STREAMS(STREAMS)
  ) u_mutant (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .regs_all_global_cfg   (regs_all_global_cfg),
      .fifo_lane_head_valid  (fifo_lane_head_valid),
      .fifo_lane_head        (fifo_lane_head),
      .lane_fifo_pop         (mutant.fifo_pop),
      .fifo_lane_sat_reset   (fifo_lane_sat_reset),
      .sat_admit_req         (mutant.admit_req),
      .sat_admit_req_data    (mutant.admit_req_data),
      .admit_sat_done        (admit_sat_done),
      .admit_lane_grant      (admit_lane_grant),
      .lane_out_push         (mutant.push),
      .lane_out_kind         (mutant.kind),
      .lane_out_last         (mutant.last),
      .lane_out_payload      (mutant.payload),
      .out_lane_push_ready   (out_lane_push_ready),
      .lane_out_tbl_start    (mutant.tbl_start),
      .lane_out_tbl_set      (mutant.tbl_set),
      .lane_out_tbl_bank     (mutant.tbl_bank),
      .out_lane_tbl_busy     (out_lane_tbl_busy),
      .lane_regs_evt         (mutant.evt),
      .lane_regs_sat_drop    (mutant.sat_drop),
      .lane_regs_sat_protocol(mutant.sat_protocol),
      .lane_regs_stream_busy (mutant.stream_busy),
      .lane_idle             (mutant.idle)
  );

  // both copies leave the same reset, after which every input is free
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // data fields count only with their valid, as the consumers read them
  function automatic lane_out_t seen(lane_out_t value);
    lane_out_t result;
    result = value;
    if (!value.admit_req) result.admit_req_data = '0;
    if (!value.push) begin
      result.kind = BEAT_HDR;
      result.last = 1'b0;
      result.payload = '0;
    end
    if (!value.tbl_start) begin
      result.tbl_set  = '0;
      result.tbl_bank = 1'b0;
    end
    if (!value.evt.valid) result.evt = '0;
    return result;
  endfunction

  outputs_equal :
  assert property (@(posedge clk) seen(original) == seen(mutant));

  // helper invariants for the induction: the copies differ only in the
  // mutated register and the request kept at the head, and only in the
  // states named; a request is always rewritten before it is used
  logic common_equal;

  assign common_equal = (u_original.state_q == u_mutant.state_q) &&
      (u_original.discard_q == u_mutant.discard_q) &&
      (u_original.drops_left_q == u_mutant.drops_left_q) &&
      (u_original.reset_hit_q == u_mutant.reset_hit_q) &&
      (u_original.grant_q == u_mutant.grant_q) &&
      (u_original.count_q == u_mutant.count_q) &&
      (u_original.cause_q == u_mutant.cause_q) &&
      (u_original.discard_after_q == u_mutant.discard_after_q) &&
      (u_original.gap_timeout_q == u_mutant.gap_timeout_q) &&
      ((u_original.request_q == u_mutant.request_q) || original.idle);

  helper_common :
  assert property (@(posedge clk) !started || common_equal);
`ifdef MUTANT_M07
  // the copies' gap counters agree in assembly and are zero from admission
  // to assembly, and may differ from an abort until the next frame's first
  // cell; codes of the lane's idle, assembly and abort states
  localparam logic [2:0] IDLE = 3'd0;
  localparam logic [2:0] CELLS = 3'd4;
  localparam logic [2:0] ABORT = 3'd5;

  helper_mutated :
  assert property (@(posedge clk) !started || (u_original.marker_q == u_mutant.marker_q) &&
                   ((u_original.state_q == IDLE) || (u_original.state_q == ABORT) ||
                    ((u_original.gap_q == u_mutant.gap_q) &&
                     ((u_original.state_q == CELLS) || (u_original.gap_q == '0)))));
`endif
`ifdef MUTANT_M19
  // the marker flag differs only until the lane first leaves the idle state
  helper_mutated :
  assert property (@(posedge clk) !started || (u_original.gap_q == u_mutant.gap_q) &&
                   ((u_original.marker_q == u_mutant.marker_q) || original.idle));
`endif

endmodule
