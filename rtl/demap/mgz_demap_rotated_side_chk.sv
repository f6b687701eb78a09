module mgz_demap_rotated_side_chk
  import mgz_demap_pkg::*;
#(
    parameter int unsigned KEY_W = 33
) (
    input logic clk,
    input logic valid_s5,
    input half_t half_s5,
    input logic signed [KEY_W-1:0] key_s5[LEVELS],
    input logic [ODD_W-1:0] partner_odd_s5[4],
    input logic [LEVELS:0] below_s5[LEVELS]
);

  localparam int STEPS = HALF_LEVELS - 1;

  // The step comparisons are formed in two parts over two stages. Each used
  // step must still agree with the whole signed comparison of the key
  // against 4|j|R, ties included, although a tie leaves the metric as it is.
  logic signed [KEY_W-1:0] threshold_s5[1:STEPS];
  logic [LEVELS:0] expected_s5[LEVELS];
  int limit;

  always_comb begin
    for (int j = 1; j <= STEPS; j++) begin
      threshold_s5[j] = step_threshold(j);
    end
    limit = (1 << half_s5) - 1;
    for (int r = 0; r < LEVELS; r++) begin
      expected_s5[r] = below_s5[r];
      for (int j = 1; j <= STEPS; j++) begin
        if (j <= limit) begin
          expected_s5[r][HALF_LEVELS-j] = key_s5[r] < threshold_s5[j];
          expected_s5[r][HALF_LEVELS+j] = ~key_s5[r] >= threshold_s5[j];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s5 === 1'b1) begin
      for (int r = 0; r < LEVELS; r++) begin
        assert (below_s5[r] === expected_s5[r])
        else
          $error(
              "rotated slot %0d: step comparisons %b, whole comparison gives %b",
              r,
              below_s5[r],
              expected_s5[r]
          );
      end
    end
  end

  // 4jR as the odd multiple of R in j, shifted by the power of two in j
  function automatic logic signed [KEY_W-1:0] step_threshold(int step);
    int power;
    power = 0;
    while (step % (2 << power) == 0) begin
      power++;
    end
    return KEY_W'(partner_odd_s5[(step>>power)/2]) << (power + 2);
  endfunction

endmodule

bind mgz_demap_rotated_side mgz_demap_rotated_side_chk #(
    .KEY_W(KEY_W)
) u_side_chk (
    .clk           (clk),
    .valid_s5      (valid[ST_KEY]),
    .half_s5       (half_s5),
    .key_s5        (key_q[ST_KEY]),
    .partner_odd_s5(partner_odd_s5),
    .below_s5      (below_s5)
);
