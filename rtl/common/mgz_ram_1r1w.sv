module mgz_ram_1r1w
  import mgz_ram_pkg::*;
#(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 32,
    parameter bit HOLD = 1'b0,
    parameter read_during_write_e READ_DURING_WRITE = RDW_NEVER,
`ifdef MGZ_RAM_MACROS
    parameter bit MACROS = 1'b1,
`else
    parameter bit MACROS = 1'b0,
`endif
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              wr_en,
    input  logic [ADDR_W-1:0] wr_addr,
    input  logic [ WIDTH-1:0] wr_data,
    input  logic              rd_en,
    input  logic [ADDR_W-1:0] rd_addr,
    output logic [ WIDTH-1:0] rd_data
);

  if (!MACROS || DEPTH * WIDTH <= FLOP_BITS) begin : g_flops

    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (wr_en) begin
        mem[wr_addr] <= wr_data;
      end
    end

    logic read_collision;

    assign read_collision = wr_en && wr_addr == rd_addr;

`ifndef SYNTHESIS
    // Simulation gives unknown read data wherever the macros define none, so
    // that a consumer relying on more than its instance's contract fails.
    always_ff @(posedge clk) begin
      if (rd_en) begin
        if (read_collision && READ_DURING_WRITE == RDW_NEW_DATA) begin
          rd_data <= wr_data;
        end else if (read_collision) begin
          rd_data <= 'x;
        end else begin
          rd_data <= mem[rd_addr];
        end
      end else if (!HOLD) begin
        rd_data <= 'x;
      end
    end
`else
    always_ff @(posedge clk) begin
      if (rd_en) begin
        rd_data <= (READ_DURING_WRITE == RDW_NEW_DATA && read_collision) ? wr_data : mem[rd_addr];
      end
    end
`endif

  end else begin : g_macros

    // fakeregfile_128x64 is left out: its M4 signal pins lie 24 nm from its
    // own M4 supply stripes, and no route reaches them within the rules
    localparam macro_e KIND = best_macro(REGFILE_32X46, REGFILE_64X64, DEPTH, WIDTH);
    localparam int unsigned MACRO_DEPTH = macro_shape(KIND).depth;
    localparam int unsigned MACRO_WIDTH = macro_shape(KIND).width;
    localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int unsigned COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned ROW_W = (ROWS > 1) ? ADDR_W - MACRO_ADDR_W : 1;
    localparam int unsigned TILED_W = COLS * MACRO_WIDTH;

    logic [MACRO_ADDR_W-1:0] macro_wr_addr;
    logic [MACRO_ADDR_W-1:0] macro_rd_addr;
    logic [ROW_W-1:0] write_row;
    logic [ROW_W-1:0] read_row;
    logic [TILED_W-1:0] tiled_wr_data;
    // verilator lint_off UNUSEDSIGNAL
    // padding columns of the last macro are never read
    logic [TILED_W-1:0] row_rd_data[ROWS];
    // verilator lint_on UNUSEDSIGNAL

    // address split
    assign macro_wr_addr = MACRO_ADDR_W'(wr_addr);
    assign macro_rd_addr = MACRO_ADDR_W'(rd_addr);
    assign tiled_wr_data = TILED_W'(wr_data);

    logic [WIDTH-1:0] macro_rd_data;

    if (ROWS > 1) begin : g_rows
      logic [ROW_W-1:0] read_row_q;

      assign write_row = wr_addr[ADDR_W-1:MACRO_ADDR_W];
      assign read_row  = rd_addr[ADDR_W-1:MACRO_ADDR_W];

      always_ff @(posedge clk) begin
        if (rd_en) begin
          read_row_q <= read_row;
        end
      end

      assign macro_rd_data = row_rd_data[read_row_q][WIDTH-1:0];
    end else begin : g_one_row
      assign write_row = '0;
      assign read_row = '0;
      assign macro_rd_data = row_rd_data[0][WIDTH-1:0];
    end

    // The macros define their output only in the cycle after a read of a word
    // not being written. A bypass takes the write data on every read and
    // registers the collision alone, so the address compare drives one flop
    // rather than the copy's enables.
    logic [WIDTH-1:0] fresh_rd_data;

    if (READ_DURING_WRITE == RDW_NEW_DATA) begin : g_bypass
      logic read_written_q;
      logic [WIDTH-1:0] write_copy_q;

      always_ff @(posedge clk) begin
        read_written_q <= rd_en && wr_en && wr_addr == rd_addr;
      end

      always_ff @(posedge clk) begin
        if (rd_en) begin
          write_copy_q <= wr_data;
        end
      end

      assign fresh_rd_data = read_written_q ? write_copy_q : macro_rd_data;
    end else begin : g_no_bypass
      assign fresh_rd_data = macro_rd_data;
    end

    if (HOLD) begin : g_hold
      logic read_done_q;
      logic [WIDTH-1:0] read_copy_q;

      always_ff @(posedge clk) begin
        read_done_q <= rd_en;
      end

      always_ff @(posedge clk) begin
        if (read_done_q) begin
          read_copy_q <= fresh_rd_data;
        end
      end

      assign rd_data = read_done_q ? fresh_rd_data : read_copy_q;
    end else begin : g_no_hold
      assign rd_data = fresh_rd_data;
    end

    for (genvar row = 0; row < ROWS; row++) begin : g_row

      logic row_write;
      logic row_read;

      assign row_write = wr_en && (write_row == ROW_W'(row));
      assign row_read  = rd_en && (read_row == ROW_W'(row));

      for (genvar col = 0; col < COLS; col++) begin : g_col
        case (KIND)
          REGFILE_32X46: begin : g_32x46
            fakeregfile_32x46 u_macro (
                .rclk     (clk),
                .ren_in   (row_read),
                .raddr_in (macro_rd_addr),
                .rdata_out(row_rd_data[row][col*MACRO_WIDTH+:MACRO_WIDTH]),
                .wclk     (clk),
                .wen_in   (row_write),
                .waddr_in (macro_wr_addr),
                .wdata_in (tiled_wr_data[col*MACRO_WIDTH+:MACRO_WIDTH]),
                .wmask_in ('1)
            );
          end
          default:
          begin : g_64x64
            fakeregfile_64x64 u_macro (
                .rclk     (clk),
                .ren_in   (row_read),
                .raddr_in (macro_rd_addr),
                .rdata_out(row_rd_data[row][col*MACRO_WIDTH+:MACRO_WIDTH]),
                .wclk     (clk),
                .wen_in   (row_write),
                .waddr_in (macro_wr_addr),
                .wdata_in (tiled_wr_data[col*MACRO_WIDTH+:MACRO_WIDTH]),
                .wmask_in ('1)
            );
          end
        endcase
      end

    end

  end

endmodule
