module mgz_bch_correct
  import mgz_pkg::*;
  import mgz_bch_gf_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic out_of_reset,
    input logic out_bch_req_valid,
    input mgz_correct_req_t out_bch_req,
    output logic bch_out_req_ready,
    output logic list_rd_en,
    output logic [SUBSLOT_W-1:0] list_rd_subslot,
    input bch_list_t list_rd_data,
    output logic cor_arb_req_s0,
    output logic [SUBSLOT_W-1:0] cor_arb_subslot_s0,
    output logic [GROUP_W-1:0] cor_arb_group_s0,
    input logic arb_cor_grant_s0,
    input logic [CIRC_SIZE-1:0] pool_bch_hd_rd_data,
    output logic bch_out_valid,
    output logic [CIRC_SIZE-1:0] bch_out_data,
    output logic bch_out_last,
    input logic out_bch_ready
);

  localparam int unsigned FIFO_DEPTH = 4;
  localparam int unsigned COUNT_W = $clog2(FIFO_DEPTH + 1);
  localparam int unsigned BITS_W = BCH_LEN_W + 1;

  typedef enum logic [1:0] {
    COR_IDLE,
    COR_READ,
    COR_DRAIN
  } cor_state_e;

  typedef struct packed {
    logic valid;
    logic [GROUP_W-1:0] group;
    logic last;
  } cor_read_t;

  cor_state_e state_q;
  logic [SUBSLOT_W-1:0] subslot_q;
  logic [BITS_W-1:0] limit_q;
  logic [BITS_W-1:0] bits_q;
  logic [GROUP_W-1:0] group_q;
  cor_read_t read_s1_q;
  cor_read_t read_s2_q;

  logic accept;
  logic [BITS_W-1:0] bits_next;
  logic last_group;
  logic [COUNT_W-1:0] fifo_count;
  logic [COUNT_W:0] occupied;
  logic [CIRC_SIZE-1:0] flip_s2;
  logic [CIRC_SIZE:0] fifo_head;
  logic fifo_head_valid;

  assign bch_out_req_ready = out_of_reset && (state_q == COR_IDLE);
  assign accept = out_bch_req_valid && bch_out_req_ready;

  assign list_rd_en = accept;
  assign list_rd_subslot = out_bch_req.subslot;

  // group count: all of N in bypass, else up to the group holding bit K_bch - 1
  assign bits_next = bits_q + BITS_W'(CIRC_SIZE);
  assign last_group = (bits_next >= limit_q);

  assign occupied = (COUNT_W + 1)'(fifo_count) + (COUNT_W + 1)'(read_s1_q.valid) +
      (COUNT_W + 1)'(read_s2_q.valid);
  assign cor_arb_req_s0 = (state_q == COR_READ) && (occupied < (COUNT_W + 1)'(FIFO_DEPTH));
  assign cor_arb_subslot_s0 = subslot_q;
  assign cor_arb_group_s0 = group_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= COR_IDLE;
      subslot_q <= '0;
      limit_q <= '0;
      bits_q <= '0;
      group_q <= '0;
      read_s1_q <= '0;
      read_s2_q <= '0;
    end else begin
      read_s1_q.valid <= arb_cor_grant_s0;
      read_s1_q.group <= group_q;
      read_s1_q.last <= last_group;
      read_s2_q <= read_s1_q;
      unique case (state_q)
        COR_IDLE: begin
          if (accept) begin
            state_q   <= COR_READ;
            subslot_q <= out_bch_req.subslot;
            if (out_bch_req.frame.bypass) begin
              limit_q <= out_bch_req.frame.is_short ? BITS_W'(N_SHORT) : BITS_W'(N_NORMAL);
            end else begin
              limit_q <= BITS_W'(out_bch_req.frame.code.k_bch);
            end
            bits_q  <= '0;
            group_q <= '0;
          end
        end
        COR_READ: begin
          if (arb_cor_grant_s0) begin
            bits_q  <= bits_next;
            group_q <= group_q + 1'b1;
            if (last_group) begin
              state_q <= COR_DRAIN;
            end
          end
        end
        COR_DRAIN: begin
          if (!read_s1_q.valid) begin
            state_q <= COR_IDLE;
          end
        end
        default: begin
          state_q <= COR_IDLE;
        end
      endcase
    end
  end

  // lanes of the list that fall in the returning group; a bypass frame has an empty list
  always_comb begin
    flip_s2 = '0;
    for (int unsigned e = 0; e < BCH_T_MAX; e++) begin
      if (list_rd_data[e].valid && list_rd_data[e].group == read_s2_q.group) begin
        for (int unsigned l = 0; l < CIRC_SIZE; l++) begin
          if (list_rd_data[e].lane == LANE_W'(l)) begin
            flip_s2[l] = 1'b1;
          end
        end
      end
    end
  end

  mgz_fifo #(
      .WIDTH(CIRC_SIZE + 1),
      .DEPTH(FIFO_DEPTH)
  ) u_out_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (read_s2_q.valid),
      .push_data ({read_s2_q.last, pool_bch_hd_rd_data ^ flip_s2}),
      .pop       (bch_out_valid && out_bch_ready),
      .head_valid(fifo_head_valid),
      .head_data (fifo_head),
      .count     (fifo_count)
  );

  assign bch_out_valid = fifo_head_valid;
  assign bch_out_data  = fifo_head[CIRC_SIZE-1:0];
  assign bch_out_last  = fifo_head[CIRC_SIZE];

endmodule
