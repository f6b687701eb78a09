package tb_pkg;

  // axi responses
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_EXOKAY = 2'b01;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;

  // global registers
  localparam int unsigned REG_ID = 'h000;
  localparam int unsigned REG_BUILD = 'h004;
  localparam int unsigned REG_CTRL = 'h008;
  localparam int unsigned REG_STATUS = 'h00C;
  localparam int unsigned REG_ERR_CAUSE = 'h010;
  localparam int unsigned REG_ERR_ENABLE = 'h014;
  localparam int unsigned REG_REFUSED_WRITES = 'h018;
  localparam int unsigned REG_VERSION = 'h01C;
  localparam int unsigned REG_CODE_COMMIT = 'h020;
  localparam int unsigned REG_TABLE_COMMIT = 'h024;
  localparam int unsigned REG_CODE_ACTIVE = 'h028;
  localparam int unsigned REG_TABLE_ACTIVE = 'h02C;
  localparam int unsigned REG_SAT_GAP_TIMEOUT = 'h030;
  localparam int unsigned REG_RB_SELECT = 'h040;
  localparam int unsigned REG_RB_DATA = 'h044;

  localparam logic [31:0] ID_VALUE = 32'h4D47_5A01;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0100;

  // error cause bits
  localparam int unsigned ERRB_REFUSED_WRITE = 0;
  localparam int unsigned ERRB_SAT_DROP = 1;
  localparam int unsigned ERRB_SAT_PROTOCOL = 2;
  localparam int unsigned ERRB_TABLE = 3;
  localparam int unsigned ERRB_CELL_READ = 4;
  localparam int unsigned ERRB_DESC_READ = 5;
  localparam int unsigned ERRB_RECORD_WRITE = 6;

  // stream context offsets
  localparam int unsigned SC_CTRL = 'h000;
  localparam int unsigned SC_FLUSH = 'h004;
  localparam int unsigned SC_STATUS = 'h008;
  localparam int unsigned SC_DESC_BASE_LO = 'h010;
  localparam int unsigned SC_DESC_BASE_HI = 'h014;
  localparam int unsigned SC_DESC_SIZE = 'h018;
  localparam int unsigned SC_DESC_WR = 'h01C;
  localparam int unsigned SC_DESC_RD = 'h020;
  localparam int unsigned SC_OUT_BASE_LO = 'h030;
  localparam int unsigned SC_OUT_BASE_HI = 'h034;
  localparam int unsigned SC_OUT_SIZE = 'h038;
  localparam int unsigned SC_OUT_WR = 'h03C;
  localparam int unsigned SC_OUT_RD = 'h040;
  localparam int unsigned SC_NOISE_SCALE = 'h050;
  localparam int unsigned SC_ITER = 'h054;
  localparam int unsigned SC_QUOTA = 'h058;
  localparam int unsigned SC_IRQ_COAL = 'h060;
  localparam int unsigned SC_IRQ_STATUS = 'h064;
  localparam int unsigned SC_NEXT_INDEX = 'h068;
  localparam int unsigned SC_FRAMES_IN = 'h100;
  localparam int unsigned SC_FRAMES_OUT = 'h104;
  localparam int unsigned SC_ITERATIONS = 'h108;
  localparam int unsigned SC_NONCONVERGED = 'h10C;
  localparam int unsigned SC_BCH_CORRECTED = 'h110;
  localparam int unsigned SC_BCH_FAILED = 'h114;
  localparam int unsigned SC_FRAME_ERRORS = 'h118;
  localparam int unsigned SC_RECORDS_LOST = 'h11C;
  localparam int unsigned SC_DROPS = 'h120;

  // stream CTRL bits
  localparam logic [31:0] SCTRL_ENABLE = 32'h1;
  localparam logic [31:0] SCTRL_SATELLITE = 32'h2;
  localparam logic [31:0] SCTRL_BYPASS = 32'h4;
  localparam logic [31:0] SCTRL_PAUSE = 32'h8;

  // drop causes
  localparam int unsigned DROP_NO_SLOT = 0;
  localparam int unsigned DROP_QUOTA = 1;
  localparam int unsigned DROP_UNMAPPED = 2;
  localparam int unsigned DROP_PAUSED = 3;
  localparam int unsigned DROP_EARLY_START = 4;
  localparam int unsigned DROP_OVERFLOW = 5;
  localparam int unsigned DROP_GAP = 6;
  localparam int unsigned DROP_SAT_RESET = 7;
  localparam int unsigned DROP_DISABLED = 8;
  localparam int unsigned DROP_CAUSES = 9;

  // stop reasons of status word 1
  localparam logic [1:0] STOP_CONVERGED = 2'd0;
  localparam logic [1:0] STOP_CAP = 2'd1;
  localparam logic [1:0] STOP_BUDGET = 2'd2;
  localparam logic [1:0] STOP_NONE = 2'd3;

  localparam int unsigned RECORD_BYTES = 8192;
  localparam int unsigned DESC_ENTRY_BYTES = 32;
  localparam int unsigned CODE_SLOTS = 32;
  localparam int unsigned TABLE_SETS = 32;
  localparam int unsigned MODCOD_ENTRIES = 128;

  function automatic int unsigned stream_reg(int unsigned stream, int unsigned offset);
    return 'h1000 + 'h200 * stream + offset;
  endfunction

  function automatic int unsigned header_reg(int unsigned slot, int unsigned bank,
                                             int unsigned word);
    return 'h800 + 64 * slot + 32 * bank + 4 * word;
  endfunction

  function automatic int unsigned table_reg(int unsigned set, int unsigned bank, int unsigned word);
    return 'h4000 + 256 * (2 * set + bank) + 4 * word;
  endfunction

  function automatic int unsigned code_inflight_reg(int unsigned slot, int unsigned bank);
    return 'h100 + 4 * (2 * slot + bank);
  endfunction

  function automatic int unsigned table_inflight_reg(int unsigned set, int unsigned bank);
    return 'h200 + 4 * (2 * set + bank);
  endfunction

  function automatic int unsigned modcod_reg(int unsigned modcod);
    return 'h400 + 4 * modcod;
  endfunction

  function automatic int unsigned desc_reg(int unsigned entry);
    return 'h10000 + 4 * entry;
  endfunction

  // what a record adds to ITERATIONS and NONCONVERGED; bypass and error
  // records carry STOP_NONE and add nothing
  function automatic int unsigned record_iterations(logic [31:0] status1);
    return status1[9:8] == STOP_NONE ? 0 : 32'(status1[7:0]);
  endfunction

  function automatic bit record_nonconverged(logic [31:0] status1);
    return status1[9:8] == STOP_CAP || status1[9:8] == STOP_BUDGET;
  endfunction

  // pass and fail bookkeeping
  int unsigned error_count = 0;
  int unsigned check_count = 0;
  int unsigned error_print_limit = 40;
  string test_name = "";

  function automatic void tb_error(string message);
    error_count++;
    if (error_count <= error_print_limit) begin
      $display("[%0t] ERROR %s: %s", $time, test_name, message);
    end else if (error_count == error_print_limit + 1) begin
      $display("[%0t] ERROR %s: further errors not printed", $time, test_name);
    end
  endfunction

  function automatic void tb_check(bit condition, string message);
    check_count++;
    if (!condition) tb_error(message);
  endfunction

  function automatic void tb_check_eq(logic [63:0] seen, logic [63:0] expected, string what);
    check_count++;
    if (seen !== expected) begin
      tb_error($sformatf("%s: seen 0x%0h, expected 0x%0h", what, seen, expected));
    end
  endfunction

  function automatic void tb_info(string message);
    $display("[%0t] %s: %s", $time, test_name, message);
  endfunction

endpackage
