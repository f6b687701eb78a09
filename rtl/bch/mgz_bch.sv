module mgz_bch
  import mgz_pkg::*;
  import mgz_bch_gf_pkg::*;
#(
    parameter int unsigned LANES = 360,
    parameter int unsigned CHIEN_PAR = 90,
    parameter int unsigned SLOTS = MAX_SLOTS,
    parameter int unsigned M_NORMAL = BCH_M_NORMAL,
    parameter logic [POLY_W-1:0] POLY_NORMAL = POLY_W'(BCH_POLY_NORMAL),
    parameter int unsigned M_SHORT = BCH_M_SHORT,
    parameter logic [POLY_W-1:0] POLY_SHORT = POLY_W'(BCH_POLY_SHORT)
) (
    input logic clk,
    input logic rst_n,
    input logic pool_bch_valid,
    input mgz_slot_frame_t pool_bch_frame,
    output logic bch_pool_ready,
    output logic bch_pool_hd_rd_valid,
    output logic [SUBSLOT_W-1:0] bch_pool_hd_rd_subslot,
    output logic [GROUP_W-1:0] bch_pool_hd_rd_group,
    input logic pool_bch_hd_rd_ready,
    input logic [CIRC_SIZE-1:0] pool_bch_hd_rd_data,
    output logic bch_pool_result_valid,
    output mgz_bch_result_t bch_pool_result,
    output mgz_stat_evt_t bch_regs_evt,
    input logic out_bch_req_valid,
    input mgz_correct_req_t out_bch_req,
    output logic bch_out_req_ready,
    output logic bch_out_valid,
    output logic [CIRC_SIZE-1:0] bch_out_data,
    output logic bch_out_last,
    input logic out_bch_ready
);

  localparam int unsigned WORDS_PER_GROUP = CIRC_SIZE / LANES;
  localparam int unsigned WORD_W = (WORDS_PER_GROUP > 1) ? $clog2(WORDS_PER_GROUP) : 1;
  localparam int unsigned LIST_DEPTH = SLOTS * 4;
  localparam int unsigned LIST_ADDR_W = $clog2(LIST_DEPTH);
  localparam int unsigned LIST_HALVES = 2;
  localparam int unsigned LIST_HALF_ENTRIES = BCH_T_MAX / LIST_HALVES;
  localparam int unsigned LIST_HALF_W = LIST_HALF_ENTRIES * $bits(bch_list_entry_t);

  logic out_of_reset_q;

  // syndrome stage
  bch_ctx_t syn_ctx_q;
  logic [BCH_T_W-1:0] syn_t_q;
  logic syn_busy_q;
  logic syn_done_q;
  logic syn_skip_q;
  logic [GROUP_W-1:0] syn_rd_group_q;
  logic [WORD_W-1:0] syn_throttle_q;
  logic syn_read_s1_q;
  logic syn_read_s2_q;
  logic [CIRC_SIZE-1:0] syn_group_s3_q;
  logic syn_group_valid_s3_q;
  logic [WORD_W-1:0] syn_word_s3_q;
  logic [GROUP_W-1:0] syn_words_group_s3_q;
  logic syn_first_s3_q;

  logic accept_frame;
  logic [BCH_T_W-1:0] frame_t;
  logic syn_arb_req_s0;
  logic arb_syn_grant_s0;
  logic syn_word_valid_s3;
  logic [LANES-1:0] syn_word_bits_s3;
  logic syn_last_word_s3;
  logic syn_valid_normal_s3;
  logic syn_valid_short_s3;
  gf_t [SYN_COUNT-1:0] syndromes_normal_s4;
  gf_t [SYN_COUNT-1:0] syndromes_short_s4;
  gf_t [SYN_COUNT-1:0] syn_bm_syndromes;

  // key equation stage
  bch_ctx_t bm_ctx_q;
  logic bm_full_q;
  logic syn_bm_load;
  logic bm_done;
  gf_t [BCH_T_MAX:0] bm_locator;
  logic [BCH_T_W-1:0] bm_length;
  logic bm_length_over_t;

  // search stage
  logic [SUBSLOT_W-1:0] search_subslot_q;
  logic [STREAM_W-1:0] search_stream_q;
  logic search_full_q;
  logic bm_search_load;
  logic search_done;
  bch_list_t search_list;
  logic [BCH_T_W-1:0] search_found;
  logic search_fail;

  // result
  logic result_valid_q;
  mgz_bch_result_t result_q;
  mgz_stat_evt_t evt_q;

  // read port sharing
  logic cor_arb_req_s0;
  logic [SUBSLOT_W-1:0] cor_arb_subslot_s0;
  logic [GROUP_W-1:0] cor_arb_group_s0;
  logic arb_cor_grant_s0;
  logic arb_pick_cor;
  logic arb_hold_q;
  logic arb_hold_cor_q;
  logic arb_prefer_cor_q;
  logic arb_accept;

  logic cor_list_rd_en;
  logic [SUBSLOT_W-1:0] list_rd_subslot;
  logic list_rd_in_range;
  logic list_rd_en;
  logic [LIST_ADDR_W-1:0] list_rd_addr;
  bch_list_t list_rd_data;
  bch_list_t list_wr_data;

  // frame intake, closed during reset and the cycle after it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_of_reset_q <= 1'b0;
    end else begin
      out_of_reset_q <= 1'b1;
    end
  end

  assign bch_pool_ready = out_of_reset_q && !syn_busy_q;
  assign accept_frame = pool_bch_valid && bch_pool_ready;
  assign frame_t = (pool_bch_frame.frame.code.t > BCH_T_W'(BCH_T_MAX)) ? BCH_T_W'(BCH_T_MAX) :
      pool_bch_frame.frame.code.t;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      syn_ctx_q <= '0;
      syn_t_q <= '0;
      syn_busy_q <= 1'b0;
      syn_done_q <= 1'b0;
      syn_skip_q <= 1'b0;
      syn_rd_group_q <= '0;
      syn_throttle_q <= '0;
    end else begin
      if (accept_frame) begin
        syn_ctx_q.subslot <= pool_bch_frame.subslot;
        syn_ctx_q.stream <= pool_bch_frame.frame.stream;
        syn_ctx_q.is_short <= pool_bch_frame.frame.is_short;
        syn_ctx_q.k_groups <= pool_bch_frame.frame.code.k_groups;
        syn_t_q <= frame_t;
        syn_busy_q <= 1'b1;
        syn_skip_q <= pool_bch_frame.frame.bypass || (pool_bch_frame.frame.code.k_groups == '0);
        syn_done_q <= pool_bch_frame.frame.bypass || (pool_bch_frame.frame.code.k_groups == '0);
        syn_rd_group_q <= '0;
      end else if (syn_bm_load) begin
        syn_busy_q <= 1'b0;
        syn_done_q <= 1'b0;
      end else if (syn_last_word_s3) begin
        syn_done_q <= 1'b1;
      end
      if (arb_syn_grant_s0) begin
        syn_rd_group_q <= syn_rd_group_q + 1'b1;
        syn_throttle_q <= WORD_W'(WORDS_PER_GROUP - 1);
      end else if (syn_throttle_q != '0) begin
        syn_throttle_q <= syn_throttle_q - 1'b1;
      end
    end
  end

  // one group read per WORDS_PER_GROUP cycles, so a group is held until its last word is used
  assign syn_arb_req_s0 = syn_busy_q && !syn_skip_q && (syn_rd_group_q != syn_ctx_q.k_groups) &&
      (syn_throttle_q == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      syn_read_s1_q <= 1'b0;
      syn_read_s2_q <= 1'b0;
      syn_group_valid_s3_q <= 1'b0;
      syn_word_s3_q <= '0;
      syn_words_group_s3_q <= '0;
      syn_first_s3_q <= 1'b0;
    end else begin
      syn_read_s1_q <= arb_syn_grant_s0;
      syn_read_s2_q <= syn_read_s1_q;
      if (accept_frame) begin
        syn_first_s3_q <= 1'b1;
        syn_words_group_s3_q <= '0;
      end else if (syn_word_valid_s3) begin
        syn_first_s3_q <= 1'b0;
      end
      if (syn_read_s2_q) begin
        syn_group_valid_s3_q <= 1'b1;
        syn_word_s3_q <= '0;
      end else if (syn_group_valid_s3_q) begin
        if (syn_word_s3_q == WORD_W'(WORDS_PER_GROUP - 1)) begin
          syn_group_valid_s3_q <= 1'b0;
          syn_word_s3_q <= '0;
        end else begin
          syn_word_s3_q <= syn_word_s3_q + 1'b1;
        end
      end
      if (syn_group_valid_s3_q && syn_word_s3_q == WORD_W'(WORDS_PER_GROUP - 1)) begin
        syn_words_group_s3_q <= syn_words_group_s3_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (syn_read_s2_q) begin
      syn_group_s3_q <= pool_bch_hd_rd_data;
    end
  end

  assign syn_word_valid_s3 = syn_group_valid_s3_q;
  assign syn_last_word_s3 = syn_group_valid_s3_q &&
      (syn_word_s3_q == WORD_W'(WORDS_PER_GROUP - 1)) &&
      (syn_words_group_s3_q == syn_ctx_q.k_groups - 1'b1);

  // lane 0 is the highest power, so quarter 0 is used first
  always_comb begin
    syn_word_bits_s3 = syn_group_s3_q[LANES-1:0];
    for (int unsigned w = 1; w < WORDS_PER_GROUP; w++) begin
      if (syn_word_s3_q == WORD_W'(w)) begin
        syn_word_bits_s3 = syn_group_s3_q[w*LANES+:LANES];
      end
    end
  end

  assign syn_valid_normal_s3 = syn_word_valid_s3 && !syn_ctx_q.is_short;
  assign syn_valid_short_s3  = syn_word_valid_s3 && syn_ctx_q.is_short;

  mgz_bch_syndrome #(
      .M    (M_NORMAL),
      .POLY (POLY_NORMAL),
      .LANES(LANES)
  ) u_syndrome_normal (
      .clk          (clk),
      .word_valid_s3(syn_valid_normal_s3),
      .word_first_s3(syn_first_s3_q),
      .word_bits_s3 (syn_word_bits_s3),
      .syndromes_s4 (syndromes_normal_s4)
  );

  mgz_bch_syndrome #(
      .M    (M_SHORT),
      .POLY (POLY_SHORT),
      .LANES(LANES)
  ) u_syndrome_short (
      .clk          (clk),
      .word_valid_s3(syn_valid_short_s3),
      .word_first_s3(syn_first_s3_q),
      .word_bits_s3 (syn_word_bits_s3),
      .syndromes_s4 (syndromes_short_s4)
  );

  assign syn_bm_syndromes = syn_skip_q ? '0 :
      (syn_ctx_q.is_short ? syndromes_short_s4 : syndromes_normal_s4);

  // key equation
  assign syn_bm_load = syn_done_q && !bm_full_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bm_ctx_q  <= '0;
      bm_full_q <= 1'b0;
    end else if (syn_bm_load) begin
      bm_ctx_q  <= syn_ctx_q;
      bm_full_q <= 1'b1;
    end else if (bm_search_load) begin
      bm_full_q <= 1'b0;
    end
  end

  mgz_bch_bm #(
      .M_NORMAL   (M_NORMAL),
      .POLY_NORMAL(POLY_NORMAL),
      .M_SHORT    (M_SHORT),
      .POLY_SHORT (POLY_SHORT)
  ) u_bm (
      .clk          (clk),
      .rst_n        (rst_n),
      .load_s0      (syn_bm_load),
      .syndromes_s0 (syn_bm_syndromes),
      .t_s0         (syn_t_q),
      .is_short_s0  (syn_ctx_q.is_short),
      .done         (bm_done),
      .locator      (bm_locator),
      .length       (bm_length),
      .length_over_t(bm_length_over_t)
  );

  // root search
  assign bm_search_load = bm_full_q && bm_done && !search_full_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      search_subslot_q <= '0;
      search_stream_q <= '0;
      search_full_q <= 1'b0;
    end else if (bm_search_load) begin
      search_subslot_q <= bm_ctx_q.subslot;
      search_stream_q <= bm_ctx_q.stream;
      search_full_q <= 1'b1;
    end else if (search_done) begin
      search_full_q <= 1'b0;
    end
  end

  mgz_bch_search #(
      .CHIEN_PAR  (CHIEN_PAR),
      .M_NORMAL   (M_NORMAL),
      .POLY_NORMAL(POLY_NORMAL),
      .M_SHORT    (M_SHORT),
      .POLY_SHORT (POLY_SHORT)
  ) u_search (
      .clk             (clk),
      .rst_n           (rst_n),
      .load_s0         (bm_search_load),
      .is_short_s0     (bm_ctx_q.is_short),
      .k_groups_s0     (bm_ctx_q.k_groups),
      .locator_s0      (bm_locator),
      .length_s0       (bm_length),
      .length_over_t_s0(bm_length_over_t),
      .done            (search_done),
      .list            (search_list),
      .found           (search_found),
      .fail            (search_fail)
  );

  assign list_wr_data = search_fail ? '0 : search_list;

  // A request for a subslot past the list reads nothing and leaves the read
  // data as it was. Its address is held at zero as well, so that the flops
  // are never indexed past their end.
  assign list_rd_in_range = int'(list_rd_subslot) < LIST_DEPTH;
  assign list_rd_en = cor_list_rd_en && list_rd_in_range;
  assign list_rd_addr = list_rd_in_range ? LIST_ADDR_W'(list_rd_subslot) : '0;

  // error list per subslot, written a cycle before the result so that a
  // correction request that follows the result reads the new list; two
  // halves keep each array below the size that the RAM wrapper sends to a
  // macro
  for (genvar half = 0; half < LIST_HALVES; half++) begin : g_list_ram
    // the correction reads its list once a frame and uses it on every group
    mgz_ram_1r1w #(
        .DEPTH(LIST_DEPTH),
        .WIDTH(LIST_HALF_W),
        .HOLD (1'b1)
    ) u_list_ram (
        .clk    (clk),
        .wr_en  (search_done),
        .wr_addr(LIST_ADDR_W'(search_subslot_q)),
        .wr_data(list_wr_data[half*LIST_HALF_ENTRIES+:LIST_HALF_ENTRIES]),
        .rd_en  (list_rd_en),
        .rd_addr(list_rd_addr),
        .rd_data(list_rd_data[half*LIST_HALF_ENTRIES+:LIST_HALF_ENTRIES])
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_valid_q <= 1'b0;
      result_q <= '0;
      evt_q <= '0;
    end else begin
      result_valid_q <= search_done;
      evt_q.valid <= search_done && (search_fail || search_found != '0);
      if (search_done) begin
        result_q.subslot <= search_subslot_q;
        result_q.corrections <= search_fail ? '0 : search_found;
        result_q.fail <= search_fail;
        evt_q.kind <= search_fail ? EVT_BCH_FAILED : EVT_BCH_CORRECTED;
        evt_q.stream <= search_stream_q;
        evt_q.cause <= DROP_NO_SLOT;
        evt_q.amount <= search_fail ? '0 : ITER_W'(search_found);
      end
    end
  end

  assign bch_pool_result_valid = result_valid_q;
  assign bch_pool_result = result_q;
  assign bch_regs_evt = evt_q;

  // hard-decision read port, alternating when both readers wait; a request
  // that was not taken is held until it is
  assign arb_pick_cor = arb_hold_q ? arb_hold_cor_q :
      (cor_arb_req_s0 && (!syn_arb_req_s0 || arb_prefer_cor_q));
  assign bch_pool_hd_rd_valid = syn_arb_req_s0 || cor_arb_req_s0;
  assign bch_pool_hd_rd_subslot = arb_pick_cor ? cor_arb_subslot_s0 : syn_ctx_q.subslot;
  assign bch_pool_hd_rd_group = arb_pick_cor ? cor_arb_group_s0 : syn_rd_group_q;
  assign arb_accept = bch_pool_hd_rd_valid && pool_bch_hd_rd_ready;
  assign arb_syn_grant_s0 = arb_accept && !arb_pick_cor;
  assign arb_cor_grant_s0 = arb_accept && arb_pick_cor;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arb_hold_q <= 1'b0;
      arb_hold_cor_q <= 1'b0;
      arb_prefer_cor_q <= 1'b0;
    end else begin
      arb_hold_q <= bch_pool_hd_rd_valid && !pool_bch_hd_rd_ready;
      arb_hold_cor_q <= arb_pick_cor;
      if (arb_accept && syn_arb_req_s0 && cor_arb_req_s0) begin
        arb_prefer_cor_q <= !arb_pick_cor;
      end
    end
  end

  // corrected second read
  mgz_bch_correct u_correct (
      .clk                (clk),
      .rst_n              (rst_n),
      .out_of_reset       (out_of_reset_q),
      .out_bch_req_valid  (out_bch_req_valid),
      .out_bch_req        (out_bch_req),
      .bch_out_req_ready  (bch_out_req_ready),
      .list_rd_en         (cor_list_rd_en),
      .list_rd_subslot    (list_rd_subslot),
      .list_rd_data       (list_rd_data),
      .cor_arb_req_s0     (cor_arb_req_s0),
      .cor_arb_subslot_s0 (cor_arb_subslot_s0),
      .cor_arb_group_s0   (cor_arb_group_s0),
      .arb_cor_grant_s0   (arb_cor_grant_s0),
      .pool_bch_hd_rd_data(pool_bch_hd_rd_data),
      .bch_out_valid      (bch_out_valid),
      .bch_out_data       (bch_out_data),
      .bch_out_last       (bch_out_last),
      .out_bch_ready      (out_bch_ready)
  );

endmodule
