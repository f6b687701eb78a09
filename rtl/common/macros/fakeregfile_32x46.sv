// simulation model: the Liberty view defines read data only in the cycle
// after a read of a word not being written, so any other cycle leaves
// rdata_out unknown, and an unknown enable or address spoils what it may touch
module fakeregfile_32x46 (
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 4:0] raddr_in,
    output logic [45:0] rdata_out,
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 4:0] waddr_in,
    input  logic [45:0] wdata_in,
    input  logic [45:0] wmask_in
);

  logic [45:0] mem[32];

  // write
  always_ff @(posedge wclk) begin
    if ($isunknown(wen_in) || (wen_in && $isunknown(waddr_in))) begin
      for (int word = 0; word < 32; word++) begin
        mem[word] <= 'x;
      end
    end else if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // read
  always_ff @(posedge rclk) begin
    if (ren_in === 1'b1 && !$isunknown(
            raddr_in
        ) && !(wen_in !== 1'b0 && waddr_in === raddr_in) && !(wen_in !== 1'b0 && $isunknown(
            waddr_in
        ))) begin
      rdata_out <= mem[raddr_in];
    end else begin
      rdata_out <= 'x;
    end
  end

endmodule
