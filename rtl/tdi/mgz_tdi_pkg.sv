package mgz_tdi_pkg;

  import mgz_pkg::*;

  // TI block shape
  localparam int unsigned TDI_NFEC_MAX = 1023;
  localparam int unsigned TDI_NFEC_W = $clog2(TDI_NFEC_MAX + 1);
  localparam int unsigned TDI_COLS_MAX = 8;
  localparam int unsigned TDI_COLS_W = $clog2(TDI_COLS_MAX + 1);
  localparam int unsigned TDI_NC_MAX = 2048;
  localparam int unsigned TDI_NC_W = $clog2(TDI_NC_MAX + 1);

  // descriptor fields as read, before any check
  localparam int unsigned TDI_DESC_NFEC_W = 16;
  localparam int unsigned TDI_DESC_COUNT_W = 20;

  // one FEC block, in cells
  localparam int unsigned TDI_CELLS_MAX = 32400;
  localparam int unsigned TDI_CELLS_W = $clog2(TDI_CELLS_MAX + 1);

  // cell interleaver generators, one for each N_d
  localparam int unsigned TDI_ND_MIN = 11;
  localparam int unsigned TDI_ND_MAX = 15;
  localparam int unsigned TDI_ND_W = $clog2(TDI_ND_MAX + 1);
  localparam int unsigned TDI_GENERATORS = TDI_ND_MAX - TDI_ND_MIN + 1;
  localparam int unsigned TDI_REG_MAX = TDI_ND_MAX - 1;
  localparam int unsigned TDI_PERM_W = $clog2(TDI_REG_MAX);

  // FEC buffer of 4-cell words, columns padded to the tile height
  localparam int unsigned TDI_FEC_CELLS = 32768;
  localparam int unsigned TDI_FEC_ADDR_W = $clog2(TDI_FEC_CELLS);
  localparam int unsigned TDI_FEC_WORDS = TDI_FEC_CELLS / CELLS_PER_BEAT;
  localparam int unsigned TDI_FEC_WORD_W = $clog2(TDI_FEC_WORDS);
  localparam int unsigned TDI_FEC_BUFFERS = 2;
  localparam int unsigned TDI_FECBUF_LATENCY = 2;

  // bands and tiles; tiles of 16, 8 or 4 rows
  localparam int unsigned TDI_TILE_MAX = 16;
  localparam int unsigned TDI_TILE_W = $clog2(TDI_TILE_MAX + 1);
  localparam int unsigned TDI_BAND_CELLS_MAX = 8192;
  localparam int unsigned TDI_ROWS_W = TDI_CELLS_W;
  localparam int unsigned TDI_BANDS_W = $clog2(TDI_CELLS_MAX / 4 + 1);
  localparam int unsigned TDI_BAND_BEAT_W = $clog2(TDI_BAND_CELLS_MAX / CELLS_PER_BEAT);

  // LPDDR bursts of four 16-byte beats
  localparam int unsigned TDI_BURST_BEATS = 4;
  localparam int unsigned TDI_BURST_BYTES = TDI_BURST_BEATS * AXI_DATA_W / 8;
  localparam int unsigned TDI_BURST_CELLS = TDI_BURST_BEATS * CELLS_PER_BEAT;
  localparam int unsigned TDI_BURST_ADDR_W = AXI_ADDR_W - $clog2(TDI_BURST_BYTES);
  localparam int unsigned TDI_PITCH_W = $clog2(TDI_BAND_CELLS_MAX / TDI_BURST_CELLS + 1);

  // stream regions in 128-byte units, each half a TI buffer
  localparam int unsigned TDI_REGION_UNIT_BYTES = 128;
  localparam int unsigned TDI_REGION_W = AXI_ADDR_W - $clog2(TDI_REGION_UNIT_BYTES);

  // corner-turn ring
  localparam int unsigned TDI_TURN_CELLS = 16384;
  localparam int unsigned TDI_TURN_BEATS = TDI_TURN_CELLS / CELLS_PER_BEAT;
  localparam int unsigned TDI_ROOM_W = $clog2(TDI_TURN_BEATS + 1);
  localparam int unsigned TDI_RESERVE_MAX = 16;
  localparam int unsigned TDI_RESERVE_W = $clog2(TDI_RESERVE_MAX + 1);

  // TI buffers of a stream
  localparam int unsigned TDI_ENTRIES = 2;

  // register R_i of an (N_d - 1)-bit generator with its feedback taps; low
  // candidate bit j is register bit perm[j]
  typedef struct packed {
    logic [TDI_REG_MAX-1:0] taps;
    logic [TDI_REG_MAX-1:0][TDI_PERM_W-1:0] perm;
  } mgz_tdi_gen_t;

  // per-stream settings
  typedef struct packed {
    logic [TDI_REGION_W-1:0] region_base;
    logic [TDI_REGION_W-1:0] region_size;
    logic [TDI_COLS_W-1:0]   cols;
  } mgz_tdi_cfg_t;

  // fields that every FEC block of a TI block carries to admission
  typedef struct packed {
    logic [CODE_W-1:0] code_slot;
    logic code_bank;
    logic [TSET_W-1:0] table_set;
    logic table_bank;
    logic [MODCOD_W-1:0] modcod;
    logic [NOISE_W-1:0] noise_scale;
    logic is_short;
  } mgz_tdi_frame_t;

  // a TI descriptor at the take, with what its code slot and table set said
  // then; bits is the table set's BITS
  typedef struct packed {
    logic [STREAM_W-1:0] stream;
    logic [TDI_DESC_NFEC_W-1:0] n_fec;
    logic [TDI_DESC_COUNT_W-1:0] cell_count;
    logic code_valid;
    logic [BPC_W-1:0] bits;
    mgz_tdi_frame_t frame;
  } mgz_tdi_take_t;

  // a TI block's shape and place, fixed at the take
  typedef struct packed {
    logic [TDI_CELLS_W-1:0] n_cells;
    logic [TDI_ND_W-1:0] n_d;
    logic [TDI_NFEC_W-1:0] n_fec;
    logic [TDI_COLS_W-1:0] cols;
    logic [TDI_CELLS_W-1:0] n_r;
    logic [TDI_NC_W-1:0] n_c;
    logic [TDI_TILE_W-1:0] tile;
    logic [TDI_ROWS_W-1:0] rows;
    logic [TDI_BANDS_W-1:0] bands;
    logic [TDI_PITCH_W-1:0] pitch;
    logic [TDI_BURST_ADDR_W-1:0] base;
  } mgz_tdi_shape_t;

  // TI block record; a refused TI block has err set and n_fec error frames
  typedef struct packed {
    logic [STREAM_W-1:0] stream;
    logic entry;
    mgz_frame_err_e err;
    mgz_tdi_shape_t shape;
    mgz_tdi_gen_t generator;
    mgz_tdi_frame_t frame;
  } mgz_tdi_block_t;

  // the FEC block on offer to the memory lane
  typedef struct packed {
    logic [STREAM_W-1:0] stream;
    logic [TDI_NFEC_W-1:0] r;
    logic last;
    mgz_frame_err_e err;
    logic [TDI_CELLS_W-1:0] n_cells;
    mgz_tdi_frame_t frame;
  } mgz_tdi_offer_t;

  // what the lane did with a taken offer
  typedef enum logic [1:0] {
    TDI_ADMIT  = 2'd0,
    TDI_LEAVE  = 2'd1,
    TDI_RETURN = 2'd2
  } mgz_tdi_outcome_e;

  // one FEC block's read-out, fixed at admission; shift is P(r)
  typedef struct packed {
    logic [TDI_CELLS_W-1:0] n_cells;
    logic [TDI_ND_W-1:0] n_d;
    mgz_tdi_gen_t generator;
    logic [TDI_COLS_W-1:0] cols;
    logic [TDI_CELLS_W-1:0] n_r;
    logic [TDI_ROWS_W-1:0] stride;
    logic [TDI_CELLS_W-1:0] shift;
  } mgz_tdi_addr_job_t;

  // one FEC block's fill from its TI buffer
  typedef struct packed {
    logic buffer;
    logic [STREAM_W-1:0] stream;
    logic [TDI_NFEC_W-1:0] r;
    mgz_tdi_shape_t shape;
  } mgz_tdi_fill_job_t;

  // a TI block's write to its TI buffer, in take order; final_beat is the
  // copy beat of the last band that holds the TI block's last cell
  typedef struct packed {
    logic [STREAM_W-1:0] stream;
    logic entry;
    mgz_tdi_shape_t shape;
    logic [TDI_BAND_BEAT_W-1:0] final_beat;
  } mgz_tdi_write_job_t;

  // counter events for the registers
  typedef struct packed {
    logic block_valid;
    logic [STREAM_W-1:0] block_stream;
    logic err_valid;
    logic [STREAM_W-1:0] err_stream;
    mgz_frame_err_e err;
  } mgz_tdi_evt_t;

endpackage
