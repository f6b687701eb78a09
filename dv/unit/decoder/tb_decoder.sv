module tb_decoder
  import mgz_pkg::*;
#(
    parameter int unsigned LANES = 360
);

  localparam int unsigned MAX_FRAMES = 128;
  localparam int unsigned FRAME_WORDS = 24;
  localparam int unsigned SUBSLOTS = 1 << SUBSLOT_W;
  localparam int unsigned WATCHDOG = 200000;
  localparam int unsigned WINDOW = 4;

  // frame words past the status: name, flags, probes that must fire, code
  localparam int unsigned WORD_NAME = 16;
  localparam int unsigned WORD_FLAGS = 19;
  localparam int unsigned WORD_COVER = 20;
  localparam int unsigned WORD_CODE = 21;
  localparam int unsigned FLAG_NO_GAP = 1;
  localparam int unsigned FLAG_RESET = 2;
  // the frame is held back this many cycles after the one before is taken
  localparam int unsigned FLAG_LATE = 4;
  localparam int unsigned LATE_GAP = 20000;
  localparam int unsigned COVER_RUN_HELD = 1;
  localparam int unsigned COVER_SQUASH = 2;
  localparam int unsigned COVER_BEHIND = 4;
  localparam int unsigned COVER_REORDER_LARGE = 8;
  localparam int unsigned COVER_REORDER_SMALL = 16;
  localparam int unsigned COVER_REORDER = (LANES == CIRC_SIZE) ? COVER_REORDER_LARGE :
      COVER_REORDER_SMALL;
  localparam int unsigned COVER_SWITCH = 32;
  // cycles from a stopped frame's last issue to the first issue of the frame
  // behind it: stop, hand-over, accept, descriptor read and window
  localparam int unsigned SWITCH_GAP_MAX = DESC_RD_LATENCY + 6;
  // behind a cap stop the next frame's descriptors are fetched ahead, so
  // only the stop and the hand-over remain
  localparam int unsigned COVER_AHEAD = 64;
  localparam int unsigned AHEAD_GAP_MAX = 2;
  // an entry issues with nothing behind it after its layer's LAST_IN_LAYER
  // entry, and a frame is reported before the frame behind it is taken
  localparam int unsigned COVER_STRAND = 128;
  localparam int unsigned COVER_PROMPT = 256;
  // the frame's first descriptors fail the table checks while fetched ahead
  localparam int unsigned COVER_FAULT_AHEAD = 512;
  // issues of a frame flagged for a reset before the reset is applied
  localparam int unsigned RESET_AFTER_ISSUES = 8;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // vectors
  logic [CIRC_SIZE*LLR_W-1:0] llr_mem[MAX_FRAMES*GROUPS_NORMAL];
  logic [CIRC_SIZE-1:0] hd_expect[MAX_FRAMES*GROUPS_NORMAL];
  logic [CIRC_SIZE-1:0] hd_store[MAX_FRAMES*GROUPS_NORMAL];
  logic [31:0] frame_mem[MAX_FRAMES*FRAME_WORDS];
  logic [DESC_W-1:0] desc_mem[DESC_DEPTH];
  int frames;

  function automatic logic [31:0] field(int frame, int word);
    return frame_mem[frame*FRAME_WORDS+word];
  endfunction

  function automatic string frame_name(int frame);
    string name;
    name = "";
    for (int word = 0; word < 3; word++) begin
      for (int index = 3; index >= 0; index--) begin
        byte character;
        character = byte'(field(frame, WORD_NAME + word) >> (8 * index));
        if (character != " " && character != 0) begin
          name = $sformatf("%s%c", name, character);
        end
      end
    end
    return name;
  endfunction

  // subslots wrap past 32 frames; the decoder holds at most two at a time
  int slot_frame[SUBSLOTS];

  // units under test
  logic pool_seq_valid;
  mgz_slot_frame_t pool_seq_frame;
  logic seq_pool_ready;
  logic pool_seq_slot_free;
  logic bitdi_seq_ft_hold;
  int ft_hold_percent;
  logic seq_pool_ft_valid;
  logic seq_pool_ft_read;
  logic [SUBSLOT_W-1:0] seq_pool_ft_subslot;
  logic [GROUP_W-1:0] seq_pool_ft_group;
  logic [CIRC_SIZE*LLR_W-1:0] pool_ldpc_ft_data;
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
  logic ldpc_pool_hd_valid;
  logic [SUBSLOT_W-1:0] ldpc_pool_hd_subslot;
  logic [GROUP_W-1:0] ldpc_pool_hd_group;
  logic [HD_WORDS-1:0] ldpc_pool_hd_mask;
  logic [CIRC_SIZE-1:0] ldpc_pool_hd_data;

  mgz_seq #(
      .LANES(LANES)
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

  mgz_ldpc #(
      .LANES(LANES)
  ) u_ldpc (
      .clk                 (clk),
      .rst_n               (rst_n),
      .seq_ldpc_issue_valid(seq_ldpc_issue_valid),
      .seq_ldpc_issue      (seq_ldpc_issue),
      .seq_ldpc_squash     (seq_ldpc_squash),
      .pool_ldpc_ft_data   (pool_ldpc_ft_data),
      .ldpc_seq_wb_valid   (ldpc_seq_wb_valid),
      .ldpc_seq_wb         (ldpc_seq_wb),
      .ldpc_pool_hd_valid  (ldpc_pool_hd_valid),
      .ldpc_pool_hd_subslot(ldpc_pool_hd_subslot),
      .ldpc_pool_hd_group  (ldpc_pool_hd_group),
      .ldpc_pool_hd_mask   (ldpc_pool_hd_mask),
      .ldpc_pool_hd_data   (ldpc_pool_hd_data)
  );

  // descriptor store model: data two cycles after the address, never refused
  mgz_desc_t desc_stage_q;

  always_ff @(posedge clk) begin
    desc_stage_q <= mgz_desc_t'(desc_mem[seq_regs_desc_rd_addr]);
    regs_seq_desc_rd_data <= desc_stage_q;
  end

  // pool model: first-touch reads two cycles after the request, the group
  // held until the next read, hard-decision store with a lane mask by lane
  // mod 4
  logic [CIRC_SIZE*LLR_W-1:0] ft_stage_q;
  logic ft_stage_valid_q;

  always_ff @(posedge clk) begin
    ft_stage_valid_q <= seq_pool_ft_read;
    if (seq_pool_ft_read) begin
      ft_stage_q <= llr_mem[slot_frame[int'(seq_pool_ft_subslot)]*GROUPS_NORMAL+
          int'(seq_pool_ft_group)];
    end else begin
      ft_stage_q <= 'x;
    end
    if (ft_stage_valid_q) begin
      pool_ldpc_ft_data <= ft_stage_q;
    end
  end

  // the pool's port rule: a read only with a first-touch issue, and a
  // first-touch issue without one continues the run before it on its group
  int ft_port_faults;
  logic ft_valid_q;
  logic [SUBSLOT_W-1:0] ft_subslot_q;
  logic [GROUP_W-1:0] ft_group_q;
  logic ft_read_stray;
  logic ft_run_unread;

  assign ft_read_stray = seq_pool_ft_read && !seq_pool_ft_valid;
  assign ft_run_unread = seq_pool_ft_valid && !seq_pool_ft_read &&
      !(ft_valid_q && ft_subslot_q == seq_pool_ft_subslot && ft_group_q == seq_pool_ft_group);

  always @(posedge clk) begin
    if (!rst_n) begin
      ft_valid_q <= 1'b0;
    end else begin
      ft_valid_q   <= seq_pool_ft_valid;
      ft_subslot_q <= seq_pool_ft_subslot;
      ft_group_q   <= seq_pool_ft_group;
      if (ft_read_stray || ft_run_unread) begin
        ft_port_faults <= ft_port_faults + 1;
      end
    end
  end

  longint hd_writes[MAX_FRAMES];
  int reported;
  int late_writes;
  longint cycles;

  // counts of frames that will be offered again restart with the reset
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int frame = reported; frame < MAX_FRAMES; frame++) begin
        hd_writes[frame] <= 0;
      end
    end else if (ldpc_pool_hd_valid) begin
      int frame;
      frame = slot_frame[int'(ldpc_pool_hd_subslot)];
      hd_writes[frame] <= hd_writes[frame] + 1;
      // the pool takes no hard decision of a frame after its report
      if (frame < reported) begin
        late_writes <= late_writes + 1;
      end
      for (int lane = 0; lane < CIRC_SIZE; lane++) begin
        if (ldpc_pool_hd_mask[lane%HD_WORDS]) begin
          hd_store[frame*GROUPS_NORMAL+int'(ldpc_pool_hd_group)][lane] <= ldpc_pool_hd_data[lane];
        end
      end
    end
  end

  // decode queue
  int next_frame;
  int last_accepted;
  int gap;
  int seed;
  int reset_at;
  int table_errors;
  int iteration_sum;
  int nonconverged;
  bit no_gaps;

  always_comb begin
    pool_seq_frame = '0;
    pool_seq_frame.subslot = SUBSLOT_W'(next_frame % SUBSLOTS);
    pool_seq_frame.frame.bypass = field(next_frame, 1) [0];
    pool_seq_frame.frame.is_short = field(next_frame, 2) [0];
    pool_seq_frame.frame.code.is_short = field(next_frame, 2) [0];
    pool_seq_frame.frame.code.valid = 1'b1;
    pool_seq_frame.frame.code.desc_base = DESC_ADDR_W'(field(next_frame, 3));
    pool_seq_frame.frame.code.desc_count = (DESC_ADDR_W + 1)'(field(next_frame, 4));
    pool_seq_frame.frame.code.layers = LAYER_W'(field(next_frame, 5));
    pool_seq_frame.frame.code.ms_mode = mgz_minsum_e'(field(next_frame, 6) [0]);
    pool_seq_frame.frame.code.ms_param = 4'(field(next_frame, 7));
    pool_seq_frame.frame.iter_cap = ITER_W'(field(next_frame, 8));
    pool_seq_frame.frame.iter_budget = ITER_W'(field(next_frame, 9));
    pool_seq_frame.frame.stream = STREAM_W'(field(next_frame, 11));
  end

  // the bit deinterleaver's first-touch hold, raised at random when asked
  always_ff @(posedge clk) begin
    bitdi_seq_ft_hold <= $urandom_range(99) < ft_hold_percent;
  end

  assign pool_seq_valid = (next_frame < frames) && (gap == 0) && rst_n;
  assign pool_seq_slot_free = field(last_accepted, 10) [0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_frame <= reported;
      last_accepted <= 0;
      gap <= 0;
    end else if (pool_seq_valid && seq_pool_ready) begin
      slot_frame[next_frame%SUBSLOTS] <= next_frame;
      last_accepted <= next_frame;
      next_frame <= next_frame + 1;
      if (no_gaps || (next_frame + 1 < frames && (field(
              next_frame + 1, WORD_FLAGS
          ) & FLAG_NO_GAP) != 0)) begin
        gap <= 0;
      end else if (next_frame + 1 < frames && (field(
              next_frame + 1, WORD_FLAGS
          ) & FLAG_LATE) != 0) begin
        gap <= LATE_GAP;
      end else begin
        gap <= $urandom_range(0, 3) == 0 ? $urandom_range(1, 40) : 0;
      end
    end else if (gap != 0) begin
      gap <= gap - 1;
    end
  end

  // probes into the sequencer that classify each cycle of the running frame
  // and tell whether a case reached the situation it was written for
  logic probe_running;
  logic probe_blocked;
  logic probe_hazard;
  logic probe_full;
  logic probe_starved;
  logic probe_run_held;
  logic probe_squash;
  logic probe_behind;
  logic probe_reorder;
  logic probe_strand;
  int   probe_front;
  int   probe_squashed;

  always_comb begin
    probe_blocked = 1'b0;
    for (int slot = 0; slot < WINDOW; slot++) begin
      if (u_seq.in_layer[slot] && !u_seq.buf_q[slot].desc.repeat_group &&
          u_seq.run_whole[slot] && u_seq.busy[u_seq.buf_q[slot].desc.group]) begin
        probe_blocked = 1'b1;
      end
    end
    probe_running = u_seq.front_valid_q && u_seq.running_q && !u_seq.hold;
    probe_hazard = probe_running && !u_seq.go && !u_seq.cont_q && !u_seq.pick_valid &&
        probe_blocked;
    probe_full = probe_running && !u_seq.go && !u_seq.cont_q && u_seq.pick_valid &&
        !u_seq.select_stop && u_seq.stall;
    probe_starved = probe_running && !u_seq.go && !u_seq.cont_q && !u_seq.pick_valid &&
        !probe_blocked;
    // a hazard on an older entry cleared while a run of repeats was issuing
    probe_run_held = u_seq.go && u_seq.cont_q && (u_seq.quarter_now == 2'd0) &&
        u_seq.entry_now.desc.repeat_group &&
        ((u_seq.eligible & WINDOW'((1 << u_seq.cont_slot_q) - 1)) != '0);
    // the oldest entry of the layer waits on a hazard and a younger one goes
    probe_reorder = u_seq.go && !u_seq.cont_q && (u_seq.pick != '0) && u_seq.in_layer[0] &&
        !u_seq.buf_q[0].desc.repeat_group && u_seq.busy[u_seq.buf_q[0].desc.group];
    // a hazard in the first layer waits on the frame before
    probe_behind = probe_hazard && u_seq.back_valid_q && (u_seq.front_q.done == '0) &&
        (u_seq.buf_q[0].layer == '0);
    probe_squash = u_seq.squash_n && !u_seq.front_q.err;
    probe_strand = u_seq.go && !u_seq.cont_q && u_seq.lil_issued_q &&
        (int'(u_seq.pick) + int'(u_seq.run_len[u_seq.pick[$clog2(WINDOW)-1:0]]) ==
        int'(u_seq.buf_count_q));
    probe_front = slot_frame[int'(u_seq.front_q.subslot)];
    probe_squashed = u_seq.iter_to_back ? slot_frame[int'(u_seq.back_q.subslot)] : probe_front;
  end

  // cycle trace of one frame's issues, writes, squashes and hard decisions
  int trace_frame;

  always @(posedge clk) begin
    if (rst_n && trace_frame >= 0 && (probe_front == trace_frame || probe_squashed == trace_frame)) begin
      if (u_seq.go) begin
        $display("%0d issue group %0d quarter %0d layer %0d repeat %0d", cycles,
                 u_seq.issue_n.group, u_seq.quarter_now, u_seq.issue_n.layer,
                 u_seq.issue_n.repeat_group);
      end
      if (probe_hazard) begin
        $display("%0d hazard stall", cycles);
      end
      if (ldpc_seq_wb_valid) begin
        $display("%0d notice write %0d group %0d iter_done %0d converged %0d hd_done %0d", cycles,
                 ldpc_seq_wb.write, ldpc_seq_wb.group, ldpc_seq_wb.iter_done,
                 ldpc_seq_wb.converged, ldpc_seq_wb.hd_done);
      end
      if (seq_ldpc_squash) begin
        $display("%0d squash", cycles);
      end
      if (ldpc_pool_hd_valid) begin
        $display("%0d hard decisions group %0d", cycles, ldpc_pool_hd_group);
      end
    end
  end

  // per-frame counts
  longint first_issue[MAX_FRAMES];
  longint last_issue[MAX_FRAMES];
  longint issues[MAX_FRAMES];
  longint hazards[MAX_FRAMES];
  longint lead_hazards[MAX_FRAMES];
  longint full_stalls[MAX_FRAMES];
  longint starved[MAX_FRAMES];
  int run_held[MAX_FRAMES];
  int squashes[MAX_FRAMES];
  int behind[MAX_FRAMES];
  int reorders[MAX_FRAMES];
  int late_hazards[MAX_FRAMES];
  int strands[MAX_FRAMES];
  int ahead_faults[MAX_FRAMES];

  // scoreboard
  int passed;
  int failed;
  int since_report;
  int total_issues;

  task automatic judge(input int frame, input logic ok, input string detail);
    if (ok) begin
      passed++;
    end else begin
      failed++;
    end
    $display("%s %s frame %0d at cycle %0d: %s", ok ? "PASS" : "FAIL", frame_name(frame), frame,
             cycles, detail);
  endtask

  task automatic check_frame(input mgz_decoded_t decoded);
    int frame;
    int groups;
    int bad_groups;
    int expect_cover;
    longint switch_gap;
    logic ok;
    frame = slot_frame[int'(decoded.subslot)];
    ok = 1'b1;
    if (frame != reported) begin
      $display("frame %0d reported out of order (expected %0d)", frame, reported);
      ok = 1'b0;
    end
    if (decoded.status.iterations != ITER_W'(field(
            frame, 12
        )) || decoded.status.stop != mgz_stop_e'(field(
            frame, 13
        )) || decoded.status.err != (field(
            frame, 14
        ) [0] ? ERR_TABLE : ERR_NONE)) begin
      $display("frame %0d status iterations %0d stop %0d err %0d, expected %0d %0d %0d", frame,
               decoded.status.iterations, decoded.status.stop, decoded.status.err, field(frame, 12
               ), field(frame, 13), field(frame, 14));
      ok = 1'b0;
    end
    groups = int'(field(frame, 15));
    bad_groups = 0;
    if (field(frame, 14) == 0) begin
      for (int group = 0; group < groups; group++) begin
        if (hd_store[frame*GROUPS_NORMAL+group] !== hd_expect[frame*GROUPS_NORMAL+group]) begin
          bad_groups++;
        end
      end
    end
    if (bad_groups != 0) begin
      $display("frame %0d hard decisions differ in %0d groups", frame, bad_groups);
      ok = 1'b0;
    end
    // every completed iteration writes each circulant once and a squash
    // leaves none of the speculative iteration's writes behind
    if (field(frame, 14) == 0) begin
      int expected;
      if (field(frame, 1) [0]) begin
        expected = groups * int'(CIRC_SIZE / LANES);
      end else begin
        expected = int'(field(frame, 12)) * int'(field(frame, 4)) * int'(CIRC_SIZE / LANES);
      end
      if (hd_writes[frame] != expected) begin
        $display("frame %0d has %0d hard-decision writes, expected %0d", frame, hd_writes[frame],
                 expected);
        ok = 1'b0;
      end
    end
    // the case must have reached the situation it was written for
    expect_cover = int'(field(frame, WORD_COVER));
    if ((expect_cover & COVER_RUN_HELD) != 0 && run_held[frame] == 0) begin
      $display("frame %0d: no hazard cleared during a run of repeats", frame);
      ok = 1'b0;
    end
    if ((expect_cover & COVER_SQUASH) != 0 && squashes[frame] == 0) begin
      $display("frame %0d: no speculative iteration was squashed", frame);
      ok = 1'b0;
    end
    // the window starts each frame with the descriptors fetched so far, so
    // the no-loss rule is checked from the second iteration on
    if ((expect_cover & COVER_REORDER) != 0 && (reorders[frame] == 0 || late_hazards[frame] != 0))
        begin
      $display("frame %0d: %0d reorders, %0d hazard stalls after the first iteration", frame,
               reorders[frame], late_hazards[frame]);
      ok = 1'b0;
    end
    if ((expect_cover & COVER_BEHIND) != 0 && behind[frame] == 0) begin
      $display("frame %0d: no first-layer circulant waited on the frame before", frame);
      ok = 1'b0;
    end
    switch_gap = (frame == 0) ? -1 : first_issue[frame] - last_issue[frame-1] - 1;
    if ((expect_cover & COVER_SWITCH) != 0 && (frame == 0 || switch_gap > SWITCH_GAP_MAX)) begin
      $display("frame %0d: %0d idle cycles after the frame before, at most %0d allowed", frame,
               switch_gap, SWITCH_GAP_MAX);
      ok = 1'b0;
    end
    if ((expect_cover & COVER_AHEAD) != 0 &&
        (frame == 0 || switch_gap > AHEAD_GAP_MAX || lead_hazards[frame] != 0)) begin
      $display("frame %0d: %0d idle cycles and %0d hazard stalls before its first issue", frame,
               switch_gap, lead_hazards[frame]);
      ok = 1'b0;
    end
    if ((expect_cover & COVER_STRAND) != 0 && strands[frame] == 0) begin
      $display("frame %0d: no entry issued with nothing behind it after its layer's last", frame);
      ok = 1'b0;
    end
    if ((expect_cover & COVER_FAULT_AHEAD) != 0 && ahead_faults[frame] == 0) begin
      $display("frame %0d: no table error while fetched ahead", frame);
      ok = 1'b0;
    end
    if ((expect_cover & COVER_PROMPT) != 0 && next_frame > frame + 1) begin
      $display("frame %0d: reported after frame %0d was taken", frame, frame + 1);
      ok = 1'b0;
    end
    judge(frame, ok, $sformatf(
          "iterations %0d stop %0d err %0d, %0d issues, %0d hazard stalls, %0d reorders, %0d held runs, %0d squashes, %0d waits behind, %0d idle before",
          decoded.status.iterations,
          decoded.status.stop,
          decoded.status.err,
          issues[frame],
          hazards[frame],
          reorders[frame],
          run_held[frame],
          squashes[frame],
          behind[frame],
          switch_gap
          ));
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int frame = reported; frame < MAX_FRAMES; frame++) begin
        first_issue[frame] <= -1;
        issues[frame] <= 0;
        hazards[frame] <= 0;
        lead_hazards[frame] <= 0;
        full_stalls[frame] <= 0;
        starved[frame] <= 0;
        run_held[frame] <= 0;
        squashes[frame] <= 0;
        behind[frame] <= 0;
        reorders[frame] <= 0;
        late_hazards[frame] <= 0;
        strands[frame] <= 0;
        ahead_faults[frame] <= 0;
      end
    end else begin
      cycles <= cycles + 1;
      since_report <= since_report + 1;
      if (seq_ldpc_issue_valid) begin
        total_issues <= total_issues + 1;
      end
      if (u_seq.go) begin
        issues[probe_front] <= issues[probe_front] + 1;
        last_issue[probe_front] <= cycles;
        if (first_issue[probe_front] < 0) begin
          first_issue[probe_front] <= cycles;
        end
      end
      if (probe_hazard) begin
        hazards[probe_front] <= hazards[probe_front] + 1;
        if (first_issue[probe_front] < 0) begin
          lead_hazards[probe_front] <= lead_hazards[probe_front] + 1;
        end
        if (u_seq.front_q.started >= ITER_W'(2)) begin
          late_hazards[probe_front] <= late_hazards[probe_front] + 1;
        end
      end
      if (probe_full) begin
        full_stalls[probe_front] <= full_stalls[probe_front] + 1;
      end
      if (probe_starved) begin
        starved[probe_front] <= starved[probe_front] + 1;
      end
      if (probe_run_held) begin
        run_held[probe_front] <= run_held[probe_front] + 1;
      end
      if (probe_reorder) begin
        reorders[probe_front] <= reorders[probe_front] + 1;
      end
      if (probe_strand) begin
        strands[probe_front] <= strands[probe_front] + 1;
      end
      if (u_seq.u_fetch.ahead_fault) begin
        ahead_faults[next_frame] <= ahead_faults[next_frame] + 1;
      end
      if (probe_behind) begin
        behind[probe_front] <= behind[probe_front] + 1;
      end
      if (probe_squash) begin
        squashes[probe_squashed] <= squashes[probe_squashed] + 1;
      end
      if (seq_regs_err.table_error) begin
        table_errors <= table_errors + 1;
      end
      if (seq_regs_evt[0].valid && (seq_regs_evt[0].kind == EVT_ITERATIONS)) begin
        iteration_sum <= iteration_sum + int'(seq_regs_evt[0].amount);
      end
      if (seq_regs_evt[1].valid && (seq_regs_evt[1].kind == EVT_NONCONVERGED)) begin
        nonconverged <= nonconverged + 1;
      end
      if (seq_pool_decoded_valid) begin
        check_frame(seq_pool_decoded);
        reported <= reported + 1;
        since_report <= 0;
      end
    end
  end

  // one more core reset in mid-traffic, while a flagged frame issues
  bit reset_request;
  bit reset_fired;

  always @(posedge clk) begin
    if (rst_n && !reset_fired && probe_front < frames && u_seq.front_valid_q && (field(
            probe_front, WORD_FLAGS
        ) & FLAG_RESET) != 0 && issues[probe_front] >= RESET_AFTER_ISSUES) begin
      reset_request <= 1'b1;
    end
  end

  // hazard share of each code over its frames, from the first to the last
  // issue; a code whose share passes the limit fails
  task automatic hazard_table(input real limit);
    int frame;
    frame = 0;
    $display("%12s %11s %9s %9s %9s %8s %8s", "code", "circulants", "cycles", "issues", "hazards",
             "share", "lost");
    while (frame < frames) begin
      int last;
      longint window;
      longint issued;
      longint stalls;
      real share;
      real lost;
      last = frame;
      while (last + 1 < frames && field(
          last + 1, WORD_CODE
      ) == field(
          frame, WORD_CODE
      )) begin
        last++;
      end
      window = last_issue[last] - first_issue[frame] + 1;
      issued = 0;
      // stalls of the first frame before its first issue fall outside the
      // window and belong to the code switch
      stalls = -lead_hazards[frame];
      for (int index = frame; index <= last; index++) begin
        issued += issues[index];
        stalls += hazards[index];
      end
      share = 100.0 * real'(stalls) / real'(window);
      lost  = 100.0 * real'(window - issued) / real'(window);
      $display("%12s %11d %9d %9d %9d %7.2f%% %7.2f%%", frame_name(frame), field(frame, 4), window,
               issued, stalls, share, lost);
      if (share > limit) begin
        failed++;
        $display("FAIL %s hazard share %.2f%% above %.1f%%", frame_name(frame), share, limit);
      end else begin
        passed++;
      end
      frame = last + 1;
    end
  endtask

  // share of cycles, from the first issue to the last, that issued a
  // circulant that was not squashed; each such circulant (or quarter)
  // writes its hard decisions exactly once
  task automatic issue_share(input real limit);
    longint window;
    longint committed;
    longint all_issues;
    longint stalls;
    longint full;
    longint empty;
    real share;
    window = last_issue[frames-1] - first_issue[0] + 1;
    committed = 0;
    all_issues = 0;
    stalls = -lead_hazards[0];
    full = 0;
    empty = 0;
    for (int frame = 0; frame < frames; frame++) begin
      committed += hd_writes[frame];
      all_issues += issues[frame];
      stalls += hazards[frame];
      full += full_stalls[frame];
      empty += starved[frame];
    end
    share = 100.0 * real'(committed) / real'(window);
    $display(
        "issue share %.2f%%: %0d committed of %0d issued in %0d cycles; hazard %0d, full %0d, starved %0d",
        share, committed, all_issues, window, stalls, full, empty);
    if (share < limit) begin
      failed++;
      $display("FAIL issue_share %.2f%% below %.1f%%", share, limit);
    end else begin
      passed++;
    end
  endtask

  initial begin
    string dir;
    int fd;
    real hazard_limit;
    real issue_limit;
    if (!$value$plusargs("vectors=%s", dir)) begin
      dir = "build/decoder/vectors";
    end
    if (!$value$plusargs("reset_at=%d", reset_at)) begin
      reset_at = 3000;
    end
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    if (!$value$plusargs("hazard_limit=%f", hazard_limit)) begin
      hazard_limit = -1.0;
    end
    if (!$value$plusargs("issue_limit=%f", issue_limit)) begin
      issue_limit = -1.0;
    end
    no_gaps = $test$plusargs("no_gaps");
    if (!$value$plusargs("ft_hold=%d", ft_hold_percent)) begin
      ft_hold_percent = 0;
    end
    if (!$value$plusargs("trace_frame=%d", trace_frame)) begin
      trace_frame = -1;
    end
    void'($urandom(seed));
    fd = $fopen({dir, "/count.txt"}, "r");
    if (fd == 0) begin
      $display("vectors missing in %s", dir);
      $display("0 passed, 1 failed");
      $finish;
    end
    void'($fscanf(fd, "%d", frames));
    $fclose(fd);
    $readmemh({dir, "/desc.hex"}, desc_mem);
    $readmemh({dir, "/frames.hex"}, frame_mem);
    $readmemh({dir, "/llr.hex"}, llr_mem);
    $readmemh({dir, "/hd.hex"}, hd_expect);
    passed = 0;
    failed = 0;
    table_errors = 0;
    iteration_sum = 0;
    nonconverged = 0;
    reported = 0;
    cycles = 0;
    since_report = 0;
    late_writes = 0;
    ft_port_faults = 0;
    total_issues = 0;
    reset_request = 1'b0;
    reset_fired = 1'b0;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    // one core reset in mid-frame; the frames not yet reported are offered
    // again from the first cycle after it
    if (reset_at > 0) begin
      while (cycles < reset_at) begin
        @(posedge clk);
      end
      rst_n <= 1'b0;
      repeat (3) @(posedge clk);
      rst_n <= 1'b1;
    end
    while (reported < frames && since_report < WATCHDOG) begin
      @(posedge clk);
      if (reset_request && !reset_fired) begin
        reset_fired = 1'b1;
        $display("core reset at cycle %0d, frame %0d issuing", cycles, probe_front);
        rst_n <= 1'b0;
        repeat (3) @(posedge clk);
        rst_n <= 1'b1;
      end
    end
    repeat (20) @(posedge clk);
    if (reported < frames) begin
      $display("FAIL watchdog: %0d of %0d frames reported, none in the last %0d cycles", reported,
               frames, since_report);
      failed += frames - reported;
    end
    begin
      int expect_errors;
      int expect_sum;
      int expect_nonconverged;
      expect_errors = 0;
      expect_sum = 0;
      expect_nonconverged = 0;
      for (int frame = 0; frame < frames; frame++) begin
        if (field(frame, 14) != 0) begin
          expect_errors++;
        end else if (!field(frame, 1) [0]) begin
          expect_sum += int'(field(frame, 12));
          if (field(frame, 13) != 0) begin
            expect_nonconverged++;
          end
        end
      end
      if (table_errors != expect_errors || iteration_sum != expect_sum ||
          nonconverged != expect_nonconverged) begin
        $display(
            "FAIL statistics: table errors %0d, iterations %0d, nonconverged %0d; expected %0d %0d %0d",
            table_errors, iteration_sum, nonconverged, expect_errors, expect_sum,
            expect_nonconverged);
        failed++;
      end else begin
        passed++;
      end
    end
    if (!seq_regs_idle) begin
      $display("FAIL idle: decoder not idle at the end");
      failed++;
    end
    if (late_writes != 0) begin
      $display("FAIL late_writes: %0d hard-decision writes after their frame's report",
               late_writes);
      failed++;
    end
    if (ft_port_faults != 0) begin
      $display("FAIL first_touch_port: %0d pool reads outside the first cycle of a first-touch run",
               ft_port_faults);
      failed++;
    end
    if (reported == frames && hazard_limit >= 0.0) begin
      hazard_table(hazard_limit);
    end
    if (reported == frames && issue_limit >= 0.0) begin
      issue_share(issue_limit);
    end
    $display("%0d circulant issues in %0d cycles", total_issues, cycles);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
