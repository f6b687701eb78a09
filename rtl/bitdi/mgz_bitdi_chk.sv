module mgz_bitdi_chk
  import mgz_pkg::*;
#(
    parameter  int unsigned QUEUE_DEPTH   = 16,
    parameter  int unsigned STORE_ENTRIES = 48,
    localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic bitdi_pool_valid,
    input mgz_chunk_t bitdi_pool_chunk,
    input logic pool_bitdi_ready,
    input mgz_err_t bitdi_regs_err,
    input logic queue_push,
    // the subslot of a chunk is not checked here
    /* verilator lint_off UNUSEDSIGNAL */
    input mgz_chunk_t queue_push_chunk,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [QUEUE_COUNT_W-1:0] queue_count,
    input logic [1:0] store_refused,
    input logic [1:0] end_ok,
    input logic [SUBSLOT_W-1:0] end_subslot_0,
    input logic [SUBSLOT_W-1:0] end_subslot_1,
    input logic [STORE_ENTRIES-1:0] store_valid_0,
    input logic [STORE_ENTRIES-1:0] store_valid_1,
    input logic [SUBSLOT_W-1:0] store_subslot_0[STORE_ENTRIES],
    input logic [SUBSLOT_W-1:0] store_subslot_1[STORE_ENTRIES],
    input logic skid_valid,
    input logic in_valid,
    input logic [1:0] out_count_0,
    input logic [1:0] out_count_1,
    input logic [1:0] slot_overrun,
    input logic [1:0] plan_parity,
    input logic [1:0] plan_parity_decoded,
    input logic close_valid,
    input mgz_lane_e close_lane,
    input logic [1:0] close_class,
    input mgz_chunk_e close_kind,
    input logic [1:0] spare_write,
    input logic [1:0] spare_allowed,
    input logic [1:0] moved_ok,
    input logic [2:0] flags_ok,
    input logic [1:0] column_mask_ok,
    input logic [1:0] frame_fits_ok
);

  // registered beat decisions against the lane state they were made from; a
  // lane's stored position and flags run ahead of its configuration while a
  // beat of the lane waits in the input stage
  assert property (@(posedge clk) disable iff (!rst_n) flags_ok == '1)
  else $error("registered lane flags disagree with the lane state");

  assert property (@(posedge clk) disable iff (!rst_n) column_mask_ok == '1)
  else $error("column-row mask of columns in use disagrees with the column count");

  // the geometry's row compare against the full product
  assert property (@(posedge clk) disable iff (!rst_n) frame_fits_ok == '1)
  else $error("column-row frame length check disagrees with rows times columns");

  // per-lane parity write register against the plan it was decoded from
  assert property (@(posedge clk) disable iff (!rst_n) plan_parity == plan_parity_decoded)
  else $error("parity write register disagrees with the plan");

  // pool handshake
  assert property (@(posedge clk) disable iff (!rst_n)
    bitdi_pool_valid && !pool_bitdi_ready |=> bitdi_pool_valid)
  else $error("chunk valid dropped before ready");

  assert property (@(posedge clk) disable iff (!rst_n)
    bitdi_pool_valid && !pool_bitdi_ready |=> $stable(
      bitdi_pool_chunk
  ))
  else $error("chunk changed while stalled");

  // chunk queue
  assert property (@(posedge clk) disable iff (!rst_n)
    queue_push |-> queue_count < QUEUE_COUNT_W'(QUEUE_DEPTH)
        || (bitdi_pool_valid && pool_bitdi_ready))
  else $error("chunk queue overflow");

  assert property (@(posedge clk) disable iff (!rst_n)
    queue_push && queue_push_chunk.kind == CHUNK_DATA |->
        queue_push_chunk.chunk < CHUNK_W'(CHUNKS_PER_GROUP)
        && queue_push_chunk.group < GROUP_W'(GROUPS_NORMAL))
  else $error("chunk address out of range");

  // end markers carry an error code exactly when they end in error
  assert property (@(posedge clk) disable iff (!rst_n)
    queue_push && queue_push_chunk.kind == CHUNK_END_ERROR |->
        queue_push_chunk.data[3:0] != 4'(ERR_NONE))
  else $error("error end without an error code");

  assert property (@(posedge clk) disable iff (!rst_n)
    queue_push && (queue_push_chunk.kind == CHUNK_END_OK || queue_push_chunk.kind == CHUNK_END_ABORT)
        |-> queue_push_chunk.data == '0)
  else $error("plain end marker with a payload");

  // input skid entry only behind a held beat
  assert property (@(posedge clk) disable iff (!rst_n) skid_valid |-> in_valid)
  else $error("input skid entry without a beat in the input register");

  // column-row output buffers hold at most two chunks
  assert property (@(posedge clk) disable iff (!rst_n) out_count_0 <= 2'd2 && out_count_1 <= 2'd2)
  else $error("column-row output buffer overflow");

  // a table error is reported with the end marker that carries it
  assert property (@(posedge clk) disable iff (!rst_n) bitdi_regs_err.table_error |-> $past(
      queue_push && queue_push_chunk.kind == CHUNK_END_ERROR
  ))
  else $error("table error pulse without an error end");

  assert property (@(posedge clk) disable iff (!rst_n) bitdi_regs_err.table_error |-> $past(
      queue_push_chunk.data[3:0] == 4'(ERR_TABLE)
  ))
  else $error("table error pulse with another error code");

  assert property (@(posedge clk) disable iff (!rst_n)
    {bitdi_regs_err.record_write, bitdi_regs_err.desc_read, bitdi_regs_err.cell_read,
     bitdi_regs_err.sat_protocol, bitdi_regs_err.sat_drop, bitdi_regs_err.refused_write} == '0)
  else $error("bit deinterleaver raised an error cause it does not own");

  // every piece of a frame that ends well has found its other part and left
  logic [1:0] store_left;

  always_comb begin
    store_left = '0;
    for (int e = 0; e < STORE_ENTRIES; e++) begin
      if (end_ok[0] && store_valid_0[e] && store_subslot_0[e] == end_subslot_0)
        store_left[0] = 1'b1;
      if (end_ok[1] && store_valid_1[e] && store_subslot_1[e] == end_subslot_1)
        store_left[1] = 1'b1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) store_left == '0)
  else $error("column-row boundary store not empty at a frame's end marker");

  // a split chunk always finds its boundary store entry or a free one
  assert property (@(posedge clk) disable iff (!rst_n) store_refused == '0)
  else $error("column-row boundary store full");

  // a column never completes a chunk or a run-end piece while the slot it
  // goes to still holds one, so the column-row unit needs no slot stall
  assert property (@(posedge clk) disable iff (!rst_n) slot_overrun == '0)
  else $error("column-row chunk completed over a full slot");

  // rotated table sets serve memory frames only
  assert property (@(posedge clk) disable iff (!rst_n)
    close_valid && close_lane == LANE_SAT && close_class == 2'd2 |-> close_kind != CHUNK_END_OK)
  else $error("satellite frame of a rotated table set closed without an error");

  // only an abort waits in a lane's spare closer, and one at a time
  assert property (@(posedge clk) disable iff (!rst_n) (spare_write & ~spare_allowed) == '0)
  else $error("close other than an abort taken into a busy closer");

  assert property (@(posedge clk) disable iff (!rst_n) moved_ok == '1)
  else $error("moved closer entry that is not an abort or error end");

endmodule

bind mgz_bitdi mgz_bitdi_chk #(
    .QUEUE_DEPTH(QUEUE_DEPTH)
) u_bitdi_chk (
    .clk(clk),
    .rst_n(rst_n),
    .bitdi_pool_valid(bitdi_pool_valid),
    .bitdi_pool_chunk(bitdi_pool_chunk),
    .pool_bitdi_ready(pool_bitdi_ready),
    .bitdi_regs_err(bitdi_regs_err),
    .queue_push(u_out.queue_push),
    .queue_push_chunk(u_out.queue_push_chunk),
    .queue_count(u_out.queue_count),
    .store_refused({
      g_colrow[1].u_colrow.u_merge.lookup_valid_q && !g_colrow[1].u_colrow.u_merge.piece_whole
          && !g_colrow[1].u_colrow.u_merge.hit && !g_colrow[1].u_colrow.u_merge.free_found,
      g_colrow[0].u_colrow.u_merge.lookup_valid_q && !g_colrow[0].u_colrow.u_merge.piece_whole
          && !g_colrow[0].u_colrow.u_merge.hit && !g_colrow[0].u_colrow.u_merge.free_found
    }),
    .end_ok({
      u_out.close_grant[1] && u_out.closer_q[1].kind == mgz_pkg::CHUNK_END_OK,
      u_out.close_grant[0] && u_out.closer_q[0].kind == mgz_pkg::CHUNK_END_OK
    }),
    .end_subslot_0(u_out.closer_q[0].subslot),
    .end_subslot_1(u_out.closer_q[1].subslot),
    .store_valid_0(g_colrow[0].u_colrow.u_merge.store_valid_q),
    .store_valid_1(g_colrow[1].u_colrow.u_merge.store_valid_q),
    .store_subslot_0(g_colrow[0].u_colrow.u_merge.store_subslot_q),
    .store_subslot_1(g_colrow[1].u_colrow.u_merge.store_subslot_q),
    .skid_valid(skid_valid_q),
    .in_valid(in_valid_s0),
    .out_count_0(g_colrow[0].u_colrow.u_merge.out_count_q),
    .out_count_1(g_colrow[1].u_colrow.u_merge.out_count_q),
    .slot_overrun({
      (g_colrow[1].u_colrow.column_write & g_colrow[1].u_colrow.column_chunk_end
          & g_colrow[1].u_colrow.slot_valid_q) != '0
          || (g_colrow[1].u_colrow.column_write & ~g_colrow[1].u_colrow.column_chunk_end
          & (g_colrow[1].u_colrow.column_run_end | g_colrow[1].u_colrow.column_final)
          & g_colrow[1].u_colrow.end_slot_valid_q & g_colrow[1].u_colrow.slot_valid_q) != '0,
      (g_colrow[0].u_colrow.column_write & g_colrow[0].u_colrow.column_chunk_end
          & g_colrow[0].u_colrow.slot_valid_q) != '0
          || (g_colrow[0].u_colrow.column_write & ~g_colrow[0].u_colrow.column_chunk_end
          & (g_colrow[0].u_colrow.column_run_end | g_colrow[0].u_colrow.column_final)
          & g_colrow[0].u_colrow.end_slot_valid_q & g_colrow[0].u_colrow.slot_valid_q) != '0
    }),
    .plan_parity(plan_parity_s1),
    .plan_parity_decoded({
      plan_valid_s1 && plan_s1.par_write && plan_s1.lane == mgz_pkg::mgz_lane_e'(1),
      plan_valid_s1 && plan_s1.par_write && plan_s1.lane == mgz_pkg::mgz_lane_e'(0)
    }),
    .close_valid(advance_s0 && closes_s0),
    .close_lane(lane_s0),
    .close_class(lane_cfg_s0.mod_class),
    .close_kind(close_entry.kind),
    .spare_write({
      advance_s0 && closes_s0 && lane_s0 == mgz_pkg::mgz_lane_e'(1) && u_out.closer_q[1].pending
          && !u_out.close_grant[1],
      advance_s0 && closes_s0 && lane_s0 == mgz_pkg::mgz_lane_e'(0) && u_out.closer_q[0].pending
          && !u_out.close_grant[0]
    }),
    .spare_allowed({
      in_beat_s0.kind == mgz_pkg::LBEAT_ABORT && !u_out.spare_q[1].pending,
      in_beat_s0.kind == mgz_pkg::LBEAT_ABORT && !u_out.spare_q[0].pending
    }),
    .moved_ok({
      !u_out.moved_q[1] || !u_out.closer_q[1].pending
          || u_out.closer_q[1].kind != mgz_pkg::CHUNK_END_OK,
      !u_out.moved_q[0] || !u_out.closer_q[0].pending
          || u_out.closer_q[0].kind != mgz_pkg::CHUNK_END_OK
    }),
    .flags_ok({
      (in_valid_s0 && lane_s0 == mgz_pkg::LANE_SAT) || flags_q[1] == lane_flags(
          cfg_q[1], pos_q[1], mgz_pkg::LANE_SAT
      ),
      (in_valid_s0 && lane_s0 == mgz_pkg::LANE_MEM) || flags_q[0] == lane_flags(
          cfg_q[0], pos_q[0], mgz_pkg::LANE_MEM
      ),
      !in_valid_s0 || cur_flags_s0 == lane_flags(cur_cfg_q, cur_pos_s0, lane_s0)
    }),
    .column_mask_ok({
      g_colrow[1].u_colrow.column_used_q
          == mgz_pkg::MAX_COLUMNS'((64'd1 << g_colrow[1].u_colrow.columns_q) - 64'd1),
      g_colrow[0].u_colrow.column_used_q
          == mgz_pkg::MAX_COLUMNS'((64'd1 << g_colrow[0].u_colrow.columns_q) - 64'd1)
    }),
    .frame_fits_ok({
      g_colrow[1].u_colrow.u_geometry.columns == '0
          || g_colrow[1].u_colrow.u_geometry.columns > 6'(mgz_pkg::MAX_COLUMNS)
          || g_colrow[1].u_colrow.u_geometry.frame_fits == (
          32'(g_colrow[1].u_colrow.u_geometry.rows) * 32'(g_colrow[1].u_colrow.u_geometry.columns)
          == (g_colrow[1].u_colrow.u_geometry.frame_short ? 32'(mgz_pkg::N_SHORT) : 32'(mgz_pkg::N_NORMAL))),
      g_colrow[0].u_colrow.u_geometry.columns == '0
          || g_colrow[0].u_colrow.u_geometry.columns > 6'(mgz_pkg::MAX_COLUMNS)
          || g_colrow[0].u_colrow.u_geometry.frame_fits == (
          32'(g_colrow[0].u_colrow.u_geometry.rows) * 32'(g_colrow[0].u_colrow.u_geometry.columns)
          == (g_colrow[0].u_colrow.u_geometry.frame_short ? 32'(mgz_pkg::N_SHORT) : 32'(mgz_pkg::N_NORMAL)))
    })
);
