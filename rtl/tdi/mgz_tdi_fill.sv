module mgz_tdi_fill
  import mgz_pkg::*;
  import mgz_tdi_pkg::*;
#(
    // the unit's modules share one parameter list
    // verilator lint_off UNUSEDPARAM
    parameter int unsigned STREAMS = 8
    // verilator lint_on UNUSEDPARAM
) (
    input logic clk,
    input logic rst_n,

    // jobs; the stream and the block size are the records' business
    input  logic              blocks_fill_valid,
    // verilator lint_off UNUSEDSIGNAL
    input  mgz_tdi_fill_job_t blocks_fill_job,
    // verilator lint_on UNUSEDSIGNAL
    output logic              fill_blocks_ready,
    input  logic              blocks_fill_drop,
    input  logic              blocks_fill_drop_buffer,

    output logic           fill_blocks_done_valid,
    output logic           fill_blocks_done_buffer,
    output mgz_frame_err_e fill_blocks_done_err,

    // LPDDR reads, arid 0
    output logic [  AXI_ID_W-1:0] m_ddr_arid,
    output logic [AXI_ADDR_W-1:0] m_ddr_araddr,
    output logic [           7:0] m_ddr_arlen,
    output logic [           2:0] m_ddr_arsize,
    output logic [           1:0] m_ddr_arburst,
    output logic [           3:0] m_ddr_arcache,
    output logic [           2:0] m_ddr_arprot,
    output logic                  m_ddr_arvalid,
    input  logic                  m_ddr_arready,
    // one id only, returned in order
    // verilator lint_off UNUSEDSIGNAL
    input  logic [  AXI_ID_W-1:0] m_ddr_rid,
    // verilator lint_on UNUSEDSIGNAL
    input  logic [AXI_DATA_W-1:0] m_ddr_rdata,
    input  logic [           1:0] m_ddr_rresp,
    input  logic                  m_ddr_rlast,
    input  logic                  m_ddr_rvalid,
    output logic                  m_ddr_rready,

    // FEC buffer writes
    output logic                      fill_fecbuf_write,
    output logic                      fill_fecbuf_buffer,
    output logic [TDI_FEC_WORD_W-1:0] fill_fecbuf_word,
    output logic [    AXI_DATA_W-1:0] fill_fecbuf_data
);

  // reads in flight, in bursts; at one beat a cycle they cover a read latency
  // of about 120 cycles
  localparam int unsigned READS = 32;
  localparam int unsigned READS_W = $clog2(READS + 1);

  // fills accepted and not yet drained; dropped ones may wait for their beats
  localparam int unsigned RECORDS = 4;
  localparam int unsigned RECORD_W = $clog2(RECORDS);

  // a band's range of one FEC block, in cells and in beats
  localparam int unsigned COLS_LIMIT = 2 ** TDI_COLS_W - 1;
  localparam int unsigned OFFSET_W = $clog2(TDI_BAND_CELLS_MAX) + 1;
  localparam int unsigned WIDTH_CELLS_W = $clog2(COLS_LIMIT * TDI_TILE_MAX + 1);
  localparam int unsigned BAND_BURSTS_W = $clog2(COLS_LIMIT * TDI_TILE_MAX / TDI_BURST_CELLS + 2);
  localparam int unsigned BEAT_W = BAND_BURSTS_W + 2;
  localparam int unsigned LEAD_W = 2;
  localparam int unsigned TILE_WORDS_W = 3;
  localparam int unsigned COLUMN_W = $clog2(TDI_NC_MAX);
  localparam int unsigned TILE_SHIFT_W = 3;

  // last_beat and last_burst count from 0 inside a band's widened range
  typedef struct packed {
    logic [TDI_FEC_WORD_W-1:0] stride;
    logic [TILE_WORDS_W-1:0] tile_words;
    logic [LEAD_W-1:0] lead;
    logic [BEAT_W-1:0] keep_end;
    logic [BEAT_W-1:0] last_beat;
    logic [BAND_BURSTS_W-1:0] last_burst;
    logic [TDI_BANDS_W-1:0] bands;
    logic [TDI_PITCH_W-1:0] pitch;
    logic [TDI_BURST_ADDR_W-1:0] first_burst;
  } plan_t;

  // job set-up
  typedef enum logic [2:0] {
    SETUP_IDLE,
    SETUP_COLUMN,
    SETUP_CELL,
    SETUP_RANGE,
    SETUP_PLAN
  } setup_state_e;

  setup_state_e setup_state_q;
  // the stream is not needed past the take
  // verilator lint_off UNUSEDSIGNAL
  mgz_tdi_fill_job_t job_q;
  // verilator lint_on UNUSEDSIGNAL
  logic setup_dropped_q;
  logic setup_drop;
  logic [TILE_SHIFT_W-1:0] tile_shift_q;
  logic [COLUMN_W-1:0] first_column_q;
  logic [OFFSET_W-1:0] first_cell_q;
  logic [WIDTH_CELLS_W-1:0] width_cells_q;
  logic [OFFSET_W-5:0] last_band_burst_q;
  // only the burst of the last cell is kept
  // verilator lint_off UNUSEDSIGNAL
  logic [OFFSET_W-1:0] last_cell;
  // verilator lint_on UNUSEDSIGNAL
  plan_t setup_plan;

  // records, allocated at the tail, issued from issue and drained at the head
  plan_t record_plan_q[RECORDS];
  logic [RECORDS-1:0] record_buffer_q;
  logic [RECORDS-1:0] record_issued_q;
  logic [RECORDS-1:0] record_dropped_q;
  logic [RECORDS-1:0] record_failed_q;
  logic [RECORDS-1:0] record_empty_q;
  logic [READS_W-1:0] record_pending_q[RECORDS];
  logic [RECORD_W:0] tail_q;
  logic [RECORD_W:0] issue_q;
  logic [RECORD_W:0] head_q;
  logic [RECORD_W-1:0] issue_slot;
  logic [RECORD_W-1:0] head_slot;
  logic [RECORD_W:0] head_step;
  logic records_full;
  logic job_take;
  logic record_write;

  // read issue
  logic issue_active_q;
  logic issue_any_q;
  logic arvalid_q;
  logic [TDI_BURST_ADDR_W-1:0] ar_burst_q;
  logic [TDI_BURST_ADDR_W-1:0] band_burst_q;
  logic [BAND_BURSTS_W-1:0] issue_burst_q;
  logic [TDI_BANDS_W-1:0] issue_band_q;
  logic [BAND_BURSTS_W-1:0] issue_last_burst_q;
  logic [TDI_BANDS_W-1:0] issue_bands_q;
  logic [TDI_PITCH_W-1:0] issue_pitch_q;
  logic [READS_W-1:0] reads_q;
  logic [READS_W-1:0] reads_next;
  logic ar_accept;
  logic issue_stop;
  logic issue_band_end;
  logic issue_last;
  logic issue_start;
  logic issue_end;

  // read data
  logic rready_q;
  logic beat_valid_q;
  logic [AXI_DATA_W-1:0] beat_data_q;
  logic beat_error_q;
  logic beat_last_q;
  logic [BEAT_W-1:0] beat_index_q;
  logic [1:0] tile_row_q;
  logic [TDI_FEC_WORD_W-1:0] word_q;
  logic [TDI_FEC_WORD_W-1:0] column_word_q;
  logic [TDI_FEC_WORD_W-1:0] band_word_q;
  // the issue fields of the head are not read here
  // verilator lint_off UNUSEDSIGNAL
  plan_t head_plan;
  // verilator lint_on UNUSEDSIGNAL
  logic head_valid;
  logic head_buffer;
  logic head_dropped;
  logic head_failed;
  logic head_drop_now;
  logic beat_kept;
  logic beat_tile_end;
  logic beat_range_end;
  logic beat_band_end;
  logic burst_done;
  logic head_end;

  logic write_q;
  logic write_buffer_q;
  logic [TDI_FEC_WORD_W-1:0] write_word_q;
  logic [AXI_DATA_W-1:0] write_data_q;
  logic done_q;
  logic done_buffer_q;
  logic done_failed_q;

  // record pointers
  assign issue_slot = issue_q[RECORD_W-1:0];
  assign head_slot = head_q[RECORD_W-1:0];
  assign records_full = (tail_q - head_q) == (RECORD_W + 1)'(RECORDS);
  assign head_valid = (head_q != issue_q) || issue_active_q;
  assign job_take = blocks_fill_valid && fill_blocks_ready;
  assign record_write = (setup_state_q == SETUP_PLAN);

  assign fill_blocks_ready = (setup_state_q == SETUP_IDLE) && !records_full;

  // set-up: the first column of the block, then its cells in a band, then
  // its bursts in a band
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      setup_state_q   <= SETUP_IDLE;
      setup_dropped_q <= 1'b0;
    end else begin
      case (setup_state_q)
        SETUP_IDLE: begin
          setup_dropped_q <= 1'b0;
          if (job_take) begin
            setup_state_q <= SETUP_COLUMN;
          end
        end
        SETUP_COLUMN: setup_state_q <= SETUP_CELL;
        SETUP_CELL:   setup_state_q <= SETUP_RANGE;
        SETUP_RANGE:  setup_state_q <= SETUP_PLAN;
        default:      setup_state_q <= SETUP_IDLE;
      endcase
      if (setup_drop) begin
        setup_dropped_q <= 1'b1;
      end
    end
  end

  assign setup_drop = (setup_state_q != SETUP_IDLE) && (setup_dropped_q
      || (blocks_fill_drop && (blocks_fill_drop_buffer == job_q.buffer)));

  assign last_cell = first_cell_q + OFFSET_W'(width_cells_q) - OFFSET_W'(1);

  always_ff @(posedge clk) begin
    if (job_take) begin
      job_q <= blocks_fill_job;
    end
    if (setup_state_q == SETUP_COLUMN) begin
      first_column_q <= COLUMN_W'(job_q.shape.cols * job_q.r);
      case (job_q.shape.tile)
        TDI_TILE_W'(16): tile_shift_q <= TILE_SHIFT_W'(4);
        TDI_TILE_W'(8):  tile_shift_q <= TILE_SHIFT_W'(3);
        default:         tile_shift_q <= TILE_SHIFT_W'(2);
      endcase
    end
    if (setup_state_q == SETUP_CELL) begin
      first_cell_q  <= OFFSET_W'(first_column_q) << tile_shift_q;
      width_cells_q <= WIDTH_CELLS_W'(job_q.shape.cols) << tile_shift_q;
    end
    if (setup_state_q == SETUP_RANGE) begin
      last_band_burst_q <= last_cell[OFFSET_W-1:4];
    end
  end

  // the range of one band, widened to bursts, with the kept beats inside it
  always_comb begin
    logic [OFFSET_W-5:0] first_band_burst;
    logic [  BEAT_W-1:0] keep_beats;

    first_band_burst = first_cell_q[OFFSET_W-1:4];
    keep_beats = BEAT_W'(width_cells_q[WIDTH_CELLS_W-1:2]);

    setup_plan.stride = TDI_FEC_WORD_W'(job_q.shape.rows[TDI_ROWS_W-1:2]);
    setup_plan.tile_words = TILE_WORDS_W'(job_q.shape.tile[TDI_TILE_W-1:2]);
    setup_plan.lead = first_cell_q[3:2];
    setup_plan.keep_end = BEAT_W'(first_cell_q[3:2]) + keep_beats;
    setup_plan.last_burst = BAND_BURSTS_W'(last_band_burst_q - first_band_burst);
    setup_plan.last_beat = {setup_plan.last_burst, 2'b11};
    setup_plan.bands = job_q.shape.bands;
    setup_plan.pitch = job_q.shape.pitch;
    setup_plan.first_burst = job_q.shape.base + TDI_BURST_ADDR_W'(first_band_burst);
  end

  // records
  always_ff @(posedge clk) begin
    if (record_write) begin
      record_plan_q[tail_q[RECORD_W-1:0]] <= setup_plan;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_q           <= '0;
      head_q           <= '0;
      record_buffer_q  <= '0;
      record_issued_q  <= '0;
      record_dropped_q <= '0;
      record_failed_q  <= '0;
      record_empty_q   <= '0;
      for (int unsigned slot = 0; slot < RECORDS; slot++) begin
        record_pending_q[slot] <= '0;
      end
    end else begin
      if (record_write) begin
        tail_q <= tail_q + (RECORD_W + 1)'(1);
      end
      if (head_end) begin
        head_q <= head_q + head_step;
      end
      for (int unsigned slot = 0; slot < RECORDS; slot++) begin
        logic written;
        logic drop_hit;
        written  = record_write && (tail_q[RECORD_W-1:0] == RECORD_W'(slot));
        drop_hit = blocks_fill_drop && (blocks_fill_drop_buffer == record_buffer_q[slot]);
        if (written) begin
          record_buffer_q[slot]  <= job_q.buffer;
          // a fill dropped during its set-up issues no read
          record_issued_q[slot]  <= setup_drop;
          record_dropped_q[slot] <= setup_drop;
          record_failed_q[slot]  <= 1'b0;
          record_empty_q[slot]   <= setup_drop;
        end else begin
          if (issue_end && (issue_slot == RECORD_W'(slot))) begin
            record_issued_q[slot] <= 1'b1;
            record_empty_q[slot]  <= !issue_any_q && !ar_accept;
          end
          if (drop_hit) begin
            record_dropped_q[slot] <= 1'b1;
          end
          if (beat_valid_q && beat_error_q && (head_slot == RECORD_W'(slot))) begin
            record_failed_q[slot] <= 1'b1;
          end
        end
        record_pending_q[slot] <= record_pending_q[slot]
            + READS_W'(ar_accept && (issue_slot == RECORD_W'(slot)))
            - READS_W'(burst_done && (head_slot == RECORD_W'(slot)));
      end
    end
  end

  // read issue, one record at a time; an address in flight is never
  // withdrawn, so a drop or an error stops the record after it
  assign ar_accept = arvalid_q && m_ddr_arready;
  assign issue_stop = record_dropped_q[issue_slot] || record_failed_q[issue_slot];
  assign issue_band_end = (issue_burst_q == issue_last_burst_q);
  assign issue_last = issue_band_end && (issue_band_q == issue_bands_q - TDI_BANDS_W'(1));
  assign issue_start = !issue_active_q && (issue_q != tail_q) && !record_issued_q[issue_slot];
  assign issue_end = issue_active_q && (ar_accept ? (issue_last || issue_stop)
      : (!arvalid_q && issue_stop));
  assign reads_next = reads_q + READS_W'(ar_accept) - READS_W'(burst_done);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_q        <= '0;
      issue_active_q <= 1'b0;
      issue_any_q    <= 1'b0;
      arvalid_q      <= 1'b0;
      reads_q        <= '0;
    end else begin
      reads_q <= reads_next;
      if (issue_start) begin
        issue_any_q <= 1'b0;
      end else if (ar_accept) begin
        issue_any_q <= 1'b1;
      end
      if (issue_start) begin
        issue_active_q <= 1'b1;
      end else if (issue_end) begin
        issue_active_q <= 1'b0;
      end
      if (!issue_active_q && (issue_q != tail_q) && record_issued_q[issue_slot]) begin
        issue_q <= issue_q + (RECORD_W + 1)'(1);
      end else if (issue_end) begin
        issue_q <= issue_q + (RECORD_W + 1)'(1);
      end
      if (issue_active_q && !issue_end && (!arvalid_q || ar_accept)) begin
        arvalid_q <= !issue_stop && (reads_next < READS_W'(READS));
      end else if (issue_end) begin
        arvalid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issue_start) begin
      ar_burst_q         <= record_plan_q[issue_slot].first_burst;
      band_burst_q       <= record_plan_q[issue_slot].first_burst;
      issue_burst_q      <= '0;
      issue_band_q       <= '0;
      issue_last_burst_q <= record_plan_q[issue_slot].last_burst;
      issue_bands_q      <= record_plan_q[issue_slot].bands;
      issue_pitch_q      <= record_plan_q[issue_slot].pitch;
    end else if (ar_accept) begin
      if (issue_band_end) begin
        band_burst_q  <= band_burst_q + TDI_BURST_ADDR_W'(issue_pitch_q);
        ar_burst_q    <= band_burst_q + TDI_BURST_ADDR_W'(issue_pitch_q);
        issue_burst_q <= '0;
        issue_band_q  <= issue_band_q + TDI_BANDS_W'(1);
      end else begin
        ar_burst_q    <= ar_burst_q + TDI_BURST_ADDR_W'(1);
        issue_burst_q <= issue_burst_q + BAND_BURSTS_W'(1);
      end
    end
  end

  assign m_ddr_arid = '0;
  assign m_ddr_araddr = {ar_burst_q, {(AXI_ADDR_W - TDI_BURST_ADDR_W) {1'b0}}};
  assign m_ddr_arlen = 8'(TDI_BURST_BEATS - 1);
  assign m_ddr_arsize = 3'd4;
  assign m_ddr_arburst = 2'b01;
  assign m_ddr_arcache = 4'b0011;
  assign m_ddr_arprot = 3'b000;
  assign m_ddr_arvalid = arvalid_q;
  assign m_ddr_rready = rready_q;

  // read data, registered once; every beat belongs to the head record
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rready_q     <= 1'b0;
      beat_valid_q <= 1'b0;
      beat_error_q <= 1'b0;
      beat_last_q  <= 1'b0;
    end else begin
      rready_q     <= 1'b1;
      beat_valid_q <= m_ddr_rvalid && rready_q;
      if (m_ddr_rvalid && rready_q) begin
        beat_error_q <= (m_ddr_rresp != 2'b00);
        beat_last_q  <= m_ddr_rlast;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (m_ddr_rvalid && rready_q) begin
      beat_data_q <= m_ddr_rdata;
    end
  end

  assign head_plan = record_plan_q[head_slot];
  assign head_dropped = record_dropped_q[head_slot];
  assign head_failed = record_failed_q[head_slot];
  assign head_buffer = record_buffer_q[head_slot];
  assign head_drop_now = blocks_fill_drop && (blocks_fill_drop_buffer == head_buffer);

  assign beat_kept = (beat_index_q >= BEAT_W'(head_plan.lead))
      && (beat_index_q < head_plan.keep_end);
  assign beat_tile_end = (TILE_WORDS_W'(tile_row_q) == head_plan.tile_words - TILE_WORDS_W'(1));
  assign beat_range_end = (beat_index_q == head_plan.keep_end - BEAT_W'(1));
  assign beat_band_end = (beat_index_q == head_plan.last_beat);
  assign burst_done = beat_valid_q && beat_last_q;

  // the head ends with its last burst, or at once when it has none due
  assign head_end = head_valid && record_issued_q[head_slot] && (burst_done
      ? (record_pending_q[head_slot] == READS_W'(1)) : (record_pending_q[head_slot] == '0));

  // records that issued no read are passed over with the head, because the
  // beats of the record behind them may follow the head's last beat at once
  always_comb begin
    logic skipping;
    head_step = (RECORD_W + 1)'(1);
    skipping  = 1'b1;
    for (int unsigned step = 1; step < RECORDS; step++) begin
      logic [RECORD_W:0] next;
      next = head_q + (RECORD_W + 1)'(step);
      if (skipping && (next != issue_q) && record_empty_q[next[RECORD_W-1:0]]) begin
        head_step = (RECORD_W + 1)'(step + 1);
      end else begin
        skipping = 1'b0;
      end
    end
  end

  // cell address of a kept beat: column * rows + band * B + row
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_index_q  <= '0;
      tile_row_q    <= '0;
      word_q        <= '0;
      column_word_q <= '0;
      band_word_q   <= '0;
    end else if (head_end) begin
      beat_index_q  <= '0;
      tile_row_q    <= '0;
      word_q        <= '0;
      column_word_q <= '0;
      band_word_q   <= '0;
    end else if (beat_valid_q) begin
      beat_index_q <= beat_band_end ? '0 : beat_index_q + BEAT_W'(1);
      if (beat_kept) begin
        if (!beat_tile_end) begin
          tile_row_q <= tile_row_q + 2'd1;
          word_q     <= word_q + TDI_FEC_WORD_W'(1);
        end else if (beat_range_end) begin
          tile_row_q    <= '0;
          word_q        <= band_word_q + TDI_FEC_WORD_W'(head_plan.tile_words);
          column_word_q <= band_word_q + TDI_FEC_WORD_W'(head_plan.tile_words);
          band_word_q   <= band_word_q + TDI_FEC_WORD_W'(head_plan.tile_words);
        end else begin
          tile_row_q    <= '0;
          word_q        <= column_word_q + head_plan.stride;
          column_word_q <= column_word_q + head_plan.stride;
        end
      end
    end
  end

  // FEC buffer write
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_q       <= 1'b0;
      done_q        <= 1'b0;
      done_buffer_q <= 1'b0;
      done_failed_q <= 1'b0;
    end else begin
      write_q <= beat_valid_q && beat_kept && !beat_error_q && !head_dropped && !head_failed
          && !head_drop_now;
      done_q <= head_end && !head_dropped && !head_drop_now;
      if (head_end) begin
        done_buffer_q <= head_buffer;
        done_failed_q <= head_failed || (beat_valid_q && beat_error_q);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (beat_valid_q) begin
      write_buffer_q <= head_buffer;
      write_word_q   <= word_q;
      write_data_q   <= beat_data_q;
    end
  end

  assign fill_fecbuf_write = write_q;
  assign fill_fecbuf_buffer = write_buffer_q;
  assign fill_fecbuf_word = write_word_q;
  assign fill_fecbuf_data = write_data_q;

  // a drop in the cycle of the report wins
  assign fill_blocks_done_valid = done_q
      && !(blocks_fill_drop && (blocks_fill_drop_buffer == done_buffer_q));
  assign fill_blocks_done_buffer = done_buffer_q;
  assign fill_blocks_done_err = done_failed_q ? ERR_DDR_READ : ERR_NONE;

endmodule
