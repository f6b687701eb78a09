module mgz_tdi_fill_miter
  import mgz_pkg::*;
  import mgz_tdi_pkg::*;
(
    input logic                               clk,
    input logic                               rst_n,
    input logic                               blocks_fill_valid,
    input mgz_tdi_fill_job_t                  blocks_fill_job,
    input logic                               blocks_fill_drop,
    input logic                               blocks_fill_drop_buffer,
    input logic                               m_ddr_arready,
    input logic              [  AXI_ID_W-1:0] m_ddr_rid,
    input logic              [AXI_DATA_W-1:0] m_ddr_rdata,
    input logic              [           1:0] m_ddr_rresp,
    input logic                               m_ddr_rlast,
    input logic                               m_ddr_rvalid
);

  typedef struct packed {
    logic                      blocks_ready;
    logic                      done_valid;
    logic                      done_buffer;
    mgz_frame_err_e            done_err;
    logic [AXI_ID_W-1:0]       arid;
    logic [AXI_ADDR_W-1:0]     araddr;
    logic [7:0]                arlen;
    logic [2:0]                arsize;
    logic [1:0]                arburst;
    logic [3:0]                arcache;
    logic [2:0]                arprot;
    logic                      arvalid;
    logic                      rready;
    logic                      fecbuf_write;
    logic                      fecbuf_buffer;
    logic [TDI_FEC_WORD_W-1:0] fecbuf_word;
    logic [AXI_DATA_W-1:0]     fecbuf_data;
  } fill_out_t;

  fill_out_t original;
  fill_out_t mutant;
  logic records_equal;
  logic common_equal;

  mgz_tdi_fill u_original (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .blocks_fill_valid      (blocks_fill_valid),
      .blocks_fill_job        (blocks_fill_job),
      .fill_blocks_ready      (original.blocks_ready),
      .blocks_fill_drop       (blocks_fill_drop),
      .blocks_fill_drop_buffer(blocks_fill_drop_buffer),
      .fill_blocks_done_valid (original.done_valid),
      .fill_blocks_done_buffer(original.done_buffer),
      .fill_blocks_done_err   (original.done_err),
      .m_ddr_arid             (original.arid),
      .m_ddr_araddr           (original.araddr),
      .m_ddr_arlen            (original.arlen),
      .m_ddr_arsize           (original.arsize),
      .m_ddr_arburst          (original.arburst),
      .m_ddr_arcache          (original.arcache),
      .m_ddr_arprot           (original.arprot),
      .m_ddr_arvalid          (original.arvalid),
      .m_ddr_arready          (m_ddr_arready),
      .m_ddr_rid              (m_ddr_rid),
      .m_ddr_rdata            (m_ddr_rdata),
      .m_ddr_rresp            (m_ddr_rresp),
      .m_ddr_rlast            (m_ddr_rlast),
      .m_ddr_rvalid           (m_ddr_rvalid),
      .m_ddr_rready           (original.rready),
      .fill_fecbuf_write      (original.fecbuf_write),
      .fill_fecbuf_buffer     (original.fecbuf_buffer),
      .fill_fecbuf_word       (original.fecbuf_word),
      .fill_fecbuf_data       (original.fecbuf_data)
  );

  mgz_tdi_fill_mutant u_mutant (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .blocks_fill_valid      (blocks_fill_valid),
      .blocks_fill_job        (blocks_fill_job),
      .fill_blocks_ready      (mutant.blocks_ready),
      .blocks_fill_drop       (blocks_fill_drop),
      .blocks_fill_drop_buffer(blocks_fill_drop_buffer),
      .fill_blocks_done_valid (mutant.done_valid),
      .fill_blocks_done_buffer(mutant.done_buffer),
      .fill_blocks_done_err   (mutant.done_err),
      .m_ddr_arid             (mutant.arid),
      .m_ddr_araddr           (mutant.araddr),
      .m_ddr_arlen            (mutant.arlen),
      .m_ddr_arsize           (mutant.arsize),
      .m_ddr_arburst          (mutant.arburst),
      .m_ddr_arcache          (mutant.arcache),
      .m_ddr_arprot           (mutant.arprot),
      .m_ddr_arvalid          (mutant.arvalid),
      .m_ddr_arready          (m_ddr_arready),
      .m_ddr_rid              (m_ddr_rid),
      .m_ddr_rdata            (m_ddr_rdata),
      .m_ddr_rresp            (m_ddr_rresp),
      .m_ddr_rlast            (m_ddr_rlast),
      .m_ddr_rvalid           (m_ddr_rvalid),
      .m_ddr_rready           (mutant.rready),
      .fill_fecbuf_write      (mutant.fecbuf_write),
      .fill_fecbuf_buffer     (mutant.fecbuf_buffer),
      .fill_fecbuf_word       (mutant.fecbuf_word),
      .fill_fecbuf_data       (mutant.fecbuf_data)
  );

  // both copies leave the same reset, after which every input is free. The
  // data registers that reset leaves alone start alike in both, as they do
  // in one design, so the copies differ at first in the mutated flag alone.
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n && common_equal);
  end

  outputs_equal :
  assert property (@(posedge clk) original == mutant);

  // helper invariant for the induction: the copies agree in every register
  // but the issue's any-read flag, which may differ only while no record is
  // being issued, because the start of an issue clears it
  always_comb begin
    records_equal = 1'b1;
    for (int unsigned slot = 0; slot < 4; slot++) begin
      records_equal &= (u_original.record_plan_q[slot] == u_mutant.record_plan_q[slot]) &&
          (u_original.record_pending_q[slot] == u_mutant.record_pending_q[slot]);
    end
  end

  assign common_equal = records_equal &&
      (u_original.setup_state_q == u_mutant.setup_state_q) &&
      (u_original.job_q == u_mutant.job_q) &&
      (u_original.setup_dropped_q == u_mutant.setup_dropped_q) &&
      (u_original.tile_shift_q == u_mutant.tile_shift_q) &&
      (u_original.first_column_q == u_mutant.first_column_q) &&
      (u_original.first_cell_q == u_mutant.first_cell_q) &&
      (u_original.width_cells_q == u_mutant.width_cells_q) &&
      (u_original.last_band_burst_q == u_mutant.last_band_burst_q) &&
      (u_original.record_buffer_q == u_mutant.record_buffer_q) &&
      (u_original.record_issued_q == u_mutant.record_issued_q) &&
      (u_original.record_dropped_q == u_mutant.record_dropped_q) &&
      (u_original.record_failed_q == u_mutant.record_failed_q) &&
      (u_original.record_empty_q == u_mutant.record_empty_q) &&
      (u_original.tail_q == u_mutant.tail_q) &&
      (u_original.issue_q == u_mutant.issue_q) &&
      (u_original.head_q == u_mutant.head_q) &&
      (u_original.issue_active_q == u_mutant.issue_active_q) &&
      (u_original.arvalid_q == u_mutant.arvalid_q) &&
      (u_original.ar_burst_q == u_mutant.ar_burst_q) &&
      (u_original.band_burst_q == u_mutant.band_burst_q) &&
      (u_original.issue_burst_q == u_mutant.issue_burst_q) &&
      (u_original.issue_band_q == u_mutant.issue_band_q) &&
      (u_original.issue_last_burst_q == u_mutant.issue_last_burst_q) &&
      (u_original.issue_bands_q == u_mutant.issue_bands_q) &&
      (u_original.issue_pitch_q == u_mutant.issue_pitch_q) &&
      (u_original.reads_q == u_mutant.reads_q) &&
      (u_original.rready_q == u_mutant.rready_q) &&
      (u_original.beat_valid_q == u_mutant.beat_valid_q) &&
      (u_original.beat_data_q == u_mutant.beat_data_q) &&
      (u_original.beat_error_q == u_mutant.beat_error_q) &&
      (u_original.beat_last_q == u_mutant.beat_last_q) &&
      (u_original.beat_index_q == u_mutant.beat_index_q) &&
      (u_original.tile_row_q == u_mutant.tile_row_q) &&
      (u_original.word_q == u_mutant.word_q) &&
      (u_original.column_word_q == u_mutant.column_word_q) &&
      (u_original.band_word_q == u_mutant.band_word_q) &&
      (u_original.write_q == u_mutant.write_q) &&
      (u_original.write_buffer_q == u_mutant.write_buffer_q) &&
      (u_original.write_word_q == u_mutant.write_word_q) &&
      (u_original.write_data_q == u_mutant.write_data_q) &&
      (u_original.done_q == u_mutant.done_q) &&
      (u_original.done_buffer_q == u_mutant.done_buffer_q) &&
      (u_original.done_failed_q == u_mutant.done_failed_q);

  helper_common :
  assert property (@(posedge clk) !started || common_equal);

  helper_mutated :
  assert property (@(posedge clk) !started || !u_original.issue_active_q ||
                   (u_original.issue_any_q == u_mutant.issue_any_q));

endmodule
