// simulation model: the Liberty view defines read data only in the cycle
// after a read, so a write or an idle cycle leaves rd_out unknown, and an
// unknown enable or address spoils the whole array
module fakeram7_256x256 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  7:0] addr_in,
    input  logic [255:0] wd_in,
    output logic [255:0] rd_out
);

  logic [255:0] mem[256];

  always_ff @(posedge clk) begin
    if ($isunknown(ce_in) || (ce_in && $isunknown({we_in, addr_in}))) begin
      for (int word = 0; word < 256; word++) begin
        mem[word] <= 'x;
      end
      rd_out <= 'x;
    end else if (ce_in && !we_in) begin
      rd_out <= mem[addr_in];
    end else begin
      if (ce_in) begin
        mem[addr_in] <= wd_in;
      end
      rd_out <= 'x;
    end
  end

endmodule
