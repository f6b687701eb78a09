module mgz_ldpc_issue_decode #(
    parameter  int unsigned LANES   = 360,
    parameter  int unsigned WORDS   = 1,
    parameter  int unsigned SHIFT_W = 9,
    localparam int unsigned WORD_W  = (WORDS > 1) ? $clog2(WORDS) : 1,
    localparam int unsigned ROT_W   = $clog2(LANES)
) (
    input  logic [        1:0] quarter,
    input  logic [SHIFT_W-1:0] shift,
    output logic [ WORD_W-1:0] word,
    output logic [  ROT_W-1:0] amount
);

  localparam int unsigned WORD_SHIFT = $clog2(WORDS);
  localparam int unsigned SUM_W = SHIFT_W + 1;

  logic [SUM_W-1:0] sum;
  logic [SUM_W-1:0] coarse;

  // row w of a group shifted by s sits in word (w + s) mod WORDS, rotated by
  // floor((w + s) / WORDS) lanes
  always_comb begin
    sum = SUM_W'(quarter) + SUM_W'(shift);
    coarse = sum >> WORD_SHIFT;
    if (coarse >= SUM_W'(LANES)) begin
      coarse = coarse - SUM_W'(LANES);
    end
    word   = (WORDS > 1) ? WORD_W'(sum) : '0;
    amount = ROT_W'(coarse);
  end

endmodule
