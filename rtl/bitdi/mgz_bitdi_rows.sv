module mgz_bitdi_rows
  import mgz_pkg::*;
  import mgz_bitdi_pkg::*;
#(
    parameter  int unsigned WAYS         = 12,
    localparam int unsigned WORD_LLRS    = 12,
    localparam int unsigned WORD_W       = WORD_LLRS * LLR_W,
    localparam int unsigned DEPTH        = 288,
    localparam int unsigned ADDR_W       = $clog2(DEPTH),
    localparam int unsigned LANE_INDEX_W = $clog2(CHUNK_LANES),
    localparam int unsigned POSITION_W   = 13,
    localparam int unsigned WAIT_DEPTH   = 16,
    localparam int unsigned WAIT_LIMIT   = 12
) (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic in_valid,
    input row_place_t in_place,
    input logic [WAYS*LLR_W-1:0] in_llrs,
    input logic [LANE_INDEX_W-1:0] in_lane,
    input logic [CHUNK_W-1:0] in_band,
    input logic in_held,
    input logic flush,
    input logic drop,
    input logic behind,
    output logic wait_full,
    output logic idle,
    output logic [POSITION_W-1:0] written,
    input logic [1:0] rd_en,
    input logic [1:0][ADDR_W-1:0] rd_addr,
    output logic [1:0][WORD_W-1:0] rd_data
);

  localparam int unsigned SLOT_WORDS = CHUNK_LANES * 6;
  localparam int unsigned WINDOW = 2 * WORD_LLRS;

  // word being filled, with the place it goes to
  typedef struct packed {
    logic valid;
    logic [LANE_INDEX_W-1:0] lane;
    logic [CHUNK_W-1:0] band;
    logic [3:0] word;
    logic held;
  } stage_t;

  // a completed word on its way to a bank
  typedef struct packed {
    logic valid;
    logic defer;
    logic [LANE_INDEX_W-1:0] lane;
    logic [CHUNK_W-1:0] band;
    logic [3:0] word;
    logic held;
  } write_t;

  // a word waiting for the previous frame's reader, without its valid bit
  typedef struct packed {
    logic [LANE_INDEX_W-1:0] lane;
    logic [CHUNK_W-1:0] band;
    logic [3:0] word;
    logic held;
    logic [WORD_W-1:0] data;
  } waiting_t;

  stage_t stage_q;
  logic [WORD_W-1:0] stage_data_q;
  write_t write_q[2];
  logic [WORD_W-1:0] write_data_q[2];

  // beat placement, worked out a stage earlier by the writer, so that only
  // the llr shift remains ahead of the staging and completed words
  logic [3:0] offset;
  logic [3:0] word;
  logic lane_end;
  logic [BPC_W-1:0] part_a;
  logic [4:0] fill_end;
  logic complete_first;
  logic complete_second;
  logic [WINDOW*LLR_W-1:0] window;
  logic [WORD_W-1:0] part_b;

  assign offset = in_place.offset;
  assign word = in_place.word;
  assign lane_end = in_place.lane_end;
  assign part_a = in_place.take;
  assign fill_end = in_place.fill_end;
  assign complete_first = fill_end >= 5'(WORD_LLRS) || lane_end;
  assign complete_second = lane_end && fill_end > 5'(WORD_LLRS);

  always_comb begin
    for (int e = 0; e < WINDOW; e++) begin
      if (5'(e) >= 5'(offset) && 5'(e) < fill_end) begin
        window[LLR_W*e+:LLR_W] = llr_at(in_llrs, 6'(e) - 6'(offset));
      end else if (e < WORD_LLRS) begin
        window[LLR_W*e+:LLR_W] = stage_data_q[LLR_W*e+:LLR_W];
      end else begin
        window[LLR_W*e+:LLR_W] = '0;
      end
    end
    for (int e = 0; e < WORD_LLRS; e++) begin
      part_b[LLR_W*e+:LLR_W] = llr_at(in_llrs, 6'(e) + 6'(part_a));
    end
  end

  // staging word and completed words
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_q <= '0;
      write_q[0] <= '0;
      write_q[1] <= '0;
    end else begin
      write_q[0].valid <= 1'b0;
      write_q[1].valid <= 1'b0;
      if (clear) begin
        // the next frame's start can meet the close's flush, which still goes
        stage_q <= '0;
        if (flush && stage_q.valid) begin
          write_q[0].valid <= 1'b1;
          write_q[0].defer <= 1'b0;
          write_q[0].lane  <= stage_q.lane;
          write_q[0].band  <= stage_q.band;
          write_q[0].word  <= stage_q.word;
          write_q[0].held  <= stage_q.held;
        end
      end else if (in_valid) begin
        if (complete_first) begin
          write_q[0].valid <= 1'b1;
          write_q[0].defer <= behind;
          write_q[0].lane  <= in_lane;
          write_q[0].band  <= in_band;
          write_q[0].word  <= word;
          write_q[0].held  <= in_held;
        end
        if (complete_second) begin
          write_q[1].valid <= 1'b1;
          write_q[1].defer <= behind;
          write_q[1].lane  <= in_lane;
          write_q[1].band  <= in_band;
          write_q[1].word  <= word + 1'b1;
          write_q[1].held  <= in_held;
        end
        if (lane_end) begin
          stage_q.valid <= in_place.spill;
          stage_q.word  <= '0;
          stage_q.held  <= in_held;
          if (in_lane == LANE_INDEX_W'(CHUNK_LANES - 1)) begin
            stage_q.lane <= '0;
            stage_q.band <= in_band + 1'b1;
          end else begin
            stage_q.lane <= in_lane + 1'b1;
            stage_q.band <= in_band;
          end
        end else begin
          stage_q.valid <= fill_end != 5'(WORD_LLRS);
          stage_q.lane  <= in_lane;
          stage_q.band  <= in_band;
          stage_q.held  <= in_held;
          stage_q.word  <= (fill_end >= 5'(WORD_LLRS)) ? word + 1'b1 : word;
        end
      end else if (flush && stage_q.valid) begin
        // a stream that stops inside a word writes its part of it
        stage_q.valid <= 1'b0;
        write_q[0].valid <= 1'b1;
        write_q[0].defer <= 1'b0;
        write_q[0].lane <= stage_q.lane;
        write_q[0].band <= stage_q.band;
        write_q[0].word <= stage_q.word;
        write_q[0].held <= stage_q.held;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      write_data_q[0] <= window[0+:WORD_W];
      write_data_q[1] <= window[WORD_W+:WORD_W];
      if (lane_end) begin
        stage_data_q <= part_b;
      end else if (fill_end >= 5'(WORD_LLRS)) begin
        stage_data_q <= window[WORD_W+:WORD_W];
      end else begin
        stage_data_q <= window[0+:WORD_W];
      end
    end else if (flush) begin
      write_data_q[0] <= stage_data_q;
    end
  end

  // A word of the lane's next frame that completes while the previous frame's
  // reader still drains waits here, and so does every word behind it, so
  // words land in order. Only column-row streams defer, one word a cycle.
  // The deferred words are the tail of the queue; the words ahead of them,
  // which belong to the draining frame, keep landing.
  localparam int unsigned WAIT_COUNT_W = $clog2(WAIT_DEPTH + 1);
  localparam int unsigned WAIT_INDEX_W = $clog2(WAIT_DEPTH);

  logic wait_push;
  logic wait_pop;
  logic wait_empty;
  logic [WAIT_COUNT_W-1:0] wait_count_q;
  logic [WAIT_COUNT_W-1:0] wait_deferred_q;
  logic [WAIT_INDEX_W-1:0] wait_write_q;
  logic [WAIT_INDEX_W-1:0] wait_read_q;
  logic [WAIT_INDEX_W-1:0] wait_read_next;
  logic wait_bypass_q;
  waiting_t wait_bypass_data_q;
  waiting_t wait_in;
  waiting_t wait_ram_data;
  waiting_t wait_head;
  logic defer_now;
  logic head_deferred;
  logic direct;

  assign defer_now = write_q[0].defer && behind;
  assign wait_empty = wait_count_q == '0;
  assign head_deferred = behind && wait_count_q == wait_deferred_q;
  assign wait_push = write_q[0].valid && (defer_now || !wait_empty) && !drop;
  assign wait_pop = !wait_empty && !head_deferred;
  assign wait_read_next = wait_pop ? wait_read_q + 1'b1 : wait_read_q;
  assign direct = wait_empty && !defer_now;
  assign wait_full = wait_count_q >= WAIT_COUNT_W'(WAIT_LIMIT);

  always_comb begin
    wait_in.lane = write_q[0].lane;
    wait_in.band = write_q[0].band;
    wait_in.word = write_q[0].word;
    wait_in.held = write_q[0].held;
    wait_in.data = write_data_q[0];
  end

  // a drop discards the dropped frame's words: the deferred tail while the
  // lane drains, else every waiting word
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_count_q <= '0;
      wait_deferred_q <= '0;
      wait_write_q <= '0;
      wait_read_q <= '0;
      wait_bypass_q <= 1'b0;
    end else if (drop && !behind) begin
      wait_count_q <= '0;
      wait_deferred_q <= '0;
      wait_write_q <= '0;
      wait_read_q <= '0;
      wait_bypass_q <= 1'b0;
    end else if (drop) begin
      wait_count_q <= wait_count_q - wait_deferred_q - WAIT_COUNT_W'(wait_pop);
      wait_deferred_q <= '0;
      wait_write_q <= wait_write_q - WAIT_INDEX_W'(wait_deferred_q);
      wait_read_q <= wait_read_next;
      wait_bypass_q <= 1'b0;
    end else begin
      if (wait_push) begin
        wait_write_q <= wait_write_q + 1'b1;
      end
      wait_read_q <= wait_read_next;
      if (wait_push != wait_pop) begin
        wait_count_q <= wait_push ? wait_count_q + 1'b1 : wait_count_q - 1'b1;
      end
      if (!behind) begin
        wait_deferred_q <= '0;
      end else if (wait_push && defer_now) begin
        wait_deferred_q <= wait_deferred_q + 1'b1;
      end
      wait_bypass_q <= wait_push && wait_write_q == wait_read_next;
    end
  end

  always_ff @(posedge clk) begin
    if (wait_push) begin
      wait_bypass_data_q <= wait_in;
    end
  end

  // a pop of the word pushed in the same cycle takes the bypass register
  mgz_ram_1r1w #(
      .DEPTH            (WAIT_DEPTH),
      .WIDTH            ($bits(waiting_t)),
      .READ_DURING_WRITE(mgz_ram_pkg::RDW_UNDEFINED)
  ) u_wait (
      .clk    (clk),
      .wr_en  (wait_push),
      .wr_addr(wait_write_q),
      .wr_data(wait_in),
      .rd_en  (1'b1),
      .rd_addr(wait_read_next),
      .rd_data(wait_ram_data)
  );

  assign wait_head = wait_bypass_q ? wait_bypass_data_q : wait_ram_data;

  // words landing in the banks: the waiting head, or the completed words
  // when nothing waits
  write_t land[2];
  logic [WORD_W-1:0] land_data[2];

  // the addresses are formed before the selection, which keeps the queue's
  // select off the address adders
  logic [ADDR_W-1:0] land_addr[2];

  always_comb begin
    land[0] = write_q[0];
    land[1] = write_q[1];
    land_data[0] = write_data_q[0];
    land_data[1] = write_data_q[1];
    land_addr[0] =
        word_address(write_q[0].lane, write_q[0].band[0], write_q[0].word[3:1], write_q[0].held);
    land_addr[1] =
        word_address(write_q[1].lane, write_q[1].band[0], write_q[1].word[3:1], write_q[1].held);
    land[0].valid = write_q[0].valid && direct;
    land[1].valid = write_q[1].valid && direct;
    if (wait_pop) begin
      land[0].valid = 1'b1;
      land[0].lane = wait_head.lane;
      land[0].band = wait_head.band;
      land[0].word = wait_head.word;
      land[0].held = wait_head.held;
      land_data[0] = wait_head.data;
      land_addr[0] =
          word_address(wait_head.lane, wait_head.band[0], wait_head.word[3:1], wait_head.held);
    end
  end

  // word k of lane n goes to bank (n + k) mod 2, so two words completed by
  // one beat never meet in a bank
  logic [1:0] bank_write;
  logic [ADDR_W-1:0] bank_addr[2];
  logic [WORD_W-1:0] bank_data[2];

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      bank_write[b] = 1'b0;
      bank_addr[b]  = '0;
      bank_data[b]  = land_data[0];
      for (int w = 0; w < 2; w++) begin
        if (land[w].valid && (land[w].lane[0] ^ land[w].word[0]) == 1'(b)) begin
          bank_write[b] = 1'b1;
          bank_addr[b]  = land_addr[w];
          bank_data[b]  = land_data[w];
        end
      end
    end
  end

  for (genvar b = 0; b < 2; b++) begin : g_bank
    mgz_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(WORD_W)
    ) u_ram (
        .clk    (clk),
        .wr_en  (bank_write[b]),
        .wr_addr(bank_addr[b]),
        .wr_data(bank_data[b]),
        .rd_en  (rd_en[b]),
        .rd_addr(rd_addr[b]),
        .rd_data(rd_data[b])
    );
  end

  // position of the last word written, seen by the reader a cycle later; a
  // draining frame's last words can land after the next frame's start, and
  // its readers no longer need the position, so they are not counted
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written <= '0;
    end else if (clear) begin
      written <= '0;
    end else if (!behind && land[1].valid) begin
      written <= word_position(land[1].lane, land[1].band, land[1].word);
    end else if (!behind && land[0].valid) begin
      written <= word_position(land[0].lane, land[0].band, land[0].word);
    end
  end

  // deferred words belong to the next frame and do not keep the drain from
  // ending
  assign idle = !(write_q[0].valid && !defer_now) && !write_q[1].valid
      && (wait_empty || head_deferred);

  function automatic logic [LLR_W-1:0] llr_at(logic [WAYS*LLR_W-1:0] llrs, logic [5:0] index);
    logic [LLR_W-1:0] result;
    result = '0;
    for (int k = 0; k < WAYS; k++) begin
      if (index == 6'(k)) begin
        result = llrs[LLR_W*k+:LLR_W];
      end
    end
    return result;
  endfunction

  function automatic logic [ADDR_W-1:0] word_address(logic [LANE_INDEX_W-1:0] lane, logic odd_band,
                                                     logic [2:0] word_pair, logic held);
    logic [ADDR_W-1:0] base;
    base = ADDR_W'(lane) * ADDR_W'(6) + ADDR_W'(word_pair);
    if (held) begin
      return base + ADDR_W'(3);
    end
    return odd_band ? base + ADDR_W'(SLOT_WORDS) : base;
  endfunction

  function automatic logic [POSITION_W-1:0] word_position(
      logic [LANE_INDEX_W-1:0] lane, logic [CHUNK_W-1:0] band, logic [3:0] word_index);
    return POSITION_W'(band) * POSITION_W'(CHUNK_LANES * WORD_LLRS)
        + POSITION_W'(lane) * POSITION_W'(WORD_LLRS) + POSITION_W'(word_index);
  endfunction

endmodule
