module mgz_bitdi_natural
  import mgz_pkg::*;
#(
    localparam int unsigned LANES_IN   = 2,
    localparam int unsigned CHUNK_BITS = CHUNK_LANES * LLR_W
) (
    input logic clk,
    input logic rst_n,
    input logic write,
    input mgz_lane_e lane,
    input logic buffer,
    input logic [CHUNK_LANES-1:0] mask_current,
    input logic [CHUNK_LANES-1:0] mask_next,
    input logic [CHUNK_BITS-1:0] data,
    input logic complete,
    input logic [SUBSLOT_W-1:0] subslot,
    input logic [GROUP_W-1:0] group,
    input logic [CHUNK_W-1:0] chunk,
    output logic push,
    output mgz_chunk_t push_chunk,
    output logic [LANES_IN-1:0] pending
);

  // two chunk buffers a lane: a beat fills the current one and spills into
  // the next
  logic [CHUNK_BITS-1:0] buffer_q[LANES_IN][2];
  logic [CHUNK_BITS-1:0] completed;
  logic [LANES_IN-1:0] push_lane_q;

  always_ff @(posedge clk) begin
    if (write) begin
      for (int l = 0; l < LANES_IN; l++) begin
        for (int b = 0; b < 2; b++) begin
          for (int e = 0; e < CHUNK_LANES; e++) begin
            if (lane == mgz_lane_e'(l) && ((buffer == 1'(b)
                && mask_current[e]) || (buffer != 1'(b)
                && mask_next[e]))) begin
              buffer_q[l][b][LLR_W*e+:LLR_W] <= data[LLR_W*e+:LLR_W];
            end
          end
        end
      end
    end
  end

  // the completed chunk is the current buffer with this beat's llrs merged in
  always_comb begin
    completed = buffer_q[lane][buffer];
    for (int e = 0; e < CHUNK_LANES; e++) begin
      if (mask_current[e]) begin
        completed[LLR_W*e+:LLR_W] = data[LLR_W*e+:LLR_W];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push <= 1'b0;
    end else begin
      push <= write && complete;
    end
  end

  always_ff @(posedge clk) begin
    if (write && complete) begin
      push_chunk.kind <= CHUNK_DATA;
      push_chunk.subslot <= subslot;
      push_chunk.group <= group;
      push_chunk.chunk <= chunk;
      push_chunk.data <= completed;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_lane_q <= '0;
    end else begin
      for (int l = 0; l < LANES_IN; l++) begin
        push_lane_q[l] <= write && complete && lane == mgz_lane_e'(l);
      end
    end
  end

  // chunks on their way to the queue
  always_comb begin
    for (int l = 0; l < LANES_IN; l++) begin
      pending[l] = push_lane_q[l] || (write && complete && lane == mgz_lane_e'(l));
    end
  end

endmodule
