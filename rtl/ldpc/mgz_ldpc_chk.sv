// checkers read only a few fields of the structs they are given, and sample
// the reset in their disable clauses
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off SYNCASYNCNET */
module mgz_ldpc_chk
  import mgz_pkg::*;
#(
    parameter int unsigned LANES = 360,
    parameter int unsigned QF_DEPTH = 64,
    parameter int unsigned LQ_DEPTH = 16
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                seq_ldpc_issue_valid,
    input mgz_issue_t                          seq_ldpc_issue,
    input logic           [               1:0] issue_word,
    input logic           [ $clog2(LANES)-1:0] issue_amount,
    input logic                                seq_ldpc_squash,
    input logic                                app_wr_en,
    input logic           [       GROUP_W-1:0] app_wr_group,
    input logic           [$clog2(QF_DEPTH):0] qf_count,
    input logic           [$clog2(LQ_DEPTH):0] lq_count,
    input logic                                qf_wr_en,
    input logic                                wb_fire,
    input logic                                ldpc_seq_wb_valid,
    input mgz_writeback_t                      ldpc_seq_wb,
    input logic                                ldpc_pool_hd_valid,
    input logic           [     SUBSLOT_W-1:0] ldpc_pool_hd_subslot,
    input logic           [     CIRC_SIZE-1:0] ldpc_pool_hd_data
);

  localparam int unsigned WORDS = CIRC_SIZE / LANES;
  localparam int unsigned SUBSLOTS = 1 << SUBSLOT_W;

  typedef struct {
    int group;
    int quarter;
    bit layer_first;
    int issued;
    int subslot;
    bit iter_last;
  } issued_t;

  issued_t in_flight[$];
  int layer_ends[$];
  int writes_pending[GROUPS_NORMAL];
  int cycle;
  int last_write;
  int last_subslot[GROUPS_NORMAL];
  int run_issued;
  logic run_start;
  logic switch_clear;
  logic run_covered;
  logic group_clear;
  logic order_ok;
  logic time_ok;
  logic app_live_ok;
  logic hd_live_ok;

  // writes counted here from the memory port itself, apart from the
  // sequencer's own counters
  assign group_clear = (writes_pending[int'(seq_ldpc_issue.group)] == 0);
  assign run_start = (seq_ldpc_issue.quarter == '0) && !seq_ldpc_issue.repeat_group;
  assign switch_clear = group_clear ||
      (last_subslot[int'(seq_ldpc_issue.group)] == int'(seq_ldpc_issue.subslot));
  assign run_covered = (writes_pending[int'(seq_ldpc_issue.group)] <= run_issued);

  // subslot of each group's last issue, and the issues of the run in progress
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_issued <= 0;
      for (int group = 0; group < GROUPS_NORMAL; group++) begin
        last_subslot[group] <= -1;
      end
    end else if (seq_ldpc_issue_valid) begin
      run_issued <= run_start ? 1 : run_issued + 1;
      last_subslot[int'(seq_ldpc_issue.group)] <= int'(seq_ldpc_issue.subslot);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle <= 0;
      last_write <= -1000;
      in_flight.delete();
      layer_ends.delete();
      for (int group = 0; group < GROUPS_NORMAL; group++) begin
        writes_pending[group] <= 0;
      end
      order_ok <= 1'b1;
      time_ok  <= 1'b1;
    end else begin
      cycle <= cycle + 1;
      if (seq_ldpc_squash) begin
        in_flight.delete();
        layer_ends.delete();
        last_write <= -1000;
        for (int group = 0; group < GROUPS_NORMAL; group++) begin
          writes_pending[group] <= 0;
        end
      end else begin
        int delta[GROUPS_NORMAL];
        for (int group = 0; group < GROUPS_NORMAL; group++) begin
          delta[group] = 0;
        end
        if (seq_ldpc_issue_valid) begin
          issued_t entry;
          entry.group = int'(seq_ldpc_issue.group);
          entry.quarter = int'(seq_ldpc_issue.quarter);
          entry.layer_first = seq_ldpc_issue.layer_first;
          entry.issued = cycle;
          entry.subslot = int'(seq_ldpc_issue.subslot);
          entry.iter_last = seq_ldpc_issue.iter_last;
          in_flight.push_back(entry);
          if (seq_ldpc_issue.layer_last && (seq_ldpc_issue.quarter == '0)) begin
            layer_ends.push_back(cycle);
          end
          delta[entry.group] += 1;
        end
        if (app_wr_en) begin
          issued_t entry;
          int expected;
          order_ok <= 1'b1;
          time_ok  <= 1'b1;
          if (in_flight.size() == 0) begin
            order_ok <= 1'b0;
          end else begin
            entry = in_flight.pop_front();
            if (entry.group != int'(app_wr_group)) begin
              order_ok <= 1'b0;
            end
            if (entry.layer_first && (entry.quarter == 0)) begin
              if (layer_ends.size() == 0) begin
                time_ok <= 1'b0;
              end else begin
                expected = layer_ends.pop_front() + int'(LDPC_P) + 1;
                if (last_write + 1 > expected) begin
                  expected = last_write + 1;
                end
                time_ok <= (cycle == expected);
              end
            end else begin
              time_ok <= (cycle == last_write + 1);
            end
          end
          last_write <= cycle;
          delta[int'(app_wr_group)] -= 1;
        end
        for (int group = 0; group < GROUPS_NORMAL; group++) begin
          writes_pending[group] <= writes_pending[group] + delta[group];
        end
      end
    end
  end

  // squashed writes: once an iteration of a frame has converged, every
  // circulant of that frame issued after it belongs to the speculative
  // iteration and must leave neither an APP write nor a hard decision. The
  // frame is followed by its subslot from the convergence notice until a new
  // frame issues its first iteration there.
  issued_t landed;
  bit landed_valid;
  bit app_closed[SUBSLOTS];
  bit hd_closed[SUBSLOTS];
  bit iter_results[$];
  int end_subslot;
  int hd_last_subslot;
  logic reopen;
  logic iter_converged;
  logic hd_end;
  logic hd_end_converged;

  assign reopen = seq_ldpc_issue_valid && seq_ldpc_issue.first_iter &&
      seq_ldpc_issue.layer_first && (seq_ldpc_issue.quarter == '0);
  assign iter_converged = ldpc_seq_wb_valid && ldpc_seq_wb.iter_done && ldpc_seq_wb.converged;
  assign hd_end = ldpc_seq_wb_valid && ldpc_seq_wb.hd_done;

  // the write that lands now, as the order check above pops it
  always_comb begin
    hd_end_converged = hd_end && (iter_results.size() != 0) && iter_results[0];
    landed_valid = app_wr_en && !seq_ldpc_squash && (in_flight.size() != 0);
    landed = landed_valid ? in_flight[0] : '{default: 0};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      app_live_ok <= 1'b1;
      hd_live_ok <= 1'b1;
      end_subslot <= -1;
      hd_last_subslot <= -1;
      iter_results.delete();
      for (int subslot = 0; subslot < SUBSLOTS; subslot++) begin
        app_closed[subslot] <= 1'b0;
        hd_closed[subslot]  <= 1'b0;
      end
    end else begin
      app_live_ok <= 1'b1;
      hd_live_ok  <= 1'b1;
      if (landed_valid) begin
        if (app_closed[landed.subslot] || (iter_converged && (landed.subslot == end_subslot))) begin
          app_live_ok <= 1'b0;
        end
        if (landed.iter_last) begin
          end_subslot <= landed.subslot;
        end
      end
      if (ldpc_pool_hd_valid) begin
        if (hd_closed[int'(ldpc_pool_hd_subslot)] ||
            (hd_end_converged && (int'(ldpc_pool_hd_subslot) == hd_last_subslot))) begin
          hd_live_ok <= 1'b0;
        end
        hd_last_subslot <= int'(ldpc_pool_hd_subslot);
      end
      if (ldpc_seq_wb_valid && ldpc_seq_wb.iter_done) begin
        iter_results.push_back(ldpc_seq_wb.converged);
        if (ldpc_seq_wb.converged && (end_subslot >= 0)) begin
          app_closed[end_subslot] <= 1'b1;
        end
      end
      if (hd_end && (iter_results.size() != 0)) begin
        void'(iter_results.pop_front());
        if (hd_end_converged && (hd_last_subslot >= 0)) begin
          hd_closed[hd_last_subslot] <= 1'b1;
        end
      end
      if (reopen) begin
        app_closed[int'(seq_ldpc_issue.subslot)] <= 1'b0;
        hd_closed[int'(seq_ldpc_issue.subslot)]  <= 1'b0;
      end
    end
  end

  // no circulant reads a group with a write still in the pipeline, except a
  // repeated occurrence and the later quarters of the same circulant
  a_no_read_before_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_ldpc_issue_valid && !seq_ldpc_squash && (seq_ldpc_issue.quarter == '0) &&
        !seq_ldpc_issue.repeat_group |-> group_clear);

  // nor a group whose writes in flight belong to the frame before (a frame
  // switch)
  a_switch_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_ldpc_issue_valid && !seq_ldpc_squash && run_start |-> switch_clear);

  // later quarters and repeats wait only on the writes of their own run
  a_run_exempt :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_ldpc_issue_valid && !seq_ldpc_squash && !run_start |-> run_covered);

  // write-back in issue order, on the fixed schedule: a layer's first write
  // lands LDPC_P + 1 cycles after its last issue (LDPC_P plus the layer
  // degree after its first one), or right after the layer before it
  a_write_order :
  assert property (@(posedge clk) disable iff (!rst_n) order_ok);

  a_write_schedule :
  assert property (@(posedge clk) disable iff (!rst_n) time_ok);

  // no write of a squashed circulant reaches the APP memory or the pool
  a_squashed_app_write :
  assert property (@(posedge clk) disable iff (!rst_n) app_live_ok);

  a_squashed_hd_write :
  assert property (@(posedge clk) disable iff (!rst_n) hd_live_ok);

  // the issue decode: lane l of quarter w reads row (l * WORDS + w + s) mod
  // CIRC_SIZE of the group, as the rotate proof states it at 12 lanes
  a_issue_decode :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_ldpc_issue_valid && (int'(seq_ldpc_issue.shift) < CIRC_SIZE) |->
        (int'(issue_amount) < LANES) && (int'(issue_word) < WORDS) &&
        (int'(issue_amount) * WORDS + ((WORDS > 1) ? int'(issue_word) : 0) ==
         (int'(seq_ldpc_issue.quarter) + int'(seq_ldpc_issue.shift)) % CIRC_SIZE));

  a_qfifo_bound :
  assert property (@(posedge clk) disable iff (!rst_n) (qf_count <= ($clog2(
      QF_DEPTH
  ) + 1)'(QF_DEPTH)) && !(qf_wr_en && !wb_fire && (qf_count == ($clog2(
      QF_DEPTH
  ) + 1)'(QF_DEPTH))));

  a_qfifo_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) wb_fire |-> (qf_count != '0));

  a_layer_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) lq_count <= ($clog2(
      LQ_DEPTH
  ) + 1)'(LQ_DEPTH));

  a_hd_known :
  assert property (@(posedge clk) disable iff (!rst_n) ldpc_pool_hd_valid |-> !$isunknown(
      ldpc_pool_hd_data
  ));

  a_squash_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) seq_ldpc_squash |-> !seq_ldpc_issue_valid);

endmodule

bind mgz_ldpc mgz_ldpc_chk #(
    .LANES   (LANES),
    .QF_DEPTH(QF_DEPTH),
    .LQ_DEPTH(LQ_DEPTH)
) u_ldpc_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .seq_ldpc_issue_valid(seq_ldpc_issue_valid),
    .seq_ldpc_issue      (seq_ldpc_issue),
    .issue_word          (2'(issue_word)),
    .issue_amount        (issue_amount),
    .seq_ldpc_squash     (seq_ldpc_squash),
    .app_wr_en           (app_wr_en),
    .app_wr_group        (commit_group),
    .qf_count            (qf_count_q),
    .lq_count            (lq_count_q),
    .qf_wr_en            (qf_wr_en),
    .wb_fire             (wb_fire),
    .ldpc_seq_wb_valid   (ldpc_seq_wb_valid),
    .ldpc_seq_wb         (ldpc_seq_wb),
    .ldpc_pool_hd_valid  (ldpc_pool_hd_valid),
    .ldpc_pool_hd_subslot(ldpc_pool_hd_subslot),
    .ldpc_pool_hd_data   (ldpc_pool_hd_data)
);
