module mgz_tdi_addr
  import mgz_pkg::*;
  import mgz_tdi_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic              start,
    input mgz_tdi_addr_job_t job,

    output logic                      valid,
    output logic [TDI_FEC_ADDR_W-1:0] address,
    output logic                      last,
    input  logic                      next
);

  localparam int unsigned SELECT_BITS = 2 ** TDI_PERM_W;
  localparam int unsigned WRAP_W = TDI_CELLS_W + 1;

  typedef logic [TDI_REG_MAX-1:0] register_t;
  typedef logic [TDI_CELLS_W-1:0] value_t;
  typedef logic [TDI_REG_MAX-1:0][TDI_PERM_W-1:0] perm_t;

  // job and constants derived from it
  mgz_tdi_addr_job_t job_q;
  logic setup_s0_q;
  logic setup_s1_q;
  register_t feedback_bit_q;
  register_t low_mask_q;
  value_t odd_bit_q;
  logic [WRAP_W-1:0] wrap_q;
  logic [TDI_ROWS_W-1:0] gap_q;
  logic [TDI_COLS_MAX-1:1] column_used_q;
  value_t [TDI_COLS_MAX-1:1] boundary_q;
  logic [TDI_COLS_MAX-1:0][TDI_FEC_ADDR_W-1:0] offset_q;

  // generator state: R_i, R_(i+1), i mod 2, i == 0, candidates still to emit
  logic run_q;
  register_t now_q;
  register_t ahead_q;
  logic odd_q;
  logic first_q;
  value_t remaining_q;

  // pipeline
  logic advance;
  logic valid_s0_q;
  logic last_s0_q;
  value_t l0_s0_q;
  logic valid_s1_q;
  logic last_s1_q;
  value_t cell_s1_q;
  logic valid_s2_q;
  logic last_s2_q;
  value_t cell_s2_q;
  logic [TDI_FEC_ADDR_W-1:0] offset_s2_q;
  logic valid_s3_q;
  logic last_s3_q;
  logic [TDI_FEC_ADDR_W-1:0] address_s3_q;

  function automatic register_t step(register_t register, register_t taps, register_t feedback_bit);
    return (register >> 1) | (^(register & taps) ? feedback_bit : '0);
  endfunction

  // Two steps at once, with both feedback bits from parity trees side by
  // side; in series the two trees were the longest path of the unit. The
  // second bit sees the first through the top tap alone, since the bits
  // above the register are zero.
  function automatic register_t step_twice(register_t register, register_t taps,
                                           register_t feedback_bit);
    logic first;
    logic second;
    first  = ^(register & taps);
    second = ^((register >> 1) & taps) ^ (first && ((taps & feedback_bit) != '0));
    return (register >> 2) | (first ? feedback_bit >> 1 : '0) | (second ? feedback_bit : '0);
  endfunction

  function automatic value_t candidate(register_t register, logic odd, register_t low_mask,
                                       value_t odd_bit, perm_t perm);
    logic [SELECT_BITS-1:0] source;
    value_t value;
    source = SELECT_BITS'(register);
    value  = odd ? odd_bit : '0;
    for (int j = 0; j < TDI_REG_MAX; j++) begin
      value[j] = value[j] | (source[perm[j]] & low_mask[j]);
    end
    return value;
  endfunction

  // job capture
  always_ff @(posedge clk) begin
    if (start) begin
      job_q <= job;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      setup_s0_q <= 1'b0;
      setup_s1_q <= 1'b0;
    end else begin
      setup_s0_q <= start;
      setup_s1_q <= setup_s0_q && !start;
    end
  end

  // register masks, wrap, column boundaries
  always_ff @(posedge clk) begin
    if (setup_s0_q) begin
      low_mask_q     <= register_t'((1 << (job_q.n_d - 1'b1)) - 1);
      feedback_bit_q <= register_t'(1 << (job_q.n_d - TDI_ND_W'(2)));
      odd_bit_q      <= value_t'(1 << (job_q.n_d - 1'b1));
      wrap_q         <= WRAP_W'(job_q.shift) - WRAP_W'(job_q.n_cells);
      gap_q          <= job_q.stride - TDI_ROWS_W'(job_q.n_r);
      for (int column = 1; column < TDI_COLS_MAX; column++) begin
        column_used_q[column] <= TDI_COLS_W'(column) < job_q.cols;
        boundary_q[column]    <= value_t'(job_q.n_r * value_t'(column));
      end
    end
  end

  // cells still to address
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      remaining_q <= '0;
    end else if (setup_s0_q) begin
      remaining_q <= job_q.n_cells;
    end else if (run_q && advance) begin
      remaining_q <= remaining_q - 1'b1;
    end
  end

  // address offset of each column: c * (stride - N_r)
  always_ff @(posedge clk) begin
    if (setup_s1_q) begin
      for (int column = 0; column < TDI_COLS_MAX; column++) begin
        offset_q[column] <= TDI_FEC_ADDR_W'(gap_q * TDI_ROWS_W'(column));
      end
    end
  end

  assign advance = !valid_s3_q || next;

  // generator: take candidate i and step once, or candidate i + 1 and step
  // twice; an even candidate is always below N_cells
  register_t taps;
  value_t first_value;
  value_t second_value;
  register_t after_ahead;
  register_t two_after_ahead;
  logic first_kept;
  logic emit_last;

  // taps above the register meet only zero bits, so they need no mask
  assign taps = job_q.generator.taps;
  assign first_value = candidate(now_q, odd_q, low_mask_q, odd_bit_q, job_q.generator.perm);
  assign second_value = candidate(ahead_q, !odd_q, low_mask_q, odd_bit_q, job_q.generator.perm);
  assign first_kept = first_value < job_q.n_cells;
  assign after_ahead = first_q ? register_t'(1) : step(ahead_q, taps, feedback_bit_q);
  assign two_after_ahead = first_q ? step(
      register_t'(1), taps, feedback_bit_q
  ) : step_twice(
      ahead_q, taps, feedback_bit_q
  );
  assign emit_last = remaining_q == value_t'(1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q   <= 1'b0;
      now_q   <= '0;
      ahead_q <= '0;
      odd_q   <= 1'b0;
      first_q <= 1'b0;
    end else if (start) begin
      run_q <= 1'b0;
    end else if (setup_s0_q) begin
      run_q   <= 1'b1;
      now_q   <= '0;
      ahead_q <= '0;
      odd_q   <= 1'b0;
      first_q <= 1'b1;
    end else if (run_q && advance) begin
      run_q   <= !emit_last;
      first_q <= 1'b0;
      if (first_kept) begin
        now_q   <= ahead_q;
        ahead_q <= after_ahead;
        odd_q   <= !odd_q;
      end else begin
        now_q   <= after_ahead;
        ahead_q <= two_after_ahead;
      end
    end
  end

  // stage valids and last flags; a start flushes the pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s0_q <= 1'b0;
      valid_s1_q <= 1'b0;
      valid_s2_q <= 1'b0;
      valid_s3_q <= 1'b0;
      last_s0_q  <= 1'b0;
      last_s1_q  <= 1'b0;
      last_s2_q  <= 1'b0;
      last_s3_q  <= 1'b0;
    end else if (start) begin
      valid_s0_q <= 1'b0;
      valid_s1_q <= 1'b0;
      valid_s2_q <= 1'b0;
      valid_s3_q <= 1'b0;
    end else if (advance) begin
      valid_s0_q <= run_q;
      valid_s1_q <= valid_s0_q;
      valid_s2_q <= valid_s1_q;
      valid_s3_q <= valid_s2_q;
      last_s0_q  <= run_q && emit_last;
      last_s1_q  <= last_s0_q;
      last_s2_q  <= last_s1_q;
      last_s3_q  <= last_s2_q;
    end
  end

  // s0: L_0
  always_ff @(posedge clk) begin
    if (advance && run_q) begin
      l0_s0_q <= first_kept ? first_value : second_value;
    end
  end

  // s1: L_0 + P(r), less N_cells when that is not negative
  logic [WRAP_W-1:0] wrapped_s0;

  assign wrapped_s0 = WRAP_W'(l0_s0_q) + wrap_q;

  always_ff @(posedge clk) begin
    if (advance && valid_s0_q) begin
      cell_s1_q <= wrapped_s0[WRAP_W-1] ? l0_s0_q + job_q.shift : wrapped_s0[TDI_CELLS_W-1:0];
    end
  end

  // s2: column by boundary compares
  logic [  TDI_COLS_MAX-1:0] at_or_above_s1;
  logic [  TDI_COLS_MAX-1:0] column_s1;
  logic [TDI_FEC_ADDR_W-1:0] offset_s1;

  always_comb begin
    at_or_above_s1[0] = 1'b1;
    for (int column = 1; column < TDI_COLS_MAX; column++) begin
      at_or_above_s1[column] = column_used_q[column] && (cell_s1_q >= boundary_q[column]);
    end
  end

  assign column_s1 = at_or_above_s1 & ~(at_or_above_s1 >> 1);

  always_comb begin
    offset_s1 = '0;
    for (int column = 0; column < TDI_COLS_MAX; column++) begin
      offset_s1 = offset_s1 | (column_s1[column] ? offset_q[column] : '0);
    end
  end

  always_ff @(posedge clk) begin
    if (advance && valid_s1_q) begin
      cell_s2_q   <= cell_s1_q;
      offset_s2_q <= offset_s1;
    end
  end

  // s3: address = c * stride + (L - c * N_r)
  always_ff @(posedge clk) begin
    if (advance && valid_s2_q) begin
      address_s3_q <= TDI_FEC_ADDR_W'(cell_s2_q) + offset_s2_q;
    end
  end

  assign valid   = valid_s3_q;
  assign address = address_s3_q;
  assign last    = last_s3_q;

endmodule
