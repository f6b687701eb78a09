module mgz_tdi
  import mgz_pkg::*;
  import mgz_tdi_pkg::*;
#(
    parameter int unsigned STREAMS = 8
) (
    input logic clk,
    input logic rst_n,

    // registers
    input mgz_tdi_cfg_t [STREAMS-1:0] regs_tdi_cfg,
    input mgz_tdi_gen_t [TDI_GENERATORS-1:0] regs_tdi_gen,
    input logic [TDI_GENERATORS-1:0] regs_tdi_gen_valid,

    // takes
    input logic cellin_tdi_take_valid,
    input mgz_tdi_take_t cellin_tdi_take,
    output logic [STREAMS-1:0] tdi_cellin_ti_free,
    output logic tdi_cellin_take_done,
    output logic tdi_cellin_take_copy,

    // copies
    output logic [TDI_ROOM_W-1:0] tdi_cellin_copy_room,
    input logic cellin_tdi_copy_reserve,
    input logic [TDI_RESERVE_W-1:0] cellin_tdi_copy_beats,
    input logic cellin_tdi_copy_valid,
    input logic [CELLS_PER_BEAT*32-1:0] cellin_tdi_copy_data,
    input logic cellin_tdi_copy_error,
    input logic cellin_tdi_copy_last,

    input logic [STREAMS-1:0] pool_tdi_stream_room,

    // offers
    output logic tdi_cellin_offer_valid,
    output mgz_tdi_offer_t tdi_cellin_offer,
    input logic cellin_tdi_offer_take,
    input logic cellin_tdi_offer_done,
    input mgz_tdi_outcome_e cellin_tdi_offer_outcome,

    // cells
    output logic tdi_cellin_cell_valid,
    output logic [31:0] tdi_cellin_cell,
    output logic tdi_cellin_cell_last,
    input logic cellin_tdi_cell_ready,

    output mgz_bank_use_t tdi_regs_bank_take,
    output mgz_bank_use_t tdi_regs_bank_release,
    output mgz_tdi_evt_t  tdi_regs_evt,

    // LPDDR write
    output logic [AXI_ID_W-1:0] m_ddr_awid,
    output logic [AXI_ADDR_W-1:0] m_ddr_awaddr,
    output logic [7:0] m_ddr_awlen,
    output logic [2:0] m_ddr_awsize,
    output logic [1:0] m_ddr_awburst,
    output logic [3:0] m_ddr_awcache,
    output logic [2:0] m_ddr_awprot,
    output logic m_ddr_awvalid,
    input logic m_ddr_awready,
    output logic [AXI_DATA_W-1:0] m_ddr_wdata,
    output logic [AXI_DATA_W/8-1:0] m_ddr_wstrb,
    output logic m_ddr_wlast,
    output logic m_ddr_wvalid,
    input logic m_ddr_wready,
    input logic [AXI_ID_W-1:0] m_ddr_bid,
    input logic [1:0] m_ddr_bresp,
    input logic m_ddr_bvalid,
    output logic m_ddr_bready,

    // LPDDR read
    output logic [AXI_ID_W-1:0] m_ddr_arid,
    output logic [AXI_ADDR_W-1:0] m_ddr_araddr,
    output logic [7:0] m_ddr_arlen,
    output logic [2:0] m_ddr_arsize,
    output logic [1:0] m_ddr_arburst,
    output logic [3:0] m_ddr_arcache,
    output logic [2:0] m_ddr_arprot,
    output logic m_ddr_arvalid,
    input logic m_ddr_arready,
    input logic [AXI_ID_W-1:0] m_ddr_rid,
    input logic [AXI_DATA_W-1:0] m_ddr_rdata,
    input logic [1:0] m_ddr_rresp,
    input logic m_ddr_rlast,
    input logic m_ddr_rvalid,
    output logic m_ddr_rready
);

  // write jobs in flight, one slot each
  localparam int unsigned TURN_SLOT_W = $clog2(2 * STREAMS);

  // take to records and writes
  logic take_blocks_valid;
  mgz_tdi_block_t take_blocks_block;
  logic take_write_valid;
  mgz_tdi_write_job_t take_write_job;

  // corner turn and band writes
  logic write_turn_job_valid;
  mgz_tdi_write_job_t write_turn_job;
  logic turn_write_fail_valid;
  logic [TURN_SLOT_W-1:0] turn_write_fail_slot;
  logic turn_write_valid;
  logic [AXI_DATA_W-1:0] turn_write_data;
  logic turn_write_last;
  logic write_turn_ready;
  logic [STREAMS-1:0] blocks_take_entry;

  // written TI blocks
  logic write_blocks_done_valid;
  logic [STREAM_W-1:0] write_blocks_done_stream;
  logic write_blocks_done_entry;
  mgz_frame_err_e write_blocks_done_err;

  // fills
  logic blocks_fill_valid;
  mgz_tdi_fill_job_t blocks_fill_job;
  logic fill_blocks_ready;
  logic blocks_fill_drop;
  logic blocks_fill_drop_buffer;
  logic fill_blocks_done_valid;
  logic fill_blocks_done_buffer;
  mgz_frame_err_e fill_blocks_done_err;

  // read-outs
  logic blocks_readout_start;
  logic blocks_readout_buffer;
  mgz_tdi_addr_job_t blocks_readout_job;
  logic readout_blocks_done_valid;
  logic readout_blocks_done_buffer;

  // FEC buffers
  logic fill_fecbuf_write;
  logic fill_fecbuf_buffer;
  logic [TDI_FEC_WORD_W-1:0] fill_fecbuf_word;
  logic [CELLS_PER_BEAT*32-1:0] fill_fecbuf_data;
  logic readout_fecbuf_read;
  logic readout_fecbuf_buffer;
  logic [TDI_FEC_WORD_W-1:0] readout_fecbuf_word;
  logic [CELLS_PER_BEAT*32-1:0] fecbuf_readout_data;

  mgz_tdi_take #(
      .STREAMS(STREAMS)
  ) u_take (
      .clk                  (clk),
      .rst_n                (rst_n),
      .regs_tdi_cfg         (regs_tdi_cfg),
      .regs_tdi_gen         (regs_tdi_gen),
      .regs_tdi_gen_valid   (regs_tdi_gen_valid),
      .cellin_tdi_take_valid(cellin_tdi_take_valid),
      .cellin_tdi_take      (cellin_tdi_take),
      .blocks_take_entry    (blocks_take_entry),
      .tdi_cellin_take_done (tdi_cellin_take_done),
      .tdi_cellin_take_copy (tdi_cellin_take_copy),
      .take_blocks_valid    (take_blocks_valid),
      .take_blocks_block    (take_blocks_block),
      .take_write_valid     (take_write_valid),
      .take_write_job       (take_write_job)
  );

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

  mgz_tdi_turn #(
      .STREAMS(STREAMS)
  ) u_turn (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .tdi_cellin_copy_room   (tdi_cellin_copy_room),
      .cellin_tdi_copy_reserve(cellin_tdi_copy_reserve),
      .cellin_tdi_copy_beats  (cellin_tdi_copy_beats),
      .cellin_tdi_copy_valid  (cellin_tdi_copy_valid),
      .cellin_tdi_copy_data   (cellin_tdi_copy_data),
      .cellin_tdi_copy_error  (cellin_tdi_copy_error),
      .cellin_tdi_copy_last   (cellin_tdi_copy_last),
      .write_turn_job_valid   (write_turn_job_valid),
      .write_turn_job         (write_turn_job),
      .turn_write_fail_valid  (turn_write_fail_valid),
      .turn_write_fail_slot   (turn_write_fail_slot),
      .turn_write_valid       (turn_write_valid),
      .turn_write_data        (turn_write_data),
      .turn_write_last        (turn_write_last),
      .write_turn_ready       (write_turn_ready)
  );

  mgz_tdi_write #(
      .STREAMS(STREAMS)
  ) u_write (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .take_write_valid        (take_write_valid),
      .take_write_job          (take_write_job),
      .write_turn_job_valid    (write_turn_job_valid),
      .write_turn_job          (write_turn_job),
      .turn_write_fail_valid   (turn_write_fail_valid),
      .turn_write_fail_slot    (turn_write_fail_slot),
      .turn_write_valid        (turn_write_valid),
      .turn_write_data         (turn_write_data),
      .turn_write_last         (turn_write_last),
      .write_turn_ready        (write_turn_ready),
      .m_ddr_awid              (m_ddr_awid),
      .m_ddr_awaddr            (m_ddr_awaddr),
      .m_ddr_awlen             (m_ddr_awlen),
      .m_ddr_awsize            (m_ddr_awsize),
      .m_ddr_awburst           (m_ddr_awburst),
      .m_ddr_awcache           (m_ddr_awcache),
      .m_ddr_awprot            (m_ddr_awprot),
      .m_ddr_awvalid           (m_ddr_awvalid),
      .m_ddr_awready           (m_ddr_awready),
      .m_ddr_wdata             (m_ddr_wdata),
      .m_ddr_wstrb             (m_ddr_wstrb),
      .m_ddr_wlast             (m_ddr_wlast),
      .m_ddr_wvalid            (m_ddr_wvalid),
      .m_ddr_wready            (m_ddr_wready),
      .m_ddr_bid               (m_ddr_bid),
      .m_ddr_bresp             (m_ddr_bresp),
      .m_ddr_bvalid            (m_ddr_bvalid),
      .m_ddr_bready            (m_ddr_bready),
      .write_blocks_done_valid (write_blocks_done_valid),
      .write_blocks_done_stream(write_blocks_done_stream),
      .write_blocks_done_entry (write_blocks_done_entry),
      .write_blocks_done_err   (write_blocks_done_err)
  );

  mgz_tdi_fill #(
      .STREAMS(STREAMS)
  ) u_fill (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .blocks_fill_valid      (blocks_fill_valid),
      .blocks_fill_job        (blocks_fill_job),
      .fill_blocks_ready      (fill_blocks_ready),
      .blocks_fill_drop       (blocks_fill_drop),
      .blocks_fill_drop_buffer(blocks_fill_drop_buffer),
      .fill_blocks_done_valid (fill_blocks_done_valid),
      .fill_blocks_done_buffer(fill_blocks_done_buffer),
      .fill_blocks_done_err   (fill_blocks_done_err),
      .m_ddr_arid             (m_ddr_arid),
      .m_ddr_araddr           (m_ddr_araddr),
      .m_ddr_arlen            (m_ddr_arlen),
      .m_ddr_arsize           (m_ddr_arsize),
      .m_ddr_arburst          (m_ddr_arburst),
      .m_ddr_arcache          (m_ddr_arcache),
      .m_ddr_arprot           (m_ddr_arprot),
      .m_ddr_arvalid          (m_ddr_arvalid),
      .m_ddr_arready          (m_ddr_arready),
      .m_ddr_rid              (m_ddr_rid),
      .m_ddr_rdata            (m_ddr_rdata),
      .m_ddr_rresp            (m_ddr_rresp),
      .m_ddr_rlast            (m_ddr_rlast),
      .m_ddr_rvalid           (m_ddr_rvalid),
      .m_ddr_rready           (m_ddr_rready),
      .fill_fecbuf_write      (fill_fecbuf_write),
      .fill_fecbuf_buffer     (fill_fecbuf_buffer),
      .fill_fecbuf_word       (fill_fecbuf_word),
      .fill_fecbuf_data       (fill_fecbuf_data)
  );

  mgz_tdi_fecbuf #(
      .STREAMS(STREAMS)
  ) u_fecbuf (
      .clk                  (clk),
      .rst_n                (rst_n),
      .fill_fecbuf_write    (fill_fecbuf_write),
      .fill_fecbuf_buffer   (fill_fecbuf_buffer),
      .fill_fecbuf_word     (fill_fecbuf_word),
      .fill_fecbuf_data     (fill_fecbuf_data),
      .readout_fecbuf_read  (readout_fecbuf_read),
      .readout_fecbuf_buffer(readout_fecbuf_buffer),
      .readout_fecbuf_word  (readout_fecbuf_word),
      .fecbuf_readout_data  (fecbuf_readout_data)
  );

  mgz_tdi_readout #(
      .STREAMS(STREAMS)
  ) u_readout (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .blocks_readout_start      (blocks_readout_start),
      .blocks_readout_buffer     (blocks_readout_buffer),
      .blocks_readout_job        (blocks_readout_job),
      .readout_blocks_done_valid (readout_blocks_done_valid),
      .readout_blocks_done_buffer(readout_blocks_done_buffer),
      .readout_fecbuf_read       (readout_fecbuf_read),
      .readout_fecbuf_buffer     (readout_fecbuf_buffer),
      .readout_fecbuf_word       (readout_fecbuf_word),
      .fecbuf_readout_data       (fecbuf_readout_data),
      .tdi_cellin_cell_valid     (tdi_cellin_cell_valid),
      .tdi_cellin_cell           (tdi_cellin_cell),
      .tdi_cellin_cell_last      (tdi_cellin_cell_last),
      .cellin_tdi_cell_ready     (cellin_tdi_cell_ready)
  );

endmodule
