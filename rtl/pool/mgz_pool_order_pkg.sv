package mgz_pool_order_pkg;
  import mgz_pkg::*;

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
  } sub_track_t;

endpackage
