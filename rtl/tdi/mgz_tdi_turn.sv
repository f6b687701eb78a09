module mgz_tdi_turn
  import mgz_pkg::*;
  import mgz_tdi_pkg::*;
#(
    parameter  int unsigned STREAMS = 8,
    localparam int unsigned SLOTS   = 2 * STREAMS,
    localparam int unsigned SLOT_W  = $clog2(SLOTS),
    localparam int unsigned CELL_W  = 32,
    localparam int unsigned BEAT_W  = CELLS_PER_BEAT * CELL_W
) (
    input logic clk,
    input logic rst_n,

    // TI block jobs in take order; the ring reads only the matrix fields
    input logic               write_turn_job_valid,
    // verilator lint_off UNUSEDSIGNAL
    input mgz_tdi_write_job_t write_turn_job,
    // verilator lint_on UNUSEDSIGNAL

    // copy beats and their room
    output logic [   TDI_ROOM_W-1:0] tdi_cellin_copy_room,
    input  logic                     cellin_tdi_copy_reserve,
    input  logic [TDI_RESERVE_W-1:0] cellin_tdi_copy_beats,
    input  logic                     cellin_tdi_copy_valid,
    input  logic [       BEAT_W-1:0] cellin_tdi_copy_data,
    input  logic                     cellin_tdi_copy_error,
    input  logic                     cellin_tdi_copy_last,

    // failed copy of the TI block in a job slot
    output logic              turn_write_fail_valid,
    output logic [SLOT_W-1:0] turn_write_fail_slot,

    // band beats in tile order, each band padded to its pitch
    output logic              turn_write_valid,
    output logic [BEAT_W-1:0] turn_write_data,
    output logic              turn_write_last,
    input  logic              write_turn_ready
);

  localparam int unsigned LANES = CELLS_PER_BEAT;
  localparam int unsigned WORD_W = $clog2(TDI_TURN_BEATS);
  localparam int unsigned PAIR_W = WORD_W - 1;
  localparam int unsigned PAIRS = TDI_TURN_BEATS / 2;
  localparam int unsigned CELL_ADDR_W = $clog2(TDI_TURN_CELLS);
  localparam int unsigned BAND_WORDS_W = $clog2(TDI_BAND_CELLS_MAX / CELLS_PER_BEAT + 1);
  localparam int unsigned ROW_W = $clog2(TDI_TILE_MAX);
  localparam int unsigned COLUMN_GROUP_W = TDI_NC_W - 2;
  localparam int unsigned QUAD_W = ROW_W - 2;

  // Three transposers, because a band's last group of one to three columns
  // fills in a quarter of the time of the full group beside it, and two would
  // leave the output idle while the next full group waits for a buffer.
  localparam int unsigned BUFFERS = 3;

  localparam logic [TDI_ROOM_W-1:0] ROOM_FULL = TDI_ROOM_W'(TDI_TURN_BEATS);

  // what the copy side keeps of a job: the last beat of a full band, the last
  // band and the beat in it that ends the TI block
  typedef struct packed {
    logic [BAND_WORDS_W-1:0]    beat_last;
    logic [TDI_BANDS_W-1:0]     band_last;
    logic [TDI_BAND_BEAT_W-1:0] final_beat;
  } copy_job_t;

  // what the read-out keeps of a job; shift is log2(B) - 2
  typedef struct packed {
    logic [TDI_NC_W-1:0]     n_c;
    logic [CELL_ADDR_W-1:0]  n_c3;
    logic [1:0]              shift;
    logic [TDI_TILE_W-1:0]   rows_last;
    logic [1:0]              pad;
    logic [BAND_WORDS_W-1:0] band_words;
  } drain_job_t;

  // end of a TI block in the ring
  typedef struct packed {
    logic [WORD_W-1:0]      end_word;
    logic [TDI_BANDS_W-1:0] bands;
  } block_end_t;

  // one filled transposer buffer
  typedef struct packed {
    logic [2:0] cols;
    logic [1:0] shift;
    logic [1:0] pad;
    logic       last;
  } buffer_meta_t;

  // job shapes

  logic [TDI_NC_W-1:0] job_n_c;
  logic [1:0] job_shift;
  logic [BAND_WORDS_W-1:0] job_band_words;
  logic [TDI_TILE_W-1:0] job_rows_last;
  copy_job_t push_copy_job;
  drain_job_t push_drain_job;

  always_comb begin
    if (write_turn_job.shape.tile[4]) begin
      job_shift = 2'd2;
    end else if (write_turn_job.shape.tile[3]) begin
      job_shift = 2'd1;
    end else begin
      job_shift = 2'd0;
    end
  end

  assign job_n_c = write_turn_job.shape.n_c;
  assign job_band_words = BAND_WORDS_W'(job_n_c) << job_shift;
  assign job_rows_last = TDI_TILE_W'(write_turn_job.shape.n_r) -
      TDI_TILE_W'(write_turn_job.shape.rows) + write_turn_job.shape.tile;

  assign push_copy_job = '{
          beat_last: job_band_words - 1'b1,
          band_last: write_turn_job.shape.bands - 1'b1,
          final_beat: write_turn_job.final_beat
      };

  assign push_drain_job = '{
          n_c: job_n_c,
          n_c3: CELL_ADDR_W'(job_n_c) + (CELL_ADDR_W'(job_n_c) << 1),
          shift: job_shift,
          rows_last: job_rows_last,
          pad: 2'(2'd0 - job_band_words[1:0]),
          band_words: job_band_words
      };

  copy_job_t copy_job;
  logic copy_job_pop;
  logic drain_job_valid;
  drain_job_t drain_job;
  logic drain_job_pop;

  // verilator lint_off PINCONNECTEMPTY
  mgz_fifo #(
      .WIDTH($bits(copy_job_t)),
      .DEPTH(SLOTS)
  ) u_copy_jobs (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (write_turn_job_valid),
      .push_data (push_copy_job),
      .pop       (copy_job_pop),
      .head_valid(),
      .head_data (copy_job),
      .count     ()
  );

  mgz_fifo #(
      .WIDTH($bits(drain_job_t)),
      .DEPTH(SLOTS)
  ) u_drain_jobs (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (write_turn_job_valid),
      .push_data (push_drain_job),
      .pop       (drain_job_pop),
      .head_valid(drain_job_valid),
      .head_data (drain_job),
      .count     ()
  );
  // verilator lint_on PINCONNECTEMPTY

  // copy side

  logic [WORD_W-1:0] copy_word_q;
  logic [BAND_WORDS_W-1:0] copy_beat_q;
  logic [TDI_BANDS_W-1:0] copy_band_q;
  logic [SLOT_W-1:0] copy_slot_q;
  logic [BEAT_W-1:0] copy_even_q;
  logic [PAIR_W-1:0] copy_even_pair_q;
  logic copy_even_valid_q;
  logic copy_band_end;
  logic copy_block_end;
  logic copy_short;
  block_end_t push_block_end;

  assign copy_block_end = cellin_tdi_copy_valid && cellin_tdi_copy_last;
  assign copy_band_end = cellin_tdi_copy_valid &&
      (cellin_tdi_copy_last || copy_beat_q == copy_job.beat_last);
  assign copy_short = copy_block_end && (copy_band_q != copy_job.band_last ||
      copy_beat_q != BAND_WORDS_W'(copy_job.final_beat));
  assign copy_job_pop = copy_block_end;
  assign push_block_end = '{end_word: copy_word_q + 1'b1, bands: copy_band_q + 1'b1};

  // A last beat anywhere but on the last band's final beat leaves the TI
  // block short, so it is failed with the cell read error to keep the write
  // side in step.
  assign turn_write_fail_valid = cellin_tdi_copy_valid && (cellin_tdi_copy_error || copy_short);
  assign turn_write_fail_slot = copy_slot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_word_q <= '0;
      copy_beat_q <= '0;
      copy_band_q <= '0;
      copy_slot_q <= '0;
    end else if (cellin_tdi_copy_valid) begin
      copy_word_q <= copy_word_q + 1'b1;
      if (copy_block_end) begin
        copy_beat_q <= '0;
        copy_band_q <= '0;
        copy_slot_q <= (copy_slot_q == SLOT_W'(SLOTS - 1)) ? '0 : copy_slot_q + 1'b1;
      end else if (copy_band_end) begin
        copy_beat_q <= '0;
        copy_band_q <= copy_band_q + 1'b1;
      end else begin
        copy_beat_q <= copy_beat_q + 1'b1;
      end
    end
  end

  // an even word waits here for its odd partner, and reads take it from here
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_even_pair_q  <= '0;
      copy_even_valid_q <= 1'b0;
    end else if (cellin_tdi_copy_valid && !copy_word_q[0]) begin
      copy_even_pair_q  <= copy_word_q[WORD_W-1:1];
      copy_even_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (cellin_tdi_copy_valid && !copy_word_q[0]) begin
      copy_even_q <= cellin_tdi_copy_data;
    end
  end

  logic block_end_valid;
  block_end_t block_end;
  logic block_end_pop;

  // verilator lint_off PINCONNECTEMPTY
  mgz_fifo #(
      .WIDTH($bits(block_end_t)),
      .DEPTH(SLOTS)
  ) u_block_ends (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (copy_block_end),
      .push_data (push_block_end),
      .pop       (block_end_pop),
      .head_valid(block_end_valid),
      .head_data (block_end),
      .count     ()
  );
  // verilator lint_on PINCONNECTEMPTY

  // Ring of 4,096 words. Cell address a sits in bank a mod 4, and a bank
  // entry holds its cells of an even word and the odd word after it, so a
  // beat is written whole and four cells at any four banks are read apart.

  logic [LANES-1:0] bank_read;
  logic [LANES-1:0][PAIR_W-1:0] bank_read_pair;
  logic [LANES-1:0][2*CELL_W-1:0] bank_data;
  logic [PAIR_W-1:0] write_pair;
  logic write_odd;

  assign write_pair = copy_word_q[WORD_W-1:1];
  assign write_odd  = cellin_tdi_copy_valid && copy_word_q[0];

  for (genvar bank = 0; bank < LANES; bank++) begin : g_bank
    logic [2*CELL_W-1:0] write_data;

    assign write_data = {
      cellin_tdi_copy_data[bank*CELL_W+:CELL_W], copy_even_q[bank*CELL_W+:CELL_W]
    };

    // Only the read-out of a failed TI block's short last band can read the
    // pair being written, and its beats are dropped.
    mgz_ram_1r1w #(
        .DEPTH            (PAIRS),
        .WIDTH            (2 * CELL_W),
        .READ_DURING_WRITE(mgz_ram_pkg::RDW_UNDEFINED)
    ) u_ram (
        .clk    (clk),
        .wr_en  (write_odd),
        .wr_addr(write_pair),
        .wr_data(write_data),
        .rd_en  (bank_read[bank]),
        .rd_addr(bank_read_pair[bank]),
        .rd_data(bank_data[bank])
    );
  end

  // complete bands and room

  logic [WORD_W-1:0] bands_ready_q;
  logic [WORD_W-1:0] bands_ready_up;
  logic [WORD_W-1:0] bands_ready_down;
  logic band_start;
  logic band_take_q;
  logic [TDI_ROOM_W-1:0] room_q;
  logic free_valid_q;
  logic [BAND_WORDS_W-1:0] free_words_q;
  logic [TDI_ROOM_W-1:0] room_taken;
  logic [TDI_ROOM_W-1:0] room_freed;

  // A band taken is counted a cycle later, off the read-out's control path,
  // and a count of one with a take pending already reads as none.
  assign bands_ready_up = bands_ready_q + 1'b1;
  assign bands_ready_down = bands_ready_q - 1'b1;
  assign room_taken = cellin_tdi_copy_reserve ? TDI_ROOM_W'(cellin_tdi_copy_beats) : '0;
  assign room_freed = free_valid_q ? TDI_ROOM_W'(free_words_q) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bands_ready_q <= '0;
      band_take_q <= 1'b0;
      room_q <= ROOM_FULL;
    end else begin
      band_take_q <= band_start;
      if (copy_band_end && !band_take_q) begin
        bands_ready_q <= bands_ready_up;
      end else if (band_take_q && !copy_band_end) begin
        bands_ready_q <= bands_ready_down;
      end
      room_q <= room_q - room_taken + room_freed;
    end
  end

  assign tdi_cellin_copy_room = room_q;

  // read-out of bands, four columns at a time into the transposers

  logic drain_busy_q;
  logic [WORD_W-1:0] drain_word_q;
  logic [TDI_BANDS_W-1:0] drain_band_q;
  logic drain_last_q;
  logic [TDI_TILE_W-1:0] drain_rows_q;
  logic [BAND_WORDS_W-1:0] drain_words_q;
  logic [COLUMN_GROUP_W-1:0] drain_group_q;
  logic [TDI_TILE_W-1:0] drain_row_q;
  logic [CELL_ADDR_W-1:0] drain_addr_q;
  logic [BUFFERS-1:0] drain_buffer_q;
  logic [BUFFERS-1:0] buffer_full_q;

  logic [COLUMN_GROUP_W-1:0] last_group;
  logic [1:0] last_cols;
  logic drain_group_last_q;
  logic [2:0] drain_cols_q;
  logic next_group_last;
  logic [2:0] next_group_cols;
  logic [TDI_TILE_W-1:0] tile_rows;
  logic read_issue;
  logic read_group_end;
  logic read_band_end;
  logic next_band_available;
  logic next_band_last;
  logic [TDI_BANDS_W-1:0] next_band;
  logic [WORD_W-1:0] band_end_word;

  assign last_group = COLUMN_GROUP_W'((drain_job.n_c - 1'b1) >> 2);
  assign last_cols = drain_job.n_c[1:0] - 2'd1;

  // the next group's width is found a cycle ahead, off the address path
  assign next_group_last = band_start ? last_group == '0 : drain_group_q + 1'b1 == last_group;
  assign next_group_cols = next_group_last ? 3'(last_cols) + 3'd1 : 3'd4;
  assign tile_rows = TDI_TILE_W'(4) << drain_job.shift;

  // The lanes of the next read are placed a cycle ahead. Lane i takes cell
  // k0 + i of the group's rows counted in group columns, which lies some rows
  // down and in some column of the group. A new group starts at k0 = 0 with
  // four columns or with the last group's width, and both are placed before
  // it is known which one follows.
  typedef struct packed {
    logic [LANES-1:0][2:0] down;
    logic [LANES-1:0][1:0] col;
    logic [LANES-1:0][CELL_ADDR_W-1:0] offset;
    logic [2:0] step_down;
    logic [1:0] step_col;
    logic [CELL_ADDR_W-1:0] step_offset;
  } lanes_t;

  logic [4:0][CELL_ADDR_W-1:0] row_offset;
  lanes_t plan_step;
  lanes_t plan_full;
  lanes_t plan_last;
  lanes_t plan;

  logic [LANES-1:0][2:0] lane_down_q;
  logic [LANES-1:0][1:0] lane_col_q;
  logic [LANES-1:0][CELL_ADDR_W-1:0] lane_offset_q;
  logic [2:0] step_down_q;
  logic [1:0] step_col_q;
  logic [CELL_ADDR_W-1:0] step_offset_q;
  logic [TDI_TILE_W-1:0] drain_reads_q;

  // the multiples of N_c that a lane or a step crosses
  assign row_offset[0] = '0;
  assign row_offset[1] = CELL_ADDR_W'(drain_job.n_c);
  assign row_offset[2] = CELL_ADDR_W'(drain_job.n_c) << 1;
  assign row_offset[3] = drain_job.n_c3;
  assign row_offset[4] = CELL_ADDR_W'(drain_job.n_c) << 2;

  assign plan_step = lanes_of(step_col_q, drain_cols_q, row_offset);
  assign plan_full = lanes_of(2'd0, 3'd4, row_offset);
  assign plan_last = lanes_of(2'd0, 3'(last_cols) + 3'd1, row_offset);
  assign plan = !(band_start || read_group_end) ? plan_step : next_group_last ? plan_last : plan_full;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_down_q   <= '0;
      lane_col_q    <= '0;
      lane_offset_q <= '0;
      step_down_q   <= '0;
      step_col_q    <= '0;
      step_offset_q <= '0;
    end else if (band_start || read_issue) begin
      lane_down_q   <= plan.down;
      lane_col_q    <= plan.col;
      lane_offset_q <= plan.offset;
      step_down_q   <= plan.step_down;
      step_col_q    <= plan.step_col;
      step_offset_q <= plan.step_offset;
    end
  end

  logic [LANES-1:0][CELL_ADDR_W-1:0] lane_addr;
  logic [LANES-1:0][TDI_TILE_W-1:0] lane_row;
  logic [LANES-1:0] lane_valid;
  logic [LANES-1:0] lane_held;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      lane_addr[lane] = drain_addr_q + lane_offset_q[lane];
      lane_row[lane] = drain_row_q + TDI_TILE_W'(lane_down_q[lane]);
      lane_valid[lane] = lane_row[lane] < drain_rows_q;
      lane_held[lane] = copy_even_valid_q && !lane_addr[lane][2] &&
          lane_addr[lane][CELL_ADDR_W-1:3] == copy_even_pair_q;
    end
  end

  // every lane lands in its own bank: in a full group the four cells of a row
  // are consecutive, and in the last group of w columns N_c = w mod 4
  always_comb begin
    for (int bank = 0; bank < LANES; bank++) begin
      bank_read[bank] = 1'b0;
      bank_read_pair[bank] = '0;
      for (int lane = 0; lane < LANES; lane++) begin
        if (lane_addr[lane][1:0] == 2'(bank)) begin
          bank_read[bank] = read_issue && lane_valid[lane] && !lane_held[lane];
          bank_read_pair[bank] = lane_addr[lane][CELL_ADDR_W-1:3];
        end
      end
    end
  end

  assign read_issue = drain_busy_q && (buffer_full_q & drain_buffer_q) == '0;
  assign read_group_end = read_issue && drain_reads_q == TDI_TILE_W'(1);
  assign read_band_end = read_group_end && drain_group_last_q;

  assign next_band = drain_busy_q ? drain_band_q + 1'b1 : drain_band_q;
  assign next_band_last = block_end_valid && next_band == block_end.bands - 1'b1;
  assign next_band_available = bands_ready_q != '0 &&
      !(band_take_q && bands_ready_q == WORD_W'(1)) && drain_job_valid &&
      !(drain_busy_q && drain_last_q);
  assign band_start = next_band_available && (!drain_busy_q || read_band_end);

  assign band_end_word = drain_last_q ? block_end.end_word : drain_word_q + WORD_W'(drain_words_q);
  assign drain_job_pop = read_band_end && drain_last_q;
  assign block_end_pop = drain_job_pop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_busy_q <= 1'b0;
      drain_word_q <= '0;
      drain_band_q <= '0;
      drain_last_q <= 1'b0;
      drain_rows_q <= '0;
      drain_words_q <= '0;
      drain_group_q <= '0;
      drain_row_q <= '0;
      drain_addr_q <= '0;
      drain_reads_q <= '0;
      drain_buffer_q <= BUFFERS'(1);
      drain_group_last_q <= 1'b0;
      drain_cols_q <= '0;
      free_valid_q <= 1'b0;
      free_words_q <= '0;
    end else begin
      free_valid_q <= read_band_end;
      if (read_band_end) begin
        free_words_q <= BAND_WORDS_W'(band_end_word - drain_word_q);
      end
      if (read_group_end) begin
        drain_buffer_q <= following(drain_buffer_q);
      end
      // a group of w columns takes w B / 4 reads
      if (band_start || read_group_end) begin
        drain_group_last_q <= next_group_last;
        drain_cols_q <= next_group_cols;
        drain_reads_q <= TDI_TILE_W'(next_group_cols) << drain_job.shift;
      end else if (read_issue) begin
        drain_reads_q <= drain_reads_q - 1'b1;
      end

      if (band_start) begin
        drain_busy_q  <= 1'b1;
        drain_word_q  <= drain_busy_q ? band_end_word : drain_word_q;
        drain_band_q  <= next_band;
        drain_last_q  <= next_band_last;
        drain_rows_q  <= next_band_last ? drain_job.rows_last : tile_rows;
        drain_words_q <= drain_job.band_words;
        drain_group_q <= '0;
        drain_row_q   <= '0;
        drain_addr_q  <= {drain_busy_q ? band_end_word : drain_word_q, 2'b00};
      end else if (read_band_end) begin
        drain_busy_q <= 1'b0;
        drain_word_q <= band_end_word;
        drain_band_q <= drain_last_q ? '0 : drain_band_q + 1'b1;
        drain_last_q <= 1'b0;
      end else if (read_group_end) begin
        drain_group_q <= drain_group_q + 1'b1;
        drain_row_q   <= '0;
        drain_addr_q  <= {drain_word_q + WORD_W'(drain_group_q) + 1'b1, 2'b00};
      end else if (read_issue) begin
        drain_row_q  <= drain_row_q + TDI_TILE_W'(step_down_q);
        drain_addr_q <= drain_addr_q + step_offset_q;
      end
    end
  end

  // read data into the transposer, one cycle after the read

  logic s1_valid_q;
  logic [BUFFERS-1:0] s1_buffer_q;
  logic s1_end_q;
  buffer_meta_t s1_meta_q;
  logic [LANES-1:0] s1_lane_valid_q;
  logic [LANES-1:0][1:0] s1_lane_col_q;
  logic [LANES-1:0][ROW_W-1:0] s1_lane_row_q;
  logic [LANES-1:0][1:0] s1_lane_bank_q;
  logic [LANES-1:0] s1_lane_half_q;
  logic [LANES-1:0] s1_lane_held_q;
  logic [LANES-1:0][CELL_W-1:0] s1_lane_held_cell_q;
  buffer_meta_t group_meta;

  assign group_meta = '{
          cols: drain_cols_q,
          shift: drain_job.shift,
          pad: drain_group_last_q ? drain_job.pad : 2'd0,
          last: drain_group_last_q && drain_last_q
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
      s1_end_q   <= 1'b0;
    end else begin
      s1_valid_q <= read_issue;
      s1_end_q   <= read_group_end;
    end
  end

  always_ff @(posedge clk) begin
    if (read_issue) begin
      s1_buffer_q <= drain_buffer_q;
      s1_meta_q   <= group_meta;
      for (int lane = 0; lane < LANES; lane++) begin
        s1_lane_valid_q[lane] <= lane_valid[lane];
        s1_lane_col_q[lane] <= lane_col_q[lane];
        s1_lane_row_q[lane] <= ROW_W'(lane_row[lane]);
        s1_lane_bank_q[lane] <= lane_addr[lane][1:0];
        s1_lane_half_q[lane] <= lane_addr[lane][2];
        s1_lane_held_q[lane] <= lane_held[lane];
        s1_lane_held_cell_q[lane] <= copy_even_q[lane_addr[lane][1:0]*CELL_W+:CELL_W];
      end
    end
  end

  logic [LANES-1:0][CELL_W-1:0] s1_lane_cell;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      s1_lane_cell[lane] = s1_lane_half_q[lane] ?
          bank_data[s1_lane_bank_q[lane]][CELL_W+:CELL_W] :
          bank_data[s1_lane_bank_q[lane]][CELL_W-1:0];
      if (s1_lane_held_q[lane]) begin
        s1_lane_cell[lane] = s1_lane_held_cell_q[lane];
      end
      if (!s1_lane_valid_q[lane]) begin
        s1_lane_cell[lane] = '0;
      end
    end
  end

  // transposers: column by row, padding rows held at zero
  logic [BUFFERS-1:0][LANES-1:0][TDI_TILE_MAX-1:0][CELL_W-1:0] buffer_q;
  buffer_meta_t [BUFFERS-1:0] buffer_meta_q;

  always_ff @(posedge clk) begin
    for (int buffer = 0; buffer < BUFFERS; buffer++) begin
      if (s1_valid_q && s1_buffer_q[buffer]) begin
        for (int lane = 0; lane < LANES; lane++) begin
          buffer_q[buffer][s1_lane_col_q[lane]][s1_lane_row_q[lane]] <= s1_lane_cell[lane];
        end
      end
      if (s1_end_q && s1_buffer_q[buffer]) begin
        buffer_meta_q[buffer] <= s1_meta_q;
      end
    end
  end

  // beats out of the transposers

  logic [BUFFERS-1:0] empty_buffer_q;
  logic [1:0] empty_col_q;
  logic [QUAD_W-1:0] empty_quad_q;
  logic [1:0] empty_pad_q;
  logic empty_padding_q;
  logic out_valid_q;
  logic [BEAT_W-1:0] out_data_q;
  logic out_last_q;

  buffer_meta_t empty_meta;
  logic empty_load;
  logic empty_data_end;
  logic empty_pad_end;
  logic empty_done;
  logic [QUAD_W-1:0] last_quad;
  logic [BEAT_W-1:0] empty_beat;

  // buffers are selected one-hot
  always_comb begin
    empty_meta = '0;
    for (int buffer = 0; buffer < BUFFERS; buffer++) begin
      empty_meta |= empty_buffer_q[buffer] ? buffer_meta_q[buffer] : '0;
    end
  end

  assign last_quad = QUAD_W'((4'd1 << empty_meta.shift) - 1'b1);
  assign empty_load = (buffer_full_q & empty_buffer_q) != '0 && (!out_valid_q || write_turn_ready);
  assign empty_data_end = !empty_padding_q && 3'(empty_col_q) == empty_meta.cols - 1'b1 &&
      empty_quad_q == last_quad;
  assign empty_pad_end = empty_padding_q && empty_pad_q == 2'd1;
  assign empty_done = empty_load && ((empty_data_end && empty_meta.pad == 2'd0) || empty_pad_end);

  always_comb begin
    empty_beat = '0;
    for (int buffer = 0; buffer < BUFFERS; buffer++) begin
      for (int row = 0; row < CELLS_PER_BEAT; row++) begin
        if (!empty_padding_q && empty_buffer_q[buffer]) begin
          empty_beat[row*CELL_W+:CELL_W] |= buffer_q[buffer][empty_col_q][{empty_quad_q, 2'(row)}];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buffer_full_q <= '0;
      empty_buffer_q <= BUFFERS'(1);
      empty_col_q <= '0;
      empty_quad_q <= '0;
      empty_pad_q <= '0;
      empty_padding_q <= 1'b0;
      out_valid_q <= 1'b0;
      out_last_q <= 1'b0;
    end else begin
      for (int buffer = 0; buffer < BUFFERS; buffer++) begin
        if (s1_end_q && s1_buffer_q[buffer]) begin
          buffer_full_q[buffer] <= 1'b1;
        end else if (empty_done && empty_buffer_q[buffer]) begin
          buffer_full_q[buffer] <= 1'b0;
        end
      end

      if (empty_load) begin
        out_valid_q <= 1'b1;
        out_last_q  <= empty_done && empty_meta.last;
      end else if (write_turn_ready) begin
        out_valid_q <= 1'b0;
        out_last_q  <= 1'b0;
      end

      if (empty_done) begin
        empty_buffer_q <= following(empty_buffer_q);
        empty_col_q <= '0;
        empty_quad_q <= '0;
        empty_padding_q <= 1'b0;
      end else if (empty_load && empty_data_end) begin
        empty_padding_q <= 1'b1;
        empty_pad_q <= empty_meta.pad;
      end else if (empty_load && empty_padding_q) begin
        empty_pad_q <= empty_pad_q - 1'b1;
      end else if (empty_load && empty_quad_q == last_quad) begin
        empty_quad_q <= '0;
        empty_col_q  <= empty_col_q + 1'b1;
      end else if (empty_load) begin
        empty_quad_q <= empty_quad_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (empty_load) begin
      out_data_q <= empty_beat;
    end
  end

  assign turn_write_valid = out_valid_q;
  assign turn_write_data  = out_data_q;
  assign turn_write_last  = out_last_q;

  function automatic logic [BUFFERS-1:0] following(logic [BUFFERS-1:0] buffer);
    return {buffer[BUFFERS-2:0], buffer[BUFFERS-1]};
  endfunction

  function automatic lanes_t lanes_of(logic [1:0] first, logic [2:0] cols,
                                      logic [4:0][CELL_ADDR_W-1:0] offsets);
    lanes_t lanes;
    logic [4:0] spot;
    for (int lane = 0; lane < LANES; lane++) begin
      spot = place(3'(first) + 3'(lane), cols);
      lanes.down[lane] = spot[4:2];
      lanes.col[lane] = spot[1:0];
      lanes.offset[lane] = offsets[spot[3:2]] + CELL_ADDR_W'(spot[1:0]);
    end
    spot = place(3'(first) + 3'(LANES), cols);
    lanes.step_down = spot[4:2];
    lanes.step_col = spot[1:0];
    lanes.step_offset = spot[4] ? offsets[4] : offsets[spot[3:2]];
    return lanes;
  endfunction

  // cell n of the group's rows, counted in columns of width cols, as rows
  // down and column
  function automatic logic [4:0] place(logic [2:0] n, logic [2:0] cols);
    logic [2:0] rest;
    logic [2:0] down;
    rest = n;
    down = '0;
    for (int step = 0; step < 7; step++) begin
      if (rest >= cols) begin
        rest = rest - cols;
        down = down + 1'b1;
      end
    end
    return {down, rest[1:0]};
  endfunction

endmodule
