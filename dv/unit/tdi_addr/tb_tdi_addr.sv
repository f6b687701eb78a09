module tb_tdi_addr;

  import mgz_pkg::*;
  import mgz_tdi_pkg::*;

  localparam int IDLE_CHECK = 12;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic start = 1'b0;
  mgz_tdi_addr_job_t job = '0;
  logic next = 1'b0;
  logic valid;
  logic [TDI_FEC_ADDR_W-1:0] address;
  logic last;

  always #1 clk = ~clk;

  mgz_tdi_addr u_dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .start  (start),
      .job    (job),
      .valid  (valid),
      .address(address),
      .last   (last),
      .next   (next)
  );

  int passed = 0;
  int failed = 0;
  int file;

  `include "tb_tdi_case.svh"

  task automatic pulse_start();
    @(negedge clk);
    job   = case_job();
    start = 1'b1;
    next  = 1'($urandom_range(1));
    @(negedge clk);
    start = 1'b0;
    job   = '1;
  endtask

  // takes addresses until the last or until stop addresses are taken; the
  // count of wrong ones is returned
  task automatic take(input int stop, output int errors);
    int q;
    int cycles;
    int limit;
    int bubbles;
    bit running;
    q = 0;
    cycles = 0;
    bubbles = 0;
    errors = 0;
    running = 1'b0;
    limit = 64 + n_cells * 400 / pace;
    while (q < stop && cycles < limit) begin
      next = ($urandom_range(99) < pace);
      if (valid) running = 1'b1;
      else if (running) bubbles++;
      if (valid && next) begin
        if (int'(address) != expected[q] || last != (q == n_cells - 1)) begin
          if (errors < 5) begin
            $display("  %s: address %0d is %0d last %0d, expected %0d last %0d", name, q, address,
                     last, expected[q], q == n_cells - 1);
          end
          errors++;
        end
        q++;
      end
      @(negedge clk);
      cycles++;
    end
    if (q < stop) begin
      $display("  %s: %0d of %0d addresses after %0d cycles", name, q, stop, cycles);
      errors++;
    end
    if (pace == 100 && bubbles != 0) begin
      $display("  %s: %0d cycles without an address at full rate", name, bubbles);
      errors++;
    end
  endtask

  task automatic run_case(input int c);
    int errors;
    int more;
    errors = 0;

    // now and then a start in the middle of a job, which must begin afresh
    if (c % 5 == 2) begin
      pulse_start();
      take($urandom_range(n_cells - 1, 1), more);
      errors += more;
    end

    pulse_start();
    take(n_cells, more);
    errors += more;

    // nothing after the last
    for (int cycle = 0; cycle < IDLE_CHECK; cycle++) begin
      next = 1'($urandom_range(1));
      if (valid) begin
        $display("  %s: address %0d after the last", name, address);
        errors++;
        break;
      end
      @(negedge clk);
    end
    next = 1'b0;

    if (errors == 0) begin
      $display("PASS %s", name);
      passed++;
    end else begin
      $display("FAIL %s: %0d errors", name, errors);
      failed++;
    end
  endtask

  initial begin
    string path;
    int seed;
    int count;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (!$value$plusargs("vectors=%s", path)) $fatal(1, "no +vectors given");
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "cannot open %s", path);
    if ($fscanf(file, "cases %d\n", count) != 1 || count < 1)
      $fatal(1, "no case count in %s", path);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int c = 0; c < count; c++) begin
      if (!read_case(c)) begin
        failed++;
        break;
      end
      run_case(c);
      repeat ($urandom_range(3)) @(negedge clk);
      // a reset between two jobs, once
      if (c == count / 2) begin
        rst_n = 1'b0;
        @(negedge clk);
        rst_n = 1'b1;
      end
    end
    $fclose(file);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
