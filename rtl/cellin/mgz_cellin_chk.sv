module mgz_cellin_chk
  import mgz_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic sat_clk,
    input logic sat_rst_n,

    input logic s_axis_tready,
    input logic crossing_write,
    input logic crossing_full,

    input logic [  AXI_ID_W-1:0] m_axi_arid,
    input logic [AXI_ADDR_W-1:0] m_axi_araddr,
    input logic [           7:0] m_axi_arlen,
    input logic [           2:0] m_axi_arsize,
    input logic [           1:0] m_axi_arburst,
    input logic [           3:0] m_axi_arcache,
    input logic [           2:0] m_axi_arprot,
    input logic                  m_axi_arvalid,
    input logic                  m_axi_arready,
    input logic                  m_axi_rready,

    input logic sat_fifo_push,
    input logic sat_fifo_room,
    input logic sat_fifo_pop,
    input logic sat_fifo_head_valid,
    input logic mem_buffer_push,
    input logic mem_buffer_room,
    input logic mem_buffer_pop,
    input logic mem_buffer_head_valid,

    input logic           cellin_pool_alloc_valid,
    input mgz_alloc_req_t cellin_pool_alloc_req,
    input logic           pool_cellin_alloc_ready,
    input logic           pool_cellin_alloc_rsp_valid,
    input mgz_alloc_rsp_t pool_cellin_alloc_rsp,
    input mgz_bank_use_t  cellin_regs_bank_admit,

    input logic           cellin_demap_valid,
    input mgz_cell_beat_t cellin_demap_beat,
    input logic           demap_cellin_ready
);

  localparam int unsigned BOUNDARY_BEATS = 256;

  // read address channel
  ar_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid
        && $stable(
      {m_axi_arid, m_axi_araddr, m_axi_arlen}
  ));

  ar_burst_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_arvalid |-> (m_axi_arburst == 2'b01) && (m_axi_arsize == 3'd4)
        && (m_axi_arcache == 4'b0011) && (m_axi_arprot == 3'b000) && (m_axi_araddr[3:0] == 4'h0));

  ar_inside_4k :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_arvalid |-> (32'(m_axi_araddr[11:4]) + 32'(m_axi_arlen) < BOUNDARY_BEATS));

  ar_id_known :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_arvalid |-> (m_axi_arid == AXI_ID_W'(0)) || (m_axi_arid == AXI_ID_W'(1)));

  // ports idle in reset; a flop whose reset starts low without an edge only
  // takes its reset value at the first clock edge, so that edge is skipped
  bit clk_seen = 1'b0;

  always @(posedge clk) clk_seen <= 1'b1;

  core_ports_idle_in_reset :
  assert property (@(posedge clk)
    clk_seen && !rst_n |-> !m_axi_arvalid && !m_axi_rready && !cellin_demap_valid
      && !cellin_pool_alloc_valid);

  sat_ready_low_in_reset :
  assert property (@(posedge sat_clk) !sat_rst_n |-> !s_axis_tready);

  // fifos
  crossing_written_with_room :
  assert property (@(posedge sat_clk) disable iff (!sat_rst_n)
    crossing_write |-> !crossing_full);

  sat_fifo_push_with_room :
  assert property (@(posedge clk) disable iff (!rst_n) sat_fifo_push |-> sat_fifo_room);

  sat_fifo_pop_when_valid :
  assert property (@(posedge clk) disable iff (!rst_n) sat_fifo_pop |-> sat_fifo_head_valid);

  mem_buffer_push_with_room :
  assert property (@(posedge clk) disable iff (!rst_n) mem_buffer_push |-> mem_buffer_room);

  mem_buffer_pop_when_valid :
  assert property (@(posedge clk) disable iff (!rst_n) mem_buffer_pop |-> mem_buffer_head_valid);

  // slot requests
  alloc_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    cellin_pool_alloc_valid && !pool_cellin_alloc_ready |=> cellin_pool_alloc_valid
        && $stable(
      cellin_pool_alloc_req
  ));

  one_admission_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n)
    cellin_pool_alloc_valid && pool_cellin_alloc_ready |=> !cellin_pool_alloc_valid);

  bank_admit_on_grant :
  assert property (@(posedge clk) disable iff (!rst_n)
    cellin_regs_bank_admit.valid |-> pool_cellin_alloc_rsp_valid && pool_cellin_alloc_rsp.granted
        && $past(
      cellin_pool_alloc_valid && pool_cellin_alloc_ready
  ));

  grant_admits_banks :
  assert property (@(posedge clk) disable iff (!rst_n)
    pool_cellin_alloc_rsp_valid && pool_cellin_alloc_rsp.granted
        && $past(
      cellin_pool_alloc_valid && pool_cellin_alloc_ready
  ) |-> cellin_regs_bank_admit.valid);

  // demapper beats
  demap_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    cellin_demap_valid && !demap_cellin_ready |=> cellin_demap_valid
        && $stable(
      cellin_demap_beat
  ));

  // beats of a lane: HDR, TBL words 0 to 63, cells up to the last, or ABORT after the table
  typedef enum logic [1:0] {
    ORDER_HDR,
    ORDER_TBL,
    ORDER_CELLS
  } order_e;

  order_e order_q[2];
  logic [TWORD_W:0] word_q[2];
  logic beat_fire;
  mgz_tbl_word_t beat_word;
  logic beat_in_order;
  int unsigned lane;

  assign beat_fire = cellin_demap_valid && demap_cellin_ready;
  assign beat_word = mgz_tbl_word_t'(cellin_demap_beat.payload);
  assign lane = int'(cellin_demap_beat.lane);

  always_comb begin
    case (cellin_demap_beat.kind)
      BEAT_HDR: beat_in_order = (order_q[lane] == ORDER_HDR) && !cellin_demap_beat.last;
      BEAT_TBL:
      beat_in_order = (order_q[lane] == ORDER_TBL) && !cellin_demap_beat.last
          && ({1'b0, beat_word.addr} == word_q[lane]);
      BEAT_CELL: beat_in_order = (order_q[lane] == ORDER_CELLS);
      default: beat_in_order = (order_q[lane] == ORDER_CELLS) && !cellin_demap_beat.last;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_q[0] <= ORDER_HDR;
      order_q[1] <= ORDER_HDR;
      word_q[0]  <= '0;
      word_q[1]  <= '0;
    end else if (beat_fire) begin
      case (cellin_demap_beat.kind)
        BEAT_HDR: begin
          order_q[lane] <= ORDER_TBL;
          word_q[lane]  <= '0;
        end
        BEAT_TBL: begin
          word_q[lane] <= word_q[lane] + (TWORD_W + 1)'(1);
          if (word_q[lane] == (TWORD_W + 1)'(TABLE_WORDS - 1)) begin
            order_q[lane] <= ORDER_CELLS;
          end
        end
        BEAT_CELL: begin
          if (cellin_demap_beat.last) begin
            order_q[lane] <= ORDER_HDR;
          end
        end
        default: order_q[lane] <= ORDER_HDR;
      endcase
    end
  end

  lane_beats_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) beat_fire |-> beat_in_order);

  cover_abort :
  cover property (@(posedge clk) disable iff (!rst_n)
    beat_fire && (cellin_demap_beat.kind == BEAT_ABORT));

endmodule

bind mgz_cellin mgz_cellin_chk u_mgz_cellin_chk (
    .clk                        (clk),
    .rst_n                      (rst_n),
    .sat_clk                    (sat_clk),
    .sat_rst_n                  (sat_rst_n),
    .s_axis_tready              (s_axis_tready),
    .crossing_write             (u_sat_fifo.crossing_write),
    .crossing_full              (u_sat_fifo.crossing_full),
    .m_axi_arid                 (m_axi_arid),
    .m_axi_araddr               (m_axi_araddr),
    .m_axi_arlen                (m_axi_arlen),
    .m_axi_arsize               (m_axi_arsize),
    .m_axi_arburst              (m_axi_arburst),
    .m_axi_arcache              (m_axi_arcache),
    .m_axi_arprot               (m_axi_arprot),
    .m_axi_arvalid              (m_axi_arvalid),
    .m_axi_arready              (m_axi_arready),
    .m_axi_rready               (m_axi_rready),
    .sat_fifo_push              (u_sat_fifo.fifo_push),
    .sat_fifo_room              (u_sat_fifo.fifo_room),
    .sat_fifo_pop               (sat_head_pop),
    .sat_fifo_head_valid        (sat_head_valid),
    .mem_buffer_push            (u_mem_cells.buffer_push),
    .mem_buffer_room            (u_mem_cells.buffer_room),
    .mem_buffer_pop             (u_mem_cells.buffer_pop),
    .mem_buffer_head_valid      (u_mem_cells.buffer_head_valid),
    .cellin_pool_alloc_valid    (cellin_pool_alloc_valid),
    .cellin_pool_alloc_req      (cellin_pool_alloc_req),
    .pool_cellin_alloc_ready    (pool_cellin_alloc_ready),
    .pool_cellin_alloc_rsp_valid(pool_cellin_alloc_rsp_valid),
    .pool_cellin_alloc_rsp      (pool_cellin_alloc_rsp),
    .cellin_regs_bank_admit     (cellin_regs_bank_admit),
    .cellin_demap_valid         (cellin_demap_valid),
    .cellin_demap_beat          (cellin_demap_beat),
    .demap_cellin_ready         (demap_cellin_ready)
);
