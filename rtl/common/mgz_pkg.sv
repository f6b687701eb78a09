package mgz_pkg;

  // code geometry
  localparam int unsigned CIRC_SIZE = 360;
  localparam int unsigned N_NORMAL = 64800;
  localparam int unsigned N_SHORT = 16200;
  localparam int unsigned GROUPS_NORMAL = N_NORMAL / CIRC_SIZE;
  localparam int unsigned GROUPS_SHORT = N_SHORT / CIRC_SIZE;
  localparam int unsigned GROUP_W = 8;
  localparam int unsigned SHIFT_W = 9;
  localparam int unsigned LAYER_W = 8;
  localparam int unsigned MAX_LAYERS = 135;
  localparam int unsigned CIRC_IDX_W = 10;
  localparam int unsigned MAX_CIRCULANTS = 1024;
  localparam int unsigned MAX_LAYER_DEGREE = 32;
  localparam int unsigned DEGREE_W = 6;

  // number formats
  localparam int unsigned LLR_W = 6;
  localparam int unsigned LLR_MAX = 31;
  localparam int unsigned APP_W = 8;
  localparam int unsigned APP_MAX = 127;
  localparam int unsigned CMAG_W = 5;
  localparam int unsigned IQ_W = 12;
  localparam int unsigned CSI_W = 8;
  localparam int unsigned NOISE_W = 16;
  localparam int unsigned MAX_BITS_PER_CELL = 12;
  localparam int unsigned BPC_W = 4;
  localparam int unsigned MAX_POINTS = 32;
  localparam int unsigned LABEL_W = 5;
  localparam int unsigned MAX_COLUMNS = 24;

  // decoder timing: a circulant issued in cycle t with no stall writes back in
  // cycle t + LDPC_P + max(d_prev, d), large build
  localparam int unsigned LDPC_P = 12;

  // build limits
  localparam int unsigned MAX_STREAMS = 8;
  localparam int unsigned STREAM_W = 3;
  localparam int unsigned MAX_SLOTS = 6;
  localparam int unsigned SUBSLOT_W = 5;
  localparam int unsigned CODE_SLOTS = 32;
  localparam int unsigned CODE_W = 5;
  localparam int unsigned TABLE_SETS = 32;
  localparam int unsigned TSET_W = 5;
  localparam int unsigned TABLE_WORDS = 64;
  localparam int unsigned TWORD_W = 6;
  localparam int unsigned DESC_DEPTH = 16384;
  localparam int unsigned DESC_ADDR_W = 14;
  localparam int unsigned DESC_W = 20;
  localparam int unsigned MODCOD_W = 7;
  localparam int unsigned MODCOD_ENTRIES = 128;
  localparam int unsigned INDEX_W = 16;
  localparam int unsigned ITER_W = 8;
  localparam int unsigned QUOTA_W = 3;

  // pool organisation
  localparam int unsigned CHUNK_LANES = 24;
  localparam int unsigned CHUNKS_PER_GROUP = CIRC_SIZE / CHUNK_LANES;
  localparam int unsigned CHUNK_W = 4;
  localparam int unsigned POOL_FT_LATENCY = 2;
  localparam int unsigned POOL_HD_LATENCY = 2;
  localparam int unsigned HD_WORDS = 4;

  // bch
  localparam int unsigned BCH_M_NORMAL = 16;
  localparam int unsigned BCH_M_SHORT = 14;
  localparam logic [16:0] BCH_POLY_NORMAL = 17'h1002d;
  localparam logic [14:0] BCH_POLY_SHORT = 15'h40a9;
  localparam int unsigned BCH_T_MAX = 12;
  localparam int unsigned BCH_T_W = 4;
  localparam int unsigned BCH_LEN_W = 16;

  // register side
  localparam int unsigned REG_ADDR_W = 20;
  localparam int unsigned VERSION_FIELD_W = 8;
  localparam int unsigned TBL_RD_LATENCY = 2;
  localparam int unsigned DESC_RD_LATENCY = 2;

  // release of the block, read in the VERSION register
  typedef struct packed {
    logic [VERSION_FIELD_W-1:0] major;
    logic [VERSION_FIELD_W-1:0] minor;
    logic [VERSION_FIELD_W-1:0] patch;
  } mgz_version_t;

  localparam mgz_version_t RELEASE_VERSION = '{major: 8'd1, minor: 8'd1, patch: 8'd0};

  // memory side
  localparam int unsigned AXI_ADDR_W = 40;
  localparam int unsigned AXI_DATA_W = 128;
  localparam int unsigned AXI_ID_W = 4;
  localparam int unsigned CELLS_PER_BEAT = 4;
  localparam int unsigned RECORD_BYTES = 8192;
  localparam int unsigned CELL_COUNT_W = 16;

  // satellite port
  localparam int unsigned SAT_TUSER_W = 11;
  localparam int unsigned SAT_FIFO_DEPTH = 4096;

  typedef enum logic {
    LANE_MEM = 1'b0,
    LANE_SAT = 1'b1
  } mgz_lane_e;

  typedef enum logic {
    MS_NORMALIZED = 1'b0,
    MS_OFFSET = 1'b1
  } mgz_minsum_e;

  typedef enum logic [1:0] {
    STOP_CONVERGED = 2'd0,
    STOP_CAP = 2'd1,
    STOP_BUDGET = 2'd2,
    STOP_NONE = 2'd3
  } mgz_stop_e;

  typedef enum logic [3:0] {
    ERR_NONE = 4'd0,
    ERR_TABLE = 4'd1,
    ERR_CELL_READ = 4'd2,
    ERR_CELL_COUNT = 4'd3,
    ERR_CODE_INVALID = 4'd4,
    ERR_DDR_WRITE = 4'd5,
    ERR_DDR_READ = 4'd6
  } mgz_frame_err_e;

  typedef enum logic [3:0] {
    DROP_NO_SLOT = 4'd0,
    DROP_QUOTA = 4'd1,
    DROP_UNMAPPED = 4'd2,
    DROP_PAUSED = 4'd3,
    DROP_EARLY_START = 4'd4,
    DROP_OVERFLOW = 4'd5,
    DROP_GAP = 4'd6,
    DROP_SAT_RESET = 4'd7,
    DROP_DISABLED = 4'd8
  } mgz_drop_e;

  localparam int unsigned DROP_CAUSES = 9;

  // statistics events
  typedef enum logic [3:0] {
    EVT_FRAME_IN = 4'd0,
    EVT_FRAME_OUT = 4'd1,
    EVT_ITERATIONS = 4'd2,
    EVT_NONCONVERGED = 4'd3,
    EVT_BCH_CORRECTED = 4'd4,
    EVT_BCH_FAILED = 4'd5,
    EVT_DROP = 4'd6,
    EVT_FRAME_ERROR = 4'd7,
    EVT_RECORD_LOST = 4'd8
  } mgz_evt_e;

  typedef struct packed {
    logic valid;
    mgz_evt_e kind;
    logic [STREAM_W-1:0] stream;
    mgz_drop_e cause;
    logic [ITER_W-1:0] amount;
  } mgz_stat_evt_t;

  // error causes, one bit each in ERR_CAUSE
  typedef struct packed {
    logic record_write;
    logic desc_read;
    logic cell_read;
    logic table_error;
    logic sat_protocol;
    logic sat_drop;
    logic refused_write;
  } mgz_err_t;

  localparam int unsigned ERR_CAUSES = $bits(mgz_err_t);

  // code-slot header
  typedef struct packed {
    logic valid;
    logic is_short;
    logic [DESC_ADDR_W-1:0] desc_base;
    logic [DESC_ADDR_W:0] desc_count;
    logic [LAYER_W-1:0] layers;
    logic [GROUP_W-1:0] k_groups;
    logic [BCH_LEN_W-1:0] n_bch;
    logic [BCH_LEN_W-1:0] k_bch;
    logic [BCH_T_W-1:0] t;
    mgz_minsum_e ms_mode;
    logic [3:0] ms_param;
  } mgz_code_hdr_t;

  // circulant descriptor as stored
  typedef struct packed {
    logic repeat_group;
    logic staircase;
    logic last_in_layer;
    logic [SHIFT_W-1:0] shift;
    logic [GROUP_W-1:0] group;
  } mgz_desc_t;

  // one frame, fixed at admission and carried by the pool
  typedef struct packed {
    logic [STREAM_W-1:0] stream;
    mgz_lane_e lane;
    logic [INDEX_W-1:0] index;
    logic [MODCOD_W-1:0] modcod;
    logic is_short;
    logic bypass;
    logic [CODE_W-1:0] code_slot;
    logic code_bank;
    logic [TSET_W-1:0] table_set;
    logic table_bank;
    logic [NOISE_W-1:0] noise_scale;
    logic [ITER_W-1:0] iter_cap;
    logic [ITER_W-1:0] iter_budget;
    mgz_code_hdr_t code;
  } mgz_frame_t;

  // outcome of a frame, filled in by decoder and bch
  typedef struct packed {
    logic [ITER_W-1:0] iterations;
    mgz_stop_e stop;
    logic [BCH_T_W-1:0] bch_corrections;
    logic bch_fail;
    mgz_frame_err_e err;
  } mgz_status_t;

  // cellin to demap beats; an ABORT carries an mgz_frame_err_e in payload
  // [3:0]: ERR_NONE drops the frame and frees its slot, any other code ends
  // the frame with that error and a record
  typedef enum logic [1:0] {
    BEAT_HDR   = 2'd0,
    BEAT_TBL   = 2'd1,
    BEAT_CELL  = 2'd2,
    BEAT_ABORT = 2'd3
  } mgz_beat_e;

  localparam int unsigned BEAT_PAYLOAD_W = 40;

  // csi weighs i and csi_q weighs q; they differ only in a rotated frame,
  // whose q comes from the next received cell
  typedef struct packed {
    logic [CSI_W-1:0] csi_q;
    logic [CSI_W-1:0] csi;
    logic signed [IQ_W-1:0] q;
    logic signed [IQ_W-1:0] i;
  } mgz_cell_t;

  typedef struct packed {
    logic [6:0] reserved;
    logic [STREAM_W-1:0] stream;
    logic [NOISE_W-1:0] noise_scale;
    logic [GROUP_W-1:0] k_groups;
    logic is_short;
    logic [SUBSLOT_W-1:0] subslot;
  } mgz_frame_hdr_t;

  typedef struct packed {
    logic [1:0] reserved;
    logic [TWORD_W-1:0] addr;
    logic [31:0] data;
  } mgz_tbl_word_t;

  typedef struct packed {
    mgz_lane_e lane;
    mgz_beat_e kind;
    logic last;
    logic [BEAT_PAYLOAD_W-1:0] payload;
  } mgz_cell_beat_t;

  // bitdi to pool; CHUNK_END_ERROR carries an mgz_frame_err_e in data[3:0],
  // ERR_NONE there meaning ERR_TABLE
  typedef enum logic [1:0] {
    CHUNK_DATA = 2'd0,
    CHUNK_END_OK = 2'd1,
    CHUNK_END_ABORT = 2'd2,
    CHUNK_END_ERROR = 2'd3
  } mgz_chunk_e;

  typedef struct packed {
    mgz_chunk_e kind;
    logic [SUBSLOT_W-1:0] subslot;
    logic [GROUP_W-1:0] group;
    logic [CHUNK_W-1:0] chunk;
    logic [CHUNK_LANES*LLR_W-1:0] data;
  } mgz_chunk_t;

  // cellin to pool slot request and its answer
  typedef struct packed {mgz_frame_t frame;} mgz_alloc_req_t;

  typedef struct packed {
    logic granted;
    mgz_drop_e cause;
    logic [SUBSLOT_W-1:0] subslot;
  } mgz_alloc_rsp_t;

  // table-bank use, counted by regs
  typedef struct packed {
    logic valid;
    logic [CODE_W-1:0] code_slot;
    logic code_bank;
    logic [TSET_W-1:0] table_set;
    logic table_bank;
  } mgz_bank_use_t;

  // modcod map entry
  typedef struct packed {
    logic valid;
    logic [TSET_W-1:0] table_set;
    logic [CODE_W-1:0] code_slot;
  } mgz_modcod_entry_t;

  // per-stream software context
  typedef struct packed {
    logic enable;
    mgz_lane_e source;
    logic bypass;
    logic pause;
    logic flush;
    logic [AXI_ADDR_W-1:0] desc_ring_base;
    logic [INDEX_W-1:0] desc_ring_size;
    logic [INDEX_W-1:0] desc_wr_index;
    logic [AXI_ADDR_W-1:0] out_ring_base;
    logic [INDEX_W-1:0] out_ring_size;
    logic [INDEX_W-1:0] out_rd_index;
    logic [NOISE_W-1:0] sat_noise_scale;
    logic [ITER_W-1:0] iter_cap;
    logic [ITER_W-1:0] iter_budget;
    logic [QUOTA_W-1:0] slot_quota;
  } mgz_stream_cfg_t;

  // global software settings
  typedef struct packed {
    logic enable;
    logic [23:0] sat_gap_timeout;
  } mgz_global_cfg_t;

  // pool readback
  typedef struct packed {
    logic hard_decisions;
    logic [SUBSLOT_W-1:0] subslot;
    logic [GROUP_W-1:0] group;
    logic [6:0] word;
  } mgz_readback_req_t;

  // decoder to pool, frame finished decoding
  typedef struct packed {
    logic [SUBSLOT_W-1:0] subslot;
    mgz_status_t status;
  } mgz_decoded_t;

  // bch to pool, error list ready
  typedef struct packed {
    logic [SUBSLOT_W-1:0] subslot;
    logic [BCH_T_W-1:0] corrections;
    logic fail;
  } mgz_bch_result_t;

  // out to bch, start of the corrected read of one frame
  typedef struct packed {
    logic [SUBSLOT_W-1:0] subslot;
    mgz_frame_t frame;
  } mgz_correct_req_t;

  // demap to bitdi beats (payload is BEAT_PAYLOAD_W bits for HDR and TBL,
  // MAX_BITS_PER_CELL LLRs for LLRS, cell bit k in bits [6k+5:6k])
  typedef enum logic [1:0] {
    LBEAT_HDR   = 2'd0,
    LBEAT_TBL   = 2'd1,
    LBEAT_LLRS  = 2'd2,
    LBEAT_ABORT = 2'd3
  } mgz_lbeat_e;

  localparam int unsigned LBEAT_PAYLOAD_W = MAX_BITS_PER_CELL * LLR_W;

  typedef struct packed {
    mgz_lane_e lane;
    mgz_lbeat_e kind;
    logic last;
    logic [LBEAT_PAYLOAD_W-1:0] payload;
  } mgz_llr_beat_t;

  // a frame with its pool slot
  typedef struct packed {
    logic [SUBSLOT_W-1:0] subslot;
    mgz_frame_t frame;
  } mgz_slot_frame_t;

  // a frame whose error list is ready, head of a done queue
  typedef struct packed {
    logic [SUBSLOT_W-1:0] subslot;
    mgz_frame_t frame;
    mgz_status_t status;
  } mgz_done_t;

  // sequencer to decoder core; owned by the decoder designers, who may
  // change these two structs together with both units
  typedef struct packed {
    logic [SUBSLOT_W-1:0] subslot;
    logic [GROUP_W-1:0] group;
    logic [SHIFT_W-1:0] shift;
    logic [1:0] quarter;
    logic first_touch;
    logic first_iter;
    logic layer_first;
    logic layer_last;
    logic iter_last;
    logic run_last;
    logic staircase;
    logic repeat_group;
    logic copy;
    logic [DEGREE_W-2:0] position;
    logic [LAYER_W-1:0] layer;
    logic [CIRC_IDX_W-1:0] circ;
    mgz_minsum_e ms_mode;
    logic [3:0] ms_param;
  } mgz_issue_t;

  // write is an early notice, one cycle before the memory write lands;
  // iter_done and hd_done mark the end of an iteration in the memory and at
  // the pool
  typedef struct packed {
    logic write;
    logic [GROUP_W-1:0] group;
    logic layer_end;
    logic iter_done;
    logic converged;
    logic hd_done;
  } mgz_writeback_t;

endpackage
