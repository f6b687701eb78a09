// the LLR and hard-decision stores hold data only; the pool's control never
// reads them, so the proof replaces them with empty shells, both in this file
/* verilator lint_off DECLFILENAME */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNUSEDPARAM */
module mgz_pool_llr
  import mgz_pkg::*;
#(
    parameter int unsigned SLOTS = 6,
    parameter int unsigned WORD_W = 6,
    localparam int unsigned SLOT_W = $clog2(SLOTS),
    localparam int unsigned ADDR_W = $clog2(GROUPS_NORMAL),
    localparam int unsigned CHUNK_BITS = CHUNK_LANES * LLR_W,
    localparam int unsigned GROUP_BITS = CIRC_SIZE * LLR_W
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  ft_valid_p0,
    input  logic [    SLOT_W-1:0] ft_slot_p0,
    input  logic [    ADDR_W-1:0] ft_addr_p0,
    output logic [GROUP_BITS-1:0] pool_ldpc_ft_data,
    input  logic                  wr_valid_p0,
    input  logic [    SLOT_W-1:0] wr_slot_p0,
    input  logic [    ADDR_W-1:0] wr_addr_p0,
    input  logic [   CHUNK_W-1:0] wr_chunk_p0,
    input  logic [CHUNK_BITS-1:0] wr_data_p0,
    input  logic                  rb_valid_p0,
    input  logic [    SLOT_W-1:0] rb_slot_p0,
    input  logic [    ADDR_W-1:0] rb_addr_p0,
    input  logic [    WORD_W-1:0] rb_word_p0,
    output logic                  rb_valid_p3,
    output logic [          31:0] rb_data_p3
);

  assign pool_ldpc_ft_data = '0;
  assign rb_valid_p3 = 1'b0;
  assign rb_data_p3 = '0;

endmodule

module mgz_pool_hd
  import mgz_pkg::*;
#(
    parameter  int unsigned SLOTS  = 6,
    parameter  int unsigned WORD_W = 6,
    localparam int unsigned SLOT_W = $clog2(SLOTS),
    localparam int unsigned ADDR_W = $clog2(GROUPS_NORMAL)
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 wr_valid_p0,
    input  logic [   SLOT_W-1:0] wr_slot_p0,
    input  logic [   ADDR_W-1:0] wr_addr_p0,
    input  logic [ HD_WORDS-1:0] wr_mask_p0,
    input  logic [CIRC_SIZE-1:0] wr_data_p0,
    input  logic                 rd_valid_p0,
    input  logic [   SLOT_W-1:0] rd_slot_p0,
    input  logic [   ADDR_W-1:0] rd_addr_p0,
    output logic [CIRC_SIZE-1:0] pool_bch_hd_rd_data,
    input  logic                 rb_valid_p0,
    input  logic [   SLOT_W-1:0] rb_slot_p0,
    input  logic [   ADDR_W-1:0] rb_addr_p0,
    input  logic [   WORD_W-1:0] rb_word_p0,
    output logic                 rb_valid_p3,
    output logic [         31:0] rb_data_p3
);

  assign pool_bch_hd_rd_data = '0;
  assign rb_valid_p3 = 1'b0;
  assign rb_data_p3 = '0;

endmodule
