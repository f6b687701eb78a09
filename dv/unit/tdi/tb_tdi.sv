`timescale 1ps / 1ps

module tb_tdi #(
    parameter int unsigned STREAMS = 8
);
  import mgz_pkg::*;
  import mgz_tdi_pkg::*;

  localparam int unsigned CORE_PERIOD = 2222;
  localparam longint unsigned WATCHDOG_CYCLES = 40_000_000;
  localparam int unsigned TAKE_ANSWER_CYCLES = 64;
  localparam longint STALL_CYCLES = 100_000;
  localparam int unsigned ERR_CODES = 8;

  // faults of the model's vector files
  localparam int INJECT_COPY_ERROR = 1;
  localparam int INJECT_WRITE_ERROR = 2;
  localparam int INJECT_READ_ERROR = 3;
  localparam int INJECT_SHORT_COPY = 4;

  logic clk = 1'b0;
  logic rst_n;

  always #(CORE_PERIOD / 2) clk = !clk;

  // design ports
  mgz_tdi_cfg_t [STREAMS-1:0] regs_tdi_cfg;
  mgz_tdi_gen_t [TDI_GENERATORS-1:0] regs_tdi_gen;
  logic [TDI_GENERATORS-1:0] regs_tdi_gen_valid;
  logic cellin_tdi_take_valid;
  mgz_tdi_take_t cellin_tdi_take;
  logic [STREAMS-1:0] tdi_cellin_ti_free;
  logic tdi_cellin_take_done;
  logic tdi_cellin_take_copy;
  logic [TDI_ROOM_W-1:0] tdi_cellin_copy_room;
  logic cellin_tdi_copy_reserve;
  logic [TDI_RESERVE_W-1:0] cellin_tdi_copy_beats;
  logic cellin_tdi_copy_valid;
  logic [AXI_DATA_W-1:0] cellin_tdi_copy_data;
  logic cellin_tdi_copy_error;
  logic cellin_tdi_copy_last;
  logic [STREAMS-1:0] pool_tdi_stream_room;
  logic tdi_cellin_offer_valid;
  mgz_tdi_offer_t tdi_cellin_offer;
  logic cellin_tdi_offer_take;
  logic cellin_tdi_offer_done;
  mgz_tdi_outcome_e cellin_tdi_offer_outcome;
  logic tdi_cellin_cell_valid;
  logic [31:0] tdi_cellin_cell;
  logic tdi_cellin_cell_last;
  logic cellin_tdi_cell_ready;
  mgz_bank_use_t tdi_regs_bank_take;
  mgz_bank_use_t tdi_regs_bank_release;
  mgz_tdi_evt_t tdi_regs_evt;

  logic [AXI_ID_W-1:0] m_ddr_awid;
  logic [AXI_ADDR_W-1:0] m_ddr_awaddr;
  logic [7:0] m_ddr_awlen;
  logic [2:0] m_ddr_awsize;
  logic [1:0] m_ddr_awburst;
  logic [3:0] m_ddr_awcache;
  logic [2:0] m_ddr_awprot;
  logic m_ddr_awvalid;
  logic m_ddr_awready;
  logic [AXI_DATA_W-1:0] m_ddr_wdata;
  logic [AXI_DATA_W/8-1:0] m_ddr_wstrb;
  logic m_ddr_wlast;
  logic m_ddr_wvalid;
  logic m_ddr_wready;
  logic [AXI_ID_W-1:0] m_ddr_bid;
  logic [1:0] m_ddr_bresp;
  logic m_ddr_bvalid;
  logic m_ddr_bready;
  logic [AXI_ID_W-1:0] m_ddr_arid;
  logic [AXI_ADDR_W-1:0] m_ddr_araddr;
  logic [7:0] m_ddr_arlen;
  logic [2:0] m_ddr_arsize;
  logic [1:0] m_ddr_arburst;
  logic [3:0] m_ddr_arcache;
  logic [2:0] m_ddr_arprot;
  logic m_ddr_arvalid;
  logic m_ddr_arready;
  logic [AXI_ID_W-1:0] m_ddr_rid;
  logic [AXI_DATA_W-1:0] m_ddr_rdata;
  logic [1:0] m_ddr_rresp;
  logic m_ddr_rlast;
  logic m_ddr_rvalid;
  logic m_ddr_rready;

  mgz_tdi #(
      .STREAMS(STREAMS)
  ) dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .regs_tdi_cfg            (regs_tdi_cfg),
      .regs_tdi_gen            (regs_tdi_gen),
      .regs_tdi_gen_valid      (regs_tdi_gen_valid),
      .cellin_tdi_take_valid   (cellin_tdi_take_valid),
      .cellin_tdi_take         (cellin_tdi_take),
      .tdi_cellin_ti_free      (tdi_cellin_ti_free),
      .tdi_cellin_take_done    (tdi_cellin_take_done),
      .tdi_cellin_take_copy    (tdi_cellin_take_copy),
      .tdi_cellin_copy_room    (tdi_cellin_copy_room),
      .cellin_tdi_copy_reserve (cellin_tdi_copy_reserve),
      .cellin_tdi_copy_beats   (cellin_tdi_copy_beats),
      .cellin_tdi_copy_valid   (cellin_tdi_copy_valid),
      .cellin_tdi_copy_data    (cellin_tdi_copy_data),
      .cellin_tdi_copy_error   (cellin_tdi_copy_error),
      .cellin_tdi_copy_last    (cellin_tdi_copy_last),
      .pool_tdi_stream_room    (pool_tdi_stream_room),
      .tdi_cellin_offer_valid  (tdi_cellin_offer_valid),
      .tdi_cellin_offer        (tdi_cellin_offer),
      .cellin_tdi_offer_take   (cellin_tdi_offer_take),
      .cellin_tdi_offer_done   (cellin_tdi_offer_done),
      .cellin_tdi_offer_outcome(cellin_tdi_offer_outcome),
      .tdi_cellin_cell_valid   (tdi_cellin_cell_valid),
      .tdi_cellin_cell         (tdi_cellin_cell),
      .tdi_cellin_cell_last    (tdi_cellin_cell_last),
      .cellin_tdi_cell_ready   (cellin_tdi_cell_ready),
      .tdi_regs_bank_take      (tdi_regs_bank_take),
      .tdi_regs_bank_release   (tdi_regs_bank_release),
      .tdi_regs_evt            (tdi_regs_evt),
      .m_ddr_awid              (m_ddr_awid),
      .m_ddr_awaddr            (m_ddr_awaddr),
      .m_ddr_awlen             (m_ddr_awlen),
      .m_ddr_awsize            (m_ddr_awsize),
      .m_ddr_awburst           (m_ddr_awburst),
      .m_ddr_awcache           (m_ddr_awcache),
      .m_ddr_awprot            (m_ddr_awprot),
      .m_ddr_awvalid           (m_ddr_awvalid),
      .m_ddr_awready           (m_ddr_awready),
      .m_ddr_wdata             (m_ddr_wdata),
      .m_ddr_wstrb             (m_ddr_wstrb),
      .m_ddr_wlast             (m_ddr_wlast),
      .m_ddr_wvalid            (m_ddr_wvalid),
      .m_ddr_wready            (m_ddr_wready),
      .m_ddr_bid               (m_ddr_bid),
      .m_ddr_bresp             (m_ddr_bresp),
      .m_ddr_bvalid            (m_ddr_bvalid),
      .m_ddr_bready            (m_ddr_bready),
      .m_ddr_arid              (m_ddr_arid),
      .m_ddr_araddr            (m_ddr_araddr),
      .m_ddr_arlen             (m_ddr_arlen),
      .m_ddr_arsize            (m_ddr_arsize),
      .m_ddr_arburst           (m_ddr_arburst),
      .m_ddr_arcache           (m_ddr_arcache),
      .m_ddr_arprot            (m_ddr_arprot),
      .m_ddr_arvalid           (m_ddr_arvalid),
      .m_ddr_arready           (m_ddr_arready),
      .m_ddr_rid               (m_ddr_rid),
      .m_ddr_rdata             (m_ddr_rdata),
      .m_ddr_rresp             (m_ddr_rresp),
      .m_ddr_rlast             (m_ddr_rlast),
      .m_ddr_rvalid            (m_ddr_rvalid),
      .m_ddr_rready            (m_ddr_rready)
  );

  tb_lpddr #(
      .ID_W  (AXI_ID_W),
      .ADDR_W(AXI_ADDR_W),
      .DATA_W(AXI_DATA_W)
  ) u_lpddr (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_ddr_awid   (m_ddr_awid),
      .s_ddr_awaddr (m_ddr_awaddr),
      .s_ddr_awlen  (m_ddr_awlen),
      .s_ddr_awsize (m_ddr_awsize),
      .s_ddr_awburst(m_ddr_awburst),
      .s_ddr_awcache(m_ddr_awcache),
      .s_ddr_awprot (m_ddr_awprot),
      .s_ddr_awvalid(m_ddr_awvalid),
      .s_ddr_awready(m_ddr_awready),
      .s_ddr_wdata  (m_ddr_wdata),
      .s_ddr_wstrb  (m_ddr_wstrb),
      .s_ddr_wlast  (m_ddr_wlast),
      .s_ddr_wvalid (m_ddr_wvalid),
      .s_ddr_wready (m_ddr_wready),
      .s_ddr_bid    (m_ddr_bid),
      .s_ddr_bresp  (m_ddr_bresp),
      .s_ddr_bvalid (m_ddr_bvalid),
      .s_ddr_bready (m_ddr_bready),
      .s_ddr_arid   (m_ddr_arid),
      .s_ddr_araddr (m_ddr_araddr),
      .s_ddr_arlen  (m_ddr_arlen),
      .s_ddr_arsize (m_ddr_arsize),
      .s_ddr_arburst(m_ddr_arburst),
      .s_ddr_arcache(m_ddr_arcache),
      .s_ddr_arprot (m_ddr_arprot),
      .s_ddr_arvalid(m_ddr_arvalid),
      .s_ddr_arready(m_ddr_arready),
      .s_ddr_rid    (m_ddr_rid),
      .s_ddr_rdata  (m_ddr_rdata),
      .s_ddr_rresp  (m_ddr_rresp),
      .s_ddr_rlast  (m_ddr_rlast),
      .s_ddr_rvalid (m_ddr_rvalid),
      .s_ddr_rready (m_ddr_rready)
  );

  // run state
  longint unsigned cycle = 0;
  int unsigned seed = 1;
  int passed = 0;
  int failed = 0;
  int test_errors = 0;
  string current_test = "";
  string vector_dir = "vectors";

  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL %s: cycle watchdog expired", current_test);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "watchdog");
    end
  end

  function automatic void error(string message);
    test_errors++;
    if (test_errors <= 10) $display("  error in %s at cycle %0d: %s", current_test, cycle, message);
  endfunction

  function automatic string err_name(int code);
    case (code)
      ERR_NONE: return "NONE";
      ERR_TABLE: return "TABLE";
      ERR_CELL_READ: return "CELL_READ";
      ERR_CELL_COUNT: return "CELL_COUNT";
      ERR_CODE_INVALID: return "CODE_INVALID";
      ERR_DDR_WRITE: return "DDR_WRITE";
      ERR_DDR_READ: return "DDR_READ";
      default: return $sformatf("code %0d", code);
    endcase
  endfunction

  // a FEC block as the model expects it
  class fec_exp;
    int r;
    int err;
    bit admit;
    int shift;
    logic [31:0] cells[$];
  endclass

  // a TI block of a case, its expectations and its progress
  class ti_blk;
    int index;
    int stream;
    mgz_tdi_take_t take;
    mgz_tdi_cfg_t cfg;
    logic [TDI_GENERATORS-1:0] gen_valid;
    int err;
    int frames;
    int n_cells;
    int n_fec;
    int tile;
    longint written;
    longint written_max;
    longint read;
    int inject;
    longint inject_arg;
    logic [31:0] cells[$];
    fec_exp fec[$];

    // progress
    int entry;
    longint base_bytes;
    bit answered;
    bit copied;
    int beats;
    int reserve_limit;
    int reserved;
    int next_r;
    bit ended;
    bit released;
    bit cut;
    longint end_cycle;
    longint bytes_written;
    longint bytes_read;
  endclass

  logic [TDI_REG_MAX-1:0] gen_taps[TDI_GENERATORS];
  logic [TDI_PERM_W-1:0] gen_perm[TDI_GENERATORS][TDI_REG_MAX];
  ti_blk blocks[$];

  // vector file of one case
  task automatic load_case(string name);
    int fd;
    string token;
    string key;
    int fields[string];
    int n_d;
    int count;
    int value;
    ti_blk blk;
    fec_exp fec;

    blocks.delete();
    fd = $fopen({vector_dir, "/", name, ".txt"}, "r");
    if (fd == 0) begin
      error($sformatf("no vector file %s/%s.txt", vector_dir, name));
      return;
    end
    forever begin
      if ($fscanf(fd, " %s", token) != 1) begin
        error("vector file ends without done");
        break;
      end
      if (token == "done") break;
      if (token == "gen") begin
        void'($fscanf(fd, " %d", n_d));
        void'($fscanf(fd, " %d", value));
        gen_taps[n_d-TDI_ND_MIN] = TDI_REG_MAX'(value);
        for (int j = 0; j < TDI_REG_MAX; j++) begin
          void'($fscanf(fd, " %d", value));
          gen_perm[n_d-TDI_ND_MIN][j] = TDI_PERM_W'(value);
        end
      end else if (token == "block") begin
        fields.delete();
        forever begin
          int split;
          void'($fscanf(fd, " %s", token));
          if (token == "cells") break;
          split = -1;
          for (int i = 0; i < token.len(); i++) if (token[i] == "=") split = i;
          key = token.substr(0, split - 1);
          fields[key] = token.substr(split + 1, token.len() - 1).atoi();
        end
        blk = new();
        blk.index = blocks.size();
        blk.stream = fields["stream"] % STREAMS;
        blk.take = '0;
        blk.take.stream = STREAM_W'(blk.stream);
        blk.take.n_fec = TDI_DESC_NFEC_W'(fields["n_fec"]);
        blk.take.cell_count = TDI_DESC_COUNT_W'(fields["cell_count"]);
        blk.take.code_valid = fields["code_valid"][0];
        blk.take.bits = BPC_W'(fields["bits"]);
        blk.take.frame.code_slot = CODE_W'(fields["code_slot"]);
        blk.take.frame.code_bank = fields["code_bank"][0];
        blk.take.frame.table_set = TSET_W'(fields["table_set"]);
        blk.take.frame.table_bank = fields["table_bank"][0];
        blk.take.frame.modcod = MODCOD_W'(fields["modcod"]);
        blk.take.frame.noise_scale = NOISE_W'(fields["noise_scale"]);
        blk.take.frame.is_short = fields["is_short"][0];
        blk.cfg.region_base = TDI_REGION_W'(fields["region_base"]);
        blk.cfg.region_size = TDI_REGION_W'(fields["region_size"]);
        blk.cfg.cols = TDI_COLS_W'(fields["cols"]);
        blk.gen_valid = TDI_GENERATORS'(fields["gen_valid"]);
        blk.err = fields["err"];
        blk.frames = fields["frames"];
        blk.n_cells = fields["n_cells"];
        blk.n_fec = fields["frames"];
        blk.tile = fields["tile"];
        blk.written = fields["written"];
        blk.written_max = fields["written_max"];
        blk.read = fields["read"];
        blk.inject = fields["inject"];
        blk.inject_arg = fields["inject_arg"];
        void'($fscanf(fd, " %d", count));
        for (int i = 0; i < count; i++) begin
          logic [31:0] word;
          void'($fscanf(fd, " %h", word));
          blk.cells.push_back(word);
        end
        forever begin
          void'($fscanf(fd, " %s", token));
          if (token == "end") break;
          fec = new();
          void'($fscanf(fd, " %d %d %d %d", fec.r, fec.err, value, fec.shift));
          fec.admit = value[0];
          if (fec.admit && fec.err == ERR_NONE) begin
            for (int i = 0; i < blk.n_cells; i++) begin
              logic [31:0] word;
              void'($fscanf(fd, " %h", word));
              fec.cells.push_back(word);
            end
          end
          blk.fec.push_back(fec);
        end
        blk.beats = (blk.cells.size() + CELLS_PER_BEAT - 1) / CELLS_PER_BEAT;
        blk.reserve_limit = blk.beats;
        if (blk.inject == INJECT_SHORT_COPY) blk.reserve_limit = int'(blk.inject_arg);
        blocks.push_back(blk);
      end else begin
        error($sformatf("vector file: unexpected %s", token));
        break;
      end
    end
    $fclose(fd);
    for (int g = 0; g < TDI_GENERATORS; g++) begin
      regs_tdi_gen[g].taps = gen_taps[g];
      for (int j = 0; j < TDI_REG_MAX; j++) regs_tdi_gen[g].perm[j] = gen_perm[g][j];
    end
  endtask

  `include "tb_tdi_agents.svh"

  `include "tb_tdi_tests.svh"

endmodule
