module mgz_ldpc_commit
  import mgz_pkg::*;
#(
    parameter  int unsigned LANES   = 360,
    parameter  int unsigned WORDS   = 1,
    localparam int unsigned WORD_W  = (WORDS > 1) ? $clog2(WORDS) : 1,
    localparam int unsigned QLANE_W = APP_W + 1
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic                                        squash,
    input  logic                                        stage_valid,
    input  logic           [SUBSLOT_W-1:0]              stage_subslot,
    input  logic           [  GROUP_W-1:0]              stage_group,
    input  logic           [   WORD_W-1:0]              stage_word,
    input  logic           [   WORD_W-1:0]              stage_quarter,
    input  logic                                        stage_layer_last,
    input  logic                                        stage_iter_last,
    input  logic                                        stage_run_last,
    input  logic                                        stage_repeat,
    input  logic                                        stage_held,
    input  logic           [    LANES-1:0][QLANE_W-1:0] stage_data,
    output logic                                        commit_valid,
    output logic           [  GROUP_W-1:0]              commit_group,
    output logic           [   WORD_W-1:0]              commit_word,
    output logic           [    LANES-1:0][  APP_W-1:0] commit_data,
    output logic                                        ldpc_seq_wb_valid,
    output mgz_writeback_t                              ldpc_seq_wb,
    output logic                                        ldpc_pool_hd_valid,
    output logic           [SUBSLOT_W-1:0]              ldpc_pool_hd_subslot,
    output logic           [  GROUP_W-1:0]              ldpc_pool_hd_group,
    output logic           [ HD_WORDS-1:0]              ldpc_pool_hd_mask,
    output logic           [CIRC_SIZE-1:0]              ldpc_pool_hd_data
);

  localparam int unsigned HD_DELAY = 3;
  localparam logic signed [APP_W-1:0] APP_HIGH = APP_W'(APP_MAX);
  localparam logic signed [APP_W-1:0] APP_LOW = -APP_W'(APP_MAX);

  // repeat accumulation and hard-decision compare, write-back stage 5
  logic [WORDS-1:0][LANES-1:0][APP_W-1:0] previous_q;
  logic [LANES-1:0][APP_W-1:0] final_value;
  logic [LANES-1:0] hard_change;
  logic wr_valid_q;
  logic [SUBSLOT_W-1:0] wr_subslot_q;
  logic [GROUP_W-1:0] wr_group_q;
  logic [WORD_W-1:0] wr_word_q;
  logic wr_iter_end_q;
  logic wr_held_q;
  logic wr_changed_q;
  logic [LANES-1:0][APP_W-1:0] wr_data_q;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_final
    logic signed [APP_W:0] total;
    always_comb begin
      total = (APP_W + 1)'($signed(previous_q[(WORDS>1)?stage_word : '0][lane])) +
          (APP_W + 1)'($signed(stage_data[lane][APP_W-1:0]));
      if (!stage_repeat) begin
        final_value[lane] = stage_data[lane][APP_W-1:0];
      end else if (total > (APP_W + 1)'(APP_HIGH)) begin
        final_value[lane] = APP_HIGH;
      end else if (total < (APP_W + 1)'(APP_LOW)) begin
        final_value[lane] = APP_LOW;
      end else begin
        final_value[lane] = APP_W'(total);
      end
    end
    assign hard_change[lane] = final_value[lane][APP_W-1] ^ stage_data[lane][QLANE_W-1];
  end

  for (genvar word = 0; word < WORDS; word++) begin : g_previous
    always_ff @(posedge clk) begin
      if (stage_valid && (stage_word == WORD_W'(word))) begin
        previous_q[word] <= final_value;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_valid_q <= 1'b0;
    end else begin
      wr_valid_q <= stage_valid & ~squash;
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid) begin
      wr_subslot_q  <= stage_subslot;
      wr_group_q    <= stage_group;
      wr_word_q     <= stage_word;
      wr_iter_end_q <= stage_iter_last;
      wr_held_q     <= stage_held;
      wr_changed_q  <= stage_run_last & (|hard_change);
      wr_data_q     <= final_value;
    end
  end

  // app write and convergence, write-back stage 6
  logic wr_commit;
  logic wr_iter_end;
  logic converged_acc_q;
  logic iter_done_q;
  logic converged_q;
  logic wr_step;
  logic [SUBSLOT_W-1:0] end_subslot_q;
  logic wr_drop;

  // the sequencer's squash comes a cycle after the convergence result, so a
  // speculative write of the converged frame that reaches this stage in the
  // cycle of the result is dropped here
  assign wr_drop      = iter_done_q & converged_q & (wr_subslot_q == end_subslot_q);
  assign wr_commit    = wr_valid_q & ~squash & ~wr_drop;
  assign wr_iter_end  = wr_iter_end_q;
  assign wr_step      = wr_held_q & ~wr_changed_q;
  assign commit_valid = wr_commit;
  assign commit_group = wr_group_q;
  assign commit_word  = wr_word_q;
  assign commit_data  = wr_data_q;

  always_ff @(posedge clk) begin
    if (wr_commit && wr_iter_end) begin
      end_subslot_q <= wr_subslot_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      converged_acc_q <= 1'b1;
      iter_done_q     <= 1'b0;
      converged_q     <= 1'b0;
    end else if (squash) begin
      converged_acc_q <= 1'b1;
      iter_done_q     <= 1'b0;
      converged_q     <= 1'b0;
    end else begin
      iter_done_q <= wr_commit & wr_iter_end;
      if (wr_commit) begin
        converged_q     <= converged_acc_q & wr_step;
        converged_acc_q <= wr_iter_end | (converged_acc_q & wr_step);
      end
    end
  end

  // hard decisions wait in a short line so that a squash can still cancel
  // those of a speculative iteration; an iteration's end commits its own
  typedef struct packed {
    logic [SUBSLOT_W-1:0] subslot;
    logic [GROUP_W-1:0] group;
    logic [HD_WORDS-1:0] mask;
    logic [CIRC_SIZE-1:0] data;
    logic iter_end;
  } hd_entry_t;

  hd_entry_t hd_in;
  hd_entry_t [HD_DELAY-1:0] hd_line_q;
  logic [HD_DELAY-1:0] hd_valid_q;
  logic [HD_DELAY-1:0] hd_commit_q;
  logic hd_out_valid;
  logic hd_done_q;

  always_comb begin
    hd_in.subslot  = wr_subslot_q;
    hd_in.group    = wr_group_q;
    hd_in.iter_end = wr_iter_end;
    hd_in.data     = '0;
    if (WORDS > 1) begin
      hd_in.mask = HD_WORDS'(1) << wr_word_q;
      for (int lane = 0; lane < LANES; lane++) begin
        hd_in.data[lane*WORDS+int'(wr_word_q)] = wr_data_q[lane][APP_W-1];
      end
    end else begin
      hd_in.mask = '1;
      for (int lane = 0; lane < LANES; lane++) begin
        hd_in.data[lane] = wr_data_q[lane][APP_W-1];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hd_valid_q  <= '0;
      hd_commit_q <= '0;
      hd_done_q   <= 1'b0;
    end else begin
      hd_valid_q[0]  <= wr_commit;
      hd_commit_q[0] <= wr_commit & wr_iter_end;
      for (int stage = 1; stage < HD_DELAY; stage++) begin
        hd_valid_q[stage]  <= hd_valid_q[stage-1] & (hd_commit_q[stage-1] | ~squash);
        hd_commit_q[stage] <= hd_commit_q[stage-1] | (wr_commit & wr_iter_end);
      end
      hd_done_q <= hd_out_valid & hd_line_q[HD_DELAY-1].iter_end;
    end
  end

  always_ff @(posedge clk) begin
    if (wr_commit) begin
      hd_line_q[0] <= hd_in;
    end
    for (int stage = 1; stage < HD_DELAY; stage++) begin
      if (hd_valid_q[stage-1]) begin
        hd_line_q[stage] <= hd_line_q[stage-1];
      end
    end
  end

  assign hd_out_valid         = hd_valid_q[HD_DELAY-1] & (hd_commit_q[HD_DELAY-1] | ~squash);
  assign ldpc_pool_hd_valid   = hd_out_valid;
  assign ldpc_pool_hd_subslot = hd_line_q[HD_DELAY-1].subslot;
  assign ldpc_pool_hd_group   = hd_line_q[HD_DELAY-1].group;
  assign ldpc_pool_hd_mask    = hd_line_q[HD_DELAY-1].mask;
  assign ldpc_pool_hd_data    = hd_line_q[HD_DELAY-1].data;

  // notices to the sequencer
  always_comb begin
    ldpc_seq_wb.write     = stage_valid & ~squash;
    ldpc_seq_wb.group     = stage_group;
    ldpc_seq_wb.layer_end = stage_layer_last & (stage_quarter == WORD_W'(WORDS - 1));
    ldpc_seq_wb.iter_done = iter_done_q;
    ldpc_seq_wb.converged = converged_q;
    ldpc_seq_wb.hd_done   = hd_done_q;
    ldpc_seq_wb_valid     = ldpc_seq_wb.write | iter_done_q | hd_done_q;
  end

endmodule
