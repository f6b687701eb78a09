module mgz_fifo #(
    parameter  int unsigned WIDTH   = 32,
    parameter  int unsigned DEPTH   = 16,
    localparam int unsigned ADDR_W  = $clog2(DEPTH),
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               push,
    input  logic [  WIDTH-1:0] push_data,
    input  logic               pop,
    output logic               head_valid,
    output logic [  WIDTH-1:0] head_data,
    output logic [COUNT_W-1:0] count
);

  logic [ADDR_W-1:0] write_pointer_q;
  logic [ADDR_W-1:0] read_pointer_q;
  logic [ADDR_W-1:0] read_pointer_next;
  logic [COUNT_W-1:0] count_q;
  logic [WIDTH-1:0] ram_read_data;
  logic bypass_q;
  logic [WIDTH-1:0] bypass_data_q;
  logic pop_accepted;

  assign pop_accepted = pop && (count_q != '0);
  assign read_pointer_next = pop_accepted ? following(read_pointer_q) : read_pointer_q;

  // pointers and count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pointer_q <= '0;
      read_pointer_q  <= '0;
      count_q         <= '0;
    end else begin
      if (push) begin
        write_pointer_q <= following(write_pointer_q);
      end
      if (pop_accepted) begin
        read_pointer_q <= read_pointer_next;
      end
      if (push != pop_accepted) begin
        count_q <= push ? COUNT_W'(count_q + 1'b1) : COUNT_W'(count_q - 1'b1);
      end
    end
  end

  // the head is read every cycle, so a word written to the address being read
  // is forwarded from a bypass register instead of the stale ram output
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bypass_q <= 1'b0;
    end else begin
      bypass_q <= push && (write_pointer_q == read_pointer_next);
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      bypass_data_q <= push_data;
    end
  end

  // the bypass register takes the word pushed to the address being read
  mgz_ram_1r1w #(
      .DEPTH            (DEPTH),
      .WIDTH            (WIDTH),
      .READ_DURING_WRITE(mgz_ram_pkg::RDW_UNDEFINED)
  ) u_ram (
      .clk    (clk),
      .wr_en  (push),
      .wr_addr(write_pointer_q),
      .wr_data(push_data),
      .rd_en  (1'b1),
      .rd_addr(read_pointer_next),
      .rd_data(ram_read_data)
  );

  assign head_valid = count_q != '0;
  assign head_data = bypass_q ? bypass_data_q : ram_read_data;
  assign count = count_q;

  // both pointers wrap at DEPTH, which need not be a power of two
  function automatic logic [ADDR_W-1:0] following(logic [ADDR_W-1:0] pointer);
    return (pointer == ADDR_W'(DEPTH - 1)) ? '0 : ADDR_W'(pointer + 1'b1);
  endfunction

endmodule
