module mgz_bitdi_merge
  import mgz_pkg::*;
  import mgz_bitdi_pkg::*;
#(
    parameter  int unsigned STORE_ENTRIES = 48,
    localparam int unsigned STORE_W       = $clog2(STORE_ENTRIES)
) (
    input logic clk,
    input logic rst_n,
    input logic frame_abort,
    input logic piece_valid,
    input piece_t piece,
    output logic hold,
    input logic [SUBSLOT_W-1:0] closing_subslot,
    output logic holds_closing,
    output logic chunk_valid,
    output mgz_chunk_t chunk,
    input logic chunk_grant
);

  localparam int unsigned OFFSET_W = PIECE_OFFSET_W;
  localparam int unsigned CHUNK_BITS = CHUNK_LANES * LLR_W;

  // boundary store: pieces of a chunk that a run boundary split wait here,
  // matched by their chunk address, until the chunk is whole
  logic [STORE_ENTRIES-1:0] store_valid_q;
  logic [SUBSLOT_W-1:0] store_subslot_q[STORE_ENTRIES];
  logic [GROUP_W-1:0] store_group_q[STORE_ENTRIES];
  logic [CHUNK_W-1:0] store_chunk_q[STORE_ENTRIES];
  logic [CHUNK_LANES-1:0] store_mask_q[STORE_ENTRIES];

  // The merge runs in three stages. The match compares the piece with every
  // tag, the lookup picks the matched entry (or a free one) and reads its
  // data, and the update merges the piece and writes the store or the output.
  // The entry travels one-hot with its index, and the update reads the
  // entry's lane mask from the tag flops itself, so no mask is forwarded.
  piece_t merge_q;
  logic merge_valid_q;
  logic merge_hold;
  piece_t lookup_q;
  logic lookup_valid_q;
  logic [STORE_ENTRIES-1:0] lookup_match_q;
  logic [STORE_W-1:0] lookup_match_index_q;
  logic lookup_matched_q;
  logic lookup_hold;
  // the piece's lane range reaches the update as a mask
  /* verilator lint_off UNUSEDSIGNAL */
  piece_t update_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic update_valid_q;
  logic update_hit_q;
  logic [STORE_ENTRIES-1:0] update_entry_q;
  logic [STORE_W-1:0] update_index_q;
  logic [CHUNK_LANES-1:0] update_mask_q;
  logic update_whole_q;
  logic update_move;
  logic update_hold;
  logic update_alloc;
  logic store_write;

  // An entry that the update allocates in this cycle counts as matched and
  // as taken, so a later piece of the same chunk is sent to it. A match seen
  // in one cycle still holds in the next: no piece frees the entry of a chunk
  // that another piece in flight still belongs to.
  assign update_alloc = update_valid_q && !update_hit_q && !update_whole_q;

  // match
  logic match_update;
  logic [STORE_ENTRIES-1:0] match_entry;

  assign match_update = update_q.subslot == merge_q.subslot
      && update_q.place.group == merge_q.place.group && update_q.place.chunk == merge_q.place.chunk;

  always_comb begin
    for (int s = 0; s < STORE_ENTRIES; s++) begin
      match_entry[s] = store_valid_q[s] && store_subslot_q[s] == merge_q.subslot
          && store_group_q[s] == merge_q.place.group && store_chunk_q[s] == merge_q.place.chunk;
    end
    if (update_alloc && match_update) begin
      match_entry = match_entry | update_entry_q;
    end
  end

  // lookup
  logic [CHUNK_LANES-1:0] piece_mask;
  logic piece_whole;
  logic same_as_update;
  logic hit_update;
  logic [STORE_ENTRIES-1:0] hit_entry;
  logic [STORE_W-1:0] hit_index;
  logic hit;
  logic [STORE_ENTRIES-1:0] free_entry;
  // the free flag is read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic free_found;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [STORE_ENTRIES-1:0] lookup_entry;
  logic [STORE_W-1:0] lookup_index;

  // the piece ahead, now in the update, may have allocated the entry of this
  // piece's chunk after the match
  assign same_as_update = update_q.subslot == lookup_q.subslot
      && update_q.place.group == lookup_q.place.group && update_q.place.chunk == lookup_q.place.chunk;
  assign hit_update = update_alloc && same_as_update;

  always_comb begin
    for (int e = 0; e < CHUNK_LANES; e++) begin
      piece_mask[e] = OFFSET_W'(e) >= lookup_q.first && OFFSET_W'(e) <= lookup_q.place.offset;
    end
    piece_whole = &piece_mask;
    hit = lookup_matched_q || hit_update;
    hit_entry = hit_update ? update_entry_q : lookup_match_q;
    hit_index = hit_update ? update_index_q : lookup_match_index_q;
  end

  // Free entries are searched a cycle ahead, from registers, among the
  // entries that no valid bit holds and the update does not write. An entry
  // that a chunk completes is therefore reused a cycle later. The lookup takes
  // the lowest found, or the second lowest where the update allocates the
  // lowest.
  logic [STORE_ENTRIES-1:0] free_first_q;
  logic [STORE_ENTRIES-1:0] free_second_q;
  logic [STORE_W-1:0] free_first_index_q;
  logic [STORE_W-1:0] free_second_index_q;
  logic [STORE_ENTRIES-1:0] held_next;
  logic [STORE_ENTRIES-1:0] free_first_next;
  logic [STORE_ENTRIES-1:0] free_second_next;
  logic free_skip;

  always_comb begin
    held_next = store_valid_q | (store_write ? update_entry_q : '0);
    free_first_next = lowest(~held_next);
    free_second_next = lowest(~held_next & ~free_first_next);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_first_q <= '0;
      free_second_q <= '0;
      free_first_index_q <= '0;
      free_second_index_q <= '0;
    end else begin
      free_first_q <= free_first_next;
      free_second_q <= free_second_next;
      free_first_index_q <= index_of(free_first_next);
      free_second_index_q <= index_of(free_second_next);
    end
  end

  always_comb begin
    free_skip = update_alloc && (update_entry_q & free_first_q) != '0;
    free_entry = free_skip ? free_second_q : free_first_q;
    free_found = free_entry != '0;
    lookup_entry = hit ? hit_entry : free_entry;
    if (hit) begin
      lookup_index = hit_index;
    end else if (free_skip) begin
      lookup_index = free_second_index_q;
    end else begin
      lookup_index = free_first_index_q;
    end
  end

  // update
  logic [CHUNK_LANES-1:0] stored_mask;
  logic [CHUNK_LANES-1:0] merged_mask;
  logic [CHUNK_BITS-1:0] merged_data;
  logic [CHUNK_BITS-1:0] store_word;
  logic merged_full;

  always_comb begin
    stored_mask = '0;
    for (int s = 0; s < STORE_ENTRIES; s++) begin
      if (update_entry_q[s]) begin
        stored_mask = stored_mask | store_mask_q[s];
      end
    end
    merged_mask = update_mask_q | (update_hit_q ? stored_mask : '0);
    merged_data = update_hit_q ? store_word : '0;
    for (int e = 0; e < CHUNK_LANES; e++) begin
      if (update_mask_q[e]) begin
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
  // full, whole or not; a piece that needs an entry always finds a free one,
  // which the store's sizing gives and the checker asserts
  assign out_full = out_count_q == OUT_COUNT_W'(OUT_ENTRIES);
  assign update_hold = update_valid_q && out_full;
  assign update_move = update_valid_q && !update_hold;
  assign lookup_hold = lookup_valid_q && update_hold;
  assign merge_hold = merge_valid_q && lookup_hold;
  assign out_push = update_move && merged_full;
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

  // A moving update writes its chunk into the first empty word whether it is
  // whole or not, and only the count waits for the chunk-full check, which
  // keeps that check off the enables of both words.
  always_ff @(posedge clk) begin
    if (out_pop && out_count_q == OUT_COUNT_W'(OUT_ENTRIES)) begin
      out_head_q <= out_tail_q;
    end else if (update_move && (out_pop || out_count_q == '0)) begin
      out_head_q <= out_new;
    end
    if (update_move && !out_pop && out_count_q == OUT_COUNT_W'(1)) begin
      out_tail_q <= out_new;
    end
  end

  assign chunk_valid = out_count_q != '0;
  assign chunk = out_head_q;

  // stage and store control
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      merge_valid_q  <= 1'b0;
      lookup_valid_q <= 1'b0;
      update_valid_q <= 1'b0;
      store_valid_q  <= '0;
    end else if (frame_abort) begin
      merge_valid_q  <= 1'b0;
      lookup_valid_q <= 1'b0;
      update_valid_q <= 1'b0;
      store_valid_q  <= '0;
    end else begin
      if (!merge_hold) begin
        merge_valid_q <= piece_valid;
      end
      if (!lookup_hold) begin
        lookup_valid_q <= merge_valid_q && !merge_hold;
      end
      if (!update_hold) begin
        update_valid_q <= lookup_valid_q && !lookup_hold;
      end
      for (int s = 0; s < STORE_ENTRIES; s++) begin
        if (update_move && update_entry_q[s]) begin
          if (merged_full && update_hit_q) begin
            store_valid_q[s] <= 1'b0;
          end else if (!merged_full) begin
            store_valid_q[s] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!merge_hold && piece_valid) begin
      merge_q <= piece;
    end
    if (merge_valid_q && !merge_hold) begin
      lookup_q <= merge_q;
      lookup_match_q <= match_entry;
      lookup_match_index_q <= index_of(match_entry);
      lookup_matched_q <= match_entry != '0;
    end
    if (lookup_valid_q && !lookup_hold) begin
      update_q <= lookup_q;
      update_hit_q <= hit;
      update_mask_q <= piece_mask;
      update_whole_q <= piece_whole;
      update_entry_q <= lookup_entry;
      update_index_q <= lookup_index;
    end
    // the tags of a completed chunk's entry are written too, which is
    // harmless because its valid bit clears, and keeps the chunk-full check
    // off the enables of every tag
    for (int s = 0; s < STORE_ENTRIES; s++) begin
      if (update_move && update_entry_q[s]) begin
        store_subslot_q[s] <= update_q.subslot;
        store_group_q[s] <= update_q.place.group;
        store_chunk_q[s] <= update_q.place.chunk;
        store_mask_q[s] <= merged_mask;
      end
    end
  end

  // entry data in RAM: the lookup reads the entry that its piece goes to, and
  // the update writes the merged entry back. On a read of the entry written
  // in the same cycle the update takes the word it wrote from its own
  // register, which is also the word the RAM returns.
  //
  // The write enable leaves out the chunk-full check, like the tag enables:
  // a completed chunk's word is written too, into an entry whose valid bit
  // clears and whose next owner never reads it.
  logic store_read;
  logic [CHUNK_BITS-1:0] store_read_data;
  logic forward_q;
  logic [CHUNK_BITS-1:0] forward_data_q;

  assign store_read  = lookup_valid_q && !lookup_hold;
  assign store_write = update_move && (update_hit_q || !update_whole_q);
  assign store_word  = forward_q ? forward_data_q : store_read_data;

  // the update keeps its word while it waits for the output buffer, and
  // takes an entry written in its read cycle from the forward register
  mgz_ram_1r1w #(
      .DEPTH            (STORE_ENTRIES),
      .WIDTH            (CHUNK_BITS),
      .HOLD             (1'b1),
      .READ_DURING_WRITE(mgz_ram_pkg::RDW_UNDEFINED)
  ) u_store (
      .clk    (clk),
      .wr_en  (store_write),
      .wr_addr(update_index_q),
      .wr_data(merged_data),
      .rd_en  (store_read),
      .rd_addr(hit_index),
      .rd_data(store_read_data)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      forward_q <= 1'b0;
    end else if (store_read) begin
      forward_q <= store_write && (update_entry_q & hit_entry) != '0;
    end
  end

  always_ff @(posedge clk) begin
    if (store_read) begin
      forward_data_q <= merged_data;
    end
  end

  assign hold = merge_hold;

  // whether a piece or chunk of the lane's closing frame is still here, a
  // cycle late, which the frame's end marker waits for
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      holds_closing <= 1'b0;
    end else begin
      holds_closing <= (merge_valid_q && merge_q.subslot == closing_subslot)
          || (lookup_valid_q && lookup_q.subslot == closing_subslot)
          || (update_valid_q && update_q.subslot == closing_subslot)
          || (out_count_q != '0 && out_head_q.subslot == closing_subslot)
          || (out_count_q == OUT_COUNT_W'(OUT_ENTRIES) && out_tail_q.subslot == closing_subslot);
      for (int s = 0; s < STORE_ENTRIES; s++) begin
        if (store_valid_q[s] && store_subslot_q[s] == closing_subslot) begin
          holds_closing <= 1'b1;
        end
      end
    end
  end

  function automatic logic [STORE_ENTRIES-1:0] lowest(logic [STORE_ENTRIES-1:0] entries);
    logic [STORE_ENTRIES-1:0] at_or_below;
    at_or_below = entries;
    for (int span = 1; span < STORE_ENTRIES; span = span * 2) begin
      at_or_below = at_or_below | (at_or_below << span);
    end
    return entries & ~(at_or_below << 1);
  endfunction

  function automatic logic [STORE_W-1:0] index_of(logic [STORE_ENTRIES-1:0] entry);
    logic [STORE_W-1:0] index;
    index = '0;
    for (int s = 0; s < STORE_ENTRIES; s++) begin
      if (entry[s]) begin
        index = index | STORE_W'(s);
      end
    end
    return index;
  endfunction

endmodule
