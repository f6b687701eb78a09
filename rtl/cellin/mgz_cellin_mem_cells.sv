module mgz_cellin_mem_cells
  import mgz_pkg::*;
  import mgz_cellin_pkg::*;
#(
    parameter int unsigned STREAMS = 8,
    parameter int unsigned BUFFER_BEATS = 64,
    parameter int unsigned BURST_BEATS = 16
) (
    input logic clk,
    input logic rst_n,

    // frames from the ring reader, one held while the current one streams
    output logic                               cells_ring_ready,
    input  logic                               ring_cells_start,
    input  mgz_cellin_grant_t                  ring_cells_grant,
    input  logic              [AXI_ADDR_W-1:0] ring_cells_addr,

    // cell reads, arid 1
    output logic                  cells_ar_req,
    output logic [AXI_ADDR_W-1:0] cells_ar_addr,
    output logic [           7:0] cells_ar_len,
    input  logic                  ar_cells_grant,
    input  logic                  r_cells_valid,
    input  logic [AXI_DATA_W-1:0] r_cells_data,
    input  logic [           1:0] r_cells_resp,

    // lane output
    output logic                           lane_out_push,
    output mgz_beat_e                      lane_out_kind,
    output logic                           lane_out_last,
    output logic      [BEAT_PAYLOAD_W-1:0] lane_out_payload,
    input  logic                           out_lane_push_ready,
    output logic                           lane_out_tbl_start,
    output logic      [        TSET_W-1:0] lane_out_tbl_set,
    output logic                           lane_out_tbl_bank,
    input  logic                           out_lane_tbl_busy,

    output logic               cells_regs_cell_read_error,
    output logic [STREAMS-1:0] cells_regs_stream_busy,
    output logic               cells_idle
);

  localparam int unsigned BUFFER_W = $clog2(BUFFER_BEATS);
  localparam int unsigned BURST_W = $clog2(BURST_BEATS);
  localparam int unsigned BEAT_BYTES_W = 4;
  localparam int unsigned BEATS_W = CELL_COUNT_W - 1;
  localparam int unsigned CELL_SEL_W = $clog2(CELLS_PER_BEAT);

  typedef enum logic [2:0] {
    CELLS_IDLE,
    CELLS_HDR,
    CELLS_TBL,
    CELLS_STREAM,
    CELLS_DRAIN,
    CELLS_ABORT
  } cells_state_e;

  localparam int unsigned SELECT_W = (STREAMS > 1) ? $clog2(STREAMS) : 1;

  cells_state_e state_q;
  // the outcome field is always granted here
  // verilator lint_off UNUSEDSIGNAL
  mgz_cellin_grant_t grant_q;
  // verilator lint_on UNUSEDSIGNAL
  logic [AXI_ADDR_W-1:0] issue_addr_q;
  logic [BEATS_W-1:0] issue_left_q;
  logic [BUFFER_W:0] outstanding_q;
  logic [CELL_COUNT_W-1:0] count_q;
  logic [CELL_SEL_W-1:0] cell_select_q;
  logic read_error_q;
  logic next_valid_q;
  logic next_tbl_q;
  mgz_cellin_grant_t next_grant_q;
  logic [AXI_ADDR_W-1:0] next_addr_q;

  logic [BURST_W:0] burst_room;
  logic [BURST_W:0] burst_size;
  logic [BURST_W:0] burst_beats;
  logic [BURST_W:0] burst_beats_q;
  logic burst_known_q;
  logic burst_room_q;
  logic issue;
  logic beat_arrives;
  logic buffer_push;
  logic buffer_pop;
  logic buffer_flush;
  logic [BUFFER_W:0] buffer_stored;
  // room is watched by the bound checker only
  // verilator lint_off UNUSEDSIGNAL
  logic buffer_room;
  // verilator lint_on UNUSEDSIGNAL
  logic buffer_head_valid;
  logic [AXI_DATA_W-1:0] buffer_head;
  logic buffer_empty;
  logic cell_push;
  logic cell_last;
  logic frame_done;
  logic frame_start;
  logic tbl_prefetch;
  logic streaming;
  mgz_frame_hdr_t frame_hdr;
  mgz_frame_err_e abort_err;

  // bursts stay inside one block of BURST_BEATS beats, so none crosses 4 KB;
  // the size is registered and known one cycle after the address moves, which
  // costs nothing since a burst takes at least one cycle a beat to return
  assign burst_room = (BURST_W + 1)'(BURST_BEATS)
      - (BURST_W + 1)'(issue_addr_q[BEAT_BYTES_W+:BURST_W]);
  assign burst_size = ((BEATS_W)'(burst_room) < issue_left_q) ? burst_room
      : (BURST_W + 1)'(issue_left_q);
  assign burst_beats = burst_beats_q;

  // the read credit is checked a cycle ahead as well, against the beats
  // stored and in flight then; while the size is known no read was issued in
  // that cycle, and beats only leave, so the check errs on the safe side
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_beats_q <= '0;
      burst_known_q <= 1'b0;
      burst_room_q  <= 1'b0;
    end else begin
      burst_beats_q <= burst_size;
      burst_known_q <= !(frame_start || issue || read_error_q);
      burst_room_q  <= (BUFFER_W + 2)'(buffer_stored) + (BUFFER_W + 2)'(outstanding_q)
          + (BUFFER_W + 2)'(burst_size) <= (BUFFER_W + 2)'(BUFFER_BEATS);
    end
  end

  assign cells_ar_req = burst_known_q && (issue_left_q != '0) && !read_error_q && burst_room_q;
  assign cells_ar_addr = issue_addr_q;
  assign cells_ar_len = 8'(burst_beats - (BURST_W + 1)'(1));
  assign issue = cells_ar_req && ar_cells_grant;
  assign beat_arrives = r_cells_valid;
  assign buffer_push = beat_arrives && !read_error_q && (r_cells_resp == 2'b00);

  // the next frame, admitted while the current one streams; its table words
  // are read ahead as soon as the current frame's own have left
  assign tbl_prefetch = next_valid_q && !next_tbl_q && !out_lane_tbl_busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_valid_q <= 1'b0;
      next_tbl_q   <= 1'b0;
    end else if (ring_cells_start) begin
      next_valid_q <= 1'b1;
      next_tbl_q   <= 1'b0;
    end else if (frame_start) begin
      next_valid_q <= 1'b0;
      next_tbl_q   <= 1'b0;
    end else if (tbl_prefetch) begin
      next_tbl_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (ring_cells_start) begin
      next_grant_q <= ring_cells_grant;
      next_addr_q  <= ring_cells_addr;
    end
  end

  assign cells_ring_ready = !next_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_addr_q  <= '0;
      issue_left_q  <= '0;
      outstanding_q <= '0;
    end else begin
      if (frame_start) begin
        issue_addr_q <= next_addr_q;
        issue_left_q <= (next_grant_q.err == ERR_NONE)
            ? BEATS_W'(((CELL_COUNT_W + 1)'(next_grant_q.cells) + (CELL_COUNT_W + 1)'(3)) >> 2)
            : '0;
      end else if (issue) begin
        issue_addr_q <= issue_addr_q + AXI_ADDR_W'({burst_beats, {BEAT_BYTES_W{1'b0}}});
        issue_left_q <= issue_left_q - BEATS_W'(burst_beats);
      end else if (read_error_q) begin
        issue_left_q <= '0;
      end
      outstanding_q <= outstanding_q + (issue ? (BUFFER_W + 1)'(burst_beats) : '0)
          - (BUFFER_W + 1)'(beat_arrives);
    end
  end

  mgz_cellin_buffer #(
      .DEPTH(BUFFER_BEATS),
      .WIDTH(AXI_DATA_W)
  ) u_buffer (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (buffer_flush),
      .push      (buffer_push),
      .push_data (r_cells_data),
      .stored    (buffer_stored),
      .room      (buffer_room),
      .head_valid(buffer_head_valid),
      .head_data (buffer_head),
      .pop       (buffer_pop),
      .empty     (buffer_empty)
  );

  // frame sequence; the first cell may leave in the cycle the table is done
  assign cell_last = (count_q == grant_q.cells - CELL_COUNT_W'(1));
  assign streaming = (state_q == CELLS_STREAM) || ((state_q == CELLS_TBL) && !out_lane_tbl_busy
      && (grant_q.err == ERR_NONE));
  assign cell_push = streaming && !read_error_q && buffer_head_valid;
  assign buffer_pop = cell_push && out_lane_push_ready
      && (cell_last || (cell_select_q == CELL_SEL_W'(CELLS_PER_BEAT - 1)));
  assign buffer_flush = (state_q == CELLS_DRAIN) && (outstanding_q == '0);
  assign abort_err = (grant_q.err != ERR_NONE) ? grant_q.err : ERR_CELL_READ;

  // the next frame's header follows the last beat of the current one at once
  assign frame_done = (cell_push && out_lane_push_ready && cell_last)
      || ((state_q == CELLS_ABORT) && out_lane_push_ready);
  assign frame_start = next_valid_q && (next_tbl_q || tbl_prefetch)
      && ((state_q == CELLS_IDLE) || frame_done);

  always_comb begin
    frame_hdr = '{
        reserved: '0,
        stream: grant_q.stream,
        noise_scale: grant_q.noise_scale,
        k_groups: grant_q.k_groups,
        is_short: grant_q.is_short,
        subslot: grant_q.subslot
    };
    lane_out_push = 1'b0;
    lane_out_kind = BEAT_CELL;
    lane_out_last = 1'b0;
    lane_out_payload = BEAT_PAYLOAD_W'(buffer_head[cell_select_q*32+:32]);
    case (state_q)
      CELLS_HDR: begin
        lane_out_push = 1'b1;
        lane_out_kind = BEAT_HDR;
        lane_out_payload = frame_hdr;
      end
      CELLS_TBL, CELLS_STREAM: begin
        lane_out_push = cell_push;
        lane_out_last = cell_last;
      end
      CELLS_ABORT: begin
        lane_out_push = 1'b1;
        lane_out_kind = BEAT_ABORT;
        lane_out_payload = BEAT_PAYLOAD_W'(abort_err);
      end
      default: ;
    endcase
  end

  assign lane_out_tbl_start = tbl_prefetch;
  assign lane_out_tbl_set   = next_grant_q.table_set;
  assign lane_out_tbl_bank  = next_grant_q.table_bank;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q       <= CELLS_IDLE;
      grant_q       <= '0;
      count_q       <= '0;
      cell_select_q <= '0;
      read_error_q  <= 1'b0;
    end else begin
      if (beat_arrives && (r_cells_resp != 2'b00)) begin
        read_error_q <= 1'b1;
      end
      case (state_q)
        CELLS_IDLE: read_error_q <= 1'b0;
        CELLS_HDR: begin
          if (out_lane_push_ready) begin
            state_q <= CELLS_TBL;
          end
        end
        CELLS_TBL: begin
          if (!out_lane_tbl_busy) begin
            if (grant_q.err != ERR_NONE) begin
              state_q <= CELLS_ABORT;
            end else if (read_error_q) begin
              state_q <= CELLS_DRAIN;
            end else if (cell_push && out_lane_push_ready) begin
              count_q       <= count_q + CELL_COUNT_W'(1);
              cell_select_q <= cell_select_q + CELL_SEL_W'(1);
              state_q       <= cell_last ? CELLS_IDLE : CELLS_STREAM;
            end else begin
              state_q <= CELLS_STREAM;
            end
          end
        end
        CELLS_STREAM: begin
          if (read_error_q) begin
            state_q <= CELLS_DRAIN;
          end else if (cell_push && out_lane_push_ready) begin
            count_q       <= count_q + CELL_COUNT_W'(1);
            cell_select_q <= cell_select_q + CELL_SEL_W'(1);
            if (cell_last) begin
              state_q <= CELLS_IDLE;
            end
          end
        end
        CELLS_DRAIN: begin
          if (outstanding_q == '0) begin
            state_q <= CELLS_ABORT;
          end
        end
        CELLS_ABORT: begin
          if (out_lane_push_ready) begin
            state_q <= CELLS_IDLE;
          end
        end
        default:    state_q <= CELLS_IDLE;
      endcase
      if (frame_start) begin
        grant_q       <= next_grant_q;
        count_q       <= '0;
        cell_select_q <= '0;
        read_error_q  <= 1'b0;
        state_q       <= CELLS_HDR;
      end
    end
  end

  assign cells_regs_cell_read_error = beat_arrives && (r_cells_resp != 2'b00) && !read_error_q;
  assign cells_idle = (state_q == CELLS_IDLE) && !next_valid_q && (outstanding_q == '0)
      && buffer_empty;

  always_comb begin
    cells_regs_stream_busy = '0;
    if ((state_q != CELLS_IDLE) && (32'(grant_q.stream) < STREAMS)) begin
      cells_regs_stream_busy[grant_q.stream[SELECT_W-1:0]] = 1'b1;
    end
    if (next_valid_q && (32'(next_grant_q.stream) < STREAMS)) begin
      cells_regs_stream_busy[next_grant_q.stream[SELECT_W-1:0]] = 1'b1;
    end
  end

endmodule
