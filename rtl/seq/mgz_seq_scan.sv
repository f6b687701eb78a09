module mgz_seq_scan
  import mgz_pkg::*;
#(
    parameter  int unsigned BUF_DEPTH = 8,
    parameter  int unsigned WINDOW    = 4,
    parameter  int unsigned LSEQ_W    = 3,
    localparam int unsigned BUF_W     = $clog2(BUF_DEPTH + 1),
    localparam int unsigned PICK_W    = $clog2(WINDOW),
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
    output logic [   PICK_W-1:0]             pick,
    output logic [   WINDOW-1:0]             pick_onehot,
    output logic [   WINDOW-1:0]             pick_onward
);

  logic [BUF_DEPTH-1:0] filled;
  logic [BUF_DEPTH-1:0] joins;

  always_comb begin
    in_layer = '0;
    layer_entries = '0;
    for (int slot = 0; slot < BUF_DEPTH; slot++) begin
      filled[slot]   = BUF_W'(slot) < count;
      joins[slot]    = filled[slot] && entry_repeat[slot];
      in_layer[slot] = filled[slot] && (entry_lseq[slot] == entry_lseq[0]);
      layer_entries  = layer_entries + BUF_W'(in_layer[slot]);
    end
  end

  // a run (first occurrence and its repeats) may start only when all of it
  // sits in the window, so that it issues without a gap. Once the layer's
  // LAST_IN_LAYER entry has issued, every entry of the layer is in the
  // buffer, and a run at the end of the filled slots must not wait for a
  // descriptor that may never come (the last pass fetches nothing behind it).
  // Each place where a run can end is tested on its own, which keeps the
  // scan flat.
  always_comb begin
    for (int slot = 0; slot < WINDOW; slot++) begin
      run_len[slot]   = '0;
      run_whole[slot] = layer_fetched;
      for (int stop = slot + 1; stop <= BUF_DEPTH; stop++) begin
        logic [BUF_DEPTH-1:0] between;
        logic ends;
        between = BUF_DEPTH'(((1 << stop) - 1) & ~((1 << (slot + 1)) - 1));
        ends = ((between & ~joins) == '0);
        if (stop < BUF_DEPTH) begin
          ends = ends && !joins[stop%BUF_DEPTH];
          run_whole[slot] = run_whole[slot] ||
              (ends && (filled[stop%BUF_DEPTH] || entry_last_in_layer[stop-1]));
        end else begin
          run_whole[slot] = run_whole[slot] || (ends && entry_last_in_layer[stop-1]);
        end
        run_len[slot] = run_len[slot] | (ends ? RUN_W'(stop - slot) : '0);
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
        pick = PICK_W'(slot);
      end
    end
  end

  // the same choice as a one-hot and as a mask of the picked slot and every
  // slot after it, taken from the eligible flags beside the encoder
  always_comb begin
    logic seen;
    seen = 1'b0;
    for (int slot = 0; slot < WINDOW; slot++) begin
      pick_onehot[slot] = eligible[slot] && !seen;
      seen = seen || eligible[slot];
      pick_onward[slot] = seen;
    end
  end

endmodule
