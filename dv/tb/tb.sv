module tb #(
    parameter int unsigned LANES = 360,
    parameter int unsigned STREAMS = 8,
    parameter int unsigned SLOTS = 6,
    parameter int unsigned CHIEN_PAR = 90
);
  import tb_pkg::*;
  import mgz_pkg::REG_ADDR_W;
  import mgz_pkg::AXI_ADDR_W;
  import mgz_pkg::AXI_DATA_W;
  import mgz_pkg::AXI_ID_W;
  import mgz_pkg::SAT_TUSER_W;

  // 450 MHz core and a satellite clock just under 225 MHz, so the two
  // drift against each other
  localparam int unsigned CORE_HALF_PS = 1111;
  localparam int unsigned SAT_HALF_PS = 2225;

  logic clk = 1'b0;
  logic sat_clk = 1'b0;
  logic rst_n = 1'b1;
  logic sat_rst_n = 1'b1;

  // a test may stop the core clock (held low) while the satellite clock runs
  bit   core_clock_held = 1'b0;

  always #(CORE_HALF_PS) clk = core_clock_held ? 1'b0 : ~clk;

  initial begin
    #(SAT_HALF_PS / 3);
    forever #(SAT_HALF_PS) sat_clk = ~sat_clk;
  end

  // register slave
  logic [REG_ADDR_W-1:0] s_axil_awaddr;
  logic [2:0] s_axil_awprot;
  logic s_axil_awvalid;
  logic s_axil_awready;
  logic [31:0] s_axil_wdata;
  logic [3:0] s_axil_wstrb;
  logic s_axil_wvalid;
  logic s_axil_wready;
  logic [1:0] s_axil_bresp;
  logic s_axil_bvalid;
  logic s_axil_bready;
  logic [REG_ADDR_W-1:0] s_axil_araddr;
  logic [2:0] s_axil_arprot;
  logic s_axil_arvalid;
  logic s_axil_arready;
  logic [31:0] s_axil_rdata;
  logic [1:0] s_axil_rresp;
  logic s_axil_rvalid;
  logic s_axil_rready;

  // memory master
  logic [AXI_ID_W-1:0] m_axi_arid;
  logic [AXI_ADDR_W-1:0] m_axi_araddr;
  logic [7:0] m_axi_arlen;
  logic [2:0] m_axi_arsize;
  logic [1:0] m_axi_arburst;
  logic [3:0] m_axi_arcache;
  logic [2:0] m_axi_arprot;
  logic m_axi_arvalid;
  logic m_axi_arready;
  logic [AXI_ID_W-1:0] m_axi_rid;
  logic [AXI_DATA_W-1:0] m_axi_rdata;
  logic [1:0] m_axi_rresp;
  logic m_axi_rlast;
  logic m_axi_rvalid;
  logic m_axi_rready;
  logic [AXI_ID_W-1:0] m_axi_awid;
  logic [AXI_ADDR_W-1:0] m_axi_awaddr;
  logic [7:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic [3:0] m_axi_awcache;
  logic [2:0] m_axi_awprot;
  logic m_axi_awvalid;
  logic m_axi_awready;
  logic [AXI_DATA_W-1:0] m_axi_wdata;
  logic [AXI_DATA_W/8-1:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_wvalid;
  logic m_axi_wready;
  logic [AXI_ID_W-1:0] m_axi_bid;
  logic [1:0] m_axi_bresp;
  logic m_axi_bvalid;
  logic m_axi_bready;

  // satellite port and interrupts
  logic [31:0] s_axis_tdata;
  logic [SAT_TUSER_W-1:0] s_axis_tuser;
  logic s_axis_tvalid;
  logic s_axis_tready;
  logic [STREAMS-1:0] irq_stream;
  logic irq_error;

  // a synthesized netlist has its build's sizes and no parameters
  mgz_top #(
`ifndef MGZ_GATE_LEVEL
      .LANES(LANES),
      .STREAMS(STREAMS),
      .SLOTS(SLOTS),
      .CHIEN_PAR(CHIEN_PAR)
`endif
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .sat_clk(sat_clk),
      .sat_rst_n(sat_rst_n),
      .s_axil_awaddr(s_axil_awaddr),
      .s_axil_awprot(s_axil_awprot),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata(s_axil_wdata),
      .s_axil_wstrb(s_axil_wstrb),
      .s_axil_wvalid(s_axil_wvalid),
      .s_axil_wready(s_axil_wready),
      .s_axil_bresp(s_axil_bresp),
      .s_axil_bvalid(s_axil_bvalid),
      .s_axil_bready(s_axil_bready),
      .s_axil_araddr(s_axil_araddr),
      .s_axil_arprot(s_axil_arprot),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(s_axil_rready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot(m_axi_arprot),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot(m_axi_awprot),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .s_axis_tdata(s_axis_tdata),
      .s_axis_tuser(s_axis_tuser),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .irq_stream(irq_stream),
      .irq_error(irq_error)
  );

  tb_axil_master #(
      .ADDR_W(REG_ADDR_W)
  ) u_axil (
      .clk(clk),
      .rst_n(rst_n),
      .awaddr(s_axil_awaddr),
      .awprot(s_axil_awprot),
      .awvalid(s_axil_awvalid),
      .awready(s_axil_awready),
      .wdata(s_axil_wdata),
      .wstrb(s_axil_wstrb),
      .wvalid(s_axil_wvalid),
      .wready(s_axil_wready),
      .bresp(s_axil_bresp),
      .bvalid(s_axil_bvalid),
      .bready(s_axil_bready),
      .araddr(s_axil_araddr),
      .arprot(s_axil_arprot),
      .arvalid(s_axil_arvalid),
      .arready(s_axil_arready),
      .rdata(s_axil_rdata),
      .rresp(s_axil_rresp),
      .rvalid(s_axil_rvalid),
      .rready(s_axil_rready)
  );

  tb_axi_mem #(
      .ADDR_W(AXI_ADDR_W),
      .DATA_W(AXI_DATA_W),
      .ID_W  (AXI_ID_W)
  ) u_mem (
      .clk(clk),
      .rst_n(rst_n),
      .arid(m_axi_arid),
      .araddr(m_axi_araddr),
      .arlen(m_axi_arlen),
      .arsize(m_axi_arsize),
      .arburst(m_axi_arburst),
      .arcache(m_axi_arcache),
      .arprot(m_axi_arprot),
      .arvalid(m_axi_arvalid),
      .arready(m_axi_arready),
      .rid(m_axi_rid),
      .rdata(m_axi_rdata),
      .rresp(m_axi_rresp),
      .rlast(m_axi_rlast),
      .rvalid(m_axi_rvalid),
      .rready(m_axi_rready),
      .awid(m_axi_awid),
      .awaddr(m_axi_awaddr),
      .awlen(m_axi_awlen),
      .awsize(m_axi_awsize),
      .awburst(m_axi_awburst),
      .awcache(m_axi_awcache),
      .awprot(m_axi_awprot),
      .awvalid(m_axi_awvalid),
      .awready(m_axi_awready),
      .wdata(m_axi_wdata),
      .wstrb(m_axi_wstrb),
      .wlast(m_axi_wlast),
      .wvalid(m_axi_wvalid),
      .wready(m_axi_wready),
      .bid(m_axi_bid),
      .bresp(m_axi_bresp),
      .bvalid(m_axi_bvalid),
      .bready(m_axi_bready)
  );

  tb_sat_source #(
      .TUSER_W(SAT_TUSER_W)
  ) u_sat (
      .sat_clk(sat_clk),
      .tdata  (s_axis_tdata),
      .tuser  (s_axis_tuser),
      .tvalid (s_axis_tvalid),
      .tready (s_axis_tready)
  );

  tb_irq_watch #(
      .STREAMS(STREAMS)
  ) u_irq (
      .clk(clk),
      .rst_n(rst_n),
      .irq_stream(irq_stream),
      .irq_error(irq_error)
  );

  tb_port_monitor u_ports (
      .clk(clk),
      .rst_n(rst_n),
      .sat_clk(sat_clk),
      .sat_rst_n(sat_rst_n),
      .s_axil_awready(s_axil_awready),
      .s_axil_wready(s_axil_wready),
      .s_axil_bvalid(s_axil_bvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rvalid(s_axil_rvalid),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_rready(m_axi_rready),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_bready(m_axi_bready),
      .s_axis_tready(s_axis_tready)
  );

  tb_cover #(
      .STREAMS(STREAMS)
  ) u_cover (
      .clk(clk),
      .rst_n(rst_n),
      .sat_clk(sat_clk),
      .sat_rst_n(sat_rst_n),
      .s_axil_bvalid(s_axil_bvalid),
      .s_axil_bready(s_axil_bready),
      .s_axil_bresp(s_axil_bresp),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(s_axil_rready),
      .s_axil_rresp(s_axil_rresp),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .m_axi_rlast(m_axi_rlast),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .m_axi_bresp(m_axi_bresp),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .irq_stream(irq_stream),
      .irq_error(irq_error)
  );

  tb_scoreboard #(.STREAMS(STREAMS)) u_score ();

  // cycle watchdog
  longint unsigned core_cycles = 0;
  longint unsigned watchdog_limit = 2_000_000;
  bit test_done = 1'b0;

  always @(posedge clk) begin
    core_cycles++;
    if (!test_done && core_cycles > watchdog_limit) begin
      tb_error($sformatf("watchdog: no end after %0d core cycles", watchdog_limit));
      finish_test();
    end
  end

  `include "tb_env.svh"
  `include "tb_tests_regs.svh"
  `include "tb_tests_frames.svh"
  `include "tb_tests_modes.svh"
  `include "tb_tests_periph.svh"
  `include "tb_tests_gate.svh"
`ifndef MGZ_GATE_LEVEL
  `include "tb_tests_perf.svh"
`endif
  `include "tb_tests_rotated.svh"
  `include "tb_tests_last_pass.svh"
  `include "tb_tests_tables.svh"
  `include "tb_tests_fields.svh"

  // each test file dispatches its own tests
  task automatic run_test(input string name);
    bit found;
    run_frames_test(name, found);
    if (!found) run_modes_test(name, found);
    if (!found) run_periph_test(name, found);
    if (!found) run_rotated_test(name, found);
    if (!found) run_last_pass_test(name, found);
    if (!found) run_tables_test(name, found);
    if (!found) run_fields_test(name, found);
    if (!found) run_gate_test(name, found);
`ifndef MGZ_GATE_LEVEL
    if (!found) run_perf_test(name, found);
`endif
    if (!found) tb_error($sformatf("unknown test '%s'", name));
  endtask

  function automatic void finish_test();
    string limit_note = "";
    test_done = 1'b1;
    u_score.close_dump();
    if (u_mem.protocol_errors != 0) begin
      limit_note = $sformatf(", %0d memory protocol errors", u_mem.protocol_errors);
    end
    if (error_count == 0 && check_count != 0) begin
      $display("PASS %s (%0d checks, %0d cycles)", test_name, check_count, core_cycles);
      $finish;
    end else if (error_count == 0) begin
      $display("FAIL %s: no check was made", test_name);
      $fatal(1, "test made no check");
    end else begin
      $display("FAIL %s: %0d errors%s", test_name, error_count, limit_note);
      $fatal(1, "test failed");
    end
  endfunction

  initial begin
    longint unsigned limit;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "none";
    if ($value$plusargs("WATCHDOG=%d", limit)) watchdog_limit = limit;
    if (!$value$plusargs("VECTORS=%s", vector_root)) vector_root = "";
    if (!$value$plusargs("DUMP_DIR=%s", dump_dir)) dump_dir = ".";
    $display("[%0t] test %s, build LANES=%0d STREAMS=%0d SLOTS=%0d CHIEN_PAR=%0d", $time,
             test_name, LANES, STREAMS, SLOTS, CHIEN_PAR);
    run_test(test_name);
    finish_test();
  end

endmodule
