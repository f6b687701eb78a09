module mgz_ldpc_min_gen
  import mgz_pkg::*;
#(
    parameter  int unsigned LANES = 360,
    localparam int unsigned IDX_W = DEGREE_W - 1,
    localparam int unsigned MSG_W = 2 * CMAG_W + IDX_W + 1
) (
    input  logic [LANES-1:0][MSG_W-1:0] row_msg,
    input  logic [IDX_W-1:0]            edge_position,
    input  logic [LANES-1:0]            edge_sign,
    input  logic [LANES-1:0]            edge_zero,
    output logic [LANES-1:0][LLR_W-1:0] edge_msg
);

  // row layout as the check node stores it: min1, min2, index of min1 and
  // the sign product, low bits first
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    logic [CMAG_W-1:0] magnitude;
    logic negative;

    assign magnitude = (edge_position == row_msg[lane][2*CMAG_W+:IDX_W]) ?
        row_msg[lane][CMAG_W+:CMAG_W] : row_msg[lane][0+:CMAG_W];
    assign negative = row_msg[lane][MSG_W-1] ^ edge_sign[lane];

    always_comb begin
      if (edge_zero[lane]) begin
        edge_msg[lane] = '0;
      end else if (negative) begin
        edge_msg[lane] = LLR_W'(-$signed(LLR_W'(magnitude)));
      end else begin
        edge_msg[lane] = LLR_W'(magnitude);
      end
    end
  end

endmodule
