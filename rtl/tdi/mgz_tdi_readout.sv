module mgz_tdi_readout
  import mgz_pkg::*;
  import mgz_tdi_pkg::*;
#(
    // the unit's modules share one parameter list
    // verilator lint_off UNUSEDPARAM
    parameter int unsigned STREAMS = 8
    // verilator lint_on UNUSEDPARAM
) (
    input logic clk,
    input logic rst_n,

    // jobs
    input  logic              blocks_readout_start,
    input  logic              blocks_readout_buffer,
    input  mgz_tdi_addr_job_t blocks_readout_job,
    output logic              readout_blocks_done_valid,
    output logic              readout_blocks_done_buffer,

    // FEC buffer reads
    output logic                         readout_fecbuf_read,
    output logic                         readout_fecbuf_buffer,
    output logic [   TDI_FEC_WORD_W-1:0] readout_fecbuf_word,
    input  logic [CELLS_PER_BEAT*32-1:0] fecbuf_readout_data,

    // cells to the memory lane
    output logic        tdi_cellin_cell_valid,
    output logic [31:0] tdi_cellin_cell,
    output logic        tdi_cellin_cell_last,
    input  logic        cellin_tdi_cell_ready
);

  localparam int unsigned CELL_W = 32;
  localparam int unsigned LANE_W = $clog2(CELLS_PER_BEAT);

  // A read is issued only while the skid buffer has room for every cell in
  // flight. A cell is counted from the cycle after its read until the cycle
  // in which it leaves, latency plus one cycles, so one more entry keeps a
  // cell leaving every cycle.
  localparam int unsigned SKID_DEPTH = TDI_FECBUF_LATENCY + 2;
  localparam int unsigned SKID_COUNT_W = $clog2(SKID_DEPTH + 1);

  typedef struct packed {
    logic last;
    logic [CELL_W-1:0] data;
  } skid_entry_t;

  logic buffer_q;

  // address generator
  logic addr_valid;
  logic [TDI_FEC_ADDR_W-1:0] addr_address;
  logic addr_last;
  logic issue;

  // reads in flight
  logic [TDI_FECBUF_LATENCY-1:0] flight_valid_q;
  logic [TDI_FECBUF_LATENCY-1:0] flight_last_q;
  logic [TDI_FECBUF_LATENCY-1:0][LANE_W-1:0] flight_lane_q;
  logic [SKID_COUNT_W-1:0] held_q;

  // skid buffer
  logic skid_push;
  skid_entry_t skid_push_entry;
  logic skid_pop;
  logic skid_head_valid;
  skid_entry_t skid_head;
  // for the checker, which compares it with the cells held
  // verilator lint_off UNUSEDSIGNAL
  logic [SKID_COUNT_W-1:0] skid_count;
  // verilator lint_on UNUSEDSIGNAL
  logic done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buffer_q <= 1'b0;
    end else if (blocks_readout_start) begin
      buffer_q <= blocks_readout_buffer;
    end
  end

  mgz_tdi_addr u_addr (
      .clk    (clk),
      .rst_n  (rst_n),
      .start  (blocks_readout_start),
      .job    (blocks_readout_job),
      .valid  (addr_valid),
      .address(addr_address),
      .last   (addr_last),
      .next   (issue)
  );

  // read issue
  assign issue = addr_valid && (held_q < SKID_COUNT_W'(SKID_DEPTH));
  assign readout_fecbuf_read = issue;
  assign readout_fecbuf_buffer = buffer_q;
  assign readout_fecbuf_word = addr_address[TDI_FEC_ADDR_W-1:LANE_W];

  // cells issued and not yet left
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
    end else if (issue != skid_pop) begin
      held_q <= issue ? held_q + 1'b1 : held_q - 1'b1;
    end
  end

  // lane and last beside the RAM pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_valid_q <= '0;
    end else begin
      flight_valid_q <= TDI_FECBUF_LATENCY'({flight_valid_q, issue});
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      flight_lane_q[0] <= addr_address[LANE_W-1:0];
      flight_last_q[0] <= addr_last;
    end
    for (int stage = 1; stage < TDI_FECBUF_LATENCY; stage++) begin
      if (flight_valid_q[stage-1]) begin
        flight_lane_q[stage] <= flight_lane_q[stage-1];
        flight_last_q[stage] <= flight_last_q[stage-1];
      end
    end
  end

  // cell of the word
  assign skid_push = flight_valid_q[TDI_FECBUF_LATENCY-1];
  assign skid_push_entry.last = flight_last_q[TDI_FECBUF_LATENCY-1];
  assign skid_push_entry.data =
      fecbuf_readout_data[flight_lane_q[TDI_FECBUF_LATENCY-1]*CELL_W+:CELL_W];

  mgz_fifo #(
      .WIDTH($bits(skid_entry_t)),
      .DEPTH(SKID_DEPTH)
  ) u_skid (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (skid_push),
      .push_data (skid_push_entry),
      .pop       (skid_pop),
      .head_valid(skid_head_valid),
      .head_data (skid_head),
      .count     (skid_count)
  );

  assign skid_pop = skid_head_valid && cellin_tdi_cell_ready;
  assign tdi_cellin_cell_valid = skid_head_valid;
  assign tdi_cellin_cell = skid_head.data;
  assign tdi_cellin_cell_last = skid_head.last;

  // buffer free once its last cell has left
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q <= 1'b0;
    end else begin
      done_q <= skid_pop && skid_head.last;
    end
  end

  assign readout_blocks_done_valid  = done_q;
  assign readout_blocks_done_buffer = buffer_q;

endmodule
