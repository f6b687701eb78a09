module tb_port_monitor (
    input logic clk,
    input logic rst_n,
    input logic sat_clk,
    input logic sat_rst_n,

    input logic s_axil_awready,
    input logic s_axil_wready,
    input logic s_axil_bvalid,
    input logic s_axil_arready,
    input logic s_axil_rvalid,

    input logic m_axi_arvalid,
    input logic m_axi_rready,
    input logic m_axi_awvalid,
    input logic m_axi_wvalid,
    input logic m_axi_bready,

    input logic s_axis_tready
);
  import tb_pkg::*;

  // edges since each domain's reset input rose; the logic behind a port
  // leaves reset on the second one
  int unsigned core_edges = 0;
  int unsigned sat_edges = 0;
  int unsigned core_faults = 0;
  int unsigned sat_faults = 0;
  int unsigned sat_ready_drops = 0;

  // registers start random in simulation and an asynchronous reset that is
  // low from the start never sees an edge, so the checks begin after the
  // first clock edge in reset
  bit core_reset_clocked = 1'b0;
  bit sat_reset_clocked = 1'b0;

  // the block's own outputs that must be low while the core is in reset
  logic [9:0] core_outputs;
  assign core_outputs = {
    s_axil_awready,
    s_axil_wready,
    s_axil_bvalid,
    s_axil_arready,
    s_axil_rvalid,
    m_axi_arvalid,
    m_axi_rready,
    m_axi_awvalid,
    m_axi_wvalid,
    m_axi_bready
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      core_edges <= 0;
    end else if (core_edges < 1000) begin
      core_edges <= core_edges + 1;
    end
  end

  // the reset is taken as sampled before the edge: one that falls in the
  // time step of a clock edge races that edge, as it would violate the
  // flops' recovery time in silicon
  always @(posedge clk) begin
    automatic int unsigned edges = $sampled(rst_n) ? core_edges + 1 : 0;
    if (!core_reset_clocked) begin
      core_reset_clocked = !rst_n;
    end else if (edges <= 2) begin
      if (core_outputs !== '0) begin
        core_faults++;
        tb_error($sformatf(
                 "core port active in reset (edge %0d after release): 0b%b", edges, core_outputs));
      end
    end else if ($isunknown(core_outputs)) begin
      core_faults++;
      tb_error($sformatf("core port control unknown out of reset: 0b%b", core_outputs));
    end
  end

  always @(posedge sat_clk or negedge sat_rst_n or negedge rst_n) begin
    if (!sat_rst_n || !rst_n) begin
      sat_edges <= 0;
    end else if (sat_edges < 1000) begin
      sat_edges <= sat_edges + 1;
    end
  end

  // tready is low in reset and in the two sat_clk cycles after it ends, and
  // high otherwise; the third edge after release is left free
  always @(posedge sat_clk) begin
    automatic int unsigned edges = (sat_rst_n && rst_n) ? sat_edges + 1 : 0;
    if (!sat_reset_clocked) begin
      sat_reset_clocked = !sat_rst_n || !rst_n;
    end else if (edges <= 2) begin
      if (s_axis_tready !== 1'b0) begin
        sat_faults++;
        tb_error($sformatf(
                 "satellite tready 0b%b in reset (edge %0d after release)", s_axis_tready, edges));
      end
    end else if (edges >= 4) begin
      if (s_axis_tready !== 1'b1) begin
        sat_ready_drops++;
        if (sat_ready_drops <= 4) begin
          tb_error(
              $sformatf(
              "satellite tready 0b%b out of reset (edge %0d after release)", s_axis_tready, edges));
        end
      end
    end
  end

endmodule
