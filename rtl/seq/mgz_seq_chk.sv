// checkers read only a few fields of the structs they are given, and sample
// the reset in their disable clauses
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off SYNCASYNCNET */
module mgz_seq_chk
  import mgz_pkg::*;
#(
    parameter int unsigned GROUPS = GROUPS_NORMAL,
    parameter int unsigned PEND_W = DEGREE_W,
    parameter int unsigned INFLIGHT_W = 7,
    parameter int unsigned LAYERS_W = 5,
    parameter int unsigned WINDOW = 4,
    parameter int unsigned PICK_W = 2,
    parameter int unsigned BUF_W = 4,
    parameter int unsigned GROUP_SPAN = 1 << GROUP_W
) (
    input logic                                          clk,
    input logic                                          rst_n,
    input logic                                          go,
    input logic            [           1:0]              quarter_now,
    input mgz_issue_t                                    issue_n,
    input logic            [    GROUPS-1:0][ PEND_W-1:0] pend_q,
    input logic            [INFLIGHT_W-1:0]              inflight_q,
    input logic            [  LAYERS_W-1:0]              layers_inflight_q,
    input logic                                          notice_write,
    input mgz_writeback_t                                ldpc_seq_wb,
    input logic                                          squash_q,
    input logic                                          front_valid_q,
    input logic                                          back_valid_q,
    input logic            [    ITER_W-1:0]              back_started,
    input logic            [    ITER_W-1:0]              back_done,
    input logic                                          iter_event,
    input logic                                          running_q,
    input logic                                          hold,
    input logic                                          cont_q,
    input logic                                          pick_valid,
    input logic                                          select_stop,
    input logic                                          stall,
    input logic            [    WINDOW-1:0]              candidate,
    input logic            [    WINDOW-1:0]              in_layer,
    input logic            [    WINDOW-1:0]              entry_repeat,
    input logic            [    WINDOW-1:0]              run_whole,
    input logic                                          fetch_walking,
    input logic                                          fetch_faulted,
    input logic            [           1:0]              fetch_inflight,
    input logic            [    WINDOW-1:0]              slot_busy,
    input logic            [    WINDOW-1:0]              slot_untouched,
    input logic            [GROUP_SPAN-1:0]              touched,
    input logic                                          touch_pending,
    input logic            [   GROUP_W-1:0]              touch_group,
    input logic            [    PICK_W-1:0]              slot_now,
    input logic            [    WINDOW-1:0][GROUP_W-1:0] slot_group,
    input logic            [     BUF_W-1:0]              buf_count,
    input logic            [GROUP_SPAN-1:0]              busy,
    input logic            [ SUBSLOT_W-1:0]              front_subslot,
    input logic                                          hd_event,
    input logic                                          pool_seq_valid,
    input mgz_slot_frame_t                               pool_seq_frame,
    input logic                                          seq_pool_ready,
    input logic                                          seq_pool_decoded_valid,
    input logic                                          seq_ldpc_issue_valid,
    input mgz_issue_t                                    seq_ldpc_issue,
    input logic                                          seq_ldpc_squash,
    input logic                                          arrive_valid,
    input logic            [   GROUP_W-1:0]              arrive_group,
    input logic                                          fetch_arrive,
    input logic                                          fetch_bypass,
    input mgz_desc_t                                     fetch_desc,
    input logic            [           7:0]              fetch_fault,
    input logic                                          fetch_first,
    input logic                                          arrive_bypass,
    input logic                                          pending_bypass,
    input logic            [CIRC_IDX_W-1:0]              arrive_last,
    input logic            [CIRC_IDX_W-1:0]              pending_last,
    input logic            [   LAYER_W-1:0]              arrive_layers,
    input logic            [   LAYER_W-1:0]              pending_layers,
    input logic            [   GROUP_W-1:0]              arrive_groups,
    input logic            [   GROUP_W-1:0]              pending_groups
);

  // cycle classes for the throughput monitors of the testbenches
  logic mon_running;
  logic mon_hazard_stall;
  logic mon_starved;
  logic mon_full_stall;
  logic [SUBSLOT_W-1:0] mon_front_subslot;
  logic mon_blocked;
  logic mon_idle;

  assign mon_running       = front_valid_q && running_q && !hold;
  assign mon_blocked       = |(candidate & slot_busy);
  assign mon_idle          = mon_running && !go && !cont_q;
  assign mon_hazard_stall  = mon_idle && !pick_valid && mon_blocked;
  assign mon_starved       = mon_idle && !pick_valid && !mon_blocked;
  assign mon_full_stall    = mon_idle && pick_valid && !select_stop && stall;
  assign mon_front_subslot = front_subslot;

  // hazard rule as the sequencer sees it; the core's checker counts the
  // memory writes on its own
  a_issue_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
    go && (quarter_now == 2'd0) && !issue_n.repeat_group |-> (pend_q[issue_n.group] == '0));

  a_pending_underflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    notice_write |-> (pend_q[ldpc_seq_wb.group] != '0));

  a_inflight_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) notice_write |-> (inflight_q != '0));

  a_layers_underflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    notice_write && ldpc_seq_wb.layer_end |-> (layers_inflight_q != '0));

  // a run of repeated occurrences never breaks: a repeat follows its group
  a_repeat_adjacent :
  assert property (@(posedge clk) disable iff (!rst_n)
    go && (quarter_now == 2'd0) && issue_n.repeat_group |-> $past(
      go
  ));

  // every end-of-iteration notice belongs to a frame in the decoder
  a_iter_done_owned :
  assert property (@(posedge clk) disable iff (!rst_n) iter_event |-> front_valid_q || back_valid_q);

  // a frame reaches the back with at most its last iteration pending, so a
  // converged result there never has a speculative iteration behind it
  a_back_no_speculation :
  assert property (@(posedge clk) disable iff (!rst_n)
    back_valid_q |-> (back_started == back_done) || (back_started == back_done + 1'b1));

  a_hd_done_owned :
  assert property (@(posedge clk) disable iff (!rst_n) hd_event |-> front_valid_q || back_valid_q);

  // a later quarter or a repeat follows an issue of its own group at once
  a_run_joined :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_ldpc_issue_valid && ((seq_ldpc_issue.quarter != 2'd0) || seq_ldpc_issue.repeat_group)
        |-> $past(
      seq_ldpc_issue_valid
  ) && (seq_ldpc_issue.group == $past(
      seq_ldpc_issue.group
  )));

  a_squash_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) seq_ldpc_squash |=> !seq_ldpc_squash);

  a_squash_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) squash_q |-> !seq_ldpc_issue_valid);

  // the decode queue holds its frame until it is taken
  a_queue_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    pool_seq_valid && !seq_pool_ready |=> pool_seq_valid && $stable(
      pool_seq_frame
  ));

  // group-indexed state holds GROUPS entries and is never addressed past
  // them: the table check refuses a group past the frame's last one before
  // the seen flags take it, and the window, the first-touch flags and the
  // pending counters see only groups that passed
  a_seen_read_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    fetch_arrive && !fetch_bypass && !fetch_desc.repeat_group &&
        (fetch_desc.group >= GROUP_W'(GROUPS)) |-> fetch_fault[0]);

  a_seen_write_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    fetch_arrive && (fetch_fault == '0) && !fetch_desc.last_in_layer
        |-> (fetch_desc.group < GROUP_W'(GROUPS)));

  a_window_group_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    arrive_valid |-> (arrive_group < GROUP_W'(GROUPS)));

  a_issue_group_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    go && (quarter_now == 2'd0) |-> (issue_n.group < GROUP_W'(GROUPS)));

  a_notice_group_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    notice_write |-> (ldpc_seq_wb.group < GROUP_W'(GROUPS)));

  // the registered busy and untouched flags of each window slot in use are
  // those of its group, the untouched flag with the group marked touched a
  // cycle late
  for (genvar slot = 0; slot < WINDOW; slot++) begin : g_slot_busy
    a_slot_busy_link :
    assert property (@(posedge clk) disable iff (!rst_n)
      (BUF_W'(slot) < buf_count) |-> (slot_busy[slot] == busy[slot_group[slot]]));

    a_slot_untouched_link :
    assert property (@(posedge clk) disable iff (!rst_n)
      (BUF_W'(slot) < buf_count) |-> (slot_untouched[slot] == !(touched[slot_group[slot]] ||
          (touch_pending && (touch_group == slot_group[slot])))));
  end

  // the window's storage takes the arrival slot for both outcomes of an
  // issue, which relies on the issued entry sitting in a filled slot
  a_issue_filled :
  assert property (@(posedge clk) disable iff (!rst_n) go |-> (BUF_W'(slot_now) < buf_count));

  // A first occurrence of the open layer that is not whole waits for the
  // descriptor behind it, so one must still be on its way, unless the fetch
  // stopped at a table error of the frame fetched ahead, which ends that
  // frame. A last pass fetches nothing behind its final layer.
  for (genvar slot = 0; slot < WINDOW; slot++) begin : g_slot_wait
    a_wait_fed :
    assert property (@(posedge clk) disable iff (!rst_n)
      front_valid_q && running_q && (BUF_W'(slot) < buf_count) && in_layer[slot] &&
          !entry_repeat[slot] && !run_whole[slot] |-> fetch_walking || (fetch_inflight != '0) || fetch_faulted);
  end

  // the parameters loaded ahead of a chained frame's first descriptor are
  // still those of the chain when it arrives
  a_arrive_params :
  assert property (@(posedge clk) disable iff (!rst_n)
    fetch_arrive && fetch_first |-> (arrive_bypass == pending_bypass) &&
        (arrive_last == pending_last) && (arrive_layers == pending_layers) &&
        (arrive_groups == pending_groups));

  a_report_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_pool_decoded_valid |=> !seq_pool_decoded_valid);

endmodule

bind mgz_seq mgz_seq_chk #(
    .GROUPS    (GROUPS),
    .PEND_W    (PEND_W),
    .INFLIGHT_W(INFLIGHT_W),
    .LAYERS_W  (LAYERS_W),
    .WINDOW    (WINDOW),
    .PICK_W    (PICK_W),
    .BUF_W     (BUF_W),
    .GROUP_SPAN(GROUP_SPAN)
) u_seq_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .go                    (go),
    .quarter_now           (quarter_now),
    .issue_n               (issue_n),
    .pend_q                (pend_q),
    .inflight_q            (inflight_q),
    .layers_inflight_q     (layers_inflight_q),
    .notice_write          (notice_write),
    .ldpc_seq_wb           (ldpc_seq_wb),
    .squash_q              (squash_q),
    .front_valid_q         (front_valid_q),
    .back_valid_q          (back_valid_q),
    .back_started          (back_q.started),
    .back_done             (back_q.done),
    .iter_event            (iter_event),
    .running_q             (running_q),
    .hold                  (hold),
    .cont_q                (cont_q),
    .pick_valid            (pick_valid),
    .select_stop           (select_stop),
    .stall                 (stall),
    .candidate             (candidate),
    .in_layer              (in_layer[WINDOW-1:0]),
    .entry_repeat          (entry_repeat[WINDOW-1:0]),
    .run_whole             (run_whole),
    .fetch_walking         (u_fetch.active_q && !u_fetch.ended_q),
    .fetch_faulted         (u_fetch.fault_pending_q || u_fetch.start_error_q),
    .fetch_inflight        (fetch_inflight),
    .slot_busy             (slot_busy_q),
    .slot_untouched        (slot_untouched_q),
    .touched               (touched_span),
    .touch_pending         (touch_pending_q),
    .touch_group           (issue_q.group),
    .slot_now              (slot_now),
    .slot_group            (slot_group),
    .buf_count             (buf_count_q),
    .busy                  (busy),
    .front_subslot         (front_q.subslot),
    .hd_event              (hd_event),
    .pool_seq_valid        (pool_seq_valid),
    .pool_seq_frame        (pool_seq_frame),
    .seq_pool_ready        (seq_pool_ready),
    .seq_pool_decoded_valid(seq_pool_decoded_valid),
    .seq_ldpc_issue_valid  (seq_ldpc_issue_valid),
    .seq_ldpc_issue        (seq_ldpc_issue),
    .seq_ldpc_squash       (seq_ldpc_squash),
    .arrive_valid          (arrive_valid),
    .arrive_group          (arrive_entry.desc.group),
    .fetch_arrive          (u_fetch.arrive),
    .fetch_bypass          (u_fetch.frame_bypass),
    .fetch_desc            (u_fetch.desc),
    .fetch_fault           (u_fetch.fault),
    .fetch_first           (u_fetch.arrive_first),
    .arrive_bypass         (u_fetch.arrive_bypass_q),
    .pending_bypass        (u_fetch.pending_bypass_q),
    .arrive_last           (u_fetch.arrive_last_q),
    .pending_last          (u_fetch.pending_last_q),
    .arrive_layers         (u_fetch.layers_q),
    .pending_layers        (u_fetch.pending_layers_q),
    .arrive_groups         (u_fetch.groups_q),
    .pending_groups        (u_fetch.pending_groups_q)
);
