// control outputs known from reset release, for a run of the netlist
// started from unknown state

localparam int unsigned KNOWN_IDLE_CYCLES = 2000;

bit known_watch = 1'b0;
int unsigned known_samples = 0;

function automatic void check_known(string name, logic [63:0] value, int unsigned width);
  logic [63:0] mask;
  mask = (width >= 64) ? '1 : ((64'd1 << width) - 1);
  check_count++;
  if ($isunknown(value & mask)) begin
    tb_error($sformatf("%s unknown after reset (%b)", name, value & mask));
  end
endfunction

always @(posedge clk) begin
  if (known_watch && rst_n === 1'b1 && sat_rst_n === 1'b1) begin
    known_samples++;
    check_known("s_axil_awready", 64'(s_axil_awready), 1);
    check_known("s_axil_wready", 64'(s_axil_wready), 1);
    check_known("s_axil_bvalid", 64'(s_axil_bvalid), 1);
    check_known("s_axil_bresp", 64'(s_axil_bresp), 2);
    check_known("s_axil_arready", 64'(s_axil_arready), 1);
    check_known("s_axil_rvalid", 64'(s_axil_rvalid), 1);
    check_known("s_axil_rresp", 64'(s_axil_rresp), 2);
    check_known("m_axi_arvalid", 64'(m_axi_arvalid), 1);
    check_known("m_axi_rready", 64'(m_axi_rready), 1);
    check_known("m_axi_awvalid", 64'(m_axi_awvalid), 1);
    check_known("m_axi_wvalid", 64'(m_axi_wvalid), 1);
    check_known("m_axi_wlast", 64'(m_axi_wlast), 1);
    check_known("m_axi_bready", 64'(m_axi_bready), 1);
    check_known("irq_stream", 64'(irq_stream), STREAMS);
    check_known("irq_error", 64'(irq_error), 1);
  end
end

always @(posedge sat_clk) begin
  if (known_watch && rst_n === 1'b1 && sat_rst_n === 1'b1) begin
    check_known("s_axis_tready", 64'(s_axis_tready), 1);
  end
end

// idle after power-on reset, one register write and read, and idle again
task automatic test_reset_outputs_known();
  known_watch = 1'b1;
  power_on_reset();
  repeat (KNOWN_IDLE_CYCLES) @(posedge clk);
  u_axil.reg_write(REG_ERR_ENABLE, 32'h7F);
  u_axil.reg_check(REG_ERR_ENABLE, 32'h7F);
  repeat (KNOWN_IDLE_CYCLES) @(posedge clk);
  known_watch = 1'b0;
  tb_check(known_samples >= 2 * KNOWN_IDLE_CYCLES, "control outputs sampled after reset");
  tb_info($sformatf("control outputs sampled in %0d core cycles", known_samples));
endtask

task automatic run_gate_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "reset_outputs_known": test_reset_outputs_known();
    default: found = 1'b0;
  endcase
endtask
