module mgz_afifo #(
    parameter  int unsigned WIDTH  = 32,
    parameter  int unsigned DEPTH  = 8,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic             wr_clk,
    input  logic             wr_rst_n,
    input  logic             wr_valid,
    input  logic [WIDTH-1:0] wr_data,
    output logic             wr_full,
    input  logic             rd_clk,
    input  logic             rd_rst_n,
    output logic             rd_valid,
    output logic [WIDTH-1:0] rd_data,
    input  logic             rd_ready
);

  typedef logic [ADDR_W:0] pointer_t;

  function automatic pointer_t binary_to_gray(pointer_t value);
    return value ^ (value >> 1);
  endfunction

  logic [WIDTH-1:0] storage_q[DEPTH];

  pointer_t wr_binary_q;
  pointer_t wr_gray_q;
  pointer_t wr_binary_next;
  pointer_t rd_gray_wrsync;
  logic wr_push;

  pointer_t rd_binary_q;
  pointer_t rd_gray_q;
  pointer_t rd_binary_next;
  pointer_t wr_gray_rdsync;
  logic rd_stored;
  logic rd_pop;
  logic rd_load;
  logic rd_head_valid_q;
  logic [WIDTH-1:0] rd_head_q;

  // write side
  assign wr_full = (wr_gray_q == {~rd_gray_wrsync[ADDR_W:ADDR_W-1], rd_gray_wrsync[ADDR_W-2:0]});
  assign wr_push = wr_valid && !wr_full;
  assign wr_binary_next = wr_binary_q + pointer_t'(1);

  always_ff @(posedge wr_clk or negedge wr_rst_n) begin
    if (!wr_rst_n) begin
      wr_binary_q <= '0;
      wr_gray_q   <= '0;
    end else if (wr_push) begin
      wr_binary_q <= wr_binary_next;
      wr_gray_q   <= binary_to_gray(wr_binary_next);
    end
  end

  // storage is written in the write domain and loaded into the read head only
  // after the gray pointer has crossed, so the head never takes a changing entry
  always_ff @(posedge wr_clk) begin
    if (wr_push) begin
      storage_q[wr_binary_q[ADDR_W-1:0]] <= wr_data;
    end
  end

  mgz_sync #(
      .WIDTH(ADDR_W + 1)
  ) u_rd_to_wr_sync (
      .clk     (wr_clk),
      .rst_n   (wr_rst_n),
      .async_in(rd_gray_q),
      .sync_out(rd_gray_wrsync)
  );

  // read side
  assign rd_stored = (rd_gray_q != wr_gray_rdsync);
  assign rd_pop = rd_head_valid_q && rd_ready;
  assign rd_load = rd_stored && (!rd_head_valid_q || rd_ready);
  assign rd_binary_next = rd_binary_q + pointer_t'(1);

  always_ff @(posedge rd_clk or negedge rd_rst_n) begin
    if (!rd_rst_n) begin
      rd_binary_q <= '0;
      rd_gray_q   <= '0;
    end else if (rd_load) begin
      rd_binary_q <= rd_binary_next;
      rd_gray_q   <= binary_to_gray(rd_binary_next);
    end
  end

  // read head, one entry beyond DEPTH
  always_ff @(posedge rd_clk or negedge rd_rst_n) begin
    if (!rd_rst_n) begin
      rd_head_valid_q <= 1'b0;
    end else if (rd_load || rd_pop) begin
      rd_head_valid_q <= rd_load;
    end
  end

  always_ff @(posedge rd_clk or negedge rd_rst_n) begin
    if (!rd_rst_n) begin
      rd_head_q <= '0;
    end else if (rd_load) begin
      rd_head_q <= storage_q[rd_binary_q[ADDR_W-1:0]];
    end
  end

  assign rd_valid = rd_head_valid_q;
  assign rd_data  = rd_head_q;

  mgz_sync #(
      .WIDTH(ADDR_W + 1)
  ) u_wr_to_rd_sync (
      .clk     (rd_clk),
      .rst_n   (rd_rst_n),
      .async_in(wr_gray_q),
      .sync_out(wr_gray_rdsync)
  );

endmodule
