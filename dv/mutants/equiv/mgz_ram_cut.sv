// the RAM wrapper cut out of both copies of a miter; the miter gives its read
// data one shared free value and checks that both copies drive it alike
/* verilator lint_off DECLFILENAME */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNUSEDPARAM */
/* verilator lint_off UNDRIVEN */
module mgz_ram_1r1w #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 32,
    parameter bit HOLD = 1'b0,
    parameter mgz_ram_pkg::read_during_write_e READ_DURING_WRITE = mgz_ram_pkg::RDW_NEVER,
    parameter bit MACROS = 1'b0,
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
