module mgz_demap_chk
  import mgz_pkg::*;
#(
    parameter  int unsigned QUEUE_DEPTH   = 32,
    parameter  int unsigned STAGES        = 15,
    localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic cellin_demap_valid,
    input mgz_cell_beat_t cellin_demap_beat,
    input logic demap_cellin_cell_room,
    input logic demap_cellin_gap_room,
    input logic input_accept,
    input logic demap_bitdi_valid,
    input mgz_llr_beat_t demap_bitdi_beat,
    input logic bitdi_demap_ready,
    input logic queue_push,
    input mgz_llr_beat_t queue_push_beat,
    input logic [QUEUE_COUNT_W-1:0] queue_count,
    input logic [QUEUE_COUNT_W-1:0] occupancy,
    input logic raw_valid,
    input mgz_beat_e raw_kind,
    input logic raw_rotated,
    input logic rotated_valid
);

  // a header or table beat is taken on the gap flag, any other beat on the
  // cell flag
  logic gap_beat;
  logic accept;

  assign gap_beat = cellin_demap_beat.kind inside {BEAT_HDR, BEAT_TBL};
  assign accept = cellin_demap_valid && (gap_beat ? demap_cellin_gap_room : demap_cellin_cell_room);

  // cycles since reset, up to the pipeline depth, so that a beat accepted
  // before a reset is never looked for after it
  localparam int unsigned SETTLED_W = $clog2(STAGES + 1);
  logic [SETTLED_W-1:0] settled_q;
  logic settled;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settled_q <= '0;
    end else if (!settled) begin
      settled_q <= settled_q + 1'b1;
    end
  end

  assign settled = settled_q == SETTLED_W'(STAGES);

  // input beats of the last STAGES cycles, the oldest at the end
  typedef struct packed {
    logic accept;
    mgz_cell_beat_t beat;
  } accepted_t;

  accepted_t accepted_q[STAGES];
  accepted_t oldest;

  always_ff @(posedge clk) begin
    accepted_q[0] <= '{accept: accept, beat: cellin_demap_beat};
    for (int unsigned stage = 1; stage < STAGES; stage++) begin
      accepted_q[stage] <= accepted_q[stage-1];
    end
  end

  assign oldest = accepted_q[STAGES-1];

  // every class takes the same latency: class 2 metrics reach the raw stage
  // together with their cell
  assert property (@(posedge clk) disable iff (!rst_n)
    rotated_valid == (raw_valid && raw_kind == BEAT_CELL && raw_rotated))
  else $error("class 2 metrics out of step with their cell");

  // one output beat for each accepted beat, STAGES cycles later and in order
  assert property (@(posedge clk) disable iff (!rst_n) settled |-> queue_push == oldest.accept)
  else $error("demap output beat without its input beat, or input beat lost");

  assert property (@(posedge clk) disable iff (!rst_n)
    settled && queue_push |->
        queue_push_beat.lane == oldest.beat.lane
        && queue_push_beat.kind == mgz_lbeat_e'(oldest.beat.kind)
        && queue_push_beat.last == oldest.beat.last)
  else $error("demap output beat differs in lane, kind or last flag from its input beat");

  assert property (@(posedge clk) disable iff (!rst_n)
    settled && queue_push && queue_push_beat.kind != LBEAT_LLRS |->
        queue_push_beat.payload == LBEAT_PAYLOAD_W'(oldest.beat.payload))
  else $error("demap changed the payload of a header, table or abort beat");

  // output handshake
  assert property (@(posedge clk) disable iff (!rst_n)
    demap_bitdi_valid && !bitdi_demap_ready |=> demap_bitdi_valid)
  else $error("demap output valid dropped before ready");

  assert property (@(posedge clk) disable iff (!rst_n)
    demap_bitdi_valid && !bitdi_demap_ready |=> $stable(
      demap_bitdi_beat
  ))
  else $error("demap output beat changed while stalled");

  // input handshake as seen from the cell input unit
  assert property (@(posedge clk) disable iff (!rst_n)
    cellin_demap_valid && !accept |=> cellin_demap_valid && $stable(
      cellin_demap_beat
  ))
  else $error("cell beat withdrawn or changed while stalled");

  assert property (@(posedge clk) disable iff (!rst_n) input_accept == accept)
  else $error("demap took a beat against the flag of its kind");

  // the flags follow the credit count
  assert property (@(posedge clk) disable iff (!rst_n)
    demap_cellin_cell_room == (occupancy < QUEUE_COUNT_W'(QUEUE_DEPTH)))
  else $error("demap cell flag differs from its credit count");

  assert property (@(posedge clk) disable iff (!rst_n)
    demap_cellin_gap_room == (occupancy <= QUEUE_COUNT_W'(STAGES + 1)))
  else $error("demap gap flag differs from its credit count");

  // never a cell into a full queue, never a header or table beat on a low
  // gap flag
  assert property (@(posedge clk) disable iff (!rst_n)
    input_accept && !gap_beat |-> occupancy < QUEUE_COUNT_W'(QUEUE_DEPTH))
  else $error("demap took a cell with its queue full");

  assert property (@(posedge clk) disable iff (!rst_n)
    input_accept && gap_beat |-> demap_cellin_gap_room)
  else $error("demap took a header or table beat with its gap flag low");

  // credit accounting: the queue never overflows and never holds more than was credited
  assert property (@(posedge clk) disable iff (!rst_n)
    queue_push |-> queue_count < QUEUE_COUNT_W'(QUEUE_DEPTH)
        || (demap_bitdi_valid && bitdi_demap_ready))
  else $error("demap output queue overflow");

  assert property (@(posedge clk) disable iff (!rst_n) queue_count <= occupancy)
  else $error("demap queue holds more beats than were credited");

  assert property (@(posedge clk) disable iff (!rst_n) occupancy <= QUEUE_COUNT_W'(QUEUE_DEPTH))
  else $error("demap credit count out of range");

  // a header or table beat enters only behind no more beats than one a cycle
  // keeps in the pipeline and the queue
  assert property (@(posedge clk) disable iff (!rst_n)
    input_accept && gap_beat |-> occupancy <= QUEUE_COUNT_W'(STAGES + 1))
  else $error("demap took a header or table beat behind a backlog");

  // the demapper keeps beat kinds and order
  assert property (@(posedge clk) disable iff (!rst_n) demap_bitdi_valid |-> !$isunknown(
      demap_bitdi_beat.kind
  ) && !$isunknown(
      demap_bitdi_beat.lane
  ))
  else $error("demap output beat has unknown control fields");

endmodule

bind mgz_demap mgz_demap_chk #(
    .QUEUE_DEPTH(QUEUE_DEPTH),
    .STAGES     (STAGES)
) u_demap_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .cellin_demap_valid    (cellin_demap_valid),
    .cellin_demap_beat     (cellin_demap_beat),
    .demap_cellin_cell_room(demap_cellin_cell_room),
    .demap_cellin_gap_room (demap_cellin_gap_room),
    .input_accept          (accept),
    .demap_bitdi_valid     (demap_bitdi_valid),
    .demap_bitdi_beat      (demap_bitdi_beat),
    .bitdi_demap_ready     (bitdi_demap_ready),
    .queue_push            (valid_q[ST_OUT]),
    .queue_push_beat       (queue_push_beat),
    .queue_count           (queue_count),
    .occupancy             (occupancy_q),
    .raw_valid             (valid_q[ST_RAW-1]),
    .raw_kind              (tag_q[ST_RAW-1].kind),
    .raw_rotated           (cfg_q[ST_RAW-1].rotated),
    .rotated_valid         (rotated_valid_s10)
);
