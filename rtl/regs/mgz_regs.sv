module mgz_regs
  import mgz_pkg::*;
  import mgz_regs_pkg::*;
#(
    parameter int unsigned STREAMS = 8,
    parameter int unsigned SLOTS = 6,
    parameter int unsigned LANES = 360,
    parameter int unsigned CHIEN_PAR = 90
) (
    input logic clk,
    input logic rst_n,
    input logic [REG_ADDR_W-1:0] s_axil_awaddr,
    input logic [2:0] s_axil_awprot,
    input logic s_axil_awvalid,
    output logic s_axil_awready,
    input logic [31:0] s_axil_wdata,
    input logic [3:0] s_axil_wstrb,
    input logic s_axil_wvalid,
    output logic s_axil_wready,
    output logic [1:0] s_axil_bresp,
    output logic s_axil_bvalid,
    input logic s_axil_bready,
    input logic [REG_ADDR_W-1:0] s_axil_araddr,
    input logic [2:0] s_axil_arprot,
    input logic s_axil_arvalid,
    output logic s_axil_arready,
    output logic [31:0] s_axil_rdata,
    output logic [1:0] s_axil_rresp,
    output logic s_axil_rvalid,
    input logic s_axil_rready,
    output mgz_global_cfg_t regs_all_global_cfg,
    output mgz_stream_cfg_t [STREAMS-1:0] regs_all_stream_cfg,
    input logic [CODE_W-1:0] cellin_regs_code_slot,
    output mgz_code_hdr_t regs_cellin_code_hdr,
    output logic regs_cellin_code_bank,
    input logic [TSET_W-1:0] cellin_regs_table_set,
    output logic regs_cellin_table_bank,
    input logic [MODCOD_W-1:0] cellin_regs_modcod,
    output mgz_modcod_entry_t regs_cellin_modcod_entry,
    input logic cellin_regs_tbl_rd_valid,
    input logic [TSET_W+TWORD_W:0] cellin_regs_tbl_rd_addr,
    output logic [31:0] regs_cellin_tbl_rd_data,
    input mgz_bank_use_t cellin_regs_bank_admit,
    input mgz_bank_use_t pool_regs_bank_release,
    input logic [STREAMS-1:0][INDEX_W-1:0] cellin_regs_desc_rd_index,
    input logic [STREAMS-1:0][INDEX_W-1:0] cellin_regs_next_index,
    input logic cellin_regs_sat_reset,
    input logic [STREAMS-1:0] cellin_regs_ring_error,
    input logic [STREAMS-1:0] cellin_regs_stream_busy,
    input logic cellin_regs_idle,
    input mgz_stat_evt_t [1:0] cellin_regs_evt,
    input mgz_err_t cellin_regs_err,
    input mgz_err_t bitdi_regs_err,
    input logic seq_regs_desc_rd_valid,
    input logic [DESC_ADDR_W-1:0] seq_regs_desc_rd_addr,
    output mgz_desc_t regs_seq_desc_rd_data,
    input mgz_stat_evt_t [1:0] seq_regs_evt,
    input mgz_err_t seq_regs_err,
    input logic seq_regs_idle,
    input mgz_stat_evt_t bch_regs_evt,
    input logic [STREAMS-1:0][INDEX_W-1:0] out_regs_wr_index,
    input logic [STREAMS-1:0] out_regs_complete,
    input mgz_stat_evt_t out_regs_evt,
    input mgz_err_t out_regs_err,
    input logic out_regs_idle,
    output logic regs_pool_rb_valid,
    output mgz_readback_req_t regs_pool_rb_req,
    input logic pool_regs_rb_ready,
    input logic pool_regs_rb_rvalid,
    input logic [31:0] pool_regs_rb_rdata,
    input logic [STREAMS-1:0] pool_regs_stream_busy,
    input logic pool_regs_idle,
    output logic [STREAMS-1:0] irq_stream,
    output logic irq_error
);

  logic axil_regs_write;
  logic [WORD_ADDR_W-1:0] axil_regs_word;
  logic [31:0] axil_regs_wdata;
  mgz_regs_region_e axil_regs_region;
  logic axil_regs_decode;
  logic axil_regs_write_en;
  logic axil_regs_refused;
  logic axil_regs_mem_valid;
  logic regs_axil_refuse;
  logic [31:0] regs_axil_rdata;
  logic mem_axil_done;
  logic [31:0] mem_axil_rdata;

  logic [7:0] global_offset;
  logic global_write;
  logic code_commit;
  logic table_commit;
  logic hdr_write;
  logic modcod_write;
  logic [STREAM_W-1:0] stream_select;

  logic [31:0] bank_regs_rdata;
  logic [CODE_SLOTS-1:0] bank_regs_code_active;
  logic [TABLE_SETS-1:0] bank_regs_table_active;
  logic bank_regs_hdr_in_use;
  logic bank_regs_table_in_use;
  logic bank_regs_desc_in_use;

  logic ctrl_enable_q;
  mgz_err_t err_cause_q;
  mgz_err_t err_enable_q;
  mgz_err_t err_set;
  logic [31:0] refused_writes_q;
  logic refused_q;
  logic [GAP_TIMEOUT_W-1:0] sat_gap_timeout_q;
  mgz_readback_req_t rb_select_q;
  logic engine_idle_q;
  logic irq_error_q;
  logic [31:0] global_rdata;
  logic [31:0] global_rdata_q;

  mgz_stat_evt_t [EVT_SOURCES-1:0] unit_evt;
  mgz_stat_hit_t [EVT_SOURCES-1:0] unit_hit;
  mgz_stat_hit_t [EVT_SOURCES-1:0] unit_hit_q;
  logic [STREAMS-1:0][31:0] stream_rdata;
  logic [STREAMS-1:0] stream_irq;

  logic unused_inputs;

  // register slave
  mgz_regs_axil #(
      .STREAMS(STREAMS)
  ) u_axil (
      .clk                (clk),
      .rst_n              (rst_n),
      .s_axil_awaddr      (s_axil_awaddr),
      .s_axil_awvalid     (s_axil_awvalid),
      .s_axil_awready     (s_axil_awready),
      .s_axil_wdata       (s_axil_wdata),
      .s_axil_wstrb       (s_axil_wstrb),
      .s_axil_wvalid      (s_axil_wvalid),
      .s_axil_wready      (s_axil_wready),
      .s_axil_bresp       (s_axil_bresp),
      .s_axil_bvalid      (s_axil_bvalid),
      .s_axil_bready      (s_axil_bready),
      .s_axil_araddr      (s_axil_araddr),
      .s_axil_arvalid     (s_axil_arvalid),
      .s_axil_arready     (s_axil_arready),
      .s_axil_rdata       (s_axil_rdata),
      .s_axil_rresp       (s_axil_rresp),
      .s_axil_rvalid      (s_axil_rvalid),
      .s_axil_rready      (s_axil_rready),
      .axil_regs_write    (axil_regs_write),
      .axil_regs_word     (axil_regs_word),
      .axil_regs_wdata    (axil_regs_wdata),
      .axil_regs_region   (axil_regs_region),
      .axil_regs_decode   (axil_regs_decode),
      .axil_regs_write_en (axil_regs_write_en),
      .axil_regs_refused  (axil_regs_refused),
      .axil_regs_mem_valid(axil_regs_mem_valid),
      .regs_axil_refuse   (regs_axil_refuse),
      .regs_axil_rdata    (regs_axil_rdata),
      .mem_axil_done      (mem_axil_done),
      .mem_axil_rdata     (mem_axil_rdata),
      .axil_pool_rb_valid (regs_pool_rb_valid),
      .pool_axil_rb_ready (pool_regs_rb_ready),
      .pool_axil_rb_rvalid(pool_regs_rb_rvalid),
      .pool_axil_rb_rdata (pool_regs_rb_rdata)
  );

  // write strobes
  assign global_offset = {axil_regs_word[5:0], 2'b00};
  assign global_write = axil_regs_write_en && (axil_regs_region == REGION_GLOBAL);
  assign code_commit = global_write && (global_offset == GLB_CODE_COMMIT);
  assign table_commit = global_write && (global_offset == GLB_TABLE_COMMIT);
  assign hdr_write = axil_regs_write_en && (axil_regs_region == REGION_CODE_HDR);
  assign modcod_write = axil_regs_write_en && (axil_regs_region == REGION_MODCOD);
  assign stream_select = axil_regs_word[7+:STREAM_W];

  // writes to a bank in use, or to a descriptor range in use, are refused
  assign regs_axil_refuse = ((axil_regs_region == REGION_CODE_HDR) && bank_regs_hdr_in_use)
      || ((axil_regs_region == REGION_TABLE) && bank_regs_table_in_use)
      || ((axil_regs_region == REGION_DESC) && bank_regs_desc_in_use);

  // code slots, table-set banks and modcod map
  mgz_regs_bank u_bank (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .axil_regs_word          (axil_regs_word),
      .axil_regs_wdata         (axil_regs_wdata),
      .axil_regs_region        (axil_regs_region),
      .axil_regs_decode        (axil_regs_decode),
      .regs_bank_hdr_write     (hdr_write),
      .regs_bank_modcod_write  (modcod_write),
      .regs_bank_code_commit   (code_commit),
      .regs_bank_table_commit  (table_commit),
      .bank_regs_rdata         (bank_regs_rdata),
      .bank_regs_code_active   (bank_regs_code_active),
      .bank_regs_table_active  (bank_regs_table_active),
      .bank_regs_hdr_in_use    (bank_regs_hdr_in_use),
      .bank_regs_table_in_use  (bank_regs_table_in_use),
      .bank_regs_desc_in_use   (bank_regs_desc_in_use),
      .cellin_regs_code_slot   (cellin_regs_code_slot),
      .regs_cellin_code_hdr    (regs_cellin_code_hdr),
      .regs_cellin_code_bank   (regs_cellin_code_bank),
      .cellin_regs_table_set   (cellin_regs_table_set),
      .regs_cellin_table_bank  (regs_cellin_table_bank),
      .cellin_regs_modcod      (cellin_regs_modcod),
      .regs_cellin_modcod_entry(regs_cellin_modcod_entry),
      .cellin_regs_bank_admit  (cellin_regs_bank_admit),
      .pool_regs_bank_release  (pool_regs_bank_release)
  );

  // table sets and descriptor store
  mgz_regs_mem u_mem (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .axil_regs_mem_valid     (axil_regs_mem_valid),
      .axil_regs_write         (axil_regs_write),
      .axil_regs_word          (axil_regs_word),
      .axil_regs_wdata         (axil_regs_wdata),
      .axil_regs_region        (axil_regs_region),
      .mem_axil_done           (mem_axil_done),
      .mem_axil_rdata          (mem_axil_rdata),
      .cellin_regs_tbl_rd_valid(cellin_regs_tbl_rd_valid),
      .cellin_regs_tbl_rd_addr (cellin_regs_tbl_rd_addr),
      .regs_cellin_tbl_rd_data (regs_cellin_tbl_rd_data),
      .seq_regs_desc_rd_valid  (seq_regs_desc_rd_valid),
      .seq_regs_desc_rd_addr   (seq_regs_desc_rd_addr),
      .regs_seq_desc_rd_data   (regs_seq_desc_rd_data)
  );

  // global registers
  assign err_set = cellin_regs_err | bitdi_regs_err | seq_regs_err | out_regs_err
      | mgz_err_t'({axil_regs_refused});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_enable_q <= 1'b0;
      err_enable_q <= '0;
      sat_gap_timeout_q <= '0;
      rb_select_q <= '0;
    end else if (global_write) begin
      case (global_offset)
        GLB_CTRL: ctrl_enable_q <= axil_regs_wdata[0];
        GLB_ERR_ENABLE: err_enable_q <= axil_regs_wdata[ERR_CAUSES-1:0];
        GLB_SAT_GAP_TIMEOUT: sat_gap_timeout_q <= axil_regs_wdata[GAP_TIMEOUT_W-1:0];
        GLB_RB_SELECT: begin
          rb_select_q.word <= axil_regs_wdata[6:0];
          rb_select_q.group <= axil_regs_wdata[14:7];
          rb_select_q.subslot <= axil_regs_wdata[19:15];
          rb_select_q.hard_decisions <= axil_regs_wdata[24];
        end
        default: begin
        end
      endcase
    end
  end

  // a cause raised in the cycle of its clear stays set
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_cause_q <= '0;
    end else if (global_write && (global_offset == GLB_ERR_CAUSE)) begin
      err_cause_q <= (err_cause_q & ~mgz_err_t'(axil_regs_wdata[ERR_CAUSES-1:0])) | err_set;
    end else begin
      err_cause_q <= err_cause_q | err_set;
    end
  end

  // the refusal is registered before the count, as for the other counters
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refused_q        <= 1'b0;
      refused_writes_q <= '0;
    end else begin
      refused_q <= axil_regs_refused;
      if (refused_q) begin
        refused_writes_q <= refused_writes_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      engine_idle_q <= 1'b0;
      irq_error_q   <= 1'b0;
    end else begin
      engine_idle_q <= cellin_regs_idle && seq_regs_idle && pool_regs_idle && out_regs_idle;
      irq_error_q   <= |(err_cause_q & err_enable_q);
    end
  end

  always_comb begin
    global_rdata = '0;
    case (global_offset)
      GLB_ID: global_rdata = REGS_ID_VALUE;
      GLB_BUILD: global_rdata = {8'(CHIEN_PAR), 4'(SLOTS), 4'(STREAMS), 16'(LANES)};
      GLB_CTRL: global_rdata[0] = ctrl_enable_q;
      GLB_STATUS: global_rdata[1:0] = {cellin_regs_sat_reset, engine_idle_q};
      GLB_ERR_CAUSE: global_rdata[ERR_CAUSES-1:0] = err_cause_q;
      GLB_ERR_ENABLE: global_rdata[ERR_CAUSES-1:0] = err_enable_q;
      GLB_REFUSED_WRITES: global_rdata = refused_writes_q;
      GLB_VERSION: global_rdata = 32'(RELEASE_VERSION);
      GLB_CODE_ACTIVE: global_rdata = bank_regs_code_active;
      GLB_TABLE_ACTIVE: global_rdata = bank_regs_table_active;
      GLB_SAT_GAP_TIMEOUT: global_rdata[GAP_TIMEOUT_W-1:0] = sat_gap_timeout_q;
      GLB_RB_SELECT: begin
        global_rdata[6:0] = rb_select_q.word;
        global_rdata[14:7] = rb_select_q.group;
        global_rdata[19:15] = rb_select_q.subslot;
        global_rdata[24] = rb_select_q.hard_decisions;
      end
      default: begin
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      global_rdata_q <= '0;
    end else if (axil_regs_decode) begin
      global_rdata_q <= global_rdata;
    end
  end

  assign regs_all_global_cfg.enable = ctrl_enable_q;
  assign regs_all_global_cfg.sat_gap_timeout = sat_gap_timeout_q;
  assign regs_pool_rb_req = rb_select_q;
  assign irq_error = irq_error_q;

  // statistics events from every unit, decoded to counters and registered once
  assign unit_evt = {out_regs_evt, bch_regs_evt, seq_regs_evt, cellin_regs_evt};

  always_comb begin
    for (int unsigned src = 0; src < EVT_SOURCES; src++) begin
      unit_hit[src].valid  = unit_evt[src].valid;
      unit_hit[src].stream = unit_evt[src].stream;
      unit_hit[src].amount = unit_evt[src].amount;
      for (int unsigned c = 0; c < STAT_COUNTERS; c++) begin
        unit_hit[src].counter[c] = (unit_evt[src].kind == counter_kind(c)) &&
            ((c < 8) || (32'(unit_evt[src].cause) == c - 8));
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unit_hit_q <= '0;
    end else begin
      unit_hit_q <= unit_hit;
    end
  end

  // stream contexts
  for (genvar s = 0; s < STREAMS; s++) begin : g_stream
    mgz_regs_stream #(
        .STREAM(s),
        .SLOTS (SLOTS)
    ) u_stream (
        .clk(clk),
        .rst_n(rst_n),
        .regs_stream_offset({axil_regs_word[OFFSET_W-3:0], 2'b00}),
        .regs_stream_wdata(axil_regs_wdata),
        .regs_stream_decode(axil_regs_decode && (stream_select == STREAM_W'(s))),
        .regs_stream_write        (axil_regs_write_en && (axil_regs_region == REGION_STREAM)
                                 && (stream_select == STREAM_W'(s))),
        .stream_regs_rdata(stream_rdata[s]),
        .stream_all_cfg(regs_all_stream_cfg[s]),
        .cellin_regs_desc_rd_index(cellin_regs_desc_rd_index[s]),
        .cellin_regs_next_index(cellin_regs_next_index[s]),
        .cellin_regs_ring_error(cellin_regs_ring_error[s]),
        .unit_regs_busy(cellin_regs_stream_busy[s] || pool_regs_stream_busy[s]),
        .out_regs_wr_index(out_regs_wr_index[s]),
        .out_regs_complete(out_regs_complete[s]),
        .unit_regs_hit(unit_hit_q),
        .stream_irq(stream_irq[s])
    );
  end

  assign irq_stream = stream_irq;

  // read data of the access
  always_comb begin
    regs_axil_rdata = '0;
    case (axil_regs_region)
      REGION_GLOBAL: regs_axil_rdata = global_rdata_q;
      REGION_CODE_INFLIGHT, REGION_TABLE_INFLIGHT, REGION_MODCOD, REGION_CODE_HDR: begin
        regs_axil_rdata = bank_regs_rdata;
      end
      REGION_STREAM: begin
        for (int unsigned s = 0; s < STREAMS; s++) begin
          if (stream_select == STREAM_W'(s)) begin
            regs_axil_rdata = stream_rdata[s];
          end
        end
      end
      default: begin
      end
    endcase
  end

  assign unused_inputs = ^{s_axil_awprot, s_axil_arprot};

endmodule
