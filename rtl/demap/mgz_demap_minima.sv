module mgz_demap_minima
  import mgz_demap_pkg::METRIC_W;
#(
    localparam int unsigned LEVELS = 16,
    localparam int unsigned OUT_BITS = 8,
    // stages of the demapper pipeline, the slot metrics being stage 8
    localparam int unsigned ST_METRIC = 8,
    localparam int unsigned ST_PAIR = 9
) (
    input logic clk,
    input logic [ST_PAIR:ST_METRIC] valid,
    input logic signed [METRIC_W-1:0] metric_s8[2][LEVELS],
    input logic [1:0] half_s10,
    output logic signed [METRIC_W-1:0] metric_one[OUT_BITS],
    output logic signed [METRIC_W-1:0] metric_zero[OUT_BITS]
);

  localparam int unsigned HALF_LEVELS = LEVELS / 2;
  localparam int unsigned LABELS = 4;

  // Minima over the slots of each label bit of 256-QAM, whose subsets serve
  // the smaller sizes too. Bits 0 to 2 never split a neighbouring pair, and
  // bit 3 takes slots 4m and 4m + 3 for value 1, 4m + 1 and 4m + 2 for 0.
  logic signed [METRIC_W-1:0] pair_s9[2][HALF_LEVELS];
  logic signed [METRIC_W-1:0] ring_s9[2][2][LABELS];

  always_ff @(posedge clk) begin
    if (valid[ST_METRIC]) begin
      for (int side = 0; side < 2; side++) begin
        for (int m = 0; m < HALF_LEVELS; m++) begin
          pair_s9[side][m] <= smaller(metric_s8[side][2*m], metric_s8[side][2*m+1]);
        end
        for (int m = 0; m < LABELS; m++) begin
          ring_s9[side][1][m] <= smaller(metric_s8[side][4*m], metric_s8[side][4*m+3]);
          ring_s9[side][0][m] <= smaller(metric_s8[side][4*m+1], metric_s8[side][4*m+2]);
        end
      end
    end
  end

  // quads serve bits 0 and 1, mids bit 2
  logic signed [METRIC_W-1:0] quad_s10[2][LABELS];
  logic signed [METRIC_W-1:0] mid_s10[2][2][2];
  logic signed [METRIC_W-1:0] ring_s10[2][2][2];

  always_ff @(posedge clk) begin
    if (valid[ST_PAIR]) begin
      for (int side = 0; side < 2; side++) begin
        for (int m = 0; m < LABELS; m++) begin
          quad_s10[side][m] <= smaller(pair_s9[side][2*m], pair_s9[side][2*m+1]);
        end
        for (int m = 0; m < 2; m++) begin
          mid_s10[side][1][m]  <= smaller(pair_s9[side][4*m], pair_s9[side][4*m+3]);
          mid_s10[side][0][m]  <= smaller(pair_s9[side][4*m+1], pair_s9[side][4*m+2]);
          ring_s10[side][1][m] <= smaller(ring_s9[side][1][2*m], ring_s9[side][1][2*m+1]);
          ring_s10[side][0][m] <= smaller(ring_s9[side][0][2*m], ring_s9[side][0][2*m+1]);
        end
      end
    end
  end

  // label-bit minima, then each output bit takes its pair
  logic signed [METRIC_W-1:0] label_min_s10[2][LABELS][2];

  always_comb begin
    for (int side = 0; side < 2; side++) begin
      label_min_s10[side][0][1] = smaller(quad_s10[side][0], quad_s10[side][1]);
      label_min_s10[side][0][0] = smaller(quad_s10[side][2], quad_s10[side][3]);
      label_min_s10[side][1][1] = smaller(quad_s10[side][0], quad_s10[side][3]);
      label_min_s10[side][1][0] = smaller(quad_s10[side][1], quad_s10[side][2]);
      for (int v = 0; v < 2; v++) begin
        label_min_s10[side][2][v] = smaller(mid_s10[side][v][0], mid_s10[side][v][1]);
        label_min_s10[side][3][v] = smaller(ring_s10[side][v][0], ring_s10[side][v][1]);
      end
    end
  end

  // Bit n of the smaller sizes is label bit n + 4 - h of 256-QAM on the used
  // slots, and bit 1 is its inverse. Bit 2n comes from the rows and bit
  // 2n + 1 from the columns. The demapper registers the pairs with its own
  // class selection.
  always_comb begin
    for (int n = 0; n < LABELS; n++) begin
      for (int side = 0; side < 2; side++) begin
        if (n > int'(half_s10)) begin
          metric_one[2*n+side]  = '0;
          metric_zero[2*n+side] = '0;
        end else if (n == 1 && half_s10 != 2'd3) begin
          metric_one[2*n+side]  = label_min_s10[side][label_of(half_s10, n)][0];
          metric_zero[2*n+side] = label_min_s10[side][label_of(half_s10, n)][1];
        end else begin
          metric_one[2*n+side]  = label_min_s10[side][label_of(half_s10, n)][1];
          metric_zero[2*n+side] = label_min_s10[side][label_of(half_s10, n)][0];
        end
      end
    end
  end

  function automatic logic signed [METRIC_W-1:0] smaller(logic signed [METRIC_W-1:0] a,
                                                         logic signed [METRIC_W-1:0] b);
    return (a <= b) ? a : b;
  endfunction

  // the 256-QAM label bit of bit n; bits beyond the size wrap, and are zero
  function automatic logic [1:0] label_of(logic [1:0] half, int unsigned n);
    return (n == 0) ? 2'd0 : 2'(n) + 2'd3 - half;
  endfunction

endmodule
