module mgz_bitdi_colrow
  import mgz_pkg::*;
#(
    parameter  int unsigned STORE_ENTRIES  = 48,
    parameter  int unsigned STREAM_GROUPS  = 72,
    localparam int unsigned STREAM_GROUP_W = $clog2(STREAM_GROUPS),
    localparam int unsigned TABLE_DATA_W   = 21
) (
    input logic clk,
    input logic rst_n,
    input logic frame_start,
    input logic [SUBSLOT_W-1:0] frame_subslot,
    input logic frame_short,
    input logic reorder,
    input logic [GROUP_W-1:0] k_groups,
    input logic [GROUP_W-1:0] parity_groups,
    input logic table_valid,
    input logic [TWORD_W-1:0] table_addr,
    input logic [TABLE_DATA_W-1:0] table_data,
    input logic cell_valid,
    input logic [LBEAT_PAYLOAD_W-1:0] cell_llrs,
    input logic frame_abort,
    output logic stall,
    output logic cells_pending,
    output logic geometry_error,
    output logic setup_busy,
    output logic busy,
    input logic stream_stall,
    output logic [1:0] stream_want,
    output logic [1:0] stream_fire,
    output logic [2*LLR_W-1:0] stream_llr,
    output logic second_stream,
    output logic [CHUNK_W-1:0] second_band,
    output logic [$clog2(CHUNK_LANES)-1:0] second_lane,
    output logic [STREAM_GROUP_W-1:0] second_group,
    output logic [16:0] second_start,
    output logic chunk_valid,
    output mgz_chunk_t chunk,
    input logic chunk_grant
);

  localparam int unsigned COLUMNS = MAX_COLUMNS;
  localparam int unsigned COLUMN_W = $clog2(COLUMNS);
  localparam int unsigned ROW_W = 16;
  localparam int unsigned POS_W = 17;
  localparam int unsigned OFFSET_W = $clog2(CHUNK_LANES);
  localparam int unsigned LANE_W = $clog2(CIRC_SIZE);
  localparam int unsigned DELAY = 5;
  localparam int unsigned STORE_W = $clog2(STORE_ENTRIES);
  localparam int unsigned CHUNK_BITS = CHUNK_LANES * LLR_W;

  // division by 360 and 24 through reciprocal products, which are exact for
  // every position below 2**16
  localparam int unsigned RECIP_360 = 11651;
  localparam int unsigned RECIP_360_SHIFT = 22;
  localparam int unsigned RECIP_24 = 171;
  localparam int unsigned RECIP_24_SHIFT = 12;

  // table set words
  localparam int unsigned TW_MOD = 0;
  localparam int unsigned TW_ILV = 2;
  localparam int unsigned TW_ROWS = 3;
  localparam int unsigned TW_COLUMN = 40;

  typedef struct packed {
    logic [GROUP_W-1:0]  group;
    logic [CHUNK_W-1:0]  chunk;
    logic [OFFSET_W-1:0] offset;
  } place_t;

  // a position with its group, then split into group and lane, on the way
  // to its place
  typedef struct packed {
    logic [GROUP_W-1:0] group;
    logic [POS_W-1:0]   position;
  } grouped_t;

  typedef struct packed {
    logic [GROUP_W-1:0] group;
    logic [LANE_W-1:0]  lane;
  } split_t;

  typedef struct packed {
    logic [SUBSLOT_W-1:0] subslot;
    place_t place;
    logic [OFFSET_W-1:0] first;
    logic [CHUNK_BITS-1:0] data;
  } piece_t;

  // frame geometry
  logic [BPC_W-1:0] bits_q;
  logic [COLUMN_W:0] columns_q;
  logic [ROW_W-1:0] rows_q;
  logic [ROW_W-1:0] last_row_q;
  logic pair_rows_q;
  logic twist_error_q;
  logic [COLUMNS-1:0] covered_q;

  // per column tables and state
  place_t base_q[COLUMNS];
  logic source_half_q[COLUMNS];
  logic [3:0] source_index_q[COLUMNS];
  logic [ROW_W-1:0] column_row_q[COLUMNS];
  place_t place_q[COLUMNS];
  logic [OFFSET_W-1:0] first_q[COLUMNS];
  logic [CHUNK_BITS-1:0] gather_q[COLUMNS];
  piece_t slot_q[COLUMNS];
  piece_t end_slot_q[COLUMNS];
  logic [COLUMNS-1:0] slot_valid_q;
  logic [COLUMNS-1:0] end_slot_valid_q;
  logic half_q;
  logic [ROW_W-1:0] row_q;
  logic [SUBSLOT_W-1:0] subslot_q;

  // column setup, five stages behind each column word
  logic setup_valid_p1;
  logic [COLUMN_W-1:0] setup_column_p1;
  logic [ROW_W-1:0] setup_twist_p1;
  logic [4:0] setup_demux_p1;
  logic setup_valid_p2;
  logic [COLUMN_W-1:0] setup_column_p2;
  logic [POS_W-1:0] setup_base_p2;
  logic [POS_W-1:0] setup_start_p2;
  logic [ROW_W-1:0] setup_start_row_p2;
  logic setup_valid_p3;
  logic [COLUMN_W-1:0] setup_column_p3;
  grouped_t setup_base_p3;
  grouped_t setup_start_p3;
  logic [ROW_W-1:0] setup_start_row_p3;
  logic setup_valid_p4;
  logic [COLUMN_W-1:0] setup_column_p4;
  split_t setup_base_p4;
  split_t setup_start_p4;
  logic [ROW_W-1:0] setup_start_row_p4;
  logic setup_valid_p5;
  logic [COLUMN_W-1:0] setup_column_p5;
  place_t setup_base_p5;
  place_t setup_start_p5;
  logic [ROW_W-1:0] setup_start_row_p5;
  logic setup_role0_p3;
  logic setup_role1_p3;
  logic setup_beyond_p3;
  logic [ROW_W-1:0] setup_parity_row_p3;
  logic [POS_W-1:0] info_bits;
  logic table_column;
  logic [TWORD_W-1:0] table_column_index;

  assign table_column_index = table_addr - TWORD_W'(TW_COLUMN);
  assign info_bits = POS_W'(k_groups) * POS_W'(CIRC_SIZE);
  assign table_column = table_valid && table_addr >= TWORD_W'(TW_COLUMN)
      && table_column_index < TWORD_W'(COLUMNS);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      setup_valid_p1 <= 1'b0;
      setup_valid_p2 <= 1'b0;
      setup_valid_p3 <= 1'b0;
      setup_valid_p4 <= 1'b0;
      setup_valid_p5 <= 1'b0;
    end else begin
      setup_valid_p1 <= table_column;
      setup_valid_p2 <= setup_valid_p1;
      setup_valid_p3 <= setup_valid_p2;
      setup_valid_p4 <= setup_valid_p3;
      setup_valid_p5 <= setup_valid_p4;
    end
  end

  always_ff @(posedge clk) begin
    if (table_column) begin
      setup_column_p1 <= COLUMN_W'(table_column_index);
      setup_twist_p1  <= table_data[15:0];
      setup_demux_p1  <= table_data[20:16];
    end
    if (setup_valid_p1) begin
      setup_column_p2 <= setup_column_p1;
      setup_base_p2 <= POS_W'(setup_column_p1) * POS_W'(rows_q);
      setup_start_row_p2 <= (setup_twist_p1 == '0) ? '0 : rows_q - setup_twist_p1;
      setup_start_p2 <= POS_W'(setup_column_p1) * POS_W'(rows_q)
          + ((setup_twist_p1 == '0) ? '0 : POS_W'(rows_q - setup_twist_p1));
    end
    if (setup_valid_p2) begin
      setup_column_p3 <= setup_column_p2;
      setup_base_p3 <= group_of(setup_base_p2);
      setup_start_p3 <= group_of(setup_start_p2);
      setup_start_row_p3 <= setup_start_row_p2;
      setup_role0_p3 <= setup_base_p2 <= info_bits && info_bits < setup_base_p2 + POS_W'(rows_q);
      setup_role1_p3 <= setup_base_p2 > info_bits && setup_base_p2 <= info_bits + POS_W'(rows_q);
      setup_beyond_p3 <= setup_base_p2 > info_bits + POS_W'(rows_q);
      setup_parity_row_p3 <= (setup_base_p2 <= info_bits) ? ROW_W'(info_bits - setup_base_p2) : '0;
    end
    if (setup_valid_p3) begin
      setup_column_p4 <= setup_column_p3;
      setup_base_p4 <= split_of(setup_base_p3);
      setup_start_p4 <= split_of(setup_start_p3);
      setup_start_row_p4 <= setup_start_row_p3;
    end
    if (setup_valid_p4) begin
      setup_column_p5 <= setup_column_p4;
      setup_base_p5 <= place_of(setup_base_p4);
      setup_start_p5 <= place_of(setup_start_p4);
      setup_start_row_p5 <= setup_start_row_p4;
    end
  end

  // frame tables
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bits_q <= '0;
      columns_q <= '0;
      rows_q <= '0;
      last_row_q <= '1;
      twist_error_q <= 1'b0;
      covered_q <= '0;
      subslot_q <= '0;
    end else begin
      if (frame_start) begin
        twist_error_q <= 1'b0;
        covered_q <= '0;
        subslot_q <= frame_subslot;
      end
      if (table_valid && table_addr == TWORD_W'(TW_MOD)) begin
        bits_q <= table_data[7:4];
      end
      if (table_valid && table_addr == TWORD_W'(TW_ILV)) begin
        columns_q <= (COLUMN_W + 1)'(table_data[12:8]);
      end
      if (table_valid && table_addr == TWORD_W'(TW_ROWS)) begin
        rows_q <= table_data[ROW_W-1:0];
        last_row_q <= table_data[ROW_W-1:0] - 1'b1;
      end
      if (setup_valid_p1 && (COLUMN_W + 1)'(setup_column_p1) < columns_q) begin
        if (setup_twist_p1 >= rows_q) begin
          twist_error_q <= 1'b1;
        end
        if (setup_demux_p1 < 5'(COLUMNS)) begin
          covered_q[setup_demux_p1] <= 1'b1;
        end
      end
    end
  end

  assign pair_rows_q = (COLUMN_W + 1)'(bits_q) != columns_q;

  // strided parity: the column that holds position K is the first parity
  // stream and the column after it the second; their twists must be zero
  logic [COLUMNS-1:0] role0_q;
  logic [COLUMNS-1:0] role1_q;
  logic [ROW_W-1:0] parity_row_q[COLUMNS];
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

  assign setup_in_frame_p3 = setup_valid_p3 && (COLUMN_W + 1)'(setup_column_p3) < columns_q;
  assign divide_trial = {divide_rest_q, divide_quotient_q[POS_W-1]};
  assign second_offset = (divide_rest_q == '0) ? POS_W'(rows_q) : POS_W'(rows_q - divide_rest_q);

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

  always_ff @(posedge clk) begin
    for (int c = 0; c < COLUMNS; c++) begin
      if (setup_valid_p3 && setup_column_p3 == COLUMN_W'(c)) begin
        parity_row_q[c] <= setup_parity_row_p3;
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

  assign second_stream = second_stream_q;
  assign second_band   = second_band_q;
  assign second_lane   = second_lane_q;
  assign second_group  = second_group_q;
  assign second_start  = second_start_q;

  // the geometry must give one or two cells a row, whole rows, and a demux
  // table that reaches every column
  logic geometry_check;
  logic geometry_error_q;
  logic geometry_settle_q;

  always_comb begin
    logic [POS_W:0] frame_bits;
    frame_bits = (POS_W + 1)'(rows_q) * (POS_W + 1)'(columns_q);
    geometry_check = twist_error_q;
    if (reorder && (stream_error_q || parity_groups > GROUP_W'(STREAM_GROUPS) || parity_groups == '0)) begin
      geometry_check = 1'b1;
    end
    if (columns_q != (COLUMN_W + 1)'(bits_q) && columns_q != (COLUMN_W + 1)'(2 * bits_q)) begin
      geometry_check = 1'b1;
    end
    if (columns_q > (COLUMN_W + 1)'(COLUMNS) || columns_q == '0) begin
      geometry_check = 1'b1;
    end
    if (frame_bits != (frame_short ? (POS_W + 1)'(N_SHORT) : (POS_W + 1)'(N_NORMAL))) begin
      geometry_check = 1'b1;
    end
    for (int c = 0; c < COLUMNS; c++) begin
      if ((COLUMN_W + 1)'(c) < columns_q && !covered_q[c]) begin
        geometry_check = 1'b1;
      end
    end
  end

  // the check is registered: it settles one cycle after the last column setup,
  // still ahead of the first cell, and a frame's close waits for it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      geometry_error_q  <= 1'b1;
      geometry_settle_q <= 1'b0;
    end else begin
      geometry_error_q  <= geometry_check;
      geometry_settle_q <= setup_valid_p5;
    end
  end

  assign geometry_error = geometry_error_q;
  assign setup_busy = setup_valid_p1 || setup_valid_p2 || setup_valid_p3 || setup_valid_p4
      || setup_valid_p5 || geometry_settle_q;

  // cells wait out the column setup in a short delay line
  logic [DELAY-1:0] delay_valid_q;
  logic [LBEAT_PAYLOAD_W-1:0] delay_llrs_q[DELAY];
  logic update_valid;
  logic [LBEAT_PAYLOAD_W-1:0] update_llrs;
  logic advance;

  assign update_valid = delay_valid_q[DELAY-1];
  assign update_llrs = delay_llrs_q[DELAY-1];
  assign advance = !stall;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delay_valid_q <= '0;
    end else if (frame_abort) begin
      delay_valid_q <= '0;
    end else if (advance) begin
      delay_valid_q <= {delay_valid_q[DELAY-2:0], cell_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      delay_llrs_q[0] <= cell_llrs;
      for (int d = 1; d < DELAY; d++) begin
        delay_llrs_q[d] <= delay_llrs_q[d-1];
      end
    end
  end

  // column writes
  logic [COLUMNS-1:0] column_write;
  logic [COLUMNS-1:0] column_step;
  logic [COLUMNS-1:0] column_parity;
  logic [COLUMNS-1:0] column_chunk_end;
  logic [COLUMNS-1:0] column_run_end;
  logic [COLUMNS-1:0] column_final;
  logic [COLUMNS-1:0] slot_taken;
  logic [COLUMNS-1:0] end_slot_taken;
  logic [CHUNK_BITS-1:0] column_data[COLUMNS];
  logic final_row;
  logic final_row_q;
  logic [COLUMNS-1:0] run_end_q;
  logic [COLUMNS-1:0] parity_rows_q;
  logic final_if_held;
  logic final_if_stepped;
  logic final_if_cleared;

  // row ends and the start of a column's parity rows are compared a cycle
  // ahead, against the next row counters, to keep them off the input stall
  // path. The final row flag is compared for each next row value and only then
  // selected. It lags a change of the row count by one cycle, which falls in
  // the table words, long before the frame's first cell.
  assign final_row = final_row_q;

  always_comb begin
    final_if_held = row_q == last_row_q;
    final_if_stepped = row_q + 1'b1 == last_row_q;
    final_if_cleared = last_row_q == '0;
  end

  always_comb begin
    stream_want = '0;
    stream_llr  = '0;
    for (int c = 0; c < COLUMNS; c++) begin
      column_step[c] = update_valid && !geometry_error && (COLUMN_W + 1)'(c) < columns_q
          && source_half_q[c] == half_q;
      column_parity[c] = reorder && (role0_q[c] || role1_q[c]) && parity_rows_q[c];
      column_write[c] = column_step[c] && !column_parity[c];
      if (column_step[c] && column_parity[c]) begin
        stream_want[role1_q[c]] = 1'b1;
        stream_llr[LLR_W*role1_q[c]+:LLR_W] = llr_at(update_llrs, source_index_q[c]);
      end
      column_chunk_end[c] = place_q[c].offset == OFFSET_W'(CHUNK_LANES - 1);
      column_run_end[c] = run_end_q[c];
      column_final[c] = final_row;
      column_data[c] = gather_q[c];
      column_data[c][LLR_W*place_q[c].offset+:LLR_W] = llr_at(update_llrs, source_index_q[c]);
    end
  end

  // an occupied slot stalls even in the cycle that drains it, which keeps the
  // drain arbiter and the boundary store off the input ready path. A run end
  // in the row before the final row leaves the end slot full, so the final
  // piece then takes the chunk slot.
  always_comb begin
    stall = 1'b0;
    for (int c = 0; c < COLUMNS; c++) begin
      if (column_write[c] && column_chunk_end[c] && slot_valid_q[c]) begin
        stall = 1'b1;
      end
      if (column_write[c] && !column_chunk_end[c] && (column_run_end[c] || column_final[c])
          && end_slot_valid_q[c] && slot_valid_q[c]) begin
        stall = 1'b1;
      end
    end
    if ((stream_want != '0 && stream_stall)
        || (update_valid && reorder && (divide_busy_q || divide_settle_q != '0))) begin
      stall = 1'b1;
    end
  end

  assign stream_fire = advance ? stream_want : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      half_q <= 1'b0;
      row_q <= '0;
      final_row_q <= 1'b0;
      for (int c = 0; c < COLUMNS; c++) begin
        slot_valid_q[c] <= 1'b0;
        end_slot_valid_q[c] <= 1'b0;
      end
    end else begin
      if (frame_abort || frame_start) begin
        final_row_q <= final_if_cleared;
      end else if (update_valid && advance && !(pair_rows_q && !half_q)) begin
        final_row_q <= final_if_stepped;
      end else begin
        final_row_q <= final_if_held;
      end
      for (int c = 0; c < COLUMNS; c++) begin
        if (slot_taken[c]) begin
          slot_valid_q[c] <= 1'b0;
        end
        if (end_slot_taken[c]) begin
          end_slot_valid_q[c] <= 1'b0;
        end
      end
      if (frame_abort || frame_start) begin
        half_q <= 1'b0;
        row_q  <= '0;
      end else if (update_valid && advance) begin
        if (pair_rows_q && !half_q) begin
          half_q <= 1'b1;
        end else begin
          half_q <= 1'b0;
          row_q  <= row_q + 1'b1;
        end
      end
      for (int c = 0; c < COLUMNS; c++) begin
        if (frame_abort) begin
          slot_valid_q[c] <= 1'b0;
          end_slot_valid_q[c] <= 1'b0;
        end else if (column_write[c] && advance) begin
          if (column_chunk_end[c]) begin
            slot_valid_q[c] <= 1'b1;
          end else if ((column_run_end[c] || column_final[c]) && end_slot_valid_q[c]) begin
            slot_valid_q[c] <= 1'b1;
          end else if (column_run_end[c] || column_final[c]) begin
            end_slot_valid_q[c] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < COLUMNS; c++) begin
      if (setup_valid_p5 && setup_column_p5 == COLUMN_W'(c)) begin
        base_q[c] <= setup_base_p5;
        place_q[c] <= setup_start_p5;
        first_q[c] <= setup_start_p5.offset;
        column_row_q[c] <= setup_start_row_p5;
        run_end_q[c] <= setup_start_row_p5 == last_row_q;
        parity_rows_q[c] <= setup_start_row_p5 >= parity_row_q[c];
      end else if (column_step[c] && advance) begin
        if (column_run_end[c]) begin
          place_q[c] <= base_q[c];
          first_q[c] <= base_q[c].offset;
          column_row_q[c] <= '0;
          run_end_q[c] <= last_row_q == '0;
          parity_rows_q[c] <= parity_row_q[c] == '0;
        end else begin
          place_q[c] <= next_place(place_q[c]);
          column_row_q[c] <= column_row_q[c] + 1'b1;
          run_end_q[c] <= column_row_q[c] + 1'b1 == last_row_q;
          parity_rows_q[c] <= column_row_q[c] + 1'b1 >= parity_row_q[c];
          if (column_chunk_end[c]) begin
            first_q[c] <= '0;
          end
        end
        gather_q[c] <= column_data[c];
        if (!column_parity[c] && (column_chunk_end[c]
            || ((column_run_end[c] || column_final[c]) && end_slot_valid_q[c]))) begin
          slot_q[c].subslot <= subslot_q;
          slot_q[c].place <= place_q[c];
          slot_q[c].first <= first_q[c];
          slot_q[c].data <= column_data[c];
        end else if (!column_parity[c] && (column_run_end[c] || column_final[c])) begin
          end_slot_q[c].subslot <= subslot_q;
          end_slot_q[c].place <= place_q[c];
          end_slot_q[c].first <= first_q[c];
          end_slot_q[c].data <= column_data[c];
        end
      end
    end
  end

  // the demux entry of position e names the column that takes llr e of the row
  always_ff @(posedge clk) begin
    if (setup_valid_p1 && setup_demux_p1 < 5'(COLUMNS)
        && (COLUMN_W + 1)'(setup_column_p1) < columns_q) begin
      for (int c = 0; c < COLUMNS; c++) begin
        if (setup_demux_p1 == 5'(c)) begin
          if ((BPC_W + 1)'(setup_column_p1) >= (BPC_W + 1)'(bits_q)) begin
            source_half_q[c]  <= 1'b1;
            source_index_q[c] <= 4'(setup_column_p1) - bits_q;
          end else begin
            source_half_q[c]  <= 1'b0;
            source_index_q[c] <= 4'(setup_column_p1);
          end
        end
      end
    end
  end

  // drain: one piece a cycle, rotating over the columns, end slots first
  piece_t pick;
  logic pick_valid;
  logic [COLUMN_W-1:0] pointer_q;
  piece_t merge_q;
  logic merge_valid_q;
  logic merge_hold;

  // columns from the pointer upwards first, then from column 0; the grant is
  // one-hot and the hold only gates it, so the piece mux stays shallow
  logic [COLUMNS-1:0] pointer_mask_q;
  logic [COLUMNS-1:0] request;
  logic [COLUMNS-1:0] request_high;
  logic [COLUMNS-1:0] grant;

  always_comb begin
    for (int c = 0; c < COLUMNS; c++) begin
      request[c] = end_slot_valid_q[c] || slot_valid_q[c];
    end
    request_high = request & pointer_mask_q;
    grant = (request_high != '0) ? (request_high & (~request_high + 1'b1)) : (request & (~request + 1'b1));
    pick = '0;
    for (int c = 0; c < COLUMNS; c++) begin
      if (grant[c]) begin
        pick = pick | (end_slot_valid_q[c] ? end_slot_q[c] : slot_q[c]);
      end
      end_slot_taken[c] = !merge_hold && grant[c] && end_slot_valid_q[c];
      slot_taken[c] = !merge_hold && grant[c] && !end_slot_valid_q[c];
    end
    pick_valid = !merge_hold && request != '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pointer_q <= '0;
      pointer_mask_q <= '1;
    end else if (pick_valid) begin
      if (pointer_q == COLUMN_W'(COLUMNS - 1)) begin
        pointer_q <= '0;
        pointer_mask_q <= '1;
      end else begin
        pointer_q <= pointer_q + 1'b1;
        pointer_mask_q <= {pointer_mask_q[COLUMNS-2:0], 1'b0};
      end
    end
  end

  // boundary store: pieces of a chunk that a run boundary split wait here,
  // matched by their chunk address, until the chunk is whole
  logic [STORE_ENTRIES-1:0] store_valid_q;
  logic [SUBSLOT_W-1:0] store_subslot_q[STORE_ENTRIES];
  logic [GROUP_W-1:0] store_group_q[STORE_ENTRIES];
  logic [CHUNK_W-1:0] store_chunk_q[STORE_ENTRIES];
  logic [CHUNK_LANES-1:0] store_mask_q[STORE_ENTRIES];

  // the merge runs in two stages: the lookup finds the piece's entry (or a
  // free one), the update merges it and writes the store or the output
  piece_t update_q;
  logic update_valid_q;
  logic update_hit_q;
  logic update_whole_q;
  logic [STORE_W-1:0] update_index_q;
  logic update_hold;
  logic update_alloc;

  // lookup
  logic [CHUNK_LANES-1:0] piece_mask;
  logic piece_whole;
  logic same_as_update;
  logic hit;
  logic [STORE_W-1:0] hit_index;
  logic [STORE_ENTRIES-1:0] taken;
  logic free_found;
  logic [STORE_W-1:0] free_index;

  // an entry that the update allocates in this cycle is already taken for the
  // lookup, and a later piece of the same chunk is sent to it
  assign update_alloc = update_valid_q && !update_hit_q && !update_whole_q;
  assign same_as_update = update_q.subslot == merge_q.subslot
      && update_q.place.group == merge_q.place.group && update_q.place.chunk == merge_q.place.chunk;

  always_comb begin
    for (int e = 0; e < CHUNK_LANES; e++) begin
      piece_mask[e] = OFFSET_W'(e) >= merge_q.first && OFFSET_W'(e) <= merge_q.place.offset;
    end
    piece_whole = &piece_mask;
    taken = store_valid_q;
    if (update_alloc) begin
      taken[update_index_q] = 1'b1;
    end
    hit = 1'b0;
    hit_index = '0;
    free_found = 1'b0;
    free_index = '0;
    for (int s = STORE_ENTRIES - 1; s >= 0; s--) begin
      if (store_valid_q[s] && store_subslot_q[s] == merge_q.subslot
          && store_group_q[s] == merge_q.place.group && store_chunk_q[s] == merge_q.place.chunk) begin
        hit = 1'b1;
        hit_index = STORE_W'(s);
      end
      if (!taken[s]) begin
        free_found = 1'b1;
        free_index = STORE_W'(s);
      end
    end
    if (update_alloc && same_as_update) begin
      hit = 1'b1;
      hit_index = update_index_q;
    end
  end

  // update
  logic [CHUNK_LANES-1:0] update_mask;
  logic [CHUNK_LANES-1:0] merged_mask;
  logic [CHUNK_BITS-1:0] merged_data;
  logic [CHUNK_BITS-1:0] store_word;
  logic merged_full;

  always_comb begin
    for (int e = 0; e < CHUNK_LANES; e++) begin
      update_mask[e] = OFFSET_W'(e) >= update_q.first && OFFSET_W'(e) <= update_q.place.offset;
    end
    merged_mask = update_mask | (update_hit_q ? store_mask_q[update_index_q] : '0);
    merged_data = update_hit_q ? store_word : '0;
    for (int e = 0; e < CHUNK_LANES; e++) begin
      if (update_mask[e]) begin
        merged_data[LLR_W*e+:LLR_W] = update_q.data[LLR_W*e+:LLR_W];
      end
    end
    merged_full = &merged_mask;
  end

  // a whole chunk waits in a two-entry output buffer, so the grant never
  // reaches back into the store
  localparam int unsigned OUT_ENTRIES = 2;
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_ENTRIES + 1);

  logic [OUT_COUNT_W-1:0] out_count_q;
  mgz_chunk_t out_head_q;
  mgz_chunk_t out_tail_q;
  mgz_chunk_t out_new;
  logic out_full;
  logic out_push;
  logic out_pop;

  // the holds look only at registers: the update waits while the buffer is
  // full, whole or not, and the lookup while the store has no free entry,
  // which its sizing rules out (the checker watches for it)
  assign out_full = out_count_q == OUT_COUNT_W'(OUT_ENTRIES);
  assign update_hold = update_valid_q && out_full;
  assign merge_hold = merge_valid_q && (update_hold || (!piece_whole && !free_found));
  assign out_push = update_valid_q && !update_hold && merged_full;
  assign out_pop = chunk_grant && chunk_valid;

  always_comb begin
    out_new = '0;
    out_new.kind = CHUNK_DATA;
    out_new.subslot = update_q.subslot;
    out_new.group = update_q.place.group;
    out_new.chunk = update_q.place.chunk;
    out_new.data = merged_data;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_count_q <= '0;
    end else if (frame_abort) begin
      out_count_q <= '0;
    end else if (out_push != out_pop) begin
      out_count_q <= out_push ? out_count_q + 1'b1 : out_count_q - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (out_pop) begin
      out_head_q <= (out_push && out_count_q == OUT_COUNT_W'(1)) ? out_new : out_tail_q;
    end else if (out_push && out_count_q == '0) begin
      out_head_q <= out_new;
    end
    if (out_push && !out_pop && out_count_q == OUT_COUNT_W'(1)) begin
      out_tail_q <= out_new;
    end
  end

  assign chunk_valid = out_count_q != '0;
  assign chunk = out_head_q;

  // stage and store control
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      merge_valid_q  <= 1'b0;
      update_valid_q <= 1'b0;
      store_valid_q  <= '0;
    end else if (frame_abort) begin
      merge_valid_q  <= 1'b0;
      update_valid_q <= 1'b0;
      store_valid_q  <= '0;
    end else begin
      if (!merge_hold) begin
        merge_valid_q <= pick_valid;
      end
      if (!update_hold) begin
        update_valid_q <= merge_valid_q && !merge_hold;
      end
      if (update_valid_q && !update_hold) begin
        if (merged_full && update_hit_q) begin
          store_valid_q[update_index_q] <= 1'b0;
        end else if (!merged_full) begin
          store_valid_q[update_index_q] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!merge_hold && pick_valid) begin
      merge_q <= pick;
    end
    if (merge_valid_q && !merge_hold) begin
      update_q <= merge_q;
      update_hit_q <= hit;
      update_whole_q <= piece_whole;
      update_index_q <= hit ? hit_index : free_index;
    end
    for (int s = 0; s < STORE_ENTRIES; s++) begin
      if (update_valid_q && !update_hold && !merged_full && STORE_W'(s) == update_index_q) begin
        store_subslot_q[s] <= update_q.subslot;
        store_group_q[s] <= update_q.place.group;
        store_chunk_q[s] <= update_q.place.chunk;
        store_mask_q[s] <= merged_mask;
      end
    end
  end

  // entry data in RAM: the lookup reads the entry that its piece goes to, and
  // the update writes the merged entry back. A read of the entry written in
  // the same cycle returns the old word, so the update then takes the word it
  // wrote instead.
  logic store_read;
  logic [STORE_W-1:0] store_read_index;
  logic store_write;
  logic [CHUNK_BITS-1:0] store_read_data;
  logic forward_q;
  logic [CHUNK_BITS-1:0] forward_data_q;

  assign store_read = merge_valid_q && !merge_hold;
  assign store_read_index = hit ? hit_index : free_index;
  assign store_write = update_valid_q && !update_hold && !merged_full;
  assign store_word = forward_q ? forward_data_q : store_read_data;

  mgz_ram_1r1w #(
      .DEPTH(STORE_ENTRIES),
      .WIDTH(CHUNK_BITS)
  ) u_store (
      .clk    (clk),
      .wr_en  (store_write),
      .wr_addr(update_index_q),
      .wr_data(merged_data),
      .rd_en  (store_read),
      .rd_addr(store_read_index),
      .rd_data(store_read_data)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      forward_q <= 1'b0;
    end else if (store_read) begin
      forward_q <= store_write && update_index_q == store_read_index;
    end
  end

  always_ff @(posedge clk) begin
    if (store_read) begin
      forward_data_q <= merged_data;
    end
  end

  assign cells_pending = delay_valid_q != '0;

  always_comb begin
    busy = merge_valid_q || update_valid_q || (store_valid_q != '0) || (delay_valid_q != '0)
        || (out_count_q != '0);
    busy = busy || (slot_valid_q != '0) || (end_slot_valid_q != '0);
  end

  function automatic logic [LLR_W-1:0] llr_at(logic [LBEAT_PAYLOAD_W-1:0] llrs, logic [3:0] index);
    logic [LLR_W-1:0] result;
    result = '0;
    for (int k = 0; k < MAX_BITS_PER_CELL; k++) begin
      if (index == 4'(k)) begin
        result = llrs[LLR_W*k+:LLR_W];
      end
    end
    return result;
  endfunction

  function automatic grouped_t group_of(logic [POS_W-1:0] position);
    logic [POS_W+RECIP_360_SHIFT-1:0] scaled_group;
    grouped_t result;
    scaled_group = (POS_W + RECIP_360_SHIFT)'(position) * (POS_W + RECIP_360_SHIFT)'(RECIP_360);
    result.group = GROUP_W'(scaled_group >> RECIP_360_SHIFT);
    result.position = position;
    return result;
  endfunction

  function automatic split_t split_of(grouped_t grouped);
    split_t result;
    result.group = grouped.group;
    result.lane  = LANE_W'(grouped.position - POS_W'(grouped.group) * POS_W'(CIRC_SIZE));
    return result;
  endfunction

  function automatic place_t place_of(split_t split);
    logic [LANE_W+RECIP_24_SHIFT-1:0] scaled_chunk;
    logic [CHUNK_W-1:0] chunk_index;
    place_t result;
    scaled_chunk  = (LANE_W + RECIP_24_SHIFT)'(split.lane) * (LANE_W + RECIP_24_SHIFT)'(RECIP_24);
    chunk_index   = CHUNK_W'(scaled_chunk >> RECIP_24_SHIFT);
    result.group  = split.group;
    result.chunk  = chunk_index;
    result.offset = OFFSET_W'(split.lane - LANE_W'(chunk_index) * LANE_W'(CHUNK_LANES));
    return result;
  endfunction

  function automatic place_t next_place(place_t place);
    place_t result;
    result = place;
    if (place.offset == OFFSET_W'(CHUNK_LANES - 1)) begin
      result.offset = '0;
      if (place.chunk == CHUNK_W'(CHUNKS_PER_GROUP - 1)) begin
        result.chunk = '0;
        result.group = place.group + 1'b1;
      end else begin
        result.chunk = place.chunk + 1'b1;
      end
    end else begin
      result.offset = place.offset + 1'b1;
    end
    return result;
  endfunction

endmodule
