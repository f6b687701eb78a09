module mgz_demap_rotated
  import mgz_pkg::*;
  import mgz_demap_pkg::*;
#(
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
    input logic [CSI_W-1:0] cell_weight[2],
    input logic [BPC_W-1:0] cell_bits,
    output logic metric_valid,
    output logic signed [METRIC_W-1:0] metric_one[OUT_BITS],
    output logic signed [METRIC_W-1:0] metric_zero[OUT_BITS]
);

  localparam int unsigned LANES_IN = 2;
  localparam int unsigned PRODUCT_W = 2 * BASIS_W;
  localparam int unsigned PIECES = 4;
  localparam int unsigned PIECE_W = PRODUCT_W / PIECES;
  localparam int unsigned PIECE_PRODUCT_W = PIECE_W + CSI_W + 1;

  // lane products: the squares of both basis vectors and their cross product
  localparam int unsigned PRODUCTS = 3;
  localparam int unsigned PRODUCT_CROSS = 2;
  localparam int unsigned HALF_FACTOR_W = BASIS_W / 2;
  localparam int unsigned HALF_PRODUCT_W = BASIS_W + HALF_FACTOR_W + 1;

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

  // valid flags of the basis words and the cells, and per-axis bit count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      product_pending_q <= '0;
      valid_q <= '0;
    end else begin
      product_pending_q <= {product_pending_q[0], basis_write};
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

  // the weights times 6-bit pieces of the lane products (weights of the
  // input stage's beat), and times the components (the cell's copy)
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
            product_s1[k][c][p] <= weigh_piece(cell_weight[c], lane_product_q[cell_lane][k][c], p);
          end
        end
      end
    end
  end

  // quad[0] = P, quad[1] = R and cross = X / 2, and 5-bit pieces of the
  // weighted components times the basis
  logic signed [COEF_W-1:0] quad_s2[2];
  logic signed [COEF_W-1:0] cross_s2;
  logic signed [TERM_W-1:0] linear_term_s2[2][2][SCALED_PIECES];

  always_ff @(posedge clk) begin
    if (valid_q[ST_PROJECT]) begin
      for (int v = 0; v < 2; v++) begin
        quad_s2[v] <= COEF_W'(join_pieces(product_s1[v]));
        for (int c = 0; c < 2; c++) begin
          for (int p = 0; p < SCALED_PIECES; p++) begin
            linear_term_s2[v][c][p] <= scaled_term(scaled_s1[c], basis_s1[c][v], p);
          end
        end
      end
      cross_s2 <= COEF_W'(join_pieces(product_s1[PRODUCT_CROSS]));
    end
  end

  // the odd multiples (2m + 1)X / 2 as a sum and a carry word, and their
  // upper halves a stage later
  carry_save_t cross_odd_s3[HALF_LEVELS];
  upper_t cross_odd_upper_s4[HALF_LEVELS][2];

  always_ff @(posedge clk) begin
    if (valid_q[ST_COEF]) begin
      for (int m = 0; m < HALF_LEVELS; m++) begin
        cross_odd_s3[m] <= multiple_terms(METRIC_W'(cross_s2), 2 * m + 1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[ST_LINEAR]) begin
      for (int m = 0; m < HALF_LEVELS; m++) begin
        cross_odd_upper_s4[m][0] <= upper_t'(cross_odd_s3[m].sum >> SPLIT_W);
        cross_odd_upper_s4[m][1] <= upper_t'(cross_odd_s3[m].carry >> SPLIT_W);
      end
    end
  end

  // Side 0 runs over the rows (level a, own coefficients P and F) and side 1
  // over the columns (level e, own coefficients R and G). Slot r of a side
  // is level 2r - 15 whatever the bit count, so fewer bits use the middle
  // slots alone. Each side takes the other's linear coefficient for its
  // keys, its multiples of the quadratic coefficient for its thresholds and
  // its odd-square multiples for the metric.
  lower_sum_t linear_lower_s3[2];
  logic signed [METRIC_W-1:0] linear_s4[2];
  logic [ODD_W-1:0] odd_s4[2][4];
  logic [ODD_W-1:0] odd_s5[2][4];
  logic [CURVE_W-1:0] curve_s6[2][HALF_LEVELS];
  logic signed [METRIC_W-1:0] metric_s8[2][LEVELS];

  for (genvar side = 0; side < 2; side++) begin : g_side
    mgz_demap_rotated_side u_side (
        .clk                    (clk),
        .valid                  (valid_q[ST_BASE:ST_COEF]),
        .half_s5                (half_q[ST_KEY]),
        .half_s7                (half_q[ST_BASE]),
        .quad_s2                (quad_s2[side]),
        .linear_term_s2         (linear_term_s2[side]),
        .cross_odd_s3           (cross_odd_s3),
        .cross_odd_upper_s4     (cross_odd_upper_s4),
        .partner_linear_lower_s3(linear_lower_s3[1-side][SPLIT_W-1:0]),
        .partner_linear_s4      (linear_s4[1-side]),
        .partner_odd_s4         (odd_s4[1-side]),
        .partner_odd_s5         (odd_s5[1-side]),
        .partner_curve_s6       (curve_s6[1-side]),
        .linear_lower_s3        (linear_lower_s3[side]),
        .linear_s4              (linear_s4[side]),
        .odd_s4                 (odd_s4[side]),
        .odd_s5                 (odd_s5[side]),
        .curve_s6               (curve_s6[side]),
        .metric_s8              (metric_s8[side])
    );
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

endmodule
