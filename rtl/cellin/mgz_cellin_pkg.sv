package mgz_cellin_pkg;

  import mgz_pkg::*;

  // a header and its first two table words leave back to back
  localparam int unsigned HEADER_RUN = 3;
  localparam int unsigned HEADER_RUN_W = $clog2(HEADER_RUN);

  // satellite frame start at the head of the fifo
  typedef struct packed {
    logic drop_only;
    mgz_drop_e cause;
    logic [MODCOD_W-1:0] modcod;
    logic [STREAM_W-1:0] stream;
  } mgz_cellin_sat_req_t;

  // memory frame read from its descriptor
  typedef struct packed {
    logic [STREAM_W-1:0] stream;
    logic [CODE_W-1:0] code_slot;
    logic [TSET_W-1:0] table_set;
    logic [MODCOD_W-1:0] modcod;
    logic [NOISE_W-1:0] noise_scale;
    logic [CELL_COUNT_W-1:0] cells;
  } mgz_cellin_mem_req_t;

  typedef enum logic [1:0] {
    ADMIT_GRANTED = 2'd0,
    ADMIT_DROPPED = 2'd1,
    ADMIT_RETRY = 2'd2,
    ADMIT_ABANDONED = 2'd3
  } mgz_cellin_outcome_e;

  // answer to either lane
  typedef struct packed {
    mgz_cellin_outcome_e outcome;
    logic [SUBSLOT_W-1:0] subslot;
    logic is_short;
    logic [GROUP_W-1:0] k_groups;
    logic [NOISE_W-1:0] noise_scale;
    logic [STREAM_W-1:0] stream;
    logic [TSET_W-1:0] table_set;
    logic table_bank;
    logic [CELL_COUNT_W-1:0] cells;
    mgz_frame_err_e err;
  } mgz_cellin_grant_t;

  // satellite fifo entry, a marker stands for cells lost to an overflow
  typedef struct packed {
    logic marker;
    logic [SAT_TUSER_W-1:0] tuser;
    logic [31:0] tdata;
  } mgz_cellin_sat_entry_t;

endpackage
