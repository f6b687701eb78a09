module tb_irq_watch #(
    parameter int unsigned STREAMS = 8
) (
    input logic               clk,
    input logic               rst_n,
    input logic [STREAMS-1:0] irq_stream,
    input logic               irq_error
);
  import tb_pkg::*;

  int unsigned stream_rises[STREAMS];
  int unsigned error_rises = 0;
  // time of the latest rising edge of each stream interrupt
  time stream_rise_time[STREAMS];
  int unsigned unknown_samples = 0;
  logic [STREAMS-1:0] stream_prev = '0;
  logic error_prev = 1'b0;

  initial begin
    foreach (stream_rises[s]) stream_rises[s] = 0;
  end

  function automatic void clear_counts();
    foreach (stream_rises[s]) stream_rises[s] = 0;
    error_rises = 0;
  endfunction

  // interrupts are level outputs of control state, so they must be known
  // whenever the core is out of reset
  always @(posedge clk) begin
    if (rst_n) begin
      if ($isunknown({irq_stream, irq_error})) begin
        unknown_samples++;
        if (unknown_samples == 1) tb_error("interrupt output unknown out of reset");
      end
      for (int unsigned s = 0; s < STREAMS; s++) begin
        if (irq_stream[s] === 1'b1 && stream_prev[s] !== 1'b1) begin
          stream_rises[s]++;
          stream_rise_time[s] = $time;
        end
      end
      if (irq_error === 1'b1 && error_prev !== 1'b1) error_rises++;
    end
    stream_prev <= irq_stream;
    error_prev  <= irq_error;
  end

  task automatic wait_stream(input int unsigned stream, input int unsigned max_cycles,
                             output bit ok);
    ok = 1'b0;
    for (int unsigned n = 0; n < max_cycles; n++) begin
      if (irq_stream[stream] === 1'b1) begin
        ok = 1'b1;
        break;
      end
      @(posedge clk);
    end
  endtask

  task automatic wait_error(input int unsigned max_cycles, output bit ok);
    ok = 1'b0;
    for (int unsigned n = 0; n < max_cycles; n++) begin
      if (irq_error === 1'b1) begin
        ok = 1'b1;
        break;
      end
      @(posedge clk);
    end
  endtask

endmodule
