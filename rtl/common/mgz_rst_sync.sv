module mgz_rst_sync (
    input  logic clk,
    input  logic rst_n,
    output logic rst_n_out
);

  logic meta_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meta_q    <= 1'b0;
      rst_n_out <= 1'b0;
    end else begin
      meta_q    <= 1'b1;
      rst_n_out <= meta_q;
    end
  end

endmodule
