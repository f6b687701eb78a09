module mgz_demap
  import mgz_pkg::*;
  import mgz_demap_pkg::METRIC_W;
(
    input logic clk,
    input logic rst_n,
    input logic cellin_demap_valid,
    input mgz_cell_beat_t cellin_demap_beat,
    output logic demap_cellin_cell_room,
    output logic demap_cellin_gap_room,
    output logic demap_bitdi_valid,
    output mgz_llr_beat_t demap_bitdi_beat,
    input logic bitdi_demap_ready
);

  localparam int unsigned LANES_IN = 2;
  localparam int unsigned DIFF_W = IQ_W + 1;
  localparam int unsigned SQUARE_W = 2 * DIFF_W;
  localparam int unsigned DIST_W = 27;
  localparam int unsigned RAW_W = DIST_W + 1;
  localparam int unsigned QAM_W = 18;
  localparam int unsigned QAM_LEVELS = MAX_BITS_PER_CELL / 2;
  localparam int unsigned STEP_W = 12;
  localparam int unsigned SHIFT_CFG_W = 6;
  localparam int unsigned POINT_CNT_W = 6;
  localparam int unsigned WEIGHT_W = NOISE_W;
  localparam int unsigned CSI_LOW_W = (CSI_W + 1) / 2;
  localparam int unsigned WEIGHT_LOW_W = CSI_LOW_W + NOISE_W;
  localparam int unsigned WEIGHT_HIGH_W = CSI_W + 1 - CSI_LOW_W + NOISE_W;
  localparam int unsigned WEIGHT_PROD_W = CSI_W + NOISE_W + 1;
  localparam int unsigned ROTATED_BITS = 8;
  localparam int unsigned ROTATED_DEPTH = 11;
  localparam int unsigned TREE_LEVELS = $clog2(MAX_POINTS);
  localparam int unsigned TREES = 2 * LABEL_W;
  localparam int unsigned NARROW_BITS = MAX_BITS_PER_CELL - LABEL_W;
  localparam logic [DIST_W-1:0] DIST_NONE = '1;

  // pipeline stages
  localparam int unsigned ST_IN = 0;
  localparam int unsigned ST_DIFF = 1;
  localparam int unsigned ST_DIST = 2;
  localparam int unsigned ST_WEIGHT = ST_DIST + 1;
  localparam int unsigned ST_ROOT = ST_DIST + TREE_LEVELS;
  localparam int unsigned ST_EARLY_RAW = ST_ROOT + 1;
  localparam int unsigned ST_RAW = ST_IN + ROTATED_DEPTH;
  localparam int unsigned ST_DIFFERENCE = ST_RAW + 1;
  localparam int unsigned ST_MAG = ST_DIFFERENCE + 1;
  localparam int unsigned ST_PART = ST_MAG + 1;
  localparam int unsigned ST_PAIR = ST_PART + 1;
  localparam int unsigned ST_PROD = ST_PAIR + 1;
  localparam int unsigned ST_SHIFT = ST_PROD + 1;
  localparam int unsigned ST_OUT = ST_SHIFT + 1;
  localparam int unsigned STAGES = ST_OUT + 1;

  // output queue: the pipeline's depth and 17 beats more, so that the input
  // is held as many beats after an output stall whatever the depth
  localparam int unsigned QUEUE_MARGIN = 17;
  localparam int unsigned QUEUE_DEPTH = STAGES + QUEUE_MARGIN;
  localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);
  // at one beat a cycle a beat stays STAGES + 1 cycles, so a header or table
  // beat waits while more than one beat stands in the queue beyond that
  localparam int unsigned GAP_LIMIT = STAGES + 2;

  // table set words
  localparam int unsigned TW_MOD = 0;
  localparam int unsigned TW_QAM = 1;
  localparam int unsigned TW_ROT_I = 4;
  localparam int unsigned TW_ROT_Q = 5;
  localparam int unsigned TW_POINT = 8;

  typedef enum logic [1:0] {
    CLASS_SEARCH  = 2'd0,
    CLASS_QAM     = 2'd1,
    CLASS_ROTATED = 2'd2
  } mod_class_e;

  typedef struct packed {
    mgz_lane_e lane;
    mgz_beat_e kind;
    logic last;
    logic [BEAT_PAYLOAD_W-1:0] payload;
  } beat_tag_t;

  typedef struct packed {
    logic qam;
    logic rotated;
    logic [BPC_W-1:0] bits;
    logic [SHIFT_CFG_W-1:0] shift;
  } cell_cfg_t;

  logic [STAGES-1:0] valid_q;
  beat_tag_t tag_q[STAGES];
  cell_cfg_t cfg_q[STAGES];
  logic [QUEUE_COUNT_W-1:0] occupancy_q;
  logic accept;
  logic queue_pop;
  logic queue_head_valid;
  mgz_llr_beat_t queue_head;
  mgz_llr_beat_t queue_push_beat;
  // the queue count is read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [QUEUE_COUNT_W-1:0] queue_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Input stage. While beats arrive every cycle, each cycle that the bit
  // deinterleaver stalls leaves one more beat in the queue. Header and table
  // beats therefore wait until the queue has caught up, so the backlog is
  // given back between frames, and cells are taken while there is room.
  // Both flags come from flops, and the beat's kind picks between them here
  // and in the cell input alike, so that no path runs from the offered beat
  // back to the cell input.
  logic cell_room_q;
  logic gap_room_q;
  logic input_gap_beat;
  // the handshake's ready, also read by the top-level performance monitor
  logic demap_cellin_ready;

  assign demap_cellin_cell_room = cell_room_q;
  assign demap_cellin_gap_room = gap_room_q;
  assign input_gap_beat = cellin_demap_beat.kind == BEAT_HDR || cellin_demap_beat.kind == BEAT_TBL;
  assign demap_cellin_ready = input_gap_beat ? gap_room_q : cell_room_q;
  assign accept = cellin_demap_valid && demap_cellin_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[STAGES-2:0], accept};
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      tag_q[ST_IN] <= beat_tag_t'(cellin_demap_beat);
    end
  end

  for (genvar s = 1; s < STAGES; s++) begin : g_tag
    always_ff @(posedge clk) begin
      if (valid_q[s-1]) begin
        tag_q[s] <= tag_q[s-1];
      end
    end
  end

  for (genvar s = ST_DIFF + 1; s < STAGES; s++) begin : g_cfg
    always_ff @(posedge clk) begin
      if (valid_q[s-1]) begin
        cfg_q[s] <= cfg_q[s-1];
      end
    end
  end

  mgz_cell_t cell_s0;
  mgz_lane_e lane_s0;
  logic table_s0;
  logic [LABEL_W-1:0] point_index_s0;

  // views of the beat payload, of which only some fields are read here
  /* verilator lint_off UNUSEDSIGNAL */
  mgz_frame_hdr_t header_s0;
  mgz_tbl_word_t table_word_s0;
  /* verilator lint_on UNUSEDSIGNAL */

  assign cell_s0 = mgz_cell_t'(tag_q[ST_IN].payload[$bits(mgz_cell_t)-1:0]);
  assign header_s0 = mgz_frame_hdr_t'(tag_q[ST_IN].payload);
  assign table_word_s0 = mgz_tbl_word_t'(tag_q[ST_IN].payload);
  assign lane_s0 = tag_q[ST_IN].lane;
  assign table_s0 = valid_q[ST_IN] && tag_q[ST_IN].kind == BEAT_TBL;
  assign point_index_s0 = LABEL_W'(table_word_s0.addr - TWORD_W'(TW_POINT));

  // lane tables
  logic [1:0] lane_class_q[LANES_IN];
  logic [BPC_W-1:0] lane_bits_q[LANES_IN];
  logic [POINT_CNT_W-1:0] lane_points_q[LANES_IN];
  logic [SHIFT_CFG_W-1:0] lane_shift_q[LANES_IN];
  logic [STEP_W-1:0] lane_step_q[LANES_IN];
  logic [NOISE_W-1:0] lane_noise_q[LANES_IN];
  logic [IQ_W-1:0] lane_point_i_q[LANES_IN][MAX_POINTS];
  logic [IQ_W-1:0] lane_point_q_q[LANES_IN][MAX_POINTS];
  logic [LABEL_W-1:0] lane_label_q[LANES_IN][MAX_POINTS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int l = 0; l < LANES_IN; l++) begin
        lane_class_q[l]  <= '0;
        lane_bits_q[l]   <= '0;
        lane_points_q[l] <= '0;
        lane_shift_q[l]  <= '0;
        lane_step_q[l]   <= '0;
        lane_noise_q[l]  <= '0;
      end
    end else begin
      if (valid_q[ST_IN] && tag_q[ST_IN].kind == BEAT_HDR) begin
        lane_noise_q[lane_s0] <= header_s0.noise_scale;
      end
      if (table_s0 && table_word_s0.addr == TWORD_W'(TW_MOD)) begin
        lane_class_q[lane_s0]  <= table_word_s0.data[1:0];
        lane_bits_q[lane_s0]   <= table_word_s0.data[7:4];
        lane_points_q[lane_s0] <= table_word_s0.data[13:8];
        lane_shift_q[lane_s0]  <= table_word_s0.data[21:16];
      end
      if (table_s0 && table_word_s0.addr == TWORD_W'(TW_QAM)) begin
        lane_step_q[lane_s0] <= table_word_s0.data[STEP_W-1:0];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (table_s0 && table_word_s0.addr >= TWORD_W'(TW_POINT)
        && table_word_s0.addr < TWORD_W'(TW_POINT + MAX_POINTS)) begin
      lane_point_i_q[lane_s0][point_index_s0] <= table_word_s0.data[11:0];
      lane_point_q_q[lane_s0][point_index_s0] <= table_word_s0.data[23:12];
      lane_label_q[lane_s0][point_index_s0]   <= table_word_s0.data[28:24];
    end
  end

  // The class 2 lane tables are read with a copy of the cell's lane, so
  // that their wide fan-out stays off the beat's own lane bit. The copy is
  // loaded for cells alone, which also keeps synthesis from merging it.
  mgz_lane_e rotated_lane_s0;

  always_ff @(posedge clk) begin
    if (accept && cellin_demap_beat.kind == BEAT_CELL) begin
      rotated_lane_s0 <= cellin_demap_beat.lane;
    end
  end

  // The class 2 weighted components are formed from a copy of the cell, so
  // that the weights' fan-out to the lane product pieces stays off their
  // carry chains. The copy takes the offered payload every cycle, because an
  // enable on 40 flops lengthened the input port path by about 400 ps, and it
  // is read only in the cycle after a cell is taken.
  mgz_cell_t rotated_cell_data_s0;
  logic [CSI_W-1:0] rotated_weight_s0[2];

  always_ff @(posedge clk) begin
    rotated_cell_data_s0 <= mgz_cell_t'(cellin_demap_beat.payload[$bits(mgz_cell_t)-1:0]);
  end

  assign rotated_weight_s0[0] = cell_s0.csi;
  assign rotated_weight_s0[1] = cell_s0.csi_q;

  // class 2 basis words and cells
  logic basis_write_s0;
  logic rotated_cell_s0;
  assign basis_write_s0 = table_s0
      && (table_word_s0.addr == TWORD_W'(TW_ROT_I) || table_word_s0.addr == TWORD_W'(TW_ROT_Q));
  assign rotated_cell_s0 = valid_q[ST_IN] && tag_q[ST_IN].kind == BEAT_CELL
      && lane_class_q[lane_s0] == CLASS_ROTATED;

  // differences, label membership, weight and qam steps
  logic signed [DIFF_W-1:0] diff_i_s1[MAX_POINTS];
  logic signed [DIFF_W-1:0] diff_q_s1[MAX_POINTS];
  logic [MAX_POINTS-1:0] member_s1[TREES];
  logic [MAX_POINTS-1:0] member_s2[TREES];
  logic [CSI_W:0] csi_s1;
  logic [NOISE_W-1:0] noise_s1;
  logic [BPC_W-1:0] qam_half_s0;
  assign qam_half_s0 = {1'b0, lane_bits_q[lane_s0][BPC_W-1:1]};

  always_ff @(posedge clk) begin
    if (valid_q[ST_IN]) begin
      for (int j = 0; j < MAX_POINTS; j++) begin
        diff_i_s1[j] <= DIFF_W'($signed(cell_s0.i)) - DIFF_W'($signed(lane_point_i_q[lane_s0][j]));
        diff_q_s1[j] <= DIFF_W'($signed(cell_s0.q)) - DIFF_W'($signed(lane_point_q_q[lane_s0][j]));
      end
      for (int k = 0; k < LABEL_W; k++) begin
        for (int j = 0; j < MAX_POINTS; j++) begin
          member_s1[2*k][j] <= (POINT_CNT_W'(j) < lane_points_q[lane_s0])
              && !lane_label_q[lane_s0][j][k];
          member_s1[2*k+1][j] <= (POINT_CNT_W'(j) < lane_points_q[lane_s0])
              && lane_label_q[lane_s0][j][k];
        end
      end
      cfg_q[ST_DIFF].qam <= lane_class_q[lane_s0] == CLASS_QAM;
      cfg_q[ST_DIFF].rotated <= lane_class_q[lane_s0] == CLASS_ROTATED;
      cfg_q[ST_DIFF].bits <= lane_bits_q[lane_s0];
      cfg_q[ST_DIFF].shift <= lane_shift_q[lane_s0];
      // class 2 has its channel-state weights inside the metric, so its
      // weight after the metric is the noise scale alone: (256 * ns) >> 8
      csi_s1 <= (lane_class_q[lane_s0] == CLASS_ROTATED) ? (CSI_W + 1)'(1 << CSI_W)
          : {1'b0, cell_s0.csi};
      noise_s1 <= lane_noise_q[lane_s0];
    end
  end

  // Weight after the metric. The product takes two stages, the noise scale
  // times each half of the channel-state weight first and their sum in the
  // next, because the whole product in one stage missed the clock.
  logic [WEIGHT_LOW_W-1:0] weight_low_s2;
  logic [WEIGHT_HIGH_W-1:0] weight_high_s2;
  logic [WEIGHT_W-1:0] weight_q[ST_WEIGHT:ST_DIFFERENCE];

  always_ff @(posedge clk) begin
    if (valid_q[ST_DIFF]) begin
      weight_low_s2  <= WEIGHT_LOW_W'(csi_s1[CSI_LOW_W-1:0]) * WEIGHT_LOW_W'(noise_s1);
      weight_high_s2 <= WEIGHT_HIGH_W'(csi_s1[CSI_W:CSI_LOW_W]) * WEIGHT_HIGH_W'(noise_s1);
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[ST_DIST]) begin
      weight_q[ST_WEIGHT] <= WEIGHT_W'((WEIGHT_PROD_W'(weight_low_s2)
          + (WEIGHT_PROD_W'(weight_high_s2) << CSI_LOW_W)) >> CSI_W);
    end
  end

  for (genvar s = ST_WEIGHT + 1; s <= ST_DIFFERENCE; s++) begin : g_weight
    always_ff @(posedge clk) begin
      if (valid_q[s-1]) begin
        weight_q[s] <= weight_q[s-1];
      end
    end
  end

  // squared distances
  logic [DIST_W-1:0] dist_s2[MAX_POINTS];

  always_ff @(posedge clk) begin
    if (valid_q[ST_DIFF]) begin
      for (int j = 0; j < MAX_POINTS; j++) begin
        dist_s2[j] <= square(diff_i_s1[j]) + square(diff_q_s1[j]);
      end
      member_s2 <= member_s1;
    end
  end

  // min trees, one level a stage; the first level also applies the label masks
  for (genvar level = 1; level <= TREE_LEVELS; level++) begin : g_level
    localparam int unsigned WIDTH = MAX_POINTS >> level;
    logic [DIST_W-1:0] min_q[TREES][WIDTH];

    if (level == 1) begin : g_leaf
      always_ff @(posedge clk) begin
        if (valid_q[ST_DIST]) begin
          for (int t = 0; t < TREES; t++) begin
            for (int m = 0; m < WIDTH; m++) begin
              min_q[t][m] <= smaller(
                  member_s2[t][2*m] ? dist_s2[2*m] : DIST_NONE,
                  member_s2[t][2*m+1] ? dist_s2[2*m+1] : DIST_NONE
              );
            end
          end
        end
      end
    end else begin : g_node
      always_ff @(posedge clk) begin
        if (valid_q[ST_DIST+level-1]) begin
          for (int t = 0; t < TREES; t++) begin
            for (int m = 0; m < WIDTH; m++) begin
              min_q[t][m] <=
                  smaller(g_level[level-1].min_q[t][2*m], g_level[level-1].min_q[t][2*m+1]);
            end
          end
        end
      end
    end
  end

  // qam axis metrics, one level a stage alongside the trees
  logic signed [QAM_W-1:0] qam_step_q[ST_EARLY_RAW][QAM_LEVELS];
  logic signed [QAM_W-1:0] qam_i_q[ST_EARLY_RAW][QAM_LEVELS];
  logic signed [QAM_W-1:0] qam_q_q[ST_EARLY_RAW][QAM_LEVELS];

  always_ff @(posedge clk) begin
    if (valid_q[ST_IN]) begin
      for (int n = 0; n < QAM_LEVELS; n++) begin
        qam_step_q[ST_DIFF][n] <= (4'(n) < qam_half_s0)
            ? QAM_W'({6'd0, lane_step_q[lane_s0]} << (qam_half_s0 - 4'(n))) : '0;
        qam_i_q[ST_DIFF][n] <= QAM_W'($signed(cell_s0.i));
        qam_q_q[ST_DIFF][n] <= QAM_W'($signed(cell_s0.q));
      end
    end
  end

  for (genvar s = ST_DIFF + 1; s < ST_EARLY_RAW; s++) begin : g_qam
    always_ff @(posedge clk) begin
      if (valid_q[s-1]) begin
        qam_step_q[s] <= qam_step_q[s-1];
        for (int n = 0; n < QAM_LEVELS; n++) begin
          if (n == s - ST_DIFF) begin
            qam_i_q[s][n] <= qam_step_q[s-1][n] - magnitude_qam(qam_i_q[s-1][n-1]);
            qam_q_q[s][n] <= qam_step_q[s-1][n] - magnitude_qam(qam_q_q[s-1][n-1]);
          end else begin
            qam_i_q[s][n] <= qam_i_q[s-1][n];
            qam_q_q[s][n] <= qam_q_q[s-1][n];
          end
        end
      end
    end
  end

  // raw metrics, delayed to the depth of class 2
  logic signed [RAW_W-1:0] raw_wide_q[ST_EARLY_RAW:ST_RAW-1][LABEL_W];
  logic signed [QAM_W-1:0] raw_narrow_q[ST_EARLY_RAW:ST_RAW-1][NARROW_BITS];

  always_ff @(posedge clk) begin
    if (valid_q[ST_ROOT]) begin
      for (int k = 0; k < LABEL_W; k++) begin
        if (cfg_q[ST_ROOT].qam) begin
          raw_wide_q[ST_EARLY_RAW][k] <= RAW_W'(qam_axis(k, qam_i_q[ST_ROOT], qam_q_q[ST_ROOT]));
        end else begin
          raw_wide_q[ST_EARLY_RAW][k] <= RAW_W'(g_level[TREE_LEVELS].min_q[2*k+1][0])
              - RAW_W'(g_level[TREE_LEVELS].min_q[2*k][0]);
        end
      end
      for (int k = LABEL_W; k < MAX_BITS_PER_CELL; k++) begin
        raw_narrow_q[ST_EARLY_RAW][k-LABEL_W] <= qam_axis(k, qam_i_q[ST_ROOT], qam_q_q[ST_ROOT]);
      end
    end
  end

  for (genvar s = ST_EARLY_RAW + 1; s < ST_RAW; s++) begin : g_raw
    always_ff @(posedge clk) begin
      if (valid_q[s-1]) begin
        raw_wide_q[s]   <= raw_wide_q[s-1];
        raw_narrow_q[s] <= raw_narrow_q[s-1];
      end
    end
  end

  // class 2 minima, a stage ahead of the raw stage; the valid flag is read
  // by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic rotated_valid_s10;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [METRIC_W-1:0] rotated_one_s10[ROTATED_BITS];
  logic signed [METRIC_W-1:0] rotated_zero_s10[ROTATED_BITS];

  mgz_demap_rotated u_rotated (
      .clk            (clk),
      .rst_n          (rst_n),
      .basis_write    (basis_write_s0),
      .basis_lane     (lane_s0),
      .basis_component(table_word_s0.addr == TWORD_W'(TW_ROT_Q)),
      .basis_data     (table_word_s0.data[23:0]),
      .cell_valid     (rotated_cell_s0),
      .cell_lane      (rotated_lane_s0),
      .cell_data      (rotated_cell_data_s0),
      .cell_weight    (rotated_weight_s0),
      .cell_bits      (lane_bits_q[lane_s0]),
      .metric_valid   (rotated_valid_s10),
      .metric_one     (rotated_one_s10),
      .metric_zero    (rotated_zero_s10)
  );

  // Each bit's scaling takes a difference: class 2 gives its two minima, the
  // others their raw metric and zero.
  logic signed [METRIC_W-1:0] minuend_s10[ROTATED_BITS];
  logic signed [METRIC_W-1:0] subtrahend_s10[ROTATED_BITS];

  always_comb begin
    for (int k = 0; k < ROTATED_BITS; k++) begin
      subtrahend_s10[k] = cfg_q[ST_RAW-1].rotated ? rotated_zero_s10[k] : '0;
    end
    for (int k = 0; k < LABEL_W; k++) begin
      minuend_s10[k] = cfg_q[ST_RAW-1].rotated ? rotated_one_s10[k]
          : METRIC_W'(raw_wide_q[ST_RAW-1][k]);
    end
    for (int k = LABEL_W; k < ROTATED_BITS; k++) begin
      minuend_s10[k] = cfg_q[ST_RAW-1].rotated ? rotated_one_s10[k]
          : METRIC_W'(raw_narrow_q[ST_RAW-1][k-LABEL_W]);
    end
  end

  // weighting, rounding and saturation of each bit
  logic [LBEAT_PAYLOAD_W-1:0] llrs_s18;

  for (genvar k = 0; k < MAX_BITS_PER_CELL; k++) begin : g_scale
    if (k < ROTATED_BITS) begin : g_wide
      mgz_demap_scale #(
          .RAW_W(METRIC_W),
          .MAG_W(METRIC_W - 1)
      ) u_scale (
          .clk           (clk),
          .valid         (valid_q[ST_SHIFT:ST_RAW-1]),
          .minuend_s10   (minuend_s10[k]),
          .subtrahend_s10(subtrahend_s10[k]),
          .weight_s12    (weight_q[ST_DIFFERENCE]),
          .used_s12      (BPC_W'(k) < cfg_q[ST_DIFFERENCE].bits),
          .shift_s16     (cfg_q[ST_PROD].shift),
          .used_s17      (BPC_W'(k) < cfg_q[ST_SHIFT].bits),
          .llr_s18       (llrs_s18[LLR_W*k+:LLR_W])
      );
    end else begin : g_narrow
      mgz_demap_scale #(
          .RAW_W(QAM_W),
          .MAG_W(QAM_W)
      ) u_scale (
          .clk           (clk),
          .valid         (valid_q[ST_SHIFT:ST_RAW-1]),
          .minuend_s10   (raw_narrow_q[ST_RAW-1][k-LABEL_W]),
          .subtrahend_s10('0),
          .weight_s12    (weight_q[ST_DIFFERENCE]),
          .used_s12      (BPC_W'(k) < cfg_q[ST_DIFFERENCE].bits),
          .shift_s16     (cfg_q[ST_PROD].shift),
          .used_s17      (BPC_W'(k) < cfg_q[ST_SHIFT].bits),
          .llr_s18       (llrs_s18[LLR_W*k+:LLR_W])
      );
    end
  end

  // output queue, credited at the input so the pipeline never stalls
  always_comb begin
    queue_push_beat.lane = tag_q[ST_OUT].lane;
    queue_push_beat.last = tag_q[ST_OUT].last;
    queue_push_beat.payload = LBEAT_PAYLOAD_W'(tag_q[ST_OUT].payload);
    unique case (tag_q[ST_OUT].kind)
      BEAT_HDR: queue_push_beat.kind = LBEAT_HDR;
      BEAT_TBL: queue_push_beat.kind = LBEAT_TBL;
      BEAT_CELL: begin
        queue_push_beat.kind = LBEAT_LLRS;
        queue_push_beat.payload = llrs_s18;
      end
      default:  queue_push_beat.kind = LBEAT_ABORT;
    endcase
  end

  mgz_fifo #(
      .WIDTH($bits(mgz_llr_beat_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (valid_q[ST_OUT]),
      .push_data (queue_push_beat),
      .pop       (queue_pop),
      .head_valid(queue_head_valid),
      .head_data (queue_head),
      .count     (queue_count)
  );

  assign queue_pop = queue_head_valid && bitdi_demap_ready;
  assign demap_bitdi_valid = queue_head_valid;
  assign demap_bitdi_beat = queue_head;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      occupancy_q <= '0;
    end else if (accept != queue_pop) begin
      occupancy_q <= accept ? QUEUE_COUNT_W'(occupancy_q + 1'b1) : QUEUE_COUNT_W'(occupancy_q - 1'b1);
    end
  end

  // Room flags of the next occupancy. The three comparisons use the present
  // count alone, so the late accept and pop only pick one of them.
  logic cell_room_up;
  logic cell_room_same;
  logic cell_room_down;
  logic gap_room_up;
  logic gap_room_same;
  logic gap_room_down;

  assign cell_room_up = occupancy_q < QUEUE_COUNT_W'(QUEUE_DEPTH - 1);
  assign cell_room_same = occupancy_q < QUEUE_COUNT_W'(QUEUE_DEPTH);
  assign cell_room_down = occupancy_q <= QUEUE_COUNT_W'(QUEUE_DEPTH);
  assign gap_room_up = occupancy_q < QUEUE_COUNT_W'(GAP_LIMIT - 1);
  assign gap_room_same = occupancy_q < QUEUE_COUNT_W'(GAP_LIMIT);
  assign gap_room_down = occupancy_q <= QUEUE_COUNT_W'(GAP_LIMIT);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cell_room_q <= 1'b1;
      gap_room_q  <= 1'b1;
    end else if (accept && !queue_pop) begin
      cell_room_q <= cell_room_up;
      gap_room_q  <= gap_room_up;
    end else if (!accept && queue_pop) begin
      cell_room_q <= cell_room_down;
      gap_room_q  <= gap_room_down;
    end else begin
      cell_room_q <= cell_room_same;
      gap_room_q  <= gap_room_same;
    end
  end

  function automatic logic [DIST_W-1:0] square(logic signed [DIFF_W-1:0] value);
    logic signed [SQUARE_W-1:0] wide;
    wide = SQUARE_W'(value) * SQUARE_W'(value);
    return DIST_W'(wide);
  endfunction

  function automatic logic [DIST_W-1:0] smaller(logic [DIST_W-1:0] a, logic [DIST_W-1:0] b);
    return (a <= b) ? a : b;
  endfunction

  function automatic logic signed [QAM_W-1:0] magnitude_qam(logic signed [QAM_W-1:0] value);
    return value[QAM_W-1] ? -value : value;
  endfunction

  // cell bit 2n is level n of the i axis and bit 2n+1 level n of the q axis
  function automatic logic signed [QAM_W-1:0] qam_axis(int unsigned k,
                                                       logic signed [QAM_W-1:0] axis_i[QAM_LEVELS],
                                                       logic signed [QAM_W-1:0] axis_q[QAM_LEVELS]);
    return (k % 2 == 0) ? axis_i[k/2] : axis_q[k/2];
  endfunction

endmodule
