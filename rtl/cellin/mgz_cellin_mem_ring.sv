module mgz_cellin_mem_ring
  import mgz_pkg::*;
  import mgz_cellin_pkg::*;
#(
    parameter int unsigned STREAMS = 8
) (
    input logic clk,
    input logic rst_n,

    // only some fields of the configuration and descriptor are read here
    // verilator lint_off UNUSEDSIGNAL
    input mgz_global_cfg_t               regs_all_global_cfg,
    input mgz_stream_cfg_t [STREAMS-1:0] regs_all_stream_cfg,
    // verilator lint_on UNUSEDSIGNAL
    input logic            [STREAMS-1:0] pool_ring_stream_room,

    // descriptor reads, arid 0
    output logic                  ring_ar_req,
    output logic [AXI_ADDR_W-1:0] ring_ar_addr,
    input  logic                  ar_ring_grant,
    input  logic                  r_ring_valid,
    // reserved descriptor words are not read
    // verilator lint_off UNUSEDSIGNAL
    input  logic [AXI_DATA_W-1:0] r_ring_data,
    // verilator lint_on UNUSEDSIGNAL
    input  logic [           1:0] r_ring_resp,
    input  logic                  r_ring_last,

    // admission
    output logic                mem_admit_req,
    output mgz_cellin_mem_req_t mem_admit_req_data,
    input  logic                admit_mem_done,
    input  mgz_cellin_grant_t   admit_lane_grant,

    // hand-over to the cell reader
    input  logic                               cells_ring_ready,
    output logic                               ring_cells_start,
    output mgz_cellin_grant_t                  ring_cells_grant,
    output logic              [AXI_ADDR_W-1:0] ring_cells_addr,

    output logic [STREAMS-1:0][INDEX_W-1:0] ring_regs_desc_rd_index,
    output logic [STREAMS-1:0]              ring_regs_ring_error,
    output logic                            ring_regs_desc_read_error,
    output logic [STREAMS-1:0]              ring_regs_stream_busy,
    output logic                            ring_idle
);

  localparam int unsigned DESC_BYTES_W = 5;
  localparam int unsigned BEAT_BYTES_W = 4;

  typedef enum logic [2:0] {
    RING_SELECT,
    RING_ADDRESS,
    RING_OFFSET,
    RING_ISSUE,
    RING_DATA,
    RING_ADMIT,
    RING_REQUEST
  } ring_state_e;

  localparam int unsigned SELECT_W = (STREAMS > 1) ? $clog2(STREAMS) : 1;

  ring_state_e state_q;
  logic [STREAM_W-1:0] stream_q;
  logic [STREAM_W-1:0] last_served_q;
  logic [INDEX_W-1:0] rd_index_q[STREAMS];
  logic [STREAMS-1:0] ring_error_q;
  logic beat_q;
  logic read_error_q;
  logic abandon_q;
  logic [AXI_ADDR_W-1:0] cell_addr_q;
  logic [AXI_ADDR_W-1:0] desc_addr_q;
  logic [AXI_ADDR_W-1:0] desc_base_q;
  logic [INDEX_W-1:0] desc_index_q;
  mgz_cellin_mem_req_t request_q;

  logic [STREAMS-1:0] eligible;
  logic [STREAMS-1:0] flush;
  logic any_eligible;
  logic [STREAM_W-1:0] chosen;
  logic [SELECT_W-1:0] select;
  // only a few fields of the stream are checked
  // verilator lint_off UNUSEDSIGNAL
  mgz_stream_cfg_t cfg;
  // verilator lint_on UNUSEDSIGNAL
  logic still_eligible;
  logic [INDEX_W-1:0] rd_next;

  always_comb begin
    for (int unsigned s = 0; s < STREAMS; s++) begin
      flush[s] = regs_all_stream_cfg[s].flush;
      eligible[s] = regs_all_global_cfg.enable && regs_all_stream_cfg[s].enable
          && (regs_all_stream_cfg[s].source == LANE_MEM) && !regs_all_stream_cfg[s].pause
          && !flush[s] && !ring_error_q[s] && (regs_all_stream_cfg[s].desc_ring_size != '0)
          && (rd_index_q[s] != regs_all_stream_cfg[s].desc_wr_index) && pool_ring_stream_room[s];
    end
  end

  // round robin, starting after the stream served last
  always_comb begin
    any_eligible = 1'b0;
    chosen = '0;
    for (int unsigned step = STREAMS; step >= 1; step--) begin
      logic [STREAM_W:0] candidate;
      candidate = (STREAM_W + 1)'(last_served_q) + (STREAM_W + 1)'(step);
      if (candidate >= (STREAM_W + 1)'(STREAMS)) begin
        candidate = candidate - (STREAM_W + 1)'(STREAMS);
      end
      if (eligible[candidate[SELECT_W-1:0]]) begin
        any_eligible = 1'b1;
        chosen = candidate[STREAM_W-1:0];
      end
    end
  end

  assign select = stream_q[SELECT_W-1:0];
  assign cfg = regs_all_stream_cfg[select];
  assign still_eligible = regs_all_global_cfg.enable && cfg.enable && (cfg.source == LANE_MEM)
      && !cfg.pause && !flush[select] && !abandon_q;
  assign rd_next = (rd_index_q[select] + INDEX_W'(1) == cfg.desc_ring_size)
      ? '0 : rd_index_q[select] + INDEX_W'(1);

  // descriptor address: the ring base and read index are registered first and
  // added in the next cycle, before the read is issued
  assign ring_ar_req = (state_q == RING_ISSUE);
  assign ring_ar_addr = desc_addr_q;

  always_ff @(posedge clk) begin
    if (state_q == RING_ADDRESS) begin
      desc_base_q  <= cfg.desc_ring_base;
      desc_index_q <= rd_index_q[select];
    end
    if (state_q == RING_OFFSET) begin
      desc_addr_q <= desc_base_q + {
        {(AXI_ADDR_W - INDEX_W - DESC_BYTES_W) {1'b0}}, desc_index_q, {DESC_BYTES_W{1'b0}}
      };
    end
  end

  assign mem_admit_req = (state_q == RING_REQUEST);
  assign mem_admit_req_data = request_q;

  // descriptor fetch and admission
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q       <= RING_SELECT;
      stream_q      <= '0;
      last_served_q <= STREAM_W'(STREAMS - 1);
      beat_q        <= 1'b0;
      read_error_q  <= 1'b0;
      abandon_q     <= 1'b0;
      request_q     <= '0;
      cell_addr_q   <= '0;
    end else begin
      if (flush[select]) begin
        abandon_q <= 1'b1;
      end
      case (state_q)
        RING_SELECT: begin
          beat_q       <= 1'b0;
          read_error_q <= 1'b0;
          abandon_q    <= 1'b0;
          if (any_eligible) begin
            stream_q <= chosen;
            state_q  <= RING_ADDRESS;
          end
        end
        RING_ADDRESS: state_q <= RING_OFFSET;
        RING_OFFSET:  state_q <= RING_ISSUE;
        RING_ISSUE: begin
          if (ar_ring_grant) begin
            state_q <= RING_DATA;
          end
        end
        RING_DATA: begin
          if (r_ring_valid) begin
            beat_q <= 1'b1;
            if (r_ring_resp != 2'b00) begin
              read_error_q <= 1'b1;
            end
            if (!beat_q) begin
              cell_addr_q <= {
                r_ring_data[32+:8], r_ring_data[31:BEAT_BYTES_W], {BEAT_BYTES_W{1'b0}}
              };
              request_q.cells <= r_ring_data[64+:CELL_COUNT_W];
              request_q.code_slot <= r_ring_data[96+:CODE_W];
              request_q.table_set <= r_ring_data[104+:TSET_W];
              request_q.modcod <= r_ring_data[112+:MODCOD_W];
            end else begin
              request_q.noise_scale <= r_ring_data[0+:NOISE_W];
            end
            request_q.stream <= stream_q;
            if (r_ring_last) begin
              if (read_error_q || (r_ring_resp != 2'b00) || !beat_q) begin
                state_q <= RING_SELECT;
              end else begin
                state_q <= RING_ADMIT;
              end
            end
          end
        end
        RING_ADMIT: begin
          if (!still_eligible) begin
            state_q <= RING_SELECT;
          end else if (cells_ring_ready) begin
            state_q <= RING_REQUEST;
          end
        end
        RING_REQUEST: begin
          if (admit_mem_done) begin
            case (admit_lane_grant.outcome)
              ADMIT_GRANTED: begin
                last_served_q <= stream_q;
                state_q       <= RING_SELECT;
              end
              ADMIT_RETRY: state_q <= RING_ADMIT;
              default: state_q <= RING_SELECT;
            endcase
          end
        end
        default:      state_q <= RING_SELECT;
      endcase
    end
  end

  // a descriptor read error or a short burst stops the ring
  assign ring_regs_desc_read_error = (state_q == RING_DATA) && r_ring_valid && r_ring_last
      && (read_error_q || (r_ring_resp != 2'b00) || !beat_q);

  // read indices, a flush jumps to the write index and restarts a stopped ring
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned s = 0; s < STREAMS; s++) begin
        rd_index_q[s] <= '0;
      end
      ring_error_q <= '0;
    end else begin
      for (int unsigned s = 0; s < STREAMS; s++) begin
        if (flush[s]) begin
          rd_index_q[s]   <= regs_all_stream_cfg[s].desc_wr_index;
          ring_error_q[s] <= 1'b0;
        end else if ((SELECT_W'(s) == select) && (state_q == RING_REQUEST) && admit_mem_done
                     && (admit_lane_grant.outcome == ADMIT_GRANTED)) begin
          rd_index_q[s] <= rd_next;
        end else if ((SELECT_W'(s) == select) && ring_regs_desc_read_error) begin
          ring_error_q[s] <= 1'b1;
        end
      end
    end
  end

  assign ring_cells_start = (state_q == RING_REQUEST) && admit_mem_done
      && (admit_lane_grant.outcome == ADMIT_GRANTED);
  assign ring_cells_grant = admit_lane_grant;
  assign ring_cells_addr = cell_addr_q;

  always_comb begin
    for (int unsigned s = 0; s < STREAMS; s++) begin
      ring_regs_desc_rd_index[s] = rd_index_q[s];
    end
    ring_regs_stream_busy = '0;
    if (state_q != RING_SELECT) begin
      ring_regs_stream_busy[select] = 1'b1;
    end
  end

  assign ring_regs_ring_error = ring_error_q;
  assign ring_idle = (state_q == RING_SELECT);

endmodule
