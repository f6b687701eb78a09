module tb_bch_bm;

  import mgz_pkg::*;
  import mgz_bch_gf_pkg::*;

  localparam int MAX_CASES = 512;
  localparam int STEP_LIMIT = 4 * SYN_COUNT;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic load_s0 = 1'b0;
  gf_t [SYN_COUNT-1:0] syndromes_s0;
  logic [BCH_T_W-1:0] t_s0;
  logic is_short_s0;
  logic done;
  gf_t [BCH_T_MAX:0] locator;
  logic [BCH_T_W-1:0] length;
  logic length_over_t;

  always #1 clk = ~clk;

  mgz_bch_bm u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .load_s0      (load_s0),
      .syndromes_s0 (syndromes_s0),
      .t_s0         (t_s0),
      .is_short_s0  (is_short_s0),
      .done         (done),
      .locator      (locator),
      .length       (length),
      .length_over_t(length_over_t)
  );

  // one syndrome set a line: is_short, t, L, zero pattern of C_0 .. C_t, S_1 .. S_2t
  int case_short[MAX_CASES];
  int case_t[MAX_CASES];
  int case_length[MAX_CASES];
  logic [BCH_T_MAX:0] case_pattern[MAX_CASES];
  gf_t [SYN_COUNT-1:0] case_syndromes[MAX_CASES];
  int case_count;

  task automatic read_cases(input string path);
    int file;
    int value;
    logic [31:0] word;
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "cannot open %s", path);
    if ($fscanf(file, "cases %d\n", case_count) != 1 || case_count > MAX_CASES) begin
      $fatal(1, "bad case count in %s", path);
    end
    for (int c = 0; c < case_count; c++) begin
      if ($fscanf(file, "%d %d %d %h", case_short[c], case_t[c], case_length[c], word) != 4) begin
        $fatal(1, "bad case %0d in %s", c, path);
      end
      case_pattern[c] = (BCH_T_MAX + 1)'(word);
      for (int s = 0; s < SYN_COUNT; s++) begin
        if ($fscanf(file, "%h", value) != 1) $fatal(1, "bad syndrome in case %0d", c);
        case_syndromes[c][s] = gf_t'(value);
      end
    end
    $fclose(file);
  endtask

  int passed = 0;
  int failed = 0;
  int over_seen = 0;

  task automatic run_case(input int c);
    int errors;
    int steps;
    int t;
    bit over;
    errors = 0;
    t = case_t[c];
    over = case_length[c] > t;
    @(negedge clk);
    load_s0 = 1'b1;
    syndromes_s0 = case_syndromes[c];
    t_s0 = BCH_T_W'(t);
    is_short_s0 = 1'(case_short[c]);
    @(negedge clk);
    load_s0 = 1'b0;
    syndromes_s0 = '1;
    steps = 0;
    while (!done && steps < STEP_LIMIT) begin
      @(negedge clk);
      steps++;
    end
    if (!done) begin
      $display("FAIL case %0d: no result after %0d cycles", c, STEP_LIMIT);
      failed++;
      return;
    end
    if (length_over_t != over) begin
      $display("FAIL case %0d: t %0d L %0d, length-above-t flag %0d", c, t, case_length[c],
               length_over_t);
      errors++;
    end
    if (!over) begin
      if (int'(length) != case_length[c]) begin
        $display("FAIL case %0d: length %0d, expected %0d", c, length, case_length[c]);
        errors++;
      end
      for (int j = 0; j <= BCH_T_MAX; j++) begin
        if ((locator[j] != '0) != (j <= t && case_pattern[c][j])) begin
          $display("FAIL case %0d: locator term %0d is %h, expected %s", c, j, locator[j],
                   (j <= t && case_pattern[c][j]) ? "nonzero" : "zero");
          errors++;
        end
      end
    end else begin
      over_seen++;
    end
    if (errors == 0) passed++;
    else failed++;
  endtask

  initial begin
    string path;
    if (!$value$plusargs("vectors=%s", path)) $fatal(1, "no +vectors given");
    read_cases(path);
    t_s0 = '0;
    is_short_s0 = 1'b0;
    syndromes_s0 = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int c = 0; c < case_count; c++) begin
      run_case(c);
      // a reset between two sets, now and then
      if (c % 37 == 36) begin
        @(negedge clk);
        rst_n = 1'b0;
        @(negedge clk);
        rst_n = 1'b1;
      end
    end
    if (over_seen == 0) begin
      $display("FAIL vectors: no set with L above t");
      failed++;
    end
    $display("syndrome sets %0d, above t %0d", case_count, over_seen);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
