module mgz_ldpc_correct
  import mgz_pkg::*;
#(
    parameter int unsigned LANES = 360
) (
    input  mgz_minsum_e                         ms_mode,
    input  logic        [      3:0]             ms_param,
    input  logic        [LANES-1:0][CMAG_W-1:0] magnitude,
    output logic        [LANES-1:0][CMAG_W-1:0] corrected
);

  localparam logic [CMAG_W-1:0] MAG_MAX = CMAG_W'(LLR_MAX);

  // normalized (scale param / 8) or offset (minus param) min-sum correction
  function automatic logic [CMAG_W-1:0] correct(input logic [CMAG_W-1:0] value,
                                                input mgz_minsum_e mode, input logic [3:0] param);
    logic [CMAG_W+3:0] product;
    logic [CMAG_W+3:0] scaled;
    if (mode == MS_NORMALIZED) begin
      product = (CMAG_W + 4)'(value) * (CMAG_W + 4)'(param);
      scaled  = product >> 3;
      correct = (scaled > (CMAG_W + 4)'(MAG_MAX)) ? MAG_MAX : scaled[CMAG_W-1:0];
    end else begin
      correct = ((CMAG_W + 1)'(value) > (CMAG_W + 1)'(param)) ? value - CMAG_W'(param) : '0;
    end
  endfunction

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    assign corrected[lane] = correct(magnitude[lane], ms_mode, ms_param);
  end

endmodule
