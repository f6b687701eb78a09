module mgz_seq_report
  import mgz_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          report,
    input  logic          [SUBSLOT_W-1:0] report_subslot,
    input  logic          [ STREAM_W-1:0] report_stream,
    input  logic                          report_err,
    input  logic                          report_bypass,
    input  logic                          report_converged,
    input  mgz_stop_e                     report_cause,
    input  logic          [   ITER_W-1:0] report_started,
    input  logic                          table_error,
    output logic                          seq_pool_decoded_valid,
    output mgz_decoded_t                  seq_pool_decoded,
    output mgz_stat_evt_t [          1:0] seq_regs_evt,
    output mgz_err_t                      seq_regs_err
);

  logic decoded_valid_q;
  mgz_decoded_t decoded_q;
  mgz_stat_evt_t [1:0] evt_q;
  logic table_error_q;
  logic [ITER_W-1:0] iterations;
  mgz_stop_e stop;

  // a table error or a bypass frame reports no iterations and no stop
  always_comb begin
    if (report_err || report_bypass) begin
      iterations = '0;
      stop = STOP_NONE;
    end else begin
      iterations = report_started;
      stop = report_converged ? STOP_CONVERGED : report_cause;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decoded_valid_q <= 1'b0;
      evt_q           <= '0;
      table_error_q   <= 1'b0;
    end else begin
      decoded_valid_q <= report;
      table_error_q   <= table_error;
      evt_q[0].valid  <= report & ~report_err & ~report_bypass;
      evt_q[1].valid  <= report & ~report_err & ~report_bypass & (stop != STOP_CONVERGED);
      if (report) begin
        evt_q[0].kind   <= EVT_ITERATIONS;
        evt_q[0].stream <= report_stream;
        evt_q[0].cause  <= DROP_NO_SLOT;
        evt_q[0].amount <= iterations;
        evt_q[1].kind   <= EVT_NONCONVERGED;
        evt_q[1].stream <= report_stream;
        evt_q[1].cause  <= DROP_NO_SLOT;
        evt_q[1].amount <= ITER_W'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (report) begin
      decoded_q.subslot                <= report_subslot;
      decoded_q.status.iterations      <= iterations;
      decoded_q.status.stop            <= stop;
      decoded_q.status.bch_corrections <= '0;
      decoded_q.status.bch_fail        <= 1'b0;
      decoded_q.status.err             <= report_err ? ERR_TABLE : ERR_NONE;
    end
  end

  assign seq_pool_decoded_valid = decoded_valid_q;
  assign seq_pool_decoded       = decoded_q;
  assign seq_regs_evt           = evt_q;

  always_comb begin
    seq_regs_err = '0;
    seq_regs_err.table_error = table_error_q;
  end

endmodule
