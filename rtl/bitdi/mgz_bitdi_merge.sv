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

  piece_t merge_q;
  logic merge_valid_q;
  logic merge_hold;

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
  logic [CHUNK_LANES-1:0] update_stored_q;
  logic store_write;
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
  // the free flag is read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic free_found;
  /* verilator lint_on UNUSEDSIGNAL */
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
    merged_mask = update_mask | (update_hit_q ? update_stored_q : '0);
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
  // full, whole or not; a piece that needs an entry always finds a free one,
  // which the store's sizing gives and the checker asserts
  assign out_full = out_count_q == OUT_COUNT_W'(OUT_ENTRIES);
  assign update_hold = update_valid_q && out_full;
  assign merge_hold = merge_valid_q && update_hold;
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
        merge_valid_q <= piece_valid;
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
    if (!merge_hold && piece_valid) begin
      merge_q <= piece;
    end
    if (merge_valid_q && !merge_hold) begin
      update_q <= merge_q;
      update_hit_q <= hit;
      update_whole_q <= piece_whole;
      update_index_q <= hit ? hit_index : free_index;
      update_stored_q <= (store_write && update_index_q == hit_index) ? merged_mask
          : store_mask_q[hit_index];
    end
    // the tags of a completed chunk's entry are written too, which is
    // harmless because its valid bit clears, and keeps the chunk-full check
    // off the enables of every tag
    for (int s = 0; s < STORE_ENTRIES; s++) begin
      if (update_valid_q && !update_hold && STORE_W'(s) == update_index_q) begin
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
  logic store_read;
  logic [STORE_W-1:0] store_read_index;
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


  assign hold = merge_hold;

  // whether a piece or chunk of the lane's closing frame is still here, a
  // cycle late, which the frame's end marker waits for
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      holds_closing <= 1'b0;
    end else begin
      holds_closing <= (merge_valid_q && merge_q.subslot == closing_subslot)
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

endmodule
