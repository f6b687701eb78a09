module mgz_bitdi_rows_chk
  import mgz_pkg::*;
#(
    parameter int unsigned ADDR_W = 9
) (
    input logic clk,
    input logic rst_n,
    input logic [1:0] bank_write,
    input logic [ADDR_W-1:0] bank_addr_0,
    input logic [ADDR_W-1:0] bank_addr_1,
    input logic [1:0] rd_en,
    input logic [ADDR_W-1:0] rd_addr_0,
    input logic [ADDR_W-1:0] rd_addr_1,
    input logic in_valid,
    input logic flush,
    input logic stage_valid,
    input logic complete_second,
    input logic [4:0] fill_end
);

  // a word is never read in the cycle it is written, where the macros' read
  // data is not defined
  assert property (@(posedge clk) disable iff (!rst_n)
    !(bank_write[0] && rd_en[0] && bank_addr_0 == rd_addr_0)
        && !(bank_write[1] && rd_en[1] && bank_addr_1 == rd_addr_1))
  else $error("parity row store read and write of one word in one cycle");

  // a stream stops before its close, and a beat never spans three words
  assert property (@(posedge clk) disable iff (!rst_n) !(in_valid && flush && stage_valid))
  else $error("parity row store flushed under a beat");

  assert property (@(posedge clk) disable iff (!rst_n) in_valid && complete_second |-> fill_end < 5'd24)
  else $error("parity beat past its second word");

endmodule

bind mgz_bitdi_rows mgz_bitdi_rows_chk #(
    .ADDR_W(ADDR_W)
) u_rows_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .bank_write     (bank_write),
    .bank_addr_0    (bank_addr[0]),
    .bank_addr_1    (bank_addr[1]),
    .rd_en          (rd_en),
    .rd_addr_0      (rd_addr[0]),
    .rd_addr_1      (rd_addr[1]),
    .in_valid       (in_valid),
    .flush          (flush),
    .stage_valid    (stage_q.valid),
    .complete_second(complete_second),
    .fill_end       (fill_end)
);
