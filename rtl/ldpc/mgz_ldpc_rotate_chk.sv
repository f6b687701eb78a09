// checkers sample the reset in their disable clauses
/* verilator lint_off SYNCASYNCNET */
module mgz_ldpc_rotate_chk #(
    parameter int unsigned LANES = 360,
    parameter int unsigned WIDTH = 8,
    parameter int unsigned STAGES = 3,
    parameter int unsigned AMOUNT_W = $clog2(LANES)
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           flush,
    input logic                           in_valid,
    input logic [AMOUNT_W-1:0]            in_amount,
    input logic [   LANES-1:0][WIDTH-1:0] in_data,
    input logic                           out_valid,
    input logic [   LANES-1:0][WIDTH-1:0] out_data
);

  // plain rotation, out[i] = in[(i + amount) mod LANES], carried through a
  // reference line with the rotator's valid and flush rules
  logic [LANES-1:0][WIDTH-1:0] expected;
  logic [STAGES:1] ref_valid_q;
  logic [STAGES:1][LANES-1:0][WIDTH-1:0] ref_data_q;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      expected[lane] = in_data[(lane+int'(in_amount))%LANES];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_valid_q <= '0;
    end else begin
      ref_valid_q <= {ref_valid_q[STAGES-1:1], in_valid} & ~{STAGES{flush}};
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      ref_data_q[1] <= expected;
    end
    for (int stage = 2; stage <= STAGES; stage++) begin
      if (ref_valid_q[stage-1]) begin
        ref_data_q[stage] <= ref_data_q[stage-1];
      end
    end
  end

  // one clocked expression each for the proofs, implications in simulation
`ifdef FORMAL
  a_rotate_valid :
  assert property (@(posedge clk) !rst_n || (out_valid == ref_valid_q[STAGES]));

  a_rotate_equal :
  assert property (@(posedge clk) !rst_n || !out_valid || (out_data == ref_data_q[STAGES]));
`else
  a_rotate_valid :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == ref_valid_q[STAGES]);

  a_rotate_equal :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid |-> (out_data == ref_data_q[STAGES]));
`endif

endmodule

// the rotate proof instantiates the checker on its own rotator
`ifndef FORMAL
bind mgz_ldpc_rotate mgz_ldpc_rotate_chk #(
    .LANES   (LANES),
    .WIDTH   (WIDTH),
    .STAGES  (STAGES),
    .AMOUNT_W(AMOUNT_W)
) u_rotate_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .flush    (flush),
    .in_valid (in_valid),
    .in_amount(in_amount),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_data (out_data)
);
`endif
