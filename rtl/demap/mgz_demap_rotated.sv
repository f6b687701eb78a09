module mgz_demap_rotated
  import mgz_pkg::*;
  import mgz_demap_pkg::*;
#(
    localparam int unsigned BASIS_W  = 12,
    localparam int unsigned OUT_BITS = 8
) (
    input logic clk,
    input logic rst_n,
    input logic basis_write,
    input mgz_lane_e basis_lane,
    input logic basis_component,
    input logic [2*BASIS_W-1:0] basis_data,
    input logic cell_valid,
    input mgz_lane_e cell_lane,
    input mgz_cell_t cell_data,
    input logic [BPC_W-1:0] cell_bits,
    output logic metric_valid,
    output logic signed [METRIC_W-1:0] metric_one[OUT_BITS],
    output logic signed [METRIC_W-1:0] metric_zero[OUT_BITS]
);

  localparam int unsigned LANES_IN = 2;
  localparam int unsigned LEVELS = 16;
  localparam int unsigned HALF_LEVELS = LEVELS / 2;
  localparam int STEPS = HALF_LEVELS - 1;
  localparam int unsigned COUNT_W = 4;
  localparam int unsigned PRODUCT_W = 2 * BASIS_W;
  localparam int unsigned PIECES = 4;
  localparam int unsigned PIECE_W = PRODUCT_W / PIECES;
  localparam int unsigned PIECE_PRODUCT_W = PIECE_W + CSI_W + 1;
  localparam int unsigned SCALED_W = IQ_W + CSI_W;
  localparam int unsigned SCALED_PIECES = 4;
  localparam int unsigned SCALED_PIECE_W = SCALED_W / SCALED_PIECES;
  localparam int unsigned TERM_W = SCALED_PIECE_W + BASIS_W + 1;
  localparam int unsigned COEF_W = 32;
  localparam int unsigned KEY_W = 33;
  localparam int unsigned CURVE_W = 31;
  localparam int unsigned ODD_W = 29;
  localparam int unsigned CURVE_UPPER_W = CURVE_W - SPLIT_W;
  localparam logic signed [METRIC_W-1:0] METRIC_NONE = {1'b0, {(METRIC_W - 1) {1'b1}}};

  // lane products: the squares of both basis vectors and their cross product
  localparam int unsigned PRODUCTS = 3;
  localparam int unsigned PRODUCT_CROSS = 2;
  localparam int unsigned HALF_FACTOR_W = BASIS_W / 2;
  localparam int unsigned HALF_PRODUCT_W = BASIS_W + HALF_FACTOR_W + 1;

  // pipeline stages, counted from the demapper's input stage
  localparam int unsigned ST_PROJECT = 1;
  localparam int unsigned ST_COEF = 2;
  localparam int unsigned ST_LINEAR = 3;
  localparam int unsigned ST_KEY_LOWER = 4;
  localparam int unsigned ST_KEY = 5;
  localparam int unsigned ST_COUNT = 6;
  localparam int unsigned ST_BASE = 7;
  localparam int unsigned ST_METRIC = 8;
  localparam int unsigned ST_PAIR = 9;
  localparam int unsigned ST_QUAD = 10;

  // h - 1, with h = bits / 2 bits per axis
  typedef logic [1:0] half_t;

  // Index c is the component (0 for i, weighed by csi, and 1 for q, by
  // csi_q) and v the basis vector (0 for the rows, U1 and V1, and 1 for the
  // columns, U2 and V2).
  logic signed [BASIS_W-1:0] lane_basis_q[LANES_IN][2][2];
  logic signed [PRODUCT_W-1:0] lane_product_q[LANES_IN][PRODUCTS][2];
  logic [ST_QUAD:ST_PROJECT] valid_q;
  half_t half_q[ST_PROJECT:ST_QUAD];

  // lane basis and its products, from table words 4 and 5
  logic signed [BASIS_W-1:0] basis_first;
  logic signed [BASIS_W-1:0] basis_second;
  assign basis_first  = basis_data[BASIS_W-1:0];
  assign basis_second = basis_data[2*BASIS_W-1:BASIS_W];

  // The products are formed over the two cycles after the word, from a copy
  // of its two values, as each factor times the halves of the other and then
  // as the sum of the halves. A lane's cells follow its words 4 and 5 by
  // more than 50 beats.
  logic [1:0] product_pending_q;
  mgz_lane_e product_lane_q[2];
  logic product_component_q[2];
  logic signed [HALF_PRODUCT_W-1:0] half_product_q[PRODUCTS][2];
  logic signed [BASIS_W-1:0] product_factor_q[2];

  always_ff @(posedge clk) begin
    if (basis_write) begin
      lane_basis_q[basis_lane][basis_component][0] <= basis_first;
      lane_basis_q[basis_lane][basis_component][1] <= basis_second;
      product_lane_q[0] <= basis_lane;
      product_component_q[0] <= basis_component;
      product_factor_q[0] <= basis_first;
      product_factor_q[1] <= basis_second;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      product_pending_q <= '0;
    end else begin
      product_pending_q <= {product_pending_q[0], basis_write};
    end
  end

  always_ff @(posedge clk) begin
    if (product_pending_q[0]) begin
      for (int k = 0; k < PRODUCTS; k++) begin
        half_product_q[k][0] <= half_product(product_factor_q[k==1], product_factor_q[k!=0], 0);
        half_product_q[k][1] <= half_product(product_factor_q[k==1], product_factor_q[k!=0], 1);
      end
      product_lane_q[1] <= product_lane_q[0];
      product_component_q[1] <= product_component_q[0];
    end
  end

  always_ff @(posedge clk) begin
    if (product_pending_q[1]) begin
      for (int k = 0; k < PRODUCTS; k++) begin
        lane_product_q[product_lane_q[1]][k][product_component_q[1]] <=
            PRODUCT_W'(half_product_q[k][0]) + (PRODUCT_W'(half_product_q[k][1]) << HALF_FACTOR_W);
      end
    end
  end

  // cell valid and per-axis bit count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[ST_QUAD-1:ST_PROJECT], cell_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (cell_valid) begin
      half_q[ST_PROJECT] <= half_code(cell_bits);
    end
  end

  for (genvar s = ST_PROJECT + 1; s <= ST_QUAD; s++) begin : g_half
    always_ff @(posedge clk) begin
      if (valid_q[s-1]) begin
        half_q[s] <= half_q[s-1];
      end
    end
  end

  assign metric_valid = valid_q[ST_QUAD];

  // Synthesis builds a two-word sum as one ripple adder whenever its timing
  // estimate allows, and a ripple adder of 33 bits misses the clock without
  // layout repair. So products wider than 24 bits are formed from 5- or
  // 6-bit pieces of a factor and summed a stage later, multiples are kept as
  // a sum and a carry word, and F, G, the keys and the metrics add their
  // lower halves a stage ahead of their upper halves.

  // the weights times 6-bit pieces of the lane products, and times the
  // components
  logic signed [PIECE_PRODUCT_W-1:0] product_s1[PRODUCTS][2][PIECES];
  logic signed [SCALED_W-1:0] scaled_s1[2];
  logic signed [BASIS_W-1:0] basis_s1[2][2];
  logic signed [IQ_W-1:0] component_s0[2];
  logic [CSI_W-1:0] weight_s0[2];
  assign component_s0[0] = cell_data.i;
  assign component_s0[1] = cell_data.q;
  assign weight_s0[0] = cell_data.csi;
  assign weight_s0[1] = cell_data.csi_q;

  always_ff @(posedge clk) begin
    if (cell_valid) begin
      for (int c = 0; c < 2; c++) begin
        scaled_s1[c] <= $signed({1'b0, weight_s0[c]}) * SCALED_W'(component_s0[c]);
        for (int v = 0; v < 2; v++) begin
          basis_s1[c][v] <= lane_basis_q[cell_lane][c][v];
        end
        for (int k = 0; k < PRODUCTS; k++) begin
          for (int p = 0; p < PIECES; p++) begin
            product_s1[k][c][p] <= weigh_piece(weight_s0[c], lane_product_q[cell_lane][k][c], p);
          end
        end
      end
    end
  end

  // quad[0] = P, quad[1] = R and cross = X / 2, and 5-bit pieces of the
  // weighted components times the basis
  logic signed [COEF_W-1:0] quad_s2[2];
  logic signed [COEF_W-1:0] cross_s2;
  logic signed [TERM_W-1:0] linear_term_q[ST_COEF:ST_LINEAR][2][2][SCALED_PIECES];

  always_ff @(posedge clk) begin
    if (valid_q[ST_PROJECT]) begin
      for (int v = 0; v < 2; v++) begin
        quad_s2[v] <= COEF_W'(join_pieces(product_s1[v]));
        for (int c = 0; c < 2; c++) begin
          for (int p = 0; p < SCALED_PIECES; p++) begin
            linear_term_q[ST_COEF][v][c][p] <= scaled_term(scaled_s1[c], basis_s1[c][v], p);
          end
        end
      end
      cross_s2 <= COEF_W'(join_pieces(product_s1[PRODUCT_CROSS]));
    end
  end

  // the lower halves of linear[0] = F and linear[1] = G, and, as a sum and
  // a carry word each, the odd multiples (2m + 1)X / 2, the odd-square
  // multiples (2m + 1)^2 P and (2m + 1)^2 R, and 3R, 5R and 7R
  lower_sum_t linear_lower_s3[2];
  carry_save_t cross_odd_s3[HALF_LEVELS];
  carry_save_t curve_s3[2][HALF_LEVELS];
  carry_save_t odd_s3[2][1:3];
  logic [CURVE_W-1:0] quad_s3[2];

  always_ff @(posedge clk) begin
    if (valid_q[ST_COEF]) begin
      for (int v = 0; v < 2; v++) begin
        linear_lower_s3[v] <= lower_sum(linear_parts(linear_term_q[ST_COEF][v]));
        for (int m = 0; m < HALF_LEVELS; m++) begin
          curve_s3[v][m] <= multiple_terms(METRIC_W'(quad_s2[v]), (2 * m + 1) * (2 * m + 1));
        end
        for (int i = 1; i <= 3; i++) begin
          odd_s3[v][i] <= multiple_terms(METRIC_W'(quad_s2[v]), 2 * i + 1);
        end
        quad_s3[v] <= CURVE_W'(quad_s2[v]);
      end
      for (int m = 0; m < HALF_LEVELS; m++) begin
        cross_odd_s3[m] <= multiple_terms(METRIC_W'(cross_s2), 2 * m + 1);
      end
      linear_term_q[ST_LINEAR] <= linear_term_q[ST_COEF];
    end
  end

  // Side 0 runs over the rows (level a, own coefficients P and F) and side 1
  // over the columns (level e, own coefficients R and G). Slot r of a side
  // is level 2r - 15 whatever the bit count, so fewer bits use the middle
  // slots alone.

  // keys K(a) = aX - 2G, formed as 2(aX / 2 - G) over two stages, the upper
  // halves of F and G, and the multiples resolved
  lower_sum_t key_lower_s4[2][LEVELS];
  upper_t cross_odd_upper_s4[HALF_LEVELS][2];
  logic signed [METRIC_W-1:0] linear_s4[2];
  logic [CURVE_W-1:0] curve_q[ST_KEY_LOWER:ST_COUNT][2][HALF_LEVELS];
  logic [ODD_W-1:0] odd_q[ST_KEY_LOWER:ST_KEY][2][0:3];
  parts_t key_lower_parts_s3[2][LEVELS];
  upper_t linear_upper_s3[2];

  always_comb begin
    for (int side = 0; side < 2; side++) begin
      for (int r = 0; r < LEVELS; r++) begin
        key_lower_parts_s3[side][r] = key_parts(
            cross_odd_s3[level_index(r)], {UPPER_W'(0), ~linear_lower_s3[1-side][SPLIT_W-1:0]}, r);
      end
      linear_upper_s3[side] = upper_sum(linear_parts(linear_term_q[ST_LINEAR][side]),
                                        carry_t'(linear_lower_s3[side] >> SPLIT_W));
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[ST_LINEAR]) begin
      for (int side = 0; side < 2; side++) begin
        for (int r = 0; r < LEVELS; r++) begin
          key_lower_s4[side][r] <= lower_sum(key_lower_parts_s3[side][r]);
        end
        for (int m = 0; m < HALF_LEVELS; m++) begin
          curve_q[ST_KEY_LOWER][side][m] <=
              CURVE_W'(resolve(curve_s3[side][m], (2 * m + 1) * (2 * m + 1)));
        end
        odd_q[ST_KEY_LOWER][side][0] <= ODD_W'(quad_s3[side]);
        for (int i = 1; i <= 3; i++) begin
          odd_q[ST_KEY_LOWER][side][i] <= ODD_W'(resolve(odd_s3[side][i], 2 * i + 1));
        end
        linear_s4[side] <= {linear_upper_s3[side], linear_lower_s3[side][SPLIT_W-1:0]};
      end
      for (int m = 0; m < HALF_LEVELS; m++) begin
        cross_odd_upper_s4[m][0] <= upper_t'(cross_odd_s3[m].sum >> SPLIT_W);
        cross_odd_upper_s4[m][1] <= upper_t'(cross_odd_s3[m].carry >> SPLIT_W);
      end
    end
  end

  // the keys' upper halves, and the odd multiples 2(2m + 1)F of the own
  // terms as a sum and a carry word
  logic signed [KEY_W-1:0] key_q[ST_KEY:ST_BASE][2][LEVELS];
  carry_save_t slope_s5[2][HALF_LEVELS];
  parts_t key_upper_parts_s4[2][LEVELS];

  always_comb begin
    for (int side = 0; side < 2; side++) begin
      for (int r = 0; r < LEVELS; r++) begin
        key_upper_parts_s4[side][r] = key_parts(
          '{
              sum: upper_word(cross_odd_upper_s4[level_index(r)][0]),
              carry: upper_word(cross_odd_upper_s4[level_index(r)][1])
          },
          upper_word(
            ~upper_t'(linear_s4[1-side] >> SPLIT_W)
          ),
          r
        );
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[ST_KEY_LOWER]) begin
      for (int side = 0; side < 2; side++) begin
        for (int r = 0; r < LEVELS; r++) begin
          key_q[ST_KEY][side][r] <= KEY_W'({
            upper_sum(key_upper_parts_s4[side][r], carry_t'(key_lower_s4[side][r] >> SPLIT_W)),
            key_lower_s4[side][r][SPLIT_W-1:0],
            1'b0
          });
        end
        for (int m = 0; m < HALF_LEVELS; m++) begin
          slope_s5[side][m] <= multiple_terms(linear_s4[side], 2 * (2 * m + 1));
        end
      end
      curve_q[ST_KEY] <= curve_q[ST_KEY_LOWER];
      odd_q[ST_KEY]   <= odd_q[ST_KEY_LOWER];
    end
  end

  // Along a row the metric is e*e*R + e*K(a) plus a term in a alone, and
  // moving from e to e + 2 lowers it exactly when K(a) < -4jR with
  // e = 2j - 1, that is K < 4|j|R for j < 0 and ~K >= 4jR for j > 0. These
  // comparisons form a thermometer, whose count c gives the best level
  // e = 2c - 15; steps outside the bit count are forced so that e stays
  // within its levels. The thresholds are R, 3R, 5R and 7R shifted, and
  // e*e*R is picked one-hot a stage later.
  logic [COUNT_W-1:0] count_q[ST_COUNT:ST_BASE][2][LEVELS];
  logic [HALF_LEVELS-1:0] pick_s6[2][LEVELS];
  logic [CURVE_W-1:0] square_s6[2][LEVELS];
  logic [LEVELS:0] below_s5[2][LEVELS];
  logic [LEVELS-1:0] best_s5[2][LEVELS];
  logic [HALF_LEVELS-1:0] pick_s5[2][LEVELS];

  always_comb begin
    for (int side = 0; side < 2; side++) begin
      for (int r = 0; r < LEVELS; r++) begin
        below_s5[side][r] = '0;
        below_s5[side][r][0] = 1'b1;
        for (int j = -STEPS; j <= STEPS; j++) begin
          if (!step_used(half_q[ST_KEY], j)) begin
            below_s5[side][r][j+HALF_LEVELS] = j < 0;
          end else if (j < 0) begin
            below_s5[side][r][j+HALF_LEVELS] = key_q[ST_KEY][side][r] <
                threshold(odd_q[ST_KEY][1-side], -j);
          end else if (j == 0) begin
            below_s5[side][r][j+HALF_LEVELS] = key_q[ST_KEY][side][r][KEY_W-1];
          end else begin
            below_s5[side][r][j+HALF_LEVELS] = ~key_q[ST_KEY][side][r] >=
                threshold(odd_q[ST_KEY][1-side], j);
          end
        end
        for (int c = 0; c < LEVELS; c++) begin
          best_s5[side][r][c] = below_s5[side][r][c] && !below_s5[side][r][c+1];
        end
        for (int m = 0; m < HALF_LEVELS; m++) begin
          pick_s5[side][r][m] = best_s5[side][r][HALF_LEVELS+m] || best_s5[side][r][HALF_LEVELS-1-m];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[ST_KEY]) begin
      for (int side = 0; side < 2; side++) begin
        for (int r = 0; r < LEVELS; r++) begin
          count_q[ST_COUNT][side][r] <= thermometer_count(best_s5[side][r]);
          pick_s6[side][r] <= pick_s5[side][r];
        end
      end
      key_q[ST_COUNT]   <= key_q[ST_KEY];
      curve_q[ST_COUNT] <= curve_q[ST_KEY];
    end
  end

  // The metric at the best level is the own term, -16K, K, e*e*R and 2cK.
  // Its lower half is added a stage ahead of its upper half, which takes
  // the lower half's carries: the base (own term and -16K) in stages 6 and
  // 7, and the rest with it in stages 7 and 8. Slots outside the levels
  // drop out.
  lower_sum_t base_lower_s6[2][LEVELS];
  upper_t base_upper_s7[2][LEVELS];
  lower_sum_t metric_lower_s7[2][LEVELS];
  logic signed [METRIC_W-1:0] metric_s8[2][LEVELS];
  logic [CURVE_UPPER_W-1:0] curve_upper_s6[2][HALF_LEVELS];
  upper_t slope_upper_s6[2][HALF_LEVELS][2];
  logic [CURVE_UPPER_W-1:0] square_upper_s7[2][LEVELS];
  parts_t base_parts_s5[2][LEVELS];
  parts_t base_upper_parts_s6[2][LEVELS];
  parts_t metric_parts_s6[2][LEVELS];
  parts_t metric_upper_parts_s7[2][LEVELS];

  always_comb begin
    for (int side = 0; side < 2; side++) begin
      for (int r = 0; r < LEVELS; r++) begin
        square_s6[side][r] = pick_curve(curve_q[ST_COUNT][1-side], pick_s6[side][r]);
        base_parts_s5[side][r] = base_parts(
          METRIC_W'(curve_q[ST_KEY][side][level_index(
            r
          )]),
          slope_s5[side][level_index(
            r
          )],
          key_q[ST_KEY][side][r],
          r
        );
        base_upper_parts_s6[side][r] = base_parts(
          upper_word(
            upper_t'(curve_upper_s6[side][level_index(r)])
          ),
          '{
              sum: upper_word(slope_upper_s6[side][level_index(r)][0]),
              carry: upper_word(slope_upper_s6[side][level_index(r)][1])
          },
          key_q[ST_COUNT][side][r],
          r
        );
        metric_parts_s6[side][r] = metric_parts(
          METRIC_W'(base_lower_s6[side][r][SPLIT_W-1:0]),
          METRIC_W'(square_s6[side][r]),
          key_q[ST_COUNT][side][r],
          count_q[ST_COUNT][side][r]
        );
        metric_upper_parts_s7[side][r] = metric_parts(
          upper_word(
            base_upper_s7[side][r]
          ),
          upper_word(
            upper_t'(square_upper_s7[side][r])
          ),
          key_q[ST_BASE][side][r],
          count_q[ST_BASE][side][r]
        );
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[ST_KEY]) begin
      for (int side = 0; side < 2; side++) begin
        for (int r = 0; r < LEVELS; r++) begin
          base_lower_s6[side][r] <= lower_sum(base_parts_s5[side][r]);
        end
        for (int m = 0; m < HALF_LEVELS; m++) begin
          curve_upper_s6[side][m] <= CURVE_UPPER_W'(curve_q[ST_KEY][side][m] >> SPLIT_W);
          slope_upper_s6[side][m][0] <= upper_t'(slope_s5[side][m].sum >> SPLIT_W);
          slope_upper_s6[side][m][1] <= upper_t'(slope_s5[side][m].carry >> SPLIT_W);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[ST_COUNT]) begin
      for (int side = 0; side < 2; side++) begin
        for (int r = 0; r < LEVELS; r++) begin
          base_upper_s7[side][r] <= upper_sum(
              base_upper_parts_s6[side][r], carry_t'(base_lower_s6[side][r] >> SPLIT_W)
          );
          metric_lower_s7[side][r] <= lower_sum(metric_parts_s6[side][r]);
          square_upper_s7[side][r] <= CURVE_UPPER_W'(square_s6[side][r] >> SPLIT_W);
        end
      end
      count_q[ST_BASE] <= count_q[ST_COUNT];
      key_q[ST_BASE]   <= key_q[ST_COUNT];
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[ST_BASE]) begin
      for (int side = 0; side < 2; side++) begin
        for (int r = 0; r < LEVELS; r++) begin
          if (slot_used(half_q[ST_BASE], r)) begin
            metric_s8[side][r] <= {
              upper_sum(
                  metric_upper_parts_s7[side][r], carry_t'(metric_lower_s7[side][r] >> SPLIT_W)
              ),
              metric_lower_s7[side][r][SPLIT_W-1:0]
            };
          end else begin
            metric_s8[side][r] <= METRIC_NONE;
          end
        end
      end
    end
  end

  // minima of the label bits
  mgz_demap_minima u_minima (
      .clk        (clk),
      .valid      (valid_q[ST_PAIR:ST_METRIC]),
      .metric_s8  (metric_s8),
      .half_s10   (half_q[ST_QUAD]),
      .metric_one (metric_one),
      .metric_zero(metric_zero)
  );

  function automatic half_t half_code(logic [BPC_W-1:0] bits);
    if (bits < BPC_W'(4)) begin
      return 2'd0;
    end else if (bits >= BPC_W'(8)) begin
      return 2'd3;
    end
    return half_t'(bits[2:1] - 2'd1);
  endfunction

  // a factor times the lower (unsigned) or upper (signed) half of another
  function automatic logic signed [HALF_PRODUCT_W-1:0] half_product(
      logic signed [BASIS_W-1:0] first, logic signed [BASIS_W-1:0] second, int half);
    logic [HALF_FACTOR_W-1:0] bits;
    bits = second[HALF_FACTOR_W*half+:HALF_FACTOR_W];
    if (half == 1) begin
      return HALF_PRODUCT_W'(first) * HALF_PRODUCT_W'($signed(bits));
    end
    return HALF_PRODUCT_W'(first) * $signed(HALF_PRODUCT_W'(bits));
  endfunction

  // one 5-bit piece of a weighted component (the top piece signed) times a
  // basis value
  function automatic logic signed [TERM_W-1:0] scaled_term(
      logic signed [SCALED_W-1:0] scaled, logic signed [BASIS_W-1:0] basis, int piece);
    logic [SCALED_PIECE_W-1:0] bits;
    bits = scaled[SCALED_PIECE_W*piece+:SCALED_PIECE_W];
    if (piece == SCALED_PIECES - 1) begin
      return TERM_W'($signed(bits)) * TERM_W'(basis);
    end
    return $signed(TERM_W'(bits)) * TERM_W'(basis);
  endfunction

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
    ones = multiple_ones(2 * int'(level_index(slot)) + 1);
    if (slot >= HALF_LEVELS) begin
      ones = ones + 1;
      return {
        word_t'(0),
        word_t'(0),
        word_t'(0),
        word_t'(0),
        word_t'(ones),
        linear_inverse,
        odd.carry,
        odd.sum
      };
    end
    ones = 3 - ones;
    return {
      word_t'(0),
      word_t'(0),
      word_t'(0),
      word_t'(0),
      word_t'(ones),
      linear_inverse,
      ~odd.carry,
      ~odd.sum
    };
  endfunction

  // weight times one 6-bit piece of a lane product, the top piece signed
  function automatic logic signed [PIECE_PRODUCT_W-1:0] weigh_piece(
      logic [CSI_W-1:0] weight, logic signed [PRODUCT_W-1:0] value, int piece);
    logic [PIECE_W-1:0] bits;
    bits = value[PIECE_W*piece+:PIECE_W];
    if (piece == PIECES - 1) begin
      return $signed({1'b0, weight}) * PIECE_PRODUCT_W'($signed(bits));
    end
    return $signed({1'b0, weight}) * $signed(PIECE_PRODUCT_W'(bits));
  endfunction

  // wI * x + wQ * y from the weighted pieces of x and y
  function automatic word_t join_pieces(logic signed [PIECE_PRODUCT_W-1:0] pieces[2][PIECES]);
    parts_t words;
    for (int c = 0; c < 2; c++) begin
      for (int p = 0; p < PIECES; p++) begin
        words[PIECES*c+p] = METRIC_W'(pieces[c][p]) << (PIECE_W * p);
      end
    end
    return sum_parts(words);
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
  function automatic logic signed [KEY_W-1:0] threshold(logic [ODD_W-1:0] odd[0:3], int step);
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
