module mgz_bitdi
  import mgz_pkg::*;
  import mgz_bitdi_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic demap_bitdi_valid,
    input mgz_llr_beat_t demap_bitdi_beat,
    output logic bitdi_demap_ready,
    output logic bitdi_pool_valid,
    output mgz_chunk_t bitdi_pool_chunk,
    input logic pool_bitdi_ready,
    output logic bitdi_seq_ft_hold,
    output mgz_err_t bitdi_regs_err
);

  localparam int unsigned LANES_IN = 2;
  localparam int unsigned POS_W = 17;
  localparam int unsigned LANE_INDEX_W = $clog2(CHUNK_LANES);
  localparam int unsigned BAND_W = CHUNK_W;
  localparam int unsigned TILE_GROUPS = 135;
  localparam int unsigned TILE_INDEX_W = $clog2(TILE_GROUPS);
  localparam int unsigned STRIDED_GROUPS = 72;
  localparam int unsigned WAYS = MAX_BITS_PER_CELL;
  localparam int unsigned SLOT_W = $clog2(2 * CHUNK_LANES);
  localparam int unsigned QUEUE_DEPTH = 64;
  localparam int unsigned QUEUE_MARGIN = 4;
  localparam int unsigned QUEUE_HOLD = 16;

  // table set words
  localparam int unsigned TW_MOD = 0;
  localparam int unsigned TW_ILV = 2;
  localparam int unsigned TW_ROT_I = 4;
  localparam int unsigned TW_ROT_Q = 5;

  // largest lattice coordinate of a rotated table set
  localparam int unsigned ROT_REACH = 2047;

  typedef enum logic [1:0] {
    MODE_SEQUENTIAL = 2'd0,
    MODE_COLUMN_ROW = 2'd1
  } ilv_mode_e;

  typedef logic [LLR_W-1:0] llr_t;

  // lane configuration from the header and table beats
  typedef struct packed {
    logic [SUBSLOT_W-1:0] subslot;
    logic [GROUP_W-1:0] k_groups;
    logic is_short;
    logic [1:0] mod_class;
    logic [BPC_W-1:0] bits;
    logic rotated_ok;
    logic [1:0] mode;
    logic reorder;
    logic [GROUP_W-1:0] parity_groups;
    logic [POS_W-1:0] info_bits;
  } lane_cfg_t;

  // lane write position
  typedef struct packed {
    logic open;
    logic failed;
    logic [POS_W-1:0] position;
    logic [LANE_INDEX_W-1:0] nat_offset;
    logic nat_buffer;
    logic [GROUP_W-1:0] nat_group;
    logic [CHUNK_W-1:0] nat_chunk;
    logic [TILE_INDEX_W-1:0] par_group;
    logic [LANE_INDEX_W-1:0] par_lane;
    logic [BAND_W-1:0] par_band;
  } lane_pos_t;

  // decisions on a lane's next beat that depend on its state alone
  typedef struct packed {
    logic table_ok;
    logic writable;
    logic count_ok;
    logic strided;
    logic [BAND_W-1:0] par_band_last;
  } lane_flags_t;

  // plan for one beat, applied at the end of stage 1
  typedef struct packed {
    mgz_lane_e lane;
    logic nat_write;
    logic [CHUNK_LANES-1:0] nat_mask_current;
    logic [CHUNK_LANES-1:0] nat_mask_next;
    logic nat_buffer;
    logic [CHUNK_LANES*LLR_W-1:0] nat_data;
    logic nat_complete;
    logic [SUBSLOT_W-1:0] subslot;
    logic [GROUP_W-1:0] nat_group;
    logic [CHUNK_W-1:0] nat_chunk;
    logic par_write;
    logic par_first;
    row_place_t par_place;
    logic [WAYS*LLR_W-1:0] par_llrs;
    logic [LANE_INDEX_W-1:0] par_lane;
    logic [BAND_W-1:0] par_band;
    logic [BAND_W-1:0] par_band_last;
  } plan_t;

  lane_cfg_t cfg_q[LANES_IN];
  lane_pos_t pos_q[LANES_IN];
  lane_flags_t flags_q[LANES_IN];
  lane_pos_t pos_next;
  lane_flags_t flags_next;
  logic [LANES_IN-1:0] parity_hold;
  logic [LANES_IN-1:0] parity_reading;
  logic [BAND_W-1:0] parity_band[LANES_IN];
  logic [LANES_IN-1:0] parity_busy;
  logic [LANES_IN-1:0] parity_behind;
  logic [LANES_IN-1:0] parity_valid;
  mgz_chunk_t [LANES_IN-1:0] parity_chunk;
  logic [LANES_IN-1:0] parity_grant;
  logic [LANES_IN-1:0] closer_pending;
  logic [LANES_IN-1:0] closer_spare;
  logic [SUBSLOT_W-1:0] closer_subslot[LANES_IN];
  logic [LANES_IN-1:0] colrow_holds;
  closer_t close_entry;
  // the plan's band field and parity write bit are read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  plan_t plan_s1;
  /* verilator lint_on UNUSEDSIGNAL */
  plan_t plan_next;
  logic plan_valid_s1;
  logic plan_valid_next;

  logic in_valid_s0;
  mgz_llr_beat_t in_beat_s0;
  logic advance_s0;
  logic stall_s0;

  logic push_nat_s2;
  mgz_chunk_t push_nat_chunk_s2;
  logic [LANES_IN-1:0] nat_pending;

  logic queue_room;

  logic [LANES_IN-1:0] colrow_stall;
  logic [LANES_IN-1:0] colrow_cells_pending;
  logic [LANES_IN-1:0] colrow_geometry_error;
  logic [LANES_IN-1:0] colrow_setup_busy;
  logic [LANES_IN-1:0] colrow_valid;
  logic [LANES_IN-1:0] colrow_grant;
  mgz_chunk_t [LANES_IN-1:0] colrow_chunk;
  logic [LANES_IN-1:0] closed_pulse;
  logic [LANES_IN-1:0] plan_busy;

  // input register with a skid entry; ready comes from a flop, so the stall
  // logic never reaches the demapper's queue pointers
  logic skid_valid_q;
  mgz_llr_beat_t skid_beat_q;
  logic input_take;
  logic load_s0;
  mgz_lane_e load_lane;
  lane_cfg_t cur_cfg_q;
  lane_pos_t cur_pos_s0;
  lane_flags_t cur_flags_s0;
  lane_cfg_t cfg_next;

  assign bitdi_demap_ready = !skid_valid_q;
  assign input_take = demap_bitdi_valid && bitdi_demap_ready;
  assign load_s0 = !in_valid_s0 || !stall_s0;
  assign load_lane = skid_valid_q ? skid_beat_q.lane : demap_bitdi_beat.lane;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_s0  <= 1'b0;
      skid_valid_q <= 1'b0;
    end else if (load_s0) begin
      in_valid_s0  <= skid_valid_q || input_take;
      skid_valid_q <= 1'b0;
    end else if (input_take) begin
      skid_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (load_s0 && skid_valid_q) begin
      in_beat_s0 <= skid_beat_q;
    end else if (load_s0 && input_take) begin
      in_beat_s0 <= demap_bitdi_beat;
    end
    if (!load_s0 && input_take) begin
      skid_beat_q <= demap_bitdi_beat;
    end
  end

  // beat decode
  mgz_lane_e lane_s0;
  lane_cfg_t lane_cfg_s0;
  lane_pos_t lane_pos_s0;
  logic is_llrs_s0;
  mgz_frame_err_e abort_err_s0;
  logic closes_s0;
  logic [POS_W-1:0] info_bits_s0;
  logic [GROUP_W-1:0] parity_groups_s0;
  logic [GROUP_W-1:0] header_parity_groups_s0;
  logic [BPC_W-1:0] bits_s0;
  logic table_ok_s0;
  logic strided_s0;
  logic column_row_s0;
  logic [POS_W-1:0] position_after_s0;
  logic write_s0;
  logic drop_s0;

  // views of the beat payload, of which only some fields are read here
  /* verilator lint_off UNUSEDSIGNAL */
  mgz_frame_hdr_t header_s0;
  mgz_tbl_word_t table_word_s0;
  /* verilator lint_on UNUSEDSIGNAL */

  assign lane_s0 = in_beat_s0.lane;
  assign lane_cfg_s0 = cur_cfg_q;
  assign lane_pos_s0 = cur_pos_s0;
  assign header_s0 = mgz_frame_hdr_t'(in_beat_s0.payload[BEAT_PAYLOAD_W-1:0]);
  assign table_word_s0 = mgz_tbl_word_t'(in_beat_s0.payload[BEAT_PAYLOAD_W-1:0]);
  assign is_llrs_s0 = in_beat_s0.kind == LBEAT_LLRS;
  assign abort_err_s0 = mgz_frame_err_e'(in_beat_s0.payload[$bits(mgz_frame_err_e)-1:0]);
  assign closes_s0 = (is_llrs_s0 && in_beat_s0.last && lane_pos_s0.open)
      || in_beat_s0.kind == LBEAT_ABORT;
  assign bits_s0 = lane_cfg_s0.bits;
  assign info_bits_s0 = lane_cfg_s0.info_bits;
  assign parity_groups_s0 = lane_cfg_s0.parity_groups;
  assign header_parity_groups_s0 = (header_s0.is_short ? GROUP_W'(GROUPS_SHORT) : GROUP_W'(GROUPS_NORMAL))
      - header_s0.k_groups;
  assign position_after_s0 = lane_pos_s0.position + POS_W'(bits_s0);
  assign column_row_s0 = lane_cfg_s0.mode == MODE_COLUMN_ROW;
  assign table_ok_s0 = cur_flags_s0.table_ok;
  assign strided_s0 = cur_flags_s0.strided;

  // BITS 2, 4, 6 or 8 and (2^h - 1)(|first| + |second|) <= ROT_REACH for the
  // two signed basis values of a rotated table word, h = bits / 2
  function automatic logic rotated_served(logic [2*IQ_W-1:0] pair, logic [BPC_W-1:0] bits);
    logic signed [IQ_W:0] first;
    logic signed [IQ_W:0] second;
    logic [IQ_W:0] sum;
    logic [IQ_W:0] limit;
    logic served;
    first = (IQ_W + 1)'($signed(pair[IQ_W-1:0]));
    second = (IQ_W + 1)'($signed(pair[2*IQ_W-1:IQ_W]));
    sum = (first[IQ_W] ? -first : first) + (second[IQ_W] ? -second : second);
    served = 1'b1;
    case (bits)
      BPC_W'(2): limit = (IQ_W + 1)'(ROT_REACH);
      BPC_W'(4): limit = (IQ_W + 1)'(ROT_REACH / 3);
      BPC_W'(6): limit = (IQ_W + 1)'(ROT_REACH / 7);
      BPC_W'(8): limit = (IQ_W + 1)'(ROT_REACH / 15);
      default: begin
        limit  = '0;
        served = 1'b0;
      end
    endcase
    return served && sum <= limit;
  endfunction

  logic rotated_word_ok_s0;

  assign rotated_word_ok_s0 = rotated_served(table_word_s0.data[2*IQ_W-1:0], bits_s0);

  // The table set must give a class and width that divide the frame into
  // whole cells, and sequential strided parity must fit one tile with no
  // group taking two llrs of the same cell; column-row parity is checked by
  // its own unit. These and the position compares of a beat are made when
  // the lane's state is written, so the input stall starts from registers.
  // The subslot and the natural write pointers are not read here.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic lane_flags_t lane_flags(lane_cfg_t cfg, lane_pos_t pos, mgz_lane_e lane);
    lane_flags_t flags;
    logic [POS_W-1:0] frame_bits;
    logic [POS_W-1:0] position_after;
    logic column_row;
    logic [TILE_INDEX_W:0] par_end;
    logic par_wrap;
    frame_bits = cfg.is_short ? POS_W'(N_SHORT) : POS_W'(N_NORMAL);
    position_after = pos.position + POS_W'(cfg.bits);
    column_row = cfg.mode == MODE_COLUMN_ROW;
    flags.table_ok = 1'b0;
    unique case (cfg.mod_class)
      2'd0: flags.table_ok = cfg.bits >= BPC_W'(2) && cfg.bits <= BPC_W'(LABEL_W);
      2'd1:
      flags.table_ok = cfg.bits >= BPC_W'(2) && cfg.bits <= BPC_W'(MAX_BITS_PER_CELL) && !cfg.bits[0];
      2'd2: flags.table_ok = lane == LANE_MEM && cfg.rotated_ok;
      default: flags.table_ok = 1'b0;
    endcase
    if (cfg.mode != MODE_SEQUENTIAL && cfg.mode != MODE_COLUMN_ROW) begin
      flags.table_ok = 1'b0;
    end
    if (cfg.k_groups >= (cfg.is_short ? GROUP_W'(GROUPS_SHORT) : GROUP_W'(GROUPS_NORMAL))) begin
      flags.table_ok = 1'b0;
    end
    if (cfg.reorder && !column_row && (cfg.parity_groups > GROUP_W'(TILE_GROUPS)
        || cfg.parity_groups < GROUP_W'(cfg.bits))) begin
      flags.table_ok = 1'b0;
    end
    flags.writable = pos.open && !pos.failed && flags.table_ok && position_after <= frame_bits;
    flags.count_ok = !pos.failed && position_after == frame_bits;
    flags.strided = !column_row && cfg.reorder && pos.position >= cfg.info_bits;

    // band of the strided beat's last llr, as the plan finds it
    par_end = (TILE_INDEX_W + 1)'(pos.par_group) + (TILE_INDEX_W + 1)'(cfg.bits);
    par_wrap = par_end >= (TILE_INDEX_W + 1)'(cfg.parity_groups);
    flags.par_band_last = pos.par_band;
    if (par_wrap && pos.par_lane == LANE_INDEX_W'(CHUNK_LANES - 1)) begin
      flags.par_band_last = pos.par_band + 1'b1;
    end
    return flags;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // a frame that ends in error is dropped like an aborted one, so no chunk
  // that it left incomplete is ever written
  assign drop_s0 = in_beat_s0.kind == LBEAT_ABORT || (closes_s0 && (!table_ok_s0
      || (column_row_s0 && colrow_geometry_error[lane_s0]) || !cur_flags_s0.count_ok));

  assign write_s0 = is_llrs_s0 && cur_flags_s0.writable;

  // write plan of a sequential-mode beat
  logic [CHUNK_LANES*LLR_W-1:0] nat_rotated_s0;
  logic [CHUNK_LANES-1:0] nat_mask_current_s0;
  logic [CHUNK_LANES-1:0] nat_mask_next_s0;
  logic nat_complete_s0;
  logic [SLOT_W-1:0] nat_end_s0;
  logic [TILE_INDEX_W:0] par_end_s0;
  logic par_wrap_s0;
  logic [LANE_INDEX_W-1:0] par_lane_b_s0;
  logic [BAND_W-1:0] par_band_b_s0;
  logic [BAND_W-1:0] par_band_last_s0;

  mgz_bitdi_plan #(
      .TILE_GROUPS(TILE_GROUPS),
      .WAYS       (WAYS)
  ) u_plan (
      .payload(in_beat_s0.payload),
      .bits(bits_s0),
      .parity_groups(parity_groups_s0),
      .nat_offset(lane_pos_s0.nat_offset),
      .par_group(lane_pos_s0.par_group),
      .par_lane(lane_pos_s0.par_lane),
      .par_band(lane_pos_s0.par_band),
      .nat_rotated(nat_rotated_s0),
      .nat_mask_current(nat_mask_current_s0),
      .nat_mask_next(nat_mask_next_s0),
      .nat_complete(nat_complete_s0),
      .nat_end(nat_end_s0),
      .par_end(par_end_s0),
      .par_wrap(par_wrap_s0),
      .par_lane_b(par_lane_b_s0),
      .par_band_b(par_band_b_s0),
      .par_band_last(par_band_last_s0)
  );

  // stalls: queue room for every beat in flight, one close at a time per lane,
  // and a parity band is never written over one that is still being read
  logic hazard_s0;

  always_comb begin
    hazard_s0 = 1'b0;
    if (write_s0 && strided_s0 && parity_hold[lane_s0]) begin
      hazard_s0 = 1'b1;
    end
    if (write_s0 && strided_s0 && parity_reading[lane_s0] && (BAND_W + 1)'(cur_flags_s0.par_band_last)
        >= (BAND_W + 1)'(parity_band[lane_s0]) + (BAND_W + 1)'(2)) begin
      hazard_s0 = 1'b1;
    end
  end

  // a lane's next frame waits until its column-row cells have left the delay
  // line, so the new tables never meet an old cell, and a column-row close
  // waits until the geometry check has seen every column word
  assign stall_s0 = !queue_room || hazard_s0 || (closes_s0 && closer_pending[lane_s0]
      && !(in_beat_s0.kind == LBEAT_ABORT && closer_spare[lane_s0]))
      || (colrow_stall != '0)
      || (in_beat_s0.kind == LBEAT_HDR && colrow_cells_pending[lane_s0])
      || (closes_s0 && column_row_s0 && colrow_setup_busy[lane_s0]);
  assign advance_s0 = in_valid_s0 && !stall_s0;

  // next lane position
  always_comb begin
    pos_next = lane_pos_s0;
    if (in_beat_s0.kind == LBEAT_HDR) begin
      pos_next = '0;
      pos_next.open = 1'b1;
    end else if (in_beat_s0.kind == LBEAT_ABORT) begin
      pos_next.open = 1'b0;
    end else if (is_llrs_s0 && lane_pos_s0.open) begin
      if (!write_s0) begin
        pos_next.failed = 1'b1;
      end else if (column_row_s0) begin
        pos_next.position = position_after_s0;
      end else if (!strided_s0) begin
        pos_next.position = position_after_s0;
        if (nat_complete_s0) begin
          pos_next.nat_offset = LANE_INDEX_W'(nat_end_s0 - SLOT_W'(CHUNK_LANES));
          pos_next.nat_buffer = !lane_pos_s0.nat_buffer;
          if (lane_pos_s0.nat_chunk == CHUNK_W'(CHUNKS_PER_GROUP - 1)) begin
            pos_next.nat_chunk = '0;
            pos_next.nat_group = lane_pos_s0.nat_group + 1'b1;
          end else begin
            pos_next.nat_chunk = lane_pos_s0.nat_chunk + 1'b1;
          end
        end else begin
          pos_next.nat_offset = LANE_INDEX_W'(nat_end_s0);
        end
      end else begin
        pos_next.position = position_after_s0;
        if (par_wrap_s0) begin
          pos_next.par_group = TILE_INDEX_W'(par_end_s0 - (TILE_INDEX_W + 1)'(parity_groups_s0));
          pos_next.par_lane  = par_lane_b_s0;
          pos_next.par_band  = par_band_b_s0;
        end else begin
          pos_next.par_group = TILE_INDEX_W'(par_end_s0);
        end
      end
      if (in_beat_s0.last) begin
        pos_next.open = 1'b0;
      end
    end
  end

  // next lane configuration; frame constants are computed once, from the header
  always_comb begin
    cfg_next = lane_cfg_s0;
    if (in_beat_s0.kind == LBEAT_HDR) begin
      cfg_next.subslot = header_s0.subslot;
      cfg_next.k_groups = header_s0.k_groups;
      cfg_next.is_short = header_s0.is_short;
      cfg_next.parity_groups = header_parity_groups_s0;
      cfg_next.info_bits = POS_W'(header_s0.k_groups) * POS_W'(CIRC_SIZE);
    end
    if (in_beat_s0.kind == LBEAT_TBL && table_word_s0.addr == TWORD_W'(TW_MOD)) begin
      cfg_next.mod_class = table_word_s0.data[1:0];
      cfg_next.bits = table_word_s0.data[7:4];
    end
    if (in_beat_s0.kind == LBEAT_TBL && table_word_s0.addr == TWORD_W'(TW_ROT_I)) begin
      cfg_next.rotated_ok = rotated_word_ok_s0;
    end
    if (in_beat_s0.kind == LBEAT_TBL && table_word_s0.addr == TWORD_W'(TW_ROT_Q)) begin
      cfg_next.rotated_ok = lane_cfg_s0.rotated_ok && rotated_word_ok_s0;
    end
    if (in_beat_s0.kind == LBEAT_TBL && table_word_s0.addr == TWORD_W'(TW_ILV)) begin
      cfg_next.mode = table_word_s0.data[1:0];
      cfg_next.reorder = table_word_s0.data[4];
    end
  end

  assign flags_next = lane_flags(cfg_next, pos_next, lane_s0);

  // The position and the flags are read only as the next beat is loaded,
  // which a held beat never lets happen, and a held beat writes the same
  // values each cycle. They are written behind any beat, which keeps the
  // stall off their enables; the configuration feeds the column-row and
  // parity units and waits for the advance.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int l = 0; l < LANES_IN; l++) begin
        pos_q[l]   <= '0;
        cfg_q[l]   <= '0;
        flags_q[l] <= lane_flags('0, '0, mgz_lane_e'(l));
      end
    end else begin
      if (in_valid_s0) begin
        pos_q[lane_s0]   <= pos_next;
        flags_q[lane_s0] <= flags_next;
      end
      if (advance_s0) begin
        cfg_q[lane_s0] <= cfg_next;
      end
    end
  end

  // the state of the next beat's lane is selected as the beat is loaded, with
  // the beat that advances now forwarded, so the lane select is not on the
  // path through this stage
  logic reload_s0;
  logic forward_s0;
  lane_cfg_t load_cfg_s0;
  lane_pos_t load_pos_s0;
  lane_flags_t load_flags_s0;
  logic cur_fresh_q;
  lane_pos_t fresh_pos_q;
  lane_flags_t fresh_flags_q;
  lane_pos_t held_pos_q;
  lane_flags_t held_flags_q;

  // A beat in s0 always advances as the next one loads, so the forward select
  // is made without the stall.
  assign reload_s0  = skid_valid_q || input_take;
  assign forward_s0 = in_valid_s0 && lane_s0 == load_lane;

  always_comb begin
    if (forward_s0) begin
      load_cfg_s0   = cfg_next;
      load_pos_s0   = pos_next;
      load_flags_s0 = flags_next;
    end else begin
      load_cfg_s0   = cfg_q[load_lane];
      load_pos_s0   = pos_q[load_lane];
      load_flags_s0 = flags_q[load_lane];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_cfg_q <= '0;
    end else if (load_s0 && reload_s0) begin
      cur_cfg_q <= load_cfg_s0;
    end
  end

  // The position and flags are loaded behind any new beat and the stall only
  // sets the one flop that picks them or the held copy, which keeps the stall
  // off their wide enables.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_fresh_q  <= 1'b0;
      held_pos_q   <= '0;
      held_flags_q <= lane_flags('0, '0, LANE_MEM);
    end else begin
      cur_fresh_q <= load_s0 && reload_s0;
      if (cur_fresh_q) begin
        held_pos_q   <= fresh_pos_q;
        held_flags_q <= fresh_flags_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (reload_s0) begin
      fresh_pos_q   <= load_pos_s0;
      fresh_flags_q <= load_flags_s0;
    end
  end

  assign cur_pos_s0   = cur_fresh_q ? fresh_pos_q : held_pos_q;
  assign cur_flags_s0 = cur_fresh_q ? fresh_flags_q : held_flags_q;

  // plan register
  always_comb begin
    plan_next = '0;
    plan_valid_next = advance_s0 && write_s0 && !column_row_s0;
    plan_next.lane = lane_s0;
    plan_next.subslot = lane_cfg_s0.subslot;
    plan_next.nat_write = !strided_s0;
    plan_next.nat_mask_current = nat_mask_current_s0;
    plan_next.nat_mask_next = nat_mask_next_s0;
    plan_next.nat_buffer = lane_pos_s0.nat_buffer;
    plan_next.nat_data = nat_rotated_s0;
    plan_next.nat_complete = nat_complete_s0;
    plan_next.nat_group = lane_pos_s0.nat_group;
    plan_next.nat_chunk = lane_pos_s0.nat_chunk;
    plan_next.par_write = strided_s0;
    plan_next.par_first = lane_pos_s0.position == info_bits_s0;
    plan_next.par_place = row_place(parity_groups_s0, GROUP_W'(lane_pos_s0.par_group), bits_s0);
    plan_next.par_llrs = in_beat_s0.payload[WAYS*LLR_W-1:0];
    plan_next.par_lane = lane_pos_s0.par_lane;
    plan_next.par_band = lane_pos_s0.par_band;
    plan_next.par_band_last = par_band_last_s0;
  end

  // Each lane's parity write is decoded into a register of its own. A valid
  // bit shared by both lanes, with a lane compare behind it, was too slow as
  // the enable of every bit of the row store's staging and completed words.
  logic [LANES_IN-1:0] plan_parity_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plan_valid_s1  <= 1'b0;
      plan_parity_s1 <= '0;
    end else begin
      plan_valid_s1 <= plan_valid_next;
      for (int l = 0; l < LANES_IN; l++) begin
        plan_parity_s1[l] <= plan_valid_next && strided_s0 && lane_s0 == mgz_lane_e'(l);
      end
    end
  end

  // the plan loads behind any beat and only its valid bit waits for the stall
  // decision, which would otherwise drive the enable of every plan bit
  always_ff @(posedge clk) begin
    if (in_valid_s0) begin
      plan_s1 <= plan_next;
    end
  end

  // natural chunk accumulators
  mgz_bitdi_natural u_natural (
      .clk         (clk),
      .rst_n       (rst_n),
      .write       (plan_valid_s1 && plan_s1.nat_write),
      .lane        (plan_s1.lane),
      .buffer      (plan_s1.nat_buffer),
      .mask_current(plan_s1.nat_mask_current),
      .mask_next   (plan_s1.nat_mask_next),
      .data        (plan_s1.nat_data),
      .complete    (plan_s1.nat_complete),
      .subslot     (plan_s1.subslot),
      .group       (plan_s1.nat_group),
      .chunk       (plan_s1.nat_chunk),
      .push        (push_nat_s2),
      .push_chunk  (push_nat_chunk_s2),
      .pending     (nat_pending)
  );

  // column-row assembly, one frame per lane; its frame start and abort are
  // registered, which keeps the input stall off their wide fan-out, and are
  // still ahead of any table word or cell of the lane's next frame
  for (genvar l = 0; l < LANES_IN; l++) begin : g_colrow
    logic this_lane;
    logic start_q;
    logic abort_q;
    logic [SUBSLOT_W-1:0] subslot_q;

    assign this_lane = advance_s0 && lane_s0 == mgz_lane_e'(l);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        start_q   <= 1'b0;
        abort_q   <= 1'b0;
        subslot_q <= '0;
      end else begin
        start_q <= this_lane && in_beat_s0.kind == LBEAT_HDR;
        abort_q <= this_lane && drop_s0;
        if (this_lane && in_beat_s0.kind == LBEAT_HDR) begin
          subslot_q <= header_s0.subslot;
        end
      end
    end

    logic [GROUP_W-1:0] parity_groups;
    logic stream_stall;
    logic [1:0] stream_want;
    logic [1:0] stream_fire;
    logic [2*LLR_W-1:0] stream_llr;
    logic second_stream;
    logic [CHUNK_W-1:0] second_band;
    logic [LANE_INDEX_W-1:0] second_lane;
    logic [$clog2(STRIDED_GROUPS)-1:0] second_group;
    // the second stream's first parity index is used by the bound checker only
    /* verilator lint_off UNUSEDSIGNAL */
    logic [POS_W-1:0] second_start;
    /* verilator lint_on UNUSEDSIGNAL */

    // the header's own count, so no subtract is left ahead of the parity writers
    assign parity_groups = cfg_q[l].parity_groups;

    mgz_bitdi_colrow #(
        .STREAM_GROUPS(STRIDED_GROUPS)
    ) u_colrow (
        .clk            (clk),
        .rst_n          (rst_n),
        .frame_start    (start_q),
        .frame_subslot  (subslot_q),
        .frame_short    (cfg_q[l].is_short),
        .reorder        (cfg_q[l].reorder),
        .k_groups       (cfg_q[l].k_groups),
        .parity_groups  (parity_groups),
        .table_valid    (this_lane && in_beat_s0.kind == LBEAT_TBL),
        .table_load     (in_valid_s0 && lane_s0 == mgz_lane_e'(l) && in_beat_s0.kind == LBEAT_TBL),
        .table_addr     (table_word_s0.addr),
        .table_data     (table_word_s0.data[20:0]),
        .cell_valid     (this_lane && write_s0 && column_row_s0),
        .cell_llrs      (in_beat_s0.payload),
        .frame_abort    (abort_q),
        .stall          (colrow_stall[l]),
        .cells_pending  (colrow_cells_pending[l]),
        .geometry_error (colrow_geometry_error[l]),
        .setup_busy     (colrow_setup_busy[l]),
        .closing_subslot(closer_subslot[l]),
        .holds_closing  (colrow_holds[l]),
        .stream_stall   (stream_stall),
        .stream_want    (stream_want),
        .stream_fire    (stream_fire),
        .stream_llr     (stream_llr),
        .second_stream  (second_stream),
        .second_band    (second_band),
        .second_lane    (second_lane),
        .second_group   (second_group),
        .second_start   (second_start),
        .chunk_valid    (colrow_valid[l]),
        .chunk          (colrow_chunk[l]),
        .chunk_grant    (colrow_grant[l])
    );

    // parity row store, transposer and band readers of both modes
    mgz_bitdi_parity #(
        .WAYS         (WAYS),
        .STREAM_GROUPS(STRIDED_GROUPS)
    ) u_parity (
        .clk          (clk),
        .rst_n        (rst_n),
        .frame_start  (start_q),
        .frame_drop   (abort_q),
        .frame_closed (closed_pulse[l]),
        .frame_subslot(cfg_q[l].subslot),
        .k_groups     (cfg_q[l].k_groups),
        .parity_groups(parity_groups),
        .seq_write    (plan_parity_s1[l]),
        .seq_first    (plan_s1.par_first),
        .seq_place    (plan_s1.par_place),
        .seq_llrs     (plan_s1.par_llrs),
        .seq_lane     (plan_s1.par_lane),
        .seq_band     (plan_s1.par_band),
        .second_stream(second_stream),
        .second_band  (second_band),
        .second_lane  (second_lane),
        .second_group (second_group),
        .stream_want  (stream_want),
        .stream_fire  (stream_fire),
        .stream_llr   (stream_llr),
        .stream_stall (stream_stall),
        .seq_hold     (parity_hold[l]),
        .seq_reading  (parity_reading[l]),
        .seq_read_band(parity_band[l]),
        .draining     (parity_busy[l]),
        .drain_behind (parity_behind[l]),
        .chunk_valid  (parity_valid[l]),
        .chunk        (parity_chunk[l]),
        .chunk_grant  (parity_grant[l])
    );
  end

  // end marker of the closing beat's frame
  always_comb begin
    close_entry = '0;
    close_entry.pending = 1'b1;
    close_entry.subslot = lane_cfg_s0.subslot;
    close_entry.err = ERR_NONE;
    if (in_beat_s0.kind == LBEAT_ABORT && abort_err_s0 == ERR_NONE) begin
      close_entry.kind = CHUNK_END_ABORT;
    end else if (in_beat_s0.kind == LBEAT_ABORT) begin
      close_entry.kind = CHUNK_END_ERROR;
      close_entry.err  = abort_err_s0;
    end else if (!table_ok_s0 || (column_row_s0 && colrow_geometry_error[lane_s0])) begin
      close_entry.kind = CHUNK_END_ERROR;
      close_entry.err = ERR_TABLE;
      close_entry.table_error = 1'b1;
    end else if (!cur_flags_s0.count_ok) begin
      close_entry.kind = CHUNK_END_ERROR;
      close_entry.err  = ERR_CELL_COUNT;
    end else begin
      close_entry.kind = CHUNK_END_OK;
    end
  end

  always_comb begin
    for (int l = 0; l < LANES_IN; l++) begin
      plan_busy[l] = plan_valid_s1 && plan_s1.lane == mgz_lane_e'(l);
    end
  end

  // frame closers, queue arbitration and the chunk queue
  mgz_bitdi_queue #(
      .QUEUE_DEPTH (QUEUE_DEPTH),
      .QUEUE_MARGIN(QUEUE_MARGIN),
      .QUEUE_HOLD  (QUEUE_HOLD)
  ) u_out (
      .clk             (clk),
      .rst_n           (rst_n),
      .close_valid     (advance_s0 && closes_s0),
      .close_lane      (lane_s0),
      .close_entry     (close_entry),
      .cells_pending   (colrow_cells_pending),
      .nat_pending     (nat_pending),
      .colrow_holds    (colrow_holds),
      .parity_busy     (parity_busy),
      .parity_behind   (parity_behind),
      .plan_busy       (plan_busy),
      .nat_push        (push_nat_s2),
      .nat_chunk       (push_nat_chunk_s2),
      .colrow_valid    (colrow_valid),
      .colrow_chunk    (colrow_chunk),
      .colrow_grant    (colrow_grant),
      .parity_valid    (parity_valid),
      .parity_chunk    (parity_chunk),
      .parity_grant    (parity_grant),
      .closer_pending  (closer_pending),
      .closer_spare    (closer_spare),
      .closer_subslot  (closer_subslot),
      .closed_pulse    (closed_pulse),
      .queue_room      (queue_room),
      .queue_high      (bitdi_seq_ft_hold),
      .bitdi_pool_valid(bitdi_pool_valid),
      .bitdi_pool_chunk(bitdi_pool_chunk),
      .pool_bitdi_ready(pool_bitdi_ready),
      .bitdi_regs_err  (bitdi_regs_err)
  );

endmodule
