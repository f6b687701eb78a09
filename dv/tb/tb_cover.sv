// cover points of the test plan seen at the ports of mgz_top
module tb_cover #(
    parameter int unsigned STREAMS = 8,
    parameter int unsigned STALL_CYCLES = 2000
) (
    input logic               clk,
    input logic               rst_n,
    input logic               sat_clk,
    input logic               sat_rst_n,
    input logic               s_axil_bvalid,
    input logic               s_axil_bready,
    input logic [        1:0] s_axil_bresp,
    input logic               s_axil_rvalid,
    input logic               s_axil_rready,
    input logic [        1:0] s_axil_rresp,
    input logic               m_axi_arvalid,
    input logic               m_axi_arready,
    input logic               m_axi_rvalid,
    input logic               m_axi_rready,
    input logic               m_axi_rlast,
    input logic [        1:0] m_axi_rresp,
    input logic               m_axi_awvalid,
    input logic               m_axi_awready,
    input logic               m_axi_wvalid,
    input logic               m_axi_wready,
    input logic               m_axi_bvalid,
    input logic               m_axi_bready,
    input logic [        1:0] m_axi_bresp,
    input logic               s_axis_tvalid,
    input logic               s_axis_tready,
    input logic [STREAMS-1:0] irq_stream,
    input logic               irq_error
);

  logic sat_taken;
  logic read_taken;
  logic write_waiting;

  assign sat_taken = s_axis_tvalid && s_axis_tready;
  assign read_taken = m_axi_rvalid && m_axi_rready;
  assign write_waiting = (m_axi_awvalid && !m_axi_awready) || (m_axi_wvalid && !m_axi_wready);

  // output writes held while the satellite port keeps sending
  int unsigned stall_count = 0;
  bit sat_during_stall = 1'b0;
  bit sat_seen_q = 1'b0;

  always @(posedge sat_clk) sat_seen_q <= sat_taken;

  always @(posedge clk) begin
    if (!rst_n || !write_waiting) begin
      stall_count <= 0;
      sat_during_stall <= 1'b0;
    end else begin
      if (stall_count < STALL_CYCLES) stall_count <= stall_count + 1;
      if (sat_seen_q) sat_during_stall <= 1'b1;
    end
  end

  // reads outstanding when the core reset arrives
  int unsigned reads_open = 0;
  logic rst_n_q = 1'b0;
  logic sat_rst_n_q = 1'b0;
  logic [STREAMS-1:0] irq_stream_q = '0;
  logic irq_error_q = 1'b0;

  always @(posedge clk) begin
    rst_n_q <= rst_n;
    irq_stream_q <= irq_stream;
    irq_error_q <= irq_error;
    if (!rst_n) reads_open <= 0;
    else
      reads_open <= reads_open + 32'(m_axi_arvalid && m_axi_arready) - 32'(read_taken && m_axi_rlast);
  end

  always @(posedge sat_clk) sat_rst_n_q <= sat_rst_n;

  c_lanes_together :
  cover property (@(posedge clk) rst_n && read_taken && sat_seen_q);
  c_write_stall :
  cover property (@(posedge clk) stall_count == STALL_CYCLES && sat_during_stall);
  c_read_error :
  cover property (@(posedge clk) rst_n && read_taken && (m_axi_rresp != 2'b00));
  c_write_error :
  cover property (@(posedge clk) rst_n && m_axi_bvalid && m_axi_bready && (m_axi_bresp != 2'b00));
  c_reg_refused :
  cover property (@(posedge clk) rst_n && s_axil_bvalid && s_axil_bready && (s_axil_bresp == 2'b10));
  c_reg_decerr :
  cover property (@(posedge clk) rst_n && ((s_axil_bvalid && s_axil_bready && (s_axil_bresp == 2'b11)) ||
                                                        (s_axil_rvalid && s_axil_rready && (s_axil_rresp == 2'b11))));
  c_irq_stream :
  cover property (@(posedge clk) rst_n && ((irq_stream & ~irq_stream_q) != '0));
  c_irq_error :
  cover property (@(posedge clk) rst_n && irq_error && !irq_error_q);
  c_core_reset_busy :
  cover property (@(posedge clk) rst_n_q && !rst_n && (reads_open != 0));
  c_sat_reset_busy :
  cover property (@(posedge sat_clk) sat_rst_n_q && !sat_rst_n && s_axis_tvalid);

endmodule
