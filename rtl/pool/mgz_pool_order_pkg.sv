package mgz_pool_order_pkg;
  import mgz_pkg::*;

  localparam int unsigned AGE_W = 5;

  typedef enum logic [3:0] {
    ST_FREE,
    ST_FILLING,
    ST_ABORTED,
    ST_ENDED,
    ST_ENDED_ERROR,
    ST_DECODING,
    ST_DECODED,
    ST_DECODED_ERROR,
    ST_BCH,
    ST_CORRECTED,
    ST_DRAINING
  } sub_state_e;

  typedef struct packed {
    sub_state_e state;
    logic discardable;
    logic reused;
    logic [STREAM_W-1:0] stream;
    logic is_short;
    logic [INDEX_W-1:0] index;
    logic [AGE_W-1:0] admit_seq;
    logic [AGE_W-1:0] end_seq;
    logic [AGE_W-1:0] decode_seq;
  } sub_track_t;

  function automatic logic older(input logic [AGE_W-1:0] seq, input logic [AGE_W-1:0] than,
                                 input logic [AGE_W-1:0] count);
    return AGE_W'(count - seq) > AGE_W'(count - than);
  endfunction

endpackage
