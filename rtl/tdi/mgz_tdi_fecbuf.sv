module mgz_tdi_fecbuf
  import mgz_pkg::*;
  import mgz_tdi_pkg::*;
#(
    // the unit's modules share one parameter list
    // verilator lint_off UNUSEDPARAM
    parameter int unsigned STREAMS = 8
    // verilator lint_on UNUSEDPARAM
) (
    input logic clk,
    input logic rst_n,

    // fill
    input logic                         fill_fecbuf_write,
    input logic                         fill_fecbuf_buffer,
    input logic [   TDI_FEC_WORD_W-1:0] fill_fecbuf_word,
    input logic [CELLS_PER_BEAT*32-1:0] fill_fecbuf_data,

    // read-out
    input  logic                         readout_fecbuf_read,
    input  logic                         readout_fecbuf_buffer,
    input  logic [   TDI_FEC_WORD_W-1:0] readout_fecbuf_word,
    output logic [CELLS_PER_BEAT*32-1:0] fecbuf_readout_data
);

  localparam int unsigned WORD_BITS = CELLS_PER_BEAT * 32;

  logic [WORD_BITS-1:0] ram_data[TDI_FEC_BUFFERS];
  logic read_q;
  logic read_buffer_q;
  logic [WORD_BITS-1:0] read_data_q;

  // one single-port RAM a buffer; the fill and the read-out never meet in one
  for (genvar buffer = 0; buffer < TDI_FEC_BUFFERS; buffer++) begin : g_buffer
    logic write;
    logic read;
    logic [TDI_FEC_WORD_W-1:0] word;

    assign write = fill_fecbuf_write && (fill_fecbuf_buffer == 1'(buffer));
    assign read  = readout_fecbuf_read && (readout_fecbuf_buffer == 1'(buffer));
    assign word  = write ? fill_fecbuf_word : readout_fecbuf_word;

    mgz_ram_sp #(
        .DEPTH(TDI_FEC_WORDS),
        .WIDTH(WORD_BITS)
    ) u_ram (
        .clk  (clk),
        .en   (write || read),
        .write(write),
        .addr (word),
        .wdata(fill_fecbuf_data),
        .rdata(ram_data[buffer])
    );
  end

  // output register after the macro row select
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q        <= 1'b0;
      read_buffer_q <= 1'b0;
    end else begin
      read_q <= readout_fecbuf_read;
      if (readout_fecbuf_read) begin
        read_buffer_q <= readout_fecbuf_buffer;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (read_q) begin
      read_data_q <= ram_data[read_buffer_q];
    end
  end

  assign fecbuf_readout_data = read_data_q;

endmodule
