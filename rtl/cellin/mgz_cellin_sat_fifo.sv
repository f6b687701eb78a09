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

  localparam int unsigned CROSSING_W = SAT_TUSER_W + 32;
  localparam int unsigned ENTRY_W = $bits(mgz_cellin_sat_entry_t);
  localparam int unsigned FIFO_ADDR_W = $clog2(SAT_FIFO_DEPTH);

  localparam int unsigned FIELDS = 2 ** STREAM_W;
  localparam int unsigned FIELD_SELECT_W = STREAM_W;

  // full is watched by the bound checker only, the core side drains the
  // crossing faster than the port can fill it
  // verilator lint_off UNUSEDSIGNAL
  logic crossing_full;
  // verilator lint_on UNUSEDSIGNAL
  logic crossing_valid;
  logic [CROSSING_W-1:0] crossing_data;
  logic crossing_pop;
  logic [SAT_TUSER_W-1:0] crossing_tuser;
  logic crossing_start;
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

  // losses not yet recorded by a marker: the frame in assembly, and a count
  // of lost frame starts for every stream field
  logic lost_cells_q;
  logic [FIELDS-1:0] lost_owed_q;
  logic [INDEX_W-1:0] lost_count_q[FIELDS];
  logic discard_q;

  logic marker_due;
  logic [FIELD_SELECT_W-1:0] owed_field;
  logic [STREAM_W-1:0] crossing_field;
  logic lose_start;
  logic lose_cells;
  logic owed_written;

  // satellite side, the port never waits outside reset
  assign s_axis_tready = sat_rst_n;

  mgz_afifo #(
      .WIDTH(CROSSING_W),
      .DEPTH(CROSSING_DEPTH)
  ) u_crossing (
      .wr_clk  (sat_clk),
      .wr_rst_n(sat_rst_n),
      .wr_valid(s_axis_tvalid && s_axis_tready),
      .wr_data ({s_axis_tuser, s_axis_tdata}),
      .wr_full (crossing_full),
      .rd_clk  (clk),
      .rd_rst_n(read_rst_n),
      .rd_valid(crossing_valid),
      .rd_data (crossing_data),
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

  // tail, one entry is kept back so that a marker always fits
  assign crossing_tuser = crossing_data[CROSSING_W-1:32];
  assign crossing_start = crossing_tuser[0];
  assign crossing_field = crossing_tuser[SAT_TUSER_W-1:8];
  assign data_room = (fifo_stored < (FIFO_ADDR_W + 1)'(SAT_FIFO_DEPTH - 1));
  assign marker_due = lost_cells_q || (lost_owed_q != '0);

  // owed markers leave lowest stream field first
  always_comb begin
    owed_field = '0;
    for (int field = FIELDS - 1; field >= 0; field--) begin
      if (lost_owed_q[field]) begin
        owed_field = FIELD_SELECT_W'(field);
      end
    end
  end

  // a marker of lost cells carries no count; one of lost frame starts carries
  // their number in tdata, where 0 stands for 2**INDEX_W
  always_comb begin
    crossing_pop = 1'b0;
    fifo_push = 1'b0;
    fifo_push_entry = '{marker: 1'b0, tuser: crossing_tuser, tdata: crossing_data[31:0]};
    lose_start = 1'b0;
    lose_cells = 1'b0;
    owed_written = 1'b0;
    if (!sat_reset) begin
      if (marker_due && fifo_room) begin
        fifo_push = 1'b1;
        if (lost_cells_q) begin
          fifo_push_entry = '{marker: 1'b1, tuser: '0, tdata: '0};
        end else begin
          owed_written = 1'b1;
          fifo_push_entry = '{
              marker: 1'b1,
              tuser: {owed_field, 7'd0, 1'b1},
              tdata: 32'(lost_count_q[owed_field])
          };
        end
      end else if (crossing_valid) begin
        crossing_pop = 1'b1;
        if (marker_due) begin
          lose_start = crossing_start;
        end else if (!(discard_q && !crossing_start)) begin
          if (data_room) begin
            fifo_push = 1'b1;
          end else if (fifo_room) begin
            fifo_push = 1'b1;
            fifo_push_entry = '{
                marker: 1'b1,
                tuser: crossing_start ? {crossing_field, 7'd0, 1'b1} : '0,
                tdata: crossing_start ? 32'd1 : 32'd0
            };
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
      lost_cells_q <= 1'b0;
      discard_q    <= 1'b0;
    end else if (sat_reset) begin
      lost_cells_q <= 1'b0;
      discard_q    <= 1'b0;
    end else begin
      if (fifo_push && fifo_push_entry.marker && !fifo_push_entry.tuser[0]) begin
        lost_cells_q <= 1'b0;
      end else if (lose_cells) begin
        lost_cells_q <= 1'b1;
      end
      if (crossing_pop && !marker_due && !(discard_q && !crossing_start)) begin
        discard_q <= !data_room;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lost_owed_q <= '0;
      for (int field = 0; field < FIELDS; field++) begin
        lost_count_q[field] <= '0;
      end
    end else if (sat_reset) begin
      lost_owed_q <= '0;
    end else begin
      for (int field = 0; field < FIELDS; field++) begin
        if (lose_start && (crossing_field == FIELD_SELECT_W'(field))) begin
          lost_owed_q[field] <= 1'b1;
          lost_count_q[field] <= lost_owed_q[field] ? lost_count_q[field] + INDEX_W'(1)
              : INDEX_W'(1);
        end else if (owed_written && (owed_field == FIELD_SELECT_W'(field))) begin
          lost_owed_q[field] <= 1'b0;
        end
      end
    end
  end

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
