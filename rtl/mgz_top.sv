module mgz_top
  import mgz_pkg::*;
#(
    parameter int unsigned LANES = 360,
    parameter int unsigned STREAMS = 8,
    parameter int unsigned SLOTS = 6,
    parameter int unsigned CHIEN_PAR = 90
) (
    input logic clk,
    input logic rst_n,
    input logic sat_clk,
    input logic sat_rst_n,

    // register slave
    input  logic [REG_ADDR_W-1:0] s_axil_awaddr,
    input  logic [           2:0] s_axil_awprot,
    input  logic                  s_axil_awvalid,
    output logic                  s_axil_awready,
    input  logic [          31:0] s_axil_wdata,
    input  logic [           3:0] s_axil_wstrb,
    input  logic                  s_axil_wvalid,
    output logic                  s_axil_wready,
    output logic [           1:0] s_axil_bresp,
    output logic                  s_axil_bvalid,
    input  logic                  s_axil_bready,
    input  logic [REG_ADDR_W-1:0] s_axil_araddr,
    input  logic [           2:0] s_axil_arprot,
    input  logic                  s_axil_arvalid,
    output logic                  s_axil_arready,
    output logic [          31:0] s_axil_rdata,
    output logic [           1:0] s_axil_rresp,
    output logic                  s_axil_rvalid,
    input  logic                  s_axil_rready,

    // memory master, read side
    output logic [  AXI_ID_W-1:0] m_axi_arid,
    output logic [AXI_ADDR_W-1:0] m_axi_araddr,
    output logic [           7:0] m_axi_arlen,
    output logic [           2:0] m_axi_arsize,
    output logic [           1:0] m_axi_arburst,
    output logic [           3:0] m_axi_arcache,
    output logic [           2:0] m_axi_arprot,
    output logic                  m_axi_arvalid,
    input  logic                  m_axi_arready,
    input  logic [  AXI_ID_W-1:0] m_axi_rid,
    input  logic [AXI_DATA_W-1:0] m_axi_rdata,
    input  logic [           1:0] m_axi_rresp,
    input  logic                  m_axi_rlast,
    input  logic                  m_axi_rvalid,
    output logic                  m_axi_rready,

    // memory master, write side
    output logic [    AXI_ID_W-1:0] m_axi_awid,
    output logic [  AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [             7:0] m_axi_awlen,
    output logic [             2:0] m_axi_awsize,
    output logic [             1:0] m_axi_awburst,
    output logic [             3:0] m_axi_awcache,
    output logic [             2:0] m_axi_awprot,
    output logic                    m_axi_awvalid,
    input  logic                    m_axi_awready,
    output logic [  AXI_DATA_W-1:0] m_axi_wdata,
    output logic [AXI_DATA_W/8-1:0] m_axi_wstrb,
    output logic                    m_axi_wlast,
    output logic                    m_axi_wvalid,
    input  logic                    m_axi_wready,
    input  logic [    AXI_ID_W-1:0] m_axi_bid,
    input  logic [             1:0] m_axi_bresp,
    input  logic                    m_axi_bvalid,
    output logic                    m_axi_bready,

    // satellite cell port, sat_clk domain
    input  logic [           31:0] s_axis_tdata,
    input  logic [SAT_TUSER_W-1:0] s_axis_tuser,
    input  logic                   s_axis_tvalid,
    output logic                   s_axis_tready,

    output logic [STREAMS-1:0] irq_stream,
    output logic               irq_error
);

  logic core_rst_n;
  logic sat_core_rst_n;

  mgz_global_cfg_t regs_all_global_cfg;
  mgz_stream_cfg_t [STREAMS-1:0] regs_all_stream_cfg;

  logic [CODE_W-1:0] cellin_regs_code_slot;
  mgz_code_hdr_t regs_cellin_code_hdr;
  logic regs_cellin_code_bank;
  logic [TSET_W-1:0] cellin_regs_table_set;
  logic regs_cellin_table_bank;
  logic [MODCOD_W-1:0] cellin_regs_modcod;
  mgz_modcod_entry_t regs_cellin_modcod_entry;
  logic cellin_regs_tbl_rd_valid;
  logic [TSET_W+TWORD_W:0] cellin_regs_tbl_rd_addr;
  logic [31:0] regs_cellin_tbl_rd_data;
  mgz_bank_use_t cellin_regs_bank_admit;
  mgz_bank_use_t pool_regs_bank_release;
  logic [STREAMS-1:0][INDEX_W-1:0] cellin_regs_desc_rd_index;
  logic [STREAMS-1:0][INDEX_W-1:0] cellin_regs_next_index;
  logic cellin_regs_sat_reset;
  logic [STREAMS-1:0] cellin_regs_ring_error;
  logic [STREAMS-1:0] cellin_regs_stream_busy;
  logic cellin_regs_idle;
  mgz_stat_evt_t [1:0] cellin_regs_evt;
  mgz_err_t cellin_regs_err;

  logic cellin_demap_valid;
  mgz_cell_beat_t cellin_demap_beat;
  logic demap_cellin_cell_room;
  logic demap_cellin_gap_room;

  logic cellin_pool_alloc_valid;
  mgz_alloc_req_t cellin_pool_alloc_req;
  logic pool_cellin_alloc_ready;
  logic pool_cellin_alloc_rsp_valid;
  mgz_alloc_rsp_t pool_cellin_alloc_rsp;
  logic [STREAMS-1:0] pool_cellin_stream_room;

  logic demap_bitdi_valid;
  mgz_llr_beat_t demap_bitdi_beat;
  logic bitdi_demap_ready;

  logic bitdi_pool_valid;
  mgz_chunk_t bitdi_pool_chunk;
  logic pool_bitdi_ready;
  logic bitdi_seq_ft_hold;
  mgz_err_t bitdi_regs_err;

  logic pool_seq_valid;
  mgz_slot_frame_t pool_seq_frame;
  logic seq_pool_ready;
  logic pool_seq_slot_free;
  logic seq_pool_ft_valid;
  logic seq_pool_ft_read;
  logic [SUBSLOT_W-1:0] seq_pool_ft_subslot;
  logic [GROUP_W-1:0] seq_pool_ft_group;
  logic [CIRC_SIZE*LLR_W-1:0] pool_ldpc_ft_data;
  logic ldpc_pool_hd_valid;
  logic [SUBSLOT_W-1:0] ldpc_pool_hd_subslot;
  logic [GROUP_W-1:0] ldpc_pool_hd_group;
  logic [HD_WORDS-1:0] ldpc_pool_hd_mask;
  logic [CIRC_SIZE-1:0] ldpc_pool_hd_data;
  logic seq_pool_decoded_valid;
  mgz_decoded_t seq_pool_decoded;

  logic seq_regs_desc_rd_valid;
  logic [DESC_ADDR_W-1:0] seq_regs_desc_rd_addr;
  mgz_desc_t regs_seq_desc_rd_data;
  mgz_stat_evt_t [1:0] seq_regs_evt;
  mgz_err_t seq_regs_err;
  logic seq_regs_idle;

  logic seq_ldpc_issue_valid;
  mgz_issue_t seq_ldpc_issue;
  logic seq_ldpc_squash;
  logic ldpc_seq_wb_valid;
  mgz_writeback_t ldpc_seq_wb;

  logic pool_bch_valid;
  mgz_slot_frame_t pool_bch_frame;
  logic bch_pool_ready;
  logic bch_pool_hd_rd_valid;
  logic [SUBSLOT_W-1:0] bch_pool_hd_rd_subslot;
  logic [GROUP_W-1:0] bch_pool_hd_rd_group;
  logic pool_bch_hd_rd_ready;
  logic [CIRC_SIZE-1:0] pool_bch_hd_rd_data;
  logic bch_pool_result_valid;
  mgz_bch_result_t bch_pool_result;
  mgz_stat_evt_t bch_regs_evt;

  logic [STREAMS-1:0] pool_out_head_valid;
  mgz_done_t pool_out_head;
  logic out_pool_pop_valid;
  logic [STREAM_W-1:0] out_pool_pop_stream;
  logic out_pool_free_valid;
  logic [SUBSLOT_W-1:0] out_pool_free_subslot;

  logic out_bch_req_valid;
  mgz_correct_req_t out_bch_req;
  logic bch_out_req_ready;
  logic bch_out_valid;
  logic [CIRC_SIZE-1:0] bch_out_data;
  logic bch_out_last;
  logic out_bch_ready;

  logic [STREAMS-1:0][INDEX_W-1:0] out_regs_wr_index;
  logic [STREAMS-1:0] out_regs_complete;
  mgz_stat_evt_t out_regs_evt;
  mgz_err_t out_regs_err;
  logic out_regs_idle;

  logic regs_pool_rb_valid;
  mgz_readback_req_t regs_pool_rb_req;
  logic pool_regs_rb_ready;
  logic pool_regs_rb_rvalid;
  logic [31:0] pool_regs_rb_rdata;
  logic [STREAMS-1:0] pool_regs_stream_busy;
  logic pool_regs_idle;

  // resets
  mgz_rst_sync u_core_rst_sync (
      .clk      (clk),
      .rst_n    (rst_n),
      .rst_n_out(core_rst_n)
  );

  // the satellite side stays in reset while either domain is
  mgz_rst_sync u_sat_rst_sync (
      .clk      (sat_clk),
      .rst_n    (sat_rst_n & rst_n),
      .rst_n_out(sat_core_rst_n)
  );

  mgz_regs #(
      .STREAMS  (STREAMS),
      .SLOTS    (SLOTS),
      .LANES    (LANES),
      .CHIEN_PAR(CHIEN_PAR)
  ) u_regs (
      .clk                      (clk),
      .rst_n                    (core_rst_n),
      .s_axil_awaddr            (s_axil_awaddr),
      .s_axil_awprot            (s_axil_awprot),
      .s_axil_awvalid           (s_axil_awvalid),
      .s_axil_awready           (s_axil_awready),
      .s_axil_wdata             (s_axil_wdata),
      .s_axil_wstrb             (s_axil_wstrb),
      .s_axil_wvalid            (s_axil_wvalid),
      .s_axil_wready            (s_axil_wready),
      .s_axil_bresp             (s_axil_bresp),
      .s_axil_bvalid            (s_axil_bvalid),
      .s_axil_bready            (s_axil_bready),
      .s_axil_araddr            (s_axil_araddr),
      .s_axil_arprot            (s_axil_arprot),
      .s_axil_arvalid           (s_axil_arvalid),
      .s_axil_arready           (s_axil_arready),
      .s_axil_rdata             (s_axil_rdata),
      .s_axil_rresp             (s_axil_rresp),
      .s_axil_rvalid            (s_axil_rvalid),
      .s_axil_rready            (s_axil_rready),
      .regs_all_global_cfg      (regs_all_global_cfg),
      .regs_all_stream_cfg      (regs_all_stream_cfg),
      .cellin_regs_code_slot    (cellin_regs_code_slot),
      .regs_cellin_code_hdr     (regs_cellin_code_hdr),
      .regs_cellin_code_bank    (regs_cellin_code_bank),
      .cellin_regs_table_set    (cellin_regs_table_set),
      .regs_cellin_table_bank   (regs_cellin_table_bank),
      .cellin_regs_modcod       (cellin_regs_modcod),
      .regs_cellin_modcod_entry (regs_cellin_modcod_entry),
      .cellin_regs_tbl_rd_valid (cellin_regs_tbl_rd_valid),
      .cellin_regs_tbl_rd_addr  (cellin_regs_tbl_rd_addr),
      .regs_cellin_tbl_rd_data  (regs_cellin_tbl_rd_data),
      .cellin_regs_bank_admit   (cellin_regs_bank_admit),
      .pool_regs_bank_release   (pool_regs_bank_release),
      .cellin_regs_desc_rd_index(cellin_regs_desc_rd_index),
      .cellin_regs_next_index   (cellin_regs_next_index),
      .cellin_regs_sat_reset    (cellin_regs_sat_reset),
      .cellin_regs_ring_error   (cellin_regs_ring_error),
      .cellin_regs_stream_busy  (cellin_regs_stream_busy),
      .cellin_regs_idle         (cellin_regs_idle),
      .cellin_regs_evt          (cellin_regs_evt),
      .cellin_regs_err          (cellin_regs_err),
      .bitdi_regs_err           (bitdi_regs_err),
      .seq_regs_desc_rd_valid   (seq_regs_desc_rd_valid),
      .seq_regs_desc_rd_addr    (seq_regs_desc_rd_addr),
      .regs_seq_desc_rd_data    (regs_seq_desc_rd_data),
      .seq_regs_evt             (seq_regs_evt),
      .seq_regs_err             (seq_regs_err),
      .seq_regs_idle            (seq_regs_idle),
      .bch_regs_evt             (bch_regs_evt),
      .out_regs_wr_index        (out_regs_wr_index),
      .out_regs_complete        (out_regs_complete),
      .out_regs_evt             (out_regs_evt),
      .out_regs_err             (out_regs_err),
      .out_regs_idle            (out_regs_idle),
      .regs_pool_rb_valid       (regs_pool_rb_valid),
      .regs_pool_rb_req         (regs_pool_rb_req),
      .pool_regs_rb_ready       (pool_regs_rb_ready),
      .pool_regs_rb_rvalid      (pool_regs_rb_rvalid),
      .pool_regs_rb_rdata       (pool_regs_rb_rdata),
      .pool_regs_stream_busy    (pool_regs_stream_busy),
      .pool_regs_idle           (pool_regs_idle),
      .irq_stream               (irq_stream),
      .irq_error                (irq_error)
  );

  mgz_cellin #(
      .STREAMS(STREAMS),
      .SLOTS  (SLOTS)
  ) u_cellin (
      .clk                        (clk),
      .rst_n                      (core_rst_n),
      .sat_clk                    (sat_clk),
      .sat_rst_n                  (sat_core_rst_n),
      .s_axis_tdata               (s_axis_tdata),
      .s_axis_tuser               (s_axis_tuser),
      .s_axis_tvalid              (s_axis_tvalid),
      .s_axis_tready              (s_axis_tready),
      .m_axi_arid                 (m_axi_arid),
      .m_axi_araddr               (m_axi_araddr),
      .m_axi_arlen                (m_axi_arlen),
      .m_axi_arsize               (m_axi_arsize),
      .m_axi_arburst              (m_axi_arburst),
      .m_axi_arcache              (m_axi_arcache),
      .m_axi_arprot               (m_axi_arprot),
      .m_axi_arvalid              (m_axi_arvalid),
      .m_axi_arready              (m_axi_arready),
      .m_axi_rid                  (m_axi_rid),
      .m_axi_rdata                (m_axi_rdata),
      .m_axi_rresp                (m_axi_rresp),
      .m_axi_rlast                (m_axi_rlast),
      .m_axi_rvalid               (m_axi_rvalid),
      .m_axi_rready               (m_axi_rready),
      .regs_all_global_cfg        (regs_all_global_cfg),
      .regs_all_stream_cfg        (regs_all_stream_cfg),
      .cellin_regs_code_slot      (cellin_regs_code_slot),
      .regs_cellin_code_hdr       (regs_cellin_code_hdr),
      .regs_cellin_code_bank      (regs_cellin_code_bank),
      .cellin_regs_table_set      (cellin_regs_table_set),
      .regs_cellin_table_bank     (regs_cellin_table_bank),
      .cellin_regs_modcod         (cellin_regs_modcod),
      .regs_cellin_modcod_entry   (regs_cellin_modcod_entry),
      .cellin_regs_tbl_rd_valid   (cellin_regs_tbl_rd_valid),
      .cellin_regs_tbl_rd_addr    (cellin_regs_tbl_rd_addr),
      .regs_cellin_tbl_rd_data    (regs_cellin_tbl_rd_data),
      .cellin_regs_bank_admit     (cellin_regs_bank_admit),
      .cellin_regs_desc_rd_index  (cellin_regs_desc_rd_index),
      .cellin_regs_next_index     (cellin_regs_next_index),
      .cellin_regs_sat_reset      (cellin_regs_sat_reset),
      .cellin_regs_ring_error     (cellin_regs_ring_error),
      .cellin_regs_stream_busy    (cellin_regs_stream_busy),
      .cellin_regs_idle           (cellin_regs_idle),
      .cellin_regs_evt            (cellin_regs_evt),
      .cellin_regs_err            (cellin_regs_err),
      .cellin_pool_alloc_valid    (cellin_pool_alloc_valid),
      .cellin_pool_alloc_req      (cellin_pool_alloc_req),
      .pool_cellin_alloc_ready    (pool_cellin_alloc_ready),
      .pool_cellin_alloc_rsp_valid(pool_cellin_alloc_rsp_valid),
      .pool_cellin_alloc_rsp      (pool_cellin_alloc_rsp),
      .pool_cellin_stream_room    (pool_cellin_stream_room),
      .cellin_demap_valid         (cellin_demap_valid),
      .cellin_demap_beat          (cellin_demap_beat),
      .demap_cellin_cell_room     (demap_cellin_cell_room),
      .demap_cellin_gap_room      (demap_cellin_gap_room)
  );

  mgz_demap u_demap (
      .clk                   (clk),
      .rst_n                 (core_rst_n),
      .cellin_demap_valid    (cellin_demap_valid),
      .cellin_demap_beat     (cellin_demap_beat),
      .demap_cellin_cell_room(demap_cellin_cell_room),
      .demap_cellin_gap_room (demap_cellin_gap_room),
      .demap_bitdi_valid     (demap_bitdi_valid),
      .demap_bitdi_beat      (demap_bitdi_beat),
      .bitdi_demap_ready     (bitdi_demap_ready)
  );

  mgz_bitdi u_bitdi (
      .clk              (clk),
      .rst_n            (core_rst_n),
      .demap_bitdi_valid(demap_bitdi_valid),
      .demap_bitdi_beat (demap_bitdi_beat),
      .bitdi_demap_ready(bitdi_demap_ready),
      .bitdi_pool_valid (bitdi_pool_valid),
      .bitdi_pool_chunk (bitdi_pool_chunk),
      .pool_bitdi_ready (pool_bitdi_ready),
      .bitdi_seq_ft_hold(bitdi_seq_ft_hold),
      .bitdi_regs_err   (bitdi_regs_err)
  );

  mgz_pool #(
      .STREAMS(STREAMS),
      .SLOTS  (SLOTS),
      .LANES  (LANES)
  ) u_pool (
      .clk                        (clk),
      .rst_n                      (core_rst_n),
      .regs_all_global_cfg        (regs_all_global_cfg),
      .regs_all_stream_cfg        (regs_all_stream_cfg),
      .cellin_pool_alloc_valid    (cellin_pool_alloc_valid),
      .cellin_pool_alloc_req      (cellin_pool_alloc_req),
      .pool_cellin_alloc_ready    (pool_cellin_alloc_ready),
      .pool_cellin_alloc_rsp_valid(pool_cellin_alloc_rsp_valid),
      .pool_cellin_alloc_rsp      (pool_cellin_alloc_rsp),
      .pool_cellin_stream_room    (pool_cellin_stream_room),
      .bitdi_pool_valid           (bitdi_pool_valid),
      .bitdi_pool_chunk           (bitdi_pool_chunk),
      .pool_bitdi_ready           (pool_bitdi_ready),
      .pool_seq_valid             (pool_seq_valid),
      .pool_seq_frame             (pool_seq_frame),
      .seq_pool_ready             (seq_pool_ready),
      .pool_seq_slot_free         (pool_seq_slot_free),
      .seq_pool_ft_valid          (seq_pool_ft_valid),
      .seq_pool_ft_read           (seq_pool_ft_read),
      .seq_pool_ft_subslot        (seq_pool_ft_subslot),
      .seq_pool_ft_group          (seq_pool_ft_group),
      .pool_ldpc_ft_data          (pool_ldpc_ft_data),
      .ldpc_pool_hd_valid         (ldpc_pool_hd_valid),
      .ldpc_pool_hd_subslot       (ldpc_pool_hd_subslot),
      .ldpc_pool_hd_group         (ldpc_pool_hd_group),
      .ldpc_pool_hd_mask          (ldpc_pool_hd_mask),
      .ldpc_pool_hd_data          (ldpc_pool_hd_data),
      .seq_pool_decoded_valid     (seq_pool_decoded_valid),
      .seq_pool_decoded           (seq_pool_decoded),
      .pool_bch_valid             (pool_bch_valid),
      .pool_bch_frame             (pool_bch_frame),
      .bch_pool_ready             (bch_pool_ready),
      .bch_pool_hd_rd_valid       (bch_pool_hd_rd_valid),
      .bch_pool_hd_rd_subslot     (bch_pool_hd_rd_subslot),
      .bch_pool_hd_rd_group       (bch_pool_hd_rd_group),
      .pool_bch_hd_rd_ready       (pool_bch_hd_rd_ready),
      .pool_bch_hd_rd_data        (pool_bch_hd_rd_data),
      .bch_pool_result_valid      (bch_pool_result_valid),
      .bch_pool_result            (bch_pool_result),
      .pool_out_head_valid        (pool_out_head_valid),
      .pool_out_head              (pool_out_head),
      .out_pool_pop_valid         (out_pool_pop_valid),
      .out_pool_pop_stream        (out_pool_pop_stream),
      .out_pool_free_valid        (out_pool_free_valid),
      .out_pool_free_subslot      (out_pool_free_subslot),
      .pool_regs_bank_release     (pool_regs_bank_release),
      .regs_pool_rb_valid         (regs_pool_rb_valid),
      .regs_pool_rb_req           (regs_pool_rb_req),
      .pool_regs_rb_ready         (pool_regs_rb_ready),
      .pool_regs_rb_rvalid        (pool_regs_rb_rvalid),
      .pool_regs_rb_rdata         (pool_regs_rb_rdata),
      .pool_regs_stream_busy      (pool_regs_stream_busy),
      .pool_regs_idle             (pool_regs_idle)
  );

  mgz_seq #(
      .LANES(LANES)
  ) u_seq (
      .clk                   (clk),
      .rst_n                 (core_rst_n),
      .pool_seq_valid        (pool_seq_valid),
      .pool_seq_frame        (pool_seq_frame),
      .seq_pool_ready        (seq_pool_ready),
      .pool_seq_slot_free    (pool_seq_slot_free),
      .bitdi_seq_ft_hold     (bitdi_seq_ft_hold),
      .seq_pool_ft_valid     (seq_pool_ft_valid),
      .seq_pool_ft_read      (seq_pool_ft_read),
      .seq_pool_ft_subslot   (seq_pool_ft_subslot),
      .seq_pool_ft_group     (seq_pool_ft_group),
      .seq_pool_decoded_valid(seq_pool_decoded_valid),
      .seq_pool_decoded      (seq_pool_decoded),
      .seq_regs_desc_rd_valid(seq_regs_desc_rd_valid),
      .seq_regs_desc_rd_addr (seq_regs_desc_rd_addr),
      .regs_seq_desc_rd_data (regs_seq_desc_rd_data),
      .seq_regs_evt          (seq_regs_evt),
      .seq_regs_err          (seq_regs_err),
      .seq_regs_idle         (seq_regs_idle),
      .seq_ldpc_issue_valid  (seq_ldpc_issue_valid),
      .seq_ldpc_issue        (seq_ldpc_issue),
      .seq_ldpc_squash       (seq_ldpc_squash),
      .ldpc_seq_wb_valid     (ldpc_seq_wb_valid),
      .ldpc_seq_wb           (ldpc_seq_wb)
  );

  mgz_ldpc #(
      .LANES(LANES)
  ) u_ldpc (
      .clk                 (clk),
      .rst_n               (core_rst_n),
      .seq_ldpc_issue_valid(seq_ldpc_issue_valid),
      .seq_ldpc_issue      (seq_ldpc_issue),
      .seq_ldpc_squash     (seq_ldpc_squash),
      .pool_ldpc_ft_data   (pool_ldpc_ft_data),
      .ldpc_seq_wb_valid   (ldpc_seq_wb_valid),
      .ldpc_seq_wb         (ldpc_seq_wb),
      .ldpc_pool_hd_valid  (ldpc_pool_hd_valid),
      .ldpc_pool_hd_subslot(ldpc_pool_hd_subslot),
      .ldpc_pool_hd_group  (ldpc_pool_hd_group),
      .ldpc_pool_hd_mask   (ldpc_pool_hd_mask),
      .ldpc_pool_hd_data   (ldpc_pool_hd_data)
  );

  mgz_bch #(
      .LANES    (LANES),
      .SLOTS    (SLOTS),
      .CHIEN_PAR(CHIEN_PAR)
  ) u_bch (
      .clk                   (clk),
      .rst_n                 (core_rst_n),
      .pool_bch_valid        (pool_bch_valid),
      .pool_bch_frame        (pool_bch_frame),
      .bch_pool_ready        (bch_pool_ready),
      .bch_pool_hd_rd_valid  (bch_pool_hd_rd_valid),
      .bch_pool_hd_rd_subslot(bch_pool_hd_rd_subslot),
      .bch_pool_hd_rd_group  (bch_pool_hd_rd_group),
      .pool_bch_hd_rd_ready  (pool_bch_hd_rd_ready),
      .pool_bch_hd_rd_data   (pool_bch_hd_rd_data),
      .bch_pool_result_valid (bch_pool_result_valid),
      .bch_pool_result       (bch_pool_result),
      .bch_regs_evt          (bch_regs_evt),
      .out_bch_req_valid     (out_bch_req_valid),
      .out_bch_req           (out_bch_req),
      .bch_out_req_ready     (bch_out_req_ready),
      .bch_out_valid         (bch_out_valid),
      .bch_out_data          (bch_out_data),
      .bch_out_last          (bch_out_last),
      .out_bch_ready         (out_bch_ready)
  );

  mgz_out #(
      .STREAMS(STREAMS)
  ) u_out (
      .clk                  (clk),
      .rst_n                (core_rst_n),
      .m_axi_awid           (m_axi_awid),
      .m_axi_awaddr         (m_axi_awaddr),
      .m_axi_awlen          (m_axi_awlen),
      .m_axi_awsize         (m_axi_awsize),
      .m_axi_awburst        (m_axi_awburst),
      .m_axi_awcache        (m_axi_awcache),
      .m_axi_awprot         (m_axi_awprot),
      .m_axi_awvalid        (m_axi_awvalid),
      .m_axi_awready        (m_axi_awready),
      .m_axi_wdata          (m_axi_wdata),
      .m_axi_wstrb          (m_axi_wstrb),
      .m_axi_wlast          (m_axi_wlast),
      .m_axi_wvalid         (m_axi_wvalid),
      .m_axi_wready         (m_axi_wready),
      .m_axi_bid            (m_axi_bid),
      .m_axi_bresp          (m_axi_bresp),
      .m_axi_bvalid         (m_axi_bvalid),
      .m_axi_bready         (m_axi_bready),
      .regs_all_global_cfg  (regs_all_global_cfg),
      .regs_all_stream_cfg  (regs_all_stream_cfg),
      .pool_out_head_valid  (pool_out_head_valid),
      .pool_out_head        (pool_out_head),
      .out_pool_pop_valid   (out_pool_pop_valid),
      .out_pool_pop_stream  (out_pool_pop_stream),
      .out_pool_free_valid  (out_pool_free_valid),
      .out_pool_free_subslot(out_pool_free_subslot),
      .out_bch_req_valid    (out_bch_req_valid),
      .out_bch_req          (out_bch_req),
      .bch_out_req_ready    (bch_out_req_ready),
      .bch_out_valid        (bch_out_valid),
      .bch_out_data         (bch_out_data),
      .bch_out_last         (bch_out_last),
      .out_bch_ready        (out_bch_ready),
      .out_regs_wr_index    (out_regs_wr_index),
      .out_regs_complete    (out_regs_complete),
      .out_regs_evt         (out_regs_evt),
      .out_regs_err         (out_regs_err),
      .out_regs_idle        (out_regs_idle)
  );

endmodule
