module mgz_bitdi_rows_chk
  import mgz_pkg::*;
#(
    parameter int unsigned ADDR_W = 9,
    parameter int unsigned WAIT_DEPTH = 16,
    parameter int unsigned COUNT_W = 5
) (
    input logic clk,
    input logic rst_n,
    input logic [1:0] bank_write,
    input logic [ADDR_W-1:0] bank_addr_0,
    input logic [ADDR_W-1:0] bank_addr_1,
    input logic [1:0] rd_en,
    input logic [ADDR_W-1:0] rd_addr_0,
    input logic [ADDR_W-1:0] rd_addr_1,
    input logic clear,
    input logic in_valid,
    input logic flush,
    input logic stage_valid,
    input logic complete_second,
    input logic [4:0] fill_end,
    input logic behind,
    input logic second_valid,
    input logic direct,
    input logic wait_push,
    input logic defer_now,
    input logic [COUNT_W-1:0] wait_count,
    input logic [COUNT_W-1:0] wait_deferred
);

  // a word is never read in the cycle it is written, where the macros' read
  // data is not defined
  assert property (@(posedge clk) disable iff (!rst_n)
    !(bank_write[0] && rd_en[0] && bank_addr_0 == rd_addr_0)
        && !(bank_write[1] && rd_en[1] && bank_addr_1 == rd_addr_1))
  else $error("parity row store read and write of one word in one cycle");

  // a stream stops before its close, and a beat never spans three words
  assert property (@(posedge clk) disable iff (!rst_n) !(in_valid && flush && stage_valid))
  else $error("parity row store flushed under a beat");

  // one flush between clears and beats, as the mutant miter of the row store
  // assumes
  logic flushed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flushed_q <= 1'b0;
    end else if (clear || in_valid) begin
      flushed_q <= 1'b0;
    end else if (flush) begin
      flushed_q <= 1'b1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) !(flush && flushed_q))
  else $error("parity row store flushed again without a clear or a beat");

  assert property (@(posedge clk) disable iff (!rst_n) in_valid && complete_second |-> fill_end < 5'd24)
  else $error("parity beat past its second word");

  // the waiting words: never more than fit, only column-row words of the
  // next frame, and a closing frame's flush never queues behind them
  assert property (@(posedge clk) disable iff (!rst_n)
    wait_push |-> wait_count < COUNT_W'(WAIT_DEPTH))
  else $error("parity word wait queue overflow");

  assert property (@(posedge clk) disable iff (!rst_n) second_valid |-> direct)
  else $error("parity row store second word of a beat waited");

  assert property (@(posedge clk) disable iff (!rst_n)
    wait_push && !defer_now && behind |-> wait_deferred == '0)
  else $error("a draining frame's word queued behind the next frame's");

  assert property (@(posedge clk) disable iff (!rst_n)
    wait_deferred <= wait_count && (behind || wait_deferred == '0 || $past(
      behind
  )))
  else $error("parity word wait queue deferred count out of step");

endmodule

bind mgz_bitdi_rows mgz_bitdi_rows_chk #(
    .ADDR_W(ADDR_W),
    .WAIT_DEPTH(WAIT_DEPTH),
    .COUNT_W($clog2(WAIT_DEPTH + 1))
) u_rows_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .bank_write     (bank_write),
    .bank_addr_0    (bank_addr[0]),
    .bank_addr_1    (bank_addr[1]),
    .rd_en          (rd_en),
    .rd_addr_0      (rd_addr[0]),
    .rd_addr_1      (rd_addr[1]),
    .clear          (clear),
    .in_valid       (in_valid),
    .flush          (flush),
    .stage_valid    (stage_q.valid),
    .complete_second(complete_second),
    .fill_end       (fill_end),
    .behind         (behind),
    .second_valid   (write_q[1].valid),
    .direct         (direct),
    .wait_push      (wait_push),
    .defer_now      (defer_now),
    .wait_count     (wait_count_q),
    .wait_deferred  (wait_deferred_q)
);
