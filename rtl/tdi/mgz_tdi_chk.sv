// the reset is sampled as data in the disable clauses
/* verilator lint_off SYNCASYNCNET */
module mgz_tdi_chk
  import mgz_pkg::*;
  import mgz_tdi_pkg::*;
#(
    parameter  int unsigned STREAMS      = 8,
    localparam int unsigned STREAM_IDX_W = (STREAMS > 1) ? $clog2(STREAMS) : 1
) (
    input logic clk,
    input logic rst_n,

    input mgz_tdi_cfg_t [       STREAMS-1:0] regs_tdi_cfg,
    input mgz_tdi_gen_t [TDI_GENERATORS-1:0] regs_tdi_gen,
    input logic         [TDI_GENERATORS-1:0] regs_tdi_gen_valid,

    input logic                              cellin_tdi_take_valid,
    input mgz_tdi_take_t                     cellin_tdi_take,
    input logic          [      STREAMS-1:0] tdi_cellin_ti_free,
    input logic                              tdi_cellin_take_done,
    input logic                              tdi_cellin_take_copy,
    input logic          [   TDI_ROOM_W-1:0] tdi_cellin_copy_room,
    input logic                              cellin_tdi_copy_reserve,
    input logic          [TDI_RESERVE_W-1:0] cellin_tdi_copy_beats,
    input logic                              cellin_tdi_copy_valid,
    input logic                              cellin_tdi_copy_error,
    input logic                              cellin_tdi_copy_last,
    input logic          [      STREAMS-1:0] pool_tdi_stream_room,

    input logic                    tdi_cellin_offer_valid,
    input mgz_tdi_offer_t          tdi_cellin_offer,
    input logic                    cellin_tdi_offer_take,
    input logic                    cellin_tdi_offer_done,
    input mgz_tdi_outcome_e        cellin_tdi_offer_outcome,
    input logic                    tdi_cellin_cell_valid,
    input logic             [31:0] tdi_cellin_cell,
    input logic                    tdi_cellin_cell_last,
    input logic                    cellin_tdi_cell_ready,

    input mgz_bank_use_t tdi_regs_bank_take,
    input mgz_bank_use_t tdi_regs_bank_release,
    input mgz_tdi_evt_t  tdi_regs_evt,

    input logic [    AXI_ID_W-1:0] m_ddr_awid,
    input logic [  AXI_ADDR_W-1:0] m_ddr_awaddr,
    input logic [             7:0] m_ddr_awlen,
    input logic [             2:0] m_ddr_awsize,
    input logic [             1:0] m_ddr_awburst,
    input logic [             3:0] m_ddr_awcache,
    input logic [             2:0] m_ddr_awprot,
    input logic                    m_ddr_awvalid,
    input logic                    m_ddr_awready,
    input logic [  AXI_DATA_W-1:0] m_ddr_wdata,
    input logic [AXI_DATA_W/8-1:0] m_ddr_wstrb,
    input logic                    m_ddr_wlast,
    input logic                    m_ddr_wvalid,
    input logic                    m_ddr_wready,
    input logic [    AXI_ID_W-1:0] m_ddr_arid,
    input logic [  AXI_ADDR_W-1:0] m_ddr_araddr,
    input logic [             7:0] m_ddr_arlen,
    input logic [             2:0] m_ddr_arsize,
    input logic [             1:0] m_ddr_arburst,
    input logic [             3:0] m_ddr_arcache,
    input logic [             2:0] m_ddr_arprot,
    input logic                    m_ddr_arvalid,
    input logic                    m_ddr_arready,

    input logic                              take_blocks_valid,
    input mgz_tdi_block_t                    take_blocks_block,
    input logic                              take_write_valid,
    input mgz_tdi_write_job_t                take_write_job,
    input logic               [ STREAMS-1:0] blocks_take_entry,
    input logic                              turn_write_fail_valid,
    input logic                              write_blocks_done_valid,
    input logic               [STREAM_W-1:0] write_blocks_done_stream,
    input logic                              write_blocks_done_entry,
    input mgz_frame_err_e                    write_blocks_done_err,
    input logic                              blocks_fill_valid,
    input mgz_tdi_fill_job_t                 blocks_fill_job,
    input logic                              fill_blocks_ready,
    input logic                              blocks_fill_drop,
    input logic                              blocks_fill_drop_buffer,
    input logic                              fill_blocks_done_valid,
    input logic                              fill_blocks_done_buffer,
    input mgz_frame_err_e                    fill_blocks_done_err,
    input logic                              blocks_readout_start,
    input logic                              blocks_readout_buffer,
    input mgz_tdi_addr_job_t                 blocks_readout_job,
    input logic                              readout_blocks_done_valid,
    input logic                              readout_blocks_done_buffer,
    input logic                              fill_fecbuf_write,
    input logic                              fill_fecbuf_buffer,
    input logic                              readout_fecbuf_read,
    input logic                              readout_fecbuf_buffer
);

  localparam int unsigned TAKE_ANSWER_CYCLES = 64;
  localparam int unsigned TAKE_AGE_W = $clog2(TAKE_ANSWER_CYCLES + 1);
  localparam int unsigned OUTSTANDING_W = TDI_ROOM_W + 1;
  localparam int unsigned COPIES_W = $clog2(TDI_ENTRIES * STREAMS + 1);
  localparam int unsigned LONG_W = 40;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [7:0] BURST_LEN = 8'(TDI_BURST_BEATS - 1);
  localparam logic [2:0] BURST_SIZE = 3'($clog2(AXI_DATA_W / 8));
  localparam logic [3:0] BURST_CACHE = 4'b0011;
  localparam int unsigned BURST_ALIGN_W = $clog2(TDI_BURST_BYTES);
  localparam int unsigned BEAT_W = $clog2(TDI_BURST_BEATS);
  localparam int unsigned GEN_IDX_W = $clog2(TDI_GENERATORS);

  // write, write data and read address channels
  aw_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_ddr_awvalid && !m_ddr_awready |=> m_ddr_awvalid && $stable(
      {m_ddr_awid, m_ddr_awaddr, m_ddr_awlen, m_ddr_awsize, m_ddr_awburst, m_ddr_awcache, m_ddr_awprot}
  ));

  w_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_ddr_wvalid && !m_ddr_wready |=> m_ddr_wvalid && $stable(
      {m_ddr_wdata, m_ddr_wstrb, m_ddr_wlast}
  ));

  ar_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_ddr_arvalid && !m_ddr_arready |=> m_ddr_arvalid && $stable(
      {m_ddr_arid, m_ddr_araddr, m_ddr_arlen, m_ddr_arsize, m_ddr_arburst, m_ddr_arcache, m_ddr_arprot}
  ));

  aw_burst_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_ddr_awvalid |-> (m_ddr_awid == '0) && (m_ddr_awlen == BURST_LEN) && (m_ddr_awsize == BURST_SIZE)
        && (m_ddr_awburst == BURST_INCR) && (m_ddr_awcache == BURST_CACHE) && (m_ddr_awprot == '0)
        && (m_ddr_awaddr[BURST_ALIGN_W-1:0] == '0));

  ar_burst_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_ddr_arvalid |-> (m_ddr_arid == '0) && (m_ddr_arlen == BURST_LEN) && (m_ddr_arsize == BURST_SIZE)
        && (m_ddr_arburst == BURST_INCR) && (m_ddr_arcache == BURST_CACHE) && (m_ddr_arprot == '0)
        && (m_ddr_araddr[BURST_ALIGN_W-1:0] == '0));

  w_all_strobes :
  assert property (@(posedge clk) disable iff (!rst_n) m_ddr_wvalid |-> m_ddr_wstrb == '1);

  // last write beat of every burst, counted here
  logic [BEAT_W-1:0] w_beat_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_beat_q <= '0;
    end else if (m_ddr_wvalid && m_ddr_wready) begin
      w_beat_q <= m_ddr_wlast ? '0 : w_beat_q + 1'b1;
    end
  end

  w_last_on_fourth :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_ddr_wvalid |-> m_ddr_wlast == (w_beat_q == BEAT_W'(TDI_BURST_BEATS - 1)));

  // ports idle in reset; a flop whose reset starts low without an edge only
  // takes its reset value at the first clock edge, so that edge is skipped
  bit clk_seen;

  initial clk_seen = 1'b0;

  always @(posedge clk) clk_seen <= 1'b1;

  ports_idle_in_reset :
  assert property (@(posedge clk)
    clk_seen && !rst_n |-> !m_ddr_awvalid && !m_ddr_wvalid && !m_ddr_arvalid
      && !tdi_cellin_take_done && !tdi_cellin_offer_valid && !tdi_cellin_cell_valid
      && !tdi_regs_bank_take.valid && !tdi_regs_bank_release.valid && !tdi_regs_evt.block_valid
      && !tdi_regs_evt.err_valid);

  // takes: one at a time, on a free entry, answered within 64 cycles
  logic take_pending_q;
  logic [TAKE_AGE_W-1:0] take_age_q;
  mgz_tdi_take_t take_q;
  mgz_tdi_cfg_t take_cfg_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_pending_q <= 1'b0;
      take_age_q <= '0;
      take_q <= '0;
      take_cfg_q <= '0;
    end else if (cellin_tdi_take_valid) begin
      take_pending_q <= 1'b1;
      take_age_q <= TAKE_AGE_W'(1);
      take_q <= cellin_tdi_take;
      take_cfg_q <= regs_tdi_cfg[STREAM_IDX_W'(cellin_tdi_take.stream)];
    end else if (tdi_cellin_take_done) begin
      take_pending_q <= 1'b0;
    end else if (take_pending_q && (take_age_q != '1)) begin
      take_age_q <= take_age_q + 1'b1;
    end
  end

  take_on_free_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
    cellin_tdi_take_valid |-> !take_pending_q && (32'(cellin_tdi_take.stream) < STREAMS)
        && tdi_cellin_ti_free[STREAM_IDX_W'(cellin_tdi_take.stream)]);

  take_done_answers :
  assert property (@(posedge clk) disable iff (!rst_n) tdi_cellin_take_done |-> take_pending_q);

  take_done_in_time :
  assert property (@(posedge clk) disable iff (!rst_n)
    take_pending_q |-> (32'(take_age_q) <= TAKE_ANSWER_CYCLES)
        && ((32'(take_age_q) < TAKE_ANSWER_CYCLES) || tdi_cellin_take_done));

  take_record_with_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
    (take_blocks_valid == tdi_cellin_take_done)
        && (take_write_valid == (tdi_cellin_take_done && tdi_cellin_take_copy)));

  // the checks of a take, worked out here from the descriptor and settings
  function automatic logic [LONG_W-1:0] quotient(input logic [LONG_W-1:0] dividend,
                                                 input logic [LONG_W-1:0] divisor);
    logic [LONG_W-1:0] remainder;
    logic [LONG_W-1:0] result;
    remainder = '0;
    result = '0;
    for (int i = LONG_W - 1; i >= 0; i--) begin
      remainder = {remainder[LONG_W-2:0], dividend[i]};
      if (remainder >= divisor) begin
        remainder = remainder - divisor;
        result[i] = 1'b1;
      end
    end
    return result;
  endfunction

  function automatic logic [LONG_W-1:0] ceiling(input logic [LONG_W-1:0] dividend,
                                                input logic [LONG_W-1:0] divisor);
    return quotient(dividend + divisor - 1'b1, divisor);
  endfunction

  function automatic logic [TDI_ND_W-1:0] width_of(input logic [LONG_W-1:0] n_cells);
    logic [TDI_ND_W-1:0] width;
    width = TDI_ND_W'(TDI_ND_MAX);
    for (int i = TDI_ND_MAX - 1; i >= int'(TDI_ND_MIN); i--) begin
      if (n_cells <= (LONG_W'(1) << i)) width = TDI_ND_W'(i);
    end
    return width;
  endfunction

  // the working values are wider than the fields they fill
  /* verilator lint_off UNUSEDSIGNAL */
  mgz_tdi_cfg_t take_cfg;
  logic [LONG_W-1:0] take_n;
  logic [LONG_W-1:0] take_bits;
  logic take_bits_legal;
  logic [LONG_W-1:0] take_cells;
  logic [LONG_W-1:0] take_n_fec;
  logic [LONG_W-1:0] take_cols;
  logic [LONG_W-1:0] take_n_r;
  logic [LONG_W-1:0] take_n_c;
  logic [LONG_W-1:0] take_tile;
  logic [LONG_W-1:0] take_bands;
  logic [LONG_W-1:0] take_rows;
  logic [LONG_W-1:0] take_pitch;
  logic [TDI_ND_W-1:0] take_width;
  logic take_generator_loaded;
  logic [LONG_W-1:0] take_base;
  logic [LONG_W-1:0] take_error_frames;
  logic [LONG_W-1:0] take_final_beat;
  logic [LONG_W-1:0] take_beats;
  /* verilator lint_on UNUSEDSIGNAL */
  mgz_frame_err_e take_err;
  mgz_tdi_shape_t take_shape;

  always_comb begin
    take_cfg = take_cfg_q;
    take_n = take_q.frame.is_short ? LONG_W'(16200) : LONG_W'(64800);
    take_bits = LONG_W'(take_q.bits);
    case (take_bits)
      2, 3, 4, 5, 6, 8, 9, 10, 12: take_bits_legal = 1'b1;
      default: take_bits_legal = 1'b0;
    endcase
    take_cells = take_bits_legal ? quotient(take_n, take_bits) : '0;
    take_n_fec = LONG_W'(take_q.n_fec);
    take_cols = LONG_W'(take_cfg.cols);
    take_n_r = (take_cols != '0) ? quotient(take_cells, take_cols) : '0;
    take_n_c = take_cols * take_n_fec;
    take_tile = (take_n_c <= 512) ? LONG_W'(16) : (take_n_c <= 1024) ? LONG_W'(8) : LONG_W'(4);
    take_bands = ceiling(take_n_r, take_tile);
    take_rows = take_bands * take_tile;
    take_pitch = ceiling(take_tile * take_n_c, LONG_W'(TDI_BURST_CELLS));
    take_width = width_of(take_cells);
    take_generator_loaded = regs_tdi_gen_valid[GEN_IDX_W'(take_width-TDI_ND_W'(TDI_ND_MIN))];
    take_base = LONG_W'(take_cfg.region_base) * 2 +
        (take_blocks_block.entry ? LONG_W'(take_cfg.region_size) : '0);

    if (!take_q.code_valid) begin
      take_err = ERR_CODE_INVALID;
    end else if (!take_bits_legal) begin
      take_err = ERR_TABLE;
    end else if (LONG_W'(take_q.cell_count) != take_n_fec * take_cells) begin
      take_err = ERR_CELL_COUNT;
    end else if ((take_n_fec == '0) || (take_n_fec > LONG_W'(TDI_NFEC_MAX)) || (take_cols == '0) ||
                 (take_cols > LONG_W'(TDI_COLS_MAX)) || (take_n_r * take_cols != take_cells) ||
                 (take_n_c > LONG_W'(TDI_NC_MAX)) || !take_generator_loaded ||
                 (take_bands * take_pitch > LONG_W'(take_cfg.region_size))) begin
      take_err = ERR_TABLE;
    end else begin
      take_err = ERR_NONE;
    end
    take_error_frames = ((take_n_fec != '0) && (take_n_fec <= LONG_W'(TDI_NFEC_MAX))) ? take_n_fec : 1;
    take_beats = ceiling(take_n_fec * take_cells, LONG_W'(CELLS_PER_BEAT));
    take_final_beat =
        ceiling((take_n_r - (take_bands - 1) * take_tile) * take_n_c, LONG_W'(CELLS_PER_BEAT)) - 1;

    take_shape.n_cells = TDI_CELLS_W'(take_cells);
    take_shape.n_d = take_width;
    take_shape.n_fec = TDI_NFEC_W'(take_n_fec);
    take_shape.cols = take_cfg.cols;
    take_shape.n_r = TDI_CELLS_W'(take_n_r);
    take_shape.n_c = TDI_NC_W'(take_n_c);
    take_shape.tile = TDI_TILE_W'(take_tile);
    take_shape.rows = TDI_ROWS_W'(take_rows);
    take_shape.bands = TDI_BANDS_W'(take_bands);
    take_shape.pitch = TDI_PITCH_W'(take_pitch);
    take_shape.base = TDI_BURST_ADDR_W'(take_base);
  end

  take_record_stream :
  assert property (@(posedge clk) disable iff (!rst_n)
    take_blocks_valid |-> (take_blocks_block.stream == take_q.stream)
        && (take_blocks_block.frame == take_q.frame)
        && (take_blocks_block.entry == blocks_take_entry[STREAM_IDX_W'(take_q.stream)]));

  take_error :
  assert property (@(posedge clk) disable iff (!rst_n)
    take_blocks_valid |-> (take_blocks_block.err == take_err)
        && (tdi_cellin_take_copy == (take_err == ERR_NONE)));

  take_refused_frames :
  assert property (@(posedge clk) disable iff (!rst_n)
    take_blocks_valid && (take_err != ERR_NONE) |-> (take_blocks_block.shape.n_cells == '0)
        && (32'(take_blocks_block.shape.n_fec) == 32'(take_error_frames)));

  take_shape_place :
  assert property (@(posedge clk) disable iff (!rst_n)
    take_blocks_valid && (take_err == ERR_NONE) |-> (take_blocks_block.shape == take_shape)
        && (take_blocks_block.generator == regs_tdi_gen[GEN_IDX_W'(take_width-TDI_ND_W'(TDI_ND_MIN))]));

  take_write_job_block :
  assert property (@(posedge clk) disable iff (!rst_n)
    take_write_valid |-> (take_write_job.stream == take_blocks_block.stream)
        && (take_write_job.entry == take_blocks_block.entry)
        && (take_write_job.shape == take_blocks_block.shape)
        && (32'(take_write_job.final_beat) == 32'(take_final_beat)));

  // copies: beats only against reservations, room never overstated
  logic [OUTSTANDING_W-1:0] reserved_q;
  logic [COPIES_W-1:0] copies_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserved_q <= '0;
      copies_q   <= '0;
    end else begin
      reserved_q <= reserved_q + (cellin_tdi_copy_reserve ? OUTSTANDING_W'(cellin_tdi_copy_beats) : '0)
          - OUTSTANDING_W'(cellin_tdi_copy_valid);
      copies_q <= copies_q + COPIES_W'(take_write_valid)
          - COPIES_W'(cellin_tdi_copy_valid && cellin_tdi_copy_last);
    end
  end

  copy_reserve_within_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    cellin_tdi_copy_reserve |-> (cellin_tdi_copy_beats != '0)
        && (32'(cellin_tdi_copy_beats) <= TDI_RESERVE_MAX)
        && (32'(cellin_tdi_copy_beats) <= 32'(tdi_cellin_copy_room)));

  copy_beat_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
    cellin_tdi_copy_valid |-> (reserved_q != '0) && (copies_q != '0));

  copy_room_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
    32'(tdi_cellin_copy_room) + 32'(reserved_q) <= TDI_TURN_BEATS);

  // copies: whole exactly when the beats are the TI block's, in take order
  localparam int unsigned COPY_SLOTS = TDI_ENTRIES * STREAMS;
  localparam int unsigned COPY_SLOT_W = $clog2(COPY_SLOTS);
  localparam int unsigned COPY_BEATS_W = TDI_DESC_COUNT_W;

  logic [COPY_SLOTS-1:0][COPY_BEATS_W-1:0] copy_due_q;
  logic [COPY_SLOT_W-1:0] copy_push_q;
  logic [COPY_SLOT_W-1:0] copy_head_q;
  logic [COPY_BEATS_W-1:0] copy_beats_q;
  logic copy_failed_q;
  logic copy_end;
  logic copy_whole;

  assign copy_end   = cellin_tdi_copy_valid && cellin_tdi_copy_last;
  assign copy_whole = 32'(copy_beats_q) + 1 == 32'(copy_due_q[copy_head_q]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_due_q <= '0;
      copy_push_q <= '0;
      copy_head_q <= '0;
      copy_beats_q <= '0;
      copy_failed_q <= 1'b0;
    end else begin
      if (take_write_valid) begin
        copy_due_q[copy_push_q] <= COPY_BEATS_W'(take_beats);
        copy_push_q <= (32'(copy_push_q) == COPY_SLOTS - 1) ? '0 : copy_push_q + 1'b1;
      end
      if (copy_end) begin
        copy_head_q   <= (32'(copy_head_q) == COPY_SLOTS - 1) ? '0 : copy_head_q + 1'b1;
        copy_beats_q  <= '0;
        copy_failed_q <= 1'b0;
      end else if (cellin_tdi_copy_valid) begin
        copy_beats_q  <= copy_beats_q + 1'b1;
        copy_failed_q <= copy_failed_q || turn_write_fail_valid;
      end
    end
  end

  copy_error_fails :
  assert property (@(posedge clk) disable iff (!rst_n)
    cellin_tdi_copy_valid && cellin_tdi_copy_error |-> turn_write_fail_valid);

  copy_whole_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
    copy_end && !copy_failed_q && !turn_write_fail_valid |-> copy_whole);

  copy_short_fails :
  assert property (@(posedge clk) disable iff (!rst_n)
    copy_end && !copy_whole |-> copy_failed_q || turn_write_fail_valid);

  // FEC buffers: a fill writes only its own buffer while its job runs, and
  // never one whose read-out window is open
  logic [TDI_FEC_BUFFERS-1:0] fill_open_q;
  logic [TDI_FEC_BUFFERS-1:0] window_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_open_q <= '0;
      window_q <= '0;
    end else begin
      if (fill_blocks_done_valid) fill_open_q[fill_blocks_done_buffer] <= 1'b0;
      if (blocks_fill_drop) fill_open_q[blocks_fill_drop_buffer] <= 1'b0;
      if (blocks_fill_valid && fill_blocks_ready) fill_open_q[blocks_fill_job.buffer] <= 1'b1;
      if (readout_blocks_done_valid) window_q[readout_blocks_done_buffer] <= 1'b0;
      if (blocks_readout_start) window_q[blocks_readout_buffer] <= 1'b1;
    end
  end

  fecbuf_write_filling :
  assert property (@(posedge clk) disable iff (!rst_n)
    fill_fecbuf_write |-> fill_open_q[fill_fecbuf_buffer]);

  fecbuf_write_not_read_out :
  assert property (@(posedge clk) disable iff (!rst_n)
    fill_fecbuf_write |-> !window_q[fill_fecbuf_buffer]
        && !(blocks_readout_start && (blocks_readout_buffer == fill_fecbuf_buffer)));

  fecbuf_read_in_window :
  assert property (@(posedge clk) disable iff (!rst_n)
    readout_fecbuf_read |-> window_q[readout_fecbuf_buffer]);

  fecbuf_one_port_a_buffer :
  assert property (@(posedge clk) disable iff (!rst_n)
    fill_fecbuf_write && readout_fecbuf_read |-> fill_fecbuf_buffer != readout_fecbuf_buffer);

  // cells: held until taken, the last on the N_cells-th cell of each
  // admitted FEC block, in admission order
  localparam int unsigned QUEUED = TDI_FEC_BUFFERS;

  logic [QUEUED-1:0][TDI_CELLS_W-1:0] cells_queue_q;
  logic [QUEUED-1:0] cells_buffer_q;
  logic [$clog2(QUEUED+1)-1:0] cells_count_q;
  logic [TDI_CELLS_W-1:0] cell_index_q;
  logic [TDI_FEC_BUFFERS-1:0] cells_left_q;
  logic cell_fire;
  logic cell_end;
  logic cell_last_due;
  logic [QUEUED-1:0][TDI_CELLS_W-1:0] cells_queue_next;
  logic [QUEUED-1:0] cells_buffer_next;
  logic [$clog2(QUEUED+1)-1:0] cells_count_next;

  assign cell_fire = tdi_cellin_cell_valid && cellin_tdi_cell_ready;
  assign cell_end = cell_fire && tdi_cellin_cell_last;
  assign cell_last_due = 32'(cell_index_q) + 1 == 32'(cells_queue_q[0]);

  always_comb begin
    cells_queue_next  = cells_queue_q;
    cells_buffer_next = cells_buffer_q;
    cells_count_next  = cells_count_q;
    if (cell_end && (cells_count_q != '0)) begin
      for (int i = 0; i + 1 < QUEUED; i++) begin
        cells_queue_next[i]  = cells_queue_q[i+1];
        cells_buffer_next[i] = cells_buffer_q[i+1];
      end
      cells_count_next = cells_count_q - 1'b1;
    end
    if (blocks_readout_start && (32'(cells_count_next) < QUEUED)) begin
      cells_queue_next[cells_count_next[0]] = blocks_readout_job.n_cells;
      cells_buffer_next[cells_count_next[0]] = blocks_readout_buffer;
      cells_count_next = cells_count_next + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cells_queue_q  <= '0;
      cells_buffer_q <= '0;
      cells_count_q  <= '0;
      cell_index_q   <= '0;
      cells_left_q   <= '0;
    end else begin
      cells_queue_q  <= cells_queue_next;
      cells_buffer_q <= cells_buffer_next;
      cells_count_q  <= cells_count_next;
      if (cell_end) cell_index_q <= '0;
      else if (cell_fire) cell_index_q <= cell_index_q + 1'b1;
      if (readout_blocks_done_valid) cells_left_q[readout_blocks_done_buffer] <= 1'b0;
      if (cell_end) cells_left_q[cells_buffer_q[0]] <= 1'b1;
      if (blocks_readout_start) cells_left_q[blocks_readout_buffer] <= 1'b0;
    end
  end

  cell_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    tdi_cellin_cell_valid && !cellin_tdi_cell_ready |=> tdi_cellin_cell_valid && $stable(
      {tdi_cellin_cell, tdi_cellin_cell_last}
  ));

  cell_admitted :
  assert property (@(posedge clk) disable iff (!rst_n)
    tdi_cellin_cell_valid |-> (cells_count_q != '0) && window_q[cells_buffer_q[0]]);

  cell_last_on_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    tdi_cellin_cell_valid |-> tdi_cellin_cell_last == cell_last_due);

  cell_one_a_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
    cell_fire && !tdi_cellin_cell_last ##1 cellin_tdi_cell_ready |-> tdi_cellin_cell_valid);

  readout_done_after_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    readout_blocks_done_valid |-> cells_left_q[readout_blocks_done_buffer]
        || (cell_end && (cells_buffer_q[0] == readout_blocks_done_buffer)));

  readout_start_queued :
  assert property (@(posedge clk) disable iff (!rst_n)
    blocks_readout_start |-> (32'(cells_count_q) < QUEUED) || cell_end);

  // the read-out runs one FEC block at a time, so the lane admits the next
  // one no earlier than the cycle in which the last cell before it is taken
  admit_after_last_cell :
  assert property (@(posedge clk) disable iff (!rst_n)
    cellin_tdi_offer_done && (cellin_tdi_offer_outcome == TDI_ADMIT)
        |-> ((cells_count_q == '0) && !blocks_readout_start)
        || ((32'(cells_count_q) == 1) && cell_end));

  readout_start_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
    blocks_readout_start |-> (cells_count_q == '0));

  // control: entries, buffers, order and shifts
  mgz_tdi_order_chk #(
      .STREAMS(STREAMS)
  ) u_order (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .take_blocks_valid         (take_blocks_valid),
      .take_blocks_block         (take_blocks_block),
      .blocks_take_entry         (blocks_take_entry),
      .tdi_cellin_ti_free        (tdi_cellin_ti_free),
      .write_blocks_done_valid   (write_blocks_done_valid),
      .write_blocks_done_stream  (write_blocks_done_stream),
      .write_blocks_done_entry   (write_blocks_done_entry),
      .write_blocks_done_err     (write_blocks_done_err),
      .pool_tdi_stream_room      (pool_tdi_stream_room),
      .blocks_fill_valid         (blocks_fill_valid),
      .blocks_fill_job           (blocks_fill_job),
      .fill_blocks_ready         (fill_blocks_ready),
      .blocks_fill_drop          (blocks_fill_drop),
      .blocks_fill_drop_buffer   (blocks_fill_drop_buffer),
      .fill_blocks_done_valid    (fill_blocks_done_valid),
      .fill_blocks_done_buffer   (fill_blocks_done_buffer),
      .fill_blocks_done_err      (fill_blocks_done_err),
      .tdi_cellin_offer_valid    (tdi_cellin_offer_valid),
      .tdi_cellin_offer          (tdi_cellin_offer),
      .cellin_tdi_offer_take     (cellin_tdi_offer_take),
      .cellin_tdi_offer_done     (cellin_tdi_offer_done),
      .cellin_tdi_offer_outcome  (cellin_tdi_offer_outcome),
      .blocks_readout_start      (blocks_readout_start),
      .blocks_readout_buffer     (blocks_readout_buffer),
      .blocks_readout_job        (blocks_readout_job),
      .readout_blocks_done_valid (readout_blocks_done_valid),
      .readout_blocks_done_buffer(readout_blocks_done_buffer),
      .tdi_regs_bank_take        (tdi_regs_bank_take),
      .tdi_regs_bank_release     (tdi_regs_bank_release),
      .tdi_regs_evt              (tdi_regs_evt)
  );

endmodule
/* verilator lint_on SYNCASYNCNET */

bind mgz_tdi mgz_tdi_chk #(
    .STREAMS(STREAMS)
) u_mgz_tdi_chk (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .regs_tdi_cfg              (regs_tdi_cfg),
    .regs_tdi_gen              (regs_tdi_gen),
    .regs_tdi_gen_valid        (regs_tdi_gen_valid),
    .cellin_tdi_take_valid     (cellin_tdi_take_valid),
    .cellin_tdi_take           (cellin_tdi_take),
    .tdi_cellin_ti_free        (tdi_cellin_ti_free),
    .tdi_cellin_take_done      (tdi_cellin_take_done),
    .tdi_cellin_take_copy      (tdi_cellin_take_copy),
    .tdi_cellin_copy_room      (tdi_cellin_copy_room),
    .cellin_tdi_copy_reserve   (cellin_tdi_copy_reserve),
    .cellin_tdi_copy_beats     (cellin_tdi_copy_beats),
    .cellin_tdi_copy_valid     (cellin_tdi_copy_valid),
    .cellin_tdi_copy_error     (cellin_tdi_copy_error),
    .cellin_tdi_copy_last      (cellin_tdi_copy_last),
    .pool_tdi_stream_room      (pool_tdi_stream_room),
    .tdi_cellin_offer_valid    (tdi_cellin_offer_valid),
    .tdi_cellin_offer          (tdi_cellin_offer),
    .cellin_tdi_offer_take     (cellin_tdi_offer_take),
    .cellin_tdi_offer_done     (cellin_tdi_offer_done),
    .cellin_tdi_offer_outcome  (cellin_tdi_offer_outcome),
    .tdi_cellin_cell_valid     (tdi_cellin_cell_valid),
    .tdi_cellin_cell           (tdi_cellin_cell),
    .tdi_cellin_cell_last      (tdi_cellin_cell_last),
    .cellin_tdi_cell_ready     (cellin_tdi_cell_ready),
    .tdi_regs_bank_take        (tdi_regs_bank_take),
    .tdi_regs_bank_release     (tdi_regs_bank_release),
    .tdi_regs_evt              (tdi_regs_evt),
    .m_ddr_awid                (m_ddr_awid),
    .m_ddr_awaddr              (m_ddr_awaddr),
    .m_ddr_awlen               (m_ddr_awlen),
    .m_ddr_awsize              (m_ddr_awsize),
    .m_ddr_awburst             (m_ddr_awburst),
    .m_ddr_awcache             (m_ddr_awcache),
    .m_ddr_awprot              (m_ddr_awprot),
    .m_ddr_awvalid             (m_ddr_awvalid),
    .m_ddr_awready             (m_ddr_awready),
    .m_ddr_wdata               (m_ddr_wdata),
    .m_ddr_wstrb               (m_ddr_wstrb),
    .m_ddr_wlast               (m_ddr_wlast),
    .m_ddr_wvalid              (m_ddr_wvalid),
    .m_ddr_wready              (m_ddr_wready),
    .m_ddr_arid                (m_ddr_arid),
    .m_ddr_araddr              (m_ddr_araddr),
    .m_ddr_arlen               (m_ddr_arlen),
    .m_ddr_arsize              (m_ddr_arsize),
    .m_ddr_arburst             (m_ddr_arburst),
    .m_ddr_arcache             (m_ddr_arcache),
    .m_ddr_arprot              (m_ddr_arprot),
    .m_ddr_arvalid             (m_ddr_arvalid),
    .m_ddr_arready             (m_ddr_arready),
    .take_blocks_valid         (take_blocks_valid),
    .take_blocks_block         (take_blocks_block),
    .take_write_valid          (take_write_valid),
    .take_write_job            (take_write_job),
    .blocks_take_entry         (blocks_take_entry),
    .turn_write_fail_valid     (turn_write_fail_valid),
    .write_blocks_done_valid   (write_blocks_done_valid),
    .write_blocks_done_stream  (write_blocks_done_stream),
    .write_blocks_done_entry   (write_blocks_done_entry),
    .write_blocks_done_err     (write_blocks_done_err),
    .blocks_fill_valid         (blocks_fill_valid),
    .blocks_fill_job           (blocks_fill_job),
    .fill_blocks_ready         (fill_blocks_ready),
    .blocks_fill_drop          (blocks_fill_drop),
    .blocks_fill_drop_buffer   (blocks_fill_drop_buffer),
    .fill_blocks_done_valid    (fill_blocks_done_valid),
    .fill_blocks_done_buffer   (fill_blocks_done_buffer),
    .fill_blocks_done_err      (fill_blocks_done_err),
    .blocks_readout_start      (blocks_readout_start),
    .blocks_readout_buffer     (blocks_readout_buffer),
    .blocks_readout_job        (blocks_readout_job),
    .readout_blocks_done_valid (readout_blocks_done_valid),
    .readout_blocks_done_buffer(readout_blocks_done_buffer),
    .fill_fecbuf_write         (fill_fecbuf_write),
    .fill_fecbuf_buffer        (fill_fecbuf_buffer),
    .readout_fecbuf_read       (readout_fecbuf_read),
    .readout_fecbuf_buffer     (readout_fecbuf_buffer)
);
