module mgz_bch_bm
  import mgz_pkg::*;
  import mgz_bch_gf_pkg::*;
#(
    parameter int unsigned M_NORMAL = BCH_M_NORMAL,
    parameter logic [POLY_W-1:0] POLY_NORMAL = POLY_W'(BCH_POLY_NORMAL),
    parameter int unsigned M_SHORT = BCH_M_SHORT,
    parameter logic [POLY_W-1:0] POLY_SHORT = POLY_W'(BCH_POLY_SHORT)
) (
    input logic clk,
    input logic rst_n,
    input logic load_s0,
    input gf_t [SYN_COUNT-1:0] syndromes_s0,
    input logic [BCH_T_W-1:0] t_s0,
    input logic is_short_s0,
    output logic done,
    output gf_t [BCH_T_MAX:0] locator,
    output logic [BCH_T_W-1:0] length,
    output logic length_over_t
);

  localparam int unsigned STEP_W = $clog2(SYN_COUNT + 1);
  localparam int unsigned KEY_W = STEP_W + 1;
  localparam logic signed [KEY_W-1:0] KEY_ONE = KEY_W'(1);
  localparam gf_matrix_t REDUCE_NORMAL = gf_reduce_matrix(M_NORMAL, POLY_NORMAL);
  localparam gf_matrix_t REDUCE_SHORT = gf_reduce_matrix(M_SHORT, POLY_SHORT);

  function automatic gf_t reduce(logic [PRODUCT_W-1:0] product, gf_matrix_t rows, int unsigned m);
    gf_t result;
    result = gf_t'(product & PRODUCT_W'((longint'(1) << m) - 1));
    for (int unsigned i = 0; i < m - 1; i++) begin
      result = result ^ ({GF_W{product[m+i]}} & rows[i]);
    end
    return result;
  endfunction

  // one carry-less product, reduced in the frame's own field
  function automatic gf_t mul(gf_t a, gf_t b, logic use_short);
    logic [PRODUCT_W-1:0] product;
    product = gf_clmul(a, b);
    return use_short ? reduce(
        product, REDUCE_SHORT, M_SHORT
    ) : reduce(
        product, REDUCE_NORMAL, M_NORMAL
    );
  endfunction

  gf_t [BM_CELLS-1:0] delta_q;
  gf_t [BM_CELLS-1:0] theta_q;
  gf_t gamma_q;
  logic signed [KEY_W-1:0] key_q;
  logic [STEP_W-1:0] step_q;
  logic [STEP_W-1:0] steps_q;
  logic [BCH_T_W-1:0] t_q;
  logic is_short_q;

  gf_t [BM_CELLS-1:0] delta_init;
  gf_t [BM_CELLS-1:0] delta_next;
  gf_t [BM_CELLS-1:0] theta_next;
  logic [STEP_W-1:0] steps_init;
  logic running;
  logic swap;

  assign steps_init = STEP_W'({t_s0, 1'b0});
  assign running = (step_q != steps_q);
  assign done = ~running;

  // initial cells: syndromes low, one at 3t
  always_comb begin
    for (int unsigned i = 0; i < BM_CELLS; i++) begin
      if (i < SYN_COUNT && i < {t_s0, 1'b0}) begin
        delta_init[i] = syndromes_s0[i];
      end else if (i == 3 * t_s0) begin
        delta_init[i] = gf_t'(1);
      end else begin
        delta_init[i] = '0;
      end
    end
  end

  // reformulated step with one product on every path
  assign swap = (delta_q[0] != '0) && (key_q >= 0);

  always_comb begin
    for (int unsigned i = 0; i < BM_CELLS; i++) begin
      gf_t upper;
      upper = (i + 1 < BM_CELLS) ? delta_q[i+1] : '0;
      delta_next[i] = mul(gamma_q, upper, is_short_q) ^ mul(delta_q[0], theta_q[i], is_short_q);
      theta_next[i] = swap ? upper : theta_q[i];
    end
  end

  always_ff @(posedge clk) begin
    if (load_s0) begin
      delta_q <= delta_init;
      theta_q <= delta_init;
    end else if (running) begin
      delta_q <= delta_next;
      theta_q <= theta_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gamma_q <= gf_t'(1);
      key_q <= '0;
      step_q <= '0;
      steps_q <= '0;
      t_q <= '0;
      is_short_q <= 1'b0;
    end else if (load_s0) begin
      gamma_q <= gf_t'(1);
      key_q <= '0;
      step_q <= '0;
      steps_q <= steps_init;
      t_q <= t_s0;
      is_short_q <= is_short_s0;
    end else if (running) begin
      step_q <= step_q + 1'b1;
      if (swap) begin
        gamma_q <= delta_q[0];
        key_q   <= -key_q - KEY_ONE;
      end else begin
        key_q <= key_q + KEY_ONE;
      end
    end
  end

  // locator at cells t .. 2t, length L = t - k/2
  always_comb begin
    for (int unsigned j = 0; j <= BCH_T_MAX; j++) begin
      locator[j] = '0;
      for (int unsigned t = 0; t <= BCH_T_MAX; t++) begin
        if (t_q == BCH_T_W'(t) && j <= t) begin
          locator[j] = delta_q[t+j];
        end
      end
    end
  end

  assign length_over_t = key_q[KEY_W-1];
  assign length = t_q - BCH_T_W'(key_q >>> 1);

endmodule
