module mgz_seq_scan
  import mgz_pkg::*;
#(
    parameter  int unsigned BUF_DEPTH = 8,
    parameter  int unsigned WINDOW    = 4,
    parameter  int unsigned LSEQ_W    = 3,
    localparam int unsigned BUF_W     = $clog2(BUF_DEPTH + 1),
    localparam int unsigned SLOT_W    = $clog2(BUF_DEPTH),
    localparam int unsigned RUN_W     = $clog2(BUF_DEPTH + 1)
) (
    input  logic [    BUF_W-1:0]             count,
    input  logic [BUF_DEPTH-1:0][LSEQ_W-1:0] entry_lseq,
    input  logic [BUF_DEPTH-1:0]             entry_repeat,
    input  logic [BUF_DEPTH-1:0]             entry_last_in_layer,
    input  logic                             layer_fetched,
    input  logic [   WINDOW-1:0]             slot_busy,
    output logic [BUF_DEPTH-1:0]             in_layer,
    output logic [    BUF_W-1:0]             layer_entries,
    output logic [   WINDOW-1:0]             candidate,
    output logic [   WINDOW-1:0]             eligible,
    output logic [   WINDOW-1:0][ RUN_W-1:0] run_len,
    output logic [   WINDOW-1:0]             run_whole,
    output logic                             pick_valid,
    output logic [   SLOT_W-1:0]             pick
);

  always_comb begin
    in_layer = '0;
    layer_entries = '0;
    for (int slot = 0; slot < BUF_DEPTH; slot++) begin
      in_layer[slot] = (BUF_W'(slot) < count) && (entry_lseq[slot] == entry_lseq[0]);
      layer_entries  = layer_entries + BUF_W'(in_layer[slot]);
    end
  end

  // a run (first occurrence and its repeats) may start only when all of it
  // sits in the window, so that it issues without a gap. Once the layer's
  // LAST_IN_LAYER entry has issued, every entry of the layer is in the
  // buffer, and a run at the end of the filled slots must not wait for a
  // descriptor that may never come (the last pass fetches nothing behind it).
  always_comb begin
    for (int slot = 0; slot < WINDOW; slot++) begin
      logic open;
      logic tail_lil;
      run_len[slot] = RUN_W'(1);
      run_whole[slot] = 1'b0;
      open = 1'b1;
      tail_lil = entry_last_in_layer[slot];
      for (int next = slot + 1; next < BUF_DEPTH; next++) begin
        if (open) begin
          if ((BUF_W'(next) < count) && entry_repeat[next]) begin
            run_len[slot] = run_len[slot] + 1'b1;
            tail_lil = entry_last_in_layer[next];
          end else begin
            open = 1'b0;
            run_whole[slot] = (BUF_W'(next) < count);
          end
        end
      end
      if (tail_lil || layer_fetched) begin
        run_whole[slot] = 1'b1;
      end
      candidate[slot] = in_layer[slot] && !entry_repeat[slot] && run_whole[slot];
      eligible[slot]  = candidate[slot] && !slot_busy[slot];
    end
  end

  // the oldest eligible entry goes
  always_comb begin
    pick_valid = 1'b0;
    pick = '0;
    for (int slot = WINDOW - 1; slot >= 0; slot--) begin
      if (eligible[slot]) begin
        pick_valid = 1'b1;
        pick = SLOT_W'(slot);
      end
    end
  end

endmodule
