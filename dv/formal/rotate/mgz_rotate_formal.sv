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
  logic [LANES-1:0][WIDTH-1:0] expected;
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

  // plain rotation of the whole group, rows 4k + w
  for (genvar lane = 0; lane < LANES; lane++) begin : g_expected
    logic [SHIFT_W+2:0] row;
    assign row = ((SHIFT_W + 3)'(lane * WORDS) + (SHIFT_W + 3)'(in_quarter) +
        (SHIFT_W + 3)'(in_shift)) % (SHIFT_W + 3)'(GROUP);
    assign expected[lane] = in_group[row];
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

  // reference pipeline with the rotator's valid and flush rules
  logic [STAGES:1] ref_valid_q;
  logic [STAGES:1][LANES-1:0][WIDTH-1:0] ref_data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_valid_q <= '0;
    end else begin
      ref_valid_q <= {ref_valid_q[STAGES-1:1], in_valid} & ~{STAGES{flush}};
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      ref_data_q[1] <= expected;
    end
    for (int stage = 2; stage <= STAGES; stage++) begin
      if (ref_valid_q[stage-1]) begin
        ref_data_q[stage] <= ref_data_q[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      a_rotate_valid : assert (out_valid == ref_valid_q[STAGES]);
      if (out_valid) begin
        a_rotate_equal : assert (out_data == ref_data_q[STAGES]);
      end
    end
  end

endmodule
