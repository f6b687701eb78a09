module mgz_ram_sp
  import mgz_ram_pkg::*;
#(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 32,
    parameter bit HOLD = 1'b0,
`ifdef MGZ_RAM_MACROS
    parameter bit MACROS = 1'b1,
`else
    parameter bit MACROS = 1'b0,
`endif
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              en,
    input  logic              write,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

  if (!MACROS || DEPTH * WIDTH <= FLOP_BITS) begin : g_flops

    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (en && write) begin
        mem[addr] <= wdata;
      end
    end

`ifndef SYNTHESIS
    // Simulation gives unknown read data in every cycle after one without a
    // read unless the instance holds it, as the macros do.
    always_ff @(posedge clk) begin
      if (en && !write) begin
        rdata <= mem[addr];
      end else if (!HOLD) begin
        rdata <= 'x;
      end
    end
`else
    always_ff @(posedge clk) begin
      if (en && !write) begin
        rdata <= mem[addr];
      end
    end
`endif

  end else begin : g_macros

    localparam macro_e KIND = best_macro(RAM_2048X39, RAM_256X256, DEPTH, WIDTH);
    localparam int unsigned MACRO_DEPTH = macro_shape(KIND).depth;
    localparam int unsigned MACRO_WIDTH = macro_shape(KIND).width;
    localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int unsigned COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned ROW_W = (ROWS > 1) ? ADDR_W - MACRO_ADDR_W : 1;
    localparam int unsigned TILED_W = COLS * MACRO_WIDTH;

    logic [MACRO_ADDR_W-1:0] macro_addr;
    logic [ROW_W-1:0] access_row;
    logic [TILED_W-1:0] tiled_wdata;
    // verilator lint_off UNUSEDSIGNAL
    // padding columns of the last macro are never read
    logic [TILED_W-1:0] row_rdata[ROWS];
    // verilator lint_on UNUSEDSIGNAL

    // address split
    assign macro_addr  = MACRO_ADDR_W'(addr);
    assign tiled_wdata = TILED_W'(wdata);

    logic [WIDTH-1:0] macro_rdata;

    if (ROWS > 1) begin : g_rows
      logic [ROW_W-1:0] read_row_q;

      assign access_row = addr[ADDR_W-1:MACRO_ADDR_W];

      always_ff @(posedge clk) begin
        if (en && !write) begin
          read_row_q <= access_row;
        end
      end

      assign macro_rdata = row_rdata[read_row_q][WIDTH-1:0];
    end else begin : g_one_row
      assign access_row  = '0;
      assign macro_rdata = row_rdata[0][WIDTH-1:0];
    end

    // the macros define their output only in the cycle after a read
    if (HOLD) begin : g_hold
      logic read_done_q;
      logic [WIDTH-1:0] read_copy_q;

      always_ff @(posedge clk) begin
        read_done_q <= en && !write;
      end

      always_ff @(posedge clk) begin
        if (read_done_q) begin
          read_copy_q <= macro_rdata;
        end
      end

      assign rdata = read_done_q ? macro_rdata : read_copy_q;
    end else begin : g_no_hold
      assign rdata = macro_rdata;
    end

    for (genvar row = 0; row < ROWS; row++) begin : g_row

      logic row_enable;

      assign row_enable = en && (access_row == ROW_W'(row));

      for (genvar col = 0; col < COLS; col++) begin : g_col
        case (KIND)
          RAM_2048X39: begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (clk),
                .ce_in  (row_enable),
                .we_in  (write),
                .addr_in(macro_addr),
                .wd_in  (tiled_wdata[col*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (row_rdata[row][col*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
          RAM_256X32: begin : g_256x32
            fakeram7_256x32 u_macro (
                .clk    (clk),
                .ce_in  (row_enable),
                .we_in  (write),
                .addr_in(macro_addr),
                .wd_in  (tiled_wdata[col*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (row_rdata[row][col*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
          RAM_256X64: begin : g_256x64
            fakeram_256x64 u_macro (
                .clk    (clk),
                .ce_in  (row_enable),
                .we_in  (write),
                .addr_in(macro_addr),
                .wd_in  (tiled_wdata[col*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (row_rdata[row][col*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
          default:
          begin : g_256x256
            fakeram7_256x256 u_macro (
                .clk    (clk),
                .ce_in  (row_enable),
                .we_in  (write),
                .addr_in(macro_addr),
                .wd_in  (tiled_wdata[col*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (row_rdata[row][col*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
        endcase
      end

    end

  end

endmodule
