module mgz_regs_stream
  import mgz_pkg::*;
  import mgz_regs_pkg::*;
#(
    parameter int unsigned STREAM = 0,
    parameter int unsigned SLOTS  = 6
) (
    input logic clk,
    input logic rst_n,

    // register access
    input  logic [OFFSET_W-1:0] regs_stream_offset,
    input  logic [        31:0] regs_stream_wdata,
    input  logic                regs_stream_decode,
    input  logic                regs_stream_write,
    output logic [        31:0] stream_regs_rdata,

    // context
    output mgz_stream_cfg_t stream_all_cfg,

    // unit status
    input logic [INDEX_W-1:0] cellin_regs_desc_rd_index,
    input logic [INDEX_W-1:0] cellin_regs_next_index,
    input logic               cellin_regs_ring_error,
    input logic               unit_regs_busy,
    input logic [INDEX_W-1:0] out_regs_wr_index,
    input logic               out_regs_complete,

    // statistics events, decoded and registered once by the caller
    input mgz_stat_hit_t [EVT_SOURCES-1:0] unit_regs_hit,

    output logic stream_irq
);

  // context registers
  logic enable_q;
  mgz_lane_e source_q;
  logic bypass_q;
  logic pause_q;
  logic flush_q;
  logic [31:5] desc_base_lo_q;
  logic [7:0] desc_base_hi_q;
  logic [INDEX_W-1:0] desc_size_q;
  logic [INDEX_W-1:0] desc_wr_q;
  logic [31:12] out_base_lo_q;
  logic [7:0] out_base_hi_q;
  logic [INDEX_W-1:0] out_size_q;
  logic [INDEX_W-1:0] out_rd_q;
  logic [NOISE_W-1:0] noise_scale_q;
  logic [ITER_W-1:0] iter_cap_q;
  logic [ITER_W-1:0] iter_budget_q;
  logic [QUOTA_W-1:0] quota_q;
  logic [COAL_COUNT_W-1:0] coal_count_limit_q;
  logic [COAL_TIMER_W-1:0] coal_timeout_q;

  // statistics
  logic [STAT_COUNTERS-1:0][EVT_SOURCES-1:0][STAT_INC_W-1:0] stat_term;
  logic [STAT_COUNTERS-1:0][STAT_INC_W-1:0] stat_inc;
  logic [STAT_COUNTERS-1:0][STAT_INC_W-1:0] stat_inc_q;
  logic [STAT_COUNTERS-1:0][31:0] stat_q;

  // coalescing
  logic irq_clear;
  logic [COAL_COUNT_W-1:0] coal_count_q;
  logic [COAL_COUNT_W-1:0] coal_count_d;
  logic [COAL_TIMER_W-1:0] coal_timer_q;
  logic [COAL_TIMER_W-1:0] coal_timer_d;
  logic [COAL_COUNT_W-1:0] coal_count_limit;
  logic pending_q;
  logic pending_set;

  logic [31:0] rdata;
  logic [31:0] rdata_q;
  logic [$clog2(STAT_COUNTERS)-1:0] counter_select;

  // software writes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q <= 1'b0;
      source_q <= LANE_MEM;
      bypass_q <= 1'b0;
      pause_q <= 1'b0;
      desc_base_lo_q <= '0;
      desc_base_hi_q <= '0;
      desc_size_q <= '0;
      desc_wr_q <= '0;
      out_base_lo_q <= '0;
      out_base_hi_q <= '0;
      out_size_q <= '0;
      out_rd_q <= '0;
      noise_scale_q <= NOISE_SCALE_RESET;
      iter_cap_q <= ITER_CAP_RESET;
      iter_budget_q <= ITER_BUDGET_RESET;
      quota_q <= QUOTA_W'(SLOTS - 1);
      coal_count_limit_q <= COAL_COUNT_RESET;
      coal_timeout_q <= '0;
    end else if (regs_stream_write) begin
      case (regs_stream_offset)
        STR_CTRL: begin
          enable_q <= regs_stream_wdata[0];
          source_q <= mgz_lane_e'(regs_stream_wdata[1]);
          bypass_q <= regs_stream_wdata[2];
          pause_q  <= regs_stream_wdata[3];
        end
        STR_DESC_BASE_LO: desc_base_lo_q <= regs_stream_wdata[31:5];
        STR_DESC_BASE_HI: desc_base_hi_q <= regs_stream_wdata[7:0];
        STR_DESC_SIZE: desc_size_q <= regs_stream_wdata[15:0];
        STR_DESC_WR: desc_wr_q <= regs_stream_wdata[15:0];
        STR_OUT_BASE_LO: out_base_lo_q <= regs_stream_wdata[31:12];
        STR_OUT_BASE_HI: out_base_hi_q <= regs_stream_wdata[7:0];
        STR_OUT_SIZE: out_size_q <= regs_stream_wdata[15:0];
        STR_OUT_RD: out_rd_q <= regs_stream_wdata[15:0];
        STR_NOISE_SCALE: noise_scale_q <= regs_stream_wdata[15:0];
        STR_ITER: begin
          iter_cap_q <= regs_stream_wdata[7:0];
          iter_budget_q <= regs_stream_wdata[15:8];
        end
        STR_QUOTA: quota_q <= regs_stream_wdata[QUOTA_W-1:0];
        STR_IRQ_COAL: begin
          coal_count_limit_q <= regs_stream_wdata[7:0];
          coal_timeout_q <= regs_stream_wdata[31:8];
        end
        default: begin
        end
      endcase
    end
  end

  // flush is a single-cycle pulse
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_q <= 1'b0;
    end else begin
      flush_q <= regs_stream_write && (regs_stream_offset == STR_FLUSH) && regs_stream_wdata[0];
    end
  end

  always_comb begin
    stream_all_cfg = '0;
    stream_all_cfg.enable = enable_q;
    stream_all_cfg.source = source_q;
    stream_all_cfg.bypass = bypass_q;
    stream_all_cfg.pause = pause_q;
    stream_all_cfg.flush = flush_q;
    stream_all_cfg.desc_ring_base = {desc_base_hi_q, desc_base_lo_q, 5'b0};
    stream_all_cfg.desc_ring_size = desc_size_q;
    stream_all_cfg.desc_wr_index = desc_wr_q;
    stream_all_cfg.out_ring_base = {out_base_hi_q, out_base_lo_q, 12'b0};
    stream_all_cfg.out_ring_size = out_size_q;
    stream_all_cfg.out_rd_index = out_rd_q;
    stream_all_cfg.sat_noise_scale = noise_scale_q;
    stream_all_cfg.iter_cap = iter_cap_q;
    stream_all_cfg.iter_budget = iter_budget_q;
    stream_all_cfg.slot_quota = quota_q;
  end

  // statistics increments, one pipeline stage ahead of the counters; each
  // counter adds up the sources that hit it, by their amounts where the
  // counter's kind carries one, else by one
  always_comb begin
    stat_inc = '0;
    for (int unsigned c = 0; c < STAT_COUNTERS; c++) begin
      for (int unsigned src = 0; src < EVT_SOURCES; src++) begin
        if (!unit_regs_hit[src].valid || (32'(unit_regs_hit[src].stream) != STREAM)
            || !unit_regs_hit[src].counter[c]) begin
          stat_term[c][src] = '0;
        end else if ((counter_kind(
                c
            ) == EVT_ITERATIONS) || (counter_kind(
                c
            ) == EVT_BCH_CORRECTED)) begin
          stat_term[c][src] = STAT_INC_W'(unit_regs_hit[src].amount);
        end else begin
          stat_term[c][src] = STAT_INC_W'(1);
        end
        stat_inc[c] = stat_inc[c] + stat_term[c][src];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stat_inc_q <= '0;
      stat_q <= '0;
    end else begin
      stat_inc_q <= stat_inc;
      for (int unsigned c = 0; c < STAT_COUNTERS; c++) begin
        stat_q[c] <= stat_q[c] + 32'(stat_inc_q[c]);
      end
    end
  end

  // interrupt coalescing
  assign irq_clear = regs_stream_write && (regs_stream_offset == STR_IRQ_STATUS)
      && regs_stream_wdata[0];
  assign coal_count_limit = (coal_count_limit_q == '0) ? COAL_COUNT_W'(1) : coal_count_limit_q;

  always_comb begin
    coal_count_d = coal_count_q;
    coal_timer_d = coal_timer_q;
    if (irq_clear) begin
      coal_count_d = COAL_COUNT_W'(out_regs_complete);
      coal_timer_d = '0;
    end else begin
      if (out_regs_complete && (coal_count_q != '1)) begin
        coal_count_d = coal_count_q + 1'b1;
      end
      if ((coal_count_q != '0) && (coal_timer_q != '1)) begin
        coal_timer_d = coal_timer_q + 1'b1;
      end
    end
  end

  assign pending_set = !irq_clear && (coal_count_q != '0)
      && ((coal_count_q >= coal_count_limit)
          || ((coal_timeout_q != '0) && (coal_timer_q >= coal_timeout_q)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      coal_count_q <= '0;
      coal_timer_q <= '0;
      pending_q <= 1'b0;
    end else begin
      coal_count_q <= coal_count_d;
      coal_timer_q <= coal_timer_d;
      if (irq_clear) begin
        pending_q <= 1'b0;
      end else if (pending_set) begin
        pending_q <= 1'b1;
      end
    end
  end

  assign stream_irq = pending_q;

  // register read
  assign counter_select = regs_stream_offset[2+:$clog2(STAT_COUNTERS)];

  always_comb begin
    rdata = '0;
    case (regs_stream_offset)
      STR_CTRL: rdata[3:0] = {pause_q, bypass_q, source_q, enable_q};
      STR_STATUS: rdata[1:0] = {cellin_regs_ring_error, !unit_regs_busy};
      STR_DESC_BASE_LO: rdata[31:5] = desc_base_lo_q;
      STR_DESC_BASE_HI: rdata[7:0] = desc_base_hi_q;
      STR_DESC_SIZE: rdata[15:0] = desc_size_q;
      STR_DESC_WR: rdata[15:0] = desc_wr_q;
      STR_DESC_RD: rdata[15:0] = cellin_regs_desc_rd_index;
      STR_OUT_BASE_LO: rdata[31:12] = out_base_lo_q;
      STR_OUT_BASE_HI: rdata[7:0] = out_base_hi_q;
      STR_OUT_SIZE: rdata[15:0] = out_size_q;
      STR_OUT_WR: rdata[15:0] = out_regs_wr_index;
      STR_OUT_RD: rdata[15:0] = out_rd_q;
      STR_NOISE_SCALE: rdata[15:0] = noise_scale_q;
      STR_ITER: rdata[15:0] = {iter_budget_q, iter_cap_q};
      STR_QUOTA: rdata[QUOTA_W-1:0] = quota_q;
      STR_IRQ_COAL: rdata = {coal_timeout_q, coal_count_limit_q};
      STR_IRQ_STATUS: rdata[0] = pending_q;
      STR_NEXT_INDEX: rdata[15:0] = cellin_regs_next_index;
      default: begin
        if ((regs_stream_offset >= STR_COUNTERS)
            && (regs_stream_offset < STR_COUNTERS + OFFSET_W'(4 * STAT_COUNTERS))) begin
          for (int unsigned c = 0; c < STAT_COUNTERS; c++) begin
            if (32'(counter_select) == c) begin
              rdata = stat_q[c];
            end
          end
        end
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdata_q <= '0;
    end else if (regs_stream_decode) begin
      rdata_q <= rdata;
    end
  end

  assign stream_regs_rdata = rdata_q;

endmodule
