package mgz_tdi_pkg;

  // TI block shape
  localparam int unsigned TDI_NFEC_MAX = 1023;
  localparam int unsigned TDI_NFEC_W = $clog2(TDI_NFEC_MAX + 1);
  localparam int unsigned TDI_COLS_MAX = 8;
  localparam int unsigned TDI_COLS_W = $clog2(TDI_COLS_MAX + 1);
  localparam int unsigned TDI_NC_MAX = 2048;
  localparam int unsigned TDI_NC_W = $clog2(TDI_NC_MAX + 1);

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

  // register R_i of an (N_d - 1)-bit generator with its feedback taps; low
  // candidate bit j is register bit perm[j]
  typedef struct packed {
    logic [TDI_REG_MAX-1:0] taps;
    logic [TDI_REG_MAX-1:0][TDI_PERM_W-1:0] perm;
  } mgz_tdi_gen_t;

  // one FEC block's read-out, fixed at admission
  typedef struct packed {
    logic [TDI_CELLS_W-1:0] n_cells;
    logic [TDI_ND_W-1:0] n_d;
    mgz_tdi_gen_t generator;
    logic [TDI_COLS_W-1:0] cols;
    logic [TDI_CELLS_W-1:0] n_r;
    logic [TDI_CELLS_W-1:0] stride;
    logic [TDI_ND_MAX-1:0] p_counter;
  } mgz_tdi_addr_job_t;

endpackage
