module mgz_pool_hd
  import mgz_pkg::*;
#(
    parameter int unsigned SLOTS = 6,
    parameter int unsigned WORD_W = 6,
    localparam int unsigned SLOT_W = $clog2(SLOTS),
    localparam int unsigned ADDR_W = $clog2(GROUPS_NORMAL),
    localparam int unsigned BANK_BITS = CIRC_SIZE / HD_WORDS,
    localparam int unsigned RB_WORDS = (CIRC_SIZE + 31) / 32
) (
    input logic clk,
    input logic rst_n,
    input logic wr_valid_p0,
    input logic [SLOT_W-1:0] wr_slot_p0,
    input logic [ADDR_W-1:0] wr_addr_p0,
    input logic [HD_WORDS-1:0] wr_mask_p0,
    input logic [CIRC_SIZE-1:0] wr_data_p0,
    input logic rd_valid_p0,
    input logic [SLOT_W-1:0] rd_slot_p0,
    input logic [ADDR_W-1:0] rd_addr_p0,
    output logic [CIRC_SIZE-1:0] pool_bch_hd_rd_data,
    input logic rb_valid_p0,
    input logic [SLOT_W-1:0] rb_slot_p0,
    input logic [ADDR_W-1:0] rb_addr_p0,
    input logic [WORD_W-1:0] rb_word_p0,
    output logic rb_valid_p3,
    output logic [31:0] rb_data_p3
);

  logic [HD_WORDS-1:0][BANK_BITS-1:0] write_split;
  logic [SLOTS-1:0][HD_WORDS-1:0][BANK_BITS-1:0] bank_rdata;
  logic [SLOTS-1:0][CIRC_SIZE-1:0] slot_rdata;
  logic [CIRC_SIZE-1:0] read_word_p1;
  logic [CIRC_SIZE-1:0] read_group_p2;
  logic [RB_WORDS*32-1:0] rb_padded_p2;
  logic [31:0] rb_bits_p2;

  logic rd_valid_p1;
  logic rb_valid_p1;
  logic rb_valid_p2;
  logic [SLOT_W-1:0] read_slot_p1;
  logic [WORD_W-1:0] rb_word_p1;
  logic [WORD_W-1:0] rb_word_p2;

  // lane l sits in bank l mod 4, bit l div 4
  always_comb begin
    for (int l = 0; l < CIRC_SIZE; l++) begin
      write_split[l%HD_WORDS][l/HD_WORDS] = wr_data_p0[l];
    end
  end

  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    logic rd_hit;
    logic rb_hit;

    assign rd_hit = rd_valid_p0 && rd_slot_p0 == SLOT_W'(s);
    assign rb_hit = rb_valid_p0 && rb_slot_p0 == SLOT_W'(s);

    for (genvar w = 0; w < HD_WORDS; w++) begin : g_bank
      // a register readback may read the group that the decoder writes in
      // the same cycle, and must see a whole word
      mgz_ram_1r1w #(
          .DEPTH(GROUPS_NORMAL),
          .WIDTH(BANK_BITS),
          .READ_DURING_WRITE(mgz_ram_pkg::RDW_NEW_DATA)
      ) u_bank (
          .clk    (clk),
          .wr_en  (wr_valid_p0 && wr_slot_p0 == SLOT_W'(s) && wr_mask_p0[w]),
          .wr_addr(wr_addr_p0),
          .wr_data(write_split[w]),
          .rd_en  (rd_hit || rb_hit),
          .rd_addr(rd_hit ? rd_addr_p0 : rb_addr_p0),
          .rd_data(bank_rdata[s][w])
      );
    end

    always_comb begin
      for (int l = 0; l < CIRC_SIZE; l++) begin
        slot_rdata[s][l] = bank_rdata[s][l%HD_WORDS][l/HD_WORDS];
      end
    end
  end

  // read pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid_p1 <= 1'b0;
      rb_valid_p1 <= 1'b0;
      rb_valid_p2 <= 1'b0;
      rb_valid_p3 <= 1'b0;
    end else begin
      rd_valid_p1 <= rd_valid_p0;
      rb_valid_p1 <= rb_valid_p0;
      rb_valid_p2 <= rb_valid_p1;
      rb_valid_p3 <= rb_valid_p2;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_valid_p0) begin
      read_slot_p1 <= rd_slot_p0;
    end else if (rb_valid_p0) begin
      read_slot_p1 <= rb_slot_p0;
      rb_word_p1   <= rb_word_p0;
    end
  end

  // slot select, stage 1
  assign read_word_p1 = slot_rdata[read_slot_p1];

  // A readback reuses the BCH read's group register. The pool never starts
  // both reads in one cycle, and the BCH unit takes its group in stage 2 only.
  always_ff @(posedge clk) begin
    if (rd_valid_p1 || rb_valid_p1) begin
      read_group_p2 <= read_word_p1;
    end
    if (rb_valid_p1) begin
      rb_word_p2 <= rb_word_p1;
    end
  end

  assign pool_bch_hd_rd_data = read_group_p2;
  assign rb_padded_p2 = (RB_WORDS * 32)'(read_group_p2);

  // readback word, stage 2: lanes 32 * WORD to 32 * WORD + 31, zero past lane 359
  always_comb begin
    rb_bits_p2 = '0;
    for (int w = 0; w < RB_WORDS; w++) begin
      if (32'(rb_word_p2) == w) begin
        rb_bits_p2 = rb_padded_p2[w*32+:32];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rb_valid_p2) begin
      rb_data_p3 <= rb_bits_p2;
    end
  end

endmodule
