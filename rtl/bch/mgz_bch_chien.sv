module mgz_bch_chien
  import mgz_pkg::*;
  import mgz_bch_gf_pkg::*;
#(
    parameter int unsigned M = BCH_M_NORMAL,
    parameter logic [POLY_W-1:0] POLY = POLY_W'(BCH_POLY_NORMAL),
    parameter int unsigned CHIEN_PAR = 90
) (
    input logic clk,
    input logic load_s0,
    input gf_t [BCH_T_MAX:0] locator_s0,
    input logic advance_s1,
    output logic [CHIEN_PAR-1:0] roots_s1
);

  localparam int unsigned TERMS_W = BCH_T_MAX * GF_W;

  typedef logic [GF_W-1:0][TERMS_W-1:0] term_masks_t;

  // bit b of the sum over k of term k times alpha^(-k * offset)
  function automatic term_masks_t term_masks(int unsigned offset);
    term_masks_t masks;
    gf_t columns[TERMS_W];
    logic [TERMS_W-1:0] row;
    gf_t base;
    gf_t power;
    gf_t column;
    // columns past the field width stay zero
    columns = '{default: '0};
    base = gf_alpha_pow(-longint'(offset), M, POLY);
    power = gf_t'(1);
    for (int unsigned k = 1; k <= BCH_T_MAX; k++) begin
      power  = gf_mul(power, base, M, POLY);
      column = power;
      for (int unsigned j = 0; j < M; j++) begin
        columns[(k-1)*GF_W+j] = column;
        column = gf_times_alpha(column, M, POLY);
      end
    end
    for (int unsigned b = 0; b < GF_W; b++) begin
      row = '0;
      for (int unsigned i = 0; i < TERMS_W; i++) begin
        row[i] = columns[i][b];
      end
      masks[b] = row;
    end
    return masks;
  endfunction

  gf_t [BCH_T_MAX-1:0] term_q;
  gf_t constant_q;

  // locator terms, stepped by CHIEN_PAR positions
  for (genvar k = 1; k <= BCH_T_MAX; k++) begin : g_term
    localparam gf_matrix_t STEP = gf_const_matrix(-longint'(k) * longint'(CHIEN_PAR), M, POLY);

    always_ff @(posedge clk) begin
      if (load_s0) begin
        term_q[k-1] <= locator_s0[k];
      end else if (advance_s1) begin
        term_q[k-1] <= gf_matrix_apply(STEP, term_q[k-1]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load_s0) begin
      constant_q <= locator_s0[0];
    end
  end

  // one evaluation per position of the chunk
  for (genvar p = 0; p < CHIEN_PAR; p++) begin : g_position
    localparam term_masks_t MASKS = term_masks(p);

    gf_t value;

    for (genvar b = 0; b < GF_W; b++) begin : g_bit
      assign value[b] = constant_q[b] ^ (^(term_q & MASKS[b]));
    end

    assign roots_s1[p] = (value == '0);
  end

endmodule
