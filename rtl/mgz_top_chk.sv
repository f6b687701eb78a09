// checkers sample the reset in their disable clauses, and the queue's peak
// is a statistic of the whole run, kept across resets from its initial value
/* verilator lint_off SYNCASYNCNET */
/* verilator lint_off PROCASSINIT */
module mgz_top_chk #(
    parameter int unsigned QUEUE_COUNT_W = 7
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic [QUEUE_COUNT_W-1:0] queue_count
);

  // The bit deinterleaver's chunk queue stays within the bound that the
  // first-touch hold gives with the sequencer present. The value is the
  // checker's own, so that a wrong hold level in the design is caught.
  localparam int unsigned QUEUE_BOUND = 52;

  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(queue_count) <= QUEUE_BOUND)
  else
    $error(
        "chunk queue holds %0d chunks, over its bound of %0d", $sampled(queue_count), QUEUE_BOUND
    );

  // largest count of the run, across resets
  int unsigned queue_peak = 0;

  always_ff @(posedge clk) begin
    if (rst_n && 32'(queue_count) > queue_peak) begin
      queue_peak <= 32'(queue_count);
    end
  end

  final $display("chunk queue peak: %0d of %0d", queue_peak, QUEUE_BOUND);

endmodule

bind mgz_top mgz_top_chk u_top_chk (
    .clk        (clk),
    .rst_n      (u_bitdi.rst_n),
    .queue_count(u_bitdi.u_out.queue_count)
);
