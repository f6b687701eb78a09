// The harness drives every input of the deinterleaver's control freely within
// the rules its neighbours keep, and holds reset for the first cycle through
// an initial value, which the formal tools honour. TI blocks hold 1 to
// NFEC_MAX FEC blocks; their cell counts and N_d are any pair that the
// shape rules allow.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off PROCASSINIT */
/* verilator lint_off SYNCASYNCNET */
module mgz_tdi_formal
  import mgz_pkg::*;
  import mgz_tdi_pkg::*;
#(
    parameter  int unsigned STREAMS      = 2,
    parameter  int unsigned NFEC_MAX     = 4,
    parameter  bit          ONE_STREAM   = 1'b0,
    localparam int unsigned STREAM_IDX_W = (STREAMS > 1) ? $clog2(STREAMS) : 1
) (
    input logic clk,
    input logic take_request,
    input logic [STREAM_W-1:0] take_request_stream,
    input logic take_answer,
    input logic [1:0] take_error,
    input logic [TDI_NFEC_W-1:0] take_n_fec,
    input logic [TDI_ND_W-1:0] take_n_d,
    input logic [TDI_CELLS_W-1:0] take_n_cells,
    input logic [1:0] take_banks,
    input logic write_done,
    input logic [1:0] write_error,
    input logic [STREAMS-1:0] pool_tdi_stream_room,
    input logic fill_blocks_ready,
    input logic fill_done,
    input logic fill_error,
    input logic cellin_tdi_offer_take,
    input logic cellin_tdi_offer_done,
    input mgz_tdi_outcome_e cellin_tdi_offer_outcome,
    input logic readout_done
);

  logic rst_n;
  logic take_blocks_valid;
  mgz_tdi_block_t take_blocks_block;
  logic write_blocks_done_valid;
  logic [STREAM_W-1:0] write_blocks_done_stream;
  logic write_blocks_done_entry;
  mgz_frame_err_e write_blocks_done_err;
  logic fill_blocks_done_valid;
  logic fill_blocks_done_buffer;
  mgz_frame_err_e fill_blocks_done_err;
  logic readout_blocks_done_valid;
  logic readout_blocks_done_buffer;
  logic [STREAMS-1:0] blocks_take_entry;
  logic [STREAMS-1:0] tdi_cellin_ti_free;
  logic blocks_fill_valid;
  mgz_tdi_fill_job_t blocks_fill_job;
  logic blocks_fill_drop;
  logic blocks_fill_drop_buffer;
  logic tdi_cellin_offer_valid;
  mgz_tdi_offer_t tdi_cellin_offer;
  logic blocks_readout_start;
  logic blocks_readout_buffer;
  mgz_tdi_addr_job_t blocks_readout_job;
  mgz_bank_use_t tdi_regs_bank_take;
  mgz_bank_use_t tdi_regs_bank_release;
  mgz_tdi_evt_t tdi_regs_evt;

  mgz_tdi_blocks #(
      .STREAMS(STREAMS)
  ) u_blocks (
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

  mgz_tdi_order_chk #(
      .STREAMS(STREAMS)
  ) u_chk (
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

  // reset in the first cycle only
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  assign rst_n = started_q;

  // the cell input presents a take only on a free entry and never while one
  // is unanswered; the take checks answer it some cycles later
  logic take_pending_q;
  logic [STREAM_W-1:0] take_stream_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      take_pending_q <= 1'b0;
    end else if (take_request) begin
      take_pending_q <= 1'b1;
      take_stream_q  <= take_request_stream;
    end else if (take_answer) begin
      take_pending_q <= 1'b0;
    end
  end

  // a TI block record as the take checks make it, built from a few free
  // inputs so that the fields the control only carries are constants: a
  // refused block has no cells and its error frames, an accepted one a legal
  // cell count for its N_d, and its TI buffer base only differs between entries
  logic [TDI_CELLS_W-1:0] cells_low;
  logic [TDI_CELLS_W-1:0] cells_high;

  always_comb begin
    take_blocks_valid = take_pending_q && take_answer;
    take_blocks_block = '0;
    take_blocks_block.stream = take_stream_q;
    take_blocks_block.entry = blocks_take_entry[STREAM_IDX_W'(take_stream_q)];
    case (take_error)
      2'd0: take_blocks_block.err = ERR_NONE;
      2'd1: take_blocks_block.err = ERR_CODE_INVALID;
      2'd2: take_blocks_block.err = ERR_TABLE;
      default: take_blocks_block.err = ERR_CELL_COUNT;
    endcase
    take_blocks_block.shape.n_fec = take_n_fec;
    if (take_error == 2'd0) begin
      take_blocks_block.shape.n_cells = take_n_cells;
      take_blocks_block.shape.n_d = take_n_d;
    end
    take_blocks_block.shape.base = TDI_BURST_ADDR_W'({
      take_blocks_block.stream, take_blocks_block.entry
    });
    take_blocks_block.frame.code_bank = take_banks[0];
    take_blocks_block.frame.table_bank = take_banks[1];
    cells_low = TDI_CELLS_W'(32'd1 << (32'(take_n_d) - 1));
    cells_high = TDI_CELLS_W'(32'd1 << 32'(take_n_d));
  end

  // writes end in take order, fills in hand-over order and read-outs in
  // admission order, each with any of its own results
  always_comb begin
    write_blocks_done_valid  = write_done;
    write_blocks_done_stream = u_chk.write_queue_q[0].stream;
    write_blocks_done_entry  = u_chk.write_queue_q[0].entry;
    case (write_error)
      2'd0: write_blocks_done_err = ERR_NONE;
      2'd1: write_blocks_done_err = ERR_CELL_READ;
      default: write_blocks_done_err = ERR_DDR_WRITE;
    endcase
    fill_blocks_done_valid = fill_done;
    fill_blocks_done_buffer = (u_chk.open_q == 2'b10) ||
        ((u_chk.open_q == 2'b11) && u_chk.open_older_q);
    fill_blocks_done_err = fill_error ? ERR_DDR_READ : ERR_NONE;
    readout_blocks_done_valid = readout_done;
    readout_blocks_done_buffer = (u_chk.reading_q == 2'b10) ||
        ((u_chk.reading_q == 2'b11) && u_chk.reading_older_q);
  end

  always_comb begin
    if (!rst_n) begin
      assume (!take_request && !take_answer && !write_done && !fill_done &&
              !cellin_tdi_offer_take && !cellin_tdi_offer_done && !readout_done);
    end
    if (take_request) begin
      assume (!take_pending_q && (32'(take_request_stream) < STREAMS) &&
              tdi_cellin_ti_free[STREAM_IDX_W'(take_request_stream)]);
    end
    if (take_blocks_valid) begin
      assume ((take_n_fec != '0) && (32'(take_n_fec) <= NFEC_MAX));
      if (take_error == 2'd0) begin
        assume ((32'(take_n_d) >= TDI_ND_MIN) && (take_n_cells > cells_low) &&
                (take_n_cells <= cells_high));
      end
    end
    if (write_done) begin
      assume ((u_chk.write_count_q != '0) && (write_error != 2'd3));
    end
    if (fill_done) begin
      assume (u_chk.open_q != '0);
    end
    // the deep proof keeps one stream busy with pool room and a ready fill
    // side, so it reaches the fourth FEC block of a TI block within its bound
    if (ONE_STREAM) begin
      assume ((take_request_stream == '0) && (pool_tdi_stream_room == '1) && fill_blocks_ready);
    end
    if (cellin_tdi_offer_take) begin
      assume (u_chk.offer_take_legal);
    end
    if (cellin_tdi_offer_done) begin
      assume (u_chk.offer_done_legal);
    end
    if (readout_done) begin
      assume (u_chk.reading_q != '0);
    end
  end

endmodule
/* verilator lint_on SYNCASYNCNET */
/* verilator lint_on PROCASSINIT */
/* verilator lint_on UNUSEDSIGNAL */
