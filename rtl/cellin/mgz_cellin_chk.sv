module mgz_cellin_chk
  import mgz_pkg::*;
  import mgz_cellin_pkg::*;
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

    input logic        sat_fifo_push,
    input logic        sat_fifo_room,
    input logic        sat_fifo_pop,
    input logic        sat_fifo_head_valid,
    input logic        sat_fifo_flush,
    input logic        sat_fifo_ram_read,
    input logic [31:0] sat_fifo_stored,
    input logic        mem_buffer_push,
    input logic        mem_buffer_room,
    input logic        mem_buffer_pop,
    input logic        mem_buffer_head_valid,
    input logic        mem_buffer_flush,
    input logic        mem_buffer_ram_read,
    input logic [31:0] mem_buffer_stored,
    input logic [ 7:0] admit_select,
    input logic [ 7:0] admit_select_q,

    input logic           cellin_pool_alloc_valid,
    input mgz_alloc_req_t cellin_pool_alloc_req,
    input logic           pool_cellin_alloc_ready,
    input logic           pool_cellin_alloc_rsp_valid,
    input logic           pool_cellin_alloc_granted,
    input logic           cellin_regs_bank_admit_valid,

    input logic           cellin_demap_valid,
    input mgz_cell_beat_t cellin_demap_beat,
    input logic           demap_cellin_cell_room,
    input logic           demap_cellin_gap_room,
    input logic           sat_out_pop,
    input logic           mem_out_pop,

    input logic      mem_lane_take,
    input mgz_beat_e mem_lane_kind,
    input logic      mem_lane_last,
    input logic      mem_tbl_move,
    input logic      mem_pair_flush,
    input logic      mem_pair_push,
    input logic      mem_fifo_push,
    input mgz_beat_e mem_fifo_push_kind,
    input logic      mem_fifo_push_last,
    input logic      mem_rotated,
    input logic      mem_hold_valid,
    input logic      mem_hold_last,
    input logic      sat_hold_valid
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
  bit clk_seen;

  initial clk_seen = 1'b0;

  always @(posedge clk) clk_seen <= 1'b1;

  core_ports_idle_in_reset :
  assert property (@(posedge clk)
    clk_seen && !rst_n |-> !m_axi_arvalid && !m_axi_rready && !cellin_demap_valid
      && !cellin_pool_alloc_valid);

  sat_ready_low_in_reset :
  assert property (@(posedge sat_clk) !sat_rst_n |-> !s_axis_tready);

  // fifos
  crossing_written_with_room :
  assert property (@(posedge sat_clk) disable iff (!sat_rst_n) crossing_write |-> !crossing_full);

  sat_fifo_push_with_room :
  assert property (@(posedge clk) disable iff (!rst_n) sat_fifo_push |-> sat_fifo_room);

  sat_fifo_pop_when_valid :
  assert property (@(posedge clk) disable iff (!rst_n) sat_fifo_pop |-> sat_fifo_head_valid);

  mem_buffer_push_with_room :
  assert property (@(posedge clk) disable iff (!rst_n) mem_buffer_push |-> mem_buffer_room);

  mem_buffer_pop_when_valid :
  assert property (@(posedge clk) disable iff (!rst_n) mem_buffer_pop |-> mem_buffer_head_valid);

  // fill levels against the checker's own count of pushes and ram reads
  int sat_fill_q;
  int mem_fill_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sat_fill_q <= 0;
      mem_fill_q <= 0;
    end else begin
      sat_fill_q <= sat_fifo_flush ? 0 : sat_fill_q + int'(sat_fifo_push) - int'(sat_fifo_ram_read);
      mem_fill_q <= mem_buffer_flush ? 0
          : mem_fill_q + int'(mem_buffer_push) - int'(mem_buffer_ram_read);
    end
  end

  sat_fifo_stored_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
    int'(sat_fifo_stored) == sat_fill_q && sat_fill_q <= int'(SAT_FIFO_DEPTH));

  mem_buffer_stored_counted :
  assert property (@(posedge clk) disable iff (!rst_n) int'(mem_buffer_stored) == mem_fill_q);

  // slot requests
  alloc_select_settled :
  assert property (@(posedge clk) disable iff (!rst_n)
    cellin_pool_alloc_valid |-> admit_select_q == admit_select);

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
    cellin_regs_bank_admit_valid |-> pool_cellin_alloc_rsp_valid && pool_cellin_alloc_granted
        && $past(
      cellin_pool_alloc_valid && pool_cellin_alloc_ready
  ));

  grant_admits_banks :
  assert property (@(posedge clk) disable iff (!rst_n)
    pool_cellin_alloc_rsp_valid && pool_cellin_alloc_granted
        && $past(
      cellin_pool_alloc_valid && pool_cellin_alloc_ready
  ) |-> cellin_regs_bank_admit_valid);

  // demapper beats, a header or table beat taken on the gap flag and any
  // other beat on the cell flag
  logic demap_take;

  assign demap_take = cellin_demap_valid
      && ((cellin_demap_beat.kind inside {BEAT_HDR, BEAT_TBL}) ? demap_cellin_gap_room
      : demap_cellin_cell_room);

  demap_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    cellin_demap_valid && !demap_take |=> cellin_demap_valid
        && $stable(
      cellin_demap_beat
  ));

  demap_pop_on_take :
  assert property (@(posedge clk) disable iff (!rst_n)
    sat_out_pop == (demap_take && cellin_demap_beat.lane == LANE_SAT)
        && mem_out_pop == (demap_take && cellin_demap_beat.lane == LANE_MEM));

  // beats of a lane: HDR, TBL words 0 to 63, cells up to the last, or ABORT after the table
  typedef enum logic [1:0] {
    ORDER_HDR,
    ORDER_TBL,
    ORDER_CELLS
  } order_e;

  order_e order_q[2];
  logic [TWORD_W:0] word_q[2];
  logic beat_fire;
  // the reserved bits of a table word are not checked
  /* verilator lint_off UNUSEDSIGNAL */
  mgz_tbl_word_t beat_word;
  /* verilator lint_on UNUSEDSIGNAL */
  logic beat_in_order;
  logic lane;

  assign beat_fire = demap_take;
  assign beat_word = mgz_tbl_word_t'(cellin_demap_beat.payload);
  assign lane = cellin_demap_beat.lane;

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

  // the two beats after a header are its own first table words, offered in
  // the cycles right after it and kept until they are taken; the count is
  // the checker's own, so that a wrong constant in the package is caught
  localparam int unsigned HEADER_BEATS = 3;
  localparam int unsigned HEADER_BEATS_W = $clog2(HEADER_BEATS);

  logic [HEADER_BEATS_W-1:0] header_run_q;
  mgz_lane_e header_lane_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      header_run_q  <= '0;
      header_lane_q <= LANE_MEM;
    end else if (beat_fire && cellin_demap_beat.kind == BEAT_HDR) begin
      header_run_q  <= HEADER_BEATS_W'(HEADER_BEATS - 1);
      header_lane_q <= cellin_demap_beat.lane;
    end else if (beat_fire && header_run_q != '0) begin
      header_run_q <= header_run_q - 1'b1;
    end
  end

  header_run_back_to_back :
  assert property (@(posedge clk) disable iff (!rst_n)
    header_run_q != '0 |-> cellin_demap_valid && cellin_demap_beat.lane == header_lane_q
      && cellin_demap_beat.kind == BEAT_TBL);

  // q weight outside rotated frames, with the class read from the beats
  logic [1:0] port_rotated_q;
  // the I and Q samples of a cell are not checked
  /* verilator lint_off UNUSEDSIGNAL */
  mgz_cell_t beat_cell;
  /* verilator lint_on UNUSEDSIGNAL */

  assign beat_cell = mgz_cell_t'(cellin_demap_beat.payload);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_rotated_q <= '0;
    end else if (beat_fire && (cellin_demap_beat.kind == BEAT_TBL) && (beat_word.addr == '0)) begin
      port_rotated_q[lane] <= (cellin_demap_beat.lane == LANE_MEM) && (beat_word.data[1:0] == 2'd2);
    end
  end

  csi_q_equals_csi_unrotated :
  assert property (@(posedge clk) disable iff (!rst_n)
    beat_fire && (cellin_demap_beat.kind == BEAT_CELL) && !port_rotated_q[lane]
        |-> beat_cell.csi_q == beat_cell.csi);

  // memory lane q pairing: cells taken from the lane against cells pushed
  // towards the demapper, counted from the lane's own beats
  logic [1:0] pair_backlog_q;
  logic lane_cell_in;
  logic lane_cell_out;
  logic [1:0] pair_backlog_next;

  assign lane_cell_in = mem_lane_take && (mem_lane_kind == BEAT_CELL);
  assign lane_cell_out = mem_fifo_push && (mem_fifo_push_kind == BEAT_CELL);
  assign pair_backlog_next = pair_backlog_q + 2'(lane_cell_in) - 2'(lane_cell_out);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_backlog_q <= '0;
    end else if (mem_lane_take && (mem_lane_kind != BEAT_CELL)) begin
      pair_backlog_q <= '0;
    end else begin
      pair_backlog_q <= pair_backlog_next;
    end
  end

  pair_one_cell_held_at_most :
  assert property (@(posedge clk) disable iff (!rst_n)
    pair_backlog_q <= 2'(mem_rotated) && pair_backlog_q == 2'(mem_hold_valid));

  pair_cells_out_equal_cells_in :
  assert property (@(posedge clk) disable iff (!rst_n)
    lane_cell_out && mem_fifo_push_last |-> pair_backlog_next == '0);

  pair_header_with_no_cell_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    mem_lane_take && (mem_lane_kind == BEAT_HDR) |-> !mem_hold_valid && (pair_backlog_q == '0));

  pair_hold_ends_with_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
    mem_pair_flush || (mem_lane_take && (mem_lane_kind == BEAT_ABORT)) |=> !mem_hold_valid);

  pair_last_cell_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    mem_lane_take && (mem_lane_kind == BEAT_CELL) && mem_lane_last && mem_rotated
        |=> mem_hold_last && !mem_lane_take);

  pair_fifo_one_source :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {mem_tbl_move, mem_pair_flush, mem_pair_push}
  ));

  sat_lane_never_holds :
  assert property (@(posedge clk) disable iff (!rst_n) !sat_hold_valid);

  cover_pair_flush_waits :
  cover property (@(posedge clk) disable iff (!rst_n) mem_hold_last && !mem_pair_flush);

  cover_abort_with_cell_held :
  cover property (@(posedge clk) disable iff (!rst_n)
    mem_lane_take && (mem_lane_kind == BEAT_ABORT) && mem_hold_valid);

endmodule

bind mgz_cellin mgz_cellin_chk u_mgz_cellin_chk (
    .clk                         (clk),
    .rst_n                       (rst_n),
    .sat_clk                     (sat_clk),
    .sat_rst_n                   (sat_rst_n),
    .s_axis_tready               (s_axis_tready),
    .crossing_write              (u_sat_fifo.crossing_write),
    .crossing_full               (u_sat_fifo.crossing_full),
    .m_axi_arid                  (m_axi_arid),
    .m_axi_araddr                (m_axi_araddr),
    .m_axi_arlen                 (m_axi_arlen),
    .m_axi_arsize                (m_axi_arsize),
    .m_axi_arburst               (m_axi_arburst),
    .m_axi_arcache               (m_axi_arcache),
    .m_axi_arprot                (m_axi_arprot),
    .m_axi_arvalid               (m_axi_arvalid),
    .m_axi_arready               (m_axi_arready),
    .m_axi_rready                (m_axi_rready),
    .sat_fifo_push               (u_sat_fifo.fifo_push),
    .sat_fifo_room               (u_sat_fifo.fifo_room),
    .sat_fifo_pop                (sat_head_pop),
    .sat_fifo_head_valid         (sat_head_valid),
    .sat_fifo_flush              (u_sat_fifo.sat_reset),
    .sat_fifo_ram_read           (u_sat_fifo.u_storage.ram_read),
    .sat_fifo_stored             (32'(u_sat_fifo.fifo_stored)),
    .mem_buffer_push             (u_mem_cells.buffer_push),
    .mem_buffer_room             (u_mem_cells.buffer_room),
    .mem_buffer_pop              (u_mem_cells.buffer_pop),
    .mem_buffer_head_valid       (u_mem_cells.buffer_head_valid),
    .mem_buffer_flush            (u_mem_cells.buffer_flush),
    .mem_buffer_ram_read         (u_mem_cells.u_buffer.ram_read),
    .mem_buffer_stored           (32'(u_mem_cells.buffer_stored)),
    .admit_select                (8'(u_admit.select)),
    .admit_select_q              (8'(u_admit.select_q)),
    .cellin_pool_alloc_valid     (cellin_pool_alloc_valid),
    .cellin_pool_alloc_req       (cellin_pool_alloc_req),
    .pool_cellin_alloc_ready     (pool_cellin_alloc_ready),
    .pool_cellin_alloc_rsp_valid (pool_cellin_alloc_rsp_valid),
    .pool_cellin_alloc_granted   (pool_cellin_alloc_rsp.granted),
    .cellin_regs_bank_admit_valid(cellin_regs_bank_admit.valid),
    .cellin_demap_valid          (cellin_demap_valid),
    .cellin_demap_beat           (cellin_demap_beat),
    .demap_cellin_cell_room      (demap_cellin_cell_room),
    .demap_cellin_gap_room       (demap_cellin_gap_room),
    .sat_out_pop                 (u_sat_out.fifo_pop),
    .mem_out_pop                 (u_mem_out.fifo_pop),
    .mem_lane_take               (u_mem_out.lane_take),
    .mem_lane_kind               (mem_push_kind),
    .mem_lane_last               (mem_push_last),
    .mem_tbl_move                (u_mem_out.tbl_move),
    .mem_pair_flush              (u_mem_out.pair_flush),
    .mem_pair_push               (u_mem_out.pair_push),
    .mem_fifo_push               (u_mem_out.fifo_push),
    .mem_fifo_push_kind          (u_mem_out.fifo_push_beat.kind),
    .mem_fifo_push_last          (u_mem_out.fifo_push_beat.last),
    .mem_rotated                 (u_mem_out.rotated_q),
    .mem_hold_valid              (u_mem_out.hold_valid_q),
    .mem_hold_last               (u_mem_out.hold_last_q),
    .sat_hold_valid              (u_sat_out.hold_valid_q)
);
