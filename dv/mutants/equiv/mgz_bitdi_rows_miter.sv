module mgz_bitdi_rows_miter
  import mgz_pkg::*;
#(
    parameter  int unsigned WAYS         = 12,
    localparam int unsigned WORD_W       = 12 * LLR_W,
    localparam int unsigned ADDR_W       = 9,
    localparam int unsigned LANE_INDEX_W = $clog2(CHUNK_LANES),
    localparam int unsigned POSITION_W   = 13
) (
    input logic                                                     clk,
    input logic                                                     rst_n,
    input logic                                                     clear,
    input logic                                                     in_valid,
    input mgz_bitdi_pkg::row_place_t                                in_place,
    input logic                      [  WAYS*LLR_W-1:0]             in_llrs,
    input logic                      [LANE_INDEX_W-1:0]             in_lane,
    input logic                      [     CHUNK_W-1:0]             in_band,
    input logic                                                     in_held,
    input logic                                                     flush,
    input logic                                                     drop,
    input logic                                                     behind,
    input logic                      [             1:0]             rd_en,
    input logic                      [             1:0][ADDR_W-1:0] rd_addr
);

  typedef struct packed {
    logic                   wait_full;
    logic                   idle;
    logic [POSITION_W-1:0]  written;
    logic [1:0][WORD_W-1:0] rd_data;
  } rows_out_t;

  rows_out_t original;
  rows_out_t mutant;

  mgz_bitdi_rows #(
      .WAYS(WAYS)
  ) u_original (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (in_valid),
      .in_place (in_place),
      .in_llrs  (in_llrs),
      .in_lane  (in_lane),
      .in_band  (in_band),
      .in_held  (in_held),
      .flush    (flush),
      .drop     (drop),
      .behind   (behind),
      .wait_full(original.wait_full),
      .idle     (original.idle),
      .written  (original.written),
      .rd_en    (rd_en),
      .rd_addr  (rd_addr),
      .rd_data  (original.rd_data)
  );

  mgz_bitdi_rows_mutant #(
      .WAYS(WAYS)
  ) u_mutant (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (in_valid),
      .in_place (in_place),
      .in_llrs  (in_llrs),
      .in_lane  (in_lane),
      .in_band  (in_band),
      .in_held  (in_held),
      .flush    (flush),
      .drop     (drop),
      .behind   (behind),
      .wait_full(mutant.wait_full),
      .idle     (mutant.idle),
      .written  (mutant.written),
      .rd_en    (rd_en),
      .rd_addr  (rd_addr),
      .rd_data  (mutant.rd_data)
  );

  // both copies leave the same reset, after which every input is free
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  // registers without reset start alike in both copies
  always_comb begin
    if (!started) begin
      assume (!rst_n);
      assume (u_original.stage_data_q == u_mutant.stage_data_q);
      assume (u_original.write_data_q[0] == u_mutant.write_data_q[0]);
      assume (u_original.write_data_q[1] == u_mutant.write_data_q[1]);
      assume (u_original.wait_bypass_data_q == u_mutant.wait_bypass_data_q);
    end
  end

  // The parity unit flushes once per closed frame, and every frame starts
  // with a clear, so a flush never follows a flush without a clear or a beat
  // in between. The bound checker asserts the same in every simulation.
  logic flushed_q;

  always_ff @(posedge clk) begin
    if (!rst_n || clear || in_valid) begin
      flushed_q <= 1'b0;
    end else if (flush) begin
      flushed_q <= 1'b1;
    end
  end

  always_comb begin
    if (started && rst_n) assume (!(flush && flushed_q));
  end

  // the cut RAMs give both copies the same read data
  always_comb begin
    assume (u_original.u_wait.rd_data == u_mutant.u_wait.rd_data);
    assume (u_original.g_bank[0].u_ram.rd_data == u_mutant.g_bank[0].u_ram.rd_data);
    assume (u_original.g_bank[1].u_ram.rd_data == u_mutant.g_bank[1].u_ram.rd_data);
  end

  outputs_equal :
  assert property (@(posedge clk) original == mutant);

  // both copies drive the cut RAMs alike; a RAM takes its write address and
  // data only with its write enable
  logic wait_in_equal;
  logic bank_in_equal;

  assign wait_in_equal = (u_original.wait_push == u_mutant.wait_push) &&
      (!u_original.wait_push || ((u_original.wait_write_q == u_mutant.wait_write_q) &&
                                 (u_original.wait_in == u_mutant.wait_in))) &&
      (u_original.wait_read_next == u_mutant.wait_read_next);
  assign bank_in_equal = (u_original.bank_write == u_mutant.bank_write) &&
      (!u_original.bank_write[0] || ((u_original.bank_addr[0] == u_mutant.bank_addr[0]) &&
                                     (u_original.bank_data[0] == u_mutant.bank_data[0]))) &&
      (!u_original.bank_write[1] || ((u_original.bank_addr[1] == u_mutant.bank_addr[1]) &&
                                     (u_original.bank_data[1] == u_mutant.bank_data[1])));

  cut_inputs_equal :
  assert property (@(posedge clk) wait_in_equal && bank_in_equal);

  // helper invariants for the induction: the copies differ only in the
  // staging word's valid bit, and only after a flush that no clear or beat
  // has followed, where the mutant keeps it set
  logic state_equal;
  logic stage_equal;

  assign state_equal = (u_original.stage_q.lane == u_mutant.stage_q.lane) &&
      (u_original.stage_q.band == u_mutant.stage_q.band) &&
      (u_original.stage_q.word == u_mutant.stage_q.word) &&
      (u_original.stage_q.held == u_mutant.stage_q.held) &&
      (u_original.stage_data_q == u_mutant.stage_data_q) &&
      (u_original.write_q[0] == u_mutant.write_q[0]) &&
      (u_original.write_q[1] == u_mutant.write_q[1]) &&
      (u_original.write_data_q[0] == u_mutant.write_data_q[0]) &&
      (u_original.write_data_q[1] == u_mutant.write_data_q[1]) &&
      (u_original.wait_count_q == u_mutant.wait_count_q) &&
      (u_original.wait_deferred_q == u_mutant.wait_deferred_q) &&
      (u_original.wait_write_q == u_mutant.wait_write_q) &&
      (u_original.wait_read_q == u_mutant.wait_read_q) &&
      (u_original.wait_bypass_q == u_mutant.wait_bypass_q) &&
      (u_original.wait_bypass_data_q == u_mutant.wait_bypass_data_q) &&
      (u_original.written == u_mutant.written);
  assign stage_equal = (u_original.stage_q.valid == u_mutant.stage_q.valid) ||
      (flushed_q && !u_original.stage_q.valid && u_mutant.stage_q.valid);

  helper_state :
  assert property (@(posedge clk) !started || state_equal);
  helper_stage :
  assert property (@(posedge clk) !started || stage_equal);

endmodule
