module mgz_cellin_sat_fifo
  import mgz_pkg::*;
  import mgz_cellin_pkg::*;
#(
    parameter int unsigned CROSSING_DEPTH = 8
) (
    input logic clk,
    input logic rst_n,
    input logic sat_clk,
    input logic sat_rst_n,

    input  logic [           31:0] s_axis_tdata,
    input  logic [SAT_TUSER_W-1:0] s_axis_tuser,
    input  logic                   s_axis_tvalid,
    output logic                   s_axis_tready,

    output logic                  fifo_lane_head_valid,
    output mgz_cellin_sat_entry_t fifo_lane_head,
    input  logic                  lane_fifo_pop,
    output logic                  fifo_lane_sat_reset,
    output logic                  fifo_lane_empty
);

  localparam int unsigned CROSSING_W = $bits(mgz_cellin_sat_entry_t);
  localparam int unsigned ENTRY_W = $bits(mgz_cellin_sat_entry_t);
  localparam int unsigned FIFO_ADDR_W = $clog2(SAT_FIFO_DEPTH);

  // port side
  logic port_take;
  logic port_start;
  logic port_discard_q;
  logic port_marker_due;
  logic [SAT_TUSER_W-1:0] port_marker_tuser;
  logic [31:0] port_marker_tdata;
  logic port_lose_cells;
  logic port_lose_start;
  logic crossing_write;
  mgz_cellin_sat_entry_t crossing_entry;
  logic crossing_full;

  // core side
  logic crossing_valid;
  mgz_cellin_sat_entry_t crossing_head;
  logic crossing_pop;
  logic crossing_start;
  logic crossing_marker;
  // the read-side reset is also sampled as data, through its own synchronizer
  // verilator lint_off SYNCASYNCNET
  logic read_rst_n;
  // verilator lint_on SYNCASYNCNET
  logic read_rst_n_sync;
  logic sat_reset;

  logic [FIFO_ADDR_W:0] fifo_stored;
  logic fifo_room;
  logic fifo_push;
  mgz_cellin_sat_entry_t fifo_push_entry;
  logic [ENTRY_W-1:0] fifo_head_bits;
  logic fifo_empty;
  logic data_room;

  logic discard_q;
  logic marker_due;
  logic [SAT_TUSER_W-1:0] marker_tuser;
  logic [31:0] marker_tdata;
  logic marker_taken;
  logic lose_cells;
  logic lose_start;
  logic [INDEX_W-1:0] lose_count;

  // the port never waits outside reset; a cell that finds the crossing full
  // (with a stopped or slow core clock) is recorded as a loss there and sent
  // on as a marker, as the core side does when the fifo is full
  assign s_axis_tready = sat_rst_n;
  assign port_take = s_axis_tvalid && s_axis_tready;
  assign port_start = s_axis_tuser[0];

  always_comb begin
    crossing_write = 1'b0;
    crossing_entry = '{marker: 1'b0, tuser: s_axis_tuser, tdata: s_axis_tdata};
    port_lose_cells = 1'b0;
    port_lose_start = 1'b0;
    if (port_marker_due && !crossing_full) begin
      crossing_write = 1'b1;
      crossing_entry = '{marker: 1'b1, tuser: port_marker_tuser, tdata: port_marker_tdata};
      port_lose_start = port_take && port_start;
    end else if (port_take) begin
      if (port_marker_due) begin
        port_lose_start = port_start;
      end else if (!(port_discard_q && !port_start)) begin
        if (!crossing_full) begin
          crossing_write = 1'b1;
        end else begin
          port_lose_start = port_start;
          port_lose_cells = !port_start;
        end
      end
    end
  end

  always_ff @(posedge sat_clk or negedge sat_rst_n) begin
    if (!sat_rst_n) begin
      port_discard_q <= 1'b0;
    end else if (port_take && !port_marker_due && !(port_discard_q && !port_start)) begin
      port_discard_q <= crossing_full;
    end
  end

  mgz_cellin_loss u_port_loss (
      .clk         (sat_clk),
      .rst_n       (sat_rst_n),
      .clear       (1'b0),
      .lose_cells  (port_lose_cells),
      .lose_start  (port_lose_start),
      .lose_field  (s_axis_tuser[SAT_TUSER_W-1:8]),
      .lose_count  (INDEX_W'(1)),
      .marker_due  (port_marker_due),
      .marker_tuser(port_marker_tuser),
      .marker_tdata(port_marker_tdata),
      .marker_taken(crossing_write && port_marker_due)
  );

  mgz_afifo #(
      .WIDTH(CROSSING_W),
      .DEPTH(CROSSING_DEPTH)
  ) u_crossing (
      .wr_clk  (sat_clk),
      .wr_rst_n(sat_rst_n),
      .wr_valid(crossing_write),
      .wr_data (crossing_entry),
      .wr_full (crossing_full),
      .rd_clk  (clk),
      .rd_rst_n(read_rst_n),
      .rd_valid(crossing_valid),
      .rd_data (crossing_head),
      .rd_ready(crossing_pop)
  );

  // the read side of the crossing is reset with the satellite side, and the
  // core logic sees the same reset two cycles later through a data synchronizer
  mgz_rst_sync u_read_rst_sync (
      .clk      (clk),
      .rst_n    (sat_rst_n),
      .rst_n_out(read_rst_n)
  );

  mgz_sync #(
      .WIDTH(1)
  ) u_sat_reset_sync (
      .clk     (clk),
      .rst_n   (rst_n),
      .async_in(read_rst_n),
      .sync_out(read_rst_n_sync)
  );

  assign sat_reset = !read_rst_n_sync;
  assign fifo_lane_sat_reset = sat_reset;

  // tail, one entry is kept back so that a marker always fits; a marker from
  // the port side joins the losses here, and a lost-cells marker counts only
  // if its frame is still being stored
  assign crossing_start = crossing_head.tuser[0];
  assign crossing_marker = crossing_head.marker;
  assign data_room = (fifo_stored < (FIFO_ADDR_W + 1)'(SAT_FIFO_DEPTH - 1));

  always_comb begin
    crossing_pop = 1'b0;
    fifo_push = 1'b0;
    fifo_push_entry = crossing_head;
    lose_start = 1'b0;
    lose_cells = 1'b0;
    lose_count = INDEX_W'(1);
    marker_taken = 1'b0;
    if (!sat_reset) begin
      if (marker_due && fifo_room) begin
        fifo_push = 1'b1;
        marker_taken = 1'b1;
        fifo_push_entry = '{marker: 1'b1, tuser: marker_tuser, tdata: marker_tdata};
      end else if (crossing_valid) begin
        crossing_pop = 1'b1;
        if (crossing_marker) begin
          lose_start = crossing_start;
          lose_cells = !crossing_start && !discard_q;
          lose_count = crossing_head.tdata[INDEX_W-1:0];
        end else if (marker_due) begin
          lose_start = crossing_start;
        end else if (!(discard_q && !crossing_start)) begin
          if (data_room) begin
            fifo_push = 1'b1;
          end else begin
            lose_start = crossing_start;
            lose_cells = !crossing_start;
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      discard_q <= 1'b0;
    end else if (sat_reset) begin
      discard_q <= 1'b0;
    end else if (crossing_pop && crossing_marker) begin
      discard_q <= 1'b1;
    end else if (crossing_pop && !marker_due && !(discard_q && !crossing_start)) begin
      discard_q <= !data_room;
    end
  end

  mgz_cellin_loss u_loss (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (sat_reset),
      .lose_cells  (lose_cells),
      .lose_start  (lose_start),
      .lose_field  (crossing_head.tuser[SAT_TUSER_W-1:8]),
      .lose_count  (lose_count),
      .marker_due  (marker_due),
      .marker_tuser(marker_tuser),
      .marker_tdata(marker_tdata),
      .marker_taken(marker_taken)
  );

  mgz_cellin_buffer #(
      .DEPTH(SAT_FIFO_DEPTH),
      .WIDTH(ENTRY_W)
  ) u_storage (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (sat_reset),
      .push      (fifo_push),
      .push_data (fifo_push_entry),
      .stored    (fifo_stored),
      .room      (fifo_room),
      .head_valid(fifo_lane_head_valid),
      .head_data (fifo_head_bits),
      .pop       (lane_fifo_pop),
      .empty     (fifo_empty)
  );

  assign fifo_lane_head  = mgz_cellin_sat_entry_t'(fifo_head_bits);
  assign fifo_lane_empty = fifo_empty && !crossing_valid;

endmodule
