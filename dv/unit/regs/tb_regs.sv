`timescale 1ns / 1ps

module tb_regs
  import mgz_pkg::*;
#(
    parameter int unsigned STREAMS = 8,
    parameter int unsigned SLOTS = 6,
    parameter int unsigned LANES = 360,
    parameter int unsigned CHIEN_PAR = 90
);

  // register map of the testbench package, checked against the C header
  localparam logic [19:0] A_ID = 20'(tb_pkg::REG_ID);
  localparam logic [19:0] A_BUILD = 20'(tb_pkg::REG_BUILD);
  localparam logic [19:0] A_CTRL = 20'(tb_pkg::REG_CTRL);
  localparam logic [19:0] A_STATUS = 20'(tb_pkg::REG_STATUS);
  localparam logic [19:0] A_ERR_CAUSE = 20'(tb_pkg::REG_ERR_CAUSE);
  localparam logic [19:0] A_ERR_ENABLE = 20'(tb_pkg::REG_ERR_ENABLE);
  localparam logic [19:0] A_REFUSED = 20'(tb_pkg::REG_REFUSED_WRITES);
  localparam logic [19:0] A_VERSION = 20'(tb_pkg::REG_VERSION);
  localparam logic [19:0] A_CODE_COMMIT = 20'(tb_pkg::REG_CODE_COMMIT);
  localparam logic [19:0] A_TABLE_COMMIT = 20'(tb_pkg::REG_TABLE_COMMIT);
  localparam logic [19:0] A_CODE_ACTIVE = 20'(tb_pkg::REG_CODE_ACTIVE);
  localparam logic [19:0] A_TABLE_ACTIVE = 20'(tb_pkg::REG_TABLE_ACTIVE);
  localparam logic [19:0] A_SAT_GAP = 20'(tb_pkg::REG_SAT_GAP_TIMEOUT);
  localparam logic [19:0] A_RB_SELECT = 20'(tb_pkg::REG_RB_SELECT);
  localparam logic [19:0] A_RB_DATA = 20'(tb_pkg::REG_RB_DATA);
  localparam logic [31:0] ID_VALUE = tb_pkg::ID_VALUE;
  localparam logic [31:0] VERSION_1_1 = tb_pkg::VERSION_VALUE;
  localparam logic [1:0] OKAY = tb_pkg::RESP_OKAY;
  localparam logic [1:0] SLVERR = tb_pkg::RESP_SLVERR;
  localparam logic [1:0] DECERR = tb_pkg::RESP_DECERR;
  localparam logic [31:0] RB_SELECT_BITS = tb_pkg::RB_SELECT_WORD_MASK
      | tb_pkg::RB_SELECT_GROUP_MASK | tb_pkg::RB_SELECT_SUBSLOT_MASK | tb_pkg::RB_SELECT_HD_MASK;

  localparam logic [31:0] SC_CTRL_BITS = tb_pkg::SCTRL_ENABLE | tb_pkg::SCTRL_SATELLITE
      | tb_pkg::SCTRL_BYPASS | tb_pkg::SCTRL_PAUSE;
  localparam logic [31:0] SC_ITER_BITS = tb_pkg::SC_ITER_CAP_MASK | tb_pkg::SC_ITER_BUDGET_MASK;
  localparam logic [31:0] SC_IRQ_COAL_BITS = tb_pkg::SC_IRQ_COAL_COUNT_MASK
      | tb_pkg::SC_IRQ_COAL_TIMEOUT_MASK;
  localparam logic [31:0] MODCOD_BITS = tb_pkg::MODCOD_CODE_SLOT_MASK
      | tb_pkg::MODCOD_TABLE_SET_MASK | tb_pkg::MODCOD_VALID_MASK;
  localparam int unsigned SC_COUNTERS = 8 + tb_pkg::DROP_CAUSES;

  typedef struct {
    logic [8:0]  offset;
    logic [31:0] mask;
    logic [31:0] reset;
  } rw_reg_t;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #1 clk = ~clk;

  int unsigned cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // register slave
  logic [REG_ADDR_W-1:0] awaddr = '0;
  logic awvalid = 1'b0;
  logic awready;
  logic [31:0] wdata = '0;
  logic [3:0] wstrb = '0;
  logic wvalid = 1'b0;
  logic wready;
  logic [1:0] bresp;
  logic bvalid;
  logic bready = 1'b0;
  logic [REG_ADDR_W-1:0] araddr = '0;
  logic arvalid = 1'b0;
  logic arready;
  logic [31:0] rdata;
  logic [1:0] rresp;
  logic rvalid;
  logic rready = 1'b0;

  // unit side
  mgz_global_cfg_t global_cfg;
  mgz_stream_cfg_t [STREAMS-1:0] stream_cfg;
  logic [CODE_W-1:0] code_slot = '0;
  mgz_code_hdr_t code_hdr;
  logic code_bank;
  logic [TSET_W-1:0] table_set = '0;
  logic table_bank;
  logic [MODCOD_W-1:0] modcod = '0;
  mgz_modcod_entry_t modcod_entry;
  logic tbl_rd_valid = 1'b0;
  logic [TSET_W+TWORD_W:0] tbl_rd_addr = '0;
  logic [31:0] tbl_rd_data;
  mgz_bank_use_t bank_admit = '0;
  mgz_bank_use_t bank_release = '0;
  logic [STREAMS-1:0][INDEX_W-1:0] desc_rd_index = '0;
  logic [STREAMS-1:0][INDEX_W-1:0] next_index = '0;
  logic sat_reset = 1'b0;
  logic [STREAMS-1:0] ring_error = '0;
  logic [STREAMS-1:0] cellin_busy = '0;
  logic cellin_idle = 1'b1;
  mgz_stat_evt_t [1:0] cellin_evt = '0;
  mgz_err_t cellin_err = '0;
  mgz_err_t bitdi_err = '0;
  logic desc_rd_valid = 1'b0;
  logic [DESC_ADDR_W-1:0] desc_rd_addr = '0;
  mgz_desc_t desc_rd_data;
  mgz_stat_evt_t [1:0] seq_evt = '0;
  mgz_err_t seq_err = '0;
  logic seq_idle = 1'b1;
  mgz_stat_evt_t bch_evt = '0;
  logic [STREAMS-1:0][INDEX_W-1:0] out_wr_index = '0;
  logic [STREAMS-1:0] out_complete = '0;
  mgz_stat_evt_t out_evt = '0;
  mgz_err_t out_err = '0;
  logic out_idle = 1'b1;
  logic rb_valid;
  mgz_readback_req_t rb_req;
  logic rb_ready = 1'b0;
  logic rb_rvalid = 1'b0;
  logic [31:0] rb_rdata = '0;
  logic [STREAMS-1:0] pool_busy = '0;
  logic pool_idle = 1'b1;
  logic [STREAMS-1:0] irq_stream;
  logic irq_error;

  mgz_regs #(
      .STREAMS  (STREAMS),
      .SLOTS    (SLOTS),
      .LANES    (LANES),
      .CHIEN_PAR(CHIEN_PAR)
  ) dut (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .s_axil_awaddr            (awaddr),
      .s_axil_awprot            (3'b000),
      .s_axil_awvalid           (awvalid),
      .s_axil_awready           (awready),
      .s_axil_wdata             (wdata),
      .s_axil_wstrb             (wstrb),
      .s_axil_wvalid            (wvalid),
      .s_axil_wready            (wready),
      .s_axil_bresp             (bresp),
      .s_axil_bvalid            (bvalid),
      .s_axil_bready            (bready),
      .s_axil_araddr            (araddr),
      .s_axil_arprot            (3'b000),
      .s_axil_arvalid           (arvalid),
      .s_axil_arready           (arready),
      .s_axil_rdata             (rdata),
      .s_axil_rresp             (rresp),
      .s_axil_rvalid            (rvalid),
      .s_axil_rready            (rready),
      .regs_all_global_cfg      (global_cfg),
      .regs_all_stream_cfg      (stream_cfg),
      .cellin_regs_code_slot    (code_slot),
      .regs_cellin_code_hdr     (code_hdr),
      .regs_cellin_code_bank    (code_bank),
      .cellin_regs_table_set    (table_set),
      .regs_cellin_table_bank   (table_bank),
      .cellin_regs_modcod       (modcod),
      .regs_cellin_modcod_entry (modcod_entry),
      .cellin_regs_tbl_rd_valid (tbl_rd_valid),
      .cellin_regs_tbl_rd_addr  (tbl_rd_addr),
      .regs_cellin_tbl_rd_data  (tbl_rd_data),
      .cellin_regs_bank_admit   (bank_admit),
      .pool_regs_bank_release   (bank_release),
      .cellin_regs_desc_rd_index(desc_rd_index),
      .cellin_regs_next_index   (next_index),
      .cellin_regs_sat_reset    (sat_reset),
      .cellin_regs_ring_error   (ring_error),
      .cellin_regs_stream_busy  (cellin_busy),
      .cellin_regs_idle         (cellin_idle),
      .cellin_regs_evt          (cellin_evt),
      .cellin_regs_err          (cellin_err),
      .bitdi_regs_err           (bitdi_err),
      .seq_regs_desc_rd_valid   (desc_rd_valid),
      .seq_regs_desc_rd_addr    (desc_rd_addr),
      .regs_seq_desc_rd_data    (desc_rd_data),
      .seq_regs_evt             (seq_evt),
      .seq_regs_err             (seq_err),
      .seq_regs_idle            (seq_idle),
      .bch_regs_evt             (bch_evt),
      .out_regs_wr_index        (out_wr_index),
      .out_regs_complete        (out_complete),
      .out_regs_evt             (out_evt),
      .out_regs_err             (out_err),
      .out_regs_idle            (out_idle),
      .regs_pool_rb_valid       (rb_valid),
      .regs_pool_rb_req         (rb_req),
      .pool_regs_rb_ready       (rb_ready),
      .pool_regs_rb_rvalid      (rb_rvalid),
      .pool_regs_rb_rdata       (rb_rdata),
      .pool_regs_stream_busy    (pool_busy),
      .pool_regs_idle           (pool_idle),
      .irq_stream               (irq_stream),
      .irq_error                (irq_error)
  );

  // pool readback model: takes the request after a delay and answers with a
  // word derived from the request
  bit rb_hold = 1'b0;
  int unsigned rb_delay = 0;

  function automatic logic [31:0] rb_word(mgz_readback_req_t req);
    return 32'hA500_0000 ^ {7'b0, req.hard_decisions, 4'b0, req.subslot, req.group, req.word};
  endfunction

  initial begin
    mgz_readback_req_t taken;
    forever begin
      @(negedge clk);
      rb_ready  = 1'b0;
      rb_rvalid = 1'b0;
      if (rb_valid && !rb_hold) begin
        repeat (rb_delay) @(negedge clk);
        rb_ready = 1'b1;
        taken = rb_req;
        @(negedge clk);
        rb_ready = 1'b0;
        repeat (rb_delay + 1) @(negedge clk);
        rb_rvalid = 1'b1;
        rb_rdata  = rb_word(taken);
      end
    end
  end

  // results
  int n_pass = 0;
  int n_fail = 0;
  string test_name;
  int error_count;

  task automatic begin_test(string name);
    test_name   = name;
    error_count = 0;
  endtask

  task automatic check(bit ok, string what);
    if (!ok) begin
      error_count++;
      if (error_count <= 10) $display("  %s: %s", test_name, what);
    end
  endtask

  task automatic end_test();
    if (error_count == 0) begin
      n_pass++;
      $display("PASS %s", test_name);
    end else begin
      n_fail++;
      $display("FAIL %s: %0d errors", test_name, error_count);
    end
  endtask

  // axi4-lite master
  int unsigned resp_delay_max = 3;

  task automatic settle();
    #0.5;
  endtask

  task automatic reg_write_strb(input logic [19:0] addr, input logic [31:0] data,
                                input logic [3:0] strb, output logic [1:0] resp);
    @(negedge clk);
    awaddr  = addr;
    awvalid = 1'b1;
    wdata   = data;
    wstrb   = strb;
    wvalid  = 1'b1;
    forever begin
      settle();
      if (awready && wready) break;
      @(negedge clk);
    end
    @(negedge clk);
    awvalid = 1'b0;
    wvalid  = 1'b0;
    repeat ($urandom_range(resp_delay_max)) @(negedge clk);
    bready = 1'b1;
    forever begin
      settle();
      if (bvalid) break;
      @(negedge clk);
    end
    resp = bresp;
    @(negedge clk);
    bready = 1'b0;
  endtask

  task automatic reg_write(input logic [19:0] addr, input logic [31:0] data,
                           output logic [1:0] resp);
    reg_write_strb(addr, data, 4'b1111, resp);
  endtask

  task automatic reg_read(input logic [19:0] addr, output logic [31:0] data,
                          output logic [1:0] resp);
    @(negedge clk);
    araddr  = addr;
    arvalid = 1'b1;
    forever begin
      settle();
      if (arready) break;
      @(negedge clk);
    end
    @(negedge clk);
    arvalid = 1'b0;
    repeat ($urandom_range(resp_delay_max)) @(negedge clk);
    rready = 1'b1;
    forever begin
      settle();
      if (rvalid) break;
      @(negedge clk);
    end
    data = rdata;
    resp = rresp;
    @(negedge clk);
    rready = 1'b0;
  endtask

  task automatic write_ok(input logic [19:0] addr, input logic [31:0] data);
    logic [1:0] resp;
    reg_write(addr, data, resp);
    check(resp == OKAY, $sformatf("write 0x%05h: resp %0d, expected OKAY", addr, resp));
  endtask

  task automatic write_expect(input logic [19:0] addr, input logic [31:0] data,
                              input logic [1:0] expected);
    logic [1:0] resp;
    reg_write(addr, data, resp);
    check(resp == expected, $sformatf("write 0x%05h: resp %0d, expected %0d", addr, resp, expected
          ));
  endtask

  task automatic read_expect(input logic [19:0] addr, input logic [31:0] expected);
    logic [31:0] data;
    logic [ 1:0] resp;
    reg_read(addr, data, resp);
    check(resp == OKAY, $sformatf("read 0x%05h: resp %0d", addr, resp));
    check(data == expected, $sformatf("read 0x%05h: 0x%08h, expected 0x%08h", addr, data, expected
          ));
  endtask

  function automatic logic [19:0] stream_addr(int unsigned s, int unsigned offset);
    return 20'(tb_pkg::stream_reg(s, offset));
  endfunction

  // statistics counters of a stream context, the drop counters last
  function automatic int unsigned counter_offset(int unsigned counter);
    int unsigned offsets[8] = '{
        tb_pkg::SC_FRAMES_IN,
        tb_pkg::SC_FRAMES_OUT,
        tb_pkg::SC_ITERATIONS,
        tb_pkg::SC_NONCONVERGED,
        tb_pkg::SC_BCH_CORRECTED,
        tb_pkg::SC_BCH_FAILED,
        tb_pkg::SC_FRAME_ERRORS,
        tb_pkg::SC_RECORDS_LOST
    };
    if (counter < 8) return offsets[counter];
    return tb_pkg::sc_drops_reg(counter - 8);
  endfunction

  // a field of a register word
  function automatic logic [31:0] field_of(logic [31:0] word, logic [31:0] mask,
                                           int unsigned shift);
    return (word & mask) >> shift;
  endfunction

  // the read-write registers of a stream context with the bits they hold
  function automatic void stream_rw_regs(ref rw_reg_t regs[$]);
    regs.push_back('{offset: 9'(tb_pkg::SC_DESC_BASE_LO), mask: tb_pkg::SC_DESC_BASE_LO_MASK,
                   reset: 0});
    regs.push_back('{offset: 9'(tb_pkg::SC_DESC_BASE_HI), mask: tb_pkg::SC_BASE_HI_MASK, reset: 0
                   });
    regs.push_back('{offset: 9'(tb_pkg::SC_DESC_SIZE), mask: tb_pkg::SC_SIZE_MASK, reset: 0});
    regs.push_back('{offset: 9'(tb_pkg::SC_DESC_WR), mask: tb_pkg::SC_INDEX_MASK, reset: 0});
    regs.push_back('{offset: 9'(tb_pkg::SC_OUT_BASE_LO), mask: tb_pkg::SC_OUT_BASE_LO_MASK,
                   reset: 0});
    regs.push_back('{offset: 9'(tb_pkg::SC_OUT_BASE_HI), mask: tb_pkg::SC_BASE_HI_MASK, reset: 0
                   });
    regs.push_back('{offset: 9'(tb_pkg::SC_OUT_SIZE), mask: tb_pkg::SC_SIZE_MASK, reset: 0});
    regs.push_back('{offset: 9'(tb_pkg::SC_OUT_RD), mask: tb_pkg::SC_INDEX_MASK, reset: 0});
    regs.push_back('{offset: 9'(tb_pkg::SC_NOISE_SCALE), mask: tb_pkg::SC_NOISE_SCALE_MASK,
                   reset: tb_pkg::SC_NOISE_SCALE_RESET});
    regs.push_back('{offset: 9'(tb_pkg::SC_ITER), mask: SC_ITER_BITS,
                   reset: tb_pkg::SC_ITER_RESET});
    regs.push_back('{offset: 9'(tb_pkg::SC_QUOTA), mask: tb_pkg::SC_QUOTA_MASK,
                   reset: 32'(SLOTS - 1)});
  endfunction

  function automatic logic [19:0] header_addr(int unsigned slot, int unsigned bank,
                                              int unsigned word);
    return 20'(tb_pkg::header_reg(slot, bank, word));
  endfunction

  function automatic logic [19:0] table_addr(int unsigned set, int unsigned bank,
                                             int unsigned word);
    return 20'(tb_pkg::table_reg(set, bank, word));
  endfunction

  function automatic logic [19:0] desc_addr(int unsigned entry);
    return 20'(tb_pkg::desc_reg(entry));
  endfunction

  // bits that a table-set word stores, the union of its fields
  function automatic logic [31:0] table_mask(int unsigned word);
    if (word == tb_pkg::TBL_MOD) begin
      return tb_pkg::TBL_MOD_CLASS_MASK | tb_pkg::TBL_MOD_BITS_MASK | tb_pkg::TBL_MOD_POINTS_MASK
          | tb_pkg::TBL_MOD_SHIFT_MASK;
    end
    if (word == tb_pkg::TBL_QAM) return tb_pkg::TBL_QAM_STEP_MASK;
    if (word == tb_pkg::TBL_ILV) begin
      return tb_pkg::TBL_ILV_MODE_MASK | tb_pkg::TBL_ILV_PARITY_REORDER_MASK
          | tb_pkg::TBL_ILV_COLUMNS_MASK;
    end
    if (word == tb_pkg::TBL_ROWS) return tb_pkg::TBL_ROWS_MASK;
    if (word == tb_pkg::TBL_ROT_I || word == tb_pkg::TBL_ROT_Q) begin
      return tb_pkg::TBL_ROT_FIRST_MASK | tb_pkg::TBL_ROT_SECOND_MASK;
    end
    if (word < tb_pkg::tbl_point_reg(0)) return 32'h0;
    if (word < tb_pkg::tbl_column_reg(0)) begin
      return tb_pkg::TBL_POINT_I_MASK | tb_pkg::TBL_POINT_Q_MASK | tb_pkg::TBL_POINT_LABEL_MASK;
    end
    return tb_pkg::TBL_COLUMN_TWIST_MASK | tb_pkg::TBL_COLUMN_DEMUX_MASK;
  endfunction

  function automatic logic [31:0] header_mask(int unsigned word);
    case (word)
      tb_pkg::HDR_CFG: begin
        return tb_pkg::HDR_CFG_VALID_MASK | tb_pkg::HDR_CFG_SHORT_MASK
            | tb_pkg::HDR_CFG_MS_MODE_MASK | tb_pkg::HDR_CFG_MS_PARAM_MASK | tb_pkg::HDR_CFG_T_MASK;
      end
      tb_pkg::HDR_DESC: return tb_pkg::HDR_DESC_BASE_MASK | tb_pkg::HDR_DESC_COUNT_MASK;
      tb_pkg::HDR_SHAPE: return tb_pkg::HDR_SHAPE_LAYERS_MASK | tb_pkg::HDR_SHAPE_K_GROUPS_MASK;
      tb_pkg::HDR_BCH: return tb_pkg::HDR_BCH_N_BCH_MASK | tb_pkg::HDR_BCH_K_BCH_MASK;
      default: return 32'h0;
    endcase
  endfunction

  // unit stimulus, each for one cycle
  task automatic admit(int unsigned slot, int unsigned cbank, int unsigned set, int unsigned tbank);
    @(negedge clk);
    bank_admit = '{
        valid: 1'b1,
        code_slot: CODE_W'(slot),
        code_bank: cbank[0],
        table_set: TSET_W'(set),
        table_bank: tbank[0]
    };
    @(negedge clk);
    bank_admit = '0;
  endtask

  task automatic release_bank(int unsigned slot, int unsigned cbank, int unsigned set,
                              int unsigned tbank);
    @(negedge clk);
    bank_release = '{
        valid: 1'b1,
        code_slot: CODE_W'(slot),
        code_bank: cbank[0],
        table_set: TSET_W'(set),
        table_bank: tbank[0]
    };
    @(negedge clk);
    bank_release = '0;
  endtask

  function automatic mgz_stat_evt_t evt(mgz_evt_e kind, int unsigned stream, int unsigned amount,
                                        mgz_drop_e cause = DROP_NO_SLOT);
    mgz_stat_evt_t e;
    e.valid  = 1'b1;
    e.kind   = kind;
    e.stream = STREAM_W'(stream);
    e.cause  = cause;
    e.amount = ITER_W'(amount);
    return e;
  endfunction

  // ---------------------------------------------------------------- tests

  task automatic test_reset_values();
    rw_reg_t regs[$];
    begin_test("reset_values");
    read_expect(A_ID, ID_VALUE);
    read_expect(A_BUILD, {8'(CHIEN_PAR), 4'(SLOTS), 4'(STREAMS), 16'(LANES)});
    read_expect(A_CTRL, 0);
    read_expect(A_ERR_CAUSE, 0);
    read_expect(A_ERR_ENABLE, 0);
    read_expect(A_REFUSED, 0);
    read_expect(A_VERSION, VERSION_1_1);
    read_expect(A_CODE_ACTIVE, 0);
    read_expect(A_TABLE_ACTIVE, 0);
    read_expect(A_SAT_GAP, 0);
    read_expect(A_RB_SELECT, 0);
    for (int unsigned b = 0; b < 64; b += 7) begin
      read_expect(20'(tb_pkg::code_inflight_reg(b / 2, b % 2)), 0);
      read_expect(20'(tb_pkg::table_inflight_reg(b / 2, b % 2)), 0);
    end
    for (int unsigned m = 0; m < 128; m += 13) read_expect(20'(tb_pkg::modcod_reg(m)), 0);
    for (int unsigned slot = 0; slot < 32; slot += 5) begin
      for (int unsigned w = 0; w < 8; w++) read_expect(header_addr(slot, slot % 2, w), 0);
    end
    stream_rw_regs(regs);
    for (int unsigned s = 0; s < STREAMS; s++) begin
      read_expect(stream_addr(s, tb_pkg::SC_CTRL), 0);
      foreach (regs[i]) read_expect(stream_addr(s, regs[i].offset), regs[i].reset);
      read_expect(stream_addr(s, tb_pkg::SC_DESC_RD), 0);
      read_expect(stream_addr(s, tb_pkg::SC_OUT_WR), 0);
      read_expect(stream_addr(s, tb_pkg::SC_IRQ_COAL), tb_pkg::SC_IRQ_COAL_RESET);
      read_expect(stream_addr(s, tb_pkg::SC_IRQ_STATUS), 0);
      read_expect(stream_addr(s, tb_pkg::SC_NEXT_INDEX), 0);
      for (int unsigned c = 0; c < SC_COUNTERS; c++)
      read_expect(stream_addr(s, counter_offset(c)), 0);
      check(stream_cfg[s].sat_noise_scale == 16'(tb_pkg::SC_NOISE_SCALE_RESET),
            "cfg noise scale reset");
      check(stream_cfg[s].iter_cap == 8'(field_of(
            tb_pkg::SC_ITER_RESET, tb_pkg::SC_ITER_CAP_MASK, tb_pkg::SC_ITER_CAP_SHIFT
            )) && stream_cfg[s].iter_budget == 8'(field_of(
            tb_pkg::SC_ITER_RESET, tb_pkg::SC_ITER_BUDGET_MASK, tb_pkg::SC_ITER_BUDGET_SHIFT)),
            "cfg iteration reset");
      check(stream_cfg[s].slot_quota == QUOTA_W'(SLOTS - 1), "cfg quota reset");
      check(!stream_cfg[s].enable && !stream_cfg[s].flush, "cfg enable reset");
    end
    check(global_cfg == '0, "global cfg reset");
    check(irq_stream == '0 && !irq_error, "interrupts at reset");
    end_test();
  endtask

  task automatic test_global_rw();
    rw_reg_t regs[$];
    logic [31:0] value;
    begin_test("global_rw");
    regs.push_back('{offset: 9'(A_CTRL), mask: tb_pkg::CTRL_ENABLE_MASK, reset: 0});
    regs.push_back('{offset: 9'(A_ERR_ENABLE), mask: tb_pkg::ERR_ALL_MASK, reset: 0});
    regs.push_back('{offset: 9'(A_SAT_GAP), mask: tb_pkg::SAT_GAP_TIMEOUT_MASK, reset: 0});
    regs.push_back('{offset: 9'(A_RB_SELECT), mask: RB_SELECT_BITS, reset: 0});
    foreach (regs[i]) begin
      for (int k = 0; k < 4; k++) begin
        value = (k == 0) ? 32'hFFFF_FFFF : (k == 1) ? 32'h0 : $urandom;
        write_ok(20'(regs[i].offset), value);
        read_expect(20'(regs[i].offset), value & regs[i].mask);
      end
    end
    write_ok(A_CTRL, 1);
    write_ok(A_SAT_GAP, 32'hAB12_3456);
    check(global_cfg.enable && global_cfg.sat_gap_timeout == 24'h12_3456, "global cfg output");
    write_ok(A_RB_SELECT, 32'h010A_B4FB);
    check(
        rb_req.word == 7'h7B && rb_req.group == 8'h69 && rb_req.subslot == 5'h15
          && rb_req.hard_decisions,
        "readback request fields");
    // read-only registers ignore writes
    write_ok(A_ID, 32'h1234_5678);
    read_expect(A_ID, ID_VALUE);
    write_ok(A_VERSION, 32'hFFFF_FFFF);
    read_expect(A_VERSION, VERSION_1_1);
    write_ok(A_VERSION, 32'h0);
    read_expect(A_VERSION, VERSION_1_1);
    write_ok(A_REFUSED, 32'h55);
    read_expect(A_REFUSED, 0);
    write_ok(A_CTRL, 0);
    write_ok(A_SAT_GAP, 0);
    write_ok(A_ERR_ENABLE, 0);
    end_test();
  endtask

  task automatic test_stream_rw();
    rw_reg_t regs[$];
    logic [31:0] value;
    logic [31:0] written[STREAMS][9'h1FF:0];
    logic [31:0] ctrl;
    begin_test("stream_rw");
    regs.push_back('{offset: 9'(tb_pkg::SC_CTRL), mask: SC_CTRL_BITS, reset: 0});
    stream_rw_regs(regs);
    regs.push_back('{offset: 9'(tb_pkg::SC_IRQ_COAL), mask: SC_IRQ_COAL_BITS,
                   reset: tb_pkg::SC_IRQ_COAL_RESET});
    for (int unsigned s = 0; s < STREAMS; s++) begin
      foreach (regs[i]) begin
        for (int k = 0; k < 3; k++) begin
          value = (k == 0) ? 32'hFFFF_FFFF : $urandom;
          write_ok(stream_addr(s, regs[i].offset), value);
          read_expect(stream_addr(s, regs[i].offset), value & regs[i].mask);
          written[s][regs[i].offset] = value & regs[i].mask;
        end
      end
    end
    // every stream keeps its own values
    for (int unsigned s = 0; s < STREAMS; s++) begin
      foreach (regs[i]) read_expect(stream_addr(s, regs[i].offset), written[s][regs[i].offset]);
      ctrl = written[s][tb_pkg::SC_CTRL];
      check(stream_cfg[s].enable == |(ctrl & tb_pkg::SCTRL_ENABLE), "cfg enable");
      check(stream_cfg[s].source == mgz_lane_e'(|(ctrl & tb_pkg::SCTRL_SATELLITE)), "cfg source");
      check(stream_cfg[s].bypass == |(ctrl & tb_pkg::SCTRL_BYPASS), "cfg bypass");
      check(stream_cfg[s].pause == |(ctrl & tb_pkg::SCTRL_PAUSE), "cfg pause");
      check(stream_cfg[s].desc_ring_base == {8'(field_of(
            written[s][tb_pkg::SC_DESC_BASE_HI], tb_pkg::SC_BASE_HI_MASK, tb_pkg::SC_BASE_HI_SHIFT
            )), written[s][tb_pkg::SC_DESC_BASE_LO]}, "cfg descriptor ring base");
      check(stream_cfg[s].desc_ring_size == 16'(field_of(
            written[s][tb_pkg::SC_DESC_SIZE], tb_pkg::SC_SIZE_MASK, tb_pkg::SC_SIZE_SHIFT)),
            "cfg descriptor ring size");
      check(stream_cfg[s].desc_wr_index == 16'(field_of(
            written[s][tb_pkg::SC_DESC_WR], tb_pkg::SC_INDEX_MASK, tb_pkg::SC_INDEX_SHIFT)),
            "cfg descriptor write index");
      check(stream_cfg[s].out_ring_base == {8'(field_of(
            written[s][tb_pkg::SC_OUT_BASE_HI], tb_pkg::SC_BASE_HI_MASK, tb_pkg::SC_BASE_HI_SHIFT
            )), written[s][tb_pkg::SC_OUT_BASE_LO]}, "cfg output ring base");
      check(stream_cfg[s].out_ring_size == 16'(field_of(
            written[s][tb_pkg::SC_OUT_SIZE], tb_pkg::SC_SIZE_MASK, tb_pkg::SC_SIZE_SHIFT)),
            "cfg output ring size");
      check(stream_cfg[s].out_rd_index == 16'(field_of(
            written[s][tb_pkg::SC_OUT_RD], tb_pkg::SC_INDEX_MASK, tb_pkg::SC_INDEX_SHIFT)),
            "cfg output read index");
      check(stream_cfg[s].sat_noise_scale == 16'(field_of(
            written[s][tb_pkg::SC_NOISE_SCALE],
            tb_pkg::SC_NOISE_SCALE_MASK,
            tb_pkg::SC_NOISE_SCALE_SHIFT
            )), "cfg noise scale");
      check(stream_cfg[s].iter_cap == 8'(field_of(
            written[s][tb_pkg::SC_ITER], tb_pkg::SC_ITER_CAP_MASK, tb_pkg::SC_ITER_CAP_SHIFT)),
            "cfg cap");
      check(stream_cfg[s].iter_budget == 8'(field_of(
            written[s][tb_pkg::SC_ITER], tb_pkg::SC_ITER_BUDGET_MASK, tb_pkg::SC_ITER_BUDGET_SHIFT
            )), "cfg budget");
      check(stream_cfg[s].slot_quota == QUOTA_W'(field_of(
            written[s][tb_pkg::SC_QUOTA], tb_pkg::SC_QUOTA_MASK, tb_pkg::SC_QUOTA_SHIFT)),
            "cfg quota");
      check(!stream_cfg[s].flush, "cfg flush idle");
    end
    // back to reset values for the later tests
    for (int unsigned s = 0; s < STREAMS; s++) begin
      write_ok(stream_addr(s, tb_pkg::SC_CTRL), 0);
      write_ok(stream_addr(s, tb_pkg::SC_IRQ_COAL), tb_pkg::SC_IRQ_COAL_RESET);
    end
    end_test();
  endtask

  task automatic test_flush_pulse();
    int unsigned pulses[STREAMS];
    bit watching = 1'b1;
    begin_test("flush_pulse");
    foreach (pulses[s]) pulses[s] = 0;
    fork
      begin
        while (watching) begin
          @(posedge clk);
          for (int unsigned s = 0; s < STREAMS; s++) if (stream_cfg[s].flush) pulses[s]++;
        end
      end
      begin
        for (int unsigned s = 0; s < STREAMS; s++) begin
          write_ok(stream_addr(s, tb_pkg::SC_FLUSH), tb_pkg::SC_FLUSH_FLUSH_MASK);
          write_ok(stream_addr(s, tb_pkg::SC_FLUSH), 32'h0);
        end
        write_ok(stream_addr(0, tb_pkg::SC_FLUSH), tb_pkg::SC_FLUSH_FLUSH_MASK);
        read_expect(stream_addr(0, tb_pkg::SC_FLUSH), 0);
        repeat (4) @(negedge clk);
        watching = 1'b0;
      end
    join
    for (int unsigned s = 0; s < STREAMS; s++) begin
      check(pulses[s] == ((s == 0) ? 2 : 1), $sformatf("stream %0d flush pulses %0d", s, pulses[s]
            ));
    end
    end_test();
  endtask

  task automatic test_decerr();
    logic [19:0] unmapped[$];
    logic [31:0] data;
    logic [ 1:0] resp;
    begin_test("decode_errors");
    unmapped = '{
        20'h00034,
        20'h0003C,
        20'h00048,
        20'h000FC,
        20'h00300,
        20'h003FC,
        20'h00600,
        20'h007FC,
        20'h02000,
        20'h03FFC,
        20'h08000,
        20'h0FFFC,
        20'h20000,
        20'hFFFFC
    };
    // the words after each group of stream 0's context, and its last word
    unmapped.push_back(stream_addr(0, tb_pkg::SC_STATUS + 4));
    unmapped.push_back(stream_addr(0, tb_pkg::SC_DESC_RD + 4));
    unmapped.push_back(stream_addr(0, tb_pkg::SC_NEXT_INDEX + 4));
    unmapped.push_back(stream_addr(0, tb_pkg::sc_drops_reg(tb_pkg::DROP_CAUSES)));
    unmapped.push_back(stream_addr(1, 0) - 4);
    if (STREAMS < 8) unmapped.push_back(stream_addr(STREAMS, tb_pkg::SC_CTRL));
    foreach (unmapped[i]) begin
      reg_read(unmapped[i], data, resp);
      check(resp == DECERR && data == 0, $sformatf(
            "read 0x%05h: resp %0d data 0x%08h", unmapped[i], resp, data));
      write_expect(unmapped[i], 32'hFFFF_FFFF, DECERR);
    end
    // unaligned and partial-strobe accesses
    reg_read(A_CTRL + 1, data, resp);
    check(resp == DECERR, "unaligned read");
    reg_write_strb(A_CTRL, 32'h1, 4'b0001, resp);
    check(resp == DECERR, "partial strobe write");
    read_expect(A_CTRL, 0);
    reg_read(stream_addr(0, tb_pkg::SC_DESC_SIZE), data, resp);
    reg_write_strb(stream_addr(0, tb_pkg::SC_DESC_SIZE), ~data, 4'b0011, resp);
    check(resp == DECERR, "partial strobe stream write");
    read_expect(stream_addr(0, tb_pkg::SC_DESC_SIZE), data);
    reg_write_strb(header_addr(3, 1, 1), 32'h1234, 4'b1110, resp);
    check(resp == DECERR, "partial strobe header write");
    read_expect(header_addr(3, 1, 1), 0);
    end_test();
  endtask

  task automatic test_modcod();
    logic [31:0] values[128];
    begin_test("modcod_map");
    for (int unsigned m = 0; m < 128; m++) begin
      values[m] = $urandom;
      write_ok(20'(tb_pkg::modcod_reg(m)), values[m]);
    end
    for (int unsigned m = 0; m < 128; m++) begin
      read_expect(20'(tb_pkg::modcod_reg(m)), values[m] & MODCOD_BITS);
      @(negedge clk);
      modcod = MODCOD_W'(m);
      settle();
      check(
          modcod_entry.valid == values[m][31] && modcod_entry.code_slot == values[m][4:0]
            && modcod_entry.table_set == values[m][12:8],
          $sformatf("lookup of modcod %0d", m));
    end
    end_test();
  endtask

  // headers of every slot, written to bank 1 (the shadow bank after reset)
  logic [31:0] header_words[32][2][4];

  task automatic check_lookup(int unsigned slot, int unsigned bank);
    @(negedge clk);
    code_slot = CODE_W'(slot);
    settle();
    check(code_bank == bank[0], $sformatf("active bank of slot %0d", slot));
    check(
        code_hdr.valid == header_words[slot][bank][0][0]
          && code_hdr.is_short == header_words[slot][bank][0][1]
          && code_hdr.ms_mode == mgz_minsum_e'(header_words[slot][bank][0][2])
          && code_hdr.ms_param == header_words[slot][bank][0][7:4]
          && code_hdr.t == header_words[slot][bank][0][11:8]
          && code_hdr.desc_base == header_words[slot][bank][1][13:0]
          && code_hdr.desc_count == header_words[slot][bank][1][30:16]
          && code_hdr.layers == header_words[slot][bank][2][7:0]
          && code_hdr.k_groups == header_words[slot][bank][2][15:8]
          && code_hdr.n_bch == header_words[slot][bank][3][15:0]
          && code_hdr.k_bch == header_words[slot][bank][3][31:16],
        $sformatf("header lookup of slot %0d bank %0d", slot, bank));
  endtask

  task automatic test_code_banks();
    logic [31:0] value;
    begin_test("code_banks");
    for (int unsigned slot = 0; slot < 32; slot++) begin
      for (int unsigned w = 0; w < 4; w++) begin
        header_words[slot][0][w] = 0;
        header_words[slot][1][w] = $urandom & header_mask(w);
      end
      header_words[slot][1][0][0] = 1'b0;
      for (int unsigned w = 0; w < 8; w++) begin
        value = (w < 4) ? header_words[slot][1][w] : $urandom;
        write_ok(header_addr(slot, 1, w), value | ~header_mask(w));
      end
      for (int unsigned w = 0; w < 8; w++) begin
        read_expect(header_addr(slot, 1, w), (w < 4) ? header_words[slot][1][w] : 0);
      end
    end
    // bank 0 is active after reset: its writes are refused
    write_expect(header_addr(7, 0, 1), 32'h0001_0000, SLVERR);
    write_expect(header_addr(7, 0, 5), 32'h0, SLVERR);
    read_expect(header_addr(7, 0, 1), 0);
    read_expect(A_REFUSED, 2);
    read_expect(A_ERR_CAUSE, 32'h1);
    write_ok(A_ERR_CAUSE, 32'h1);
    read_expect(A_ERR_CAUSE, 32'h0);
    check_lookup(7, 0);
    // commit swaps the banks of one slot only
    write_ok(A_CODE_COMMIT, 7);
    read_expect(A_CODE_ACTIVE, 32'h0000_0080);
    check_lookup(7, 1);
    check_lookup(6, 0);
    write_expect(header_addr(7, 1, 0), 32'h1, SLVERR);
    write_ok(header_addr(7, 0, 2), 32'h0000_1234);
    header_words[7][0][2] = 32'h1234;
    write_ok(A_CODE_COMMIT, 7);
    check_lookup(7, 0);
    write_ok(A_CODE_COMMIT, 32'hFFFF_FFE7);
    read_expect(A_CODE_ACTIVE, 32'h0000_0080);
    for (int unsigned slot = 0; slot < 32; slot++) begin
      if (slot != 7) write_ok(A_CODE_COMMIT, slot);
    end
    read_expect(A_CODE_ACTIVE, 32'hFFFF_FFFF);
    read_expect(A_CODE_COMMIT, 0);
    for (int unsigned slot = 0; slot < 32; slot += 3) check_lookup(slot, 1);
    read_expect(A_REFUSED, 3);
    end_test();
  endtask

  task automatic test_inflight();
    begin_test("inflight_counts");
    // all slots active on bank 1, all table sets on bank 0 here
    admit(3, 0, 4, 1);
    admit(3, 0, 4, 1);
    admit(3, 1, 5, 0);
    read_expect(20'(tb_pkg::code_inflight_reg(3, 0)), 2);
    read_expect(20'(tb_pkg::code_inflight_reg(3, 1)), 1);
    read_expect(20'(tb_pkg::table_inflight_reg(4, 1)), 2);
    read_expect(20'(tb_pkg::table_inflight_reg(5, 0)), 1);
    // shadow bank 0 of slot 3 has frames: refused
    write_expect(header_addr(3, 0, 0), 32'h1, SLVERR);
    write_expect(table_addr(4, 1, 0), 32'h1, SLVERR);
    // admission and release on one bank in one cycle
    @(negedge clk);
    bank_admit = '{
        valid: 1'b1,
        code_slot: 5'd3,
        code_bank: 1'b0,
        table_set: 5'd4,
        table_bank: 1'b1
    };
    bank_release = '{
        valid: 1'b1,
        code_slot: 5'd3,
        code_bank: 1'b0,
        table_set: 5'd5,
        table_bank: 1'b0
    };
    @(negedge clk);
    bank_admit   = '0;
    bank_release = '0;
    read_expect(20'(tb_pkg::code_inflight_reg(3, 0)), 2);
    read_expect(20'(tb_pkg::table_inflight_reg(4, 1)), 3);
    read_expect(20'(tb_pkg::table_inflight_reg(5, 0)), 0);
    release_bank(3, 0, 4, 1);
    release_bank(3, 0, 4, 1);
    read_expect(20'(tb_pkg::code_inflight_reg(3, 0)), 0);
    read_expect(20'(tb_pkg::table_inflight_reg(4, 1)), 1);
    write_ok(header_addr(3, 0, 0), 32'h0);
    write_expect(table_addr(4, 1, 0), 32'h1, SLVERR);
    release_bank(3, 1, 4, 1);
    read_expect(20'(tb_pkg::code_inflight_reg(3, 1)), 0);
    read_expect(20'(tb_pkg::table_inflight_reg(4, 1)), 0);
    write_ok(table_addr(4, 1, 0), 32'h0);
    // an admission on the old bank in the cycle a commit takes effect
    fork
      write_ok(A_CODE_COMMIT, 9);
      begin
        forever begin
          @(negedge clk);
          settle();
          if (bvalid) break;
        end
        bank_admit = '{
            valid: 1'b1,
            code_slot: 5'd9,
            code_bank: 1'b1,
            table_set: 5'd0,
            table_bank: 1'b0
        };
        @(negedge clk);
        bank_admit = '0;
      end
    join
    read_expect(A_CODE_ACTIVE, 32'hFFFF_FDFF);
    read_expect(20'(tb_pkg::code_inflight_reg(9, 1)), 1);
    write_expect(header_addr(9, 1, 0), 32'h0, SLVERR);
    release_bank(9, 1, 0, 0);
    write_ok(header_addr(9, 1, 0), 32'h0);
    write_ok(A_CODE_COMMIT, 9);
    header_words[9][1][0] = 0;
    end_test();
  endtask

  // descriptor store
  logic [19:0] desc_model[int unsigned];

  task automatic test_desc_refusal();
    begin_test("descriptor_refusal");
    // slot 2 bank 1 (active): valid, entries 100 .. 149
    write_ok(A_CODE_COMMIT, 2);
    write_ok(header_addr(2, 1, 1), {1'b0, 15'd50, 2'b0, 14'd100});
    write_ok(header_addr(2, 1, 0), 32'h1);
    write_ok(A_CODE_COMMIT, 2);
    // slot 4 bank 0 (shadow, idle): valid, entries 200 .. 209, never protects
    write_ok(header_addr(4, 0, 1), {1'b0, 15'd10, 2'b0, 14'd200});
    write_ok(header_addr(4, 0, 0), 32'h1);
    // slot 5 bank 1 (active) invalid, entries 300 .. 309, never protects
    write_ok(A_CODE_COMMIT, 5);
    write_ok(header_addr(5, 1, 1), {1'b0, 15'd10, 2'b0, 14'd300});
    write_ok(A_CODE_COMMIT, 5);
    write_expect(desc_addr(99), 32'h11, OKAY);
    write_expect(desc_addr(100), 32'h22, SLVERR);
    write_expect(desc_addr(149), 32'h33, SLVERR);
    write_expect(desc_addr(150), 32'h44, OKAY);
    write_expect(desc_addr(205), 32'h55, OKAY);
    write_expect(desc_addr(305), 32'h66, OKAY);
    desc_model[99]  = 20'h11;
    desc_model[150] = 20'h44;
    desc_model[205] = 20'h55;
    desc_model[305] = 20'h66;
    // a frame on the shadow bank of slot 4 protects its range
    admit(4, 0, 0, 0);
    write_expect(desc_addr(200), 32'h77, SLVERR);
    write_expect(desc_addr(209), 32'h77, SLVERR);
    write_expect(desc_addr(210), 32'h88, OKAY);
    desc_model[210] = 20'h88;
    release_bank(4, 0, 0, 0);
    write_expect(desc_addr(209), 32'h99, OKAY);
    desc_model[209] = 20'h99;
    // the top of the store
    write_ok(header_addr(6, 0, 1), {1'b0, 15'd1024, 2'b0, 14'd16383});
    write_ok(header_addr(6, 0, 0), 32'h1);
    write_ok(A_CODE_COMMIT, 6);
    write_expect(desc_addr(16383), 32'h1, SLVERR);
    write_expect(desc_addr(0), 32'hFFFF_FFFF, OKAY);
    desc_model[0] = 20'hFFFFF;
    foreach (desc_model[e]) read_expect(desc_addr(e), 32'(desc_model[e]));
    end_test();
  endtask

  task automatic test_tables();
    logic [31:0] words[64];
    begin_test("table_sets");
    // after reset bank 0 of every set is active
    write_expect(table_addr(3, 0, 0), 32'h1, SLVERR);
    for (int unsigned w = 0; w < 64; w++) begin
      words[w] = $urandom;
      write_ok(table_addr(3, 1, w), words[w]);
    end
    for (int unsigned w = 0; w < 64; w++)
      read_expect(table_addr(3, 1, w), words[w] & table_mask(w));
    write_ok(A_TABLE_COMMIT, 3);
    read_expect(A_TABLE_ACTIVE, 32'h8);
    @(negedge clk);
    table_set = 5'd3;
    settle();
    check(table_bank == 1'b1, "table bank lookup after commit");
    table_set = 5'd2;
    settle();
    check(table_bank == 1'b0, "table bank lookup of another set");
    write_expect(table_addr(3, 1, 8), 32'h1, SLVERR);
    read_expect(table_addr(3, 1, 8), words[8] & table_mask(8));
    write_ok(table_addr(3, 0, 8), 32'h0);
    // cell input reads: data exactly two cycles after the request
    for (int unsigned w = 0; w < 64; w++) begin
      @(negedge clk);
      tbl_rd_valid = 1'b1;
      tbl_rd_addr  = {1'b1, 5'd3, 6'(w)};
      @(negedge clk);
      tbl_rd_valid = 1'b0;
      @(negedge clk);
      check(tbl_rd_data == (words[w] & table_mask(w)), $sformatf("table read word %0d", w));
    end
    end_test();
  endtask

  task automatic test_table_contention();
    logic [31:0] words[64];
    logic [31:0] data;
    logic [1:0] resp;
    logic [31:0] seen[$];
    int unsigned first_read_cycle;
    int unsigned axil_done_cycle;
    begin_test("table_read_contention");
    for (int unsigned w = 0; w < 64; w++) begin
      words[w] = $urandom & table_mask(w);
      write_ok(table_addr(9, 1, w), words[w]);
    end
    // back-to-back reads from the cell input unit while the bus reads the same set
    fork
      begin
        @(negedge clk);
        first_read_cycle = cycle;
        for (int unsigned i = 0; i < 200; i++) begin
          if (i >= 2) seen.push_back(tbl_rd_data);
          tbl_rd_valid = 1'b1;
          tbl_rd_addr  = {1'b1, 5'd9, 6'(i % 64)};
          @(negedge clk);
        end
        seen.push_back(tbl_rd_data);
        tbl_rd_valid = 1'b0;
        @(negedge clk);
        seen.push_back(tbl_rd_data);
      end
      begin
        repeat (5) @(negedge clk);
        reg_read(table_addr(9, 1, 17), data, resp);
        axil_done_cycle = cycle;
      end
    join
    check(resp == OKAY && data == words[17], "bus read of a table word under contention");
    check(axil_done_cycle > first_read_cycle + 200, "bus read waited for the cell input reads");
    check(seen.size() == 200, "read count");
    foreach (seen[i]) begin
      check(seen[i] == words[i%64], $sformatf("cell input read %0d", i));
    end
    end_test();
  endtask

  task automatic test_desc_port();
    logic [31:0] data;
    logic [1:0] resp;
    logic [19:0] seen[$];
    int unsigned done_cycle;
    int unsigned stop_cycle;
    begin_test("descriptor_port");
    for (int unsigned e = 1000; e < 1040; e++) begin
      desc_model[e] = 20'($urandom);
      write_ok(desc_addr(e), {$urandom_range(4095) << 20} | 32'(desc_model[e]));
    end
    for (int unsigned e = 1000; e < 1040; e++) read_expect(desc_addr(e), 32'(desc_model[e]));
    // the sequencer reads every cycle, the bus write and read wait for a free cycle
    fork
      begin
        @(negedge clk);
        for (int unsigned i = 0; i < 150; i++) begin
          if (i >= 2) seen.push_back(desc_rd_data);
          desc_rd_valid = 1'b1;
          desc_rd_addr  = DESC_ADDR_W'(1000 + i % 40);
          @(negedge clk);
        end
        seen.push_back(desc_rd_data);
        desc_rd_valid = 1'b0;
        stop_cycle = cycle;
        @(negedge clk);
        seen.push_back(desc_rd_data);
      end
      begin
        repeat (3) @(negedge clk);
        reg_write(desc_addr(1045), 32'h000A_BCDE, resp);
        check(resp == OKAY, "descriptor write under contention");
        reg_read(desc_addr(1045), data, resp);
        done_cycle = cycle;
        check(resp == OKAY && data == 32'h000A_BCDE, "descriptor read under contention");
      end
    join
    check(done_cycle > stop_cycle, "bus access waited for the sequencer");
    check(seen.size() == 150, "sequencer read count");
    foreach (seen[i]) check(seen[i] == desc_model[1000+i%40], $sformatf("sequencer read %0d", i));
    desc_model[1045] = 20'hABCDE;
    // single reads with gaps
    for (int unsigned e = 1000; e < 1040; e += 3) begin
      @(negedge clk);
      desc_rd_valid = 1'b1;
      desc_rd_addr  = DESC_ADDR_W'(e);
      @(negedge clk);
      desc_rd_valid = 1'b0;
      @(negedge clk);
      check(desc_rd_data == desc_model[e], $sformatf("sequencer single read %0d", e));
    end
    end_test();
  endtask

  task automatic test_statistics();
    int unsigned s;
    int unsigned t;
    logic [31:0] expected[SC_COUNTERS];
    int unsigned admission_causes[5] = '{0, 1, 2, 3, 8};
    begin_test("statistics");
    s = STREAMS - 1;
    t = 0;
    foreach (expected[c]) expected[c] = 0;
    // every source on one counter of one stream in the same cycle
    @(negedge clk);
    cellin_evt[0] = evt(EVT_FRAME_IN, s, 0);
    cellin_evt[1] = evt(EVT_FRAME_IN, s, 0);
    seq_evt[0] = evt(EVT_ITERATIONS, s, 200);
    seq_evt[1] = evt(EVT_ITERATIONS, s, 255);
    bch_evt = evt(EVT_BCH_CORRECTED, s, 12);
    out_evt = evt(EVT_FRAME_OUT, s, 0);
    @(negedge clk);
    cellin_evt = '0;
    seq_evt = '0;
    bch_evt = '0;
    out_evt = '0;
    expected[0] += 2;
    expected[2] += 455;
    expected[4] += 12;
    expected[1] += 1;
    // six events on the same counter, with other streams mixed in
    @(negedge clk);
    cellin_evt[0] = evt(EVT_ITERATIONS, s, 1);
    cellin_evt[1] = evt(EVT_ITERATIONS, s, 2);
    seq_evt[0] = evt(EVT_ITERATIONS, s, 3);
    seq_evt[1] = evt(EVT_ITERATIONS, s, 4);
    bch_evt = evt(EVT_ITERATIONS, s, 5);
    out_evt = evt(EVT_ITERATIONS, t, 6);
    @(negedge clk);
    cellin_evt = '0;
    seq_evt = '0;
    bch_evt = '0;
    out_evt = '0;
    expected[2] += 15;
    // two drops in one cycle, on one cause and on two causes
    for (int unsigned cause = 0; cause < tb_pkg::DROP_CAUSES; cause++) begin
      @(negedge clk);
      cellin_evt[0] = evt(EVT_DROP, s, 0, mgz_drop_e'(cause));
      cellin_evt[1] = evt(EVT_DROP, s, 0, mgz_drop_e'(cause));
      @(negedge clk);
      cellin_evt[1] = evt(EVT_DROP, s, 0, mgz_drop_e'((cause + 1) % tb_pkg::DROP_CAUSES));
      cellin_evt[0] = '0;
      @(negedge clk);
      cellin_evt = '0;
      // a different total for every cause
      for (int unsigned k = 0; k < cause; k++) begin
        cellin_evt[1] = evt(EVT_DROP, s, 0, mgz_drop_e'(cause));
        @(negedge clk);
      end
      cellin_evt = '0;
      expected[8+cause] += 2 + cause;
      expected[8+(cause+1)%tb_pkg::DROP_CAUSES] += 1;
    end
    // index spent by drops before admission (no slot, quota, unmapped, paused, disabled)
    // the remaining kinds
    @(negedge clk);
    seq_evt[0] = evt(EVT_NONCONVERGED, s, 7);
    bch_evt = evt(EVT_BCH_FAILED, s, 9);
    out_evt = evt(EVT_FRAME_ERROR, s, 0);
    @(negedge clk);
    out_evt = evt(EVT_RECORD_LOST, s, 0);
    seq_evt = '0;
    bch_evt = '0;
    @(negedge clk);
    out_evt = '0;
    expected[3] += 1;
    expected[5] += 1;
    expected[6] += 1;
    expected[7] += 1;
    // a counter read in the cycles of its increments loses nothing
    fork
      read_expect(stream_addr(s, counter_offset(0)), expected[0]);
      begin
        repeat (2) @(negedge clk);
        for (int i = 0; i < 12; i++) begin
          cellin_evt[0] = evt(EVT_FRAME_IN, s, 0);
          @(negedge clk);
        end
        cellin_evt = '0;
      end
    join
    expected[0] += 12;
    repeat (4) @(negedge clk);
    for (int unsigned c = 0; c < SC_COUNTERS; c++)
      read_expect(stream_addr(s, counter_offset(c)), expected[c]);
    for (int unsigned c = 0; c < SC_COUNTERS; c++) begin
      read_expect(stream_addr(t, counter_offset(c)), (c == 2) ? 6 : 0);
    end
    end_test();
  endtask

  task automatic test_error_causes();
    mgz_err_t cause;
    begin_test("error_causes");
    write_ok(A_ERR_CAUSE, 32'h7F);
    read_expect(A_ERR_CAUSE, 0);
    @(negedge clk);
    cellin_err.sat_drop   = 1'b1;
    bitdi_err.table_error = 1'b1;
    @(negedge clk);
    cellin_err = '0;
    bitdi_err = '0;
    seq_err.table_error = 1'b1;
    out_err.record_write = 1'b1;
    @(negedge clk);
    seq_err = '0;
    out_err = '0;
    cellin_err.desc_read = 1'b1;
    cellin_err.cell_read = 1'b1;
    cellin_err.sat_protocol = 1'b1;
    @(negedge clk);
    cellin_err = '0;
    read_expect(A_ERR_CAUSE, 32'b111_1110);
    repeat (3) @(negedge clk);
    check(!irq_error, "error interrupt without enable");
    write_ok(A_ERR_ENABLE, 32'h40);
    repeat (2) @(negedge clk);
    check(irq_error, "error interrupt with enable");
    write_ok(A_ERR_CAUSE, 32'h40);
    repeat (2) @(negedge clk);
    check(!irq_error, "error interrupt after clear");
    read_expect(A_ERR_CAUSE, 32'b011_1110);
    // a cause raised in the cycle of its clear stays set
    fork
      write_ok(A_ERR_CAUSE, 32'h7F);
      begin
        @(negedge clk);
        out_err.record_write = 1'b1;
        forever begin
          @(negedge clk);
          settle();
          if (bvalid) break;
        end
        out_err = '0;
      end
    join
    read_expect(A_ERR_CAUSE, 32'h40);
    repeat (2) @(negedge clk);
    check(irq_error, "error interrupt from a cause raised during its clear");
    write_ok(A_ERR_CAUSE, 32'h7F);
    write_ok(A_ERR_ENABLE, 32'h0);
    end_test();
  endtask

  task automatic complete(int unsigned s);
    @(negedge clk);
    out_complete[s] = 1'b1;
    @(negedge clk);
    out_complete[s] = 1'b0;
  endtask

  task automatic test_irq_coalescing();
    int unsigned s;
    int unsigned first;
    int unsigned raised;
    begin_test("irq_coalescing");
    s = STREAMS / 2;
    write_ok(stream_addr(s, tb_pkg::SC_IRQ_COAL), 3 << tb_pkg::SC_IRQ_COAL_COUNT_SHIFT);
    complete(s);
    complete(s);
    repeat (4) @(negedge clk);
    check(!irq_stream[s], "pending before the count is reached");
    read_expect(stream_addr(s, tb_pkg::SC_IRQ_STATUS), 0);
    complete(s);
    repeat (4) @(negedge clk);
    check(irq_stream[s], "pending at the count");
    check(irq_stream == (STREAMS'(1) << s), "only the completing stream raises");
    read_expect(stream_addr(s, tb_pkg::SC_IRQ_STATUS), tb_pkg::SC_IRQ_STATUS_PENDING_MASK);
    write_ok(stream_addr(s, tb_pkg::SC_IRQ_STATUS), tb_pkg::SC_IRQ_STATUS_PENDING_MASK);
    check(!irq_stream[s], "cleared by writing 1");
    // the count restarts after a clear
    complete(s);
    complete(s);
    repeat (4) @(negedge clk);
    check(!irq_stream[s], "count restarts after clear");
    complete(s);
    repeat (4) @(negedge clk);
    check(irq_stream[s], "pending after three more");
    write_ok(stream_addr(s, tb_pkg::SC_IRQ_STATUS), tb_pkg::SC_IRQ_STATUS_PENDING_MASK);
    // timeout after the first completion
    write_ok(stream_addr(s, tb_pkg::SC_IRQ_COAL),
             (40 << tb_pkg::SC_IRQ_COAL_TIMEOUT_SHIFT) | (10 << tb_pkg::SC_IRQ_COAL_COUNT_SHIFT));
    complete(s);
    first  = cycle;
    raised = 0;
    for (int i = 0; i < 80; i++) begin
      @(negedge clk);
      if (irq_stream[s] && raised == 0) raised = cycle;
    end
    check(raised != 0, "timeout raises pending");
    check(raised >= first + 40 && raised <= first + 44, $sformatf(
          "timeout after %0d cycles, expected 40", raised - first));
    write_ok(stream_addr(s, tb_pkg::SC_IRQ_STATUS), tb_pkg::SC_IRQ_STATUS_PENDING_MASK);
    repeat (60) @(negedge clk);
    check(!irq_stream[s], "no timeout without a completion");
    // a count of 0 acts as 1
    write_ok(stream_addr(s, tb_pkg::SC_IRQ_COAL), 32'h0);
    complete(s);
    repeat (4) @(negedge clk);
    check(irq_stream[s], "count 0 acts as 1");
    write_ok(stream_addr(s, tb_pkg::SC_IRQ_STATUS), tb_pkg::SC_IRQ_STATUS_PENDING_MASK);
    write_ok(stream_addr(s, tb_pkg::SC_IRQ_STATUS), 0);
    check(!irq_stream[s], "writing 0 leaves it clear");
    write_ok(stream_addr(s, tb_pkg::SC_IRQ_COAL), tb_pkg::SC_IRQ_COAL_RESET);
    end_test();
  endtask

  task automatic test_status();
    begin_test("status");
    @(negedge clk);
    cellin_idle = 1'b1;
    seq_idle = 1'b1;
    pool_idle = 1'b1;
    out_idle = 1'b1;
    read_expect(A_STATUS, 32'h1);
    @(negedge clk);
    sat_reset = 1'b1;
    read_expect(A_STATUS, 32'h3);
    @(negedge clk);
    sat_reset = 1'b0;
    for (int k = 0; k < 4; k++) begin
      @(negedge clk);
      cellin_idle = (k != 0);
      seq_idle = (k != 1);
      pool_idle = (k != 2);
      out_idle = (k != 3);
      read_expect(A_STATUS, 32'h0);
    end
    @(negedge clk);
    cellin_idle = 1'b1;
    seq_idle = 1'b1;
    pool_idle = 1'b1;
    out_idle = 1'b1;
    for (int unsigned s = 0; s < STREAMS; s++) begin
      @(negedge clk);
      desc_rd_index[s] = 16'(16'h1111 * s + 3);
      next_index[s] = 16'(16'h0707 * s + 5);
      out_wr_index[s] = 16'(16'h0101 * s + 9);
      ring_error[s] = s[0];
      cellin_busy[s] = (s % 3 == 1);
      pool_busy[s] = (s % 3 == 2);
    end
    for (int unsigned s = 0; s < STREAMS; s++) begin
      read_expect(stream_addr(s, tb_pkg::SC_DESC_RD), 32'(16'(16'h1111 * s + 3)));
      read_expect(stream_addr(s, tb_pkg::SC_NEXT_INDEX), 32'(16'(16'h0707 * s + 5)));
      read_expect(stream_addr(s, tb_pkg::SC_OUT_WR), 32'(16'(16'h0101 * s + 9)));
      read_expect(stream_addr(s, tb_pkg::SC_STATUS),
                  (32'(s[0]) << tb_pkg::SC_STATUS_RING_STOPPED_SHIFT)
                  | (32'(s % 3 == 0) << tb_pkg::SC_STATUS_IDLE_SHIFT));
    end
    @(negedge clk);
    ring_error  = '0;
    cellin_busy = '0;
    pool_busy   = '0;
    end_test();
  endtask

  task automatic test_readback();
    logic [31:0] data;
    logic [1:0] resp;
    mgz_readback_req_t req;
    begin_test("pool_readback");
    for (int k = 0; k < 6; k++) begin
      rb_delay = k * 3;
      req.word = 7'($urandom_range(71));
      req.group = 8'($urandom);
      req.subslot = 5'($urandom);
      req.hard_decisions = 1'($urandom);
      write_ok(A_RB_SELECT, {7'b0, req.hard_decisions, 4'b0, req.subslot, req.group, req.word});
      reg_read(A_RB_DATA, data, resp);
      check(resp == OKAY && data == rb_word(req), $sformatf("readback %0d: 0x%08h", k, data));
    end
    rb_delay = 0;
    end_test();
  endtask

  task automatic test_write_first();
    logic [31:0] data;
    logic [ 1:0] rresp_seen;
    logic [ 1:0] bresp_seen;
    begin_test("write_before_read");
    write_ok(stream_addr(0, tb_pkg::SC_DESC_SIZE), 32'h1111);
    for (int k = 0; k < 4; k++) begin
      fork
        reg_write(stream_addr(0, tb_pkg::SC_DESC_SIZE), 32'(16'h2222 + k), bresp_seen);
        reg_read(stream_addr(0, tb_pkg::SC_DESC_SIZE), data, rresp_seen);
      join
      check(bresp_seen == OKAY && rresp_seen == OKAY, "responses");
      check(data == 32'(16'h2222 + k), $sformatf("read after simultaneous write: 0x%08h", data));
    end
    end_test();
  endtask

  // random accesses over the read-write registers of every stream, the
  // modcod map and unmapped addresses, checked against a model of the map
  task automatic test_random_access();
    rw_reg_t regs[$];
    logic [31:0] model[logic [19:0]];
    logic [31:0] mask[logic [19:0]];
    logic [19:0] addr;
    logic [31:0] data;
    logic [1:0] resp;
    int unsigned pick;
    begin_test("random_access");
    stream_rw_regs(regs);
    for (int unsigned s = 0; s < STREAMS; s++) begin
      foreach (regs[i]) begin
        addr = stream_addr(s, regs[i].offset);
        reg_read(addr, data, resp);
        model[addr] = data;
        mask[addr]  = regs[i].mask;
      end
    end
    for (int unsigned m = 0; m < 128; m += 9) begin
      addr = 20'(tb_pkg::modcod_reg(m));
      reg_read(addr, data, resp);
      model[addr] = data;
      mask[addr]  = MODCOD_BITS;
    end
    addr = A_SAT_GAP;
    model[addr] = 0;
    mask[addr] = tb_pkg::SAT_GAP_TIMEOUT_MASK;
    write_ok(addr, 0);
    for (int n = 0; n < 600; n++) begin
      pick = $urandom_range(99);
      if (pick < 8) begin
        addr = 20'h08000 + 20'($urandom_range(16'h1FFF) << 2);
        if ($urandom_range(1) == 1) begin
          write_expect(addr, $urandom, DECERR);
        end else begin
          reg_read(addr, data, resp);
          check(resp == DECERR && data == 0, $sformatf("unmapped read 0x%05h", addr));
        end
      end else begin
        pick = $urandom_range(model.num() - 1);
        foreach (model[a]) begin
          if (pick == 0) addr = a;
          pick--;
        end
        if ($urandom_range(1) == 1) begin
          data = $urandom;
          if ($urandom_range(9) == 0) begin
            reg_write_strb(addr, data, 4'($urandom_range(14)), resp);
            check(resp == DECERR, $sformatf("partial write 0x%05h", addr));
          end else begin
            write_ok(addr, data);
            model[addr] = data & mask[addr];
          end
        end else begin
          read_expect(addr, model[addr]);
        end
      end
    end
    foreach (model[a]) read_expect(a, model[a]);
    end_test();
  endtask

  // reset during an access that waits on the pool, with requests presented
  // through the reset
  task automatic test_reset();
    logic [31:0] data;
    logic [1:0] resp;
    bit seen_ready;
    begin_test("reset_in_access");
    write_ok(A_CTRL, 1);
    write_ok(stream_addr(1, tb_pkg::SC_ITER), 32'h0505);
    rb_hold = 1'b1;
    @(negedge clk);
    araddr  = A_RB_DATA;
    arvalid = 1'b1;
    forever begin
      settle();
      if (arready) break;
      @(negedge clk);
    end
    @(negedge clk);
    arvalid = 1'b0;
    rready  = 1'b1;
    repeat (10) @(negedge clk);
    check(rb_valid, "readback waits on the pool");
    rst_n = 1'b0;
    rb_hold = 1'b0;
    seen_ready = 1'b0;
    awaddr = A_SAT_GAP;
    wdata = 32'h77;
    wstrb = 4'hF;
    awvalid = 1'b1;
    wvalid = 1'b1;
    bready = 1'b1;
    rready = 1'b0;
    repeat (5) begin
      @(negedge clk);
      settle();
      if (awready || wready || arready || bvalid || rvalid) seen_ready = 1'b1;
    end
    check(!seen_ready, "no handshake while in reset");
    // release with the write already presented; it is taken by the handshake
    rst_n = 1'b1;
    forever begin
      settle();
      if (awready) break;
      @(negedge clk);
    end
    @(negedge clk);
    awvalid = 1'b0;
    wvalid  = 1'b0;
    forever begin
      settle();
      if (bvalid) break;
      @(negedge clk);
    end
    check(bresp == OKAY, "write presented through reset");
    @(negedge clk);
    bready = 1'b0;
    read_expect(A_SAT_GAP, 32'h77);
    read_expect(A_CTRL, 0);
    read_expect(stream_addr(1, tb_pkg::SC_ITER), tb_pkg::SC_ITER_RESET);
    read_expect(A_CODE_ACTIVE, 0);
    read_expect(header_addr(2, 1, 0), 0);
    // a read presented through a second reset
    @(negedge clk);
    rst_n = 1'b0;
    araddr = A_SAT_GAP;
    arvalid = 1'b1;
    rready = 1'b1;
    seen_ready = 1'b0;
    repeat (5) begin
      @(negedge clk);
      settle();
      if (awready || wready || arready || bvalid || rvalid) seen_ready = 1'b1;
    end
    check(!seen_ready, "no read handshake while in reset");
    rst_n = 1'b1;
    forever begin
      settle();
      if (arready) break;
      @(negedge clk);
    end
    @(negedge clk);
    arvalid = 1'b0;
    forever begin
      settle();
      if (rvalid) break;
      @(negedge clk);
    end
    check(rresp == OKAY && rdata == 0, "read presented through reset");
    @(negedge clk);
    rready = 1'b0;
    end_test();
  endtask

  initial begin
    if (!$value$plusargs("resp_delay=%d", resp_delay_max)) resp_delay_max = 3;
    // a falling edge, so that the flops see the reset before the first clock
    #0.2 rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    test_reset_values();
    test_global_rw();
    test_stream_rw();
    test_flush_pulse();
    test_decerr();
    test_modcod();
    test_code_banks();
    test_inflight();
    test_desc_refusal();
    test_tables();
    test_table_contention();
    test_desc_port();
    test_statistics();
    test_error_causes();
    test_irq_coalescing();
    test_status();
    test_readback();
    test_write_first();
    test_random_access();
    test_reset();
    $display("regs (STREAMS=%0d SLOTS=%0d): %0d passed, %0d failed", STREAMS, SLOTS, n_pass,
             n_fail);
    if (n_fail != 0) $fatal(1, "regs unit test failed");
    $finish;
  end

  // cycle watchdog
  initial begin
    repeat (400000) @(posedge clk);
    $display("FAIL watchdog: no finish after 400000 cycles");
    $display("regs: %0d passed, %0d failed", n_pass, n_fail + 1);
    $fatal(1, "watchdog");
  end

endmodule
