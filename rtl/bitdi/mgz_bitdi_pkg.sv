package mgz_bitdi_pkg;
  import mgz_pkg::*;

  localparam int unsigned PIECE_OFFSET_W = $clog2(CHUNK_LANES);

  // chunk address of a column-row position and the lane within the chunk
  typedef struct packed {
    logic [GROUP_W-1:0]        group;
    logic [CHUNK_W-1:0]        chunk;
    logic [PIECE_OFFSET_W-1:0] offset;
  } place_t;

  // a run of lanes first .. place.offset of one chunk
  typedef struct packed {
    logic [SUBSLOT_W-1:0] subslot;
    place_t place;
    logic [PIECE_OFFSET_W-1:0] first;
    logic [CHUNK_LANES*LLR_W-1:0] data;
  } piece_t;

  // frame close waiting for its end marker
  typedef struct packed {
    logic pending;
    mgz_chunk_e kind;
    logic table_error;
    mgz_frame_err_e err;
    logic [SUBSLOT_W-1:0] subslot;
  } closer_t;

endpackage
