module mgz_regs_chk
  import mgz_pkg::*;
  import mgz_regs_pkg::*;
#(
    parameter int unsigned STREAMS = 8
) (
    input logic clk,
    input logic rst_n,

    input logic [REG_ADDR_W-1:0] s_axil_awaddr,
    input logic                  s_axil_awvalid,
    input logic                  s_axil_awready,
    input logic [          31:0] s_axil_wdata,
    input logic [           3:0] s_axil_wstrb,
    input logic                  s_axil_wvalid,
    input logic                  s_axil_wready,
    input logic [           1:0] s_axil_bresp,
    input logic                  s_axil_bvalid,
    input logic                  s_axil_bready,
    input logic [REG_ADDR_W-1:0] s_axil_araddr,
    input logic                  s_axil_arvalid,
    input logic                  s_axil_arready,
    input logic [          31:0] s_axil_rdata,
    input logic [           1:0] s_axil_rresp,
    input logic                  s_axil_rvalid,
    input logic                  s_axil_rready,

    input mgz_stream_cfg_t   [STREAMS-1:0] regs_all_stream_cfg,
    input mgz_bank_use_t                   cellin_regs_bank_admit,
    input mgz_bank_use_t                   pool_regs_bank_release,
    input logic                            regs_pool_rb_valid,
    input mgz_readback_req_t               regs_pool_rb_req,
    input logic                            pool_regs_rb_ready
);

  logic aw_take;
  logic ar_take;
  logic b_take;
  logic r_take;
  logic [1:0] outstanding_q;
  logic [CODE_BANKS-1:0][INFLIGHT_W-1:0] code_uses_q;
  logic [TABLE_BANKS-1:0][INFLIGHT_W-1:0] table_uses_q;
  logic [BANK_W-1:0] admit_code_bank;
  logic [BANK_W-1:0] admit_table_bank;
  logic [BANK_W-1:0] release_code_bank;
  logic [BANK_W-1:0] release_table_bank;

  assign aw_take = s_axil_awvalid && s_axil_awready;
  assign ar_take = s_axil_arvalid && s_axil_arready;
  assign b_take  = s_axil_bvalid && s_axil_bready;
  assign r_take  = s_axil_rvalid && s_axil_rready;

  // accesses in flight on the slave
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
    end else begin
      outstanding_q <= outstanding_q + 2'(aw_take || ar_take) - 2'(b_take || r_take);
    end
  end

  // nothing is taken or answered in reset; this samples the reset as data
  /* verilator lint_off SYNCASYNCNET */
  // a flop whose reset starts low without an edge only takes its reset value
  // at the first clock edge, so that edge is skipped
  bit clk_seen;

  initial clk_seen = 1'b0;

  always @(posedge clk) clk_seen <= 1'b1;

  a_reset_quiet :
  assert property (@(posedge clk) clk_seen && !rst_n |->
      !(s_axil_awready || s_axil_wready || s_axil_arready || s_axil_bvalid || s_axil_rvalid));
  /* verilator lint_on SYNCASYNCNET */

  // address and data of a write are taken together
  a_aw_with_w :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_awready == s_axil_wready);

  a_one_channel :
  assert property (@(posedge clk) disable iff (!rst_n) !(s_axil_awready && s_axil_arready));

  // one access at a time
  a_take_when_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      (aw_take || ar_take) |-> (outstanding_q == 0));

  a_answer_when_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      (s_axil_bvalid || s_axil_rvalid) |-> (outstanding_q == 1));

  a_one_answer :
  assert property (@(posedge clk) disable iff (!rst_n) !(s_axil_bvalid && s_axil_rvalid));

  // responses held until taken
  a_b_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (s_axil_bvalid && !s_axil_bready) |=> (s_axil_bvalid && $stable(
      s_axil_bresp
  )));

  a_r_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (s_axil_rvalid && !s_axil_rready) |=>
      (s_axil_rvalid && $stable(
      s_axil_rresp
  ) && $stable(
      s_axil_rdata
  )));

  a_resp_code :
  assert property (@(posedge clk) disable iff (!rst_n)
      (s_axil_bvalid || s_axil_rvalid) |->
      ((s_axil_bvalid ? s_axil_bresp : s_axil_rresp) != 2'b01));

  a_decerr_data_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      (s_axil_rvalid && (s_axil_rresp != RESP_OKAY)) |-> (s_axil_rdata == '0));

  // requests held by the master until taken
  a_aw_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (s_axil_awvalid && !s_axil_awready) |=> (s_axil_awvalid && $stable(
      s_axil_awaddr
  )));

  a_w_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (s_axil_wvalid && !s_axil_wready) |=>
      (s_axil_wvalid && $stable(
      s_axil_wdata
  ) && $stable(
      s_axil_wstrb
  )));

  a_ar_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (s_axil_arvalid && !s_axil_arready) |=> (s_axil_arvalid && $stable(
      s_axil_araddr
  )));

  // pool readback request held until taken
  a_rb_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (regs_pool_rb_valid && !pool_regs_rb_ready) |=>
      (regs_pool_rb_valid && $stable(
      regs_pool_rb_req
  )));

  // flush is a single-cycle pulse
  for (genvar s = 0; s < STREAMS; s++) begin : g_flush
    a_flush_pulse :
    assert property (@(posedge clk) disable iff (!rst_n)
        regs_all_stream_cfg[s].flush |=> !regs_all_stream_cfg[s].flush);
  end

  // bank use counted from the ports; a release never finds its bank unused
  assign admit_code_bank = {cellin_regs_bank_admit.code_slot, cellin_regs_bank_admit.code_bank};
  assign admit_table_bank = {cellin_regs_bank_admit.table_set, cellin_regs_bank_admit.table_bank};
  assign release_code_bank = {pool_regs_bank_release.code_slot, pool_regs_bank_release.code_bank};
  assign release_table_bank = {pool_regs_bank_release.table_set, pool_regs_bank_release.table_bank};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      code_uses_q  <= '0;
      table_uses_q <= '0;
    end else begin
      for (int unsigned b = 0; b < CODE_BANKS; b++) begin
        code_uses_q[b] <= code_uses_q[b]
            + INFLIGHT_W'(cellin_regs_bank_admit.valid && (admit_code_bank == BANK_W'(b)))
            - INFLIGHT_W'(pool_regs_bank_release.valid && (release_code_bank == BANK_W'(b)));
        table_uses_q[b] <= table_uses_q[b]
            + INFLIGHT_W'(cellin_regs_bank_admit.valid && (admit_table_bank == BANK_W'(b)))
            - INFLIGHT_W'(pool_regs_bank_release.valid && (release_table_bank == BANK_W'(b)));
      end
    end
  end

  a_code_release_in_use :
  assert property (@(posedge clk) disable iff (!rst_n)
      pool_regs_bank_release.valid |->
      ((code_uses_q[release_code_bank] != '0)
       || (cellin_regs_bank_admit.valid && (admit_code_bank == release_code_bank))));

  a_table_release_in_use :
  assert property (@(posedge clk) disable iff (!rst_n)
      pool_regs_bank_release.valid |->
      ((table_uses_q[release_table_bank] != '0)
       || (cellin_regs_bank_admit.valid && (admit_table_bank == release_table_bank))));

  a_code_count_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      cellin_regs_bank_admit.valid |-> (code_uses_q[admit_code_bank] != '1));

endmodule

bind mgz_regs mgz_regs_chk #(
    .STREAMS(STREAMS)
) u_regs_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .s_axil_awaddr         (s_axil_awaddr),
    .s_axil_awvalid        (s_axil_awvalid),
    .s_axil_awready        (s_axil_awready),
    .s_axil_wdata          (s_axil_wdata),
    .s_axil_wstrb          (s_axil_wstrb),
    .s_axil_wvalid         (s_axil_wvalid),
    .s_axil_wready         (s_axil_wready),
    .s_axil_bresp          (s_axil_bresp),
    .s_axil_bvalid         (s_axil_bvalid),
    .s_axil_bready         (s_axil_bready),
    .s_axil_araddr         (s_axil_araddr),
    .s_axil_arvalid        (s_axil_arvalid),
    .s_axil_arready        (s_axil_arready),
    .s_axil_rdata          (s_axil_rdata),
    .s_axil_rresp          (s_axil_rresp),
    .s_axil_rvalid         (s_axil_rvalid),
    .s_axil_rready         (s_axil_rready),
    .regs_all_stream_cfg   (regs_all_stream_cfg),
    .cellin_regs_bank_admit(cellin_regs_bank_admit),
    .pool_regs_bank_release(pool_regs_bank_release),
    .regs_pool_rb_valid    (regs_pool_rb_valid),
    .regs_pool_rb_req      (regs_pool_rb_req),
    .pool_regs_rb_ready    (pool_regs_rb_ready)
);
