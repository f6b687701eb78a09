module mgz_seq
  import mgz_pkg::*;
#(
    parameter int unsigned LANES  = 360,
    parameter int unsigned GROUPS = GROUPS_NORMAL
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              pool_seq_valid,
    input  mgz_slot_frame_t                   pool_seq_frame,
    output logic                              seq_pool_ready,
    input  logic                              pool_seq_slot_free,
    input  logic                              bitdi_seq_ft_hold,
    output logic                              seq_pool_ft_valid,
    output logic                              seq_pool_ft_read,
    output logic            [  SUBSLOT_W-1:0] seq_pool_ft_subslot,
    output logic            [    GROUP_W-1:0] seq_pool_ft_group,
    output logic                              seq_pool_decoded_valid,
    output mgz_decoded_t                      seq_pool_decoded,
    output logic                              seq_regs_desc_rd_valid,
    output logic            [DESC_ADDR_W-1:0] seq_regs_desc_rd_addr,
    input  mgz_desc_t                         regs_seq_desc_rd_data,
    output mgz_stat_evt_t   [            1:0] seq_regs_evt,
    output mgz_err_t                          seq_regs_err,
    output logic                              seq_regs_idle,
    output logic                              seq_ldpc_issue_valid,
    output mgz_issue_t                        seq_ldpc_issue,
    output logic                              seq_ldpc_squash,
    input  logic                              ldpc_seq_wb_valid,
    input  mgz_writeback_t                    ldpc_seq_wb
);

  localparam int unsigned WORDS = CIRC_SIZE / LANES;
  localparam int unsigned IDX_W = DEGREE_W - 1;
  localparam int unsigned LSEQ_W = 3;
  localparam int unsigned BUF_DEPTH = 8;
  localparam int unsigned BUF_W = $clog2(BUF_DEPTH + 1);
  localparam int unsigned WINDOW = 4;
  localparam int unsigned PICK_W = $clog2(WINDOW);
  localparam int unsigned RUN_W = $clog2(BUF_DEPTH + 1);
  localparam int unsigned INFLIGHT_W = $clog2(64 * WORDS + 1);
  localparam int unsigned LAYERS_W = 5;
  localparam int unsigned PEND_W = DEGREE_W;
  localparam int unsigned GROUP_SPAN = 1 << GROUP_W;

  typedef struct packed {
    mgz_desc_t desc;
    logic [CIRC_IDX_W-1:0] circ;
    logic [LAYER_W-1:0] layer;
    logic [LSEQ_W-1:0] lseq;
    logic [IDX_W-1:0] position;
    logic final_desc;
  } entry_t;

  typedef struct packed {
    logic [SUBSLOT_W-1:0] subslot;
    logic [STREAM_W-1:0] stream;
    logic bypass;
    logic err;
    logic stopped;
    logic converged;
    mgz_stop_e cause;
    logic [ITER_W-1:0] started;
    logic [ITER_W-1:0] done;
    logic [ITER_W-1:0] hd_done;
  } track_t;

  // front frame (issuing) and back frame (stopped, waiting for its writes)
  track_t front_q;
  track_t front_n;
  track_t back_q;
  track_t back_n;
  logic front_valid_q;
  logic front_valid_n;
  logic back_valid_q;
  logic back_valid_n;
  logic running_q;
  logic running_n;
  logic err_squashed_q;
  logic err_squashed_n;
  logic squash_q;
  logic squash_n;
  logic report_n;
  // the report reads only the outcome fields of the record
  /* verilator lint_off UNUSEDSIGNAL */
  track_t report_rec;
  /* verilator lint_on UNUSEDSIGNAL */
  logic front_halt;
  logic accept;
  logic table_error;

  // front frame settings
  logic [ITER_W-1:0] offer_cap;
  logic [ITER_W-1:0] cap_q;
  logic [ITER_W-1:0] budget_q;
  mgz_minsum_e ms_mode_q;
  logic [3:0] ms_param_q;

  // window
  entry_t [BUF_DEPTH-1:0] buf_q;
  logic [BUF_W-1:0] buf_count_q;
  logic [1:0] fetch_inflight;
  logic fetch_allow;
  logic arrive_any;
  logic arrive_valid;
  entry_t arrive_entry;

  // issue state
  logic cont_q;
  logic [PICK_W-1:0] cont_slot_q;
  logic [1:0] quarter_q;
  logic [RUN_W-1:0] run_left_q;
  logic layer_open_q;
  logic lil_issued_q;
  logic final_issued_q;
  logic iter_closed_q;
  logic [GROUPS-1:0] touched_q;
  logic [GROUP_SPAN-1:0] touched_span;
  // the counters and busy flags are read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [GROUPS-1:0][PEND_W-1:0] pend_q;
  logic [GROUP_SPAN-1:0] busy;
  logic [INFLIGHT_W-1:0] inflight_q;
  logic [LAYERS_W-1:0] layers_inflight_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [GROUP_SPAN-1:0] busy_stay;
  mgz_issue_t held_q;
  mgz_issue_t issue_q;

  // notices from the core
  logic notice_write;
  logic iter_event;
  logic hd_event;
  logic iter_to_back;

  assign notice_write = ldpc_seq_wb_valid & ldpc_seq_wb.write & ~squash_q;
  assign iter_event   = ldpc_seq_wb_valid & ldpc_seq_wb.iter_done;
  assign hd_event     = ldpc_seq_wb_valid & ldpc_seq_wb.hd_done;
  assign iter_to_back = back_valid_q && (back_q.done < back_q.started);

  // window scan; the per-slot classes are also read by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [BUF_DEPTH-1:0] in_layer;
  logic [WINDOW-1:0] candidate;
  logic [WINDOW-1:0] eligible;
  logic [WINDOW-1:0] run_whole;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [BUF_W-1:0] layer_entries;
  logic [WINDOW-1:0] slot_busy_q;
  logic [WINDOW-1:0][RUN_W-1:0] run_len;
  logic pick_valid;
  logic [PICK_W-1:0] pick;
  logic [WINDOW-1:0] pick_onehot;
  logic [WINDOW-1:0] pick_onward;

  logic [WINDOW-1:0][GROUP_W-1:0] slot_group;
  logic [WINDOW-1:0] slot_fresh;
  logic [WINDOW-1:0] slot_untouched_q;
  logic [BUF_DEPTH-1:0][LSEQ_W-1:0] entry_lseq;
  logic [BUF_DEPTH-1:0] entry_repeat;
  logic [BUF_DEPTH-1:0] entry_last_in_layer;

  // the upper part reads as untouched and keeps the read defined for any
  // index; issued groups are in range (a_issue_group_range)
  assign touched_span = GROUP_SPAN'(touched_q);

  always_comb begin
    for (int slot = 0; slot < BUF_DEPTH; slot++) begin
      entry_lseq[slot]          = buf_q[slot].lseq;
      entry_repeat[slot]        = buf_q[slot].desc.repeat_group;
      entry_last_in_layer[slot] = buf_q[slot].desc.last_in_layer;
    end
    for (int slot = 0; slot < WINDOW; slot++) begin
      slot_group[slot] = buf_q[slot].desc.group;
      slot_fresh[slot] = (BUF_W'(slot) < buf_count_q) && slot_untouched_q[slot];
    end
  end

  mgz_seq_scan #(
      .BUF_DEPTH(BUF_DEPTH),
      .WINDOW   (WINDOW),
      .LSEQ_W   (LSEQ_W)
  ) u_scan (
      .count              (buf_count_q),
      .entry_lseq         (entry_lseq),
      .entry_repeat       (entry_repeat),
      .entry_last_in_layer(entry_last_in_layer),
      .layer_fetched      (lil_issued_q),
      .slot_busy          (slot_busy_q),
      .in_layer           (in_layer),
      .layer_entries      (layer_entries),
      .candidate          (candidate),
      .eligible           (eligible),
      .run_len            (run_len),
      .run_whole          (run_whole),
      .pick_valid         (pick_valid),
      .pick               (pick),
      .pick_onehot        (pick_onehot),
      .pick_onward        (pick_onward)
  );

  // issue decision
  logic hold;
  logic conv_front;
  logic [PICK_W-1:0] slot_now;
  logic [WINDOW-1:0] now_onehot;
  // the layer sequence number of the chosen entry is not needed past the scan
  /* verilator lint_off UNUSEDSIGNAL */
  entry_t entry_now;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [1:0] quarter_now;
  logic opens_layer;
  logic opens_iter;
  logic [ITER_W-1:0] started_after;
  logic select_stop;
  mgz_stop_e select_cause;
  logic stall;
  logic issue_open;
  logic start_open;
  logic go;
  logic remove;
  logic [RUN_W-1:0] left_now;
  logic [RUN_W-1:0] pick_left;
  logic pick_fresh;
  logic last_quarter;
  mgz_issue_t issue_n;
  logic issue_n_layer_last;
  logic iter_end_now;
  logic iter_end_held_q;

  assign conv_front = iter_event && !iter_to_back && ldpc_seq_wb.converged && front_valid_q;
  // a table error stops the frame from the next cycle on, and its work is
  // squashed before it is reported, so an issue in the cycle of the error is
  // harmless; this keeps the table checks out of the issue path
  assign hold = squash_q | squash_n | conv_front;

  assign slot_now    = cont_q ? cont_slot_q : pick;
  assign quarter_now = cont_q ? quarter_q : 2'd0;
  assign last_quarter = (quarter_now == 2'(WORDS - 1));
  assign opens_layer = !layer_open_q;
  assign opens_iter  = opens_layer && (entry_now.layer == '0);
  assign started_after = front_q.started + ITER_W'(opens_iter && !cont_q);

  // a run and a pick both sit in the window's first slots, so the entry is
  // selected there by a one-hot rather than by the encoded slot
  always_comb begin
    entry_now = '0;
    for (int slot = 0; slot < WINDOW; slot++) begin
      now_onehot[slot] = cont_q ? (cont_slot_q == PICK_W'(slot)) : pick_onehot[slot];
      if (now_onehot[slot]) begin
        entry_now = entry_now | buf_q[slot];
      end
    end
  end

  // the stop is decided in the cycle after an iteration's last issue, so
  // that the next frame never waits on the group of the first circulant
  always_comb begin
    select_stop  = 1'b0;
    select_cause = STOP_CAP;
    if (iter_closed_q && (front_q.started != '0)) begin
      if (front_q.bypass) begin
        select_stop  = 1'b1;
        select_cause = STOP_NONE;
      end else if (front_q.started >= cap_q) begin
        select_stop  = 1'b1;
        select_cause = STOP_CAP;
      end else if (!pool_seq_slot_free && (front_q.started >= budget_q)) begin
        select_stop  = 1'b1;
        select_cause = STOP_BUDGET;
      end
    end
  end

  logic issue_layer_first;

  assign issue_layer_first = issue_n.layer_first && (quarter_now == 2'd0);

  mgz_seq_hazard #(
      .LANES (LANES),
      .GROUPS(GROUPS)
  ) u_hazard (
      .clk              (clk),
      .rst_n            (rst_n),
      .squash           (squash_q),
      .issue            (go),
      .issue_group      (issue_n.group),
      .issue_layer_first(issue_layer_first),
      .opens_layer      (opens_layer),
      .notice_write     (notice_write),
      .notice_group     (ldpc_seq_wb.group),
      .notice_layer_end (ldpc_seq_wb.layer_end),
      .busy             (busy),
      .busy_stay        (busy_stay),
      .full             (stall),
      .pend_q           (pend_q),
      .inflight_q       (inflight_q),
      .layers_inflight_q(layers_inflight_q)
  );

  // While the bit deinterleaver's chunk queue is backed up, a first touch,
  // which holds chunk writes to its slot, waits, so that the queue drains at
  // one chunk a cycle and never holds the input. Any untouched group in a
  // filled window slot holds the pick, keeping the scan's choice off this path.
  logic ft_hold_q;
  logic window_fresh;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ft_hold_q <= 1'b0;
    end else begin
      ft_hold_q <= bitdi_seq_ft_hold;
    end
  end

  assign window_fresh = slot_fresh != '0;
  assign issue_open = front_valid_q && running_q && !hold;
  assign start_open = !select_stop && !stall && !(ft_hold_q && window_fresh);
  assign go = issue_open && (cont_q || (pick_valid && start_open));
  assign remove = go && last_quarter;
  assign left_now = cont_q ? run_left_q : pick_left;

  // the picked run's length and first-touch flag through the one-hot
  always_comb begin
    pick_left  = '0;
    pick_fresh = 1'b0;
    for (int slot = 0; slot < WINDOW; slot++) begin
      if (pick_onehot[slot]) begin
        pick_left  = pick_left | (run_len[slot] - 1'b1);
        pick_fresh = pick_fresh | slot_fresh[slot];
      end
    end
  end

  always_comb begin
    issue_n = held_q;
    issue_n.quarter = quarter_now;
    if (quarter_now == 2'd0) begin
      issue_n.subslot      = front_q.subslot;
      issue_n.group        = entry_now.desc.group;
      issue_n.shift        = entry_now.desc.shift;
      issue_n.staircase    = entry_now.desc.staircase;
      issue_n.repeat_group = entry_now.desc.repeat_group;
      issue_n.copy         = front_q.bypass;
      issue_n.position     = entry_now.position;
      issue_n.layer        = entry_now.layer;
      issue_n.circ         = entry_now.circ;
      issue_n.ms_mode      = ms_mode_q;
      issue_n.ms_param     = ms_param_q;
      issue_n.layer_first  = opens_layer;
      issue_n.layer_last   = issue_n_layer_last;
      issue_n.run_last     = (left_now == '0);
      issue_n.first_iter   = (started_after == ITER_W'(1));
      // a first occurrence is always picked from the window's first slots,
      // and a run goes on with the flag of its first occurrence
      issue_n.first_touch  = cont_q ? held_q.first_touch : pick_fresh;
    end
    issue_n.iter_last = iter_end_now && last_quarter;
  end

  assign iter_end_now = (quarter_now == 2'd0) ?
      (issue_n_layer_last && (entry_now.final_desc || final_issued_q)) : iter_end_held_q;
  assign issue_n_layer_last = (layer_entries == BUF_W'(1)) &&
      (entry_now.desc.last_in_layer || lil_issued_q);

  // frame bookkeeping
  always_comb begin
    front_n        = front_q;
    back_n         = back_q;
    front_valid_n  = front_valid_q;
    back_valid_n   = back_valid_q;
    running_n      = running_q;
    err_squashed_n = err_squashed_q;
    squash_n       = 1'b0;
    front_halt     = 1'b0;
    report_n       = 1'b0;
    report_rec     = back_q;

    // a frame leaves for the back only after the stop decision, which comes
    // no earlier than its previous iteration's result, so the back frame
    // never has a speculative iteration to squash (a_back_no_speculation)
    if (iter_event) begin
      if (iter_to_back) begin
        back_n.done = back_q.done + 1'b1;
        back_n.converged = ldpc_seq_wb.converged;
      end else if (front_valid_q) begin
        front_n.done = front_q.done + 1'b1;
        front_n.converged = ldpc_seq_wb.converged;
        if (ldpc_seq_wb.converged) begin
          squash_n = front_q.started > front_n.done;
          front_n.started = front_n.done;
          front_n.stopped = 1'b1;
          running_n = 1'b0;
          front_halt = 1'b1;
        end
      end
    end

    if (hd_event) begin
      if (back_valid_q) begin
        back_n.hd_done = back_q.hd_done + 1'b1;
      end else begin
        front_n.hd_done = front_q.hd_done + 1'b1;
      end
    end

    if (table_error && running_q) begin
      front_n.err = 1'b1;
      front_n.stopped = 1'b1;
      running_n = 1'b0;
      front_halt = 1'b1;
    end

    if (select_stop && front_valid_q && running_q && !hold) begin
      front_n.stopped = 1'b1;
      front_n.cause = select_cause;
      running_n = 1'b0;
      front_halt = 1'b1;
    end

    if (go && !cont_q && opens_iter) begin
      front_n.started = started_after;
    end

    // a table error waits for the frame ahead, then clears its own work
    if (front_valid_q && front_q.err && !back_valid_q) begin
      if (!err_squashed_q) begin
        squash_n = 1'b1;
        err_squashed_n = 1'b1;
      end else begin
        report_n = 1'b1;
        report_rec = front_q;
        front_valid_n = 1'b0;
      end
    end else if (back_valid_q) begin
      if (back_n.stopped && (back_n.done == back_n.started) &&
          (back_n.hd_done == back_n.started)) begin
        report_n = 1'b1;
        report_rec = back_n;
        back_valid_n = 1'b0;
      end
    end else if (front_valid_q && front_n.stopped && !front_n.err) begin
      back_n = front_n;
      back_valid_n = 1'b1;
      front_valid_n = 1'b0;
    end

    if (accept) begin
      front_valid_n   = 1'b1;
      running_n       = 1'b1;
      err_squashed_n  = 1'b0;
      front_n         = '0;
      front_n.subslot = pool_seq_frame.subslot;
      front_n.stream  = pool_seq_frame.frame.stream;
      front_n.bypass  = pool_seq_frame.frame.bypass;
      front_n.cause   = STOP_CAP;
    end
  end

  assign seq_pool_ready = !front_valid_q && !squash_q;
  assign accept = pool_seq_valid && seq_pool_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      front_q        <= '0;
      back_q         <= '0;
      front_valid_q  <= 1'b0;
      back_valid_q   <= 1'b0;
      running_q      <= 1'b0;
      err_squashed_q <= 1'b0;
      squash_q       <= 1'b0;
    end else begin
      front_q        <= front_n;
      back_q         <= back_n;
      front_valid_q  <= front_valid_n;
      back_valid_q   <= back_valid_n;
      running_q      <= running_n;
      err_squashed_q <= err_squashed_n;
      squash_q       <= squash_n;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      cap_q <= offer_cap;
      budget_q <= pool_seq_frame.frame.iter_budget;
      ms_mode_q <= pool_seq_frame.frame.code.ms_mode;
      ms_param_q <= pool_seq_frame.frame.code.ms_param;
    end
  end

  // descriptor fetch; a frame whose descriptors were fetched ahead, behind
  // the last pass of the frame before, is adopted instead of started
  logic fetch_chained;
  logic fetch_adopt;
  logic fetch_stop;
  logic halt_keep;
  logic fetch_start;

  assign offer_cap = (pool_seq_frame.frame.iter_cap == '0) ? ITER_W'(1) :
      pool_seq_frame.frame.iter_cap;
  assign halt_keep = fetch_chained && select_stop && front_valid_q && running_q && !hold &&
      (front_q.bypass || (front_q.started >= cap_q));
  assign fetch_start = accept & ~fetch_chained;
  assign fetch_adopt = accept & fetch_chained;
  assign fetch_stop = front_halt & ~halt_keep;
  assign fetch_allow = (buf_count_q + BUF_W'(fetch_inflight)) < BUF_W'(BUF_DEPTH);

  mgz_seq_fetch #(
      .GROUPS(GROUPS)
  ) u_fetch (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .start                 (fetch_start),
      .stop                  (fetch_stop),
      .allow                 (fetch_allow),
      .adopt                 (fetch_adopt),
      .take                  (accept),
      .next_valid            (pool_seq_valid),
      .next_bypass           (pool_seq_frame.frame.bypass),
      .next_base             (pool_seq_frame.frame.code.desc_base),
      .next_count            (pool_seq_frame.frame.code.desc_count),
      .next_layers           (pool_seq_frame.frame.code.layers),
      .next_short            (pool_seq_frame.frame.is_short),
      .next_cap              (offer_cap),
      .chained               (fetch_chained),
      .seq_regs_desc_rd_valid(seq_regs_desc_rd_valid),
      .seq_regs_desc_rd_addr (seq_regs_desc_rd_addr),
      .regs_seq_desc_rd_data (regs_seq_desc_rd_data),
      .inflight              (fetch_inflight),
      .arrive_any            (arrive_any),
      .arrive_valid          (arrive_valid),
      .arrive_desc           (arrive_entry.desc),
      .arrive_circ           (arrive_entry.circ),
      .arrive_layer          (arrive_entry.layer),
      .arrive_lseq           (arrive_entry.lseq),
      .arrive_position       (arrive_entry.position),
      .arrive_final          (arrive_entry.final_desc),
      .table_error           (table_error)
  );

  // window storage: the issued entry leaves and the rest close up behind it
  logic flush;
  logic window_flush;
  logic cont_last;
  logic [BUF_DEPTH-1:0] slot_shift;
  logic [BUF_DEPTH-1:0] arrive_moved;
  logic [BUF_DEPTH-1:0] arrive_kept;

  assign flush        = front_halt | accept;
  assign window_flush = fetch_stop | fetch_start;
  assign cont_last    = (quarter_q == 2'(WORDS - 1));

  // The shift enable of a slot is remove && (slot >= slot_now), rebuilt from
  // the scan's masks and from flops so that neither the encoded slot nor go
  // sits ahead of it. The arrival slot, buf_count_q - remove, is folded into
  // the data of both outcomes, which is exact because the issued entry always
  // sits in a filled slot (a_issue_filled). The last slot has nothing to
  // move up and holds.
  always_comb begin
    for (int slot = 0; slot < BUF_DEPTH; slot++) begin
      logic pick_from;
      logic cont_from;
      pick_from = (slot < WINDOW) ? pick_onward[slot%WINDOW] : pick_valid;
      cont_from = (slot >= WINDOW) || (PICK_W'(slot) >= cont_slot_q);
      slot_shift[slot] = issue_open &&
          (cont_q ? (cont_last && cont_from) : ((WORDS == 1) && start_open && pick_from));
      arrive_moved[slot] = arrive_any && (BUF_W'(slot + 1) == buf_count_q);
      arrive_kept[slot] = arrive_any && (BUF_W'(slot) == buf_count_q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_count_q <= '0;
    end else if (window_flush) begin
      buf_count_q <= '0;
    end else begin
      buf_count_q <= buf_count_q - BUF_W'(remove) + BUF_W'(arrive_valid);
    end
  end

  // entries written in a flush cycle, and those that fail the table checks,
  // are dropped by the count, which keeps the checks off the storage enables
  always_ff @(posedge clk) begin
    for (int slot = 0; slot < BUF_DEPTH; slot++) begin
      if (slot_shift[slot]) begin
        if (arrive_moved[slot]) begin
          buf_q[slot] <= arrive_entry;
        end else if (slot + 1 < BUF_DEPTH) begin
          buf_q[slot] <= buf_q[(slot+1)%BUF_DEPTH];
        end
      end else if (arrive_kept[slot]) begin
        buf_q[slot] <= arrive_entry;
      end
    end
  end

  // busy and untouched flags of the window's first slots, registered so that
  // the group lookups stay out of the issue loop; each slot takes the flags
  // of the entry that it holds in the next cycle, as the storage above moves
  // it
  logic [WINDOW:0] source_busy;
  logic arrive_busy;
  logic [WINDOW-1:0] slot_busy_n;
  logic touch_now;
  logic touch_pending_q;
  logic [WINDOW:0] source_untouched;
  logic arrive_untouched;
  logic [WINDOW-1:0] slot_untouched_n;

  // An entry meets the issued group when go && group == issue_n.group. The
  // groups are compared pairwise from flops and the pick's one-hot selects
  // the comparison, and a run compares with its own group, so that the
  // entry_now select stays off this path.
  logic [GROUP_W-1:0] run_group;
  logic [WINDOW:0][WINDOW-1:0] group_same;
  logic [WINDOW-1:0] arrive_same;
  logic [WINDOW:0] source_hit;
  logic arrive_hit;

  assign run_group = (quarter_q == 2'd0) ? buf_q[cont_slot_q].desc.group : held_q.group;
  assign touch_now = !(flush || squash_q) && (quarter_now == 2'd0);

  always_comb begin
    for (int slot = 0; slot <= WINDOW; slot++) begin
      for (int other = 0; other < WINDOW; other++) begin
        if (other < slot) begin
          group_same[slot][other] = (buf_q[slot].desc.group == buf_q[other].desc.group);
        end else begin
          group_same[slot][other] = (slot == other);
        end
      end
    end
    for (int slot = 0; slot < WINDOW; slot++) begin
      for (int other = slot + 1; other < WINDOW; other++) begin
        group_same[slot][other] = group_same[other][slot];
      end
      arrive_same[slot] = (arrive_entry.desc.group == buf_q[slot].desc.group);
    end

    for (int slot = 0; slot <= WINDOW; slot++) begin
      source_hit[slot] = issue_open && (cont_q ? (buf_q[slot].desc.group == run_group) :
          (start_open && ((pick_onehot & group_same[slot]) != '0)));
      source_busy[slot] = busy_stay[buf_q[slot].desc.group] || source_hit[slot];
      source_untouched[slot] = accept || (!touched_span[buf_q[slot].desc.group] &&
          !(touch_pending_q && (buf_q[slot].desc.group == issue_q.group)) &&
          !(touch_now && source_hit[slot]));
    end
    arrive_hit = issue_open && (cont_q ? (arrive_entry.desc.group == run_group) :
        (start_open && ((pick_onehot & arrive_same) != '0)));
    arrive_busy = busy_stay[arrive_entry.desc.group] || arrive_hit;
    arrive_untouched = accept || (!touched_span[arrive_entry.desc.group] &&
        !(touch_pending_q && (arrive_entry.desc.group == issue_q.group)) &&
        !(touch_now && arrive_hit));

    for (int slot = 0; slot < WINDOW; slot++) begin
      if (slot_shift[slot]) begin
        slot_busy_n[slot] = arrive_moved[slot] ? arrive_busy : source_busy[slot+1];
        slot_untouched_n[slot] = arrive_moved[slot] ? arrive_untouched : source_untouched[slot+1];
      end else begin
        slot_busy_n[slot] = arrive_kept[slot] ? arrive_busy : source_busy[slot];
        slot_untouched_n[slot] = arrive_kept[slot] ? arrive_untouched : source_untouched[slot];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_busy_q      <= '0;
      slot_untouched_q <= '0;
    end else begin
      slot_busy_q      <= slot_busy_n;
      slot_untouched_q <= slot_untouched_n;
    end
  end

  // A first-quarter issue marks its group touched a cycle later, from the
  // output register, which keeps go off the enables of the touched flags.
  // The readers above add the pending mark.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      touch_pending_q <= 1'b0;
      touched_q       <= '0;
    end else begin
      touch_pending_q <= go && touch_now;
      if (accept) begin
        touched_q <= '0;
      end else if (touch_pending_q) begin
        touched_q[issue_q.group] <= 1'b1;
      end
    end
  end

  // issue state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cont_q         <= 1'b0;
      cont_slot_q    <= '0;
      quarter_q      <= '0;
      run_left_q     <= '0;
      layer_open_q   <= 1'b0;
      lil_issued_q   <= 1'b0;
      final_issued_q <= 1'b0;
      iter_closed_q  <= 1'b0;
    end else if (flush || squash_q) begin
      cont_q         <= 1'b0;
      quarter_q      <= '0;
      layer_open_q   <= 1'b0;
      lil_issued_q   <= 1'b0;
      final_issued_q <= 1'b0;
      iter_closed_q  <= 1'b0;
    end else if (go) begin
      cont_slot_q <= slot_now;
      if (!last_quarter) begin
        cont_q    <= 1'b1;
        quarter_q <= quarter_now + 1'b1;
        if (!cont_q) begin
          run_left_q <= left_now;
        end
      end else begin
        cont_q     <= (left_now != '0);
        quarter_q  <= '0;
        run_left_q <= left_now - 1'b1;
      end
      if (quarter_now == 2'd0) begin
        layer_open_q  <= 1'b1;
        iter_closed_q <= 1'b0;
      end
      if (remove) begin
        iter_closed_q <= iter_end_now;
        if (issue_n.layer_last) begin
          layer_open_q   <= 1'b0;
          lil_issued_q   <= 1'b0;
          final_issued_q <= 1'b0;
        end else begin
          lil_issued_q   <= lil_issued_q | entry_now.desc.last_in_layer;
          final_issued_q <= final_issued_q | entry_now.final_desc;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (go) begin
      held_q          <= issue_n;
      iter_end_held_q <= iter_end_now;
    end
  end

  // outputs
  logic issue_valid_q;

  // A first-touch run reads the pool once, in its first cycle. The later
  // quarters and repeats of the run take the same group, which the pool holds.
  logic ft_read_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_valid_q <= 1'b0;
      ft_read_q     <= 1'b0;
    end else begin
      issue_valid_q <= go;
      ft_read_q     <= go && !cont_q && issue_n.first_touch;
    end
  end

  always_ff @(posedge clk) begin
    if (go) begin
      issue_q <= issue_n;
    end
  end

  assign seq_ldpc_issue_valid = issue_valid_q;
  assign seq_ldpc_issue = issue_q;
  assign seq_ldpc_squash = squash_q;
  assign seq_pool_ft_valid = issue_valid_q & issue_q.first_touch;
  assign seq_pool_ft_read = ft_read_q;
  assign seq_pool_ft_subslot = issue_q.subslot;
  assign seq_pool_ft_group = issue_q.group;
  assign seq_regs_idle = !front_valid_q && !back_valid_q && (inflight_q == '0) && !issue_valid_q;

  mgz_seq_report u_report (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .report                (report_n),
      .report_subslot        (report_rec.subslot),
      .report_stream         (report_rec.stream),
      .report_err            (report_rec.err),
      .report_bypass         (report_rec.bypass),
      .report_converged      (report_rec.converged),
      .report_cause          (report_rec.cause),
      .report_started        (report_rec.started),
      .table_error           (table_error & running_q),
      .seq_pool_decoded_valid(seq_pool_decoded_valid),
      .seq_pool_decoded      (seq_pool_decoded),
      .seq_regs_evt          (seq_regs_evt),
      .seq_regs_err          (seq_regs_err)
  );

endmodule
