module mgz_ldpc_cnu
  import mgz_pkg::*;
#(
    parameter  int unsigned LANES  = 360,
    parameter  int unsigned WORDS  = 1,
    localparam int unsigned WORD_W = (WORDS > 1) ? $clog2(WORDS) : 1,
    localparam int unsigned IDX_W  = DEGREE_W - 1,
    localparam int unsigned MSG_W  = 2 * CMAG_W + IDX_W + 1
) (
    input  logic                                 clk,
    input  logic                                 edge_valid,
    input  logic        [WORD_W-1:0]             edge_word,
    input  logic                                 edge_first,
    input  logic                                 edge_last,
    input  logic        [ IDX_W-1:0]             edge_position,
    input  logic        [ LANES-1:0][CMAG_W-1:0] edge_mag,
    input  logic        [ LANES-1:0]             edge_sign,
    input  logic        [ LANES-1:0]             edge_hard,
    input  logic        [ LANES-1:0]             edge_present,
    input  mgz_minsum_e                          ms_mode,
    input  logic        [       3:0]             ms_param,
    output logic                                 result_valid,
    output logic        [ LANES-1:0][ MSG_W-1:0] result_msg,
    output logic                                 result_held
);

  // message row: [4:0] min1, [9:5] min2, [14:10] index of min1, [15] sign
  // product; the magnitudes arrive corrected, which gives the same messages
  // as correcting min1 and min2, because the correction never decreases with
  // its input; an index may then differ only between equal corrected values
  localparam logic [CMAG_W-1:0] MAG_MAX = CMAG_W'(LLR_MAX);
  localparam logic [IDX_W-1:0] IDX_NONE = '1;

  typedef struct packed {
    logic parity;
    logic sign;
    logic [IDX_W-1:0] index;
    logic [CMAG_W-1:0] min2;
    logic [CMAG_W-1:0] min1;
  } acc_t;

  acc_t [WORDS-1:0][LANES-1:0] acc_q;
  acc_t [LANES-1:0] acc_next;
  logic [LANES-1:0] row_fail;
  logic [CMAG_W-1:0] start_mag;

  // a row starts from the corrected largest magnitude, which a layer of
  // degree one leaves as its min2
  mgz_ldpc_correct #(
      .LANES(1)
  ) u_start (
      .ms_mode  (ms_mode),
      .ms_param (ms_param),
      .magnitude(MAG_MAX),
      .corrected(start_mag)
  );

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    acc_t base;
    logic take_min1;

    always_comb begin
      if (edge_first) begin
        base = '{parity: 1'b0, sign: 1'b0, index: IDX_NONE, min2: start_mag, min1: start_mag};
      end else begin
        base = acc_q[(WORDS>1)?edge_word : '0][lane];
      end
    end

    // ties go to the lowest position, because circulants of a layer may
    // arrive out of descriptor order
    assign take_min1 = (edge_mag[lane] < base.min1) ||
        ((edge_mag[lane] == base.min1) && (edge_position < base.index));

    always_comb begin
      acc_next[lane] = base;
      if (edge_present[lane]) begin
        acc_next[lane].parity = base.parity ^ edge_hard[lane];
        acc_next[lane].sign   = base.sign ^ edge_sign[lane];
        if (take_min1) begin
          acc_next[lane].min1  = edge_mag[lane];
          acc_next[lane].index = edge_position;
          acc_next[lane].min2  = base.min1;
        end else if (edge_mag[lane] < base.min2) begin
          acc_next[lane].min2 = edge_mag[lane];
        end
      end
    end

    assign result_msg[lane] = {
      acc_next[lane].sign, acc_next[lane].index, acc_next[lane].min2, acc_next[lane].min1
    };
    assign row_fail[lane] = acc_next[lane].parity;
  end

  for (genvar word = 0; word < WORDS; word++) begin : g_word
    always_ff @(posedge clk) begin
      if (edge_valid && (edge_word == WORD_W'(word))) begin
        acc_q[word] <= acc_next;
      end
    end
  end

  assign result_valid = edge_valid & edge_last;
  assign result_held  = ~|row_fail;

endmodule
