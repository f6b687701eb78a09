package mgz_regs_pkg;

  import mgz_pkg::*;

  localparam logic [31:0] REGS_ID_VALUE = 32'h4D47_5A01;

  localparam int unsigned INFLIGHT_W = 6;
  localparam int unsigned CODE_BANKS = 2 * CODE_SLOTS;
  localparam int unsigned BANK_W = CODE_W + 1;
  localparam int unsigned TABLE_BANKS = 2 * TABLE_SETS;
  localparam int unsigned TBL_ADDR_W = TSET_W + 1 + TWORD_W;
  localparam int unsigned TBL_DEPTH = TABLE_SETS * 2 * TABLE_WORDS;
  localparam int unsigned EVT_SOURCES = 6;
  localparam int unsigned STAT_COUNTERS = 8 + DROP_CAUSES;
  localparam int unsigned STAT_INC_W = 11;
  localparam int unsigned COAL_COUNT_W = 8;
  localparam int unsigned COAL_TIMER_W = 24;
  localparam int unsigned GAP_TIMEOUT_W = 24;
  localparam int unsigned OFFSET_W = 9;
  localparam int unsigned WORD_ADDR_W = 14;

  // a statistics event decoded to the counters it adds to
  typedef struct packed {
    logic valid;
    logic [STREAM_W-1:0] stream;
    logic [STAT_COUNTERS-1:0] counter;
    logic [ITER_W-1:0] amount;
  } mgz_stat_hit_t;

  // axi responses
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;

  typedef enum logic [3:0] {
    REGION_NONE = 4'd0,
    REGION_GLOBAL = 4'd1,
    REGION_CODE_INFLIGHT = 4'd2,
    REGION_TABLE_INFLIGHT = 4'd3,
    REGION_MODCOD = 4'd4,
    REGION_CODE_HDR = 4'd5,
    REGION_STREAM = 4'd6,
    REGION_TABLE = 4'd7,
    REGION_DESC = 4'd8
  } mgz_regs_region_e;

  // global register offsets
  localparam logic [7:0] GLB_ID = 8'h00;
  localparam logic [7:0] GLB_BUILD = 8'h04;
  localparam logic [7:0] GLB_CTRL = 8'h08;
  localparam logic [7:0] GLB_STATUS = 8'h0C;
  localparam logic [7:0] GLB_ERR_CAUSE = 8'h10;
  localparam logic [7:0] GLB_ERR_ENABLE = 8'h14;
  localparam logic [7:0] GLB_REFUSED_WRITES = 8'h18;
  localparam logic [7:0] GLB_VERSION = 8'h1C;
  localparam logic [7:0] GLB_CODE_COMMIT = 8'h20;
  localparam logic [7:0] GLB_TABLE_COMMIT = 8'h24;
  localparam logic [7:0] GLB_CODE_ACTIVE = 8'h28;
  localparam logic [7:0] GLB_TABLE_ACTIVE = 8'h2C;
  localparam logic [7:0] GLB_SAT_GAP_TIMEOUT = 8'h30;
  localparam logic [7:0] GLB_RB_SELECT = 8'h40;
  localparam logic [7:0] GLB_RB_DATA = 8'h44;

  // stream context offsets
  localparam logic [OFFSET_W-1:0] STR_CTRL = 9'h000;
  localparam logic [OFFSET_W-1:0] STR_FLUSH = 9'h004;
  localparam logic [OFFSET_W-1:0] STR_STATUS = 9'h008;
  localparam logic [OFFSET_W-1:0] STR_DESC_BASE_LO = 9'h010;
  localparam logic [OFFSET_W-1:0] STR_DESC_BASE_HI = 9'h014;
  localparam logic [OFFSET_W-1:0] STR_DESC_SIZE = 9'h018;
  localparam logic [OFFSET_W-1:0] STR_DESC_WR = 9'h01C;
  localparam logic [OFFSET_W-1:0] STR_DESC_RD = 9'h020;
  localparam logic [OFFSET_W-1:0] STR_OUT_BASE_LO = 9'h030;
  localparam logic [OFFSET_W-1:0] STR_OUT_BASE_HI = 9'h034;
  localparam logic [OFFSET_W-1:0] STR_OUT_SIZE = 9'h038;
  localparam logic [OFFSET_W-1:0] STR_OUT_WR = 9'h03C;
  localparam logic [OFFSET_W-1:0] STR_OUT_RD = 9'h040;
  localparam logic [OFFSET_W-1:0] STR_NOISE_SCALE = 9'h050;
  localparam logic [OFFSET_W-1:0] STR_ITER = 9'h054;
  localparam logic [OFFSET_W-1:0] STR_QUOTA = 9'h058;
  localparam logic [OFFSET_W-1:0] STR_IRQ_COAL = 9'h060;
  localparam logic [OFFSET_W-1:0] STR_IRQ_STATUS = 9'h064;
  localparam logic [OFFSET_W-1:0] STR_NEXT_INDEX = 9'h068;
  localparam logic [OFFSET_W-1:0] STR_COUNTERS = 9'h100;

  // stream context reset values
  localparam logic [NOISE_W-1:0] NOISE_SCALE_RESET = 16'h0100;
  localparam logic [ITER_W-1:0] ITER_CAP_RESET = 8'h32;
  localparam logic [ITER_W-1:0] ITER_BUDGET_RESET = 8'h0A;
  localparam logic [COAL_COUNT_W-1:0] COAL_COUNT_RESET = 8'h01;

  // writable bits of each table-set word; the rest is stored as zero
  function automatic logic [31:0] table_word_mask(input logic [TWORD_W-1:0] word);
    logic [31:0] mask;
    if (word == 6'd0) begin
      mask = 32'h003F_3FF3;
    end else if (word == 6'd1) begin
      mask = 32'h0000_0FFF;
    end else if (word == 6'd2) begin
      mask = 32'h0000_1F13;
    end else if (word == 6'd3) begin
      mask = 32'h0000_FFFF;
    end else if (word == 6'd4 || word == 6'd5) begin
      mask = 32'h00FF_FFFF;
    end else if (word < 6'd8) begin
      mask = 32'h0000_0000;
    end else if (word < 6'd40) begin
      mask = 32'h1FFF_FFFF;
    end else begin
      mask = 32'h001F_FFFF;
    end
    return mask;
  endfunction

  // statistics counter c counts events of this kind (drops are split by cause)
  function automatic mgz_evt_e counter_kind(input int unsigned counter);
    mgz_evt_e kind;
    case (counter)
      0: kind = EVT_FRAME_IN;
      1: kind = EVT_FRAME_OUT;
      2: kind = EVT_ITERATIONS;
      3: kind = EVT_NONCONVERGED;
      4: kind = EVT_BCH_CORRECTED;
      5: kind = EVT_BCH_FAILED;
      6: kind = EVT_FRAME_ERROR;
      7: kind = EVT_RECORD_LOST;
      default: kind = EVT_DROP;
    endcase
    return kind;
  endfunction

  function automatic logic global_offset_mapped(input logic [7:0] offset);
    logic mapped;
    case (offset)
      GLB_ID, GLB_BUILD, GLB_CTRL, GLB_STATUS, GLB_ERR_CAUSE, GLB_ERR_ENABLE, GLB_REFUSED_WRITES,
      GLB_VERSION, GLB_CODE_COMMIT, GLB_TABLE_COMMIT, GLB_CODE_ACTIVE, GLB_TABLE_ACTIVE,
      GLB_SAT_GAP_TIMEOUT, GLB_RB_SELECT, GLB_RB_DATA:
      mapped = 1'b1;
      default: mapped = 1'b0;
    endcase
    return mapped;
  endfunction

  function automatic logic stream_offset_mapped(input logic [OFFSET_W-1:0] offset);
    logic mapped;
    case (offset)
      STR_CTRL, STR_FLUSH, STR_STATUS, STR_DESC_BASE_LO, STR_DESC_BASE_HI, STR_DESC_SIZE,
      STR_DESC_WR, STR_DESC_RD, STR_OUT_BASE_LO, STR_OUT_BASE_HI, STR_OUT_SIZE, STR_OUT_WR,
      STR_OUT_RD, STR_NOISE_SCALE, STR_ITER, STR_QUOTA, STR_IRQ_COAL, STR_IRQ_STATUS,
      STR_NEXT_INDEX:
      mapped = 1'b1;
      default: mapped = (offset >= STR_COUNTERS) && (offset < STR_COUNTERS + 9'(4 * STAT_COUNTERS));
    endcase
    return mapped;
  endfunction

endpackage
