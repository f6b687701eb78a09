module mgz_bitdi_colrow
  import mgz_pkg::*;
  import mgz_bitdi_pkg::*;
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
    input logic table_load,
    input logic [TWORD_W-1:0] table_addr,
    input logic [TABLE_DATA_W-1:0] table_data,
    input logic cell_valid,
    input logic [LBEAT_PAYLOAD_W-1:0] cell_llrs,
    input logic frame_abort,
    output logic stall,
    output logic cells_pending,
    output logic geometry_error,
    output logic setup_busy,
    input logic [SUBSLOT_W-1:0] closing_subslot,
    output logic holds_closing,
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
  localparam int unsigned DELAY = 6;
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

  // table words are registered on the way in, which keeps the input stage's
  // advance off the setup and divider enables; cells wait a stage more for it.
  // The word is read only under its valid bit, so it loads behind any table
  // beat of the lane, held or not, and the advance does not reach its
  // enables either.
  logic table_valid_q;
  logic [TWORD_W-1:0] table_addr_q;
  logic [TABLE_DATA_W-1:0] table_data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_valid_q <= 1'b0;
    end else begin
      table_valid_q <= table_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (table_load) begin
      table_addr_q <= table_addr;
      table_data_q <= table_data;
    end
  end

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


  // frame geometry
  logic [BPC_W-1:0] bits_q;
  logic [COLUMN_W:0] columns_q;
  logic [COLUMNS-1:0] column_used_q;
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

  assign table_column_index = table_addr_q - TWORD_W'(TW_COLUMN);
  assign info_bits = POS_W'(k_groups) * POS_W'(CIRC_SIZE);
  assign table_column = table_valid_q && table_addr_q >= TWORD_W'(TW_COLUMN)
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
      setup_twist_p1  <= table_data_q[15:0];
      setup_demux_p1  <= table_data_q[20:16];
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
      column_used_q <= '0;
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
      if (table_valid_q && table_addr_q == TWORD_W'(TW_MOD)) begin
        bits_q <= table_data_q[7:4];
      end
      // the columns in use are also kept as a mask, which keeps the column
      // count compare off the cell step and the input stall
      if (table_valid_q && table_addr_q == TWORD_W'(TW_ILV)) begin
        columns_q <= (COLUMN_W + 1)'(table_data_q[12:8]);
        for (int c = 0; c < COLUMNS; c++) begin
          column_used_q[c] <= (COLUMN_W + 1)'(c) < (COLUMN_W + 1)'(table_data_q[12:8]);
        end
      end
      if (table_valid_q && table_addr_q == TWORD_W'(TW_ROWS)) begin
        rows_q <= table_data_q[ROW_W-1:0];
        last_row_q <= table_data_q[ROW_W-1:0] - 1'b1;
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

  // parity columns, the second stream's start and the geometry check
  logic [COLUMNS-1:0] role0_q;
  logic [COLUMNS-1:0] role1_q;
  logic [ROW_W-1:0] parity_row_q[COLUMNS];
  logic divide_pending;
  logic geometry_settle_q;

  mgz_bitdi_geometry #(
      .STREAM_GROUPS(STREAM_GROUPS)
  ) u_geometry (
      .clk               (clk),
      .rst_n             (rst_n),
      .frame_start       (frame_start),
      .frame_short       (frame_short),
      .reorder           (reorder),
      .parity_groups     (parity_groups),
      .info_bits         (info_bits),
      .table_valid       (table_valid_q),
      .table_addr        (table_addr_q),
      .table_data        (table_data_q[ROW_W-1:0]),
      .bits              (bits_q),
      .columns           (columns_q),
      .rows              (rows_q),
      .twist_error       (twist_error_q),
      .covered           (covered_q),
      .setup_valid_p3    (setup_valid_p3),
      .setup_column_p3   (setup_column_p3),
      .setup_start_row_p3(setup_start_row_p3),
      .setup_role0_p3    (setup_role0_p3),
      .setup_role1_p3    (setup_role1_p3),
      .setup_beyond_p3   (setup_beyond_p3),
      .roles             (role0_q),
      .second_roles      (role1_q),
      .divide_pending    (divide_pending),
      .second_stream     (second_stream),
      .second_band       (second_band),
      .second_lane       (second_lane),
      .second_group      (second_group),
      .second_start      (second_start),
      .geometry_error    (geometry_error)
  );

  always_ff @(posedge clk) begin
    for (int c = 0; c < COLUMNS; c++) begin
      if (setup_valid_p3 && setup_column_p3 == COLUMN_W'(c)) begin
        parity_row_q[c] <= setup_parity_row_p3;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      geometry_settle_q <= 1'b0;
    end else begin
      geometry_settle_q <= setup_valid_p5;
    end
  end

  assign setup_busy = table_valid_q || setup_valid_p1 || setup_valid_p2 || setup_valid_p3
      || setup_valid_p4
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
      column_step[c] = update_valid && !geometry_error && column_used_q[c]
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

  // A column's slot is always drained before its next chunk completes, so
  // no stall guards it; the checker asserts this. A run end in the row before
  // the final row leaves the end slot full, so the final piece then takes the
  // chunk slot.
  assign stall = (stream_want != '0 && stream_stall) || (update_valid && reorder && divide_pending);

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
      end else if (column_step[c]) begin
        // A stalled step writes the gathered llrs and the slot again with the
        // same values, and the slot that it writes is empty (the checker
        // asserts this), so only the column's position waits for the advance.
        // This keeps the stall off the wide enables of the slot words.
        if (advance && column_run_end[c]) begin
          place_q[c] <= base_q[c];
          first_q[c] <= base_q[c].offset;
          column_row_q[c] <= '0;
          run_end_q[c] <= last_row_q == '0;
          parity_rows_q[c] <= parity_row_q[c] == '0;
        end else if (advance) begin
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
  logic merge_hold;
  logic merge_holds_closing;
  logic slots_hold_closing_q;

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

  // boundary store and output buffer
  mgz_bitdi_merge #(
      .STORE_ENTRIES(STORE_ENTRIES)
  ) u_merge (
      .clk            (clk),
      .rst_n          (rst_n),
      .frame_abort    (frame_abort),
      .piece_valid    (pick_valid),
      .piece          (pick),
      .hold           (merge_hold),
      .closing_subslot(closing_subslot),
      .holds_closing  (merge_holds_closing),
      .chunk_valid    (chunk_valid),
      .chunk          (chunk),
      .chunk_grant    (chunk_grant)
  );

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

  assign cells_pending = delay_valid_q != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slots_hold_closing_q <= 1'b0;
    end else begin
      slots_hold_closing_q <= 1'b0;
      for (int c = 0; c < COLUMNS; c++) begin
        if ((slot_valid_q[c] && slot_q[c].subslot == closing_subslot)
            || (end_slot_valid_q[c] && end_slot_q[c].subslot == closing_subslot)) begin
          slots_hold_closing_q <= 1'b1;
        end
      end
    end
  end

  assign holds_closing = slots_hold_closing_q || merge_holds_closing;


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
