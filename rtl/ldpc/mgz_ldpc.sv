module mgz_ldpc
  import mgz_pkg::*;
#(
    parameter int unsigned LANES = 360
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 seq_ldpc_issue_valid,
    input  mgz_issue_t                           seq_ldpc_issue,
    input  logic                                 seq_ldpc_squash,
    input  logic           [CIRC_SIZE*LLR_W-1:0] pool_ldpc_ft_data,
    output logic                                 ldpc_seq_wb_valid,
    output mgz_writeback_t                       ldpc_seq_wb,
    output logic                                 ldpc_pool_hd_valid,
    output logic           [      SUBSLOT_W-1:0] ldpc_pool_hd_subslot,
    output logic           [        GROUP_W-1:0] ldpc_pool_hd_group,
    output logic           [       HD_WORDS-1:0] ldpc_pool_hd_mask,
    output logic           [      CIRC_SIZE-1:0] ldpc_pool_hd_data
);

  localparam int unsigned WORDS = CIRC_SIZE / LANES;
  localparam int unsigned WORD_W = (WORDS > 1) ? $clog2(WORDS) : 1;
  localparam int unsigned ROT_W = $clog2(LANES);
  localparam int unsigned IDX_W = DEGREE_W - 1;
  localparam int unsigned MSG_W = 2 * CMAG_W + IDX_W + 1;
  localparam int unsigned APP_DEPTH = GROUPS_NORMAL * WORDS;
  localparam int unsigned APP_ADDR_W = $clog2(APP_DEPTH);
  localparam int unsigned MSG_DEPTH = MAX_LAYERS * WORDS;
  localparam int unsigned MSG_ADDR_W = $clog2(MSG_DEPTH);
  localparam int unsigned SIGN_DEPTH = MAX_CIRCULANTS * WORDS;
  localparam int unsigned SIGN_ADDR_W = $clog2(SIGN_DEPTH);
  localparam int unsigned QF_DEPTH = 64 * WORDS;
  localparam int unsigned QF_W = $clog2(QF_DEPTH);
  localparam int unsigned LQ_DEPTH = 16;
  localparam int unsigned LQ_W = $clog2(LQ_DEPTH);
  localparam int unsigned LQ_ADDR_W = $clog2(LQ_DEPTH * WORDS);
  localparam int unsigned QLANE_W = APP_W + 1;
  localparam int unsigned MSG_ROW_W = LANES * MSG_W;
  localparam logic signed [APP_W-1:0] APP_HIGH = APP_W'(APP_MAX);
  localparam logic signed [APP_W-1:0] APP_LOW = -APP_W'(APP_MAX);

  // the stages below are laid out for these figures: the pool's first-touch
  // data meets the memory read in stage 2, and the first write of a layer
  // lands LDPC_P + 1 cycles after the layer's last issue
  if (LANES * WORDS != CIRC_SIZE || (WORDS != 1 && WORDS != 4)) begin : g_bad_lanes
    $fatal(1, "mgz_ldpc supports 360 or 90 lanes");
  end

  if (POOL_FT_LATENCY != 2 || LDPC_P != 12) begin : g_bad_timing
    $fatal(1, "mgz_ldpc pipeline does not match the package timing");
  end

  typedef struct packed {
    logic [SUBSLOT_W-1:0] subslot;
    logic [GROUP_W-1:0] group;
    logic [WORD_W-1:0] quarter;
    logic [WORD_W-1:0] word;
    logic [ROT_W-1:0] amount;
    logic first_touch;
    logic first_iter;
    logic layer_last;
    logic iter_last;
    logic run_last;
    logic staircase;
    logic repeat_group;
    logic copy;
    logic [IDX_W-1:0] position;
    logic [LAYER_W-1:0] layer;
    logic [CIRC_IDX_W-1:0] circ;
  } ctrl_t;

  localparam int unsigned CTRL_W = $bits(ctrl_t);
  localparam int unsigned QF_WIDTH = CTRL_W + LANES * QLANE_W;

  logic squash;

  // issue decode
  ctrl_t issue_ctrl;
  logic issue_first;
  logic [WORD_W-1:0] issue_word;
  logic [ROT_W-1:0] issue_amount;

  mgz_ldpc_issue_decode #(
      .LANES  (LANES),
      .WORDS  (WORDS),
      .SHIFT_W(SHIFT_W)
  ) u_issue_decode (
      .quarter(seq_ldpc_issue.quarter),
      .shift  (seq_ldpc_issue.shift),
      .word   (issue_word),
      .amount (issue_amount)
  );

  always_comb begin
    issue_ctrl.subslot      = seq_ldpc_issue.subslot;
    issue_ctrl.group        = seq_ldpc_issue.group;
    issue_ctrl.quarter      = WORD_W'(seq_ldpc_issue.quarter);
    issue_ctrl.word         = issue_word;
    issue_ctrl.amount       = issue_amount;
    issue_ctrl.first_touch  = seq_ldpc_issue.first_touch;
    issue_ctrl.first_iter   = seq_ldpc_issue.first_iter;
    issue_ctrl.layer_last   = seq_ldpc_issue.layer_last;
    issue_ctrl.iter_last    = seq_ldpc_issue.iter_last;
    issue_ctrl.run_last     = seq_ldpc_issue.run_last;
    issue_ctrl.staircase    = seq_ldpc_issue.staircase;
    issue_ctrl.repeat_group = seq_ldpc_issue.repeat_group;
    issue_ctrl.copy         = seq_ldpc_issue.copy;
    issue_ctrl.position     = seq_ldpc_issue.position;
    issue_ctrl.layer        = seq_ldpc_issue.layer;
    issue_ctrl.circ         = seq_ldpc_issue.circ;
    issue_first             = seq_ldpc_issue.layer_first;
  end

  // forward pipeline control, stages 1 to 6 after issue
  logic [6:1] fwd_valid_q;
  ctrl_t [6:1] fwd_ctrl_q;
  logic [6:1] fwd_first_q;
  mgz_minsum_e [6:1] fwd_mode_q;
  logic [6:1][3:0] fwd_param_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fwd_valid_q <= '0;
    end else begin
      fwd_valid_q[1] <= seq_ldpc_issue_valid & ~squash;
      for (int stage = 2; stage <= 6; stage++) begin
        fwd_valid_q[stage] <= fwd_valid_q[stage-1] & ~squash;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (seq_ldpc_issue_valid) begin
      fwd_ctrl_q[1]  <= issue_ctrl;
      fwd_first_q[1] <= issue_first;
      fwd_mode_q[1]  <= seq_ldpc_issue.ms_mode;
      fwd_param_q[1] <= seq_ldpc_issue.ms_param;
    end
    for (int stage = 2; stage <= 6; stage++) begin
      if (fwd_valid_q[stage-1]) begin
        fwd_ctrl_q[stage]  <= fwd_ctrl_q[stage-1];
        fwd_first_q[stage] <= fwd_first_q[stage-1];
        fwd_mode_q[stage]  <= fwd_mode_q[stage-1];
        fwd_param_q[stage] <= fwd_param_q[stage-1];
      end
    end
  end

  // app memory read, stage 1
  logic app_rd_en;
  logic [APP_ADDR_W-1:0] app_rd_addr;
  logic [LANES-1:0][APP_W-1:0] app_rd_data;
  logic app_wr_en;
  logic [APP_ADDR_W-1:0] app_wr_addr;
  logic [LANES-1:0][APP_W-1:0] app_wr_data;

  function automatic logic [APP_ADDR_W-1:0] app_address(input logic [GROUP_W-1:0] group,
                                                        input logic [WORD_W-1:0] word);
    if (WORDS > 1) begin
      app_address = APP_ADDR_W'({group, word});
    end else begin
      app_address = APP_ADDR_W'(group);
    end
  endfunction

  assign app_rd_en   = fwd_valid_q[1] & ~fwd_ctrl_q[1].first_touch;
  assign app_rd_addr = app_address(fwd_ctrl_q[1].group, fwd_ctrl_q[1].word);

  mgz_ram_1r1w #(
      .DEPTH(APP_DEPTH),
      .WIDTH(LANES * APP_W)
  ) u_app_ram (
      .clk    (clk),
      .wr_en  (app_wr_en),
      .wr_addr(app_wr_addr),
      .wr_data(app_wr_data),
      .rd_en  (app_rd_en),
      .rd_addr(app_rd_addr),
      .rd_data(app_rd_data)
  );

  // source select, stage 2; the pool returns the whole group and the word
  // in use is picked out here
  logic [LANES-1:0][APP_W-1:0] source_f2;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_source
    logic [WORDS-1:0][LLR_W-1:0] channel;
    for (genvar word = 0; word < WORDS; word++) begin : g_word
      assign channel[word] = pool_ldpc_ft_data[(lane*WORDS+word)*LLR_W+:LLR_W];
    end
    assign source_f2[lane] = fwd_ctrl_q[2].first_touch ? APP_W'($signed(
        channel[(WORDS>1)?fwd_ctrl_q[2].word : '0]
    )) : app_rd_data[lane];
  end

  // shuffle, stages 2 to 4
  logic [LANES-1:0][APP_W-1:0] shuffled_f5;
  logic shuffle_valid_unused;

  mgz_ldpc_rotate #(
      .LANES (LANES),
      .WIDTH (APP_W),
      .STAGES(3)
  ) u_shuffle (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (squash),
      .in_valid (fwd_valid_q[2]),
      .in_amount(fwd_ctrl_q[2].amount),
      .in_data  (source_f2),
      .out_valid(shuffle_valid_unused),
      .out_data (shuffled_f5)
  );

  // check-message and edge-sign reads, stage 3; the old message is formed
  // and registered in stage 4, because the memories of the small build are
  // deep enough for a row select behind their read flops
  logic msg_rd_en;
  logic [MSG_ADDR_W-1:0] msg_rd_addr;
  logic [LANES-1:0][MSG_W-1:0] msg_rd_data;
  logic msg_wr_en;
  logic [MSG_ADDR_W-1:0] msg_wr_addr;
  logic [LANES-1:0][MSG_W-1:0] msg_wr_data;
  logic sign_rd_en;
  logic [SIGN_ADDR_W-1:0] sign_rd_addr;
  logic [LANES-1:0] sign_rd_data;
  logic sign_wr_en;
  logic [SIGN_ADDR_W-1:0] sign_wr_addr;
  logic [LANES-1:0] sign_wr_data;

  function automatic logic [MSG_ADDR_W-1:0] msg_address(input logic [LAYER_W-1:0] layer,
                                                        input logic [WORD_W-1:0] quarter);
    if (WORDS > 1) begin
      msg_address = MSG_ADDR_W'({layer, quarter});
    end else begin
      msg_address = MSG_ADDR_W'(layer);
    end
  endfunction

  function automatic logic [SIGN_ADDR_W-1:0] sign_address(input logic [CIRC_IDX_W-1:0] circ,
                                                          input logic [WORD_W-1:0] quarter);
    if (WORDS > 1) begin
      sign_address = SIGN_ADDR_W'({circ, quarter});
    end else begin
      sign_address = SIGN_ADDR_W'(circ);
    end
  endfunction

  assign msg_rd_en = fwd_valid_q[3] & ~fwd_ctrl_q[3].first_iter & ~fwd_ctrl_q[3].copy;
  assign msg_rd_addr = msg_address(fwd_ctrl_q[3].layer, fwd_ctrl_q[3].quarter);
  assign sign_rd_en = msg_rd_en;
  assign sign_rd_addr = sign_address(fwd_ctrl_q[3].circ, fwd_ctrl_q[3].quarter);

  mgz_ram_1r1w #(
      .DEPTH(MSG_DEPTH),
      .WIDTH(MSG_ROW_W)
  ) u_msg_ram (
      .clk    (clk),
      .wr_en  (msg_wr_en),
      .wr_addr(msg_wr_addr),
      .wr_data(msg_wr_data),
      .rd_en  (msg_rd_en),
      .rd_addr(msg_rd_addr),
      .rd_data(msg_rd_data)
  );

  mgz_ram_1r1w #(
      .DEPTH(SIGN_DEPTH),
      .WIDTH(LANES)
  ) u_sign_ram (
      .clk    (clk),
      .wr_en  (sign_wr_en),
      .wr_addr(sign_wr_addr),
      .wr_data(sign_wr_data),
      .rd_en  (sign_rd_en),
      .rd_addr(sign_rd_addr),
      .rd_data(sign_rd_data)
  );

  // old message, stage 4
  logic [LANES-1:0] old_present;
  logic [LANES-1:0] old_zero;
  logic [LANES-1:0][LLR_W-1:0] old_msg;
  logic [LANES-1:0][LLR_W-1:0] old_msg_f5;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_old_zero
    assign old_present[lane] = ~(fwd_ctrl_q[4].staircase && (fwd_ctrl_q[4].quarter == '0) &&
                                 (lane == 0));
    assign old_zero[lane] = fwd_ctrl_q[4].first_iter | fwd_ctrl_q[4].copy | ~old_present[lane];
  end

  mgz_ldpc_min_gen #(
      .LANES(LANES)
  ) u_min_gen_old (
      .row_msg      (msg_rd_data),
      .edge_position(fwd_ctrl_q[4].position),
      .edge_sign    (sign_rd_data),
      .edge_zero    (old_zero),
      .edge_msg     (old_msg)
  );

  // the correction of every magnitude is tabled here once for all lanes, so
  // that stage 5 only looks it up
  localparam int unsigned MAGNITUDES = 1 << CMAG_W;

  logic [MAGNITUDES-1:0][CMAG_W-1:0] magnitude_all;
  logic [MAGNITUDES-1:0][CMAG_W-1:0] correction;
  logic [MAGNITUDES-1:0][CMAG_W-1:0] correction_f5;

  for (genvar value = 0; value < MAGNITUDES; value++) begin : g_magnitude
    assign magnitude_all[value] = CMAG_W'(value);
  end

  mgz_ldpc_correct #(
      .LANES(MAGNITUDES)
  ) u_correct (
      .ms_mode  (fwd_mode_q[4]),
      .ms_param (fwd_param_q[4]),
      .magnitude(magnitude_all),
      .corrected(correction)
  );

  always_ff @(posedge clk) begin
    if (fwd_valid_q[4]) begin
      old_msg_f5    <= old_msg;
      correction_f5 <= correction;
    end
  end

  // variable-to-check value, stage 5
  logic [LANES-1:0][CMAG_W-1:0] mag_f6;
  logic [LANES-1:0] sign_f6;
  logic [LANES-1:0] hard_f6;
  logic [LANES-1:0] present_f6;
  logic [LANES-1:0][QLANE_W-1:0] qlane_f6;
  logic [LANES-1:0][CMAG_W-1:0] mag_f5;
  logic [LANES-1:0] present_f5;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_present
    assign present_f5[lane] = ~(fwd_ctrl_q[5].staircase && (fwd_ctrl_q[5].quarter == '0) &&
                                (lane == 0));
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_vnode
    logic signed [LLR_W-1:0] r_old;
    logic signed [APP_W:0] difference;
    logic signed [APP_W-1:0] q;
    logic [APP_W-1:0] q_abs;
    logic [QLANE_W-1:0] qlane;

    assign r_old = $signed(old_msg_f5[lane]);

    always_comb begin
      difference = (APP_W + 1)'($signed(shuffled_f5[lane])) - (APP_W + 1)'(r_old);
      if (difference > (APP_W + 1)'(APP_HIGH)) begin
        q = APP_HIGH;
      end else if (difference < (APP_W + 1)'(APP_LOW)) begin
        q = APP_LOW;
      end else begin
        q = APP_W'(difference);
      end
      q_abs = q[APP_W-1] ? APP_W'(-q) : APP_W'(q);
      // a repeated occurrence keeps its old message instead of q, with the
      // sign of q on top
      if (fwd_ctrl_q[5].repeat_group) begin
        qlane = {shuffled_f5[lane][APP_W-1], q[APP_W-1], 1'b0, r_old};
      end else begin
        qlane = {shuffled_f5[lane][APP_W-1], q};
      end
    end

    assign mag_f5[lane] = (q_abs > APP_W'(LLR_MAX)) ? CMAG_W'(LLR_MAX) : q_abs[CMAG_W-1:0];

    always_ff @(posedge clk) begin
      if (fwd_valid_q[5]) begin
        mag_f6[lane]     <= correction_f5[mag_f5[lane]];
        sign_f6[lane]    <= q[APP_W-1];
        hard_f6[lane]    <= shuffled_f5[lane][APP_W-1];
        present_f6[lane] <= present_f5[lane];
        qlane_f6[lane]   <= qlane;
      end
    end
  end

  // check node, stage 6
  logic cnu_result_valid;
  logic [LANES-1:0][MSG_W-1:0] cnu_result_msg;
  logic cnu_result_held;

  mgz_ldpc_cnu #(
      .LANES(LANES),
      .WORDS(WORDS)
  ) u_cnu (
      .clk          (clk),
      .edge_valid   (fwd_valid_q[6] & ~squash),
      .edge_word    (fwd_ctrl_q[6].quarter),
      .edge_first   (fwd_first_q[6]),
      .edge_last    (fwd_ctrl_q[6].layer_last),
      .edge_position(fwd_ctrl_q[6].position),
      .edge_mag     (mag_f6),
      .edge_sign    (sign_f6),
      .edge_hard    (hard_f6),
      .edge_present (present_f6),
      .ms_mode      (fwd_mode_q[6]),
      .ms_param     (fwd_param_q[6]),
      .result_valid (cnu_result_valid),
      .result_msg   (cnu_result_msg),
      .result_held  (cnu_result_held)
  );

  assign sign_wr_en   = fwd_valid_q[6] & ~squash & ~fwd_ctrl_q[6].copy;
  assign sign_wr_addr = sign_address(fwd_ctrl_q[6].circ, fwd_ctrl_q[6].quarter);
  assign sign_wr_data = sign_f6;
  assign msg_wr_en    = cnu_result_valid & ~fwd_ctrl_q[6].copy;
  assign msg_wr_addr  = msg_address(fwd_ctrl_q[6].layer, fwd_ctrl_q[6].quarter);
  assign msg_wr_data  = cnu_result_msg;

  // q fifo and layer queue
  logic qf_wr_en;
  logic [QF_W-1:0] qf_wr_ptr_q;
  logic [QF_W-1:0] qf_rd_ptr_q;
  logic [QF_W:0] qf_count_q;
  logic [QF_DEPTH-1:0] qf_end_q;
  logic [QF_WIDTH-1:0] qf_rd_data;
  logic lq_wr_en;
  logic [LQ_W-1:0] lq_wr_ptr_q;
  logic [LQ_W-1:0] lq_rd_ptr_q;
  logic [LQ_W:0] lq_count_q;
  logic [LQ_ADDR_W-1:0] lq_wr_addr;
  logic [LQ_ADDR_W-1:0] lq_rd_addr;
  logic [MSG_ROW_W:0] lq_rd_data;
  logic [WORD_W-1:0] wb_word_q;
  logic lq_ready_inc;
  logic wb_fire;
  logic wb_layer_pop;
  logic layer_wr_end;

  assign qf_wr_en = fwd_valid_q[6] & ~squash;
  assign lq_wr_en = cnu_result_valid;
  assign layer_wr_end = fwd_ctrl_q[6].layer_last & (fwd_ctrl_q[6].quarter == WORD_W'(WORDS - 1));
  assign lq_ready_inc = cnu_result_valid & (fwd_ctrl_q[6].quarter == '0);

  function automatic logic [LQ_ADDR_W-1:0] lq_address(input logic [LQ_W-1:0] slot,
                                                      input logic [WORD_W-1:0] quarter);
    if (WORDS > 1) begin
      lq_address = LQ_ADDR_W'({slot, quarter});
    end else begin
      lq_address = LQ_ADDR_W'(slot);
    end
  endfunction

  assign lq_wr_addr = lq_address(lq_wr_ptr_q, fwd_ctrl_q[6].quarter);
  assign lq_rd_addr = lq_address(lq_rd_ptr_q, wb_word_q);

  // a layer's writes start only when its check-node result is queued
  assign wb_fire = (qf_count_q != '0) && (lq_count_q != '0) && !squash;
  assign wb_layer_pop = wb_fire & qf_end_q[qf_rd_ptr_q];

  mgz_ram_1r1w #(
      .DEPTH(QF_DEPTH),
      .WIDTH(QF_WIDTH)
  ) u_q_fifo (
      .clk    (clk),
      .wr_en  (qf_wr_en),
      .wr_addr(qf_wr_ptr_q),
      .wr_data({fwd_ctrl_q[6], qlane_f6}),
      .rd_en  (wb_fire),
      .rd_addr(qf_rd_ptr_q),
      .rd_data(qf_rd_data)
  );

  mgz_ram_1r1w #(
      .DEPTH(LQ_DEPTH * WORDS),
      .WIDTH(MSG_ROW_W + 1)
  ) u_layer_queue (
      .clk    (clk),
      .wr_en  (lq_wr_en),
      .wr_addr(lq_wr_addr),
      .wr_data({cnu_result_held, cnu_result_msg}),
      .rd_en  (wb_fire),
      .rd_addr(lq_rd_addr),
      .rd_data(lq_rd_data)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qf_wr_ptr_q <= '0;
      qf_rd_ptr_q <= '0;
      qf_count_q  <= '0;
      qf_end_q    <= '0;
      lq_wr_ptr_q <= '0;
      lq_rd_ptr_q <= '0;
      lq_count_q  <= '0;
      wb_word_q   <= '0;
    end else if (squash) begin
      qf_wr_ptr_q <= '0;
      qf_rd_ptr_q <= '0;
      qf_count_q  <= '0;
      lq_wr_ptr_q <= '0;
      lq_rd_ptr_q <= '0;
      lq_count_q  <= '0;
      wb_word_q   <= '0;
    end else begin
      if (qf_wr_en) begin
        qf_wr_ptr_q <= qf_wr_ptr_q + 1'b1;
        qf_end_q[qf_wr_ptr_q] <= layer_wr_end;
      end
      if (wb_fire) begin
        qf_rd_ptr_q <= qf_rd_ptr_q + 1'b1;
        wb_word_q   <= (WORDS > 1) ? wb_word_q + 1'b1 : '0;
      end
      qf_count_q <= qf_count_q + (QF_W + 1)'(qf_wr_en) - (QF_W + 1)'(wb_fire);
      if (lq_wr_en && layer_wr_end) begin
        lq_wr_ptr_q <= lq_wr_ptr_q + 1'b1;
      end
      if (wb_layer_pop) begin
        lq_rd_ptr_q <= lq_rd_ptr_q + 1'b1;
      end
      lq_count_q <= lq_count_q + (LQ_W + 1)'(lq_ready_inc) - (LQ_W + 1)'(wb_layer_pop);
    end
  end

  // new message and value, write-back stage 1
  logic wb1_valid_q;
  ctrl_t wb1_ctrl;
  logic [LANES-1:0][QLANE_W-1:0] wb1_lanes;
  logic [LANES-1:0][MSG_W-1:0] wb1_msg;
  logic wb1_held;
  logic [LANES-1:0][QLANE_W-1:0] wb2_data_q;
  ctrl_t [5:2] wb_ctrl_q;
  logic [5:2] wb_held_q;
  logic [5:2] wb_valid_q;
  logic [ROT_W-1:0] wb2_amount_q;

  assign {wb1_ctrl, wb1_lanes} = qf_rd_data;
  assign {wb1_held, wb1_msg}   = lq_rd_data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb1_valid_q <= 1'b0;
      wb_valid_q  <= '0;
    end else begin
      wb1_valid_q   <= wb_fire;
      wb_valid_q[2] <= wb1_valid_q & ~squash;
      for (int stage = 3; stage <= 5; stage++) begin
        wb_valid_q[stage] <= wb_valid_q[stage-1] & ~squash;
      end
    end
  end

  logic [LANES-1:0] new_sign;
  logic [LANES-1:0] new_zero;
  logic [LANES-1:0][LLR_W-1:0] new_msg;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_new_zero
    assign new_sign[lane] = wb1_lanes[lane][APP_W-1];
    assign new_zero[lane] = wb1_ctrl.copy |
        (wb1_ctrl.staircase && (wb1_ctrl.quarter == '0) && (lane == 0));
  end

  mgz_ldpc_min_gen #(
      .LANES(LANES)
  ) u_min_gen_new (
      .row_msg      (wb1_msg),
      .edge_position(wb1_ctrl.position),
      .edge_sign    (new_sign),
      .edge_zero    (new_zero),
      .edge_msg     (new_msg)
  );

  for (genvar lane = 0; lane < LANES; lane++) begin : g_update
    logic signed [LLR_W-1:0] r_new;
    logic signed [LLR_W-1:0] r_old;
    logic signed [  APP_W:0] total;
    logic signed [APP_W-1:0] value;

    assign r_new = $signed(new_msg[lane]);
    assign r_old = $signed(wb1_lanes[lane][LLR_W-1:0]);

    always_comb begin
      // a repeated occurrence carries only its change in message; it is added
      // to the previous write after the reshuffle
      if (wb1_ctrl.repeat_group) begin
        total = (APP_W + 1)'(r_new) - (APP_W + 1)'(r_old);
      end else begin
        total = (APP_W + 1)'($signed(wb1_lanes[lane][APP_W-1:0])) + (APP_W + 1)'(r_new);
      end
      if (total > (APP_W + 1)'(APP_HIGH)) begin
        value = APP_HIGH;
      end else if (total < (APP_W + 1)'(APP_LOW)) begin
        value = APP_LOW;
      end else begin
        value = APP_W'(total);
      end
    end

    always_ff @(posedge clk) begin
      if (wb1_valid_q) begin
        wb2_data_q[lane] <= {wb1_lanes[lane][QLANE_W-1], value};
      end
    end
  end

  always_ff @(posedge clk) begin
    if (wb1_valid_q) begin
      wb_ctrl_q[2] <= wb1_ctrl;
      wb_held_q[2] <= wb1_held;
      wb2_amount_q <= (wb1_ctrl.amount == '0) ? '0 : ROT_W'(LANES) - wb1_ctrl.amount;
    end
    for (int stage = 3; stage <= 5; stage++) begin
      if (wb_valid_q[stage-1]) begin
        wb_ctrl_q[stage] <= wb_ctrl_q[stage-1];
        wb_held_q[stage] <= wb_held_q[stage-1];
      end
    end
  end

  // reshuffle, write-back stages 2 to 4
  logic [LANES-1:0][QLANE_W-1:0] wb5_data;
  logic reshuffle_valid_unused;

  mgz_ldpc_rotate #(
      .LANES (LANES),
      .WIDTH (QLANE_W),
      .STAGES(3)
  ) u_reshuffle (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (squash),
      .in_valid (wb_valid_q[2]),
      .in_amount(wb2_amount_q),
      .in_data  (wb2_data_q),
      .out_valid(reshuffle_valid_unused),
      .out_data (wb5_data)
  );

  // repeat accumulation, app write, convergence and hard decisions,
  // write-back stages 5 and 6
  // the whole control word rides the reshuffle, and only part of it is read
  // at its end
  /* verilator lint_off UNUSEDSIGNAL */
  ctrl_t wb5_ctrl;
  /* verilator lint_on UNUSEDSIGNAL */
  logic commit_valid;
  logic [GROUP_W-1:0] commit_group;
  logic [WORD_W-1:0] commit_word;
  logic [LANES-1:0][APP_W-1:0] commit_data;

  assign wb5_ctrl = wb_ctrl_q[5];
  assign squash   = seq_ldpc_squash;

  mgz_ldpc_commit #(
      .LANES(LANES),
      .WORDS(WORDS)
  ) u_commit (
      .clk                 (clk),
      .rst_n               (rst_n),
      .squash              (squash),
      .stage_valid         (wb_valid_q[5]),
      .stage_subslot       (wb5_ctrl.subslot),
      .stage_group         (wb5_ctrl.group),
      .stage_word          (wb5_ctrl.word),
      .stage_quarter       (wb5_ctrl.quarter),
      .stage_layer_last    (wb5_ctrl.layer_last),
      .stage_iter_last     (wb5_ctrl.iter_last),
      .stage_run_last      (wb5_ctrl.run_last),
      .stage_repeat        (wb5_ctrl.repeat_group),
      .stage_held          (wb_held_q[5]),
      .stage_data          (wb5_data),
      .commit_valid        (commit_valid),
      .commit_group        (commit_group),
      .commit_word         (commit_word),
      .commit_data         (commit_data),
      .ldpc_seq_wb_valid   (ldpc_seq_wb_valid),
      .ldpc_seq_wb         (ldpc_seq_wb),
      .ldpc_pool_hd_valid  (ldpc_pool_hd_valid),
      .ldpc_pool_hd_subslot(ldpc_pool_hd_subslot),
      .ldpc_pool_hd_group  (ldpc_pool_hd_group),
      .ldpc_pool_hd_mask   (ldpc_pool_hd_mask),
      .ldpc_pool_hd_data   (ldpc_pool_hd_data)
  );

  assign app_wr_en   = commit_valid;
  assign app_wr_addr = app_address(commit_group, commit_word);
  assign app_wr_data = commit_data;

endmodule
