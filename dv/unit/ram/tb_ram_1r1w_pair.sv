`timescale 1ns / 1ps

// drives one random access stream into the behavioural and the macro build of
// the one-read one-write wrapper and checks both against a reference array;
// outside the contract both must give unknown data in a four-state simulator
module tb_ram_1r1w_pair
  import mgz_ram_pkg::*;
#(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 32,
    parameter int unsigned MACRO_DEPTH = 128,
    parameter bit HOLD = 1'b0,
    parameter read_during_write_e READ_DURING_WRITE = RDW_NEVER,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic        clk,
    input  logic        run,
    output int unsigned checks,
    output int unsigned holds,
    output int unsigned collisions,
    output int unsigned unknowns,
    output int unsigned errors
);

  logic wr_en = 1'b0;
  logic [ADDR_W-1:0] wr_addr = '0;
  logic [WIDTH-1:0] wr_data = '0;
  logic rd_en = 1'b0;
  logic [ADDR_W-1:0] rd_addr = '0;
  logic [WIDTH-1:0] flop_rd_data;
  logic [WIDTH-1:0] macro_rd_data;

  mgz_ram_1r1w #(
      .DEPTH            (DEPTH),
      .WIDTH            (WIDTH),
      .HOLD             (HOLD),
      .READ_DURING_WRITE(READ_DURING_WRITE),
      .MACROS           (1'b0)
  ) u_flops (
      .clk    (clk),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(flop_rd_data)
  );

  mgz_ram_1r1w #(
      .DEPTH            (DEPTH),
      .WIDTH            (WIDTH),
      .HOLD             (HOLD),
      .READ_DURING_WRITE(READ_DURING_WRITE),
      .MACROS           (1'b1)
  ) u_macros (
      .clk    (clk),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(macro_rd_data)
  );

  // reference
  logic [WIDTH-1:0] model[DEPTH];
  bit written[DEPTH];
  logic [WIDTH-1:0] expected = '0;
  bit expected_known = 1'b0;
  bit read_last = 1'b0;

  initial begin
    checks = 0;
    holds = 0;
    collisions = 0;
    unknowns = 0;
    errors = 0;
  end

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word = '0;
    for (int bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
      word = (word << 32) | WIDTH'($urandom());
    end
    return word;
  endfunction

  // addresses near row edges, the ends and a small hot set
  function automatic logic [ADDR_W-1:0] random_address();
    int unsigned pick;
    int unsigned rows;
    pick = $urandom_range(0, 9);
    rows = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    if (pick < 4) begin
      return ADDR_W'($urandom_range(0, DEPTH - 1));
    end else if (pick < 7) begin
      return ADDR_W'($urandom_range(0, 7) % DEPTH);
    end else begin
      int unsigned edge_address;
      edge_address = $urandom_range(0, rows) * MACRO_DEPTH + $urandom_range(0, 1) - 1;
      if (edge_address >= DEPTH) begin
        edge_address = DEPTH - 1;
      end
      return ADDR_W'(edge_address);
    end
  endfunction

  // stimulus, with one access in eight reading the address being written
  // where the instance allows it
  always @(posedge clk) begin
    logic [ADDR_W-1:0] next_wr_addr;
    logic [ADDR_W-1:0] next_rd_addr;
    next_wr_addr = random_address();
    next_rd_addr = random_address();
    if (READ_DURING_WRITE != RDW_NEVER && $urandom_range(0, 7) == 0) begin
      next_rd_addr = next_wr_addr;
    end else if (READ_DURING_WRITE == RDW_NEVER && next_rd_addr == next_wr_addr) begin
      next_rd_addr = ADDR_W'((next_wr_addr + 1) % DEPTH);
    end
    if (run) begin
      wr_en   <= ($urandom_range(0, 2) != 0);
      wr_addr <= next_wr_addr;
      wr_data <= random_word();
      rd_en   <= ($urandom_range(0, 2) != 0);
      rd_addr <= next_rd_addr;
    end else begin
      wr_en <= 1'b0;
      rd_en <= 1'b0;
    end
  end

  // model and checks; Verilator turns x into values, so the unknown data is
  // checked only where the simulator keeps four states
  logic four_state_probe = 1'bx;
  bit   four_state;
  bit   defined = 1'b0;

  initial four_state = $isunknown(four_state_probe);

  always @(posedge clk) begin
    if (expected_known && defined && (read_last || HOLD)) begin
      if (read_last) begin
        checks <= checks + 1;
      end else begin
        holds <= holds + 1;
      end
      if (flop_rd_data !== expected || macro_rd_data !== expected) begin
        errors <= errors + 1;
        if (errors < 5) begin
          $display("  1r1w %0dx%0d: expected %h, behavioural %h, macros %h", DEPTH, WIDTH,
                   expected, flop_rd_data, macro_rd_data);
        end
      end
    end else if ((read_last && !defined) || (!read_last && !HOLD && run)) begin
      unknowns <= unknowns + 1;
      if (four_state && !($isunknown(flop_rd_data) && $isunknown(macro_rd_data))) begin
        errors <= errors + 1;
        if (errors < 5) begin
          $display("  1r1w %0dx%0d: behavioural %h, macros %h, expected unknown", DEPTH, WIDTH,
                   flop_rd_data, macro_rd_data);
        end
      end
    end
    read_last <= 1'b0;
    if (rd_en) begin
      read_last <= 1'b1;
      if (wr_en && wr_addr == rd_addr) begin
        expected       <= wr_data;
        expected_known <= 1'b1;
        defined        <= READ_DURING_WRITE == RDW_NEW_DATA;
        collisions     <= collisions + 1;
      end else begin
        expected       <= model[rd_addr];
        expected_known <= written[rd_addr];
        defined        <= 1'b1;
      end
    end
    if (wr_en) begin
      model[wr_addr]   <= wr_data;
      written[wr_addr] <= 1'b1;
    end
  end

endmodule
