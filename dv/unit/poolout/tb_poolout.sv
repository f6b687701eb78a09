module tb_poolout
  import mgz_pkg::*;
#(
    parameter int unsigned STREAMS = 8,
    parameter int unsigned SLOTS   = 6
);

  localparam int unsigned SUBSLOTS = 4 * SLOTS;
  localparam int unsigned QUOTA_MAX = SLOTS - 1;
  localparam int unsigned WATCHDOG_CYCLES = 400000;
  localparam int unsigned RING_SIZE = 5;
  localparam logic [AXI_ADDR_W-1:0] RING_BASE = 40'h12_3400_0000;
  localparam int unsigned GROUP_RANDOM_WORDS = (CIRC_SIZE * LLR_W + 31) / 32;
  localparam int unsigned LANE_RANDOM_WORDS = (CIRC_SIZE + 31) / 32;

  typedef enum int {
    PLAN_GOOD,
    PLAN_BITDI_ERROR,
    PLAN_SEQ_ERROR,
    PLAN_ABORT,
    PLAN_BYPASS,
    PLAN_LOST,
    PLAN_BCH_FAIL
  } plan_e;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #1 clk = ~clk;

  // configuration, driven by the bench in place of the register block
  mgz_global_cfg_t global_cfg;
  mgz_stream_cfg_t [STREAMS-1:0] stream_cfg;

  // cell input side
  logic alloc_valid;
  mgz_alloc_req_t alloc_req;
  logic alloc_ready;
  logic alloc_rsp_valid;
  mgz_alloc_rsp_t alloc_rsp;
  logic [STREAMS-1:0] stream_room;
  logic chunk_valid;
  mgz_chunk_t chunk;
  logic chunk_ready;

  // decoder side
  logic seq_valid;
  mgz_slot_frame_t seq_frame;
  logic seq_ready;
  logic slot_free;
  logic ft_valid;
  logic ft_read;
  logic [SUBSLOT_W-1:0] ft_subslot;
  logic [GROUP_W-1:0] ft_group;
  logic [CIRC_SIZE*LLR_W-1:0] ft_data;
  logic hd_valid;
  logic [SUBSLOT_W-1:0] hd_subslot;
  logic [GROUP_W-1:0] hd_group;
  logic [HD_WORDS-1:0] hd_mask;
  logic [CIRC_SIZE-1:0] hd_data;
  logic decoded_valid;
  mgz_decoded_t decoded;

  // bch side
  logic bch_valid;
  mgz_slot_frame_t bch_frame;
  logic bch_ready;
  logic hd_rd_valid;
  logic [SUBSLOT_W-1:0] hd_rd_subslot;
  logic [GROUP_W-1:0] hd_rd_group;
  logic hd_rd_ready;
  logic [CIRC_SIZE-1:0] hd_rd_data;
  logic result_valid;
  mgz_bch_result_t result;
  logic corr_req_valid;
  mgz_correct_req_t corr_req;
  logic corr_req_ready;
  logic corr_valid;
  logic [CIRC_SIZE-1:0] corr_data;
  logic corr_last;
  logic corr_ready;

  // pool to out
  logic [STREAMS-1:0] head_valid;
  mgz_done_t head;
  logic pop_valid;
  logic [STREAM_W-1:0] pop_stream;
  logic free_valid;
  logic [SUBSLOT_W-1:0] free_subslot;

  // registers side
  mgz_bank_use_t bank_release;
  logic rb_valid;
  mgz_readback_req_t rb_req;
  logic rb_ready;
  logic rb_rvalid;
  logic [31:0] rb_rdata;
  logic [STREAMS-1:0] stream_busy;
  logic pool_idle;
  logic [STREAMS-1:0][INDEX_W-1:0] wr_index;
  logic [STREAMS-1:0] complete;
  mgz_stat_evt_t evt;
  mgz_err_t out_err;
  logic out_idle;

  // memory side
  logic [AXI_ID_W-1:0] awid;
  logic [AXI_ADDR_W-1:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic [3:0] awcache;
  logic [2:0] awprot;
  logic awvalid;
  logic awready;
  logic [AXI_DATA_W-1:0] wdata;
  logic [AXI_DATA_W/8-1:0] wstrb;
  logic wlast;
  logic wvalid;
  logic wready;
  logic [AXI_ID_W-1:0] bid;
  logic [1:0] bresp;
  logic bvalid;
  logic bready;

  mgz_pool #(
      .STREAMS(STREAMS),
      .SLOTS  (SLOTS),
      .LANES  (360)
  ) u_pool (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .regs_all_global_cfg        (global_cfg),
      .regs_all_stream_cfg        (stream_cfg),
      .cellin_pool_alloc_valid    (alloc_valid),
      .cellin_pool_alloc_req      (alloc_req),
      .pool_cellin_alloc_ready    (alloc_ready),
      .pool_cellin_alloc_rsp_valid(alloc_rsp_valid),
      .pool_cellin_alloc_rsp      (alloc_rsp),
      .pool_cellin_stream_room    (stream_room),
      .bitdi_pool_valid           (chunk_valid),
      .bitdi_pool_chunk           (chunk),
      .pool_bitdi_ready           (chunk_ready),
      .pool_seq_valid             (seq_valid),
      .pool_seq_frame             (seq_frame),
      .seq_pool_ready             (seq_ready),
      .pool_seq_slot_free         (slot_free),
      .seq_pool_ft_valid          (ft_valid),
      .seq_pool_ft_read           (ft_read),
      .seq_pool_ft_subslot        (ft_subslot),
      .seq_pool_ft_group          (ft_group),
      .pool_ldpc_ft_data          (ft_data),
      .ldpc_pool_hd_valid         (hd_valid),
      .ldpc_pool_hd_subslot       (hd_subslot),
      .ldpc_pool_hd_group         (hd_group),
      .ldpc_pool_hd_mask          (hd_mask),
      .ldpc_pool_hd_data          (hd_data),
      .seq_pool_decoded_valid     (decoded_valid),
      .seq_pool_decoded           (decoded),
      .pool_bch_valid             (bch_valid),
      .pool_bch_frame             (bch_frame),
      .bch_pool_ready             (bch_ready),
      .bch_pool_hd_rd_valid       (hd_rd_valid),
      .bch_pool_hd_rd_subslot     (hd_rd_subslot),
      .bch_pool_hd_rd_group       (hd_rd_group),
      .pool_bch_hd_rd_ready       (hd_rd_ready),
      .pool_bch_hd_rd_data        (hd_rd_data),
      .bch_pool_result_valid      (result_valid),
      .bch_pool_result            (result),
      .pool_out_head_valid        (head_valid),
      .pool_out_head              (head),
      .out_pool_pop_valid         (pop_valid),
      .out_pool_pop_stream        (pop_stream),
      .out_pool_free_valid        (free_valid),
      .out_pool_free_subslot      (free_subslot),
      .pool_regs_bank_release     (bank_release),
      .regs_pool_rb_valid         (rb_valid),
      .regs_pool_rb_req           (rb_req),
      .pool_regs_rb_ready         (rb_ready),
      .pool_regs_rb_rvalid        (rb_rvalid),
      .pool_regs_rb_rdata         (rb_rdata),
      .pool_regs_stream_busy      (stream_busy),
      .pool_regs_idle             (pool_idle)
  );

  mgz_out #(
      .STREAMS(STREAMS)
  ) u_out (
      .clk                  (clk),
      .rst_n                (rst_n),
      .m_axi_awid           (awid),
      .m_axi_awaddr         (awaddr),
      .m_axi_awlen          (awlen),
      .m_axi_awsize         (awsize),
      .m_axi_awburst        (awburst),
      .m_axi_awcache        (awcache),
      .m_axi_awprot         (awprot),
      .m_axi_awvalid        (awvalid),
      .m_axi_awready        (awready),
      .m_axi_wdata          (wdata),
      .m_axi_wstrb          (wstrb),
      .m_axi_wlast          (wlast),
      .m_axi_wvalid         (wvalid),
      .m_axi_wready         (wready),
      .m_axi_bid            (bid),
      .m_axi_bresp          (bresp),
      .m_axi_bvalid         (bvalid),
      .m_axi_bready         (bready),
      .regs_all_global_cfg  (global_cfg),
      .regs_all_stream_cfg  (stream_cfg),
      .pool_out_head_valid  (head_valid),
      .pool_out_head        (head),
      .out_pool_pop_valid   (pop_valid),
      .out_pool_pop_stream  (pop_stream),
      .out_pool_free_valid  (free_valid),
      .out_pool_free_subslot(free_subslot),
      .out_bch_req_valid    (corr_req_valid),
      .out_bch_req          (corr_req),
      .bch_out_req_ready    (corr_req_ready),
      .bch_out_valid        (corr_valid),
      .bch_out_data         (corr_data),
      .bch_out_last         (corr_last),
      .out_bch_ready        (corr_ready),
      .out_regs_wr_index    (wr_index),
      .out_regs_complete    (complete),
      .out_regs_evt         (evt),
      .out_regs_err         (out_err),
      .out_regs_idle        (out_idle)
  );

  `include "tb_poolout_model.svh"
  `include "tb_poolout_agents.svh"
  `include "tb_poolout_tests.svh"

endmodule
