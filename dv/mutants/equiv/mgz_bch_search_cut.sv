// the Chien search blocks, which a mutant of mgz_bch_search leaves unchanged;
// each is cut out of both copies of the miter, which give its roots one shared
// free value and check that both copies drive its inputs alike
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNUSEDPARAM */
/* verilator lint_off UNDRIVEN */
module mgz_bch_chien
  import mgz_pkg::*;
  import mgz_bch_gf_pkg::*;
#(
    parameter int unsigned M = BCH_M_NORMAL,
    parameter logic [POLY_W-1:0] POLY = POLY_W'(BCH_POLY_NORMAL),
    parameter int unsigned CHIEN_PAR = 90
) (
    input  logic                 clk,
    input  logic                 load_s0,
    input  gf_t  [  BCH_T_MAX:0] locator_s0,
    input  logic                 advance_s1,
    output logic [CHIEN_PAR-1:0] roots_s1
);
endmodule
/* verilator lint_on UNDRIVEN */
/* verilator lint_on UNUSEDPARAM */
/* verilator lint_on UNUSEDSIGNAL */
