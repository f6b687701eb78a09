module mgz_demap_rotated_side
  import mgz_demap_pkg::*;
(
    input logic clk,
    input logic [ST_BASE:ST_COEF] valid,
    input half_t half_s5,
    input half_t half_s7,
    input logic signed [COEF_W-1:0] quad_s2,
    input logic signed [TERM_W-1:0] linear_term_s2[2][SCALED_PIECES],
    input carry_save_t cross_odd_s3[HALF_LEVELS],
    input upper_t cross_odd_upper_s4[HALF_LEVELS][2],
    input logic [SPLIT_W-1:0] partner_linear_lower_s3,
    input logic signed [METRIC_W-1:0] partner_linear_s4,
    input logic [ODD_W-1:0] partner_odd_s4[4],
    input logic [ODD_W-1:0] partner_odd_s5[4],
    input logic [CURVE_W-1:0] partner_curve_s6[HALF_LEVELS],
    output lower_sum_t linear_lower_s3,
    output logic signed [METRIC_W-1:0] linear_s4,
    output logic [ODD_W-1:0] odd_s4[4],
    output logic [ODD_W-1:0] odd_s5[4],
    output logic [CURVE_W-1:0] curve_s6[HALF_LEVELS],
    output logic signed [METRIC_W-1:0] metric_s8[LEVELS]
);

  localparam int unsigned COUNT_W = 4;
  localparam int unsigned KEY_W = 33;
  localparam int unsigned KEY_LOWER_W = SPLIT_W + 1;
  localparam int unsigned KEY_UPPER_W = KEY_W - KEY_LOWER_W;
  localparam int STEPS = HALF_LEVELS - 1;
  localparam int unsigned CURVE_UPPER_W = CURVE_W - SPLIT_W;
  localparam logic signed [METRIC_W-1:0] METRIC_NONE = {1'b0, {(METRIC_W - 1) {1'b1}}};

  // the lower half of the own linear coefficient, and, as a sum and a carry
  // word each, the odd-square multiples (2m + 1)^2 of the own quadratic
  // coefficient and its 3, 5 and 7 multiples
  logic signed [TERM_W-1:0] linear_term_s3[2][SCALED_PIECES];
  carry_save_t curve_s3[HALF_LEVELS];
  carry_save_t odd_s3[1:3];
  logic [ODD_W-1:0] quad_s3;

  always_ff @(posedge clk) begin
    if (valid[ST_COEF]) begin
      linear_lower_s3 <= lower_sum(linear_parts(linear_term_s2));
      for (int m = 0; m < HALF_LEVELS; m++) begin
        curve_s3[m] <= multiple_terms(METRIC_W'(quad_s2), (2 * m + 1) * (2 * m + 1));
      end
      for (int i = 1; i <= 3; i++) begin
        odd_s3[i] <= multiple_terms(METRIC_W'(quad_s2), 2 * i + 1);
      end
      quad_s3 <= ODD_W'(quad_s2);
      linear_term_s3 <= linear_term_s2;
    end
  end

  // keys K(a) = aX - 2G from the partner's G, formed as 2(aX / 2 - G) over
  // two stages, the upper half of the own linear coefficient, and the
  // multiples resolved
  lower_sum_t key_lower_s4[LEVELS];
  logic [CURVE_W-1:0] curve_q[ST_KEY_LOWER:ST_COUNT][HALF_LEVELS];
  logic [ODD_W-1:0] odd_q[ST_KEY_LOWER:ST_KEY][4];
  parts_t key_lower_parts_s3[LEVELS];
  upper_t linear_upper_s3;

  always_comb begin
    for (int r = 0; r < LEVELS; r++) begin
      key_lower_parts_s3[r] =
          key_parts(cross_odd_s3[level_index(r)], {UPPER_W'(0), ~partner_linear_lower_s3}, r);
    end
    linear_upper_s3 = upper_sum(linear_parts(linear_term_s3), carry_t'(linear_lower_s3 >> SPLIT_W));
  end

  always_ff @(posedge clk) begin
    if (valid[ST_LINEAR]) begin
      for (int r = 0; r < LEVELS; r++) begin
        key_lower_s4[r] <= lower_sum(key_lower_parts_s3[r]);
      end
      for (int m = 0; m < HALF_LEVELS; m++) begin
        curve_q[ST_KEY_LOWER][m] <= CURVE_W'(resolve(curve_s3[m], (2 * m + 1) * (2 * m + 1)));
      end
      odd_q[ST_KEY_LOWER][0] <= quad_s3;
      for (int i = 1; i <= 3; i++) begin
        odd_q[ST_KEY_LOWER][i] <= ODD_W'(resolve(odd_s3[i], 2 * i + 1));
      end
      linear_s4 <= {linear_upper_s3, linear_lower_s3[SPLIT_W-1:0]};
    end
  end

  assign odd_s4 = odd_q[ST_KEY_LOWER];

  // The keys' upper halves, and the odd multiples 2(2m + 1)F of the own
  // terms as a sum and a carry word. The step comparisons below are split
  // at the same place: their lower bits, with the key's zero bit, are
  // compared a stage ahead, so that only the upper bits wait for the key's
  // upper half.
  logic signed [KEY_W-1:0] key_q[ST_KEY:ST_BASE][LEVELS];
  carry_save_t slope_s5[HALF_LEVELS];
  logic [LEVELS-1:1] below_lower_s5[LEVELS];
  parts_t key_upper_parts_s4[LEVELS];
  logic [LEVELS-1:1] below_lower_s4[LEVELS];
  logic [KEY_W-1:0] threshold_s4[1:STEPS];
  logic [KEY_LOWER_W-1:0] key_lower_bits_s4[LEVELS];

  always_comb begin
    for (int j = 1; j <= STEPS; j++) begin
      threshold_s4[j] = threshold(partner_odd_s4, j);
    end
    for (int r = 0; r < LEVELS; r++) begin
      key_lower_bits_s4[r] = {key_lower_s4[r][SPLIT_W-1:0], 1'b0};
      below_lower_s4[r] = '0;
      for (int j = 1; j <= STEPS; j++) begin
        below_lower_s4[r][HALF_LEVELS-j] = key_lower_bits_s4[r] < threshold_s4[j][KEY_LOWER_W-1:0];
        below_lower_s4[r][HALF_LEVELS+j] =
            ~key_lower_bits_s4[r] >= threshold_s4[j][KEY_LOWER_W-1:0];
      end
      key_upper_parts_s4[r] = key_parts(
        '{
            sum: upper_word(cross_odd_upper_s4[level_index(r)][0]),
            carry: upper_word(cross_odd_upper_s4[level_index(r)][1])
        },
        upper_word(
          ~upper_t'(partner_linear_s4 >> SPLIT_W)
        ),
        r
      );
    end
  end

  always_ff @(posedge clk) begin
    if (valid[ST_KEY_LOWER]) begin
      for (int r = 0; r < LEVELS; r++) begin
        key_q[ST_KEY][r] <= KEY_W'({
          upper_sum(key_upper_parts_s4[r], carry_t'(key_lower_s4[r] >> SPLIT_W)),
          key_lower_s4[r][SPLIT_W-1:0],
          1'b0
        });
      end
      for (int m = 0; m < HALF_LEVELS; m++) begin
        slope_s5[m] <= multiple_terms(linear_s4, 2 * (2 * m + 1));
      end
      below_lower_s5  <= below_lower_s4;
      curve_q[ST_KEY] <= curve_q[ST_KEY_LOWER];
      odd_q[ST_KEY]   <= odd_q[ST_KEY_LOWER];
    end
  end

  assign odd_s5 = odd_q[ST_KEY];

  // Along a row the metric is e*e*R + e*K(a) plus a term in a alone, and
  // moving from e to e + 2 lowers it exactly when K(a) < -4jR with
  // e = 2j - 1, that is K < 4|j|R for j < 0 and ~K >= 4jR for j > 0. These
  // comparisons form a thermometer, whose count c gives the best level
  // e = 2c - 15; steps outside the bit count are forced so that e stays
  // within its levels. The thresholds are R, 3R, 5R and 7R shifted, and
  // e*e*R is picked one-hot a stage later. Along a column the two sides
  // exchange their roles.
  logic [COUNT_W-1:0] count_q[ST_COUNT:ST_BASE][LEVELS];
  logic [HALF_LEVELS-1:0] pick_s6[LEVELS];
  logic [CURVE_W-1:0] square_s6[LEVELS];
  logic [LEVELS:0] below_s5[LEVELS];
  logic [LEVELS-1:0] best_s5[LEVELS];
  logic [HALF_LEVELS-1:0] pick_s5[LEVELS];
  logic signed [KEY_UPPER_W-1:0] threshold_upper_s5[1:STEPS];
  logic signed [KEY_UPPER_W-1:0] key_upper_s5[LEVELS];

  always_comb begin
    for (int j = 1; j <= STEPS; j++) begin
      threshold_upper_s5[j] = KEY_UPPER_W'(threshold(partner_odd_s5, j) >>> KEY_LOWER_W);
    end
    for (int r = 0; r < LEVELS; r++) begin
      key_upper_s5[r] = KEY_UPPER_W'(key_q[ST_KEY][r] >>> KEY_LOWER_W);
      below_s5[r] = '0;
      below_s5[r][0] = 1'b1;
      for (int j = -STEPS; j <= STEPS; j++) begin
        if (!step_used(half_s5, j)) begin
          below_s5[r][j+HALF_LEVELS] = j < 0;
        end else if (j < 0) begin
          below_s5[r][j+HALF_LEVELS] = key_upper_s5[r] < threshold_upper_s5[-j] ||
              (key_upper_s5[r] == threshold_upper_s5[-j] && below_lower_s5[r][j+HALF_LEVELS]);
        end else if (j == 0) begin
          below_s5[r][j+HALF_LEVELS] = key_q[ST_KEY][r][KEY_W-1];
        end else begin
          below_s5[r][j+HALF_LEVELS] = ~key_upper_s5[r] > threshold_upper_s5[j] ||
              (~key_upper_s5[r] == threshold_upper_s5[j] && below_lower_s5[r][j+HALF_LEVELS]);
        end
      end
      for (int c = 0; c < LEVELS; c++) begin
        best_s5[r][c] = below_s5[r][c] && !below_s5[r][c+1];
      end
      for (int m = 0; m < HALF_LEVELS; m++) begin
        pick_s5[r][m] = best_s5[r][HALF_LEVELS+m] || best_s5[r][HALF_LEVELS-1-m];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid[ST_KEY]) begin
      for (int r = 0; r < LEVELS; r++) begin
        count_q[ST_COUNT][r] <= thermometer_count(best_s5[r]);
        pick_s6[r] <= pick_s5[r];
      end
      key_q[ST_COUNT]   <= key_q[ST_KEY];
      curve_q[ST_COUNT] <= curve_q[ST_KEY];
    end
  end

  assign curve_s6 = curve_q[ST_COUNT];

  // The metric at the best level is the own term, -16K, K, e*e*R and 2cK.
  // Its lower half is added a stage ahead of its upper half, which takes
  // the lower half's carries: the base (own term and -16K) in stages 6 and
  // 7, and the rest with it in stages 7 and 8. Slots outside the levels
  // drop out.
  lower_sum_t base_lower_s6[LEVELS];
  upper_t base_upper_s7[LEVELS];
  lower_sum_t metric_lower_s7[LEVELS];
  logic [CURVE_UPPER_W-1:0] curve_upper_s6[HALF_LEVELS];
  upper_t slope_upper_s6[HALF_LEVELS][2];
  logic [CURVE_UPPER_W-1:0] square_upper_s7[LEVELS];
  parts_t base_parts_s5[LEVELS];
  parts_t base_upper_parts_s6[LEVELS];
  parts_t metric_parts_s6[LEVELS];
  parts_t metric_upper_parts_s7[LEVELS];

  always_comb begin
    for (int r = 0; r < LEVELS; r++) begin
      square_s6[r] = pick_curve(partner_curve_s6, pick_s6[r]);
      base_parts_s5[r] = base_parts(METRIC_W'(curve_q[ST_KEY][level_index(r)]),
                                    slope_s5[level_index(r)], key_q[ST_KEY][r], r);
      base_upper_parts_s6[r] = base_parts(
        upper_word(
          upper_t'(curve_upper_s6[level_index(r)])
        ),
        '{
            sum: upper_word(slope_upper_s6[level_index(r)][0]),
            carry: upper_word(slope_upper_s6[level_index(r)][1])
        },
        key_q[ST_COUNT][r],
        r
      );
      metric_parts_s6[r] = metric_parts(
        METRIC_W'(base_lower_s6[r][SPLIT_W-1:0]),
        METRIC_W'(square_s6[r]),
        key_q[ST_COUNT][r],
        count_q[ST_COUNT][r]
      );
      metric_upper_parts_s7[r] = metric_parts(
        upper_word(
          base_upper_s7[r]
        ),
        upper_word(
          upper_t'(square_upper_s7[r])
        ),
        key_q[ST_BASE][r],
        count_q[ST_BASE][r]
      );
    end
  end

  always_ff @(posedge clk) begin
    if (valid[ST_KEY]) begin
      for (int r = 0; r < LEVELS; r++) begin
        base_lower_s6[r] <= lower_sum(base_parts_s5[r]);
      end
      for (int m = 0; m < HALF_LEVELS; m++) begin
        curve_upper_s6[m] <= CURVE_UPPER_W'(curve_q[ST_KEY][m] >> SPLIT_W);
        slope_upper_s6[m][0] <= upper_t'(slope_s5[m].sum >> SPLIT_W);
        slope_upper_s6[m][1] <= upper_t'(slope_s5[m].carry >> SPLIT_W);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid[ST_COUNT]) begin
      for (int r = 0; r < LEVELS; r++) begin
        base_upper_s7[r] <= upper_sum(
            base_upper_parts_s6[r], carry_t'(base_lower_s6[r] >> SPLIT_W)
        );
        metric_lower_s7[r] <= lower_sum(metric_parts_s6[r]);
        square_upper_s7[r] <= CURVE_UPPER_W'(square_s6[r] >> SPLIT_W);
      end
      count_q[ST_BASE] <= count_q[ST_COUNT];
      key_q[ST_BASE]   <= key_q[ST_COUNT];
    end
  end

  always_ff @(posedge clk) begin
    if (valid[ST_BASE]) begin
      for (int r = 0; r < LEVELS; r++) begin
        if (slot_used(half_s7, r)) begin
          metric_s8[r] <= {
            upper_sum(metric_upper_parts_s7[r], carry_t'(metric_lower_s7[r] >> SPLIT_W)),
            metric_lower_s7[r][SPLIT_W-1:0]
          };
        end else begin
          metric_s8[r] <= METRIC_NONE;
        end
      end
    end
  end

  // F or G as the words of its terms
  function automatic parts_t linear_parts(logic signed [TERM_W-1:0] terms[2][SCALED_PIECES]);
    parts_t words;
    for (int c = 0; c < 2; c++) begin
      for (int p = 0; p < SCALED_PIECES; p++) begin
        words[SCALED_PIECES*c+p] = METRIC_W'(terms[c][p]) << (SCALED_PIECE_W * p);
      end
    end
    return words;
  endfunction

  // aX / 2 - G for the level a of the slot, from the odd multiple |a|X / 2
  // and the complement of G
  function automatic parts_t key_parts(carry_save_t odd, word_t linear_inverse, int unsigned slot);
    int ones;
    word_t odd_sum;
    word_t odd_carry;
    ones = multiple_ones(2 * int'(level_index(slot)) + 1);
    if (slot >= HALF_LEVELS) begin
      ones = ones + 1;
      odd_sum = odd.sum;
      odd_carry = odd.carry;
    end else begin
      ones = 3 - ones;
      odd_sum = ~odd.sum;
      odd_carry = ~odd.carry;
    end
    return {
      word_t'(0),
      word_t'(0),
      word_t'(0),
      word_t'(0),
      word_t'(ones),
      linear_inverse,
      odd_carry,
      odd_sum
    };
  endfunction

  // own term a*a*P - 2aF = curve -+ slope, and -16K
  function automatic parts_t base_parts(word_t curve, carry_save_t slope,
                                        logic signed [KEY_W-1:0] key, int unsigned slot);
    int ones;
    word_t slope_sum;
    word_t slope_carry;
    ones = multiple_ones(2 * (2 * int'(level_index(slot)) + 1));
    if (slot >= HALF_LEVELS) begin
      ones = 3 - ones;
      slope_sum = ~slope.sum;
      slope_carry = ~slope.carry;
    end else begin
      ones = ones + 1;
      slope_sum = slope.sum;
      slope_carry = slope.carry;
    end
    return {
      word_t'(0),
      word_t'(0),
      word_t'(0),
      word_t'(ones),
      ~(METRIC_W'(key) << 4),
      slope_carry,
      slope_sum,
      curve
    };
  endfunction

  // base, e*e*R, K and 2cK
  function automatic parts_t metric_parts(word_t base, word_t square, logic signed [KEY_W-1:0] key,
                                          logic [COUNT_W-1:0] count);
    return {
      word_t'(0),
      key_times(key, count[3], 4),
      key_times(key, count[2], 3),
      key_times(key, count[1], 2),
      key_times(key, count[0], 1),
      METRIC_W'(key),
      square,
      base
    };
  endfunction

  // 4jR from R, 3R, 5R and 7R
  function automatic logic signed [KEY_W-1:0] threshold(logic [ODD_W-1:0] odd[4], int step);
    int shift;
    int rest;
    shift = 2;
    rest  = step;
    while ((rest & 1) == 0) begin
      rest  = rest >> 1;
      shift = shift + 1;
    end
    return KEY_W'(odd[rest>>1]) << shift;
  endfunction

  // count of a thermometer from the one-hot position of its last set bit
  function automatic logic [COUNT_W-1:0] thermometer_count(logic [LEVELS-1:0] best);
    logic [COUNT_W-1:0] count;
    count = '0;
    for (int c = 0; c < LEVELS; c++) begin
      if (best[c]) begin
        count = count | COUNT_W'(c);
      end
    end
    return count;
  endfunction

  // key << shift where the count bit is set
  function automatic word_t key_times(logic signed [KEY_W-1:0] key, logic count_bit, int shift);
    return count_bit ? METRIC_W'(key) << shift : '0;
  endfunction

  function automatic int unsigned level_index(int unsigned slot);
    return (slot >= HALF_LEVELS) ? slot - HALF_LEVELS : HALF_LEVELS - 1 - slot;
  endfunction

  function automatic logic step_used(half_t half, int step);
    int limit;
    limit = (1 << half) - 1;
    return step >= -limit && step <= limit;
  endfunction

  function automatic logic slot_used(half_t half, int unsigned slot);
    int unsigned reach;
    reach = 1 << half;
    return slot + reach >= HALF_LEVELS && slot < HALF_LEVELS + reach;
  endfunction

  // the odd square of (2c - 15) as a one-hot pick among 1, 9, .., 225
  function automatic logic [CURVE_W-1:0] pick_curve(logic [CURVE_W-1:0] curve[HALF_LEVELS],
                                                    logic [HALF_LEVELS-1:0] pick);
    logic [CURVE_W-1:0] value;
    value = '0;
    for (int m = 0; m < HALF_LEVELS; m++) begin
      value = value | (curve[m] & {CURVE_W{pick[m]}});
    end
    return value;
  endfunction

endmodule
