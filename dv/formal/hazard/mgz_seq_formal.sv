// a harness reads only the outputs that its properties need, and holds reset
// for the first cycle through an initial value, which the formal tools honour
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off PROCASSINIT */
/* verilator lint_off SYNCASYNCNET */
module mgz_seq_formal
  import mgz_pkg::*;
#(
    parameter int unsigned LANES = 90,
    parameter int unsigned DESC_ENTRIES = 8,
    parameter int unsigned DESC_MAX = 4,
    parameter int unsigned WB_DEPTH = 16,
    parameter int unsigned GROUPS_USED = 4,
    parameter int unsigned ITER_MAX = 3,
    parameter bit ITERATION_HELPERS = 1'b0,
    localparam int unsigned WORDS = CIRC_SIZE / LANES,
    localparam int unsigned DESC_IDX_W = $clog2(DESC_ENTRIES),
    localparam int unsigned WB_PTR_W = $clog2(WB_DEPTH),
    localparam int unsigned HD_LATENCY = 4,
    localparam int unsigned BUF_W = 4,
    localparam int unsigned BUF_DEPTH = 8,
    localparam int unsigned WINDOW = 4,
    localparam int unsigned RUN_MAX = 4
) (
    input logic            clk,
    input logic            rst_n,
    input logic            pool_seq_valid,
    input mgz_slot_frame_t pool_seq_frame,
    input logic            pool_seq_slot_free,
    input logic            env_write,
    input logic            env_converged
);

  logic seq_pool_ready;
  // the chunk queue's first-touch hold only delays an issue, and the
  // proofs leave it off
  logic bitdi_seq_ft_hold;
  logic seq_pool_ft_valid;
  logic seq_pool_ft_read;
  logic [SUBSLOT_W-1:0] seq_pool_ft_subslot;
  logic [GROUP_W-1:0] seq_pool_ft_group;
  logic seq_pool_decoded_valid;
  mgz_decoded_t seq_pool_decoded;
  logic seq_regs_desc_rd_valid;
  logic [DESC_ADDR_W-1:0] seq_regs_desc_rd_addr;
  mgz_desc_t regs_seq_desc_rd_data;
  mgz_stat_evt_t [1:0] seq_regs_evt;
  mgz_err_t seq_regs_err;
  logic seq_regs_idle;
  logic seq_ldpc_issue_valid;
  mgz_issue_t seq_ldpc_issue;
  logic seq_ldpc_squash;
  logic ldpc_seq_wb_valid;
  mgz_writeback_t ldpc_seq_wb;

  assign bitdi_seq_ft_hold = 1'b0;

  mgz_seq #(
      .LANES (LANES),
      .GROUPS(GROUPS_USED)
  ) u_seq (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .pool_seq_valid        (pool_seq_valid),
      .pool_seq_frame        (pool_seq_frame),
      .seq_pool_ready        (seq_pool_ready),
      .pool_seq_slot_free    (pool_seq_slot_free),
      .bitdi_seq_ft_hold     (bitdi_seq_ft_hold),
      .seq_pool_ft_valid     (seq_pool_ft_valid),
      .seq_pool_ft_read      (seq_pool_ft_read),
      .seq_pool_ft_subslot   (seq_pool_ft_subslot),
      .seq_pool_ft_group     (seq_pool_ft_group),
      .seq_pool_decoded_valid(seq_pool_decoded_valid),
      .seq_pool_decoded      (seq_pool_decoded),
      .seq_regs_desc_rd_valid(seq_regs_desc_rd_valid),
      .seq_regs_desc_rd_addr (seq_regs_desc_rd_addr),
      .regs_seq_desc_rd_data (regs_seq_desc_rd_data),
      .seq_regs_evt          (seq_regs_evt),
      .seq_regs_err          (seq_regs_err),
      .seq_regs_idle         (seq_regs_idle),
      .seq_ldpc_issue_valid  (seq_ldpc_issue_valid),
      .seq_ldpc_issue        (seq_ldpc_issue),
      .seq_ldpc_squash       (seq_ldpc_squash),
      .ldpc_seq_wb_valid     (ldpc_seq_wb_valid),
      .ldpc_seq_wb           (ldpc_seq_wb)
  );

  // reset in the first cycle only
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  // decode queue: a frame on offer stays until taken, and its code fits the
  // small descriptor store below
  logic offer_q;
  mgz_slot_frame_t offer_frame_q;

  always_ff @(posedge clk) begin
    offer_q       <= rst_n && pool_seq_valid && !seq_pool_ready;
    offer_frame_q <= pool_seq_frame;
  end

  always_comb begin
    assume (rst_n == started_q);
    if (offer_q) begin
      assume (pool_seq_valid);
      assume (pool_seq_frame == offer_frame_q);
    end
    assume (pool_seq_frame.frame.code.desc_count <= (DESC_ADDR_W + 1)'(DESC_MAX));
    assume (32'(pool_seq_frame.frame.code.desc_base) + 32'(pool_seq_frame.frame.code.desc_count) <=
            DESC_ENTRIES);
    assume (pool_seq_frame.frame.iter_cap <= ITER_W'(ITER_MAX));
    assume (pool_seq_frame.frame.iter_budget <= ITER_W'(ITER_MAX));
  end

  // fields that only ride along with a circulant are held at zero so that the
  // solver spends its effort on the control
  always_comb begin
    assume (pool_seq_frame.frame.index == '0);
    assume (pool_seq_frame.frame.modcod == '0);
    assume (pool_seq_frame.frame.noise_scale == '0);
    assume (pool_seq_frame.frame.code.n_bch == '0);
    assume (pool_seq_frame.frame.code.k_bch == '0);
    assume (pool_seq_frame.frame.code.ms_param == '0);
  end

  // descriptor store: constant contents, two cycles of read latency
  mgz_desc_t [DESC_ENTRIES-1:0] desc_store_q;
  logic [1:0][DESC_IDX_W-1:0] desc_addr_q;

  always_ff @(posedge clk) begin
    desc_store_q <= desc_store_q;
    desc_addr_q  <= {desc_addr_q[0], DESC_IDX_W'(seq_regs_desc_rd_addr)};
  end

  assign regs_seq_desc_rd_data = desc_store_q[desc_addr_q[1]];

  // a few groups, so that circulants meet on them
  for (genvar entry = 0; entry < DESC_ENTRIES; entry++) begin : g_desc
    always_comb begin
      assume (desc_store_q[entry].group < GROUP_W'(GROUPS_USED));
      assume (desc_store_q[entry].shift == '0);
    end
  end

  // write-back environment: every issue gets one write notice, in issue
  // order, at any time after its whole layer has issued; the write lands one
  // cycle after its notice, and a squash drops everything not yet landed
  typedef struct packed {
    logic [GROUP_W-1:0] group;
    logic layer_end;
    logic iter_end;
    logic tag;
  } wb_entry_t;

  // every frame taken flips the tag, and each write carries the tag of its
  // frame, so that the iteration ends of the front and back frames can be
  // counted apart
  logic tag_q;
  logic issue_tag_q;
  logic done_tag_q;
  logic open_q;

  wb_entry_t [WB_DEPTH-1:0] wb_fifo_q;
  logic [WB_PTR_W-1:0] wb_head_q;
  logic [WB_PTR_W-1:0] wb_tail_q;
  logic [WB_PTR_W:0] wb_count_q;
  logic [WB_PTR_W:0] wb_layers_q;
  wb_entry_t wb_head;
  wb_entry_t wb_push;
  logic wb_notice;
  logic wr_valid_q;
  wb_entry_t wr_entry_q;
  logic wr_commit;
  logic iter_done_q;
  logic [HD_LATENCY-1:0] hd_line_q;

  always_ff @(posedge clk) begin
    if (u_seq.accept) begin
      tag_q <= !tag_q;
    end
    if (u_seq.go) begin
      issue_tag_q <= tag_q;
    end
    done_tag_q <= wr_entry_q.tag;
  end

  assign wb_head = wb_fifo_q[wb_head_q];
  assign wb_push.group = seq_ldpc_issue.group;
  assign wb_push.layer_end = seq_ldpc_issue.layer_last && (seq_ldpc_issue.quarter == 2'(WORDS - 1));
  assign wb_push.iter_end = seq_ldpc_issue.iter_last;
  assign wb_push.tag = issue_tag_q;
  assign wb_notice = env_write && (wb_count_q != '0) && (wb_layers_q != '0) && !seq_ldpc_squash;
  assign wr_commit = wr_valid_q && !seq_ldpc_squash;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_head_q   <= '0;
      wb_tail_q   <= '0;
      wb_count_q  <= '0;
      wb_layers_q <= '0;
      wr_valid_q  <= 1'b0;
      iter_done_q <= 1'b0;
      hd_line_q   <= '0;
    end else begin
      hd_line_q <= {hd_line_q[HD_LATENCY-2:0], wr_commit && wr_entry_q.iter_end};
      if (seq_ldpc_squash) begin
        wb_head_q   <= '0;
        wb_tail_q   <= '0;
        wb_count_q  <= '0;
        wb_layers_q <= '0;
        wr_valid_q  <= 1'b0;
        iter_done_q <= 1'b0;
      end else begin
        if (seq_ldpc_issue_valid) begin
          wb_tail_q <= wb_tail_q + 1'b1;
        end
        if (wb_notice) begin
          wb_head_q <= wb_head_q + 1'b1;
        end
        wb_count_q <= wb_count_q + (WB_PTR_W + 1)'(seq_ldpc_issue_valid) -
            (WB_PTR_W + 1)'(wb_notice);
        wb_layers_q <= wb_layers_q + (WB_PTR_W + 1)'(seq_ldpc_issue_valid && wb_push.layer_end) -
            (WB_PTR_W + 1)'(wb_notice && wb_head.layer_end);
        wr_valid_q <= wb_notice;
        iter_done_q <= wr_commit && wr_entry_q.iter_end;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (seq_ldpc_issue_valid) begin
      wb_fifo_q[wb_tail_q] <= wb_push;
    end
    if (wb_notice) begin
      wr_entry_q <= wb_head;
    end
  end

  always_comb begin
    ldpc_seq_wb           = '0;
    ldpc_seq_wb.write     = wb_notice;
    ldpc_seq_wb.group     = wb_head.group;
    ldpc_seq_wb.layer_end = wb_head.layer_end;
    ldpc_seq_wb.iter_done = iter_done_q;
    ldpc_seq_wb.converged = env_converged;
    ldpc_seq_wb.hd_done   = hd_line_q[HD_LATENCY-1];
    ldpc_seq_wb_valid     = wb_notice || iter_done_q || hd_line_q[HD_LATENCY-1];
  end

  // writes of one watched group that have not landed yet
  logic [GROUP_W-1:0] watch_group_q;
  logic [WB_PTR_W:0] watch_pending_q;
  logic watch_issue;
  logic watch_land;

  always_ff @(posedge clk) begin
    watch_group_q <= watch_group_q;
  end

  always_comb begin
    assume (watch_group_q < GROUP_W'(GROUPS_USED));
  end

  assign watch_issue = seq_ldpc_issue_valid && (seq_ldpc_issue.group == watch_group_q);
  assign watch_land  = wr_commit && (wr_entry_q.group == watch_group_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_pending_q <= '0;
    end else if (seq_ldpc_squash) begin
      watch_pending_q <= '0;
    end else begin
      watch_pending_q <= watch_pending_q + (WB_PTR_W + 1)'(watch_issue) -
          (WB_PTR_W + 1)'(watch_land);
    end
  end

  // the run now issuing: a first occurrence at quarter 0 and what follows it
  // of the same group
  logic run_start;
  logic [GROUP_W-1:0] run_group_q;
  logic [WB_PTR_W:0] run_issued_q;
  logic issue_last_q;

  assign run_start = (seq_ldpc_issue.quarter == '0) && !seq_ldpc_issue.repeat_group;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_issued_q <= '0;
      issue_last_q <= 1'b0;
    end else begin
      issue_last_q <= seq_ldpc_issue_valid;
      if (seq_ldpc_issue_valid) begin
        run_issued_q <= run_start ? (WB_PTR_W + 1)'(1) : run_issued_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (seq_ldpc_issue_valid && run_start) begin
      run_group_q <= seq_ldpc_issue.group;
    end
  end

  // links between the sequencer's counters and the write-back environment
  logic last_held_q;
  logic [WB_PTR_W:0] fifo_watch;

  always_comb begin
    fifo_watch = '0;
    for (int k = 0; k < WB_DEPTH; k++) begin
      if (((WB_PTR_W + 1)'(k) < wb_count_q) &&
          (wb_fifo_q[WB_PTR_W'(wb_head_q + WB_PTR_W'(k))].group == watch_group_q)) begin
        fifo_watch = fifo_watch + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      i_fifo_count : assert (wb_count_q <= (WB_PTR_W + 1)'(WB_DEPTH));
      i_fifo_tail : assert (wb_tail_q == WB_PTR_W'(wb_head_q + WB_PTR_W'(wb_count_q)));
      i_watch_link :
      assert (watch_pending_q == fifo_watch + (WB_PTR_W + 1)'(wr_valid_q &&
              (wr_entry_q.group == watch_group_q)));
      i_pend_link :
      assert ((WB_PTR_W + 1)'(u_seq.pend_q[watch_group_q]) == fifo_watch +
              (WB_PTR_W + 1)'(watch_issue));
      // a run in progress continues the circulant or the group that it
      // issued last
      i_quarter_range : assert (32'(u_seq.quarter_q) < WORDS);
      if (!u_seq.cont_q) begin
        i_quarter_idle : assert (u_seq.quarter_q == '0);
      end else begin
        i_cont_slot : assert (BUF_W'(u_seq.cont_slot_q) < u_seq.buf_count_q);
        i_cont_group :
        assert ((u_seq.buf_q[u_seq.cont_slot_q].desc.group == u_seq.held_q.group) &&
                (u_seq.held_q.group == seq_ldpc_issue.group));
        if (u_seq.quarter_q == '0) begin
          i_cont_repeat : assert (u_seq.buf_q[u_seq.cont_slot_q].desc.repeat_group);
        end
      end
      i_inflight_link :
      assert ((WB_PTR_W + 1)'(u_seq.inflight_q) == wb_count_q +
              (WB_PTR_W + 1)'(seq_ldpc_issue_valid));
    end
  end

  // the rest of a run waits in the window behind the entry now issuing
  for (genvar offset = 0; offset < RUN_MAX; offset++) begin : g_run_rest
    logic [4:0] slot;

    assign slot = 5'(u_seq.cont_slot_q) + 5'(offset);

    always_ff @(posedge clk) begin
      if (rst_n && u_seq.cont_q &&
          ((offset == 0) ? (u_seq.quarter_q == '0) : (4'(offset) <= u_seq.run_left_q))) begin
        i_run_rest :
        assert ((slot < 5'(u_seq.buf_count_q)) && u_seq.buf_q[slot[2:0]].desc.repeat_group &&
                (u_seq.buf_q[slot[2:0]].desc.group == u_seq.held_q.group));
      end
    end
  end

  // a run in progress was whole in the window when it started: its last
  // entry closes the layer, the entry behind it is no repeat, or the layer's
  // LAST_IN_LAYER entry had issued before it
  logic [4:0] run_tail;

  assign run_tail = 5'(u_seq.cont_slot_q) + 5'(u_seq.run_left_q);

  always_ff @(posedge clk) begin
    if (rst_n && u_seq.cont_q) begin
      i_run_whole :
      assert ((run_tail < 5'(u_seq.buf_count_q)) &&
              (u_seq.buf_q[run_tail[2:0]].desc.last_in_layer || u_seq.lil_issued_q ||
               ((run_tail + 5'd1 < 5'(u_seq.buf_count_q)) &&
                !u_seq.buf_q[3'(run_tail + 5'd1)].desc.repeat_group)));
    end
  end

  // a first occurrence of the open layer that waits for the entry behind it
  // has one on its way, or belongs to a frame fetched ahead whose table
  // error ends it
  for (genvar slot = 0; slot < WINDOW; slot++) begin : g_wait_fed
    always_ff @(posedge clk) begin
      if (rst_n && u_seq.front_valid_q && u_seq.running_q && (BUF_W'(slot) < u_seq.buf_count_q) &&
          u_seq.in_layer[slot] && !u_seq.buf_q[slot].desc.repeat_group &&
          !u_seq.run_whole[slot]) begin
        i_wait_fed :
        assert ((u_seq.u_fetch.active_q && !u_seq.u_fetch.ended_q) ||
                (u_seq.fetch_inflight != '0) || u_seq.u_fetch.fault_pending_q ||
                u_seq.u_fetch.start_error_q);
      end
    end
  end

  always_ff @(posedge clk) begin
    // a stopped frame leaves the window and the fetch idle, unless the next
    // frame's descriptors are being fetched ahead
    if (rst_n && (u_seq.squash_q || !u_seq.running_q)) begin
      i_issue_idle : assert (!u_seq.cont_q);
    end
    if (rst_n && (u_seq.squash_q || !u_seq.running_q) && !u_seq.fetch_chained) begin
      i_window_idle : assert (u_seq.buf_count_q == '0);
    end
    if (rst_n && !u_seq.running_q && !u_seq.fetch_chained) begin
      i_fetch_idle : assert (!u_seq.u_fetch.active_q && (u_seq.u_fetch.pipe_valid_q == '0));
    end
    if (rst_n && u_seq.front_valid_q && (u_seq.front_q.stopped || u_seq.front_q.err)) begin
      i_stopped_idle : assert (!u_seq.running_q);
    end
    if (rst_n) begin
      i_window_room : assert (32'(u_seq.buf_count_q) + 32'(u_seq.fetch_inflight) <= BUF_DEPTH);
    end
    // a run issues only when whole, so the last arrival leaves the window
    // only at the end of a layer, and no repeat can follow it
    if (ITERATION_HELPERS && rst_n &&
        (u_seq.u_fetch.active_q || (u_seq.u_fetch.pipe_valid_q != '0)) &&
        (!last_held_q || (u_seq.buf_count_q == '0))) begin
      i_window_layer_start : assert (u_seq.u_fetch.layer_start_q);
    end
    if (rst_n && (u_seq.buf_count_q != '0) && last_held_q) begin
      i_window_last :
      assert (u_seq.buf_q[3'(u_seq.buf_count_q-1'b1)].desc.group == u_seq.u_fetch.previous_group_q);
    end
  end

  // the last arrival is still the window's last entry until it issues
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_held_q <= 1'b0;
    end else if (u_seq.arrive_valid) begin
      last_held_q <= 1'b1;
    end else if (u_seq.remove && (4'(u_seq.slot_now) + 4'd1 == u_seq.buf_count_q)) begin
      last_held_q <= 1'b0;
    end
  end

  // the registered busy and untouched flags of a window slot in use are
  // those of its group, and every group in the window or at issue lies in
  // range
  for (genvar slot = 0; slot < WINDOW; slot++) begin : g_slot_busy
    always_ff @(posedge clk) begin
      if (rst_n && (BUF_W'(slot) < u_seq.buf_count_q)) begin
        i_slot_busy_link :
        assert (u_seq.slot_busy_q[slot] == u_seq.busy[u_seq.buf_q[slot].desc.group]);
        i_slot_untouched_link :
        assert (u_seq.slot_untouched_q[slot] ==
                !(u_seq.touched_span[u_seq.buf_q[slot].desc.group] || (u_seq.touch_pending_q &&
                  (u_seq.issue_q.group == u_seq.buf_q[slot].desc.group))));
      end
    end
  end

  // the window's storage relies on the issued entry sitting in a filled slot
  always_ff @(posedge clk) begin
    if (rst_n && u_seq.go) begin
      i_issue_filled : assert (BUF_W'(u_seq.slot_now) < u_seq.buf_count_q);
    end
  end

  for (genvar entry = 0; entry < BUF_DEPTH; entry++) begin : g_group_range
    always_ff @(posedge clk) begin
      if (rst_n && (BUF_W'(entry) < u_seq.buf_count_q)) begin
        i_window_group_range : assert (u_seq.buf_q[entry].desc.group < GROUP_W'(GROUPS_USED));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && seq_ldpc_issue_valid) begin
      a_issue_group_range : assert (seq_ldpc_issue.group < GROUP_W'(GROUPS_USED));
    end
  end

  // a chained frame's first descriptor meets the parameters of its chain
  always_ff @(posedge clk) begin
    if (rst_n && u_seq.u_fetch.arrive && u_seq.u_fetch.arrive_first) begin
      a_arrive_params :
      assert ((u_seq.u_fetch.arrive_bypass_q == u_seq.u_fetch.pending_bypass_q) &&
              (u_seq.u_fetch.arrive_last_q == u_seq.u_fetch.pending_last_q) &&
              (u_seq.u_fetch.layers_q == u_seq.u_fetch.pending_layers_q) &&
              (u_seq.u_fetch.groups_q == u_seq.u_fetch.pending_groups_q));
    end
  end

  // a repeated occurrence follows its group in the window, unless its run
  // has started
  for (genvar entry = 0; entry < BUF_DEPTH; entry++) begin : g_window
    always_ff @(posedge clk) begin
      if (rst_n && (BUF_W'(entry) < u_seq.buf_count_q) && u_seq.buf_q[entry].desc.repeat_group &&
          !(u_seq.cont_q && (u_seq.cont_slot_q == 3'(entry)))) begin
        i_window_repeat :
        assert ((entry != 0) &&
                (u_seq.buf_q[entry].desc.group == u_seq.buf_q[(entry+BUF_DEPTH-1)%BUF_DEPTH].desc.group));
      end
    end
  end

  // reach: a frame waits on the write of the frame before it, a repeat
  // issues, and a squash drops writes in flight
  logic [SUBSLOT_W-1:0] watch_subslot_q;
  logic watch_seen_q;
  logic [2:0] watch_busy_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_seen_q <= 1'b0;
      watch_busy_q <= '0;
    end else begin
      watch_busy_q <= {watch_busy_q[1:0], watch_pending_q != '0};
      if (watch_issue) begin
        watch_seen_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (watch_issue) begin
      watch_subslot_q <= seq_ldpc_issue.subslot;
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      c_frame_wait :
      cover (watch_issue && run_start && watch_seen_q && (watch_busy_q != '0) &&
             (seq_ldpc_issue.subslot != watch_subslot_q));
      c_repeat : cover (seq_ldpc_issue_valid && seq_ldpc_issue.repeat_group);
      c_squash : cover (seq_ldpc_squash && (wb_count_q != '0));
      c_ahead : cover (u_seq.fetch_adopt && (u_seq.buf_count_q != '0));
      c_back_pending : cover (u_seq.back_valid_q && (u_seq.back_q.started != u_seq.back_q.done));
      // an entry goes with nothing behind it after its layer's LAST_IN_LAYER
      c_strand :
      cover (u_seq.go && !u_seq.cont_q && u_seq.lil_issued_q &&
             (5'(u_seq.pick) + 5'(u_seq.run_len[u_seq.pick[1:0]]) == 5'(u_seq.buf_count_q)));
    end
  end

  // helper invariants for k-induction on the iteration structure, which
  // only the induction tasks elaborate because they triple the bounded runs
  if (ITERATION_HELPERS) begin : g_iteration
    for (genvar entry = 0; entry < WB_DEPTH; entry++) begin : g_fifo_group
      always_ff @(posedge clk) begin
        if (rst_n && ((WB_PTR_W + 1)'(entry) < wb_count_q)) begin
          i_fifo_group_range :
          assert (wb_fifo_q[WB_PTR_W'(wb_head_q+WB_PTR_W'(entry))].group < GROUP_W'(GROUPS_USED));
        end
      end
    end

    // iteration ends in the write-back pipeline, by tag
    logic [WB_PTR_W:0] ends_front;
    logic [WB_PTR_W:0] ends_other;
    logic [WB_PTR_W:0] ends_queued;
    logic [GROUP_W-1:0] ends_queued_group;
    logic ends_issued;
    logic ends_landing;
    logic ends_reported;
    logic [WB_PTR_W:0] ends_back;

    assign ends_issued = seq_ldpc_issue_valid && seq_ldpc_issue.iter_last && (issue_tag_q == tag_q);
    assign ends_landing = wr_valid_q && wr_entry_q.iter_end && (wr_entry_q.tag == tag_q);
    assign ends_reported = iter_done_q && (done_tag_q == tag_q);
    assign ends_back = u_seq.front_valid_q ? ends_other : ends_front;

    always_comb begin
      ends_queued = '0;
      ends_other = '0;
      ends_queued_group = '0;
      for (int k = 0; k < WB_DEPTH; k++) begin
        if (((WB_PTR_W + 1)'(k) < wb_count_q) && wb_fifo_q[WB_PTR_W'(wb_head_q + WB_PTR_W'(k))].iter_end)
          begin
          if (wb_fifo_q[WB_PTR_W'(wb_head_q+WB_PTR_W'(k))].tag == tag_q) begin
            ends_queued = ends_queued + 1'b1;
            ends_queued_group = wb_fifo_q[WB_PTR_W'(wb_head_q+WB_PTR_W'(k))].group;
          end else begin
            ends_other = ends_other + 1'b1;
          end
        end
      end
      ends_front = ends_queued + (WB_PTR_W + 1)'(ends_issued) + (WB_PTR_W + 1)'(ends_landing) +
        (WB_PTR_W + 1)'(ends_reported);
      ends_other = ends_other +
        (WB_PTR_W + 1)'(seq_ldpc_issue_valid && seq_ldpc_issue.iter_last && (issue_tag_q != tag_q)) +
        (WB_PTR_W + 1)'(wr_valid_q && wr_entry_q.iter_end && (wr_entry_q.tag != tag_q)) +
        (WB_PTR_W + 1)'(iter_done_q && (done_tag_q != tag_q));
    end

    // writes of the back frame are all older than those of the front frame
    logic tag_order_ok;

    always_comb begin
      logic front_seen;
      front_seen   = iter_done_q && (done_tag_q == tag_q);
      tag_order_ok = 1'b1;
      if (wr_valid_q) begin
        tag_order_ok = tag_order_ok && !(front_seen && (wr_entry_q.tag != tag_q));
        front_seen   = front_seen || (wr_entry_q.tag == tag_q);
      end
      for (int k = 0; k < WB_DEPTH; k++) begin
        if ((WB_PTR_W + 1)'(k) < wb_count_q) begin
          tag_order_ok = tag_order_ok &&
            !(front_seen && (wb_fifo_q[WB_PTR_W'(wb_head_q + WB_PTR_W'(k))].tag != tag_q));
          front_seen = front_seen || (wb_fifo_q[WB_PTR_W'(wb_head_q+WB_PTR_W'(k))].tag == tag_q);
        end
      end
      if (seq_ldpc_issue_valid) begin
        tag_order_ok = tag_order_ok && !(front_seen && (issue_tag_q != tag_q));
      end
    end

    // writes of a frame with no iteration left in flight, or of no frame
    logic [WB_PTR_W:0] writes_other;
    logic [WB_PTR_W:0] writes_front;

    always_comb begin
      writes_other = (WB_PTR_W + 1)'(seq_ldpc_issue_valid && (issue_tag_q != tag_q)) +
        (WB_PTR_W + 1)'(wr_valid_q && (wr_entry_q.tag != tag_q)) +
        (WB_PTR_W + 1)'(iter_done_q && (done_tag_q != tag_q));
      writes_front = (WB_PTR_W + 1)'(seq_ldpc_issue_valid && (issue_tag_q == tag_q)) +
        (WB_PTR_W + 1)'(wr_valid_q && (wr_entry_q.tag == tag_q)) +
        (WB_PTR_W + 1)'(iter_done_q && (done_tag_q == tag_q));
      for (int k = 0; k < WB_DEPTH; k++) begin
        if ((WB_PTR_W + 1)'(k) < wb_count_q) begin
          if (wb_fifo_q[WB_PTR_W'(wb_head_q+WB_PTR_W'(k))].tag == tag_q) begin
            writes_front = writes_front + 1'b1;
          end else begin
            writes_other = writes_other + 1'b1;
          end
        end
      end
    end

    // the youngest write of each tag, oldest stage first, ends an iteration
    logic tail_front_end;
    logic tail_other_end;

    always_comb begin
      tail_front_end = 1'b1;
      tail_other_end = 1'b1;
      if (wr_valid_q) begin
        if (wr_entry_q.tag == tag_q) begin
          tail_front_end = wr_entry_q.iter_end;
        end else begin
          tail_other_end = wr_entry_q.iter_end;
        end
      end
      for (int k = 0; k < WB_DEPTH; k++) begin
        if ((WB_PTR_W + 1)'(k) < wb_count_q) begin
          if (wb_fifo_q[WB_PTR_W'(wb_head_q+WB_PTR_W'(k))].tag == tag_q) begin
            tail_front_end = wb_fifo_q[WB_PTR_W'(wb_head_q+WB_PTR_W'(k))].iter_end;
          end else begin
            tail_other_end = wb_fifo_q[WB_PTR_W'(wb_head_q+WB_PTR_W'(k))].iter_end;
          end
        end
      end
      if (seq_ldpc_issue_valid) begin
        if (issue_tag_q == tag_q) begin
          tail_front_end = seq_ldpc_issue.iter_last;
        end else begin
          tail_other_end = seq_ldpc_issue.iter_last;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (rst_n && !u_seq.squash_q) begin
        i_tail_other : assert (tail_other_end);
        if (!open_q) begin
          i_tail_front : assert (tail_front_end);
        end
      end
      if (rst_n && u_seq.front_valid_q) begin
        i_tag_order : assert (tag_order_ok);
      end
      // a frame with a table error is squashed once, after the frame ahead
      if (rst_n && u_seq.front_valid_q && u_seq.err_squashed_q) begin
        i_err_squashed :
        assert (u_seq.front_q.err && !u_seq.running_q && !u_seq.back_valid_q &&
              (u_seq.squash_q || (writes_front == '0)));
      end
      if (rst_n && !u_seq.squash_q) begin
        if (!u_seq.front_valid_q || !u_seq.back_valid_q ||
          (u_seq.back_q.done == u_seq.back_q.started)) begin
          i_writes_other : assert (writes_other == '0);
        end
        if (!u_seq.front_valid_q && (!u_seq.back_valid_q ||
                                   (u_seq.back_q.done == u_seq.back_q.started))) begin
          i_writes_none : assert (writes_front == '0);
        end
      end
    end

    // open iteration of the front frame
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        open_q <= 1'b0;
      end else if (u_seq.squash_q || u_seq.accept) begin
        open_q <= 1'b0;
      end else if (u_seq.go && u_seq.remove && u_seq.iter_end_now) begin
        open_q <= 1'b0;
      end else if (u_seq.go && !u_seq.cont_q && u_seq.opens_iter) begin
        open_q <= 1'b1;
      end
    end

    // group of the front frame's last iteration end, and whether the open
    // iteration has issued that group since
    logic [GROUP_W-1:0] mark_group_q;
    logic mark_hit_q;

    always_ff @(posedge clk) begin
      if (u_seq.go && u_seq.remove && u_seq.iter_end_now) begin
        mark_group_q <= u_seq.issue_n.group;
        mark_hit_q   <= 1'b0;
      end else if (u_seq.go && (u_seq.issue_n.group == mark_group_q)) begin
        mark_hit_q <= 1'b1;
      end
    end

    // writes in flight for every group
    for (genvar group = 0; group < GROUPS_USED; group++) begin : g_pend
      logic [WB_PTR_W:0] queued;

      always_comb begin
        queued = '0;
        for (int k = 0; k < WB_DEPTH; k++) begin
          if (((WB_PTR_W + 1)'(k) < wb_count_q) &&
            (wb_fifo_q[WB_PTR_W'(wb_head_q + WB_PTR_W'(k))].group == GROUP_W'(group))) begin
            queued = queued + 1'b1;
          end
        end
      end

      always_ff @(posedge clk) begin
        if (rst_n) begin
          i_pend_all :
          assert ((WB_PTR_W + 1)'(u_seq.pend_q[group]) == queued +
                (WB_PTR_W + 1)'(seq_ldpc_issue_valid && (seq_ldpc_issue.group == GROUP_W'(group))));
        end
      end
    end

    always_ff @(posedge clk) begin
      if (rst_n) begin
        i_running_front : assert (!u_seq.running_q || u_seq.front_valid_q);
        if (u_seq.front_valid_q) begin
          i_front_cap :
          assert ((u_seq.cap_q != '0) && (u_seq.cap_q <= ITER_W'(ITER_MAX)) &&
                (u_seq.front_q.started <= u_seq.cap_q) &&
                (u_seq.front_q.done <= u_seq.front_q.started) &&
                (!u_seq.front_q.bypass || (u_seq.front_q.started <= ITER_W'(1))));
        end
        if (u_seq.back_valid_q) begin
          i_back_range :
          assert ((u_seq.back_q.started <= ITER_W'(ITER_MAX)) &&
                (u_seq.back_q.done <= u_seq.back_q.started) && u_seq.back_q.stopped &&
                !u_seq.back_q.err);
        end
        if (open_q) begin
          i_open_front : assert (u_seq.front_valid_q || u_seq.squash_q);
          i_open_running :
          assert ((u_seq.running_q && !u_seq.iter_closed_q && (u_seq.front_q.started != '0)) ||
                u_seq.front_q.err || u_seq.squash_q);
        end
        if (u_seq.iter_closed_q) begin
          i_closed_idle :
          assert (!u_seq.cont_q && !open_q && !u_seq.layer_open_q && !u_seq.lil_issued_q &&
                !u_seq.final_issued_q);
        end
        if (!open_q) begin
          i_shut_idle : assert (!u_seq.cont_q);
        end
        if (!u_seq.squash_q) begin
          if (u_seq.front_valid_q && !(u_seq.front_q.err && u_seq.err_squashed_q)) begin
            i_front_ends :
            assert (32'(u_seq.front_q.started) == 32'(u_seq.front_q.done) + 32'(ends_front) +
                  32'(open_q));
          end
          if (u_seq.back_valid_q) begin
            i_back_ends :
            assert (32'(u_seq.back_q.started) == 32'(u_seq.back_q.done) + 32'(ends_back));
          end else begin
            i_back_none : assert (ends_back == '0);
          end
          if (!u_seq.front_valid_q) begin
            i_stale_none : assert (ends_other == '0);
          end
        end else if (!(u_seq.front_valid_q && u_seq.front_q.err)) begin
          i_squash_quiet : assert (!iter_done_q || (done_tag_q != tag_q));
        end
        // an iteration ends only after the last write of the one before has
        // left the queue, because it issues that write's group again
        i_ends_order :
        assert ((32'(ends_queued) + 32'(ends_issued) <= 1) &&
              ((ends_queued == '0) || (!ends_landing && !ends_reported)) &&
              (!ends_issued || !ends_landing) && (!ends_landing || !ends_reported));
        if ((ends_queued != '0) || ends_issued) begin
          i_ends_group :
          assert ((ends_issued ? seq_ldpc_issue.group : ends_queued_group) == mark_group_q);
          i_ends_unread :
          assert (!mark_hit_q && !(u_seq.cont_q && (u_seq.held_q.group == mark_group_q)));
          i_ends_wait : assert (!(u_seq.go && u_seq.remove && u_seq.iter_end_now));
        end
      end
    end

    // the descriptor walk stays inside the small store
    localparam int unsigned CIRC_LAST = DESC_MAX - 1;

    for (genvar stage = 0; stage < 3; stage++) begin : g_fetch_pipe
      always_ff @(posedge clk) begin
        if (rst_n && u_seq.u_fetch.pipe_valid_q[stage]) begin
          i_fetch_pipe_circ : assert (u_seq.u_fetch.pipe_circ_q[stage] <= CIRC_IDX_W'(CIRC_LAST));
        end
      end
    end

    always_ff @(posedge clk) begin
      if (rst_n && u_seq.u_fetch.active_q) begin
        i_fetch_walk :
        assert ((u_seq.u_fetch.last_q <= CIRC_IDX_W'(CIRC_LAST)) &&
              (u_seq.u_fetch.next_q <= u_seq.u_fetch.last_q) &&
              (u_seq.u_fetch.cap_q != '0) && (u_seq.u_fetch.cap_q <= ITER_W'(ITER_MAX)) &&
              (u_seq.u_fetch.pass_q != '0) && (u_seq.u_fetch.pass_q <= u_seq.u_fetch.cap_q) &&
              (!u_seq.u_fetch.bypass_q || (u_seq.u_fetch.pass_q == ITER_W'(1))) &&
              (!u_seq.u_fetch.ended_q || u_seq.u_fetch.bypass_q ||
               (u_seq.u_fetch.pass_q == u_seq.u_fetch.cap_q)));
      end
      if (rst_n && (u_seq.u_fetch.active_q || (u_seq.u_fetch.pipe_valid_q != '0))) begin
        i_fetch_arrive :
        assert ((u_seq.u_fetch.arrive_last_q <= CIRC_IDX_W'(CIRC_LAST)) &&
              (u_seq.u_fetch.layer_q <= LAYER_W'(CIRC_LAST)) &&
              (u_seq.u_fetch.groups_q == GROUP_W'(GROUPS_USED)));
      end
      if (rst_n && (u_seq.u_fetch.chained_q || u_seq.u_fetch.first_inflight)) begin
        i_fetch_pending :
        assert ((u_seq.u_fetch.pending_last_q <= CIRC_IDX_W'(CIRC_LAST)) &&
              (u_seq.u_fetch.pending_groups_q == GROUP_W'(GROUPS_USED)));
      end
    end

    // descriptor requests follow the list in order, pass after pass, and a
    // chained frame's list starts over at its first entry
    localparam int unsigned FETCH_LAT = 3;

    logic [BUF_W-1:0] window_last;
    logic [CIRC_IDX_W-1:0] arrived_circ_q;
    logic arrived_final_q;
    logic fetch_order_ok;
    logic [CIRC_IDX_W-1:0] fetch_expect;
    logic [CIRC_IDX_W-1:0] arrive_expect;

    assign arrive_expect = arrived_final_q ? '0 : arrived_circ_q + 1'b1;

    always_ff @(posedge clk) begin
      if (u_seq.u_fetch.start) begin
        arrived_final_q <= 1'b1;
      end else if (u_seq.arrive_valid) begin
        arrived_circ_q  <= u_seq.arrive_entry.circ;
        arrived_final_q <= u_seq.arrive_entry.final_desc;
      end
    end

    always_comb begin
      logic chained_seen;
      logic [CIRC_IDX_W-1:0] last;
      chained_seen   = 1'b0;
      fetch_order_ok = 1'b1;
      fetch_expect   = arrive_expect;
      for (int stage = FETCH_LAT - 1; stage >= 0; stage--) begin
        if (u_seq.u_fetch.pipe_valid_q[stage]) begin
          chained_seen = chained_seen || u_seq.u_fetch.pipe_first_q[stage];
          fetch_order_ok = fetch_order_ok && (u_seq.u_fetch.pipe_circ_q[stage] == fetch_expect) &&
            (!u_seq.u_fetch.pipe_first_q[stage] || (fetch_expect == '0));
          last = chained_seen ? u_seq.u_fetch.pending_last_q : u_seq.u_fetch.arrive_last_q;
          fetch_expect = (u_seq.u_fetch.pipe_circ_q[stage] == last) ? '0 :
            u_seq.u_fetch.pipe_circ_q[stage] + 1'b1;
        end
      end
      if (u_seq.u_fetch.active_q && !u_seq.u_fetch.ended_q) begin
        fetch_order_ok = fetch_order_ok && (u_seq.u_fetch.next_q == fetch_expect) &&
          (!u_seq.u_fetch.first_q || (!chained_seen && (fetch_expect == '0)));
      end
      if (u_seq.u_fetch.active_q && u_seq.u_fetch.ended_q) begin
        fetch_order_ok = fetch_order_ok && (fetch_expect == '0);
      end
    end

    always_ff @(posedge clk) begin
      if (rst_n && (u_seq.u_fetch.active_q || (u_seq.u_fetch.pipe_valid_q != '0))) begin
        i_fetch_order : assert (fetch_order_ok);
        i_arrive_layer_order :
        assert ((32'(u_seq.u_fetch.layer_q) <= 32'(arrive_expect)) &&
              (u_seq.u_fetch.layer_start_q || (arrive_expect != '0)));
        if (!u_seq.u_fetch.first_inflight) begin
          i_fetch_same_frame :
          assert ((u_seq.u_fetch.arrive_last_q == u_seq.u_fetch.last_q) &&
                (u_seq.u_fetch.arrive_bypass_q == u_seq.u_fetch.bypass_q));
        end
        if (u_seq.u_fetch.chained_q && !u_seq.u_fetch.first_inflight) begin
          i_fetch_ahead : assert (u_seq.u_fetch.ahead_q);
        end
        if (u_seq.u_fetch.ahead_q) begin
          i_fetch_ahead_only : assert (u_seq.u_fetch.chained_q && !u_seq.u_fetch.first_inflight);
        end
        if (u_seq.u_fetch.chained_q || u_seq.u_fetch.first_inflight) begin
          i_fetch_chain_frame :
          assert ((u_seq.u_fetch.pending_last_q == u_seq.u_fetch.last_q) &&
                (u_seq.u_fetch.pending_bypass_q == u_seq.u_fetch.bypass_q));
        end
      end
      if (rst_n && !arrived_final_q && (u_seq.u_fetch.active_q ||
                                      (u_seq.u_fetch.pipe_valid_q != '0) ||
                                      (u_seq.buf_count_q != '0))) begin
        i_arrived_range : assert (arrived_circ_q <= CIRC_IDX_W'(CIRC_LAST));
      end
      if (rst_n && !last_held_q && (u_seq.buf_count_q != '0)) begin
        i_arrived_gone :
        assert ((u_seq.buf_q[window_last[2:0]].circ < arrived_circ_q) &&
              (u_seq.buf_q[window_last[2:0]].lseq == u_seq.buf_q[0].lseq));
      end
      if (rst_n && !u_seq.running_q) begin
        i_stopped_issue_idle :
        assert (!u_seq.layer_open_q && !u_seq.lil_issued_q && !u_seq.final_issued_q &&
              !u_seq.iter_closed_q && !u_seq.cont_q);
      end
      if (rst_n && last_held_q && (u_seq.buf_count_q != '0)) begin
        i_arrived_last :
        assert ((arrived_circ_q == u_seq.buf_q[window_last[2:0]].circ) &&
              (arrived_final_q == u_seq.buf_q[window_last[2:0]].final_desc));
      end
    end

    // frame tag, list base and bypass flag of every descriptor in the fetch
    // and the window, moved along with the sequencer's own entries
    logic fetch_tag_q;
    logic [DESC_ADDR_W-1:0] front_base_q;
    logic [FETCH_LAT-1:0] stage_tag_q;
    logic [FETCH_LAT-1:0] stage_bypass_q;
    logic [FETCH_LAT-1:0][DESC_ADDR_W-1:0] stage_base_q;
    logic [FETCH_LAT-1:0][DESC_ADDR_W-1:0] stage_addr_q;
    logic [BUF_DEPTH-1:0] slot_tag_q;
    logic [BUF_DEPTH-1:0] slot_bypass_q;
    logic [BUF_DEPTH-1:0][DESC_ADDR_W-1:0] slot_base_q;

    always_ff @(posedge clk) begin
      if (u_seq.u_fetch.start || u_seq.u_fetch.chain) begin
        fetch_tag_q <= !tag_q;
      end
      if (u_seq.accept) begin
        front_base_q <= pool_seq_frame.frame.code.desc_base;
      end
      stage_tag_q    <= {stage_tag_q[FETCH_LAT-2:0], fetch_tag_q};
      stage_bypass_q <= {stage_bypass_q[FETCH_LAT-2:0], u_seq.u_fetch.bypass_q};
      stage_base_q   <= {stage_base_q[FETCH_LAT-2:0], u_seq.u_fetch.base_q};
      stage_addr_q   <= {stage_addr_q[FETCH_LAT-2:0], seq_regs_desc_rd_addr};
      for (int slot = 0; slot < BUF_DEPTH; slot++) begin
        if (u_seq.remove && (3'(slot) >= u_seq.slot_now) && (slot + 1 < BUF_DEPTH)) begin
          slot_tag_q[slot]    <= slot_tag_q[(slot+1)%BUF_DEPTH];
          slot_bypass_q[slot] <= slot_bypass_q[(slot+1)%BUF_DEPTH];
          slot_base_q[slot]   <= slot_base_q[(slot+1)%BUF_DEPTH];
        end
        if (u_seq.arrive_any && (BUF_W'(slot) == u_seq.buf_count_q - BUF_W'(u_seq.remove))) begin
          slot_tag_q[slot]    <= stage_tag_q[FETCH_LAT-1];
          slot_bypass_q[slot] <= u_seq.u_fetch.arrive_bypass_q;
          slot_base_q[slot]   <= stage_base_q[FETCH_LAT-1];
        end
      end
    end

    for (genvar stage = 0; stage < FETCH_LAT; stage++) begin : g_stage_source
      always_ff @(posedge clk) begin
        if (rst_n && u_seq.u_fetch.pipe_valid_q[stage]) begin
          i_stage_addr :
          assert (stage_addr_q[stage] == stage_base_q[stage] +
                DESC_ADDR_W'(u_seq.u_fetch.pipe_circ_q[stage]));
          if (stage_tag_q[stage] == fetch_tag_q) begin
            i_stage_fetch :
            assert ((stage_base_q[stage] == u_seq.u_fetch.base_q) &&
                  (stage_bypass_q[stage] == u_seq.u_fetch.bypass_q));
          end
          if (u_seq.front_valid_q && (stage_tag_q[stage] == tag_q)) begin
            i_stage_front :
            assert ((stage_base_q[stage] == front_base_q) &&
                  (stage_bypass_q[stage] == u_seq.front_q.bypass));
          end
        end
      end
    end

    for (genvar slot = 0; slot < BUF_DEPTH; slot++) begin : g_slot_source
      always_ff @(posedge clk) begin
        if (rst_n && (BUF_W'(slot) < u_seq.buf_count_q)) begin
          if (!slot_bypass_q[slot]) begin
            i_slot_desc :
            assert (u_seq.buf_q[slot].desc ==
                  desc_store_q[DESC_IDX_W'(slot_base_q[slot] + DESC_ADDR_W'(u_seq.buf_q[slot].circ))]);
          end
          if ((u_seq.u_fetch.active_q || u_seq.u_fetch.chained_q) &&
            (slot_tag_q[slot] == fetch_tag_q)) begin
            i_slot_fetch :
            assert ((slot_base_q[slot] == u_seq.u_fetch.base_q) &&
                  (slot_bypass_q[slot] == u_seq.u_fetch.bypass_q));
          end
          if (u_seq.front_valid_q && (slot_tag_q[slot] == tag_q)) begin
            i_slot_front :
            assert ((slot_base_q[slot] == front_base_q) &&
                  (slot_bypass_q[slot] == u_seq.front_q.bypass));
          end
        end
      end
    end

    always_ff @(posedge clk) begin
      if (rst_n && u_seq.u_fetch.pipe_valid_q[0]) begin
        i_read_addr0 : assert (desc_addr_q[0] == DESC_IDX_W'(stage_addr_q[0]));
      end
      if (rst_n && u_seq.u_fetch.pipe_valid_q[1]) begin
        i_read_addr1 : assert (desc_addr_q[1] == DESC_IDX_W'(stage_addr_q[1]));
      end
      if (rst_n && u_seq.u_fetch.pipe_valid_q[2]) begin
        i_read_data :
        assert ((u_seq.u_fetch.arrive_bypass_q == stage_bypass_q[2]) &&
              (u_seq.u_fetch.arrive_bypass_q ?
               (u_seq.u_fetch.desc_q == {3'b001, SHIFT_W'(0), GROUP_W'(u_seq.u_fetch.circ)}) :
               (u_seq.u_fetch.desc_q == desc_store_q[DESC_IDX_W'(stage_addr_q[2])])));
      end
      if (rst_n && u_seq.u_fetch.chained_q) begin
        i_fetch_chain_list :
        assert (u_seq.u_fetch.pending_bypass_q ?
              (u_seq.u_fetch.pending_last_q == CIRC_IDX_W'(GROUPS_USED - 1)) :
              ((u_seq.u_fetch.chain_count_q != '0) &&
               (u_seq.u_fetch.chain_count_q <= (DESC_ADDR_W + 1)'(DESC_MAX)) &&
               (u_seq.u_fetch.pending_last_q == CIRC_IDX_W'(u_seq.u_fetch.chain_count_q - 1'b1))));
        i_fetch_chain_base :
        assert ((u_seq.u_fetch.base_q == u_seq.u_fetch.chain_base_q) &&
              (u_seq.u_fetch.cap_q == u_seq.u_fetch.chain_cap_q) &&
              (fetch_tag_q != tag_q));
      end
      if (rst_n && u_seq.u_fetch.active_q && u_seq.front_valid_q && (fetch_tag_q == tag_q)) begin
        i_fetch_front :
        assert ((u_seq.u_fetch.base_q == front_base_q) && (u_seq.u_fetch.cap_q == u_seq.cap_q) &&
              (u_seq.u_fetch.bypass_q == u_seq.front_q.bypass));
      end
      if (rst_n && u_seq.running_q && (u_seq.buf_count_q != '0)) begin
        i_slot_first_front : assert ((slot_tag_q[0] == tag_q) || u_seq.iter_closed_q);
      end
      if (rst_n && u_seq.front_valid_q && !u_seq.u_fetch.chained_q &&
        (u_seq.u_fetch.active_q || (u_seq.u_fetch.pipe_valid_q != '0) ||
         (u_seq.buf_count_q != '0))) begin
        i_fetch_tag : assert (fetch_tag_q == tag_q);
      end
    end

    // entries of the frame being fetched ahead follow those of the front frame
    for (genvar slot = 0; slot < BUF_DEPTH; slot++) begin : g_slot_tag
      always_ff @(posedge clk) begin
        if (rst_n && (BUF_W'(slot) < u_seq.buf_count_q)) begin
          i_slot_tag :
          assert (((slot_tag_q[slot] == tag_q) ? u_seq.running_q : (slot_tag_q[slot] == fetch_tag_q)) &&
                ((slot == 0) || (slot_tag_q[slot] == fetch_tag_q) ||
                 (slot_tag_q[(slot+BUF_DEPTH-1)%BUF_DEPTH] == tag_q)));
        end
      end
    end

    for (genvar stage = 0; stage < FETCH_LAT; stage++) begin : g_stage_tag
      always_ff @(posedge clk) begin
        if (rst_n && u_seq.u_fetch.pipe_valid_q[stage]) begin
          i_stage_tag :
          assert ((stage_tag_q[stage] == fetch_tag_q) || (stage_tag_q[stage] == tag_q));
        end
      end
    end

    always_ff @(posedge clk) begin
    end

    // every pass of the front frame whose last descriptor was requested is
    // issued or still has that descriptor on its way
    logic [CIRC_IDX_W-1:0] front_last_q;
    logic [3:0] front_finals;
    logic [ITER_W-1:0] front_requested;
    logic front_tail_final;

    always_ff @(posedge clk) begin
      if (u_seq.accept) begin
        front_last_q <= pool_seq_frame.frame.bypass ? CIRC_IDX_W'(GROUPS_USED - 1) :
          CIRC_IDX_W'(pool_seq_frame.frame.code.desc_count - 1'b1);
      end
    end

    always_comb begin
      front_finals = '0;
      front_tail_final = 1'b1;
      for (int slot = 0; slot < BUF_DEPTH; slot++) begin
        if ((BUF_W'(slot) < u_seq.buf_count_q) && (slot_tag_q[slot] == tag_q)) begin
          front_finals = front_finals + 4'(u_seq.buf_q[slot].final_desc);
          front_tail_final = u_seq.buf_q[slot].final_desc;
        end
      end
      for (int stage = FETCH_LAT - 1; stage >= 0; stage--) begin
        if (u_seq.u_fetch.pipe_valid_q[stage] && (stage_tag_q[stage] == tag_q)) begin
          front_finals = front_finals + 4'(u_seq.u_fetch.pipe_circ_q[stage] == front_last_q);
          front_tail_final = u_seq.u_fetch.pipe_circ_q[stage] == front_last_q;
        end
      end
      if (fetch_tag_q == tag_q) begin
        front_requested = u_seq.u_fetch.ended_q ? u_seq.u_fetch.pass_q : u_seq.u_fetch.pass_q - 1'b1;
      end else begin
        front_requested = u_seq.front_q.bypass ? ITER_W'(1) : u_seq.cap_q;
      end
    end

    // the frame fetched ahead has nothing issued yet
    logic [3:0] ahead_finals;

    always_comb begin
      ahead_finals = '0;
      for (int slot = 0; slot < BUF_DEPTH; slot++) begin
        if ((BUF_W'(slot) < u_seq.buf_count_q) && (slot_tag_q[slot] == fetch_tag_q)) begin
          ahead_finals = ahead_finals + 4'(u_seq.buf_q[slot].final_desc);
        end
      end
      for (int stage = 0; stage < FETCH_LAT; stage++) begin
        if (u_seq.u_fetch.pipe_valid_q[stage] && (stage_tag_q[stage] == fetch_tag_q)) begin
          ahead_finals = ahead_finals + 4'(u_seq.u_fetch.pipe_circ_q[stage] == u_seq.u_fetch.last_q);
        end
      end
    end

    for (genvar slot = 0; slot < BUF_DEPTH; slot++) begin : g_slot_final
      always_ff @(posedge clk) begin
        if (rst_n && (BUF_W'(slot) < u_seq.buf_count_q)) begin
          if ((slot_tag_q[slot] == tag_q) && u_seq.front_valid_q) begin
            i_slot_final_front :
            assert ((u_seq.buf_q[slot].final_desc == (u_seq.buf_q[slot].circ == front_last_q)) &&
                  (u_seq.buf_q[slot].circ <= front_last_q));
          end
          if ((slot_tag_q[slot] == fetch_tag_q) &&
            (u_seq.u_fetch.active_q || u_seq.u_fetch.chained_q)) begin
            i_slot_final_fetch :
            assert ((u_seq.buf_q[slot].final_desc == (u_seq.buf_q[slot].circ == u_seq.u_fetch.last_q)) &&
                  (u_seq.buf_q[slot].circ <= u_seq.u_fetch.last_q));
          end
        end
      end
    end

    always_ff @(posedge clk) begin
      if (rst_n && u_seq.u_fetch.chained_q && u_seq.u_fetch.active_q) begin
        i_ahead_passes :
        assert (32'(ahead_finals) + 32'(!u_seq.u_fetch.ended_q) == 32'(u_seq.u_fetch.pass_q));
      end
      if (rst_n && u_seq.running_q && !u_seq.squash_q &&
        (u_seq.u_fetch.active_q || (fetch_tag_q != tag_q))) begin
        i_front_last :
        assert ((front_last_q <= CIRC_IDX_W'(CIRC_LAST)) &&
              ((fetch_tag_q != tag_q) || (u_seq.u_fetch.last_q == front_last_q)));
        i_front_passes :
        assert (32'(front_finals) + 32'(u_seq.front_q.started) + 32'(u_seq.final_issued_q) ==
              32'(front_requested) + 32'(open_q));
        if ((fetch_tag_q != tag_q) || u_seq.u_fetch.ended_q) begin
          i_front_tail : assert (front_tail_final || u_seq.final_issued_q);
        end
      end
    end

    // the entry that ended the front frame's last iteration, which the open
    // iteration must issue again before it can end
    logic [CIRC_IDX_W-1:0] mark_circ_q;
    logic mark_waiting;

    always_ff @(posedge clk) begin
      if (u_seq.go && u_seq.remove && u_seq.iter_end_now) begin
        mark_circ_q <= u_seq.entry_now.circ;
      end
    end

    always_comb begin
      logic final_seen;
      final_seen   = 1'b0;
      mark_waiting = 1'b0;
      for (int slot = 0; slot < BUF_DEPTH; slot++) begin
        if ((BUF_W'(slot) < u_seq.buf_count_q) && (slot_tag_q[slot] == tag_q)) begin
          if ((u_seq.final_issued_q ? (u_seq.buf_q[slot].lseq == u_seq.buf_q[0].lseq) : !final_seen) &&
            (u_seq.buf_q[slot].circ == mark_circ_q)) begin
            mark_waiting = 1'b1;
          end
          final_seen = final_seen || u_seq.buf_q[slot].final_desc;
        end
      end
      if (!final_seen && !u_seq.final_issued_q && (mark_circ_q >= arrive_expect)) begin
        mark_waiting = 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (rst_n && u_seq.front_valid_q && !u_seq.front_q.bypass && ((ends_queued != '0) || ends_issued))
        begin
        i_mark_desc :
        assert ((mark_circ_q <= CIRC_IDX_W'(CIRC_LAST)) &&
              (desc_store_q[DESC_IDX_W'(front_base_q + DESC_ADDR_W'(mark_circ_q))].group ==
               mark_group_q));
        if (u_seq.running_q &&
          (open_q || (u_seq.iter_closed_q && (u_seq.front_q.started < u_seq.cap_q)))) begin
          i_mark_waiting : assert (mark_waiting);
        end
      end
    end

    // layer order in the window, at arrival and at issue
    logic [2:0] issued_lseq_q;

    always_ff @(posedge clk) begin
      if (u_seq.go) begin
        issued_lseq_q <= u_seq.entry_now.lseq;
      end
    end

    for (genvar entry = 0; entry + 1 < BUF_DEPTH; entry++) begin : g_window_order
      logic layer_ends;
      logic layer_final;
      logic first_layer;

      assign first_layer = u_seq.buf_q[entry].lseq == u_seq.buf_q[0].lseq;
      assign layer_ends = u_seq.buf_q[entry].desc.last_in_layer ||
        (first_layer && u_seq.layer_open_q && u_seq.lil_issued_q);
      assign layer_final = u_seq.buf_q[entry].final_desc ||
        (first_layer && u_seq.layer_open_q && u_seq.final_issued_q);

      always_ff @(posedge clk) begin
        if (rst_n && (BUF_W'(entry + 1) < u_seq.buf_count_q) &&
          (slot_tag_q[entry+1] != slot_tag_q[entry])) begin
          i_window_frame_end :
          assert ((u_seq.buf_q[entry+1].lseq != u_seq.buf_q[entry].lseq) && layer_final);
        end
        if (rst_n && (BUF_W'(entry + 1) < u_seq.buf_count_q)) begin
          if (u_seq.buf_q[entry+1].lseq == u_seq.buf_q[entry].lseq) begin
            i_window_same_layer :
            assert (!u_seq.buf_q[entry].desc.last_in_layer &&
                  (u_seq.buf_q[entry+1].layer == u_seq.buf_q[entry].layer) &&
                  (u_seq.buf_q[entry+1].circ > u_seq.buf_q[entry].circ) &&
                  (first_layer || (u_seq.buf_q[entry+1].circ == u_seq.buf_q[entry].circ + 1'b1)));
          end else begin
            i_window_next_layer :
            assert ((u_seq.buf_q[entry+1].lseq == u_seq.buf_q[entry].lseq + 3'd1) && layer_ends &&
                  !u_seq.buf_q[entry+1].desc.repeat_group &&
                  (u_seq.buf_q[entry+1].layer ==
                   (layer_final ? '0 : u_seq.buf_q[entry].layer + 1'b1)) &&
                  (layer_final ? (u_seq.buf_q[entry+1].circ == '0) :
                   (u_seq.buf_q[entry+1].circ > u_seq.buf_q[entry].circ)) &&
                  (first_layer || layer_final ||
                   (u_seq.buf_q[entry+1].circ == u_seq.buf_q[entry].circ + 1'b1)));
          end
        end
      end
    end

    for (genvar entry = 0; entry < BUF_DEPTH; entry++) begin : g_window_layer
      always_ff @(posedge clk) begin
        if (rst_n && (BUF_W'(entry) < u_seq.buf_count_q)) begin
          i_window_layer_range :
          assert ((u_seq.buf_q[entry].layer <= LAYER_W'(CIRC_LAST)) &&
                (u_seq.buf_q[entry].circ <= CIRC_IDX_W'(CIRC_LAST)) &&
                (32'(u_seq.buf_q[entry].layer) <= 32'(u_seq.buf_q[entry].circ)) &&
                (!u_seq.buf_q[entry].final_desc || u_seq.buf_q[entry].desc.last_in_layer));
        end
      end
    end

    logic [LAYER_W-1:0] layer_after_issue;

    assign window_last = u_seq.buf_count_q - 1'b1;
    assign layer_after_issue = ((u_seq.front_q.started == '0) || u_seq.iter_closed_q) ? '0 :
      u_seq.held_q.layer + 1'b1;

    always_ff @(posedge clk) begin
      if (rst_n && last_held_q && (u_seq.buf_count_q != '0)) begin
        i_arrive_after_last :
        assert ((u_seq.u_fetch.layer_start_q == u_seq.buf_q[window_last[2:0]].desc.last_in_layer) &&
              (u_seq.u_fetch.lseq_q == u_seq.buf_q[window_last[2:0]].lseq +
               3'(u_seq.buf_q[window_last[2:0]].desc.last_in_layer)) &&
              (u_seq.u_fetch.layer_q == (u_seq.buf_q[window_last[2:0]].desc.last_in_layer ?
               (u_seq.buf_q[window_last[2:0]].final_desc ? '0 :
                u_seq.buf_q[window_last[2:0]].layer + 1'b1) : u_seq.buf_q[window_last[2:0]].layer)));
      end
      // a stopped frame has issued all of its own entries, and only the next
      // frame's first layers may wait in the window
      if (rst_n && !u_seq.running_q) begin
        if (u_seq.buf_count_q != '0) begin
          i_window_next_frame :
          assert ((u_seq.buf_q[0].layer == '0) && (u_seq.buf_q[0].circ == '0) &&
                (u_seq.buf_q[0].lseq == issued_lseq_q + 3'd1));
        end else if (u_seq.u_fetch.active_q || (u_seq.u_fetch.pipe_valid_q != '0)) begin
          i_arrive_next_frame :
          assert (u_seq.u_fetch.layer_start_q && (u_seq.u_fetch.layer_q == '0) &&
                (u_seq.u_fetch.lseq_q == issued_lseq_q + 3'd1));
        end
      end
      if (rst_n && u_seq.running_q && !u_seq.squash_q) begin
        if (u_seq.front_q.started == '0) begin
          i_fresh_idle :
          assert (!u_seq.layer_open_q && !u_seq.lil_issued_q && !u_seq.final_issued_q &&
                !u_seq.iter_closed_q && !u_seq.cont_q);
        end else begin
          i_open_exact : assert (open_q != u_seq.iter_closed_q);
          i_held_range :
          assert ((u_seq.held_q.layer <= LAYER_W'(CIRC_LAST)) &&
                (u_seq.held_q.circ <= CIRC_IDX_W'(CIRC_LAST)));
        end
        if (u_seq.buf_count_q != '0) begin
          if (u_seq.layer_open_q) begin
            i_issue_layer_held :
            assert ((u_seq.buf_q[0].lseq == issued_lseq_q) &&
                  (u_seq.buf_q[0].layer == u_seq.held_q.layer));
          end else begin
            i_issue_layer_next :
            assert ((u_seq.buf_q[0].layer == layer_after_issue) &&
                  ((u_seq.front_q.started == '0) || (u_seq.buf_q[0].lseq == issued_lseq_q + 3'd1)));
          end
          if (!last_held_q) begin
            i_arrive_after_open :
            assert (u_seq.layer_open_q && u_seq.lil_issued_q &&
                  (u_seq.u_fetch.lseq_q == u_seq.buf_q[0].lseq + 3'd1) &&
                  (u_seq.u_fetch.layer_q == (u_seq.final_issued_q ? '0 :
                   u_seq.buf_q[0].layer + 1'b1)));
          end
        end else if (u_seq.u_fetch.active_q || (u_seq.u_fetch.pipe_valid_q != '0)) begin
          i_arrive_after_issue :
          assert (!u_seq.layer_open_q && (u_seq.u_fetch.layer_q == layer_after_issue) &&
                ((u_seq.front_q.started == '0) || (u_seq.u_fetch.lseq_q == issued_lseq_q + 3'd1)));
        end
      end
    end
  end

  // properties
  always_ff @(posedge clk) begin
    if (rst_n && seq_ldpc_issue_valid && !seq_ldpc_squash) begin
      // no circulant reads a group with a write still in flight
      if (run_start && (seq_ldpc_issue.group == watch_group_q)) begin
        a_issue_clear : assert (watch_pending_q == '0);
      end
      // nor across a frame switch, where the writes belong to the frame
      // before
      if (run_start && (seq_ldpc_issue.group == watch_group_q) && watch_seen_q &&
          (seq_ldpc_issue.subslot != watch_subslot_q)) begin
        a_switch_clear : assert (watch_pending_q == '0);
      end
      // later quarters and repeats wait only on their own run
      if (!run_start) begin
        a_run_joined : assert (issue_last_q && (seq_ldpc_issue.group == run_group_q));
        if (seq_ldpc_issue.group == watch_group_q) begin
          a_run_exempt : assert (watch_pending_q <= run_issued_q);
        end
      end
    end
    if (rst_n) begin
      a_env_room : assert (!(seq_ldpc_issue_valid && (wb_count_q == (WB_PTR_W + 1)'(WB_DEPTH))));
    end
    // a stopped frame has at most its last iteration pending, so a converged
    // result never leaves a speculative iteration behind the front frame
    if (rst_n && u_seq.back_valid_q) begin
      a_back_no_speculation :
      assert ((u_seq.back_q.started == u_seq.back_q.done) ||
              (u_seq.back_q.started == u_seq.back_q.done + 1'b1));
    end
  end

endmodule
