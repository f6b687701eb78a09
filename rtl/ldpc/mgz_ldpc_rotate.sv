module mgz_ldpc_rotate #(
    parameter int unsigned LANES = 360,
    parameter int unsigned WIDTH = 8,
    parameter int unsigned STAGES = 3,
    localparam int unsigned AMOUNT_W = $clog2(LANES)
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           flush,
    input  logic                           in_valid,
    input  logic [AMOUNT_W-1:0]            in_amount,
    input  logic [   LANES-1:0][WIDTH-1:0] in_data,
    output logic                           out_valid,
    output logic [   LANES-1:0][WIDTH-1:0] out_data
);

  // out_data[i] = in_data[(i + in_amount) mod LANES], STAGES cycles later;
  // the amount bits are applied from the most significant one down, a few per
  // stage, so that no stage carries the whole network
  localparam int unsigned PER_STAGE = (AMOUNT_W + STAGES - 1) / STAGES;

  logic [STAGES:0] valid_q;
  logic [STAGES-1:0][AMOUNT_W-1:0] amount_q;
  logic [STAGES:0][LANES-1:0][WIDTH-1:0] data_q;

  assign valid_q[0]  = in_valid;
  assign amount_q[0] = in_amount;
  assign data_q[0]   = in_data;

  for (genvar stage = 0; stage < STAGES; stage++) begin : g_stage
    logic [PER_STAGE:0][LANES-1:0][WIDTH-1:0] level;

    assign level[0] = data_q[stage];

    for (genvar step = 0; step < PER_STAGE; step++) begin : g_level
      localparam int BIT = int'(AMOUNT_W) - 1 - stage * int'(PER_STAGE) - step;
      if (BIT >= 0) begin : g_used
        localparam int unsigned DIST = (1 << BIT) % LANES;
        for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
          assign level[step+1][lane] = amount_q[stage][BIT] ?
              level[step][(lane+DIST)%LANES] : level[step][lane];
        end
      end else begin : g_unused
        assign level[step+1] = level[step];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_q[stage+1] <= 1'b0;
      end else begin
        valid_q[stage+1] <= valid_q[stage] & ~flush;
      end
    end

    always_ff @(posedge clk) begin
      if (valid_q[stage]) begin
        data_q[stage+1] <= level[PER_STAGE];
      end
    end

    if (stage + 1 < STAGES) begin : g_amount
      always_ff @(posedge clk) begin
        if (valid_q[stage]) begin
          amount_q[stage+1] <= amount_q[stage];
        end
      end
    end
  end

  assign out_valid = valid_q[STAGES];
  assign out_data  = data_q[STAGES];

endmodule
