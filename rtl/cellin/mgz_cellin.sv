module mgz_cellin
  import mgz_pkg::*;
  import mgz_cellin_pkg::*;
#(
    parameter int unsigned STREAMS = 8,
    // slot accounting is the pool's, the parameter keeps the unit ports alike
    // verilator lint_off UNUSEDPARAM
    parameter int unsigned SLOTS   = 6
    // verilator lint_on UNUSEDPARAM
) (
    input logic clk,
    input logic rst_n,
    input logic sat_clk,
    input logic sat_rst_n,
    input logic [31:0] s_axis_tdata,
    input logic [SAT_TUSER_W-1:0] s_axis_tuser,
    input logic s_axis_tvalid,
    output logic s_axis_tready,
    output logic [AXI_ID_W-1:0] m_axi_arid,
    output logic [AXI_ADDR_W-1:0] m_axi_araddr,
    output logic [7:0] m_axi_arlen,
    output logic [2:0] m_axi_arsize,
    output logic [1:0] m_axi_arburst,
    output logic [3:0] m_axi_arcache,
    output logic [2:0] m_axi_arprot,
    output logic m_axi_arvalid,
    input logic m_axi_arready,
    input logic [AXI_ID_W-1:0] m_axi_rid,
    input logic [AXI_DATA_W-1:0] m_axi_rdata,
    input logic [1:0] m_axi_rresp,
    input logic m_axi_rlast,
    input logic m_axi_rvalid,
    output logic m_axi_rready,
    input mgz_global_cfg_t regs_all_global_cfg,
    input mgz_stream_cfg_t [STREAMS-1:0] regs_all_stream_cfg,
    output logic [CODE_W-1:0] cellin_regs_code_slot,
    input mgz_code_hdr_t regs_cellin_code_hdr,
    input logic regs_cellin_code_bank,
    output logic [TSET_W-1:0] cellin_regs_table_set,
    input logic regs_cellin_table_bank,
    output logic [MODCOD_W-1:0] cellin_regs_modcod,
    input mgz_modcod_entry_t regs_cellin_modcod_entry,
    output logic cellin_regs_tbl_rd_valid,
    output logic [TSET_W+TWORD_W:0] cellin_regs_tbl_rd_addr,
    input logic [31:0] regs_cellin_tbl_rd_data,
    output mgz_bank_use_t cellin_regs_bank_admit,
    output logic [STREAMS-1:0][INDEX_W-1:0] cellin_regs_desc_rd_index,
    output logic [STREAMS-1:0][INDEX_W-1:0] cellin_regs_next_index,
    output logic cellin_regs_sat_reset,
    output logic [STREAMS-1:0] cellin_regs_ring_error,
    output logic [STREAMS-1:0] cellin_regs_stream_busy,
    output logic cellin_regs_idle,
    output mgz_stat_evt_t [1:0] cellin_regs_evt,
    output mgz_err_t cellin_regs_err,
    output logic cellin_pool_alloc_valid,
    output mgz_alloc_req_t cellin_pool_alloc_req,
    input logic pool_cellin_alloc_ready,
    input logic pool_cellin_alloc_rsp_valid,
    input mgz_alloc_rsp_t pool_cellin_alloc_rsp,
    input logic [STREAMS-1:0] pool_cellin_stream_room,
    output logic cellin_demap_valid,
    output mgz_cell_beat_t cellin_demap_beat,
    input logic demap_cellin_cell_room,
    input logic demap_cellin_gap_room
);

  // satellite side
  logic sat_head_valid;
  mgz_cellin_sat_entry_t sat_head;
  logic sat_head_pop;
  logic sat_reset;
  logic sat_fifo_empty;

  // admission
  logic sat_admit_req;
  mgz_cellin_sat_req_t sat_admit_req_data;
  logic admit_sat_done;
  logic mem_admit_req;
  mgz_cellin_mem_req_t mem_admit_req_data;
  logic admit_mem_done;
  mgz_cellin_grant_t admit_lane_grant;
  logic admit_tbl_rd_req;
  logic [TSET_W+TWORD_W:0] admit_tbl_rd_addr;
  mgz_stat_evt_t admit_evt;
  logic admit_sat_drop;
  logic admit_sat_protocol;
  // next frame index of every stream, waiting for a register port
  // verilator lint_off UNUSEDSIGNAL
  // verilator lint_on UNUSEDSIGNAL
  logic admit_idle;

  // satellite lane
  logic sat_push;
  mgz_beat_e sat_push_kind;
  logic sat_push_last;
  logic [BEAT_PAYLOAD_W-1:0] sat_push_payload;
  logic sat_push_ready;
  logic sat_tbl_start;
  logic [TSET_W-1:0] sat_tbl_set;
  logic sat_tbl_bank;
  logic sat_tbl_busy;
  mgz_stat_evt_t sat_evt;
  logic sat_lane_drop;
  logic sat_lane_protocol;
  logic [STREAMS-1:0] sat_stream_busy;
  logic sat_lane_idle;

  // memory lane
  logic ring_ar_req;
  logic [AXI_ADDR_W-1:0] ring_ar_addr;
  logic ring_ar_grant;
  logic ring_r_valid;
  logic cells_ring_ready;
  logic ring_cells_start;
  mgz_cellin_grant_t ring_cells_grant;
  logic [AXI_ADDR_W-1:0] ring_cells_addr;
  logic desc_read_error;
  logic [STREAMS-1:0] ring_stream_busy;
  logic ring_idle;
  logic cells_ar_req;
  logic [AXI_ADDR_W-1:0] cells_ar_addr;
  logic [7:0] cells_ar_len;
  logic cells_ar_grant;
  logic cells_r_valid;
  logic mem_push;
  mgz_beat_e mem_push_kind;
  logic mem_push_last;
  logic [BEAT_PAYLOAD_W-1:0] mem_push_payload;
  logic mem_push_ready;
  logic mem_tbl_start;
  logic [TSET_W-1:0] mem_tbl_set;
  logic mem_tbl_bank;
  logic mem_tbl_busy;
  logic cell_read_error;
  logic [STREAMS-1:0] cells_stream_busy;
  logic cells_idle;

  // lane outputs and the shared table port
  logic sat_tbl_rd_req;
  logic [TSET_W+TWORD_W:0] sat_tbl_rd_addr;
  logic sat_tbl_rd_grant;
  logic mem_tbl_rd_req;
  logic [TSET_W+TWORD_W:0] mem_tbl_rd_addr;
  logic mem_tbl_rd_grant;
  logic sat_out_valid;
  mgz_cell_beat_t sat_out_beat;
  logic sat_out_ready;
  logic sat_out_empty;
  logic mem_out_valid;
  mgz_cell_beat_t mem_out_beat;
  logic mem_out_ready;
  logic mem_out_empty;

  logic select_sat;
  logic held_mem_q;

  // read address register
  logic arvalid_q;
  logic [AXI_ID_W-1:0] arid_q;
  logic [AXI_ADDR_W-1:0] araddr_q;
  logic [7:0] arlen_q;
  logic ar_load;
  logic rready_q;

  mgz_cellin_sat_fifo u_sat_fifo (
      .clk                 (clk),
      .rst_n               (rst_n),
      .sat_clk             (sat_clk),
      .sat_rst_n           (sat_rst_n),
      .s_axis_tdata        (s_axis_tdata),
      .s_axis_tuser        (s_axis_tuser),
      .s_axis_tvalid       (s_axis_tvalid),
      .s_axis_tready       (s_axis_tready),
      .fifo_lane_head_valid(sat_head_valid),
      .fifo_lane_head      (sat_head),
      .lane_fifo_pop       (sat_head_pop),
      .fifo_lane_sat_reset (sat_reset),
      .fifo_lane_empty     (sat_fifo_empty)
  );

  assign cellin_regs_sat_reset = sat_reset;

  mgz_cellin_sat_lane #(
      .STREAMS(STREAMS)
  ) u_sat_lane (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .regs_all_global_cfg   (regs_all_global_cfg),
      .fifo_lane_head_valid  (sat_head_valid),
      .fifo_lane_head        (sat_head),
      .lane_fifo_pop         (sat_head_pop),
      .fifo_lane_sat_reset   (sat_reset),
      .sat_admit_req         (sat_admit_req),
      .sat_admit_req_data    (sat_admit_req_data),
      .admit_sat_done        (admit_sat_done),
      .admit_lane_grant      (admit_lane_grant),
      .lane_out_push         (sat_push),
      .lane_out_kind         (sat_push_kind),
      .lane_out_last         (sat_push_last),
      .lane_out_payload      (sat_push_payload),
      .out_lane_push_ready   (sat_push_ready),
      .lane_out_tbl_start    (sat_tbl_start),
      .lane_out_tbl_set      (sat_tbl_set),
      .lane_out_tbl_bank     (sat_tbl_bank),
      .out_lane_tbl_busy     (sat_tbl_busy),
      .lane_regs_evt         (sat_evt),
      .lane_regs_sat_drop    (sat_lane_drop),
      .lane_regs_sat_protocol(sat_lane_protocol),
      .lane_regs_stream_busy (sat_stream_busy),
      .lane_idle             (sat_lane_idle)
  );

  mgz_cellin_admit #(
      .STREAMS(STREAMS)
  ) u_admit (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .regs_all_global_cfg       (regs_all_global_cfg),
      .regs_all_stream_cfg       (regs_all_stream_cfg),
      .sat_admit_req             (sat_admit_req),
      .sat_admit_req_data        (sat_admit_req_data),
      .admit_sat_done            (admit_sat_done),
      .mem_admit_req             (mem_admit_req),
      .mem_admit_req_data        (mem_admit_req_data),
      .admit_mem_done            (admit_mem_done),
      .admit_lane_grant          (admit_lane_grant),
      .admit_regs_code_slot      (cellin_regs_code_slot),
      .regs_admit_code_hdr       (regs_cellin_code_hdr),
      .regs_admit_code_bank      (regs_cellin_code_bank),
      .admit_regs_table_set      (cellin_regs_table_set),
      .regs_admit_table_bank     (regs_cellin_table_bank),
      .admit_regs_modcod         (cellin_regs_modcod),
      .regs_admit_modcod_entry   (regs_cellin_modcod_entry),
      .admit_regs_tbl_rd_req     (admit_tbl_rd_req),
      .admit_regs_tbl_rd_addr    (admit_tbl_rd_addr),
      .regs_admit_tbl_rd_data    (regs_cellin_tbl_rd_data),
      .admit_regs_bank_admit     (cellin_regs_bank_admit),
      .admit_pool_alloc_valid    (cellin_pool_alloc_valid),
      .admit_pool_alloc_req      (cellin_pool_alloc_req),
      .pool_admit_alloc_ready    (pool_cellin_alloc_ready),
      .pool_admit_alloc_rsp_valid(pool_cellin_alloc_rsp_valid),
      .pool_admit_alloc_rsp      (pool_cellin_alloc_rsp),
      .admit_regs_evt            (admit_evt),
      .admit_regs_sat_drop       (admit_sat_drop),
      .admit_regs_sat_protocol   (admit_sat_protocol),
      .admit_regs_next_index     (cellin_regs_next_index),
      .admit_idle                (admit_idle)
  );

  mgz_cellin_mem_ring #(
      .STREAMS(STREAMS)
  ) u_mem_ring (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .regs_all_global_cfg      (regs_all_global_cfg),
      .regs_all_stream_cfg      (regs_all_stream_cfg),
      .pool_ring_stream_room    (pool_cellin_stream_room),
      .ring_ar_req              (ring_ar_req),
      .ring_ar_addr             (ring_ar_addr),
      .ar_ring_grant            (ring_ar_grant),
      .r_ring_valid             (ring_r_valid),
      .r_ring_data              (m_axi_rdata),
      .r_ring_resp              (m_axi_rresp),
      .r_ring_last              (m_axi_rlast),
      .mem_admit_req            (mem_admit_req),
      .mem_admit_req_data       (mem_admit_req_data),
      .admit_mem_done           (admit_mem_done),
      .admit_lane_grant         (admit_lane_grant),
      .cells_ring_ready         (cells_ring_ready),
      .ring_cells_start         (ring_cells_start),
      .ring_cells_grant         (ring_cells_grant),
      .ring_cells_addr          (ring_cells_addr),
      .ring_regs_desc_rd_index  (cellin_regs_desc_rd_index),
      .ring_regs_ring_error     (cellin_regs_ring_error),
      .ring_regs_desc_read_error(desc_read_error),
      .ring_regs_stream_busy    (ring_stream_busy),
      .ring_idle                (ring_idle)
  );

  mgz_cellin_mem_cells #(
      .STREAMS(STREAMS)
  ) u_mem_cells (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .cells_ring_ready          (cells_ring_ready),
      .ring_cells_start          (ring_cells_start),
      .ring_cells_grant          (ring_cells_grant),
      .ring_cells_addr           (ring_cells_addr),
      .cells_ar_req              (cells_ar_req),
      .cells_ar_addr             (cells_ar_addr),
      .cells_ar_len              (cells_ar_len),
      .ar_cells_grant            (cells_ar_grant),
      .r_cells_valid             (cells_r_valid),
      .r_cells_data              (m_axi_rdata),
      .r_cells_resp              (m_axi_rresp),
      .lane_out_push             (mem_push),
      .lane_out_kind             (mem_push_kind),
      .lane_out_last             (mem_push_last),
      .lane_out_payload          (mem_push_payload),
      .out_lane_push_ready       (mem_push_ready),
      .lane_out_tbl_start        (mem_tbl_start),
      .lane_out_tbl_set          (mem_tbl_set),
      .lane_out_tbl_bank         (mem_tbl_bank),
      .out_lane_tbl_busy         (mem_tbl_busy),
      .cells_regs_cell_read_error(cell_read_error),
      .cells_regs_stream_busy    (cells_stream_busy),
      .cells_idle                (cells_idle)
  );

  // table port, the admission read first, then the satellite lane
  assign sat_tbl_rd_grant = sat_tbl_rd_req && !admit_tbl_rd_req;
  assign mem_tbl_rd_grant = mem_tbl_rd_req && !admit_tbl_rd_req && !sat_tbl_rd_req;
  assign cellin_regs_tbl_rd_valid = admit_tbl_rd_req || sat_tbl_rd_req || mem_tbl_rd_req;
  assign cellin_regs_tbl_rd_addr = admit_tbl_rd_req ? admit_tbl_rd_addr
      : (sat_tbl_rd_req ? sat_tbl_rd_addr : mem_tbl_rd_addr);

  mgz_cellin_lane_out #(
      .LANE(LANE_SAT)
  ) u_sat_out (
      .clk                  (clk),
      .rst_n                (rst_n),
      .lane_out_push        (sat_push),
      .lane_out_kind        (sat_push_kind),
      .lane_out_last        (sat_push_last),
      .lane_out_payload     (sat_push_payload),
      .out_lane_push_ready  (sat_push_ready),
      .lane_out_tbl_start   (sat_tbl_start),
      .lane_out_tbl_set     (sat_tbl_set),
      .lane_out_tbl_bank    (sat_tbl_bank),
      .out_lane_tbl_busy    (sat_tbl_busy),
      .out_regs_tbl_rd_req  (sat_tbl_rd_req),
      .out_regs_tbl_rd_addr (sat_tbl_rd_addr),
      .regs_out_tbl_rd_grant(sat_tbl_rd_grant),
      .regs_out_tbl_rd_data (regs_cellin_tbl_rd_data),
      .out_demap_valid      (sat_out_valid),
      .out_demap_beat       (sat_out_beat),
      .demap_out_ready      (sat_out_ready),
      .out_lane_empty       (sat_out_empty)
  );

  mgz_cellin_lane_out #(
      .LANE(LANE_MEM)
  ) u_mem_out (
      .clk                  (clk),
      .rst_n                (rst_n),
      .lane_out_push        (mem_push),
      .lane_out_kind        (mem_push_kind),
      .lane_out_last        (mem_push_last),
      .lane_out_payload     (mem_push_payload),
      .out_lane_push_ready  (mem_push_ready),
      .lane_out_tbl_start   (mem_tbl_start),
      .lane_out_tbl_set     (mem_tbl_set),
      .lane_out_tbl_bank    (mem_tbl_bank),
      .out_lane_tbl_busy    (mem_tbl_busy),
      .out_regs_tbl_rd_req  (mem_tbl_rd_req),
      .out_regs_tbl_rd_addr (mem_tbl_rd_addr),
      .regs_out_tbl_rd_grant(mem_tbl_rd_grant),
      .regs_out_tbl_rd_data (regs_cellin_tbl_rd_data),
      .out_demap_valid      (mem_out_valid),
      .out_demap_beat       (mem_out_beat),
      .demap_out_ready      (mem_out_ready),
      .out_lane_empty       (mem_out_empty)
  );

  // Demapper port, the satellite lane first, but a beat once offered stays
  // until it is taken. A header is followed by its first two table words at
  // once. The bit deinterleaver may hold a header while the column-row frame
  // before it on the same lane leaves its delay line, and then refuses the
  // second beat behind the header, which must therefore not be a cell of
  // the other lane.
  logic [HEADER_RUN_W-1:0] run_left_q;
  logic run_sat_q;
  logic run_active;
  logic beat_take;

  // The demapper takes a header or table beat on its gap flag and any other
  // beat on its cell flag. Each lane picks its flag from its own head, so
  // the pick runs beside the lane selection and not behind the beat mux.
  logic sat_out_gap;
  logic mem_out_gap;
  logic sat_out_room;
  logic mem_out_room;
  logic offered_room;

  assign sat_out_gap = sat_out_beat.kind == BEAT_HDR || sat_out_beat.kind == BEAT_TBL;
  assign mem_out_gap = mem_out_beat.kind == BEAT_HDR || mem_out_beat.kind == BEAT_TBL;
  assign sat_out_room = sat_out_gap ? demap_cellin_gap_room : demap_cellin_cell_room;
  assign mem_out_room = mem_out_gap ? demap_cellin_gap_room : demap_cellin_cell_room;

  assign run_active = run_left_q != '0;
  assign select_sat = run_active ? run_sat_q : !held_mem_q && sat_out_valid;
  assign cellin_demap_valid = run_active ? (run_sat_q ? sat_out_valid : mem_out_valid) :
      sat_out_valid || mem_out_valid;
  assign cellin_demap_beat = select_sat ? sat_out_beat : mem_out_beat;
  assign sat_out_ready = sat_out_room && select_sat;
  assign mem_out_ready = mem_out_room && !select_sat;
  assign offered_room = select_sat ? sat_out_room : mem_out_room;
  assign beat_take = cellin_demap_valid && offered_room;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_mem_q <= 1'b0;
      run_left_q <= '0;
      run_sat_q  <= 1'b0;
    end else begin
      held_mem_q <= !select_sat && mem_out_valid && !mem_out_room;
      if (beat_take && cellin_demap_beat.kind == BEAT_HDR) begin
        run_left_q <= HEADER_RUN_W'(HEADER_RUN - 1);
        run_sat_q  <= select_sat;
      end else if (beat_take && run_active) begin
        run_left_q <= run_left_q - 1'b1;
      end
    end
  end

  // read address channel, descriptors before cells
  assign ar_load = !arvalid_q || m_axi_arready;
  assign ring_ar_grant = ar_load && ring_ar_req;
  assign cells_ar_grant = ar_load && cells_ar_req && !ring_ar_req;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arvalid_q <= 1'b0;
      arid_q    <= '0;
      araddr_q  <= '0;
      arlen_q   <= '0;
      rready_q  <= 1'b0;
    end else begin
      rready_q <= 1'b1;
      if (ar_load) begin
        arvalid_q <= ring_ar_req || cells_ar_req;
        if (ring_ar_req) begin
          arid_q   <= AXI_ID_W'(0);
          araddr_q <= ring_ar_addr;
          arlen_q  <= 8'd1;
        end else if (cells_ar_req) begin
          arid_q   <= AXI_ID_W'(1);
          araddr_q <= cells_ar_addr;
          arlen_q  <= cells_ar_len;
        end
      end
    end
  end

  assign m_axi_arid = arid_q;
  assign m_axi_araddr = araddr_q;
  assign m_axi_arlen = arlen_q;
  assign m_axi_arsize = 3'd4;
  assign m_axi_arburst = 2'b01;
  assign m_axi_arcache = 4'b0011;
  assign m_axi_arprot = 3'b000;
  assign m_axi_arvalid = arvalid_q;
  assign m_axi_rready = rready_q;

  // read data, returned in order per id
  assign ring_r_valid = m_axi_rvalid && rready_q && (m_axi_rid == AXI_ID_W'(0));
  assign cells_r_valid = m_axi_rvalid && rready_q && (m_axi_rid == AXI_ID_W'(1));

  // status towards the registers
  always_comb begin
    cellin_regs_evt[0] = sat_evt;
    cellin_regs_evt[1] = admit_evt;
    cellin_regs_err = '0;
    cellin_regs_err.sat_drop = sat_lane_drop || admit_sat_drop;
    cellin_regs_err.sat_protocol = sat_lane_protocol || admit_sat_protocol;
    cellin_regs_err.cell_read = cell_read_error;
    cellin_regs_err.desc_read = desc_read_error;
  end

  assign cellin_regs_stream_busy = sat_stream_busy | ring_stream_busy | cells_stream_busy;
  assign cellin_regs_idle = sat_fifo_empty && sat_lane_idle && admit_idle && ring_idle
      && cells_idle && sat_out_empty && mem_out_empty && !arvalid_q;

endmodule
