// a harness reads only the outputs that its properties need, and holds reset
// for the first cycle through an initial value, which the formal tools honour
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off PROCASSINIT */
/* verilator lint_off SYNCASYNCNET */
module mgz_rotate_formal #(
    parameter int unsigned LANES = 3,
    parameter int unsigned WIDTH = 8,
    localparam int unsigned WORDS = 4,
    localparam int unsigned GROUP = LANES * WORDS,
    localparam int unsigned SHIFT_W = $clog2(GROUP),
    localparam int unsigned AMOUNT_W = $clog2(LANES),
    localparam int unsigned STAGES = 3
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          flush,
    input logic                          in_valid,
    input logic [SHIFT_W-1:0]            in_shift,
    input logic [        1:0]            in_quarter,
    input logic [  GROUP-1:0][WIDTH-1:0] in_group
);

  logic [1:0] word;
  logic [AMOUNT_W-1:0] amount;
  logic [LANES-1:0][WIDTH-1:0] word_data;
  logic out_valid;
  logic [LANES-1:0][WIDTH-1:0] out_data;

  // reset in the first cycle only
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_n == started_q);
    assume (in_shift < SHIFT_W'(GROUP));
  end

  // quarter-word path: the decoder's own issue decode picks the word of the
  // interleaved group and the rotation amount
  mgz_ldpc_issue_decode #(
      .LANES  (LANES),
      .WORDS  (WORDS),
      .SHIFT_W(SHIFT_W)
  ) u_issue_decode (
      .quarter(in_quarter),
      .shift  (in_shift),
      .word   (word),
      .amount (amount)
  );

  for (genvar lane = 0; lane < LANES; lane++) begin : g_word
    assign word_data[lane] = in_group[lane*WORDS+int'(word)];
  end

  // each lane's row in a plain rotation of the whole group (rows 4k + w)
  // must be the one that the word and amount pick, and the checker holds the
  // rotator to that amount. The amount must also stay below LANES, as the
  // core's checker asks, because the rotator alone would take LANES as zero.
  for (genvar lane = 0; lane < LANES; lane++) begin : g_row
    logic [SHIFT_W+2:0] row;
    assign row = ((SHIFT_W + 3)'(lane * WORDS) + (SHIFT_W + 3)'(in_quarter) +
        (SHIFT_W + 3)'(in_shift)) % (SHIFT_W + 3)'(GROUP);

    always_comb begin
      a_issue_row :
      assert ((int'(amount) < LANES) &&
              (int'(row) == ((lane + int'(amount)) % LANES) * WORDS + int'(word)));
    end
  end

  mgz_ldpc_rotate #(
      .LANES (LANES),
      .WIDTH (WIDTH),
      .STAGES(STAGES)
  ) u_rotate (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (in_valid),
      .in_amount(amount),
      .in_data  (word_data),
      .out_valid(out_valid),
      .out_data (out_data)
  );

  mgz_ldpc_rotate_chk #(
      .LANES (LANES),
      .WIDTH (WIDTH),
      .STAGES(STAGES)
  ) u_rotate_chk (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (in_valid),
      .in_amount(amount),
      .in_data  (word_data),
      .out_valid(out_valid),
      .out_data (out_data)
  );

endmodule
