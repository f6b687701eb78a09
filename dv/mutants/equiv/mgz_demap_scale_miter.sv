module mgz_demap_scale_miter
  import mgz_pkg::*;
#(
    parameter  int unsigned RAW_W         = 34,
    parameter  int unsigned MAG_W         = 33,
    localparam int unsigned WEIGHT_W      = NOISE_W,
    localparam int unsigned SHIFT_CFG_W   = 6,
    localparam int unsigned ST_RAW        = 11,
    localparam int unsigned ST_DIFFERENCE = 12,
    localparam int unsigned ST_MAG        = 13,
    localparam int unsigned ST_PART       = 14,
    localparam int unsigned ST_PAIR       = 15,
    localparam int unsigned ST_PROD       = 16,
    localparam int unsigned ST_SHIFT      = 17
) (
    input logic clk,
    input logic valid_s10,
    input logic signed [RAW_W-1:0] minuend_s10,
    input logic signed [RAW_W-1:0] subtrahend_s10,
    input logic used_s11,
    input logic [WEIGHT_W-1:0] weight_s12,
    input logic [SHIFT_CFG_W-1:0] shift_s16
);

  // The demapper's valid flags form a shift register, and a bit's use flag
  // travels with its beat in the stage configuration, loaded with the same
  // valid flags. The miter drives both copies the same way; every other
  // input is free.
  logic [ST_SHIFT:ST_RAW] valid_q;
  logic [ST_SHIFT:ST_DIFFERENCE] used_q;

  always_ff @(posedge clk) begin
    valid_q <= {valid_q[ST_SHIFT-1:ST_RAW], valid_s10};
  end

  always_ff @(posedge clk) begin
    if (valid_q[ST_RAW]) begin
      used_q[ST_DIFFERENCE] <= used_s11;
    end
    for (int s = ST_DIFFERENCE + 1; s <= ST_SHIFT; s++) begin
      if (valid_q[s-1]) begin
        used_q[s] <= used_q[s-1];
      end
    end
  end

  logic [LLR_W-1:0] original_llr;
  logic [LLR_W-1:0] mutant_llr;

  mgz_demap_scale #(
      .RAW_W(RAW_W),
      .MAG_W(MAG_W)
  ) u_original (
      .clk           (clk),
      .valid         ({valid_q, valid_s10}),
      .minuend_s10   (minuend_s10),
      .subtrahend_s10(subtrahend_s10),
      .weight_s12    (weight_s12),
      .used_s12      (used_q[ST_DIFFERENCE]),
      .shift_s16     (shift_s16),
      .used_s17      (used_q[ST_SHIFT]),
      .llr_s18       (original_llr)
  );

  mgz_demap_scale_mutant #(
      .RAW_W(RAW_W),
      .MAG_W(MAG_W)
  ) u_mutant (
      .clk           (clk),
      .valid         ({valid_q, valid_s10}),
      .minuend_s10   (minuend_s10),
      .subtrahend_s10(subtrahend_s10),
      .weight_s12    (weight_s12),
      .used_s12      (used_q[ST_DIFFERENCE]),
      .shift_s16     (shift_s16),
      .used_s17      (used_q[ST_SHIFT]),
      .llr_s18       (mutant_llr)
  );

  // the scaling stages have no reset, so both copies start with the same
  // contents
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  logic [5:0] stage_equal;

  always_comb begin
    stage_equal[0] = (u_original.minuend_s11 == u_mutant.minuend_s11)
        && (u_original.subtrahend_s11 == u_mutant.subtrahend_s11)
        && (u_original.forward_lower_s12 == u_mutant.forward_lower_s12)
        && (u_original.backward_lower_s12 == u_mutant.backward_lower_s12)
        && (u_original.minuend_upper_s12 == u_mutant.minuend_upper_s12)
        && (u_original.subtrahend_upper_s12 == u_mutant.subtrahend_upper_s12)
        && (u_original.mag_s13 == u_mutant.mag_s13)
        && (u_original.negative_q == u_mutant.negative_q)
        && (u_original.llr_s18 == u_mutant.llr_s18);
    stage_equal[1] = u_original.weight_s13 == u_mutant.weight_s13;
    stage_equal[2] = 1'b1;
    for (int d = 0; d < 8; d++) begin
      stage_equal[2] = stage_equal[2] && (u_original.part_low_s14[d] == u_mutant.part_low_s14[d])
          && (u_original.part_high_s14[d] == u_mutant.part_high_s14[d]);
    end
    stage_equal[3] = (u_original.lower_s15 == u_mutant.lower_s15)
        && (u_original.upper_s15 == u_mutant.upper_s15);
    stage_equal[4] = u_original.prod_s16 == u_mutant.prod_s16;
    stage_equal[5] = (u_original.half_s17 == u_mutant.half_s17)
        && (u_original.saturate_s17 == u_mutant.saturate_s17);
  end

  always_comb begin
    if (!started) assume (&stage_equal);
  end

  outputs_equal :
  assert property (@(posedge clk) original_llr == mutant_llr);

  // helper invariants for the induction: a stage of the copies may differ
  // only where the beat in it leaves the bit unused, or where it holds no
  // beat that its next stage takes
  helper_common :
  assert property (@(posedge clk) !started || stage_equal[0]);
  helper_weight :
  assert property (@(posedge clk) !started || !(valid_q[ST_MAG] && used_q[ST_MAG]) || stage_equal[1]);
  helper_part :
  assert property (@(posedge clk) !started || !(valid_q[ST_PART] && used_q[ST_PART]) || stage_equal[2]);
  helper_pair :
  assert property (@(posedge clk) !started || !(valid_q[ST_PAIR] && used_q[ST_PAIR]) || stage_equal[3]);
  helper_product :
  assert property (@(posedge clk) !started || !(valid_q[ST_PROD] && used_q[ST_PROD]) || stage_equal[4]);
  helper_round :
  assert property (@(posedge clk) !started || !(valid_q[ST_SHIFT] && used_q[ST_SHIFT]) || stage_equal[5]);

endmodule
