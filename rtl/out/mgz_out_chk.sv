// verilator lint_off SYNCASYNCNET
// the checker samples the reset as data
module mgz_out_chk
  import mgz_pkg::*;
#(
    parameter int unsigned STREAMS = 8
) (
    input logic clk,
    input logic rst_n,
    input logic [AXI_ID_W-1:0] m_axi_awid,
    input logic [AXI_ADDR_W-1:0] m_axi_awaddr,
    input logic [7:0] m_axi_awlen,
    input logic [2:0] m_axi_awsize,
    input logic [1:0] m_axi_awburst,
    input logic m_axi_awvalid,
    input logic m_axi_awready,
    input logic [AXI_DATA_W-1:0] m_axi_wdata,
    input logic [AXI_DATA_W/8-1:0] m_axi_wstrb,
    input logic m_axi_wlast,
    input logic m_axi_wvalid,
    input logic m_axi_wready,
    input logic m_axi_bvalid,
    input logic m_axi_bready,
    input logic [STREAMS-1:0] pool_out_head_valid,
    input logic out_pool_pop_valid,
    input logic [STREAM_W-1:0] out_pool_pop_stream,
    input logic out_pool_free_valid,
    input logic [SUBSLOT_W-1:0] out_pool_free_subslot,
    input logic out_bch_req_valid,
    input mgz_correct_req_t out_bch_req,
    input logic bch_out_req_ready,
    input logic [STREAMS-1:0] out_regs_complete,
    input logic [STREAMS-1:0] ring_full,
    input logic track_push,
    input logic [5:0] track_bursts_new,
    input logic [SUBSLOT_W-1:0] track_subslot_new
);

  localparam int unsigned STREAM_IDX_W = (STREAMS > 1) ? $clog2(STREAMS) : 1;

  logic [STREAM_IDX_W-1:0] pop_stream;
  int unsigned aw_lens[$];
  int unsigned w_lens[$];
  int unsigned record_ends[$];
  logic [SUBSLOT_W-1:0] record_subslots[$];
  int unsigned w_beats;
  int unsigned aw_total;
  int unsigned b_total;
  int unsigned burst_total;
  logic [AXI_ID_W+AXI_ADDR_W+13-1:0] aw_offer;
  logic [AXI_ID_W+AXI_ADDR_W+13-1:0] aw_offer_q;
  logic [AXI_DATA_W+AXI_DATA_W/8:0] w_offer;
  logic [AXI_DATA_W+AXI_DATA_W/8:0] w_offer_q;
  mgz_correct_req_t bch_offer_q;
  logic aw_wait_q;
  logic w_wait_q;
  logic bch_wait_q;
  logic aw_held;
  logic w_held;
  logic bch_held;

  // offers held until taken
  assign aw_offer = {m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst};
  assign w_offer = {m_axi_wdata, m_axi_wlast, m_axi_wstrb};
  assign aw_held = m_axi_awvalid && aw_offer == aw_offer_q;
  assign w_held = m_axi_wvalid && w_offer == w_offer_q;
  assign bch_held = out_bch_req_valid && out_bch_req == bch_offer_q;
  assign pop_stream = STREAM_IDX_W'(out_pool_pop_stream);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_wait_q  <= 1'b0;
      w_wait_q   <= 1'b0;
      bch_wait_q <= 1'b0;
    end else begin
      aw_wait_q  <= m_axi_awvalid && !m_axi_awready;
      w_wait_q   <= m_axi_wvalid && !m_axi_wready;
      bch_wait_q <= out_bch_req_valid && !bch_out_req_ready;
    end
  end

  always_ff @(posedge clk) begin
    aw_offer_q  <= aw_offer;
    w_offer_q   <= w_offer;
    bch_offer_q <= out_bch_req;
  end

  // nothing is offered or accepted in reset; a flop whose reset starts low
  // without an edge only takes its reset value at the first clock edge, so
  // that edge is skipped
  bit clk_seen;

  initial clk_seen = 1'b0;

  always @(posedge clk) clk_seen <= 1'b1;

  a_quiet_in_reset :
  assert property (@(posedge clk) clk_seen && !rst_n |->
    !m_axi_awvalid && !m_axi_wvalid && !m_axi_bready && !out_bch_req_valid &&
      !out_pool_pop_valid && !out_pool_free_valid);

  // write address channel
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n) aw_wait_q |-> aw_held);
  a_aw_form :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_awvalid |-> m_axi_awid == '0 && m_axi_awsize == 3'd4 && m_axi_awburst == 2'b01 &&
      m_axi_awaddr[3:0] == 4'd0);
  a_aw_4k :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_awvalid |-> 32'(m_axi_awaddr[11:0]) + (32'(m_axi_awlen) + 1) * 16 <= 4096);

  // write data channel
  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n) w_wait_q |-> w_held);
  a_w_strobes :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid |-> &m_axi_wstrb);

  // response channel and the BCH request
  a_b_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_bvalid && m_axi_bready |-> b_total < aw_total);
  a_bch_hold :
  assert property (@(posedge clk) disable iff (!rst_n) bch_wait_q |-> bch_held);
  a_pop_ready_stream :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_pool_pop_valid |-> 32'(out_pool_pop_stream) < STREAMS && pool_out_head_valid[pop_stream] &&
      !ring_full[pop_stream]);
  a_complete_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(out_regs_complete));

  // burst lengths of W against AW, and no slot freed before its last response
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_lens.delete();
      w_lens.delete();
      record_ends.delete();
      record_subslots.delete();
      w_beats <= 0;
      aw_total <= 0;
      b_total <= 0;
      burst_total <= 0;
    end else begin
      if (m_axi_awvalid && m_axi_awready) begin
        aw_lens.push_back(32'(m_axi_awlen) + 1);
        aw_total <= aw_total + 1;
      end
      if (m_axi_wvalid && m_axi_wready) begin
        if (m_axi_wlast) begin
          w_lens.push_back(w_beats + 1);
          w_beats <= 0;
        end else begin
          w_beats <= w_beats + 1;
        end
      end
      if (aw_lens.size() != 0 && w_lens.size() != 0) begin
        a_burst_length :
        assert (aw_lens[0] == w_lens[0])
        else $error("burst of %0d beats announced, %0d written", aw_lens[0], w_lens[0]);
        void'(aw_lens.pop_front());
        void'(w_lens.pop_front());
      end
      if (m_axi_bvalid && m_axi_bready) begin
        b_total <= b_total + 1;
      end
      if (track_push) begin
        record_ends.push_back(burst_total + 32'(track_bursts_new));
        record_subslots.push_back(track_subslot_new);
        burst_total <= burst_total + 32'(track_bursts_new);
      end
      if (out_pool_free_valid) begin
        a_free_after_response :
        assert (record_ends.size() != 0 && b_total >= record_ends[0] &&
                record_subslots[0] == out_pool_free_subslot)
        else $error("slot %0d freed before the last write response", out_pool_free_subslot);
        if (record_ends.size() != 0) begin
          void'(record_ends.pop_front());
          void'(record_subslots.pop_front());
        end
      end
    end
  end

endmodule
// verilator lint_on SYNCASYNCNET

bind mgz_out mgz_out_chk #(
    .STREAMS(STREAMS)
) u_out_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .m_axi_awid           (m_axi_awid),
    .m_axi_awaddr         (m_axi_awaddr),
    .m_axi_awlen          (m_axi_awlen),
    .m_axi_awsize         (m_axi_awsize),
    .m_axi_awburst        (m_axi_awburst),
    .m_axi_awvalid        (m_axi_awvalid),
    .m_axi_awready        (m_axi_awready),
    .m_axi_wdata          (m_axi_wdata),
    .m_axi_wstrb          (m_axi_wstrb),
    .m_axi_wlast          (m_axi_wlast),
    .m_axi_wvalid         (m_axi_wvalid),
    .m_axi_wready         (m_axi_wready),
    .m_axi_bvalid         (m_axi_bvalid),
    .m_axi_bready         (m_axi_bready),
    .pool_out_head_valid  (pool_out_head_valid),
    .out_pool_pop_valid   (out_pool_pop_valid),
    .out_pool_pop_stream  (out_pool_pop_stream),
    .out_pool_free_valid  (out_pool_free_valid),
    .out_pool_free_subslot(out_pool_free_subslot),
    .out_bch_req_valid    (out_bch_req_valid),
    .out_bch_req          (out_bch_req),
    .bch_out_req_ready    (bch_out_req_ready),
    .out_regs_complete    (out_regs_complete),
    .ring_full            (ring_full),
    .track_push           (track_push),
    .track_bursts_new     (6'((32'(record_beats) + 15) >> 4)),
    .track_subslot_new    (record_q.subslot)
);
