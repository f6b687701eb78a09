module mgz_bch_chk
  import mgz_pkg::*;
#(
    parameter int unsigned LIST_DEPTH = MAX_SLOTS * 4
) (
    input logic clk,
    input logic rst_n,
    input logic pool_bch_valid,
    input mgz_slot_frame_t pool_bch_frame,
    input logic bch_pool_ready,
    input logic bch_pool_hd_rd_valid,
    input logic [SUBSLOT_W-1:0] bch_pool_hd_rd_subslot,
    input logic [GROUP_W-1:0] bch_pool_hd_rd_group,
    input logic pool_bch_hd_rd_ready,
    input logic bch_pool_result_valid,
    input mgz_bch_result_t bch_pool_result,
    input logic bch_regs_evt_valid,
    input logic out_bch_req_valid,
    input mgz_correct_req_t out_bch_req,
    input logic bch_out_req_ready,
    input logic bch_out_valid,
    input logic [CIRC_SIZE-1:0] bch_out_data,
    input logic bch_out_last,
    input logic out_bch_ready,
    input logic syn_arb_req_s0,
    input logic cor_arb_req_s0,
    input logic arb_syn_grant_s0,
    input logic arb_cor_grant_s0,
    input logic bm_search_load,
    input logic bm_length_over_t,
    input logic [BCH_T_W-1:0] bm_length,
    input logic [BCH_T_W-1:0] bm_t,
    input logic search_done,
    input logic search_fail,
    input logic [BCH_T_W-1:0] search_found,
    input logic [BCH_T_W-1:0] search_length,
    input logic fifo_push,
    input logic fifo_pop,
    input logic [2:0] fifo_count,
    input logic list_rd_en,
    input logic [SUBSLOT_W-1:0] list_rd_subslot
);

  localparam int PIPELINE_FRAMES = 3;
  localparam int OUT_FIFO_DEPTH = 4;

  logic [SUBSLOT_W-1:0] order_q[$];
  int frames_in_q;
  int requests_open_q;
  int syn_streak_q;
  int cor_streak_q;
  logic contended_accept;
  logic contended_seen_q;
  logic contended_cor_q;
  logic port_held_q;

  // frames accepted and not yet reported, oldest first
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_q.delete();
      frames_in_q <= 0;
      requests_open_q <= 0;
      syn_streak_q <= 0;
      cor_streak_q <= 0;
    end else begin
      if (!cor_arb_req_s0 || arb_cor_grant_s0) begin
        syn_streak_q <= 0;
      end else if (arb_syn_grant_s0) begin
        syn_streak_q <= syn_streak_q + 1;
      end
      if (!syn_arb_req_s0 || arb_syn_grant_s0) begin
        cor_streak_q <= 0;
      end else if (arb_cor_grant_s0) begin
        cor_streak_q <= cor_streak_q + 1;
      end
      if (bch_pool_result_valid && order_q.size() != 0) begin
        void'(order_q.pop_front());
      end
      if (pool_bch_valid && bch_pool_ready) begin
        order_q.push_back(pool_bch_frame.subslot);
      end
      frames_in_q <= frames_in_q + int'(pool_bch_valid && bch_pool_ready) -
          int'(bch_pool_result_valid);
      requests_open_q <= requests_open_q + int'(out_bch_req_valid && bch_out_req_ready) -
          int'(bch_out_valid && out_bch_ready && bch_out_last);
    end
  end

  // winner of the last accepted read that both readers wanted
  assign contended_accept = syn_arb_req_s0 && cor_arb_req_s0 &&
      (arb_syn_grant_s0 || arb_cor_grant_s0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      contended_seen_q <= 1'b0;
      contended_cor_q <= 1'b0;
      port_held_q <= 1'b0;
    end else begin
      port_held_q <= bch_pool_hd_rd_valid && !pool_bch_hd_rd_ready;
      if (contended_accept) begin
        contended_seen_q <= 1'b1;
        contended_cor_q  <= arb_cor_grant_s0;
      end
    end
  end

  // handshakes
  assert property (@(posedge clk) disable iff (!rst_n)
    bch_pool_hd_rd_valid && !pool_bch_hd_rd_ready |=>
      bch_pool_hd_rd_valid && $stable(
      bch_pool_hd_rd_subslot
  ) && $stable(
      bch_pool_hd_rd_group
  ))
  else $error("hard-decision read request changed while waiting");

  assert property (@(posedge clk) disable iff (!rst_n)
    bch_out_valid && !out_bch_ready |=> bch_out_valid && $stable(
      bch_out_data
  ) && $stable(
      bch_out_last
  ))
  else $error("output word changed while waiting");

  assert property (@(posedge clk) disable iff (!rst_n)
    pool_bch_valid && !bch_pool_ready |=> pool_bch_valid && $stable(
      pool_bch_frame
  ))
  else $error("frame offer changed while waiting");

  assert property (@(posedge clk) disable iff (!rst_n)
    out_bch_req_valid && !bch_out_req_ready |=> out_bch_req_valid && $stable(
      out_bch_req
  ))
  else $error("correction request changed while waiting");

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        bch_pool_ready,
        bch_pool_hd_rd_valid,
        bch_pool_result_valid,
        bch_regs_evt_valid,
        bch_out_req_ready,
        bch_out_valid
      }
  ))
  else $error("control output unknown");

  // read port sharing
  assert property (@(posedge clk) disable iff (!rst_n) !(arb_syn_grant_s0 && arb_cor_grant_s0))
  else $error("both readers granted");

  assert property (@(posedge clk) disable iff (!rst_n)
    (arb_syn_grant_s0 || arb_cor_grant_s0) |-> bch_pool_hd_rd_valid && pool_bch_hd_rd_ready)
  else $error("grant without an accepted read");

  // a waiting reader is served by the second accepted read at the latest
  assert property (@(posedge clk) disable iff (!rst_n) syn_streak_q <= 1 && cor_streak_q <= 1)
  else $error("read port not shared in turn");

  // both readers waiting: turns alternate, and a read held for ready keeps its turn
  assert property (@(posedge clk) disable iff (!rst_n)
    contended_accept && contended_seen_q && !port_held_q |-> arb_cor_grant_s0 != contended_cor_q)
  else $error("read port turns do not alternate");

  // error list never above t
  assert property (@(posedge clk) disable iff (!rst_n)
    bm_search_load && !bm_length_over_t |-> bm_length <= bm_t)
  else $error("locator length above t");

  assert property (@(posedge clk) disable iff (!rst_n)
    search_done |-> search_found <= search_length)
  else $error("more roots than the locator length");

  assert property (@(posedge clk) disable iff (!rst_n)
    bch_pool_result_valid |-> bch_pool_result.corrections <= BCH_T_W'(BCH_T_MAX) &&
      (!bch_pool_result.fail || bch_pool_result.corrections == '0))
  else $error("bad correction count");

  assert property (@(posedge clk) disable iff (!rst_n)
    search_done && search_fail |=> bch_pool_result_valid && bch_pool_result.fail)
  else $error("failure not reported");

  // error list reads
  assert property (@(posedge clk) disable iff (!rst_n) list_rd_en |-> !$isunknown(
      list_rd_subslot
  ) && int'(list_rd_subslot) < LIST_DEPTH)
  else $error("error list read past its end");

  // frames leave in order, at most one per stage
  assert property (@(posedge clk) disable iff (!rst_n)
    bch_pool_result_valid |-> order_q.size() != 0 && bch_pool_result.subslot == order_q[0])
  else $error("result out of order");

  assert property (@(posedge clk) disable iff (!rst_n)
    frames_in_q >= 0 && frames_in_q <= PIPELINE_FRAMES)
  else $error("frames in flight out of range");

  assert property (@(posedge clk) disable iff (!rst_n) bch_regs_evt_valid |-> bch_pool_result_valid)
  else $error("statistics event without a result");

  // corrected stream
  assert property (@(posedge clk) disable iff (!rst_n) bch_out_valid |-> requests_open_q > 0)
  else $error("output word without a request");

  assert property (@(posedge clk) disable iff (!rst_n)
    int'(fifo_count) <= OUT_FIFO_DEPTH && !(fifo_push && !fifo_pop && int'(fifo_count) == OUT_FIFO_DEPTH))
  else $error("output queue overflow");

  assert property (@(posedge clk) disable iff (!rst_n) !(fifo_pop && fifo_count == '0))
  else $error("output queue underflow");

endmodule

bind mgz_bch mgz_bch_chk #(
    .LIST_DEPTH(LIST_DEPTH)
) u_bch_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .pool_bch_valid        (pool_bch_valid),
    .pool_bch_frame        (pool_bch_frame),
    .bch_pool_ready        (bch_pool_ready),
    .bch_pool_hd_rd_valid  (bch_pool_hd_rd_valid),
    .bch_pool_hd_rd_subslot(bch_pool_hd_rd_subslot),
    .bch_pool_hd_rd_group  (bch_pool_hd_rd_group),
    .pool_bch_hd_rd_ready  (pool_bch_hd_rd_ready),
    .bch_pool_result_valid (bch_pool_result_valid),
    .bch_pool_result       (bch_pool_result),
    .bch_regs_evt_valid    (bch_regs_evt.valid),
    .out_bch_req_valid     (out_bch_req_valid),
    .out_bch_req           (out_bch_req),
    .bch_out_req_ready     (bch_out_req_ready),
    .bch_out_valid         (bch_out_valid),
    .bch_out_data          (bch_out_data),
    .bch_out_last          (bch_out_last),
    .out_bch_ready         (out_bch_ready),
    .syn_arb_req_s0        (syn_arb_req_s0),
    .cor_arb_req_s0        (cor_arb_req_s0),
    .arb_syn_grant_s0      (arb_syn_grant_s0),
    .arb_cor_grant_s0      (arb_cor_grant_s0),
    .bm_search_load        (bm_search_load),
    .bm_length_over_t      (bm_length_over_t),
    .bm_length             (bm_length),
    .bm_t                  (u_bm.t_q),
    .search_done           (search_done),
    .search_fail           (search_fail),
    .search_found          (search_found),
    .search_length         (u_search.length_q),
    .fifo_push             (u_correct.u_out_fifo.push),
    .fifo_pop              (u_correct.u_out_fifo.pop),
    .fifo_count            (u_correct.u_out_fifo.count),
    .list_rd_en            (list_rd_en),
    .list_rd_subslot       (list_rd_subslot)
);
