module mgz_out
  import mgz_pkg::*;
#(
    parameter int unsigned STREAMS = 8
) (
    input logic clk,
    input logic rst_n,
    output logic [AXI_ID_W-1:0] m_axi_awid,
    output logic [AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [7:0] m_axi_awlen,
    output logic [2:0] m_axi_awsize,
    output logic [1:0] m_axi_awburst,
    output logic [3:0] m_axi_awcache,
    output logic [2:0] m_axi_awprot,
    output logic m_axi_awvalid,
    input logic m_axi_awready,
    output logic [AXI_DATA_W-1:0] m_axi_wdata,
    output logic [AXI_DATA_W/8-1:0] m_axi_wstrb,
    output logic m_axi_wlast,
    output logic m_axi_wvalid,
    input logic m_axi_wready,
    // verilator lint_off UNUSEDSIGNAL
    // writes use one ID, so responses arrive in order and the ID is not needed
    input logic [AXI_ID_W-1:0] m_axi_bid,
    // verilator lint_on UNUSEDSIGNAL
    input logic [1:0] m_axi_bresp,
    input logic m_axi_bvalid,
    output logic m_axi_bready,
    // verilator lint_off UNUSEDSIGNAL
    // only the output ring fields of the stream contexts are used here
    input mgz_global_cfg_t regs_all_global_cfg,
    input mgz_stream_cfg_t [STREAMS-1:0] regs_all_stream_cfg,
    // verilator lint_on UNUSEDSIGNAL
    input logic [STREAMS-1:0] pool_out_head_valid,
    input mgz_done_t pool_out_head,
    output logic out_pool_pop_valid,
    output logic [STREAM_W-1:0] out_pool_pop_stream,
    output logic out_pool_free_valid,
    output logic [SUBSLOT_W-1:0] out_pool_free_subslot,
    output logic out_bch_req_valid,
    output mgz_correct_req_t out_bch_req,
    input logic bch_out_req_ready,
    input logic bch_out_valid,
    input logic [CIRC_SIZE-1:0] bch_out_data,
    input logic bch_out_last,
    output logic out_bch_ready,
    output logic [STREAMS-1:0][INDEX_W-1:0] out_regs_wr_index,
    output logic [STREAMS-1:0] out_regs_complete,
    output mgz_stat_evt_t out_regs_evt,
    output mgz_err_t out_regs_err,
    output logic out_regs_idle
);

  localparam int unsigned BURST_BEATS = 16;
  localparam int unsigned BEAT_BYTES = AXI_DATA_W / 8;
  localparam int unsigned BEAT_COUNT_W = 10;
  localparam int unsigned PAYLOAD_W = 17;
  localparam int unsigned BURSTS_W = 6;
  localparam int unsigned RECORD_SHIFT = $clog2(RECORD_BYTES);
  localparam int unsigned TRACK_DEPTH = 4;
  localparam int unsigned TRACK_PTR_W = $clog2(TRACK_DEPTH);
  localparam int unsigned STREAM_IDX_W = (STREAMS > 1) ? $clog2(STREAMS) : 1;

  typedef enum logic [1:0] {
    REC_IDLE,
    REC_LOAD,
    REC_RUN
  } record_state_e;

  typedef enum logic [1:0] {
    DONE_COMPLETE,
    DONE_LOST,
    DONE_FRAME_ERROR
  } done_phase_e;

  typedef struct packed {
    logic [STREAM_W-1:0] stream;
    logic [SUBSLOT_W-1:0] subslot;
    logic [BURSTS_W-1:0] bursts;
    logic lost;
    logic frame_error;
  } track_t;

  // ring state per stream
  logic [STREAMS-1:0][INDEX_W-1:0] issue_index_q;
  logic [STREAMS-1:0][INDEX_W-1:0] write_index_q;
  logic [STREAMS-1:0][INDEX_W-1:0] issue_next;
  logic [STREAMS-1:0][INDEX_W-1:0] write_next;
  logic [STREAMS-1:0] ring_full;
  logic [STREAMS-1:0] eligible;

  // selection
  logic [STREAM_IDX_W-1:0] last_stream_q;
  logic [STREAM_IDX_W-1:0] pick_stream;
  logic pick_found;
  logic [STREAMS-1:0] eligible_above;
  logic [STREAM_IDX_W-1:0] pick_above;
  logic [STREAM_IDX_W-1:0] pick_first;
  logic [STREAM_IDX_W-1:0] pick_stream_q;
  logic pick_found_q;
  logic start_p0;

  // record being written
  record_state_e record_state_q;
  mgz_done_t record_q;
  logic [AXI_ADDR_W-1:0] record_base_q;
  logic [INDEX_W-1:0] record_index_q;
  logic record_error;
  logic [PAYLOAD_W-1:0] record_payload_bits;
  logic [BEAT_COUNT_W-1:0] record_beats;
  logic [AXI_DATA_W-1:0] record_status;
  mgz_status_t record_word_status;
  logic load_p1;
  logic pack_busy;
  logic bch_req_valid_q;

  // write addresses
  logic aw_valid_q;
  logic [AXI_ADDR_W-1:0] aw_addr_q;
  logic [7:0] aw_len_q;
  logic [BEAT_COUNT_W-1:0] aw_left_q;
  logic [BEAT_COUNT_W-1:0] aw_left_next;
  logic aw_fire;

  // records waiting for write responses
  track_t [TRACK_DEPTH-1:0] track_q;
  logic [TRACK_PTR_W-1:0] track_wr_q;
  logic [TRACK_PTR_W-1:0] track_rd_q;
  logic [TRACK_PTR_W:0] track_count_q;
  track_t track_head;
  logic track_push;
  logic track_pop;
  logic b_fire;
  logic done_active;
  done_phase_e done_phase_q;
  logic [STREAM_IDX_W-1:0] done_stream;

  function automatic logic [INDEX_W-1:0] ring_next(input logic [INDEX_W-1:0] index,
                                                   input logic [INDEX_W-1:0] size);
    return (index + 1'b1 == size) ? '0 : index + 1'b1;
  endfunction

  // streams with a frame and room in their ring
  always_comb begin
    for (int t = 0; t < STREAMS; t++) begin
      issue_next[t] = ring_next(issue_index_q[t], regs_all_stream_cfg[t].out_ring_size);
      write_next[t] = ring_next(write_index_q[t], regs_all_stream_cfg[t].out_ring_size);
      ring_full[t] = regs_all_stream_cfg[t].out_ring_size == '0 ||
          issue_next[t] == regs_all_stream_cfg[t].out_rd_index;
    end
  end

  // Ring room is registered, a cycle late, and the pick is registered after
  // it. A pick leaves the idle record state for at least three cycles, so no
  // pick sees the stale room of the stream picked before it.
  logic [STREAMS-1:0] ring_full_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_full_q <= '1;
    end else begin
      ring_full_q <= ring_full;
    end
  end

  always_comb begin
    for (int t = 0; t < STREAMS; t++) begin
      eligible[t] = pool_out_head_valid[t] && !ring_full_q[t];
    end
  end

  // Round robin from the stream after the last one served, as two priority
  // encoders side by side. A loop over the rotated candidates synthesized
  // into a chain of some 40 gates in the whole build.
  always_comb begin
    for (int t = 0; t < STREAMS; t++) begin
      eligible_above[t] = eligible[t] && STREAM_IDX_W'(t) > last_stream_q;
    end
    pick_above = '0;
    pick_first = '0;
    for (int t = STREAMS - 1; t >= 0; t--) begin
      if (eligible_above[t]) begin
        pick_above = STREAM_IDX_W'(t);
      end
      if (eligible[t]) begin
        pick_first = STREAM_IDX_W'(t);
      end
    end
    pick_found  = |eligible;
    pick_stream = |eligible_above ? pick_above : pick_first;
  end

  // The pick is made a cycle ahead, so that the pop and the done-list head
  // read start from flops and the round robin stays out of the loop through
  // the pool. A stream found ready stays ready until this unit pops it, since
  // its ring room only grows while the record state is idle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_found_q  <= 1'b0;
      pick_stream_q <= '0;
    end else begin
      pick_found_q  <= pick_found;
      pick_stream_q <= pick_stream;
    end
  end

  assign start_p0 = record_state_q == REC_IDLE && pick_found_q && 32'(track_count_q) < TRACK_DEPTH;
  assign out_pool_pop_valid = start_p0;
  assign out_pool_pop_stream = STREAM_W'(pick_stream_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_stream_q <= '0;
      issue_index_q <= '0;
    end else if (start_p0) begin
      last_stream_q <= pick_stream_q;
      issue_index_q[pick_stream_q] <= issue_next[pick_stream_q];
    end
  end

  always_ff @(posedge clk) begin
    if (start_p0) begin
      record_q <= pool_out_head;
      record_base_q <= regs_all_stream_cfg[pick_stream_q].out_ring_base;
      record_index_q <= issue_index_q[pick_stream_q];
    end
  end

  // record layout: status beat, then the payload
  assign record_error = record_q.status.err != ERR_NONE;

  always_comb begin
    if (record_error) begin
      record_payload_bits = '0;
    end else if (record_q.frame.bypass) begin
      record_payload_bits = record_q.frame.is_short ? PAYLOAD_W'(N_SHORT) : PAYLOAD_W'(N_NORMAL);
    end else begin
      record_payload_bits = PAYLOAD_W'(record_q.frame.code.k_bch);
    end
    record_beats = BEAT_COUNT_W'(1 + ((32'(record_payload_bits) + AXI_DATA_W - 1) >> 7));
  end

  always_comb begin
    record_word_status = record_q.status;
    if (record_error || record_q.frame.bypass) begin
      record_word_status.stop = STOP_NONE;
      record_word_status.bch_corrections = '0;
      record_word_status.bch_fail = 1'b0;
    end
    if (record_q.frame.bypass) begin
      record_word_status.iterations = '0;
    end
    record_status = '0;
    record_status[15:0] = record_q.frame.index;
    record_status[18:16] = record_q.frame.stream;
    record_status[19] = record_q.frame.is_short;
    record_status[26:20] = record_q.frame.modcod;
    record_status[27] = record_q.frame.bypass;
    record_status[28] = record_q.frame.lane;
    record_status[39:32] = record_word_status.iterations;
    record_status[41:40] = record_word_status.stop;
    record_status[45:42] = record_word_status.bch_corrections;
    record_status[46] = record_word_status.bch_fail;
    record_status[51:48] = record_word_status.err;
    record_status[64+:PAYLOAD_W] = record_payload_bits;
  end

  // record sequence
  assign load_p1 = record_state_q == REC_LOAD;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_state_q  <= REC_IDLE;
      bch_req_valid_q <= 1'b0;
    end else begin
      case (record_state_q)
        REC_IDLE: begin
          if (start_p0) begin
            record_state_q <= REC_LOAD;
          end
        end
        REC_LOAD: begin
          record_state_q  <= REC_RUN;
          bch_req_valid_q <= record_payload_bits != '0;
        end
        default: begin
          if (bch_req_valid_q && bch_out_req_ready) begin
            bch_req_valid_q <= 1'b0;
          end
          if (!aw_valid_q && !pack_busy && !bch_req_valid_q) begin
            record_state_q <= REC_IDLE;
          end
        end
      endcase
    end
  end

  assign out_bch_req_valid = bch_req_valid_q;
  assign out_bch_req.subslot = record_q.subslot;
  assign out_bch_req.frame = record_q.frame;

  // write address bursts of up to 16 beats, which never cross 4 KB in an 8 KB record
  assign aw_fire = m_axi_awvalid && m_axi_awready;
  assign aw_left_next = aw_left_q - BEAT_COUNT_W'(aw_len_q) - 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_valid_q <= 1'b0;
      aw_left_q  <= '0;
      aw_len_q   <= '0;
    end else if (load_p1) begin
      aw_valid_q <= 1'b1;
      aw_left_q  <= record_beats;
      aw_len_q   <= 32'(record_beats) > BURST_BEATS ? 8'(BURST_BEATS - 1) : 8'(record_beats - 1'b1);
    end else if (aw_fire) begin
      aw_left_q  <= aw_left_next;
      aw_valid_q <= aw_left_next != '0;
      aw_len_q   <= 32'(aw_left_next) > BURST_BEATS ? 8'(BURST_BEATS - 1) : 8'(aw_left_next - 1'b1);
    end
  end

  always_ff @(posedge clk) begin
    // record address, added a cycle after the pick for timing
    if (load_p1) begin
      aw_addr_q <= record_base_q + (AXI_ADDR_W'(record_index_q) << RECORD_SHIFT);
    end else if (aw_fire) begin
      aw_addr_q <= aw_addr_q + AXI_ADDR_W'(BURST_BEATS * BEAT_BYTES);
    end
  end

  assign m_axi_awid = '0;
  assign m_axi_awaddr = aw_addr_q;
  assign m_axi_awlen = aw_len_q;
  assign m_axi_awsize = 3'($clog2(BEAT_BYTES));
  assign m_axi_awburst = 2'b01;
  assign m_axi_awcache = 4'b0011;
  assign m_axi_awprot = 3'b000;
  assign m_axi_awvalid = aw_valid_q;

  // write data
  mgz_out_pack #(
      .BURST_BEATS (BURST_BEATS),
      .BEAT_COUNT_W(BEAT_COUNT_W),
      .PAYLOAD_W   (PAYLOAD_W)
  ) u_pack (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .ctrl_pack_start_p1       (load_p1),
      .ctrl_pack_status_p1      (record_status),
      .ctrl_pack_payload_bits_p1(record_payload_bits),
      .ctrl_pack_beats_p1       (record_beats),
      .pack_ctrl_busy           (pack_busy),
      .bch_out_valid            (bch_out_valid),
      .bch_out_data             (bch_out_data),
      .bch_out_last             (bch_out_last),
      .out_bch_ready            (out_bch_ready),
      .m_axi_wdata              (m_axi_wdata),
      .m_axi_wstrb              (m_axi_wstrb),
      .m_axi_wlast              (m_axi_wlast),
      .m_axi_wvalid             (m_axi_wvalid),
      .m_axi_wready             (m_axi_wready)
  );

  // records in flight, completed in order of their last write response
  assign track_push = load_p1;
  assign track_head = track_q[track_rd_q];
  assign done_active = track_count_q != '0 && track_head.bursts == '0;
  assign m_axi_bready = track_count_q != '0 && track_head.bursts != '0;
  assign b_fire = m_axi_bvalid && m_axi_bready;
  assign done_stream = STREAM_IDX_W'(track_head.stream);

  always_comb begin
    track_pop = 1'b0;
    if (done_active) begin
      case (done_phase_q)
        DONE_COMPLETE: track_pop = !track_head.lost && !track_head.frame_error;
        DONE_LOST: track_pop = !track_head.frame_error;
        default: track_pop = 1'b1;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_wr_q <= '0;
      track_rd_q <= '0;
      track_count_q <= '0;
      done_phase_q <= DONE_COMPLETE;
      write_index_q <= '0;
    end else begin
      if (track_push) begin
        track_wr_q <= track_wr_q + 1'b1;
      end
      if (track_pop) begin
        track_rd_q <= track_rd_q + 1'b1;
      end
      if (track_push != track_pop) begin
        track_count_q <= track_push ? track_count_q + 1'b1 : track_count_q - 1'b1;
      end
      if (done_active) begin
        case (done_phase_q)
          DONE_COMPLETE: begin
            write_index_q[done_stream] <= write_next[done_stream];
            if (track_head.lost) begin
              done_phase_q <= DONE_LOST;
            end else if (track_head.frame_error) begin
              done_phase_q <= DONE_FRAME_ERROR;
            end
          end
          DONE_LOST: begin
            done_phase_q <= track_head.frame_error ? DONE_FRAME_ERROR : DONE_COMPLETE;
          end
          default: begin
            done_phase_q <= DONE_COMPLETE;
          end
        endcase
      end
    end
  end

  always_ff @(posedge clk) begin
    if (track_push) begin
      track_q[track_wr_q] <= '{
          stream: record_q.frame.stream,
          subslot: record_q.subslot,
          bursts: BURSTS_W'((32'(record_beats) + BURST_BEATS - 1) >> $clog2(BURST_BEATS)),
          lost: 1'b0,
          frame_error: record_error
      };
    end
    if (b_fire) begin
      track_q[track_rd_q].bursts <= track_head.bursts - 1'b1;
      if (m_axi_bresp != 2'b00) begin
        track_q[track_rd_q].lost <= 1'b1;
      end
    end
  end

  // completion: index, event, slot free, then the extra events one a cycle
  always_comb begin
    out_regs_complete = '0;
    out_pool_free_valid = 1'b0;
    out_pool_free_subslot = track_head.subslot;
    out_regs_err = '0;
    out_regs_evt = '0;
    out_regs_evt.stream = track_head.stream;
    out_regs_evt.cause = DROP_NO_SLOT;
    out_regs_evt.amount = ITER_W'(1);
    if (done_active) begin
      out_regs_evt.valid = 1'b1;
      case (done_phase_q)
        DONE_COMPLETE: begin
          out_regs_complete[done_stream] = 1'b1;
          out_pool_free_valid = 1'b1;
          out_regs_err.record_write = track_head.lost;
          out_regs_evt.kind = EVT_FRAME_OUT;
        end
        DONE_LOST: out_regs_evt.kind = EVT_RECORD_LOST;
        default:   out_regs_evt.kind = EVT_FRAME_ERROR;
      endcase
    end
  end

  assign out_regs_wr_index = write_index_q;
  assign out_regs_idle = record_state_q == REC_IDLE && track_count_q == '0;

endmodule
