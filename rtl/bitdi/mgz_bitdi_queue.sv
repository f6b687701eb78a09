module mgz_bitdi_queue
  import mgz_pkg::*;
  import mgz_bitdi_pkg::*;
#(
    parameter  int unsigned QUEUE_DEPTH   = 16,
    parameter  int unsigned QUEUE_MARGIN  = 4,
    parameter  int unsigned QUEUE_HOLD    = 8,
    localparam int unsigned LANES_IN      = 2,
    localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic close_valid,
    input mgz_lane_e close_lane,
    input closer_t close_entry,
    input logic [LANES_IN-1:0] cells_pending,
    input logic [LANES_IN-1:0] nat_pending,
    input logic [LANES_IN-1:0] colrow_holds,
    input logic [LANES_IN-1:0] parity_busy,
    input logic [LANES_IN-1:0] parity_behind,
    input logic [LANES_IN-1:0] plan_busy,
    input logic nat_push,
    input mgz_chunk_t nat_chunk,
    input logic [LANES_IN-1:0] colrow_valid,
    input mgz_chunk_t [LANES_IN-1:0] colrow_chunk,
    output logic [LANES_IN-1:0] colrow_grant,
    input logic [LANES_IN-1:0] parity_valid,
    input mgz_chunk_t [LANES_IN-1:0] parity_chunk,
    output logic [LANES_IN-1:0] parity_grant,
    output logic [LANES_IN-1:0] closer_pending,
    output logic [LANES_IN-1:0] closer_spare,
    output logic [SUBSLOT_W-1:0] closer_subslot[LANES_IN],
    output logic [LANES_IN-1:0] closed_pulse,
    output logic queue_room,
    output logic queue_high,
    output logic bitdi_pool_valid,
    output mgz_chunk_t bitdi_pool_chunk,
    input logic pool_bitdi_ready,
    output mgz_err_t bitdi_regs_err
);

  closer_t closer_q[LANES_IN];
  closer_t spare_q[LANES_IN];
  logic [LANES_IN-1:0] moved_q;
  logic [LANES_IN-1:0] closed_sent_q;
  logic [LANES_IN-1:0] close_grant;
  logic parity_priority_q;
  logic table_error_pulse;
  logic queue_push;
  mgz_chunk_t queue_push_chunk;
  logic queue_head_valid;
  mgz_chunk_t queue_head;
  logic [QUEUE_COUNT_W-1:0] queue_count;

  assign queue_room = queue_count < QUEUE_COUNT_W'(QUEUE_DEPTH - QUEUE_MARGIN);

  // first touches wait while the queue is backed up
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_high <= 1'b0;
    end else begin
      queue_high <= queue_count >= QUEUE_COUNT_W'(QUEUE_DEPTH - QUEUE_HOLD);
    end
  end

  always_comb begin
    for (int l = 0; l < LANES_IN; l++) begin
      closer_pending[l] = closer_q[l].pending;
      closer_spare[l]   = !spare_q[l].pending;
      closer_subslot[l] = closer_q[l].subslot;
    end
  end

  // a closed frame tells its parity readers once, after its last column-row
  // cell has left the delay line
  always_comb begin
    for (int l = 0; l < LANES_IN; l++) begin
      closed_pulse[l] = closer_q[l].pending && !cells_pending[l] && !closed_sent_q[l] && !moved_q[l];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      closed_sent_q <= '0;
    end else begin
      for (int l = 0; l < LANES_IN; l++) begin
        if (close_grant[l]) begin
          closed_sent_q[l] <= 1'b0;
        end else if (closed_pulse[l]) begin
          closed_sent_q[l] <= 1'b1;
        end
      end
    end
  end

  // Frame closers. An abort that finds the lane's closer still waiting for a
  // drain goes to the spare register instead of holding the input, and moves
  // up when the closer's marker leaves. The lane's next frame may have
  // started by then, so a moved abort sends no close pulse and waits only
  // for its own split chunks; its last natural chunk left two cycles after
  // the abort beat, no later than the move.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int l = 0; l < LANES_IN; l++) begin
        closer_q[l] <= '0;
        spare_q[l]  <= '0;
      end
      moved_q <= '0;
    end else begin
      for (int l = 0; l < LANES_IN; l++) begin
        if (close_grant[l]) begin
          closer_q[l].pending <= 1'b0;
          moved_q[l] <= 1'b0;
          if (spare_q[l].pending) begin
            closer_q[l] <= spare_q[l];
            spare_q[l].pending <= 1'b0;
            moved_q[l] <= 1'b1;
          end
        end
        if (close_valid && close_lane == mgz_lane_e'(l)) begin
          if (closer_q[l].pending && !close_grant[l]) begin
            spare_q[l] <= close_entry;
          end else begin
            closer_q[l] <= close_entry;
            moved_q[l]  <= 1'b0;
          end
        end
      end
    end
  end

  // queue arbitration: natural chunks always go, then frame ends, then split
  // chunks, then parity; a frame end waits a cycle past its close pulse, when
  // the parity readers of the closed frame report whether they still drain
  logic [LANES_IN-1:0] close_ready;

  always_comb begin
    for (int l = 0; l < LANES_IN; l++) begin
      close_ready[l] = closer_q[l].pending && !colrow_holds[l] && (moved_q[l]
          || (closed_sent_q[l] && !nat_pending[l] && !parity_busy[l] && !plan_busy[l]));
    end
  end

  // A drain with the lane's next frame already behind it goes ahead of the
  // other lane's drain, because that frame's parity waits for it. It never
  // goes ahead of a strided read inside a frame, whose reader must keep ahead
  // of its own writer. Otherwise the lanes alternate.
  logic parity_lane0_first;

  always_comb begin
    if (parity_behind[0] && !parity_behind[1] && parity_busy[1]) begin
      parity_lane0_first = 1'b1;
    end else if (parity_behind[1] && !parity_behind[0] && parity_busy[0]) begin
      parity_lane0_first = 1'b0;
    end else begin
      parity_lane0_first = !parity_priority_q;
    end
  end

  always_comb begin
    close_grant = '0;
    parity_grant = '0;
    colrow_grant = '0;
    queue_push = 1'b0;
    queue_push_chunk = nat_chunk;
    if (nat_push) begin
      queue_push = 1'b1;
    end else if (queue_room) begin
      if (close_ready[0]) begin
        close_grant[0] = 1'b1;
      end else if (close_ready[1]) begin
        close_grant[1] = 1'b1;
      end else if (colrow_valid[0]) begin
        colrow_grant[0] = 1'b1;
      end else if (colrow_valid[1]) begin
        colrow_grant[1] = 1'b1;
      end else if (parity_valid[0] && (!parity_valid[1] || parity_lane0_first)) begin
        parity_grant[0] = 1'b1;
      end else if (parity_valid[1]) begin
        parity_grant[1] = 1'b1;
      end
      for (int l = 0; l < LANES_IN; l++) begin
        if (close_grant[l]) begin
          queue_push = 1'b1;
          queue_push_chunk = '0;
          queue_push_chunk.kind = closer_q[l].kind;
          queue_push_chunk.subslot = closer_q[l].subslot;
          queue_push_chunk.data[$bits(mgz_frame_err_e)-1:0] = closer_q[l].err;
        end
        if (colrow_grant[l]) begin
          queue_push = 1'b1;
          queue_push_chunk = colrow_chunk[l];
        end
        if (parity_grant[l]) begin
          queue_push = 1'b1;
          queue_push_chunk = parity_chunk[l];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parity_priority_q <= 1'b0;
    end else if (parity_grant != '0) begin
      parity_priority_q <= parity_grant[0];
    end
  end

  // chunk queue
  mgz_fifo #(
      .WIDTH($bits(mgz_chunk_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (queue_push),
      .push_data (queue_push_chunk),
      .pop       (queue_head_valid && pool_bitdi_ready),
      .head_valid(queue_head_valid),
      .head_data (queue_head),
      .count     (queue_count)
  );

  assign bitdi_pool_valid = queue_head_valid;
  assign bitdi_pool_chunk = queue_head;

  // error pulse
  assign table_error_pulse = (close_grant[0] && closer_q[0].table_error)
      || (close_grant[1] && closer_q[1].table_error);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bitdi_regs_err <= '0;
    end else begin
      bitdi_regs_err <= '0;
      bitdi_regs_err.table_error <= table_error_pulse;
    end
  end

endmodule
