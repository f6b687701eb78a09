module mgz_seq_hazard
  import mgz_pkg::*;
#(
    parameter  int unsigned LANES      = 360,
    parameter  int unsigned GROUPS     = GROUPS_NORMAL,
    localparam int unsigned WORDS      = CIRC_SIZE / LANES,
    localparam int unsigned PEND_W     = DEGREE_W,
    localparam int unsigned INFLIGHT_W = $clog2(64 * WORDS + 1),
    localparam int unsigned LAYERS_W   = 5,
    localparam int unsigned GROUP_SPAN = 1 << GROUP_W
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              squash,
    input  logic                              issue,
    input  logic [   GROUP_W-1:0]             issue_group,
    input  logic                              issue_layer_first,
    input  logic                              opens_layer,
    input  logic                              notice_write,
    input  logic [   GROUP_W-1:0]             notice_group,
    input  logic                              notice_layer_end,
    output logic [GROUP_SPAN-1:0]             busy,
    output logic [GROUP_SPAN-1:0]             busy_stay,
    output logic                              full,
    output logic [    GROUPS-1:0][PEND_W-1:0] pend_q,
    output logic [INFLIGHT_W-1:0]             inflight_q,
    output logic [  LAYERS_W-1:0]             layers_inflight_q
);

  // limits of the decoder core's q fifo and layer queue, with room for one
  // whole run of repeated occurrences
  localparam int unsigned INFLIGHT_LIMIT = 58 * WORDS;
  localparam int unsigned LAYER_LIMIT = 16;

  // groups past the frame's last one are refused by the table checks, and
  // read as idle here. A group in busy_stay is still busy in the next cycle
  // even if nothing issues to it in this one.
  for (genvar gi = 0; gi < GROUP_SPAN; gi++) begin : g_busy
    if (gi < GROUPS) begin : g_group
      assign busy[gi] = (pend_q[gi] != '0);
      assign busy_stay[gi] = !squash &&
          (pend_q[gi] != PEND_W'(notice_write && (notice_group == GROUP_W'(gi))));
    end else begin : g_none
      assign busy[gi] = 1'b0;
      assign busy_stay[gi] = 1'b0;
    end
  end

  assign full = (inflight_q >= INFLIGHT_W'(INFLIGHT_LIMIT)) ||
      (opens_layer && (layers_inflight_q >= LAYERS_W'(LAYER_LIMIT)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_q            <= '0;
      inflight_q        <= '0;
      layers_inflight_q <= '0;
    end else if (squash) begin
      pend_q            <= '0;
      inflight_q        <= '0;
      layers_inflight_q <= '0;
    end else begin
      for (int gi = 0; gi < GROUPS; gi++) begin
        pend_q[gi] <= pend_q[gi] + PEND_W'(issue && (issue_group == GROUP_W'(gi))) -
            PEND_W'(notice_write && (notice_group == GROUP_W'(gi)));
      end
      inflight_q <= inflight_q + INFLIGHT_W'(issue) - INFLIGHT_W'(notice_write);
      layers_inflight_q <= layers_inflight_q + LAYERS_W'(issue && issue_layer_first) -
          LAYERS_W'(notice_write && notice_layer_end);
    end
  end

endmodule
