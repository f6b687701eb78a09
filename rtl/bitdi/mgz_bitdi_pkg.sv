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

  localparam int unsigned ROW_WORD_LLRS = 12;
  localparam int unsigned ROW_WORD_W = 4;
  localparam int unsigned ROW_FILL_W = 5;

  // word index and offset of every group, built at elaboration
  typedef logic [2*ROW_WORD_W-1:0] row_split_table_t[256];

  function automatic row_split_table_t row_split_table();
    row_split_table_t table_out;
    for (int value = 0; value < 256; value++) begin
      table_out[value] = {ROW_WORD_W'(value / ROW_WORD_LLRS), ROW_WORD_W'(value % ROW_WORD_LLRS)};
    end
    return table_out;
  endfunction

  localparam row_split_table_t ROW_SPLIT = row_split_table();

  // placement of a parity beat in the row store's words
  typedef struct packed {
    logic [ROW_WORD_W-1:0] word;
    logic [ROW_WORD_W-1:0] offset;
    logic [BPC_W-1:0] take;
    logic lane_end;
    logic spill;
    logic [ROW_FILL_W-1:0] fill_end;
  } row_place_t;

  // count llrs from group on: the first take of them fill the lane's words
  // from offset up to fill_end, the rest spill into the next lane
  function automatic row_place_t row_place(logic [GROUP_W-1:0] parity_groups,
                                           logic [GROUP_W-1:0] group, logic [BPC_W-1:0] count);
    row_place_t place;
    logic [GROUP_W-1:0] remaining;
    remaining = parity_groups - group;
    place.word = ROW_SPLIT[group][2*ROW_WORD_W-1:ROW_WORD_W];
    place.offset = ROW_SPLIT[group][ROW_WORD_W-1:0];
    place.lane_end = GROUP_W'(count) >= remaining;
    place.take = place.lane_end ? BPC_W'(remaining) : count;
    place.spill = place.lane_end && place.take != count;
    place.fill_end = ROW_FILL_W'(place.offset) + ROW_FILL_W'(place.take);
    return place;
  endfunction

  // frame close waiting for its end marker
  typedef struct packed {
    logic pending;
    mgz_chunk_e kind;
    logic table_error;
    mgz_frame_err_e err;
    logic [SUBSLOT_W-1:0] subslot;
  } closer_t;

endpackage
