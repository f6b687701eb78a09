module tb_tdi_readout;

  import mgz_pkg::*;
  import mgz_tdi_pkg::*;

  localparam int IDLE_CHECK = 12;
  localparam int WORD_W = CELLS_PER_BEAT * 32;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic start = 1'b0;
  logic start_buffer = 1'b0;
  mgz_tdi_addr_job_t job = '0;
  logic done_valid;
  logic done_buffer;
  logic read;
  logic read_buffer;
  logic [TDI_FEC_WORD_W-1:0] read_word;
  logic [WORD_W-1:0] read_data;
  logic cell_valid;
  logic [31:0] cell_data;
  logic cell_last;
  logic ready = 1'b0;

  always #1 clk = ~clk;

  mgz_tdi_readout u_dut (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .blocks_readout_start      (start),
      .blocks_readout_buffer     (start_buffer),
      .blocks_readout_job        (job),
      .readout_blocks_done_valid (done_valid),
      .readout_blocks_done_buffer(done_buffer),
      .readout_fecbuf_read       (read),
      .readout_fecbuf_buffer     (read_buffer),
      .readout_fecbuf_word       (read_word),
      .fecbuf_readout_data       (read_data),
      .tdi_cellin_cell_valid     (cell_valid),
      .tdi_cellin_cell           (cell_data),
      .tdi_cellin_cell_last      (cell_last),
      .cellin_tdi_cell_ready     (ready)
  );

  // FEC buffers: each cell holds its case tag, buffer and address, so a cell
  // read from the wrong place or left over from an earlier job shows
  int tag = 0;

  function automatic logic [31:0] cell_value(int case_tag, logic buffer, int address);
    return {8'(case_tag), 7'd0, buffer, 16'(address)};
  endfunction

  logic [WORD_W-1:0] data_s1_q;
  logic [WORD_W-1:0] data_s2_q;

  always_ff @(posedge clk) begin
    if (read) begin
      for (int k = 0; k < CELLS_PER_BEAT; k++) begin
        data_s1_q[32*k+:32] <= cell_value(tag, read_buffer, int'(read_word) * CELLS_PER_BEAT + k);
      end
    end else begin
      data_s1_q <= 'x;
    end
    data_s2_q <= data_s1_q;
  end

  assign read_data = data_s2_q;

  int passed = 0;
  int failed = 0;
  int file;
  int done_seen = 0;

  always_ff @(posedge clk) begin
    if (done_valid) done_seen <= done_seen + 1;
  end

  `include "tb_tdi_case.svh"

  task automatic run_case(input int c);
    int   errors;
    int   q;
    int   cycles;
    int   limit;
    int   gaps;
    int   done_before;
    logic buffer;
    errors = 0;
    buffer = 1'($urandom_range(1));
    tag = c + 1;

    job = case_job();
    start = 1'b1;
    start_buffer = buffer;
    done_before = done_seen;
    @(negedge clk);
    start = 1'b0;
    start_buffer = !buffer;
    job = '1;

    q = 0;
    cycles = 0;
    gaps = 0;
    limit = 64 + n_cells * 400 / pace;
    while (q < n_cells && cycles < limit) begin
      ready = ($urandom_range(99) < pace);
      if (!cell_valid && q != 0) gaps++;
      if (cell_valid && ready) begin
        if (cell_data != cell_value(
                tag, buffer, expected[q]
            ) || cell_last != (q == n_cells - 1)) begin
          if (errors < 5) begin
            $display("  %s: cell_data %0d is %h last %0d, expected %h last %0d", name, q,
                     cell_data, cell_last, cell_value(tag, buffer, expected[q]), q == n_cells - 1);
          end
          errors++;
        end
        q++;
      end
      if (done_seen != done_before) begin
        $display("  %s: done after %0d of %0d cells", name, q, n_cells);
        errors++;
        break;
      end
      @(negedge clk);
      cycles++;
    end
    if (q < n_cells) begin
      $display("  %s: %0d of %0d cells after %0d cycles", name, q, n_cells, cycles);
      errors++;
    end
    if (pace == 100 && gaps != 0) begin
      $display("  %s: %0d cycles without a cell_data at full rate", name, gaps);
      errors++;
    end

    // one done for the buffer, and no cell after the last
    for (int cycle = 0; cycle < IDLE_CHECK; cycle++) begin
      ready = 1'($urandom_range(1));
      if (cell_valid) begin
        $display("  %s: cell_data %h after the last", name, cell_data);
        errors++;
        break;
      end
      if (done_valid && done_buffer != buffer) begin
        $display("  %s: done for buffer %0d, expected %0d", name, done_buffer, buffer);
        errors++;
      end
      @(negedge clk);
    end
    if (done_seen != done_before + 1) begin
      $display("  %s: %0d done pulses", name, done_seen - done_before);
      errors++;
    end
    ready = 1'b0;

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
    @(negedge clk);
    for (int c = 0; c < count; c++) begin
      if (!read_case(c)) begin
        failed++;
        break;
      end
      run_case(c);
      repeat ($urandom_range(2)) @(negedge clk);
    end
    $fclose(file);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
