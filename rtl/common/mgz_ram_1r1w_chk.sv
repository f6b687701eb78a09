module mgz_ram_1r1w_chk
  import mgz_ram_pkg::*;
#(
    parameter  int unsigned        DEPTH             = 256,
    parameter  read_during_write_e READ_DURING_WRITE = RDW_NEVER,
    localparam int unsigned        ADDR_W            = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    // the other settings check nothing, so their ports go unused
    /* verilator lint_off UNUSEDSIGNAL */
    input logic              clk,
    input logic              wr_en,
    input logic [ADDR_W-1:0] wr_addr,
    input logic              rd_en,
    input logic [ADDR_W-1:0] rd_addr
    /* verilator lint_on UNUSEDSIGNAL */
);

  // a wrapper set to RDW_NEVER is never read at the word being written
  if (READ_DURING_WRITE == RDW_NEVER) begin : g_no_read_of_written_word
    a_no_read_of_written_word :
    assert property (@(posedge clk) rd_en && wr_en |-> rd_addr != wr_addr)
    else $error("ram read of the word written in the same cycle, address %0d", rd_addr);
  end

endmodule

bind mgz_ram_1r1w mgz_ram_1r1w_chk #(
    .DEPTH            (DEPTH),
    .READ_DURING_WRITE(READ_DURING_WRITE)
) u_ram_chk (
    .clk    (clk),
    .wr_en  (wr_en),
    .wr_addr(wr_addr),
    .rd_en  (rd_en),
    .rd_addr(rd_addr)
);
