module mgz_bitdi_parity
  import mgz_pkg::*;
#(
    parameter  int unsigned WAYS           = 12,
    parameter  int unsigned STREAM_GROUPS  = 72,
    localparam int unsigned STREAM_GROUP_W = $clog2(STREAM_GROUPS),
    localparam int unsigned LANE_INDEX_W   = $clog2(CHUNK_LANES)
) (
    input logic clk,
    input logic rst_n,
    input logic frame_start,
    input logic frame_drop,
    input logic frame_closed,
    input logic [SUBSLOT_W-1:0] frame_subslot,
    input logic [GROUP_W-1:0] k_groups,
    input logic [GROUP_W-1:0] parity_groups,
    input logic seq_write,
    input logic seq_first,
    input mgz_bitdi_pkg::row_place_t seq_place,
    input logic [WAYS*LLR_W-1:0] seq_llrs,
    input logic [LANE_INDEX_W-1:0] seq_lane,
    input logic [CHUNK_W-1:0] seq_band,
    input logic second_stream,
    input logic [CHUNK_W-1:0] second_band,
    input logic [LANE_INDEX_W-1:0] second_lane,
    input logic [STREAM_GROUP_W-1:0] second_group,
    input logic [1:0] stream_want,
    input logic [1:0] stream_fire,
    input logic [2*LLR_W-1:0] stream_llr,
    output logic stream_stall,
    output logic seq_hold,
    output logic seq_reading,
    output logic [CHUNK_W-1:0] seq_read_band,
    output logic draining,
    output logic drain_behind,
    output logic chunk_valid,
    output mgz_chunk_t chunk,
    input logic chunk_grant
);

  localparam int unsigned STREAMS = 2;
  localparam int unsigned SOURCES = 3;
  localparam int unsigned BANDS = CIRC_SIZE / CHUNK_LANES;
  localparam int unsigned WORD_LLRS = 12;
  localparam int unsigned WORD_W = WORD_LLRS * LLR_W;
  localparam int unsigned DEPTH = 288;
  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned SLOT_WORDS = CHUNK_LANES * 6;
  localparam int unsigned POSITION_W = 13;
  localparam int unsigned PAIRS = CHUNK_LANES / 2;
  localparam int unsigned PAIR_W = $clog2(PAIRS);

  // sources: the two streams' band rings and the held band
  localparam int unsigned HELD = 2;

  typedef struct packed {
    logic started;
    logic [STREAM_GROUP_W-1:0] group;
    logic [LANE_INDEX_W-1:0] lane;
    logic [CHUNK_W-1:0] band;
  } writer_t;

  typedef struct packed {
    logic active;
    logic all_written;
    logic [CHUNK_W-1:0] band;
    logic [CHUNK_W-1:0] last_band;
    logic [3:0] block;
  } source_t;

  // frame constants, taken at the frame's first parity llr, or when the
  // previous frame of the lane has drained if that is later; one copy serves
  typedef struct packed {
    logic [SUBSLOT_W-1:0] subslot;
    logic [GROUP_W-1:0] k_groups;
    logic [GROUP_W-1:0] parity_groups;
    logic [3:0] last_block;
    logic shared;
    logic [CHUNK_W-1:0] held_band;
    logic [LANE_INDEX_W-1:0] held_lane;
    logic [GROUP_W-1:0] held_group;
  } frame_t;

  // block index of every group, built at elaboration
  typedef logic [3:0] block_table_t[256];

  function automatic block_table_t block_table();
    block_table_t table_out;
    for (int value = 0; value < 256; value++) begin
      table_out[value] = 4'(value / WORD_LLRS);
    end
    return table_out;
  endfunction

  localparam block_table_t BLOCK_OF = block_table();

  writer_t writer_q[STREAMS];
  source_t source_q[SOURCES];
  frame_t frame_q;
  frame_t frame_next;
  logic frame_load;
  logic closed_q;
  logic held_used_q;
  logic [STREAMS-1:0] rows_idle;
  logic [POSITION_W-1:0] rows_written[STREAMS];

  // the band where the second stream starts holds the tail of the first one
  // too, unless the second stream starts on a band boundary
  logic shared;
  logic [CHUNK_W-1:0] first_band[STREAMS];
  logic [CHUNK_W-1:0] last_band[STREAMS];
  logic [STREAMS-1:0] has_bands;
  writer_t start_writer[STREAMS];
  writer_t current[STREAMS];
  logic [STREAMS-1:0] to_held;

  assign shared = second_stream && (second_lane != '0 || second_group != '0);

  always_comb begin
    start_writer[0] = '0;
    start_writer[1] = '0;
    start_writer[1].group = second_group;
    start_writer[1].lane = second_lane;
    start_writer[1].band = second_band;
    first_band[0] = '0;
    last_band[0] = second_stream ? second_band - 1'b1 : CHUNK_W'(BANDS - 1);
    has_bands[0] = !second_stream || second_band != '0;
    first_band[1] = shared ? second_band + 1'b1 : second_band;
    last_band[1] = CHUNK_W'(BANDS - 1);
    has_bands[1] = first_band[1] < CHUNK_W'(BANDS);
    for (int s = 0; s < STREAMS; s++) begin
      current[s] = writer_q[s].started ? writer_q[s] : start_writer[s];
      to_held[s] = shared && current[s].band == second_band;
    end
  end

  always_comb begin
    frame_next = frame_q;
    frame_next.subslot = frame_subslot;
    frame_next.k_groups = k_groups;
    frame_next.parity_groups = parity_groups;
    frame_next.last_block = BLOCK_OF[parity_groups-1'b1];
    frame_next.shared = !seq_write && shared;
    frame_next.held_band = second_band;
    frame_next.held_lane = second_lane;
    frame_next.held_group = GROUP_W'(second_group);
  end

  // a column-row frame whose streams start while the previous frame drains
  // takes its constants and readers when the drain ends
  logic [STREAMS-1:0] first_fire;
  logic [STREAMS-1:0] begun;
  logic [STREAMS-1:0] start_late_q;
  logic [STREAMS-1:0] reader_start;
  logic drain_end;
  logic behind_q;

  always_comb begin
    for (int s = 0; s < STREAMS; s++) begin
      first_fire[s] = stream_fire[s] && !writer_q[s].started;
      begun[s] = start_late_q[s] || first_fire[s];
      reader_start[s] = closed_q ? drain_end && begun[s] : first_fire[s];
    end
  end

  assign frame_load = (seq_write && seq_first)
      || (!closed_q && first_fire != '0 && !writer_q[0].started && !writer_q[1].started)
      || (drain_end && begun != '0);

  // the frame in assembly started while the previous one drains; its words
  // wait until the drain ends
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      behind_q <= 1'b0;
    end else if (frame_start) begin
      behind_q <= closed_q && !drain_end;
    end else if (drain_end) begin
      behind_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_late_q <= '0;
    end else if (frame_start || frame_drop || drain_end) begin
      start_late_q <= '0;
    end else begin
      for (int s = 0; s < STREAMS; s++) begin
        if (closed_q && first_fire[s]) begin
          start_late_q[s] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_q <= '0;
    end else if (frame_load) begin
      frame_q <= frame_next;
    end
  end

  // a band slot is written again only after the reader has read the band that
  // was in it; while the frame before drains, the stream's words wait instead
  logic [CHUNK_W-1:0] guard_band[STREAMS];
  logic fill_busy_q;
  logic [1:0] fill_source_q;
  logic [CHUNK_W-1:0] fill_band_q;

  // The stream stall reaches the input's ready, so it is decided a cycle
  // ahead from registers, for the band that the stream's next llr goes to if
  // it writes in this cycle; the guard band only grows meanwhile.
  logic [STREAMS-1:0] stream_block_q;
  logic [CHUNK_W-1:0] next_band[STREAMS];
  logic [STREAMS-1:0] next_held;
  logic [STREAMS-1:0] wait_full;

  always_comb begin
    for (int s = 0; s < STREAMS; s++) begin
      guard_band[s] = (fill_busy_q && fill_source_q == 2'(s)) ? fill_band_q : source_q[s].band;
      next_band[s]  = current[s].band;
      if (GROUP_W'(current[s].group) == parity_groups - 1'b1
          && current[s].lane == LANE_INDEX_W'(CHUNK_LANES - 1)) begin
        next_band[s] = current[s].band + 1'b1;
      end
      next_held[s] = shared && next_band[s] == second_band;
    end
    stream_stall = (stream_want & stream_block_q) != '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_block_q <= '0;
    end else begin
      for (int s = 0; s < STREAMS; s++) begin
        stream_block_q[s] <= wait_full[s] || (!closed_q && !frame_closed && !next_held[s]
            && source_q[s].active
            && (CHUNK_W + 1)'(next_band[s]) >= (CHUNK_W + 1)'(guard_band[s]) + (CHUNK_W + 1)'(2));
      end
    end
  end

  assign seq_hold = closed_q;
  assign seq_reading = source_q[0].active;
  assign seq_read_band = guard_band[0];

  // writers of the column-row streams
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < STREAMS; s++) begin
        writer_q[s] <= '0;
      end
    end else if (frame_start || frame_drop) begin
      for (int s = 0; s < STREAMS; s++) begin
        writer_q[s] <= '0;
      end
    end else begin
      for (int s = 0; s < STREAMS; s++) begin
        if (stream_fire[s]) begin
          writer_q[s].started <= 1'b1;
          if (GROUP_W'(current[s].group) == parity_groups - 1'b1) begin
            writer_q[s].group <= '0;
            if (current[s].lane == LANE_INDEX_W'(CHUNK_LANES - 1)) begin
              writer_q[s].lane <= '0;
              writer_q[s].band <= current[s].band + 1'b1;
            end else begin
              writer_q[s].lane <= current[s].lane + 1'b1;
              writer_q[s].band <= current[s].band;
            end
          end else begin
            writer_q[s].group <= current[s].group + 1'b1;
            writer_q[s].lane  <= current[s].lane;
            writer_q[s].band  <= current[s].band;
          end
        end
      end
    end
  end

  // row stores; the first stream also takes the sequential-mode beats, which
  // never meet a column-row stream of the same lane
  logic [1:0] read_enable[STREAMS];
  logic [1:0][ADDR_W-1:0] read_addr;
  logic [1:0][WORD_W-1:0] read_data[STREAMS];
  logic [WAYS*LLR_W-1:0] first_llrs;
  logic [STREAMS-1:0] store_idle;

  // column-row stream writes are registered on their way to the row stores,
  // with their placement in the words, which keeps the column unit's update
  // logic off the word assembly; the close's flush follows them by the same
  // cycle
  typedef struct packed {
    logic valid;
    logic [LLR_W-1:0] llr;
    mgz_bitdi_pkg::row_place_t place;
    logic [LANE_INDEX_W-1:0] lane;
    logic [CHUNK_W-1:0] band;
    logic held;
  } stream_write_t;

  stream_write_t stream_write_q[STREAMS];
  logic flush_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_write_q[0] <= '0;
      stream_write_q[1] <= '0;
      flush_q <= 1'b0;
    end else begin
      flush_q <= frame_closed && frame_q.shared && !frame_drop;
      for (int s = 0; s < STREAMS; s++) begin
        stream_write_q[s].valid <= stream_fire[s] && !frame_start && !frame_drop;
        stream_write_q[s].llr <= stream_llr[LLR_W*s+:LLR_W];
        stream_write_q[s].place <= mgz_bitdi_pkg::row_place(
            parity_groups, GROUP_W'(current[s].group), BPC_W'(1)
        );
        stream_write_q[s].lane <= current[s].lane;
        stream_write_q[s].band <= current[s].band;
        stream_write_q[s].held <= to_held[s];
      end
    end
  end

  assign first_llrs = seq_write ? seq_llrs : (WAYS * LLR_W)'(stream_write_q[0].llr);
  // stream writes behind a drain are the next frame's and wait in the rows
  assign store_idle[0] = rows_idle[0] && !(stream_write_q[0].valid && !behind_q) && !flush_q;
  assign store_idle[1] = rows_idle[1] && !(stream_write_q[1].valid && !behind_q);

  mgz_bitdi_rows #(
      .WAYS(WAYS)
  ) u_first (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (frame_start || frame_drop),
      .in_valid (seq_write || stream_write_q[0].valid),
      .in_place (seq_write ? seq_place : stream_write_q[0].place),
      .in_llrs  (first_llrs),
      .in_lane  (seq_write ? seq_lane : stream_write_q[0].lane),
      .in_band  (seq_write ? seq_band : stream_write_q[0].band),
      .in_held  (!seq_write && stream_write_q[0].held),
      .flush    (flush_q),
      .drop     (frame_drop),
      .behind   (behind_q),
      .wait_full(wait_full[0]),
      .idle     (rows_idle[0]),
      .written  (rows_written[0]),
      .rd_en    (read_enable[0]),
      .rd_addr  (read_addr),
      .rd_data  (read_data[0])
  );

  mgz_bitdi_rows #(
      .WAYS(1)
  ) u_second (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (frame_start || frame_drop),
      .in_valid (stream_write_q[1].valid),
      .in_place (stream_write_q[1].place),
      .in_llrs  (stream_write_q[1].llr),
      .in_lane  (stream_write_q[1].lane),
      .in_band  (stream_write_q[1].band),
      .in_held  (stream_write_q[1].held),
      .flush    (1'b0),
      .drop     (frame_drop),
      .behind   (behind_q),
      .wait_full(wait_full[1]),
      .idle     (rows_idle[1]),
      .written  (rows_written[1]),
      .rd_en    (read_enable[1]),
      .rd_addr  (read_addr),
      .rd_data  (read_data[1])
  );

  // the held band is read once the frame is closed and its last word has landed
  logic held_pending_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_used_q <= 1'b0;
    end else if (frame_start || frame_drop) begin
      held_used_q <= 1'b0;
    end else if ((stream_fire[0] && to_held[0]) || (stream_fire[1] && to_held[1])) begin
      held_used_q <= 1'b1;
    end
  end

  // sources
  logic [SOURCES-1:0] block_ready;
  logic [POSITION_W-1:0] threshold[STREAMS];
  logic fill_start;
  logic [1:0] fill_pick;
  logic [1:0] half_full_q;
  logic fill_half_q;
  logic [PAIR_W-1:0] fill_pair_q;
  logic [3:0] fill_block_q;
  logic capture_q;

  always_comb begin
    for (int s = 0; s < STREAMS; s++) begin
      threshold[s] = POSITION_W'(source_q[s].band) * POSITION_W'(CHUNK_LANES * WORD_LLRS)
          + POSITION_W'((CHUNK_LANES - 1) * WORD_LLRS) + POSITION_W'(source_q[s].block);
      block_ready[s] = source_q[s].active && (rows_written[s] >= threshold[s]
          || (source_q[s].all_written && store_idle[s]));
    end
    block_ready[HELD] = source_q[HELD].active && store_idle[0] && store_idle[1];
    fill_start = !fill_busy_q && !half_full_q[fill_half_q] && block_ready != '0;
    fill_pick = block_ready[0] ? 2'd0 : block_ready[1] ? 2'd1 : 2'(HELD);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < SOURCES; s++) begin
        source_q[s] <= '0;
      end
      held_pending_q <= 1'b0;
    end else begin
      if (fill_start) begin
        if (source_q[fill_pick].block == frame_q.last_block) begin
          source_q[fill_pick].block <= '0;
          source_q[fill_pick].band  <= source_q[fill_pick].band + 1'b1;
          if (source_q[fill_pick].band == source_q[fill_pick].last_band) begin
            source_q[fill_pick].active <= 1'b0;
          end
        end else begin
          source_q[fill_pick].block <= source_q[fill_pick].block + 1'b1;
        end
      end
      for (int s = 0; s < SOURCES; s++) begin
        if (frame_drop && !source_q[s].all_written) begin
          source_q[s].active <= 1'b0;
        end else if (frame_closed && source_q[s].active) begin
          source_q[s].all_written <= 1'b1;
        end
      end
      if (seq_write && seq_first && !frame_drop) begin
        source_q[0] <= '{
            active: 1'b1,
            all_written: 1'b0,
            band: '0,
            last_band: CHUNK_W'(BANDS - 1),
            block: '0
        };
      end
      for (int s = 0; s < STREAMS; s++) begin
        if (reader_start[s] && has_bands[s] && !frame_drop) begin
          source_q[s] <= '{
              active: 1'b1,
              all_written: 1'b0,
              band: first_band[s],
              last_band: last_band[s],
              block: '0
          };
        end
      end
      // the held band becomes a source at the close; a drop while the lane
      // drains is the next frame's and leaves it alone
      if (frame_drop && !closed_q) begin
        held_pending_q <= 1'b0;
      end else if (frame_closed && held_used_q) begin
        held_pending_q <= 1'b1;
      end else if (held_pending_q && store_idle[0] && store_idle[1] && !source_q[HELD].active) begin
        held_pending_q <= 1'b0;
        source_q[HELD] <= '{
            active: 1'b1,
            all_written: 1'b1,
            band: frame_q.held_band,
            last_band: frame_q.held_band,
            block: '0
        };
      end
    end
  end

  // fill: a block is word k of the band's 24 lanes, two lanes a cycle; lanes
  // 2m and 2m + 1 are in different banks of each stream
  logic fill_held_q;
  logic [1:0] capture_source_q;
  logic capture_half_q;
  logic [PAIR_W-1:0] capture_pair_q;
  logic [3:0] capture_block_q;
  logic capture_last_q;
  logic [CHUNK_W-1:0] half_band_q[2];
  logic [3:0] half_block_q[2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_busy_q <= 1'b0;
      fill_source_q <= '0;
      fill_band_q <= '0;
      fill_block_q <= '0;
      fill_pair_q <= '0;
      fill_half_q <= 1'b0;
      fill_held_q <= 1'b0;
      capture_q <= 1'b0;
      capture_last_q <= 1'b0;
    end else if (frame_drop && !closed_q) begin
      fill_busy_q <= 1'b0;
      fill_half_q <= 1'b0;
      capture_q <= 1'b0;
      capture_last_q <= 1'b0;
    end else begin
      capture_q <= fill_busy_q;
      capture_last_q <= fill_busy_q && fill_pair_q == PAIR_W'(PAIRS - 1);
      if (fill_start) begin
        fill_busy_q   <= 1'b1;
        fill_source_q <= fill_pick;
        fill_band_q   <= source_q[fill_pick].band;
        fill_block_q  <= source_q[fill_pick].block;
        fill_held_q   <= fill_pick == 2'(HELD);
        fill_pair_q   <= '0;
      end else if (fill_busy_q) begin
        if (fill_pair_q == PAIR_W'(PAIRS - 1)) begin
          fill_busy_q <= 1'b0;
          fill_half_q <= !fill_half_q;
        end else begin
          fill_pair_q <= fill_pair_q + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fill_busy_q) begin
      capture_source_q <= fill_source_q;
      capture_half_q   <= fill_half_q;
      capture_pair_q   <= fill_pair_q;
      capture_block_q  <= fill_block_q;
    end
    if (fill_start) begin
      half_band_q[fill_half_q]  <= source_q[fill_pick].band;
      half_block_q[fill_half_q] <= source_q[fill_pick].block;
    end
  end

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      logic [LANE_INDEX_W-1:0] lane;
      lane = {fill_pair_q, 1'b0} | LANE_INDEX_W'(b[0] ^ fill_block_q[0]);
      read_enable[0][b] = fill_busy_q && fill_source_q != 2'd1;
      read_enable[1][b] = fill_busy_q && fill_source_q != 2'd0;
      read_addr[b] = ADDR_W'(lane) * ADDR_W'(6) + ADDR_W'(fill_block_q[3:1]);
      if (fill_held_q) begin
        read_addr[b] = read_addr[b] + ADDR_W'(3);
      end else if (fill_band_q[0]) begin
        read_addr[b] = read_addr[b] + ADDR_W'(SLOT_WORDS);
      end
    end
  end

  // capture into the transposer; a held-band lane before the second stream's
  // start comes from the first stream, one after it from the second, and the
  // start lane itself is split at the start group
  logic [WORD_W-1:0] half_q[2][CHUNK_LANES];
  logic [WORD_W-1:0] captured[2];
  logic [WORD_LLRS-1:0] from_second[2];

  always_comb begin
    for (int r = 0; r < 2; r++) begin
      logic [LANE_INDEX_W-1:0] lane;
      logic bank;
      lane = {capture_pair_q, 1'(r)};
      bank = 1'(r) ^ capture_block_q[0];
      for (int e = 0; e < WORD_LLRS; e++) begin
        from_second[r][e] = lane > frame_q.held_lane || (lane == frame_q.held_lane
            && GROUP_W'(capture_block_q) * GROUP_W'(WORD_LLRS) + GROUP_W'(e) >= frame_q.held_group);
        if (capture_source_q == 2'(HELD)) begin
          captured[r][LLR_W*e+:LLR_W] = from_second[r][e] ? read_data[1][bank][LLR_W*e+:LLR_W]
              : read_data[0][bank][LLR_W*e+:LLR_W];
        end else begin
          captured[r][LLR_W*e+:LLR_W] = read_data[capture_source_q[0]][bank][LLR_W*e+:LLR_W];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (capture_q) begin
      half_q[capture_half_q][{capture_pair_q, 1'b0}] <= captured[0];
      half_q[capture_half_q][{capture_pair_q, 1'b1}] <= captured[1];
    end
  end

  // emit: chunk (band, 12k + w) is column w of the block, one chunk a cycle
  logic emit_half_q;
  logic [3:0] emit_index_q;
  logic [3:0] emit_last;
  logic [GROUP_W-1:0] emit_group;

  assign emit_group = GROUP_W'(half_block_q[emit_half_q]) * GROUP_W'(WORD_LLRS) + GROUP_W'(emit_index_q);
  assign emit_last = (half_block_q[emit_half_q] == frame_q.last_block)
      ? 4'(frame_q.parity_groups - GROUP_W'(frame_q.last_block) * GROUP_W'(WORD_LLRS) - 1'b1)
      : 4'(WORD_LLRS - 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      half_full_q  <= '0;
      emit_half_q  <= 1'b0;
      emit_index_q <= '0;
    end else if (frame_drop && !closed_q) begin
      half_full_q  <= '0;
      emit_half_q  <= 1'b0;
      emit_index_q <= '0;
    end else begin
      if (chunk_grant && chunk_valid) begin
        if (emit_index_q == emit_last) begin
          half_full_q[emit_half_q] <= 1'b0;
          emit_half_q <= !emit_half_q;
          emit_index_q <= '0;
        end else begin
          emit_index_q <= emit_index_q + 1'b1;
        end
      end
      if (capture_last_q) begin
        half_full_q[capture_half_q] <= 1'b1;
      end
    end
  end

  assign chunk_valid = half_full_q[emit_half_q];

  always_comb begin
    chunk = '0;
    chunk.kind = CHUNK_DATA;
    chunk.subslot = frame_q.subslot;
    chunk.group = frame_q.k_groups + emit_group;
    chunk.chunk = half_band_q[emit_half_q];
    for (int l = 0; l < CHUNK_LANES; l++) begin
      chunk.data[LLR_W*l+:LLR_W] = half_q[emit_half_q][l][LLR_W*emit_index_q+:LLR_W];
    end
  end

  // a closed frame drains until its last chunk has left; the next frame's
  // parity waits for that, and the closed frame's end marker too
  logic busy;

  assign draining = closed_q;
  assign drain_behind = behind_q;
  assign busy = source_q[0].active || source_q[1].active || source_q[HELD].active
      || held_pending_q || fill_busy_q || capture_q || capture_last_q || half_full_q != '0
      || store_idle != '1;

  assign drain_end = closed_q && !frame_closed && !busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      closed_q <= 1'b0;
    end else if (frame_closed) begin
      closed_q <= 1'b1;
    end else if (!busy) begin
      closed_q <= 1'b0;
    end
  end

endmodule
