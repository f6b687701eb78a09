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
  input logic                            clk,
  input logic                            rst_n,
  input logic                            seq_ldpc_issue_valid,
  input mgz_issue_t                      seq_ldpc_issue,
  input logic                            seq_ldpc_squash,
  input logic                            app_wr_en,
  input logic       [       GROUP_W-1:0] app_wr_group,
  input logic       [$clog2(QF_DEPTH):0] qf_count,
  input logic       [$clog2(LQ_DEPTH):0] lq_count,
  input logic                            qf_wr_en,
  input logic                            wb_fire,
  input logic                            ldpc_pool_hd_valid,
  input logic       [     CIRC_SIZE-1:0] ldpc_pool_hd_data
);

  localparam int unsigned WORDS = CIRC_SIZE / LANES;

  typedef struct {
    int group;
    int quarter;
    bit layer_first;
    int issued;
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
  .seq_ldpc_squash     (seq_ldpc_squash),
  .app_wr_en           (app_wr_en),
  .app_wr_group        (commit_group),
  .qf_count            (qf_count_q),
  .lq_count            (lq_count_q),
  .qf_wr_en            (qf_wr_en),
  .wb_fire             (wb_fire),
  .ldpc_pool_hd_valid  (ldpc_pool_hd_valid),
  .ldpc_pool_hd_data   (ldpc_pool_hd_data)
);
