package tb_pkg;

  // axi responses
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_EXOKAY = 2'b01;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;

  // mask of the field [msb:lsb], as the register tables give it
  function automatic logic [31:0] field_mask(int unsigned msb, int unsigned lsb);
    return 32'(((64'(1) << (msb - lsb + 1)) - 64'(1)) << lsb);
  endfunction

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

  // global register fields
  localparam int unsigned BUILD_LANES_SHIFT = 0;
  localparam logic [31:0] BUILD_LANES_MASK = field_mask(15, 0);
  localparam int unsigned BUILD_STREAMS_SHIFT = 16;
  localparam logic [31:0] BUILD_STREAMS_MASK = field_mask(19, 16);
  localparam int unsigned BUILD_SLOTS_SHIFT = 20;
  localparam logic [31:0] BUILD_SLOTS_MASK = field_mask(23, 20);
  localparam int unsigned BUILD_CHIEN_PAR_SHIFT = 24;
  localparam logic [31:0] BUILD_CHIEN_PAR_MASK = field_mask(31, 24);

  localparam int unsigned VERSION_PATCH_SHIFT = 0;
  localparam logic [31:0] VERSION_PATCH_MASK = field_mask(7, 0);
  localparam int unsigned VERSION_MINOR_SHIFT = 8;
  localparam logic [31:0] VERSION_MINOR_MASK = field_mask(15, 8);
  localparam int unsigned VERSION_MAJOR_SHIFT = 16;
  localparam logic [31:0] VERSION_MAJOR_MASK = field_mask(23, 16);

  localparam int unsigned CTRL_ENABLE_SHIFT = 0;
  localparam logic [31:0] CTRL_ENABLE_MASK = field_mask(0, 0);

  localparam int unsigned STATUS_IDLE_SHIFT = 0;
  localparam logic [31:0] STATUS_IDLE_MASK = field_mask(0, 0);
  localparam int unsigned STATUS_SAT_RESET_SHIFT = 1;
  localparam logic [31:0] STATUS_SAT_RESET_MASK = field_mask(1, 1);

  localparam int unsigned CODE_COMMIT_SLOT_SHIFT = 0;
  localparam logic [31:0] CODE_COMMIT_SLOT_MASK = field_mask(4, 0);
  localparam int unsigned TABLE_COMMIT_SET_SHIFT = 0;
  localparam logic [31:0] TABLE_COMMIT_SET_MASK = field_mask(4, 0);

  localparam int unsigned SAT_GAP_TIMEOUT_SHIFT = 0;
  localparam logic [31:0] SAT_GAP_TIMEOUT_MASK = field_mask(23, 0);

  localparam int unsigned RB_SELECT_WORD_SHIFT = 0;
  localparam logic [31:0] RB_SELECT_WORD_MASK = field_mask(6, 0);
  localparam int unsigned RB_SELECT_GROUP_SHIFT = 7;
  localparam logic [31:0] RB_SELECT_GROUP_MASK = field_mask(14, 7);
  localparam int unsigned RB_SELECT_SUBSLOT_SHIFT = 15;
  localparam logic [31:0] RB_SELECT_SUBSLOT_MASK = field_mask(19, 15);
  localparam int unsigned RB_SELECT_HD_SHIFT = 24;
  localparam logic [31:0] RB_SELECT_HD_MASK = field_mask(24, 24);

  // error cause bits
  localparam int unsigned ERRB_REFUSED_WRITE = 0;
  localparam int unsigned ERRB_SAT_DROP = 1;
  localparam int unsigned ERRB_SAT_PROTOCOL = 2;
  localparam int unsigned ERRB_TABLE = 3;
  localparam int unsigned ERRB_CELL_READ = 4;
  localparam int unsigned ERRB_DESC_READ = 5;
  localparam int unsigned ERRB_RECORD_WRITE = 6;

  localparam logic [31:0] ERR_REFUSED_WRITE_MASK = field_mask(0, 0);
  localparam logic [31:0] ERR_SAT_DROP_MASK = field_mask(1, 1);
  localparam logic [31:0] ERR_SAT_PROTOCOL_MASK = field_mask(2, 2);
  localparam logic [31:0] ERR_TABLE_MASK = field_mask(3, 3);
  localparam logic [31:0] ERR_CELL_READ_MASK = field_mask(4, 4);
  localparam logic [31:0] ERR_DESC_READ_MASK = field_mask(5, 5);
  localparam logic [31:0] ERR_RECORD_WRITE_MASK = field_mask(6, 6);
  localparam logic [31:0] ERR_ALL_MASK = field_mask(6, 0);

  // MODCOD map entry
  localparam int unsigned MODCOD_CODE_SLOT_SHIFT = 0;
  localparam logic [31:0] MODCOD_CODE_SLOT_MASK = field_mask(4, 0);
  localparam int unsigned MODCOD_TABLE_SET_SHIFT = 8;
  localparam logic [31:0] MODCOD_TABLE_SET_MASK = field_mask(12, 8);
  localparam int unsigned MODCOD_VALID_SHIFT = 31;
  localparam logic [31:0] MODCOD_VALID_MASK = field_mask(31, 31);

  // code-slot header words and fields
  localparam int unsigned HDR_CFG = 0;
  localparam int unsigned HDR_DESC = 1;
  localparam int unsigned HDR_SHAPE = 2;
  localparam int unsigned HDR_BCH = 3;

  localparam int unsigned HDR_CFG_VALID_SHIFT = 0;
  localparam logic [31:0] HDR_CFG_VALID_MASK = field_mask(0, 0);
  localparam int unsigned HDR_CFG_SHORT_SHIFT = 1;
  localparam logic [31:0] HDR_CFG_SHORT_MASK = field_mask(1, 1);
  localparam int unsigned HDR_CFG_MS_MODE_SHIFT = 2;
  localparam logic [31:0] HDR_CFG_MS_MODE_MASK = field_mask(2, 2);
  localparam int unsigned HDR_CFG_MS_PARAM_SHIFT = 4;
  localparam logic [31:0] HDR_CFG_MS_PARAM_MASK = field_mask(7, 4);
  localparam int unsigned HDR_CFG_T_SHIFT = 8;
  localparam logic [31:0] HDR_CFG_T_MASK = field_mask(11, 8);
  localparam int unsigned MS_MODE_NORMALIZED = 0;
  localparam int unsigned MS_MODE_OFFSET = 1;

  localparam int unsigned HDR_DESC_BASE_SHIFT = 0;
  localparam logic [31:0] HDR_DESC_BASE_MASK = field_mask(13, 0);
  localparam int unsigned HDR_DESC_COUNT_SHIFT = 16;
  localparam logic [31:0] HDR_DESC_COUNT_MASK = field_mask(30, 16);

  localparam int unsigned HDR_SHAPE_LAYERS_SHIFT = 0;
  localparam logic [31:0] HDR_SHAPE_LAYERS_MASK = field_mask(7, 0);
  localparam int unsigned HDR_SHAPE_K_GROUPS_SHIFT = 8;
  localparam logic [31:0] HDR_SHAPE_K_GROUPS_MASK = field_mask(15, 8);

  localparam int unsigned HDR_BCH_N_BCH_SHIFT = 0;
  localparam logic [31:0] HDR_BCH_N_BCH_MASK = field_mask(15, 0);
  localparam int unsigned HDR_BCH_K_BCH_SHIFT = 16;
  localparam logic [31:0] HDR_BCH_K_BCH_MASK = field_mask(31, 16);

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
  localparam int unsigned SC_CTRL_ENABLE_SHIFT = 0;
  localparam int unsigned SC_CTRL_SOURCE_SHIFT = 1;
  localparam int unsigned SC_CTRL_BYPASS_SHIFT = 2;
  localparam int unsigned SC_CTRL_PAUSE_SHIFT = 3;
  localparam int unsigned SOURCE_MEMORY = 0;
  localparam int unsigned SOURCE_SATELLITE = 1;

  // other stream register fields and reset values
  localparam int unsigned SC_FLUSH_FLUSH_SHIFT = 0;
  localparam logic [31:0] SC_FLUSH_FLUSH_MASK = field_mask(0, 0);

  localparam int unsigned SC_STATUS_IDLE_SHIFT = 0;
  localparam logic [31:0] SC_STATUS_IDLE_MASK = field_mask(0, 0);
  localparam int unsigned SC_STATUS_RING_STOPPED_SHIFT = 1;
  localparam logic [31:0] SC_STATUS_RING_STOPPED_MASK = field_mask(1, 1);

  localparam int unsigned SC_DESC_BASE_LO_SHIFT = 5;
  localparam logic [31:0] SC_DESC_BASE_LO_MASK = field_mask(31, 5);
  localparam int unsigned SC_OUT_BASE_LO_SHIFT = 12;
  localparam logic [31:0] SC_OUT_BASE_LO_MASK = field_mask(31, 12);
  localparam int unsigned SC_BASE_HI_SHIFT = 0;
  localparam logic [31:0] SC_BASE_HI_MASK = field_mask(7, 0);
  localparam int unsigned SC_SIZE_SHIFT = 0;
  localparam logic [31:0] SC_SIZE_MASK = field_mask(15, 0);
  localparam int unsigned SC_INDEX_SHIFT = 0;
  localparam logic [31:0] SC_INDEX_MASK = field_mask(15, 0);

  localparam int unsigned SC_NOISE_SCALE_SHIFT = 0;
  localparam logic [31:0] SC_NOISE_SCALE_MASK = field_mask(15, 0);
  localparam logic [31:0] SC_NOISE_SCALE_RESET = 32'h0100;

  localparam int unsigned SC_ITER_CAP_SHIFT = 0;
  localparam logic [31:0] SC_ITER_CAP_MASK = field_mask(7, 0);
  localparam int unsigned SC_ITER_BUDGET_SHIFT = 8;
  localparam logic [31:0] SC_ITER_BUDGET_MASK = field_mask(15, 8);
  localparam logic [31:0] SC_ITER_RESET = 32'h0A32;

  localparam int unsigned SC_QUOTA_SHIFT = 0;
  localparam logic [31:0] SC_QUOTA_MASK = field_mask(2, 0);

  localparam int unsigned SC_IRQ_COAL_COUNT_SHIFT = 0;
  localparam logic [31:0] SC_IRQ_COAL_COUNT_MASK = field_mask(7, 0);
  localparam int unsigned SC_IRQ_COAL_TIMEOUT_SHIFT = 8;
  localparam logic [31:0] SC_IRQ_COAL_TIMEOUT_MASK = field_mask(31, 8);
  localparam logic [31:0] SC_IRQ_COAL_RESET = 32'h1;

  localparam int unsigned SC_IRQ_STATUS_PENDING_SHIFT = 0;
  localparam logic [31:0] SC_IRQ_STATUS_PENDING_MASK = field_mask(0, 0);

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

  // table-set words and fields
  localparam int unsigned TBL_MOD = 0;
  localparam int unsigned TBL_QAM = 1;
  localparam int unsigned TBL_ILV = 2;
  localparam int unsigned TBL_ROWS = 3;
  localparam int unsigned TBL_ROT_I = 4;
  localparam int unsigned TBL_ROT_Q = 5;
  localparam int unsigned TBL_POINTS = 32;
  localparam int unsigned TBL_COLUMNS = 24;

  localparam int unsigned TBL_MOD_CLASS_SHIFT = 0;
  localparam logic [31:0] TBL_MOD_CLASS_MASK = field_mask(1, 0);
  localparam int unsigned TBL_MOD_BITS_SHIFT = 4;
  localparam logic [31:0] TBL_MOD_BITS_MASK = field_mask(7, 4);
  localparam int unsigned TBL_MOD_POINTS_SHIFT = 8;
  localparam logic [31:0] TBL_MOD_POINTS_MASK = field_mask(13, 8);
  localparam int unsigned TBL_MOD_SHIFT_SHIFT = 16;
  localparam logic [31:0] TBL_MOD_SHIFT_MASK = field_mask(21, 16);
  localparam int unsigned CLASS_SEARCH = 0;
  localparam int unsigned CLASS_SQUARE_QAM = 1;
  localparam int unsigned CLASS_ROTATED_QAM = 2;

  localparam int unsigned TBL_QAM_STEP_SHIFT = 0;
  localparam logic [31:0] TBL_QAM_STEP_MASK = field_mask(11, 0);

  localparam int unsigned TBL_ILV_MODE_SHIFT = 0;
  localparam logic [31:0] TBL_ILV_MODE_MASK = field_mask(1, 0);
  localparam int unsigned TBL_ILV_PARITY_REORDER_SHIFT = 4;
  localparam logic [31:0] TBL_ILV_PARITY_REORDER_MASK = field_mask(4, 4);
  localparam int unsigned TBL_ILV_COLUMNS_SHIFT = 8;
  localparam logic [31:0] TBL_ILV_COLUMNS_MASK = field_mask(12, 8);
  localparam int unsigned ILV_SEQUENTIAL = 0;
  localparam int unsigned ILV_COLUMN_ROW = 1;

  localparam int unsigned TBL_ROWS_SHIFT = 0;
  localparam logic [31:0] TBL_ROWS_MASK = field_mask(15, 0);

  localparam int unsigned TBL_ROT_FIRST_SHIFT = 0;
  localparam logic [31:0] TBL_ROT_FIRST_MASK = field_mask(11, 0);
  localparam int unsigned TBL_ROT_SECOND_SHIFT = 12;
  localparam logic [31:0] TBL_ROT_SECOND_MASK = field_mask(23, 12);

  localparam int unsigned TBL_POINT_I_SHIFT = 0;
  localparam logic [31:0] TBL_POINT_I_MASK = field_mask(11, 0);
  localparam int unsigned TBL_POINT_Q_SHIFT = 12;
  localparam logic [31:0] TBL_POINT_Q_MASK = field_mask(23, 12);
  localparam int unsigned TBL_POINT_LABEL_SHIFT = 24;
  localparam logic [31:0] TBL_POINT_LABEL_MASK = field_mask(28, 24);

  localparam int unsigned TBL_COLUMN_TWIST_SHIFT = 0;
  localparam logic [31:0] TBL_COLUMN_TWIST_MASK = field_mask(15, 0);
  localparam int unsigned TBL_COLUMN_DEMUX_SHIFT = 16;
  localparam logic [31:0] TBL_COLUMN_DEMUX_MASK = field_mask(20, 16);

  // descriptor store entry
  localparam int unsigned DESC_ENTRIES = ('h20000 - 'h10000) / 4;
  localparam int unsigned DESC_GROUP_SHIFT = 0;
  localparam logic [31:0] DESC_GROUP_MASK = field_mask(7, 0);
  localparam int unsigned DESC_SHIFT_SHIFT = 8;
  localparam logic [31:0] DESC_SHIFT_MASK = field_mask(16, 8);
  localparam int unsigned DESC_LAST_IN_LAYER_SHIFT = 17;
  localparam logic [31:0] DESC_LAST_IN_LAYER_MASK = field_mask(17, 17);
  localparam int unsigned DESC_STAIRCASE_SHIFT = 18;
  localparam logic [31:0] DESC_STAIRCASE_MASK = field_mask(18, 18);
  localparam int unsigned DESC_REPEAT_SHIFT = 19;
  localparam logic [31:0] DESC_REPEAT_MASK = field_mask(19, 19);

  // descriptor ring entry in memory, word offsets and fields
  localparam int unsigned RING_ADDR_LO = 0;
  localparam int unsigned RING_ADDR_HI = 1;
  localparam int unsigned RING_CELLS = 2;
  localparam int unsigned RING_CODE = 3;
  localparam int unsigned RING_NOISE = 4;
  localparam int unsigned RING_ADDR_LO_SHIFT = 4;
  localparam logic [31:0] RING_ADDR_LO_MASK = field_mask(31, 4);
  localparam int unsigned RING_ADDR_HI_SHIFT = 0;
  localparam logic [31:0] RING_ADDR_HI_MASK = field_mask(7, 0);
  localparam int unsigned RING_CELLS_SHIFT = 0;
  localparam logic [31:0] RING_CELLS_MASK = field_mask(15, 0);
  localparam int unsigned RING_CODE_SLOT_SHIFT = 0;
  localparam logic [31:0] RING_CODE_SLOT_MASK = field_mask(4, 0);
  localparam int unsigned RING_TABLE_SET_SHIFT = 8;
  localparam logic [31:0] RING_TABLE_SET_MASK = field_mask(12, 8);
  localparam int unsigned RING_MODCOD_SHIFT = 16;
  localparam logic [31:0] RING_MODCOD_MASK = field_mask(22, 16);
  localparam int unsigned RING_NOISE_SHIFT = 0;
  localparam logic [31:0] RING_NOISE_MASK = field_mask(15, 0);

  // output record status words and fields
  localparam int unsigned RECORD_PAYLOAD_OFFSET = 16;
  localparam int unsigned REC_ID = 0;
  localparam int unsigned REC_RESULT = 1;
  localparam int unsigned REC_LENGTH = 2;
  localparam int unsigned REC_ID_INDEX_SHIFT = 0;
  localparam logic [31:0] REC_ID_INDEX_MASK = field_mask(15, 0);
  localparam int unsigned REC_ID_STREAM_SHIFT = 16;
  localparam logic [31:0] REC_ID_STREAM_MASK = field_mask(18, 16);
  localparam int unsigned REC_ID_SHORT_SHIFT = 19;
  localparam logic [31:0] REC_ID_SHORT_MASK = field_mask(19, 19);
  localparam int unsigned REC_ID_MODCOD_SHIFT = 20;
  localparam logic [31:0] REC_ID_MODCOD_MASK = field_mask(26, 20);
  localparam int unsigned REC_ID_BYPASS_SHIFT = 27;
  localparam logic [31:0] REC_ID_BYPASS_MASK = field_mask(27, 27);
  localparam int unsigned REC_ID_LANE_SHIFT = 28;
  localparam logic [31:0] REC_ID_LANE_MASK = field_mask(28, 28);
  localparam int unsigned REC_RESULT_ITERATIONS_SHIFT = 0;
  localparam logic [31:0] REC_RESULT_ITERATIONS_MASK = field_mask(7, 0);
  localparam int unsigned REC_RESULT_STOP_SHIFT = 8;
  localparam logic [31:0] REC_RESULT_STOP_MASK = field_mask(9, 8);
  localparam int unsigned REC_RESULT_BCH_CORRECTIONS_SHIFT = 10;
  localparam logic [31:0] REC_RESULT_BCH_CORRECTIONS_MASK = field_mask(13, 10);
  localparam int unsigned REC_RESULT_BCH_FAIL_SHIFT = 14;
  localparam logic [31:0] REC_RESULT_BCH_FAIL_MASK = field_mask(14, 14);
  localparam int unsigned REC_RESULT_ERROR_SHIFT = 16;
  localparam logic [31:0] REC_RESULT_ERROR_MASK = field_mask(19, 16);
  localparam int unsigned REC_LENGTH_BITS_SHIFT = 0;
  localparam logic [31:0] REC_LENGTH_BITS_MASK = field_mask(16, 0);

  // error codes of status word 1
  localparam int unsigned ERROR_NONE = 0;
  localparam int unsigned ERROR_TABLE = 1;
  localparam int unsigned ERROR_CELL_READ = 2;
  localparam int unsigned ERROR_CELL_COUNT = 3;
  localparam int unsigned ERROR_CODE_INVALID = 4;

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

  function automatic int unsigned sc_drops_reg(int unsigned cause);
    return 'h120 + 4 * cause;
  endfunction

  function automatic int unsigned tbl_point_reg(int unsigned point);
    return 8 + point;
  endfunction

  function automatic int unsigned tbl_column_reg(int unsigned column);
    return 40 + column;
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
