string name;
int n_d;
int n_cells;
logic [TDI_REG_MAX-1:0] taps;
logic [TDI_REG_MAX*TDI_PERM_W-1:0] perm;
int cols;
int n_r;
int stride;
int shift;
int pace;
int expected[];

function automatic bit read_case(int c);
  logic [31:0] word;
  if ($fscanf(
          file,
          "case %s %d %d %h %h %d %d %d %d %d\n",
          name,
          n_d,
          n_cells,
          taps,
          perm,
          cols,
          n_r,
          stride,
          shift,
          pace
      ) != 10) begin
    $display("FAIL vectors: bad header of case %0d", c);
    return 1'b0;
  end
  expected = new[n_cells];
  for (int q = 0; q < n_cells; q++) begin
    if ($fscanf(file, "%h\n", word) != 1) begin
      $display("FAIL vectors: case %s ends at address %0d", name, q);
      return 1'b0;
    end
    expected[q] = int'(word);
  end
  return 1'b1;
endfunction

// the job of the case read last
function automatic mgz_tdi_addr_job_t case_job();
  mgz_tdi_addr_job_t result;
  result = '0;
  result.n_cells = TDI_CELLS_W'(n_cells);
  result.n_d = TDI_ND_W'(n_d);
  result.generator.taps = taps;
  result.generator.perm = perm;
  result.cols = TDI_COLS_W'(cols);
  result.n_r = TDI_CELLS_W'(n_r);
  result.stride = TDI_ROWS_W'(stride);
  result.shift = TDI_CELLS_W'(shift);
  return result;
endfunction
