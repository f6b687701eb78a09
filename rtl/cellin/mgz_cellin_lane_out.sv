module mgz_cellin_lane_out
  import mgz_pkg::*;
  import mgz_cellin_pkg::*;
#(
    parameter mgz_lane_e LANE = LANE_MEM
) (
    input logic clk,
    input logic rst_n,

    // beats from the lane
    input  logic                           lane_out_push,
    input  mgz_beat_e                      lane_out_kind,
    input  logic                           lane_out_last,
    input  logic      [BEAT_PAYLOAD_W-1:0] lane_out_payload,
    output logic                           out_lane_push_ready,

    // table fetch for one frame, started at its header or earlier; its words
    // follow the frame's header
    input  logic              lane_out_tbl_start,
    input  logic [TSET_W-1:0] lane_out_tbl_set,
    input  logic              lane_out_tbl_bank,
    output logic              out_lane_tbl_busy,

    // shared table read port
    output logic                    out_regs_tbl_rd_req,
    output logic [TSET_W+TWORD_W:0] out_regs_tbl_rd_addr,
    input  logic                    regs_out_tbl_rd_grant,
    input  logic [            31:0] regs_out_tbl_rd_data,

    // towards the demapper
    output logic           out_demap_valid,
    output mgz_cell_beat_t out_demap_beat,
    input  logic           demap_out_ready,

    output logic out_lane_empty
);

  localparam int unsigned FIFO_DEPTH = 4;
  localparam int unsigned FIFO_W = $clog2(FIFO_DEPTH);
  localparam int unsigned PREFETCH = 8;
  localparam int unsigned PREFETCH_W = $clog2(PREFETCH);

  // output fifo
  mgz_cell_beat_t fifo_q[FIFO_DEPTH];
  logic [FIFO_W-1:0] fifo_head_q;
  logic [FIFO_W-1:0] fifo_tail_q;
  logic [FIFO_W:0] fifo_count_q;
  logic fifo_push;
  logic fifo_pop;
  mgz_cell_beat_t fifo_push_beat;

  // table fetch
  logic tbl_active_q;
  logic tbl_hdr_sent_q;
  logic [TSET_W-1:0] tbl_set_q;
  logic tbl_bank_q;
  logic [TWORD_W:0] tbl_issue_word_q;
  logic [TWORD_W:0] tbl_move_word_q;
  logic [TBL_RD_LATENCY-1:0] tbl_pipe_q;
  logic [PREFETCH_W:0] tbl_in_flight;
  logic tbl_issue;
  logic tbl_land;
  logic tbl_move;
  logic hdr_push;
  mgz_tbl_word_t tbl_word;

  // words read ahead of the header, so that they follow it without a gap
  logic [31:0] prefetch_q[PREFETCH];
  logic [PREFETCH_W-1:0] prefetch_head_q;
  logic [PREFETCH_W-1:0] prefetch_tail_q;
  logic [PREFETCH_W:0] prefetch_count_q;

  // q pairing of rotated frames
  logic lane_take;
  logic fifo_room;
  // a lane's cell has no q weight yet, it is formed here
  // verilator lint_off UNUSEDSIGNAL
  mgz_cell_t lane_cell;
  // verilator lint_on UNUSEDSIGNAL
  logic pair_cell;
  logic pair_flush;
  logic pair_push;
  logic rotated_q;
  logic hold_valid_q;
  logic hold_last_q;
  logic signed [IQ_W-1:0] hold_i_q;
  logic [CSI_W-1:0] hold_csi_q;
  logic signed [IQ_W-1:0] first_q_q;
  logic [CSI_W-1:0] first_csi_q;

  always_comb begin
    tbl_in_flight = '0;
    for (int stage = 0; stage < TBL_RD_LATENCY; stage++) begin
      tbl_in_flight = tbl_in_flight + (PREFETCH_W + 1)'(tbl_pipe_q[stage]);
    end
  end

  assign out_regs_tbl_rd_req = tbl_active_q && !tbl_issue_word_q[TWORD_W]
      && (prefetch_count_q + tbl_in_flight < (PREFETCH_W + 1)'(PREFETCH));
  assign out_regs_tbl_rd_addr = {tbl_bank_q, tbl_set_q, tbl_issue_word_q[TWORD_W-1:0]};
  assign tbl_issue = out_regs_tbl_rd_req && regs_out_tbl_rd_grant;
  assign tbl_land = tbl_pipe_q[TBL_RD_LATENCY-1];
  assign tbl_move = tbl_active_q && tbl_hdr_sent_q && (prefetch_count_q != '0)
      && (fifo_count_q != (FIFO_W + 1)'(FIFO_DEPTH));
  assign hdr_push = lane_out_push && out_lane_push_ready && (lane_out_kind == BEAT_HDR);
  assign out_lane_tbl_busy = tbl_active_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_active_q     <= 1'b0;
      tbl_hdr_sent_q   <= 1'b0;
      tbl_issue_word_q <= '0;
      tbl_move_word_q  <= '0;
      tbl_pipe_q       <= '0;
      prefetch_head_q  <= '0;
      prefetch_tail_q  <= '0;
      prefetch_count_q <= '0;
    end else begin
      tbl_pipe_q <= {tbl_pipe_q[TBL_RD_LATENCY-2:0], tbl_issue};
      if (tbl_land) begin
        prefetch_tail_q <= prefetch_tail_q + PREFETCH_W'(1);
      end
      if (tbl_move) begin
        prefetch_head_q <= prefetch_head_q + PREFETCH_W'(1);
      end
      prefetch_count_q <= prefetch_count_q + (PREFETCH_W + 1)'(tbl_land)
          - (PREFETCH_W + 1)'(tbl_move);
      if (lane_out_tbl_start) begin
        tbl_active_q     <= 1'b1;
        tbl_hdr_sent_q   <= hdr_push;
        tbl_issue_word_q <= '0;
        tbl_move_word_q  <= '0;
      end else begin
        if (hdr_push) begin
          tbl_hdr_sent_q <= 1'b1;
        end
        if (tbl_issue) begin
          tbl_issue_word_q <= tbl_issue_word_q + (TWORD_W + 1)'(1);
        end
        if (tbl_move) begin
          tbl_move_word_q <= tbl_move_word_q + (TWORD_W + 1)'(1);
          if (tbl_move_word_q == (TWORD_W + 1)'(TABLE_WORDS - 1)) begin
            tbl_active_q   <= 1'b0;
            tbl_hdr_sent_q <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (lane_out_tbl_start) begin
      tbl_set_q  <= lane_out_tbl_set;
      tbl_bank_q <= lane_out_tbl_bank;
    end
    if (tbl_land) begin
      prefetch_q[prefetch_tail_q] <= regs_out_tbl_rd_data;
    end
  end

  assign tbl_word = '{
          reserved: '0,
          addr: tbl_move_word_q[TWORD_W-1:0],
          data: prefetch_q[prefetch_head_q]
      };

  // push selection; the lane may push up to and including the header of a
  // frame whose table is being read, then the table owns the fifo
  assign fifo_room = (fifo_count_q != (FIFO_W + 1)'(FIFO_DEPTH));
  assign out_lane_push_ready = !(tbl_active_q && tbl_hdr_sent_q) && fifo_room && !hold_last_q;
  assign lane_take = lane_out_push && out_lane_push_ready;
  assign lane_cell = mgz_cell_t'(lane_out_payload);

  // A rotated frame's cell i leaves with the q half of received cell i + 1,
  // so each cell is held until the next arrives. The last one leaves from the
  // hold register in the following cycle with the frame's first q half, and
  // the lane is held off for that cycle, so the next header follows at once.
  assign pair_cell = lane_take && (lane_out_kind == BEAT_CELL) && rotated_q;
  assign pair_flush = hold_last_q && fifo_room;
  assign pair_push = lane_take && !(pair_cell && !hold_valid_q);
  assign fifo_push = tbl_move || pair_flush || pair_push;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rotated_q    <= 1'b0;
      hold_valid_q <= 1'b0;
      hold_last_q  <= 1'b0;
    end else begin
      if (tbl_move && (tbl_move_word_q == '0)) begin
        rotated_q <= (LANE == LANE_MEM) && (tbl_word.data[1:0] == 2'd2);
      end
      if (pair_flush) begin
        hold_valid_q <= 1'b0;
        hold_last_q  <= 1'b0;
      end else if (pair_cell) begin
        hold_valid_q <= 1'b1;
        hold_last_q  <= lane_out_last;
      end else if (lane_take && (lane_out_kind != BEAT_CELL)) begin
        rotated_q    <= 1'b0;
        hold_valid_q <= 1'b0;
        hold_last_q  <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pair_cell) begin
      hold_i_q   <= lane_cell.i;
      hold_csi_q <= lane_cell.csi;
    end
    if (pair_cell && !hold_valid_q) begin
      first_q_q   <= lane_cell.q;
      first_csi_q <= lane_cell.csi;
    end
  end

  always_comb begin
    fifo_push_beat.lane = LANE;
    if (tbl_move) begin
      fifo_push_beat.kind    = BEAT_TBL;
      fifo_push_beat.last    = 1'b0;
      fifo_push_beat.payload = tbl_word;
    end else if (pair_flush) begin
      fifo_push_beat.kind = BEAT_CELL;
      fifo_push_beat.last = 1'b1;
      fifo_push_beat.payload = mgz_cell_t'{
          csi_q: first_csi_q,
          csi: hold_csi_q,
          q: first_q_q,
          i: hold_i_q
      };
    end else if (lane_out_kind == BEAT_CELL) begin
      fifo_push_beat.kind = BEAT_CELL;
      fifo_push_beat.last = lane_out_last && !rotated_q;
      fifo_push_beat.payload = mgz_cell_t'{
          csi_q: lane_cell.csi,
          csi: rotated_q ? hold_csi_q : lane_cell.csi,
          q: lane_cell.q,
          i: rotated_q ? hold_i_q : lane_cell.i
      };
    end else begin
      fifo_push_beat.kind    = lane_out_kind;
      fifo_push_beat.last    = lane_out_last;
      fifo_push_beat.payload = lane_out_payload;
    end
  end

  // Output fifo. A header waits until its first two table words stand
  // behind it, wait in the read-ahead buffer or land there in this cycle.
  // Words then move up one a cycle and follow the header with no gap, so
  // the port can send the three back to back.
  logic header_early;

  assign header_early = fifo_q[fifo_head_q].kind == BEAT_HDR &&
      (PREFETCH_W + 2)'(fifo_count_q) + (PREFETCH_W + 2)'(prefetch_count_q) +
      (PREFETCH_W + 2)'(tbl_land) < (PREFETCH_W + 2)'(HEADER_RUN);
  assign out_demap_valid = (fifo_count_q != '0) && !header_early;
  assign out_demap_beat = fifo_q[fifo_head_q];
  assign fifo_pop = out_demap_valid && demap_out_ready;
  assign out_lane_empty = (fifo_count_q == '0) && !tbl_active_q && !hold_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_head_q  <= '0;
      fifo_tail_q  <= '0;
      fifo_count_q <= '0;
    end else begin
      if (fifo_push) begin
        fifo_tail_q <= fifo_tail_q + FIFO_W'(1);
      end
      if (fifo_pop) begin
        fifo_head_q <= fifo_head_q + FIFO_W'(1);
      end
      fifo_count_q <= fifo_count_q + (FIFO_W + 1)'(fifo_push) - (FIFO_W + 1)'(fifo_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (fifo_push) begin
      fifo_q[fifo_tail_q] <= fifo_push_beat;
    end
  end

endmodule
