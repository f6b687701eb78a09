module mgz_fifo_chk #(
    parameter  int unsigned WIDTH   = 32,
    parameter  int unsigned DEPTH   = 16,
    localparam int unsigned ADDR_W  = $clog2(DEPTH),
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               push,
    input logic [  WIDTH-1:0] push_data,
    input logic               pop_accepted,
    input logic               head_valid,
    input logic [  WIDTH-1:0] head_data,
    input logic [COUNT_W-1:0] count,
    input logic [ ADDR_W-1:0] write_pointer,
    input logic [ ADDR_W-1:0] read_pointer
);

  localparam logic [ADDR_W-1:0] LAST = ADDR_W'(DEPTH - 1);

  // reference queue: the words pushed and not yet popped, oldest first, and
  // the addresses of the next push and pop
  logic [WIDTH-1:0] expected_q[$];
  logic [WIDTH-1:0] expected_head_q;
  int unsigned expected_count_q;
  int unsigned write_address_q;
  int unsigned read_address_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected_q.delete();
      expected_head_q  <= '0;
      expected_count_q <= 0;
      write_address_q  <= 0;
      read_address_q   <= 0;
    end else begin
      if (pop_accepted && expected_q.size() != 0) begin
        void'(expected_q.pop_front());
      end
      if (push) begin
        expected_q.push_back(push_data);
      end
      expected_head_q  <= (expected_q.size() != 0) ? expected_q[0] : '0;
      expected_count_q <= expected_q.size();
      if (push) begin
        write_address_q <= (write_address_q + 1) % DEPTH;
      end
      if (pop_accepted) begin
        read_address_q <= (read_address_q + 1) % DEPTH;
      end
    end
  end

  // pointers, which wrap at DEPTH
  a_write_pointer :
  assert property (@(posedge clk) disable iff (!rst_n) int'(write_pointer) == write_address_q)
  else $error("fifo write pointer %0d, expected %0d", write_pointer, write_address_q);

  a_read_pointer :
  assert property (@(posedge clk) disable iff (!rst_n) int'(read_pointer) == read_address_q)
  else $error("fifo read pointer %0d, expected %0d", read_pointer, read_address_q);

  // occupancy
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> int'(count) < DEPTH || pop_accepted)
  else $error("fifo push while full, depth %0d", DEPTH);

  a_count_matches_reference :
  assert property (@(posedge clk) disable iff (!rst_n) int'(count) == expected_count_q)
  else $error("fifo count %0d, %0d words pushed and not popped", count, expected_count_q);

  // the head is the oldest word, across the wrap and the bypass alike
  a_head_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) head_valid |-> head_data === expected_head_q)
  else $error("fifo head is not the oldest word pushed and not popped");

  // pointer wraps, counted under coverage
  c_write_wrap :
  cover property (@(posedge clk) disable iff (!rst_n) push && write_pointer == LAST);

  c_read_wrap :
  cover property (@(posedge clk) disable iff (!rst_n) pop_accepted && read_pointer == LAST);

endmodule

bind mgz_fifo mgz_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_fifo_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .push         (push),
    .push_data    (push_data),
    .pop_accepted (pop_accepted),
    .head_valid   (head_valid),
    .head_data    (head_data),
    .count        (count),
    .write_pointer(write_pointer_q),
    .read_pointer (read_pointer_q)
);
