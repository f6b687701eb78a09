module mgz_demap_scale
  import mgz_pkg::*;
#(
    parameter  int unsigned RAW_W       = 34,
    parameter  int unsigned MAG_W       = 33,
    localparam int unsigned WEIGHT_W    = NOISE_W,
    localparam int unsigned SHIFT_CFG_W = 6,
    // stages of the demapper pipeline, the raw metric being stage 11
    localparam int unsigned ST_RAW      = 11,
    localparam int unsigned ST_SHIFT    = 17
) (
    input logic clk,
    input logic [ST_SHIFT:ST_RAW-1] valid,
    input logic signed [RAW_W-1:0] minuend_s10,
    input logic signed [RAW_W-1:0] subtrahend_s10,
    input logic [WEIGHT_W-1:0] weight_s12,
    input logic used_s12,
    input logic [SHIFT_CFG_W-1:0] shift_s16,
    input logic used_s17,
    output logic [LLR_W-1:0] llr_s18
);

  localparam int unsigned ST_DIFFERENCE = ST_RAW + 1;
  localparam int unsigned ST_MAG = ST_DIFFERENCE + 1;
  localparam int unsigned ST_PART = ST_MAG + 1;
  localparam int unsigned ST_PAIR = ST_PART + 1;
  localparam int unsigned ST_PROD = ST_PAIR + 1;
  localparam int unsigned RAW_LOW_W = RAW_W / 2;
  localparam int unsigned RAW_HIGH_W = RAW_W - RAW_LOW_W;
  localparam int unsigned WEIGHT_PARTS = 8;
  localparam int unsigned DIGIT_W = WEIGHT_W / WEIGHT_PARTS;
  localparam int unsigned MAG_LOW_W = (MAG_W + 1) / 2;
  localparam int unsigned MAG_HIGH_W = MAG_W - MAG_LOW_W;
  localparam int unsigned PART_LOW_W = MAG_LOW_W + DIGIT_W;
  localparam int unsigned PART_HIGH_W = MAG_HIGH_W + DIGIT_W;
  localparam int unsigned LOWER_W = MAG_LOW_W + WEIGHT_W;
  localparam int unsigned UPPER_W = MAG_HIGH_W + WEIGHT_W;
  localparam int unsigned PROD_W = MAG_W + WEIGHT_W;
  localparam int unsigned SCALED_W = PROD_W + 1;

  // Magnitude and sign: both differences at once, so that the magnitude
  // takes no negation, each formed as its lower half with the borrow in one
  // stage and its upper half in the next.
  logic signed [RAW_W-1:0] minuend_s11;
  logic signed [RAW_W-1:0] subtrahend_s11;
  logic [RAW_LOW_W:0] forward_lower_s12;
  logic [RAW_LOW_W:0] backward_lower_s12;
  logic [RAW_HIGH_W-1:0] minuend_upper_s12;
  logic [RAW_HIGH_W-1:0] subtrahend_upper_s12;
  logic [RAW_HIGH_W-1:0] forward_upper_s12;
  logic [RAW_HIGH_W-1:0] backward_upper_s12;
  logic [MAG_W-1:0] mag_s13;
  logic [ST_SHIFT:ST_MAG] negative_q;
  logic [WEIGHT_W-1:0] weight_s13;

  always_ff @(posedge clk) begin
    if (valid[ST_RAW-1]) begin
      minuend_s11 <= minuend_s10;
      subtrahend_s11 <= subtrahend_s10;
    end
  end

  always_ff @(posedge clk) begin
    if (valid[ST_RAW]) begin
      forward_lower_s12 <= {1'b0, minuend_s11[RAW_LOW_W-1:0]}
          - {1'b0, subtrahend_s11[RAW_LOW_W-1:0]};
      backward_lower_s12 <= {1'b0, subtrahend_s11[RAW_LOW_W-1:0]}
          - {1'b0, minuend_s11[RAW_LOW_W-1:0]};
      minuend_upper_s12 <= minuend_s11[RAW_W-1:RAW_LOW_W];
      subtrahend_upper_s12 <= subtrahend_s11[RAW_W-1:RAW_LOW_W];
    end
  end

  assign forward_upper_s12 = minuend_upper_s12 - subtrahend_upper_s12
      - RAW_HIGH_W'(forward_lower_s12[RAW_LOW_W]);
  assign backward_upper_s12 = subtrahend_upper_s12 - minuend_upper_s12
      - RAW_HIGH_W'(backward_lower_s12[RAW_LOW_W]);

  always_ff @(posedge clk) begin
    if (valid[ST_DIFFERENCE]) begin
      negative_q[ST_MAG] <= forward_upper_s12[RAW_HIGH_W-1];
      if (forward_upper_s12[RAW_HIGH_W-1]) begin
        mag_s13 <= MAG_W'({backward_upper_s12, backward_lower_s12[RAW_LOW_W-1:0]});
      end else begin
        mag_s13 <= MAG_W'({forward_upper_s12, forward_lower_s12[RAW_LOW_W-1:0]});
      end
    end
  end

  // each bit takes its own copy of the weight, loaded only while the bit is
  // in use, which also keeps synthesis from merging the copies into one
  // register that reaches every bit's multipliers
  always_ff @(posedge clk) begin
    if (valid[ST_DIFFERENCE] && used_s12) begin
      weight_s13 <= weight_s12;
    end
  end

  for (genvar s = ST_MAG + 1; s <= ST_SHIFT; s++) begin : g_negative
    always_ff @(posedge clk) begin
      if (valid[s-1]) begin
        negative_q[s] <= negative_q[s-1];
      end
    end
  end

  // weighting: each half of the magnitude times each 2-bit digit of the
  // weight, then each half times the whole weight, then the two halves,
  // which keeps every carry chain within a stage short
  logic [PART_LOW_W-1:0] part_low_s14[WEIGHT_PARTS];
  logic [PART_HIGH_W-1:0] part_high_s14[WEIGHT_PARTS];
  logic [LOWER_W-1:0] lower_s15;
  logic [UPPER_W-1:0] upper_s15;
  logic [PROD_W-1:0] prod_s16;

  always_ff @(posedge clk) begin
    if (valid[ST_MAG]) begin
      for (int d = 0; d < WEIGHT_PARTS; d++) begin
        part_low_s14[d] <= PART_LOW_W'(mag_s13[MAG_LOW_W-1:0])
            * PART_LOW_W'(weight_s13[DIGIT_W*d+:DIGIT_W]);
        part_high_s14[d] <= PART_HIGH_W'(mag_s13[MAG_W-1:MAG_LOW_W])
            * PART_HIGH_W'(weight_s13[DIGIT_W*d+:DIGIT_W]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid[ST_PART]) begin
      lower_s15 <= lower_sum(part_low_s14);
      upper_s15 <= upper_sum(part_high_s14);
    end
  end

  always_ff @(posedge clk) begin
    if (valid[ST_PAIR]) begin
      prod_s16 <= PROD_W'(lower_s15) + (PROD_W'(upper_s15) << MAG_LOW_W);
    end
  end

  // rounding: t = 2 * mag >> S, then r = (t + 1) >> 1, and t >= 63 saturates
  logic [LLR_W-1:0] half_s17;
  logic saturate_s17;
  logic [SCALED_W-1:0] scaled_s16;

  assign scaled_s16 = {prod_s16, 1'b0} >> shift_s16;

  always_ff @(posedge clk) begin
    if (valid[ST_PROD]) begin
      half_s17 <= scaled_s16[LLR_W-1:0];
      saturate_s17 <= (scaled_s16[SCALED_W-1:LLR_W] != '0) || (&scaled_s16[LLR_W-1:0]);
    end
  end

  logic [LLR_W-1:0] rounded_s17;
  assign rounded_s17 = saturate_s17 ? LLR_W'(LLR_MAX) : LLR_W'((7'(half_s17) + 7'd1) >> 1);

  always_ff @(posedge clk) begin
    if (valid[ST_SHIFT]) begin
      if (used_s17) begin
        llr_s18 <= negative_q[ST_SHIFT] ? -rounded_s17 : rounded_s17;
      end else begin
        llr_s18 <= '0;
      end
    end
  end

  function automatic logic [LOWER_W-1:0] lower_sum(logic [PART_LOW_W-1:0] parts[WEIGHT_PARTS]);
    logic [LOWER_W-1:0] sum;
    sum = '0;
    for (int d = 0; d < WEIGHT_PARTS; d++) begin
      sum = sum + (LOWER_W'(parts[d]) << (DIGIT_W * d));
    end
    return sum;
  endfunction

  function automatic logic [UPPER_W-1:0] upper_sum(logic [PART_HIGH_W-1:0] parts[WEIGHT_PARTS]);
    logic [UPPER_W-1:0] sum;
    sum = '0;
    for (int d = 0; d < WEIGHT_PARTS; d++) begin
      sum = sum + (UPPER_W'(parts[d]) << (DIGIT_W * d));
    end
    return sum;
  endfunction

endmodule
