module mgz_bitdi_parity_chk
  import mgz_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [1:0] ring_write,
    input logic [CHUNK_W-1:0] write_band_0,
    input logic [CHUNK_W-1:0] write_band_1,
    input logic [1:0] reading,
    input logic [CHUNK_W-1:0] guard_band_0,
    input logic [CHUNK_W-1:0] guard_band_1,
    input logic [1:0] half_full,
    input logic capture_last,
    input logic capture_half,
    input logic fill_start,
    input logic fill_half,
    input logic chunk_valid,
    input logic [CHUNK_W-1:0] chunk_band,
    input logic frame_closed,
    input logic behind,
    input logic [1:0] streams_started
);

  // a band slot is written only after the band that was in it has been read
  assert property (@(posedge clk) disable iff (!rst_n)
    ring_write[0] && reading[0] |-> 5'(write_band_0) < 5'(guard_band_0) + 5'd2)
  else $error("first parity stream wrote a slot that is still being read");

  assert property (@(posedge clk) disable iff (!rst_n)
    ring_write[1] && reading[1] |-> 5'(write_band_1) < 5'(guard_band_1) + 5'd2)
  else $error("second parity stream wrote a slot that is still being read");

  // transposer halves are filled only when empty and emptied only when full
  assert property (@(posedge clk) disable iff (!rst_n) fill_start |-> !half_full[fill_half])
  else $error("transposer half filled while it holds chunks");

  assert property (@(posedge clk) disable iff (!rst_n) capture_last |-> !half_full[capture_half])
  else $error("transposer half completed twice");

  assert property (@(posedge clk) disable iff (!rst_n)
    chunk_valid |-> chunk_band < CHUNK_W'(CIRC_SIZE / CHUNK_LANES))
  else $error("parity chunk outside the group");

  // a column-row frame whose streams started behind a drain cannot close
  // before the drain ends, since its queued words cover only a part of its
  // parity
  assert property (@(posedge clk) disable iff (!rst_n)
    frame_closed && behind |-> streams_started == '0)
  else $error("a frame closed with its parity words still deferred");

endmodule

bind mgz_bitdi_parity mgz_bitdi_parity_chk u_parity_chk (
    .clk(clk),
    .rst_n(rst_n),
    .ring_write({
      u_second.land[1].valid && !u_second.land[1].held
          || u_second.land[0].valid && !u_second.land[0].held,
      u_first.land[1].valid && !u_first.land[1].held
          || u_first.land[0].valid && !u_first.land[0].held
    }),
    .write_band_0(u_first.land[1].valid ? u_first.land[1].band : u_first.land[0].band),
    .write_band_1(u_second.land[1].valid ? u_second.land[1].band : u_second.land[0].band),
    .reading({
      source_q[1].active && !source_q[1].all_written, source_q[0].active && !source_q[0].all_written
    }),
    .guard_band_0(guard_band[0]),
    .guard_band_1(guard_band[1]),
    .half_full(half_full_q),
    .capture_last(capture_last_q),
    .capture_half(capture_half_q),
    .fill_start(fill_start),
    .fill_half(fill_half_q),
    .chunk_valid(chunk_valid),
    .chunk_band(chunk.chunk),
    .frame_closed(frame_closed),
    .behind(behind_q),
    .streams_started({writer_q[1].started, writer_q[0].started})
);
