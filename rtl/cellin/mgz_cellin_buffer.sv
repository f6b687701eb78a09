module mgz_cellin_buffer #(
    parameter  int unsigned DEPTH  = 4096,
    parameter  int unsigned WIDTH  = 44,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             flush,
    input  logic             push,
    input  logic [WIDTH-1:0] push_data,
    output logic [ ADDR_W:0] stored,
    output logic             room,
    output logic             head_valid,
    output logic [WIDTH-1:0] head_data,
    input  logic             pop,
    output logic             empty
);

  localparam int unsigned SKID = 2;

  logic [ADDR_W-1:0] wr_pointer_q;
  logic [ADDR_W-1:0] rd_pointer_q;
  logic [ADDR_W:0] stored_q;
  logic [ADDR_W:0] stored_above_q;
  logic [ADDR_W:0] stored_below_q;
  logic ram_read;
  logic ram_read_q;
  logic [WIDTH-1:0] ram_data;

  logic [WIDTH-1:0] skid_data_q[SKID];
  logic skid_head_q;
  logic skid_tail_q;
  logic [1:0] skid_count_q;
  logic [1:0] skid_claimed;

  // The fill level is kept in its own counter rather than taken as the
  // pointer difference, to keep a subtractor off the room and pop paths. The
  // levels one above and one below it are registered too, so that the late
  // push and read choices select a level instead of feeding an adder.
  assign stored = stored_q;
  assign room = (stored < (ADDR_W + 1)'(DEPTH));

  // ram pointers
  assign skid_claimed = skid_count_q + {1'b0, ram_read_q} - {1'b0, pop};
  assign ram_read = (stored != '0) && (skid_claimed < 2'(SKID));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_pointer_q   <= '0;
      rd_pointer_q   <= '0;
      stored_q       <= '0;
      stored_above_q <= (ADDR_W + 1)'(1);
      stored_below_q <= '1;
      ram_read_q     <= 1'b0;
    end else if (flush) begin
      wr_pointer_q   <= '0;
      rd_pointer_q   <= '0;
      stored_q       <= '0;
      stored_above_q <= (ADDR_W + 1)'(1);
      stored_below_q <= '1;
      ram_read_q     <= 1'b0;
    end else begin
      ram_read_q <= ram_read;
      if (push) begin
        wr_pointer_q <= wr_pointer_q + ADDR_W'(1);
      end
      if (ram_read) begin
        rd_pointer_q <= rd_pointer_q + ADDR_W'(1);
      end
      if (push && !ram_read) begin
        stored_q       <= stored_above_q;
        stored_above_q <= stored_above_q + (ADDR_W + 1)'(1);
        stored_below_q <= stored_q;
      end else if (ram_read && !push) begin
        stored_q       <= stored_below_q;
        stored_above_q <= stored_q;
        stored_below_q <= stored_below_q - (ADDR_W + 1)'(1);
      end
    end
  end

  mgz_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk    (clk),
      .wr_en  (push),
      .wr_addr(wr_pointer_q),
      .wr_data(push_data),
      .rd_en  (ram_read),
      .rd_addr(rd_pointer_q),
      .rd_data(ram_data)
  );

  // show-ahead skid
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skid_head_q  <= 1'b0;
      skid_tail_q  <= 1'b0;
      skid_count_q <= '0;
    end else if (flush) begin
      skid_head_q  <= 1'b0;
      skid_tail_q  <= 1'b0;
      skid_count_q <= '0;
    end else begin
      if (ram_read_q) begin
        skid_tail_q <= !skid_tail_q;
      end
      if (pop) begin
        skid_head_q <= !skid_head_q;
      end
      skid_count_q <= skid_claimed;
    end
  end

  always_ff @(posedge clk) begin
    if (ram_read_q) begin
      skid_data_q[skid_tail_q] <= ram_data;
    end
  end

  assign head_valid = (skid_count_q != '0);
  assign head_data = skid_data_q[skid_head_q];
  assign empty = (stored == '0) && !ram_read_q && (skid_count_q == '0);

endmodule
