module mgz_pool_llr
  import mgz_pkg::*;
#(
    parameter int unsigned SLOTS = 6,
    parameter int unsigned WORD_W = 6,
    localparam int unsigned SLOT_W = $clog2(SLOTS),
    localparam int unsigned ADDR_W = $clog2(GROUPS_NORMAL),
    localparam int unsigned CHUNK_BITS = CHUNK_LANES * LLR_W,
    localparam int unsigned GROUP_BITS = CIRC_SIZE * LLR_W,
    localparam int unsigned RB_LANES = 5,
    localparam int unsigned RB_WORDS = CIRC_SIZE / RB_LANES
) (
    input logic clk,
    input logic rst_n,
    input logic ft_valid_p0,
    input logic [SLOT_W-1:0] ft_slot_p0,
    input logic [ADDR_W-1:0] ft_addr_p0,
    output logic [GROUP_BITS-1:0] pool_ldpc_ft_data,
    input logic wr_valid_p0,
    input logic [SLOT_W-1:0] wr_slot_p0,
    input logic [ADDR_W-1:0] wr_addr_p0,
    input logic [CHUNK_W-1:0] wr_chunk_p0,
    input logic [CHUNK_BITS-1:0] wr_data_p0,
    input logic rb_valid_p0,
    input logic [SLOT_W-1:0] rb_slot_p0,
    input logic [ADDR_W-1:0] rb_addr_p0,
    input logic [WORD_W-1:0] rb_word_p0,
    output logic rb_valid_p3,
    output logic [31:0] rb_data_p3
);

  logic [SLOTS-1:0][CHUNKS_PER_GROUP-1:0][CHUNK_BITS-1:0] bank_rdata;
  logic [SLOTS-1:0][GROUP_BITS-1:0] slot_rdata;
  logic [GROUP_BITS-1:0] read_word_p1;
  logic [GROUP_BITS-1:0] read_group_p2;

  logic ft_valid_p1;
  logic rb_valid_p1;
  logic rb_valid_p2;
  logic [SLOT_W-1:0] read_slot_p1;
  logic [WORD_W-1:0] rb_word_p1;
  logic [WORD_W-1:0] rb_word_p2;
  logic [RB_LANES*LLR_W-1:0] rb_lanes_p2;
  logic [RB_WORDS-1:0][RB_LANES*LLR_W-1:0] rb_words_p2;

  // banks, one chunk of every group each
  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    logic ft_hit;
    logic rb_hit;
    logic wr_hit;
    logic [ADDR_W-1:0] read_addr;

    assign ft_hit = ft_valid_p0 && ft_slot_p0 == SLOT_W'(s);
    assign rb_hit = rb_valid_p0 && rb_slot_p0 == SLOT_W'(s);
    assign wr_hit = wr_valid_p0 && wr_slot_p0 == SLOT_W'(s);
    assign read_addr = ft_hit ? ft_addr_p0 : rb_addr_p0;

    for (genvar c = 0; c < CHUNKS_PER_GROUP; c++) begin : g_bank
      logic bank_write;

      assign bank_write = wr_hit && wr_chunk_p0 == CHUNK_W'(c);

      mgz_ram_sp #(
          .DEPTH(GROUPS_NORMAL),
          .WIDTH(CHUNK_BITS)
      ) u_bank (
          .clk  (clk),
          .en   (ft_hit || rb_hit || bank_write),
          .write(bank_write),
          .addr (bank_write ? wr_addr_p0 : read_addr),
          .wdata(wr_data_p0),
          .rdata(bank_rdata[s][c])
      );
    end

    assign slot_rdata[s] = bank_rdata[s];
  end

  // read pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ft_valid_p1 <= 1'b0;
      rb_valid_p1 <= 1'b0;
      rb_valid_p2 <= 1'b0;
      rb_valid_p3 <= 1'b0;
    end else begin
      ft_valid_p1 <= ft_valid_p0;
      rb_valid_p1 <= rb_valid_p0;
      rb_valid_p2 <= rb_valid_p1;
      rb_valid_p3 <= rb_valid_p2;
    end
  end

  always_ff @(posedge clk) begin
    if (ft_valid_p0) begin
      read_slot_p1 <= ft_slot_p0;
    end else if (rb_valid_p0) begin
      read_slot_p1 <= rb_slot_p0;
      rb_word_p1   <= rb_word_p0;
    end
  end

  // slot select, stage 1
  assign read_word_p1 = slot_rdata[read_slot_p1];

  // A readback reuses the first-touch group register. The pool never starts
  // both reads in one cycle. The decoder takes its group in stage 2, and
  // keeps taking it from the register for the rest of a first-touch run.
  always_ff @(posedge clk) begin
    if (ft_valid_p1 || rb_valid_p1) begin
      read_group_p2 <= read_word_p1;
    end
    if (rb_valid_p1) begin
      rb_word_p2 <= rb_word_p1;
    end
  end

  assign pool_ldpc_ft_data = read_group_p2;

  // readback word, stage 2: lanes 5 * WORD to 5 * WORD + 4, zero past the group
  assign rb_words_p2 = read_group_p2;

  always_comb begin
    rb_lanes_p2 = '0;
    for (int w = 0; w < RB_WORDS; w++) begin
      if (32'(rb_word_p2) == w) begin
        rb_lanes_p2 = rb_words_p2[w];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rb_valid_p2) begin
      rb_data_p3 <= 32'(rb_lanes_p2);
    end
  end

endmodule
