// blocks of the column-row unit that a mutant of mgz_bitdi_colrow itself leaves
// unchanged; each is cut out of both copies of the miter, which share its
// outputs and compare its inputs
/* verilator lint_off DECLFILENAME */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNUSEDPARAM */
/* verilator lint_off UNDRIVEN */
(* blackbox *)
module mgz_bitdi_geometry
  import mgz_pkg::*;
#(
    parameter  int unsigned STREAM_GROUPS  = 72,
    localparam int unsigned STREAM_GROUP_W = $clog2(STREAM_GROUPS),
    localparam int unsigned COLUMNS        = MAX_COLUMNS,
    localparam int unsigned COLUMN_W       = $clog2(COLUMNS),
    localparam int unsigned ROW_W          = 16,
    localparam int unsigned POS_W          = 17,
    localparam int unsigned OFFSET_W       = $clog2(CHUNK_LANES)
) (
    input logic clk,
    input logic rst_n,
    input logic frame_start,
    input logic frame_short,
    input logic reorder,
    input logic [GROUP_W-1:0] parity_groups,
    input logic [POS_W-1:0] info_bits,
    input logic table_valid,
    input logic [TWORD_W-1:0] table_addr,
    input logic [ROW_W-1:0] table_data,
    input logic [BPC_W-1:0] bits,
    input logic [COLUMN_W:0] columns,
    input logic [ROW_W-1:0] rows,
    input logic twist_error,
    input logic [COLUMNS-1:0] covered,
    input logic setup_valid_p3,
    input logic [COLUMN_W-1:0] setup_column_p3,
    input logic [ROW_W-1:0] setup_start_row_p3,
    input logic setup_role0_p3,
    input logic setup_role1_p3,
    input logic setup_beyond_p3,
    output logic [COLUMNS-1:0] roles,
    output logic [COLUMNS-1:0] second_roles,
    output logic divide_pending,
    output logic second_stream,
    output logic [CHUNK_W-1:0] second_band,
    output logic [OFFSET_W-1:0] second_lane,
    output logic [STREAM_GROUP_W-1:0] second_group,
    output logic [POS_W-1:0] second_start,
    output logic geometry_error
);
endmodule

(* blackbox *)
module mgz_bitdi_merge
  import mgz_pkg::*;
  import mgz_bitdi_pkg::*;
#(
    parameter  int unsigned STORE_ENTRIES = 48,
    localparam int unsigned STORE_W       = $clog2(STORE_ENTRIES)
) (
    input logic clk,
    input logic rst_n,
    input logic frame_abort,
    input logic piece_valid,
    input piece_t piece,
    output logic hold,
    input logic [SUBSLOT_W-1:0] closing_subslot,
    output logic holds_closing,
    output logic chunk_valid,
    output mgz_chunk_t chunk,
    input logic chunk_grant
);
endmodule
