module mgz_cellin_sat_lane
  import mgz_pkg::*;
  import mgz_cellin_pkg::*;
#(
    parameter int unsigned STREAMS = 8
) (
    input logic clk,
    input logic rst_n,

    // only the gap timeout is read here
    // verilator lint_off UNUSEDSIGNAL
    input mgz_global_cfg_t regs_all_global_cfg,
    // verilator lint_on UNUSEDSIGNAL

    // head of the satellite fifo
    input  logic                  fifo_lane_head_valid,
    input  mgz_cellin_sat_entry_t fifo_lane_head,
    output logic                  lane_fifo_pop,
    input  logic                  fifo_lane_sat_reset,

    // admission
    output logic                sat_admit_req,
    output mgz_cellin_sat_req_t sat_admit_req_data,
    input  logic                admit_sat_done,
    input  mgz_cellin_grant_t   admit_lane_grant,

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

    output mgz_stat_evt_t               lane_regs_evt,
    output logic                        lane_regs_sat_drop,
    output logic                        lane_regs_sat_protocol,
    output logic          [STREAMS-1:0] lane_regs_stream_busy,
    output logic                        lane_idle
);

  typedef enum logic [2:0] {
    HEAD_IDLE,
    HEAD_ADMIT,
    HEAD_HDR,
    HEAD_TBL,
    HEAD_CELLS,
    HEAD_ABORT
  } head_state_e;

  localparam int unsigned SELECT_W = (STREAMS > 1) ? $clog2(STREAMS) : 1;

  head_state_e state_q;
  logic discard_q;
  logic marker_q;
  logic [INDEX_W-1:0] drops_left_q;
  logic last_drop;
  logic reset_hit_q;
  // the outcome and error fields are not needed after the grant
  // verilator lint_off UNUSEDSIGNAL
  mgz_cellin_grant_t grant_q;
  // verilator lint_on UNUSEDSIGNAL
  logic [CELL_COUNT_W-1:0] count_q;
  mgz_drop_e cause_q;
  logic discard_after_q;
  logic [23:0] gap_q;
  logic [23:0] gap_timeout_q;

  mgz_cellin_sat_entry_t head;
  logic head_start;
  logic [STREAM_W-1:0] head_stream;
  logic gap_expired;
  logic cell_last;
  mgz_frame_hdr_t frame_hdr;
  mgz_cellin_sat_req_t head_request;
  mgz_cellin_sat_req_t request_q;

  assign head = fifo_lane_head;
  assign head_start = head.tuser[0];
  assign head_stream = head.tuser[SAT_TUSER_W-1:8];
  assign cell_last = (count_q == grant_q.cells - CELL_COUNT_W'(1));

  // a marker of lost frame starts asks for one drop per start; a count of 0
  // stands for 2**INDEX_W
  assign last_drop = (drops_left_q == INDEX_W'(1));

  // gap timeout, counted while a frame waits for its next cell; the limit is
  // registered here, so a new value applies a cycle after the register write
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap_timeout_q <= '0;
    end else begin
      gap_timeout_q <= regs_all_global_cfg.sat_gap_timeout;
    end
  end

  assign gap_expired = (gap_timeout_q != '0) && (gap_q >= gap_timeout_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap_q <= '0;
    end else if ((state_q == HEAD_CELLS) && !fifo_lane_head_valid && !gap_expired) begin
      gap_q <= gap_q + 24'd1;
    end else if (state_q != HEAD_CELLS || fifo_lane_head_valid) begin
      gap_q <= '0;
    end
  end

  // admission request for the entry at the head, kept because a satellite
  // reset can empty the fifo before the request is served
  always_comb begin
    head_request = '{
        drop_only: head.marker,
        cause: DROP_OVERFLOW,
        modcod: head.tuser[7:1],
        stream: head_stream
    };
  end

  always_ff @(posedge clk) begin
    if (state_q == HEAD_IDLE) begin
      request_q <= head_request;
    end
  end

  assign sat_admit_req = (state_q == HEAD_ADMIT);
  assign sat_admit_req_data = request_q;

  always_comb begin
    frame_hdr = '{
        reserved: '0,
        stream: grant_q.stream,
        noise_scale: grant_q.noise_scale,
        k_groups: grant_q.k_groups,
        is_short: grant_q.is_short,
        subslot: grant_q.subslot
    };
  end

  // beats
  always_comb begin
    lane_out_push = 1'b0;
    lane_out_kind = BEAT_CELL;
    lane_out_last = 1'b0;
    lane_out_payload = BEAT_PAYLOAD_W'(head.tdata);
    lane_fifo_pop = 1'b0;
    case (state_q)
      HEAD_IDLE: begin
        if (!fifo_lane_sat_reset && fifo_lane_head_valid && !head.marker && !head_start) begin
          lane_fifo_pop = 1'b1;
        end else if (!fifo_lane_sat_reset && fifo_lane_head_valid && head.marker
                     && !head.tuser[0]) begin
          lane_fifo_pop = 1'b1;
        end
      end
      HEAD_ADMIT: begin
        if (admit_sat_done && !reset_hit_q && ((marker_q && last_drop)
            || (!marker_q && (admit_lane_grant.outcome != ADMIT_GRANTED)))) begin
          lane_fifo_pop = 1'b1;
        end
      end
      HEAD_HDR: begin
        lane_out_push = 1'b1;
        lane_out_kind = BEAT_HDR;
        lane_out_payload = frame_hdr;
      end
      HEAD_CELLS: begin
        if (!fifo_lane_sat_reset && !gap_expired && fifo_lane_head_valid && !head.marker
            && !(head_start && (count_q != '0))) begin
          lane_out_push = 1'b1;
          lane_out_last = cell_last;
          lane_fifo_pop = out_lane_push_ready;
        end
      end
      HEAD_ABORT: begin
        lane_out_push = 1'b1;
        lane_out_kind = BEAT_ABORT;
        lane_out_payload = BEAT_PAYLOAD_W'(ERR_NONE);
      end
      default: ;
    endcase
  end

  assign lane_out_tbl_start = (state_q == HEAD_HDR) && out_lane_push_ready;
  assign lane_out_tbl_set   = grant_q.table_set;
  assign lane_out_tbl_bank  = grant_q.table_bank;

  // frame assembly
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q         <= HEAD_IDLE;
      discard_q       <= 1'b0;
      marker_q        <= 1'b0;
      drops_left_q    <= '0;
      reset_hit_q     <= 1'b0;
      grant_q         <= '0;
      count_q         <= '0;
      cause_q         <= DROP_NO_SLOT;
      discard_after_q <= 1'b0;
    end else begin
      if (fifo_lane_sat_reset && (state_q != HEAD_IDLE)) begin
        reset_hit_q <= 1'b1;
      end
      case (state_q)
        HEAD_IDLE: begin
          reset_hit_q <= 1'b0;
          if (fifo_lane_sat_reset) begin
            discard_q <= 1'b1;
          end else if (fifo_lane_head_valid) begin
            if (head.marker) begin
              if (head.tuser[0]) begin
                marker_q     <= 1'b1;
                drops_left_q <= head.tdata[INDEX_W-1:0];
                state_q      <= HEAD_ADMIT;
              end
            end else if (head_start) begin
              marker_q <= 1'b0;
              state_q  <= HEAD_ADMIT;
            end
          end
        end
        HEAD_ADMIT: begin
          if (admit_sat_done) begin
            grant_q <= admit_lane_grant;
            count_q <= '0;
            drops_left_q <= drops_left_q - INDEX_W'(1);
            if (!marker_q && (admit_lane_grant.outcome == ADMIT_GRANTED)) begin
              state_q <= HEAD_HDR;
            end else if (marker_q && !last_drop && !reset_hit_q) begin
              state_q <= HEAD_ADMIT;
            end else begin
              discard_q <= 1'b1;
              state_q   <= HEAD_IDLE;
            end
          end
        end
        HEAD_HDR: begin
          if (out_lane_push_ready) begin
            state_q <= HEAD_TBL;
          end
        end
        HEAD_TBL: begin
          if (!out_lane_tbl_busy) begin
            if (reset_hit_q || fifo_lane_sat_reset) begin
              cause_q         <= DROP_SAT_RESET;
              discard_after_q <= 1'b1;
              state_q         <= HEAD_ABORT;
            end else begin
              state_q <= HEAD_CELLS;
            end
          end
        end
        HEAD_CELLS: begin
          if (fifo_lane_sat_reset || reset_hit_q) begin
            cause_q         <= DROP_SAT_RESET;
            discard_after_q <= 1'b1;
            state_q         <= HEAD_ABORT;
          end else if (gap_expired) begin
            cause_q         <= DROP_GAP;
            discard_after_q <= 1'b1;
            state_q         <= HEAD_ABORT;
          end else if (fifo_lane_head_valid) begin
            if (head.marker) begin
              cause_q         <= DROP_OVERFLOW;
              discard_after_q <= 1'b1;
              state_q         <= HEAD_ABORT;
            end else if (head_start && (count_q != '0)) begin
              cause_q         <= DROP_EARLY_START;
              discard_after_q <= 1'b0;
              state_q         <= HEAD_ABORT;
            end else if (out_lane_push_ready) begin
              count_q <= count_q + CELL_COUNT_W'(1);
              if (cell_last) begin
                discard_q <= 1'b0;
                state_q   <= HEAD_IDLE;
              end
            end
          end
        end
        HEAD_ABORT: begin
          if (out_lane_push_ready) begin
            discard_q <= discard_after_q;
            state_q   <= HEAD_IDLE;
          end
        end
        default: state_q <= HEAD_IDLE;
      endcase
    end
  end

  // drops in assembly, counted when the abort is sent
  always_comb begin
    lane_regs_evt = '0;
    lane_regs_sat_drop = 1'b0;
    if ((state_q == HEAD_ABORT) && out_lane_push_ready) begin
      lane_regs_evt = '{
          valid: 1'b1,
          kind: EVT_DROP,
          stream: grant_q.stream,
          cause: cause_q,
          amount: ITER_W'(1)
      };
      lane_regs_sat_drop = 1'b1;
    end
  end

  // a cell outside any frame
  assign lane_regs_sat_protocol = (state_q == HEAD_IDLE) && !fifo_lane_sat_reset
      && fifo_lane_head_valid && !head.marker && !head_start && !discard_q;

  always_comb begin
    lane_regs_stream_busy = '0;
    if ((state_q != HEAD_IDLE) && (state_q != HEAD_ADMIT) && (32'(grant_q.stream) < STREAMS)) begin
      lane_regs_stream_busy[grant_q.stream[SELECT_W-1:0]] = 1'b1;
    end
  end

  assign lane_idle = (state_q == HEAD_IDLE);

endmodule
