module mgz_bitdi_geometry
  import mgz_pkg::*;
#(
    parameter  int unsigned STREAM_GROUPS  = 72,
    localparam int unsigned STREAM_GROUP_W = $clog2(STREAM_GROUPS),
    localparam int unsigned COLUMNS        = MAX_COLUMNS,
    localparam int unsigned COLUMN_W       = $clog2(COLUMNS),
    localparam int unsigned ROW_W          = 16,
    localparam int unsigned POS_W          = 17,
    localparam int unsigned OFFSET_W       = $clog2(CHUNK_LANES)
) (
    input logic clk,
    input logic rst_n,
    input logic frame_start,
    input logic frame_short,
    input logic reorder,
    input logic [GROUP_W-1:0] parity_groups,
    input logic [POS_W-1:0] info_bits,
    input logic table_valid,
    input logic [TWORD_W-1:0] table_addr,
    input logic [ROW_W-1:0] table_data,
    input logic [BPC_W-1:0] bits,
    input logic [COLUMN_W:0] columns,
    input logic [ROW_W-1:0] rows,
    input logic twist_error,
    input logic [COLUMNS-1:0] covered,
    input logic setup_valid_p3,
    input logic [COLUMN_W-1:0] setup_column_p3,
    input logic [ROW_W-1:0] setup_start_row_p3,
    input logic setup_role0_p3,
    input logic setup_role1_p3,
    input logic setup_beyond_p3,
    output logic [COLUMNS-1:0] roles,
    output logic [COLUMNS-1:0] second_roles,
    output logic divide_pending,
    output logic second_stream,
    output logic [CHUNK_W-1:0] second_band,
    output logic [OFFSET_W-1:0] second_lane,
    output logic [STREAM_GROUP_W-1:0] second_group,
    output logic [POS_W-1:0] second_start,
    output logic geometry_error
);

  localparam int unsigned RECIP_24 = 171;
  localparam int unsigned RECIP_24_SHIFT = 12;
  localparam int unsigned TW_ROWS = 3;

  // strided parity: the column that holds position K is the first parity
  // stream and the column after it the second; their twists must be zero
  logic [COLUMNS-1:0] role0_q;
  logic [COLUMNS-1:0] role1_q;
  logic stream_error_q;
  logic second_stream_q;
  logic divide_busy_q;
  logic divide_second_q;
  logic [4:0] divide_count_q;
  logic [POS_W-1:0] divide_quotient_q;
  logic [ROW_W-1:0] divide_rest_q;
  logic [ROW_W-1:0] divisor_q;
  logic [POS_W-1:0] second_start_q;
  logic setup_in_frame_p3;
  logic [ROW_W:0] divide_trial;
  logic [POS_W-1:0] second_offset;
  logic [8+RECIP_24_SHIFT-1:0] lane_scaled;
  logic [CHUNK_W-1:0] lane_band;
  logic [2:0] divide_settle_q;
  logic [CHUNK_W-1:0] second_band_q;
  logic [OFFSET_W-1:0] second_lane_q;
  logic [STREAM_GROUP_W-1:0] second_group_q;

  assign setup_in_frame_p3 = setup_valid_p3 && (COLUMN_W + 1)'(setup_column_p3) < columns;
  assign divide_trial = {divide_rest_q, divide_quotient_q[POS_W-1]};
  assign second_offset = (divide_rest_q == '0) ? POS_W'(rows) : POS_W'(rows - divide_rest_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      role0_q <= '0;
      role1_q <= '0;
      stream_error_q <= 1'b0;
      second_stream_q <= 1'b0;
      divide_busy_q <= 1'b0;
      divide_second_q <= 1'b0;
      divide_count_q <= '0;
      divide_quotient_q <= '0;
      divide_rest_q <= '0;
      divisor_q <= '0;
      second_start_q <= '0;
    end else if (frame_start) begin
      role0_q <= '0;
      role1_q <= '0;
      stream_error_q <= 1'b0;
      second_stream_q <= 1'b0;
      divide_busy_q <= 1'b0;
    end else begin
      // the second stream starts at the next column boundary after K, at
      // parity index rows - (K mod rows); both divisions run as soon as the
      // row count is known, far ahead of the first cell
      if (table_valid && table_addr == TWORD_W'(TW_ROWS)) begin
        divide_busy_q <= 1'b1;
        divide_second_q <= 1'b0;
        divide_count_q <= 5'(POS_W);
        divide_quotient_q <= info_bits;
        divide_rest_q <= '0;
        divisor_q <= table_data[ROW_W-1:0];
      end else if (divide_busy_q && divide_count_q != '0) begin
        // restoring division, one quotient bit a cycle
        divide_count_q <= divide_count_q - 1'b1;
        if (divide_trial >= (ROW_W + 1)'(divisor_q)) begin
          divide_rest_q <= ROW_W'(divide_trial - (ROW_W + 1)'(divisor_q));
          divide_quotient_q <= {divide_quotient_q[POS_W-2:0], 1'b1};
        end else begin
          divide_rest_q <= ROW_W'(divide_trial);
          divide_quotient_q <= {divide_quotient_q[POS_W-2:0], 1'b0};
        end
      end else if (divide_busy_q && !divide_second_q) begin
        divide_second_q <= 1'b1;
        divide_count_q <= 5'(POS_W);
        divide_quotient_q <= second_offset;
        divide_rest_q <= '0;
        divisor_q <= ROW_W'(parity_groups);
        second_start_q <= second_offset;
      end else if (divide_busy_q) begin
        divide_busy_q <= 1'b0;
      end
      if (setup_in_frame_p3 && reorder) begin
        role0_q[setup_column_p3] <= setup_role0_p3;
        role1_q[setup_column_p3] <= setup_role1_p3;
        if ((setup_role0_p3 || setup_role1_p3) && setup_start_row_p3 != '0) begin
          stream_error_q <= 1'b1;
        end
        if (setup_beyond_p3) begin
          stream_error_q <= 1'b1;
        end
        if (setup_role1_p3) begin
          second_stream_q <= 1'b1;
        end
      end
    end
  end


  // the quotient is the second stream's first lane, the rest its first group;
  // both are registered, and cells wait three cycles past the division, one
  // for these registers and two for the thresholds that the parity readers
  // build from them
  assign lane_scaled = (8 + RECIP_24_SHIFT)'(divide_quotient_q[8:0]) * (8 + RECIP_24_SHIFT)'(RECIP_24);
  assign lane_band = CHUNK_W'(lane_scaled >> RECIP_24_SHIFT);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      divide_settle_q <= '0;
      second_band_q   <= '0;
      second_lane_q   <= '0;
      second_group_q  <= '0;
    end else begin
      divide_settle_q <= {divide_settle_q[1:0], divide_busy_q};
      second_band_q   <= lane_band;
      second_lane_q   <= OFFSET_W'(divide_quotient_q[8:0] - 9'(lane_band) * 9'(CHUNK_LANES));
      second_group_q  <= STREAM_GROUP_W'(divide_rest_q);
    end
  end

  assign roles = role0_q;
  assign second_roles = role1_q;
  assign divide_pending = divide_busy_q || divide_settle_q != '0;
  assign second_stream = second_stream_q;
  assign second_band = second_band_q;
  assign second_lane = second_lane_q;
  assign second_group = second_group_q;
  assign second_start = second_start_q;

  // row count of every column count that divides the frame, built at elaboration
  typedef struct packed {
    logic found;
    logic [ROW_W-1:0] rows;
  } frame_rows_t;

  typedef frame_rows_t [COLUMNS:0] frame_rows_table_t;

  function automatic frame_rows_table_t frame_rows_table(int unsigned frame_bits);
    frame_rows_table_t table_out;
    for (int unsigned count = 0; count <= COLUMNS; count++) begin
      table_out[count] = '0;
      if (count != 0) begin
        if (frame_bits % count == 0 && frame_bits / count < (1 << ROW_W)) begin
          table_out[count].found = 1'b1;
          table_out[count].rows  = ROW_W'(frame_bits / count);
        end
      end
    end
    return table_out;
  endfunction

  localparam frame_rows_table_t ROWS_NORMAL = frame_rows_table(N_NORMAL);
  localparam frame_rows_table_t ROWS_SHORT = frame_rows_table(N_SHORT);

  // the row count must be exactly N / columns
  logic frame_fits;

  always_comb begin
    frame_rows_t expected;
    frame_fits = 1'b0;
    for (int c = 1; c <= COLUMNS; c++) begin
      expected = frame_short ? ROWS_SHORT[c] : ROWS_NORMAL[c];
      if (columns == (COLUMN_W + 1)'(c) && expected.found && rows == expected.rows) begin
        frame_fits = 1'b1;
      end
    end
  end

  // the geometry must give one or two cells a row, whole rows, and a demux
  // table that reaches every column
  logic geometry_check;
  logic geometry_error_q;

  always_comb begin
    geometry_check = twist_error;
    if (reorder && (stream_error_q || parity_groups > GROUP_W'(STREAM_GROUPS) || parity_groups == '0)) begin
      geometry_check = 1'b1;
    end
    if (columns != (COLUMN_W + 1)'(bits) && columns != (COLUMN_W + 1)'(2 * bits)) begin
      geometry_check = 1'b1;
    end
    if (columns > (COLUMN_W + 1)'(COLUMNS) || columns == '0) begin
      geometry_check = 1'b1;
    end
    if (!frame_fits) begin
      geometry_check = 1'b1;
    end
    for (int c = 0; c < COLUMNS; c++) begin
      if ((COLUMN_W + 1)'(c) < columns && !covered[c]) begin
        geometry_check = 1'b1;
      end
    end
  end

  // the check is registered: it settles one cycle after the last column setup,
  // still ahead of the first cell, and a frame's close waits for it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      geometry_error_q <= 1'b1;
    end else begin
      geometry_error_q <= geometry_check;
    end
  end

  assign geometry_error = geometry_error_q;

endmodule
