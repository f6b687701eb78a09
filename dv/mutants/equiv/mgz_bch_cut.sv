// blocks of the BCH unit that a mutant of mgz_bch itself leaves unchanged; each
// is cut out of both copies of the miter, which give its outputs one shared
// free value and check that both copies drive its inputs alike
/* verilator lint_off DECLFILENAME */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNUSEDPARAM */
/* verilator lint_off UNDRIVEN */
module mgz_bch_syndrome
  import mgz_pkg::*;
  import mgz_bch_gf_pkg::*;
#(
    parameter int unsigned M = BCH_M_NORMAL,
    parameter logic [POLY_W-1:0] POLY = POLY_W'(BCH_POLY_NORMAL),
    parameter int unsigned LANES = 360
) (
    input  logic                 clk,
    input  logic                 word_valid_s3,
    input  logic                 word_first_s3,
    input  logic [    LANES-1:0] word_bits_s3,
    output gf_t  [SYN_COUNT-1:0] syndromes_s4
);
endmodule

module mgz_bch_bm
  import mgz_pkg::*;
  import mgz_bch_gf_pkg::*;
#(
    parameter int unsigned M_NORMAL = BCH_M_NORMAL,
    parameter logic [POLY_W-1:0] POLY_NORMAL = POLY_W'(BCH_POLY_NORMAL),
    parameter int unsigned M_SHORT = BCH_M_SHORT,
    parameter logic [POLY_W-1:0] POLY_SHORT = POLY_W'(BCH_POLY_SHORT)
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 load_s0,
    input  gf_t  [SYN_COUNT-1:0] syndromes_s0,
    input  logic [  BCH_T_W-1:0] t_s0,
    input  logic                 is_short_s0,
    output logic                 done,
    output gf_t  [  BCH_T_MAX:0] locator,
    output logic [  BCH_T_W-1:0] length,
    output logic                 length_over_t
);
endmodule

module mgz_bch_search
  import mgz_pkg::*;
  import mgz_bch_gf_pkg::*;
#(
    parameter int unsigned CHIEN_PAR = 90,
    parameter int unsigned M_NORMAL = BCH_M_NORMAL,
    parameter logic [POLY_W-1:0] POLY_NORMAL = POLY_W'(BCH_POLY_NORMAL),
    parameter int unsigned M_SHORT = BCH_M_SHORT,
    parameter logic [POLY_W-1:0] POLY_SHORT = POLY_W'(BCH_POLY_SHORT)
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    load_s0,
    input  logic                    is_short_s0,
    input  logic      [GROUP_W-1:0] k_groups_s0,
    input  gf_t       [BCH_T_MAX:0] locator_s0,
    input  logic      [BCH_T_W-1:0] length_s0,
    input  logic                    length_over_t_s0,
    output logic                    done,
    output bch_list_t               list,
    output logic      [BCH_T_W-1:0] found,
    output logic                    fail
);
endmodule

module mgz_bch_correct
  import mgz_pkg::*;
  import mgz_bch_gf_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             out_of_reset,
    input  logic                             out_bch_req_valid,
    input  mgz_correct_req_t                 out_bch_req,
    output logic                             bch_out_req_ready,
    output logic                             list_rd_en,
    output logic             [SUBSLOT_W-1:0] list_rd_subslot,
    input  bch_list_t                        list_rd_data,
    output logic                             cor_arb_req_s0,
    output logic             [SUBSLOT_W-1:0] cor_arb_subslot_s0,
    output logic             [  GROUP_W-1:0] cor_arb_group_s0,
    input  logic                             arb_cor_grant_s0,
    input  logic             [CIRC_SIZE-1:0] pool_bch_hd_rd_data,
    output logic                             bch_out_valid,
    output logic             [CIRC_SIZE-1:0] bch_out_data,
    output logic                             bch_out_last,
    input  logic                             out_bch_ready
);
endmodule

module mgz_ram_1r1w #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 32,
    parameter bit HOLD = 1'b0,
    parameter mgz_ram_pkg::read_during_write_e READ_DURING_WRITE = mgz_ram_pkg::RDW_NEVER,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              wr_en,
    input  logic [ADDR_W-1:0] wr_addr,
    input  logic [ WIDTH-1:0] wr_data,
    input  logic              rd_en,
    input  logic [ADDR_W-1:0] rd_addr,
    output logic [ WIDTH-1:0] rd_data
);
endmodule
/* verilator lint_on UNDRIVEN */
/* verilator lint_on UNUSEDPARAM */
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on DECLFILENAME */
