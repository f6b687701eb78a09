module mgz_tdi_take
  import mgz_pkg::*;
  import mgz_tdi_pkg::*;
#(
    parameter int unsigned STREAMS = 8
) (
    input logic clk,
    input logic rst_n,

    input mgz_tdi_cfg_t [       STREAMS-1:0] regs_tdi_cfg,
    input mgz_tdi_gen_t [TDI_GENERATORS-1:0] regs_tdi_gen,
    input logic         [TDI_GENERATORS-1:0] regs_tdi_gen_valid,

    input  logic                        cellin_tdi_take_valid,
    input  mgz_tdi_take_t               cellin_tdi_take,
    input  logic          [STREAMS-1:0] blocks_take_entry,
    output logic                        tdi_cellin_take_done,
    output logic                        tdi_cellin_take_copy,

    output logic               take_blocks_valid,
    output mgz_tdi_block_t     take_blocks_block,
    output logic               take_write_valid,
    output mgz_tdi_write_job_t take_write_job
);

  localparam int unsigned SELECT_W = (STREAMS > 1) ? $clog2(STREAMS) : 1;
  localparam int unsigned COUNT_W = TDI_NFEC_W + TDI_CELLS_W;
  localparam int unsigned WIDE_NC_W = TDI_DESC_NFEC_W + TDI_COLS_W;
  localparam int unsigned STEP_W = $clog2(TDI_CELLS_W + 1);
  localparam int unsigned TILE_SHIFT_W = 3;
  localparam int unsigned SIZE_W = TDI_BANDS_W + TDI_PITCH_W;
  localparam int unsigned BAND_CELLS_W = $clog2(TDI_BAND_CELLS_MAX + 1);

  typedef enum logic [3:0] {
    TAKE_IDLE,
    TAKE_CELLS,
    TAKE_COUNT,
    TAKE_DIVIDE,
    TAKE_SHAPE,
    TAKE_SIZE,
    TAKE_CHECK,
    TAKE_ANSWER
  } take_state_e;

  take_state_e state_q;
  mgz_tdi_take_t take_q;
  mgz_tdi_cfg_t cfg_q;
  logic entry_q;
  logic [TDI_BURST_ADDR_W-1:0] base_first_q;
  logic [TDI_BURST_ADDR_W-1:0] base_offset_q;

  logic bits_legal;
  logic [TDI_CELLS_W-1:0] table_cells;
  logic bits_legal_q;
  logic [TDI_CELLS_W-1:0] n_cells_q;
  logic [COUNT_W-1:0] count_q;
  logic [TDI_CELLS_W-1:0] multiplier_q;
  logic n_fec_large_q;
  logic [WIDE_NC_W-1:0] n_c_q;
  logic [TDI_ND_W-1:0] n_d_q;
  logic [TDI_ND_W-1:0] n_d;

  logic [STEP_W-1:0] step_q;
  logic [TDI_COLS_W-1:0] remainder_q;
  logic [TDI_CELLS_W-1:0] quotient_q;
  logic [TDI_COLS_W:0] trial;

  logic [TDI_TILE_W-1:0] tile_q;
  logic [TILE_SHIFT_W-1:0] tile_shift_q;
  logic [TDI_BANDS_W-1:0] bands_q;
  logic [TDI_PITCH_W-1:0] pitch_q;
  logic [TDI_TILE_W-1:0] rows_last_q;
  logic [TDI_ROWS_W-1:0] rows_q;
  logic [BAND_CELLS_W-1:0] cells_last_q;
  logic [TDI_BAND_BEAT_W-1:0] final_beat_q;
  logic [SIZE_W-1:0] size_q;
  logic [TDI_BURST_ADDR_W-1:0] base_q;
  logic generator_loaded_q;
  mgz_tdi_gen_t generator_q;
  logic gen_loaded;
  mgz_tdi_gen_t gen_words;

  logic refuse_code_q;
  logic refuse_bits_q;
  logic refuse_count_q;
  logic refuse_table_q;
  logic [TDI_NFEC_W-1:0] frames_q;
  mgz_frame_err_e err;
  mgz_tdi_shape_t shape;

  // sequence
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= TAKE_IDLE;
      step_q  <= '0;
    end else begin
      case (state_q)
        TAKE_IDLE: begin
          if (cellin_tdi_take_valid) begin
            state_q <= TAKE_CELLS;
          end
        end
        TAKE_CELLS: state_q <= TAKE_COUNT;
        TAKE_COUNT: begin
          step_q  <= STEP_W'(TDI_CELLS_W);
          state_q <= TAKE_DIVIDE;
        end
        TAKE_DIVIDE: begin
          step_q <= step_q - STEP_W'(1);
          if (step_q == STEP_W'(1)) begin
            state_q <= TAKE_SHAPE;
          end
        end
        TAKE_SHAPE: state_q <= TAKE_SIZE;
        TAKE_SIZE:  state_q <= TAKE_CHECK;
        TAKE_CHECK: state_q <= TAKE_ANSWER;
        default:    state_q <= TAKE_IDLE;
      endcase
    end
  end

  // descriptor and the stream's settings, held for the whole take
  always_ff @(posedge clk) begin
    if ((state_q == TAKE_IDLE) && cellin_tdi_take_valid) begin
      take_q  <= cellin_tdi_take;
      cfg_q   <= regs_tdi_cfg[cellin_tdi_take.stream[SELECT_W-1:0]];
      entry_q <= blocks_take_entry[cellin_tdi_take.stream[SELECT_W-1:0]];
    end
  end

  // N_cells = N / BITS
  always_comb begin
    bits_legal  = 1'b1;
    table_cells = '0;
    case (take_q.bits)
      BPC_W'(2):  table_cells = take_q.frame.is_short ? TDI_CELLS_W'(8100) : TDI_CELLS_W'(32400);
      BPC_W'(3):  table_cells = take_q.frame.is_short ? TDI_CELLS_W'(5400) : TDI_CELLS_W'(21600);
      BPC_W'(4):  table_cells = take_q.frame.is_short ? TDI_CELLS_W'(4050) : TDI_CELLS_W'(16200);
      BPC_W'(5):  table_cells = take_q.frame.is_short ? TDI_CELLS_W'(3240) : TDI_CELLS_W'(12960);
      BPC_W'(6):  table_cells = take_q.frame.is_short ? TDI_CELLS_W'(2700) : TDI_CELLS_W'(10800);
      BPC_W'(8):  table_cells = take_q.frame.is_short ? TDI_CELLS_W'(2025) : TDI_CELLS_W'(8100);
      BPC_W'(9):  table_cells = take_q.frame.is_short ? TDI_CELLS_W'(1800) : TDI_CELLS_W'(7200);
      BPC_W'(10): table_cells = take_q.frame.is_short ? TDI_CELLS_W'(1620) : TDI_CELLS_W'(6480);
      BPC_W'(12): table_cells = take_q.frame.is_short ? TDI_CELLS_W'(1350) : TDI_CELLS_W'(5400);
      default:    bits_legal = 1'b0;
    endcase
  end

  // N_d: 2^(N_d - 1) < N_cells <= 2^N_d
  always_comb begin
    logic [TDI_CELLS_W-1:0] highest;
    highest = n_cells_q - TDI_CELLS_W'(1);
    n_d = '0;
    for (int unsigned bit_index = 0; bit_index < TDI_CELLS_W; bit_index++) begin
      if (highest[bit_index]) begin
        n_d = TDI_ND_W'(bit_index + 1);
      end
    end
  end

  // N_r = N_cells / COLS and N_FEC x N_cells, one bit a cycle
  assign trial = {remainder_q, quotient_q[TDI_CELLS_W-1]};

  always_ff @(posedge clk) begin
    if (state_q == TAKE_CELLS) begin
      base_first_q  <= TDI_BURST_ADDR_W'({cfg_q.region_base, 1'b0});
      base_offset_q <= entry_q ? TDI_BURST_ADDR_W'(cfg_q.region_size) : '0;
      bits_legal_q <= bits_legal;
      n_cells_q    <= table_cells;
    end
    if (state_q == TAKE_COUNT) begin
      count_q       <= '0;
      multiplier_q  <= TDI_CELLS_W'(take_q.n_fec[TDI_NFEC_W-1:0]);
      n_fec_large_q <= (take_q.n_fec > TDI_DESC_NFEC_W'(TDI_NFEC_MAX));
      n_c_q         <= WIDE_NC_W'(take_q.n_fec * cfg_q.cols);
      n_d_q         <= n_d;
      remainder_q   <= '0;
      quotient_q    <= n_cells_q;
    end
    if (state_q == TAKE_DIVIDE) begin
      count_q <= {count_q[COUNT_W-2:0], 1'b0}
          + (multiplier_q[TDI_CELLS_W-1] ? COUNT_W'(n_cells_q) : '0);
      multiplier_q <= {multiplier_q[TDI_CELLS_W-2:0], 1'b0};
      if (trial >= {1'b0, cfg_q.cols}) begin
        remainder_q <= TDI_COLS_W'(trial - {1'b0, cfg_q.cols});
        quotient_q  <= {quotient_q[TDI_CELLS_W-2:0], 1'b1};
      end else begin
        remainder_q <= TDI_COLS_W'(trial);
        quotient_q  <= {quotient_q[TDI_CELLS_W-2:0], 1'b0};
      end
    end
  end

  // tile height, bands, band pitch in bursts and rows of the last band
  always_ff @(posedge clk) begin
    if (state_q == TAKE_SHAPE) begin
      if (n_c_q <= WIDE_NC_W'(512)) begin
        tile_q       <= TDI_TILE_W'(16);
        tile_shift_q <= TILE_SHIFT_W'(4);
        bands_q      <= TDI_BANDS_W'((quotient_q + TDI_CELLS_W'(15)) >> 4);
        pitch_q      <= TDI_PITCH_W'(n_c_q);
        rows_last_q  <= TDI_TILE_W'(4'(quotient_q[3:0] - 4'd1)) + TDI_TILE_W'(1);
      end else if (n_c_q <= WIDE_NC_W'(1024)) begin
        tile_q       <= TDI_TILE_W'(8);
        tile_shift_q <= TILE_SHIFT_W'(3);
        bands_q      <= TDI_BANDS_W'((quotient_q + TDI_CELLS_W'(7)) >> 3);
        pitch_q      <= TDI_PITCH_W'((n_c_q + WIDE_NC_W'(1)) >> 1);
        rows_last_q  <= TDI_TILE_W'(3'(quotient_q[2:0] - 3'd1)) + TDI_TILE_W'(1);
      end else begin
        tile_q       <= TDI_TILE_W'(4);
        tile_shift_q <= TILE_SHIFT_W'(2);
        bands_q      <= TDI_BANDS_W'((quotient_q + TDI_CELLS_W'(3)) >> 2);
        pitch_q      <= TDI_PITCH_W'((n_c_q + WIDE_NC_W'(3)) >> 2);
        rows_last_q  <= TDI_TILE_W'(2'(quotient_q[1:0] - 2'd1)) + TDI_TILE_W'(1);
      end
    end
    if (state_q == TAKE_SIZE) begin
      rows_q <= TDI_ROWS_W'(bands_q) << tile_shift_q;
      size_q <= SIZE_W'(bands_q * pitch_q);
      cells_last_q <= BAND_CELLS_W'(rows_last_q) * BAND_CELLS_W'(n_c_q[TDI_NC_W-1:0]);
      base_q <= base_first_q + base_offset_q;
      generator_loaded_q <= gen_loaded;
      generator_q <= gen_words;
    end
  end

  // generator of N_d
  always_comb begin
    gen_loaded = 1'b0;
    gen_words  = '0;
    for (int unsigned g = 0; g < TDI_GENERATORS; g++) begin
      if (n_d_q == TDI_ND_W'(TDI_ND_MIN + g)) begin
        gen_loaded = regs_tdi_gen_valid[g];
        gen_words  = regs_tdi_gen[g];
      end
    end
  end

  // last band's final copy beat, ceil(cells / 4) - 1
  always_ff @(posedge clk) begin
    if (state_q == TAKE_CHECK) begin
      final_beat_q <= TDI_BAND_BEAT_W'((cells_last_q - 1'b1) >> 2);
    end
  end

  // checks; the padded block must fit half the region, which is the region
  // size in 64-byte units. Above 1,023 FEC blocks the count cannot match,
  // because 1,024 of the smallest take more cells than the count can hold.
  always_ff @(posedge clk) begin
    if (state_q == TAKE_CHECK) begin
      refuse_code_q <= !take_q.code_valid;
      refuse_bits_q <= !bits_legal_q;
      refuse_count_q <= n_fec_large_q || (count_q != COUNT_W'(take_q.cell_count));
      refuse_table_q <= (take_q.n_fec == '0) || (take_q.n_fec > TDI_DESC_NFEC_W'(TDI_NFEC_MAX))
          || (cfg_q.cols == '0) || (cfg_q.cols > TDI_COLS_W'(TDI_COLS_MAX)) || (remainder_q != '0)
          || (n_c_q > WIDE_NC_W'(TDI_NC_MAX))
          || !generator_loaded_q || (TDI_REGION_W'(size_q) > cfg_q.region_size);
      frames_q <= ((take_q.n_fec == '0) || (take_q.n_fec > TDI_DESC_NFEC_W'(TDI_NFEC_MAX)))
          ? TDI_NFEC_W'(1) : TDI_NFEC_W'(take_q.n_fec);
    end
  end

  // answer, refusals in the specification's order
  always_comb begin
    if (refuse_code_q) begin
      err = ERR_CODE_INVALID;
    end else if (refuse_bits_q) begin
      err = ERR_TABLE;
    end else if (refuse_count_q) begin
      err = ERR_CELL_COUNT;
    end else if (refuse_table_q) begin
      err = ERR_TABLE;
    end else begin
      err = ERR_NONE;
    end
  end

  always_comb begin
    shape = '0;
    shape.n_fec = frames_q;
    if (err == ERR_NONE) begin
      shape.n_cells = n_cells_q;
      shape.n_d = n_d_q;
      shape.cols = cfg_q.cols;
      shape.n_r = quotient_q;
      shape.n_c = TDI_NC_W'(n_c_q);
      shape.tile = tile_q;
      shape.rows = rows_q;
      shape.bands = bands_q;
      shape.pitch = pitch_q;
      shape.base = base_q;
    end
  end

  assign tdi_cellin_take_done = (state_q == TAKE_ANSWER);
  assign tdi_cellin_take_copy = (state_q == TAKE_ANSWER) && (err == ERR_NONE);

  assign take_blocks_valid = (state_q == TAKE_ANSWER);
  assign take_blocks_block = '{
          stream: take_q.stream,
          entry: entry_q,
          err: err,
          shape: shape,
          generator: generator_q,
          frame: take_q.frame
      };

  assign take_write_valid = tdi_cellin_take_copy;
  assign take_write_job = '{
          stream: take_q.stream,
          entry: entry_q,
          shape: shape,
          final_beat: final_beat_q
      };

endmodule
