`timescale 1ns / 1ps

// drives one random access stream into the behavioural and the macro build of
// the single-port wrapper and checks both against a reference array; outside
// the contract both must give unknown data in a four-state simulator
module tb_ram_sp_pair #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 32,
    parameter int unsigned MACRO_DEPTH = 256,
    parameter bit HOLD = 1'b0,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic        clk,
    input  logic        run,
    output int unsigned checks,
    output int unsigned holds,
    output int unsigned unknowns,
    output int unsigned errors
);

  logic en = 1'b0;
  logic write = 1'b0;
  logic [ADDR_W-1:0] addr = '0;
  logic [WIDTH-1:0] wdata = '0;
  logic [WIDTH-1:0] flop_rdata;
  logic [WIDTH-1:0] macro_rdata;

  mgz_ram_sp #(
      .DEPTH (DEPTH),
      .WIDTH (WIDTH),
      .HOLD  (HOLD),
      .MACROS(1'b0)
  ) u_flops (
      .clk  (clk),
      .en   (en),
      .write(write),
      .addr (addr),
      .wdata(wdata),
      .rdata(flop_rdata)
  );

  mgz_ram_sp #(
      .DEPTH (DEPTH),
      .WIDTH (WIDTH),
      .HOLD  (HOLD),
      .MACROS(1'b1)
  ) u_macros (
      .clk  (clk),
      .en   (en),
      .write(write),
      .addr (addr),
      .wdata(wdata),
      .rdata(macro_rdata)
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

  // stimulus
  always @(posedge clk) begin
    if (run) begin
      en    <= ($urandom_range(0, 3) != 0);
      write <= ($urandom_range(0, 1) == 0);
      addr  <= random_address();
      wdata <= random_word();
    end else begin
      en <= 1'b0;
    end
  end

  // model and checks; Verilator turns x into values, so the unknown data is
  // checked only where the simulator keeps four states
  logic four_state_probe = 1'bx;
  bit   four_state;

  initial four_state = $isunknown(four_state_probe);

  always @(posedge clk) begin
    if (expected_known && (read_last || HOLD)) begin
      if (read_last) begin
        checks <= checks + 1;
      end else begin
        holds <= holds + 1;
      end
      if (flop_rdata !== expected || macro_rdata !== expected) begin
        errors <= errors + 1;
        if (errors < 5) begin
          $display("  sp %0dx%0d: expected %h, behavioural %h, macros %h", DEPTH, WIDTH, expected,
                   flop_rdata, macro_rdata);
        end
      end
    end else if (!read_last && !HOLD && run) begin
      unknowns <= unknowns + 1;
      if (four_state && !($isunknown(flop_rdata) && $isunknown(macro_rdata))) begin
        errors <= errors + 1;
        if (errors < 5) begin
          $display("  sp %0dx%0d: no read, behavioural %h, macros %h, expected unknown", DEPTH,
                   WIDTH, flop_rdata, macro_rdata);
        end
      end
    end
    read_last <= 1'b0;
    if (en) begin
      if (write) begin
        model[addr]   <= wdata;
        written[addr] <= 1'b1;
      end else begin
        expected       <= model[addr];
        expected_known <= written[addr];
        read_last      <= 1'b1;
      end
    end
  end

endmodule
