module mgz_bitdi_merge_chk
  import mgz_pkg::*;
#(
    parameter  int unsigned STORE_ENTRIES = 48,
    localparam int unsigned STORE_W       = $clog2(STORE_ENTRIES)
) (
    input logic clk,
    input logic rst_n,
    input logic frame_abort,
    input logic piece_valid,
    input logic hold,
    input logic [STORE_ENTRIES-1:0] store_valid,
    input logic [SUBSLOT_W-1:0] store_subslot[STORE_ENTRIES],
    input logic [GROUP_W-1:0] store_group[STORE_ENTRIES],
    input logic [CHUNK_W-1:0] store_chunk[STORE_ENTRIES],
    input logic merge_valid,
    input logic [STORE_ENTRIES-1:0] match_entry,
    input logic lookup_valid,
    input logic [SUBSLOT_W-1:0] lookup_subslot,
    input logic [GROUP_W-1:0] lookup_group,
    input logic [CHUNK_W-1:0] lookup_chunk,
    input logic [STORE_ENTRIES-1:0] hit_entry,
    input logic lookup_hit,
    input logic lookup_whole,
    input logic [STORE_ENTRIES-1:0] free_entry,
    input logic update_valid,
    input logic update_hit,
    input logic update_whole,
    input logic update_alloc,
    input logic same_as_update,
    input logic [STORE_ENTRIES-1:0] update_entry,
    input logic [STORE_W-1:0] update_index,
    input logic [CHUNK_LANES-1:0] update_mask,
    input logic [CHUNK_LANES-1:0] stored_mask,
    input logic chunk_valid,
    input mgz_chunk_t chunk,
    input logic chunk_grant
);

  // piece handshake
  assert property (@(posedge clk) disable iff (!rst_n) hold |-> !piece_valid)
  else $error("boundary store piece offered while the match stage holds");

  // a piece matches at most one entry
  assert property (@(posedge clk) disable iff (!rst_n) merge_valid |-> $onehot0(match_entry))
  else $error("boundary store piece matches more than one entry");

  assert property (@(posedge clk) disable iff (!rst_n) lookup_valid |-> $onehot0(hit_entry))
  else $error("boundary store lookup picks more than one entry");

  // the match taken a cycle early is still exact in the lookup: every entry
  // it names holds the piece's chunk, and no entry of that chunk is missed
  logic [STORE_ENTRIES-1:0] lookup_tagged;
  logic [STORE_ENTRIES-1:0] lookup_allocated;

  always_comb begin
    for (int s = 0; s < STORE_ENTRIES; s++) begin
      lookup_tagged[s] = store_valid[s] && store_subslot[s] == lookup_subslot
          && store_group[s] == lookup_group && store_chunk[s] == lookup_chunk;
    end
    lookup_allocated = (update_alloc && same_as_update) ? update_entry : '0;
  end

  assert property (@(posedge clk) disable iff (!rst_n)
    lookup_valid |-> hit_entry == (lookup_tagged | lookup_allocated))
  else $error("boundary store lookup entry differs from the tags");

  // the free entry searched a cycle ahead is still free
  assert property (@(posedge clk) disable iff (!rst_n)
    lookup_valid && !lookup_hit && !lookup_whole |->
        (free_entry & (store_valid | (update_alloc ? update_entry : '0))) == '0)
  else $error("boundary store allocates an entry that is taken");

  // the update names exactly one entry, and the RAM index is that entry
  assert property (@(posedge clk) disable iff (!rst_n)
    update_valid && (update_hit || !update_whole) |-> $onehot(
      update_entry
  ))
  else $error("boundary store update without exactly one entry");

  assert property (@(posedge clk) disable iff (!rst_n)
    update_valid && update_entry != '0 |-> update_entry[update_index])
  else $error("boundary store entry and RAM index disagree");

  // every lane of a chunk arrives once
  assert property (@(posedge clk) disable iff (!rst_n)
    update_valid && update_hit |-> (update_mask & stored_mask) == '0)
  else $error("boundary store piece overlaps the lanes already stored");

  // output buffer handshake
  assert property (@(posedge clk) disable iff (!rst_n)
    chunk_valid && !chunk_grant && !frame_abort |=> chunk_valid && $stable(
      chunk
  ))
  else $error("boundary store chunk changed or dropped before its grant");

endmodule

bind mgz_bitdi_merge mgz_bitdi_merge_chk #(
    .STORE_ENTRIES(STORE_ENTRIES)
) u_merge_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .frame_abort   (frame_abort),
    .piece_valid   (piece_valid),
    .hold          (hold),
    .store_valid   (store_valid_q),
    .store_subslot (store_subslot_q),
    .store_group   (store_group_q),
    .store_chunk   (store_chunk_q),
    .merge_valid   (merge_valid_q),
    .match_entry   (match_entry),
    .lookup_valid  (lookup_valid_q),
    .lookup_subslot(lookup_q.subslot),
    .lookup_group  (lookup_q.place.group),
    .lookup_chunk  (lookup_q.place.chunk),
    .hit_entry     (hit_entry),
    .lookup_hit    (hit),
    .lookup_whole  (piece_whole),
    .free_entry    (free_entry),
    .update_valid  (update_valid_q),
    .update_hit    (update_hit_q),
    .update_whole  (update_whole_q),
    .update_alloc  (update_alloc),
    .same_as_update(same_as_update),
    .update_entry  (update_entry_q),
    .update_index  (update_index_q),
    .update_mask   (update_mask_q),
    .stored_mask   (stored_mask),
    .chunk_valid   (chunk_valid),
    .chunk         (chunk),
    .chunk_grant   (chunk_grant)
);
