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
  logic seq_pool_ft_valid;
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
      .seq_pool_ft_valid     (seq_pool_ft_valid),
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
  } wb_entry_t;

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

  assign wb_head = wb_fifo_q[wb_head_q];
  assign wb_push.group = seq_ldpc_issue.group;
  assign wb_push.layer_end = seq_ldpc_issue.layer_last && (seq_ldpc_issue.quarter == 2'(WORDS - 1));
  assign wb_push.iter_end = seq_ldpc_issue.iter_last;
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
  // entry closes the layer, or the entry behind it is no repeat
  logic [4:0] run_tail;

  assign run_tail = 5'(u_seq.cont_slot_q) + 5'(u_seq.run_left_q);

  always_ff @(posedge clk) begin
    if (rst_n && u_seq.cont_q) begin
      i_run_whole :
      assert ((run_tail < 5'(u_seq.buf_count_q)) &&
              (u_seq.buf_q[run_tail[2:0]].desc.last_in_layer ||
               ((run_tail + 5'd1 < 5'(u_seq.buf_count_q)) &&
                !u_seq.buf_q[3'(run_tail + 5'd1)].desc.repeat_group)));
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

  // the registered busy flag of a window slot in use is that of its group,
  // and every group in the window or at issue lies in range
  for (genvar slot = 0; slot < WINDOW; slot++) begin : g_slot_busy
    always_ff @(posedge clk) begin
      if (rst_n && (BUF_W'(slot) < u_seq.buf_count_q)) begin
        i_slot_busy_link :
        assert (u_seq.slot_busy_q[slot] == u_seq.busy[u_seq.buf_q[slot].desc.group]);
      end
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
