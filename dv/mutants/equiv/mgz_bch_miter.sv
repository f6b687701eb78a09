`ifdef FAIL_WITH_DONE
`define MGZ_BCH_COPY mgz_bch
`else
`define MGZ_BCH_COPY mgz_bch_mutant
`endif

module mgz_bch_miter
  import mgz_pkg::*;
#(
    parameter int unsigned LANES = 90,
    parameter int unsigned CHIEN_PAR = 30,
    parameter int unsigned SLOTS = 3
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             pool_bch_valid,
    input mgz_slot_frame_t                  pool_bch_frame,
    input logic                             pool_bch_hd_rd_ready,
    input logic             [CIRC_SIZE-1:0] pool_bch_hd_rd_data,
    input logic                             out_bch_req_valid,
    input mgz_correct_req_t                 out_bch_req,
    input logic                             out_bch_ready
);

  typedef struct packed {
    logic                 pool_ready;
    logic                 hd_rd_valid;
    logic [SUBSLOT_W-1:0] hd_rd_subslot;
    logic [GROUP_W-1:0]   hd_rd_group;
    logic                 result_valid;
    mgz_bch_result_t      result;
    mgz_stat_evt_t        evt;
    logic                 req_ready;
    logic                 out_valid;
    logic [CIRC_SIZE-1:0] out_data;
    logic                 out_last;
  } bch_out_t;

  bch_out_t original;
  bch_out_t mutant;

  mgz_bch #(
      .LANES    (LANES),
      .CHIEN_PAR(CHIEN_PAR),
      .SLOTS    (SLOTS)
  ) u_original (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .pool_bch_valid        (pool_bch_valid),
      .pool_bch_frame        (pool_bch_frame),
      .bch_pool_ready        (original.pool_ready),
      .bch_pool_hd_rd_valid  (original.hd_rd_valid),
      .bch_pool_hd_rd_subslot(original.hd_rd_subslot),
      .bch_pool_hd_rd_group  (original.hd_rd_group),
      .pool_bch_hd_rd_ready  (pool_bch_hd_rd_ready),
      .pool_bch_hd_rd_data   (pool_bch_hd_rd_data),
      .bch_pool_result_valid (original.result_valid),
      .bch_pool_result       (original.result),
      .bch_regs_evt          (original.evt),
      .out_bch_req_valid     (out_bch_req_valid),
      .out_bch_req           (out_bch_req),
      .bch_out_req_ready     (original.req_ready),
      .bch_out_valid         (original.out_valid),
      .bch_out_data          (original.out_data),
      .bch_out_last          (original.out_last),
      .out_bch_ready         (out_bch_ready)
  );

  // with FAIL_WITH_DONE both copies are the design, and the proof shows that
  // the unit reads the search's fail flag only with its done pulse
  `MGZ_BCH_COPY #(
      .LANES    (LANES),
      .CHIEN_PAR(CHIEN_PAR),
      .SLOTS    (SLOTS)
  ) u_mutant (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .pool_bch_valid        (pool_bch_valid),
      .pool_bch_frame        (pool_bch_frame),
      .bch_pool_ready        (mutant.pool_ready),
      .bch_pool_hd_rd_valid  (mutant.hd_rd_valid),
      .bch_pool_hd_rd_subslot(mutant.hd_rd_subslot),
      .bch_pool_hd_rd_group  (mutant.hd_rd_group),
      .pool_bch_hd_rd_ready  (pool_bch_hd_rd_ready),
      .pool_bch_hd_rd_data   (pool_bch_hd_rd_data),
      .bch_pool_result_valid (mutant.result_valid),
      .bch_pool_result       (mutant.result),
      .bch_regs_evt          (mutant.evt),
      .out_bch_req_valid     (out_bch_req_valid),
      .out_bch_req           (out_bch_req),
      .bch_out_req_ready     (mutant.req_ready),
      .bch_out_valid         (mutant.out_valid),
      .bch_out_data          (mutant.out_data),
      .bch_out_last          (mutant.out_last),
      .out_bch_ready         (out_bch_ready)
  );

  // both copies leave the same reset, after which every input is free
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  // the group register has no reset, so both copies start with the same word
  always_comb begin
    if (!started) begin
      assume (!rst_n);
      assume (u_original.syn_group_s3_q == u_mutant.syn_group_s3_q);
    end
  end

  // the cut blocks give both copies the same outputs
  always_comb begin
    assume (u_original.u_syndrome_normal.syndromes_s4 == u_mutant.u_syndrome_normal.syndromes_s4);
    assume (u_original.u_syndrome_short.syndromes_s4 == u_mutant.u_syndrome_short.syndromes_s4);
    assume (u_original.u_bm.done == u_mutant.u_bm.done);
    assume (u_original.u_bm.locator == u_mutant.u_bm.locator);
    assume (u_original.u_bm.length == u_mutant.u_bm.length);
    assume (u_original.u_bm.length_over_t == u_mutant.u_bm.length_over_t);
    assume (u_original.u_search.done == u_mutant.u_search.done);
    assume (u_original.u_search.list == u_mutant.u_search.list);
    assume (u_original.u_search.found == u_mutant.u_search.found);
`ifdef FAIL_WITH_DONE
    if (u_original.u_search.done) assume (u_original.u_search.fail == u_mutant.u_search.fail);
`else
    assume (u_original.u_search.fail == u_mutant.u_search.fail);
`endif
    assume (u_original.u_correct.bch_out_req_ready == u_mutant.u_correct.bch_out_req_ready);
    assume (u_original.u_correct.list_rd_en == u_mutant.u_correct.list_rd_en);
    assume (u_original.u_correct.list_rd_subslot == u_mutant.u_correct.list_rd_subslot);
    assume (u_original.u_correct.cor_arb_req_s0 == u_mutant.u_correct.cor_arb_req_s0);
    assume (u_original.u_correct.cor_arb_subslot_s0 == u_mutant.u_correct.cor_arb_subslot_s0);
    assume (u_original.u_correct.cor_arb_group_s0 == u_mutant.u_correct.cor_arb_group_s0);
    assume (u_original.u_correct.bch_out_valid == u_mutant.u_correct.bch_out_valid);
    assume (u_original.u_correct.bch_out_data == u_mutant.u_correct.bch_out_data);
    assume (u_original.u_correct.bch_out_last == u_mutant.u_correct.bch_out_last);
    assume (u_original.g_list_ram[0].u_list_ram.rd_data == u_mutant.g_list_ram[0].u_list_ram.rd_data);
    assume (u_original.g_list_ram[1].u_list_ram.rd_data == u_mutant.g_list_ram[1].u_list_ram.rd_data);
  end

  // data fields count only with their valid, as the consumers read them
  function automatic bch_out_t seen(bch_out_t value);
    bch_out_t result;
    result = value;
    if (!value.hd_rd_valid) begin
      result.hd_rd_subslot = '0;
      result.hd_rd_group   = '0;
    end
    if (!value.result_valid) result.result = '0;
    if (!value.evt.valid) result.evt = '0;
    if (!value.out_valid) begin
      result.out_data = '0;
      result.out_last = 1'b0;
    end
    return result;
  endfunction

  outputs_equal :
  assert property (@(posedge clk) seen(original) == seen(mutant));

  // both copies drive the cut blocks alike; the key equation stage reads its
  // syndromes, t and size only with its load, and a list RAM its write
  // address and data only with its write enable
  logic syndrome_in_equal;
  logic bm_in_equal;
  logic search_in_equal;
  logic correct_in_equal;
  logic list_in_equal;

  assign syndrome_in_equal =
      (u_original.syn_valid_normal_s3 == u_mutant.syn_valid_normal_s3) &&
      (u_original.syn_valid_short_s3 == u_mutant.syn_valid_short_s3) &&
      (u_original.syn_first_s3_q == u_mutant.syn_first_s3_q) &&
      (u_original.syn_word_bits_s3 == u_mutant.syn_word_bits_s3);
  assign bm_in_equal = (u_original.syn_bm_load == u_mutant.syn_bm_load) &&
      (!u_original.syn_bm_load ||
       ((u_original.syn_bm_syndromes == u_mutant.syn_bm_syndromes) &&
        (u_original.syn_t_q == u_mutant.syn_t_q) &&
        (u_original.syn_ctx_q.is_short == u_mutant.syn_ctx_q.is_short)));
  assign search_in_equal = (u_original.bm_search_load == u_mutant.bm_search_load) &&
      (u_original.bm_ctx_q.is_short == u_mutant.bm_ctx_q.is_short) &&
      (u_original.bm_ctx_q.k_groups == u_mutant.bm_ctx_q.k_groups);
  assign correct_in_equal = (u_original.out_of_reset_q == u_mutant.out_of_reset_q) &&
      (u_original.arb_cor_grant_s0 == u_mutant.arb_cor_grant_s0);
  assign list_in_equal = (u_original.search_done == u_mutant.search_done) &&
      (!u_original.search_done ||
       ((u_original.search_subslot_q == u_mutant.search_subslot_q) &&
        (u_original.list_wr_data == u_mutant.list_wr_data)));

  cut_inputs_equal :
  assert property (@(posedge clk) syndrome_in_equal && bm_in_equal && search_in_equal &&
                   correct_in_equal && list_in_equal);

  // helper invariants for the induction: the copies differ only in the skip
  // flag, and only while the syndrome stage holds no frame, reads nothing and
  // has no read held at the port
  logic state_equal;
  logic skip_equal;

  assign state_equal = (u_original.out_of_reset_q == u_mutant.out_of_reset_q) &&
      (u_original.syn_ctx_q == u_mutant.syn_ctx_q) &&
      (u_original.syn_t_q == u_mutant.syn_t_q) &&
      (u_original.syn_busy_q == u_mutant.syn_busy_q) &&
      (u_original.syn_done_q == u_mutant.syn_done_q) &&
      (u_original.syn_rd_group_q == u_mutant.syn_rd_group_q) &&
      (u_original.syn_throttle_q == u_mutant.syn_throttle_q) &&
      (u_original.syn_read_s1_q == u_mutant.syn_read_s1_q) &&
      (u_original.syn_read_s2_q == u_mutant.syn_read_s2_q) &&
      (u_original.syn_group_s3_q == u_mutant.syn_group_s3_q) &&
      (u_original.syn_group_valid_s3_q == u_mutant.syn_group_valid_s3_q) &&
      (u_original.syn_word_s3_q == u_mutant.syn_word_s3_q) &&
      (u_original.syn_words_group_s3_q == u_mutant.syn_words_group_s3_q) &&
      (u_original.syn_first_s3_q == u_mutant.syn_first_s3_q) &&
      (u_original.bm_ctx_q == u_mutant.bm_ctx_q) &&
      (u_original.bm_full_q == u_mutant.bm_full_q) &&
      (u_original.search_subslot_q == u_mutant.search_subslot_q) &&
      (u_original.search_stream_q == u_mutant.search_stream_q) &&
      (u_original.search_full_q == u_mutant.search_full_q) &&
      (u_original.result_valid_q == u_mutant.result_valid_q) &&
      (u_original.result_q == u_mutant.result_q) &&
      (u_original.evt_q == u_mutant.evt_q) &&
      (u_original.arb_hold_q == u_mutant.arb_hold_q) &&
      (u_original.arb_hold_cor_q == u_mutant.arb_hold_cor_q) &&
      (u_original.arb_prefer_cor_q == u_mutant.arb_prefer_cor_q);
  assign skip_equal = (u_original.syn_skip_q == u_mutant.syn_skip_q) ||
      (!u_original.syn_busy_q && !u_original.syn_done_q && !u_original.syn_read_s1_q &&
       !u_original.syn_read_s2_q && !u_original.syn_group_valid_s3_q &&
       !(u_original.arb_hold_q && !u_original.arb_hold_cor_q));

  helper_state :
  assert property (@(posedge clk) !started || state_equal);
  helper_skip :
  assert property (@(posedge clk) !started || skip_equal);

endmodule
