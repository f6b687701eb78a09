module tb_sat_source #(
    parameter int unsigned TUSER_W = 11
) (
    input logic sat_clk,

    output logic [       31:0] tdata,
    output logic [TUSER_W-1:0] tuser,
    output logic               tvalid,
    input  logic               tready
);
  import tb_pkg::*;

  typedef struct {
    logic [31:0]        data;
    logic [TUSER_W-1:0] user;
    int unsigned        gap;
  } sat_cell_t;

  sat_cell_t cells[$];

  // a cell presented while tready is low is lost, as with a demodulator that
  // has no flow control
  int unsigned cells_taken = 0;
  int unsigned cells_lost = 0;
  int unsigned frames_started = 0;
  int unsigned gap_left = 0;
  bit presenting = 1'b0;

  // span of the presented cells in port cycles, from the last restart
  longint port_cycle = 0;
  longint first_valid_cycle = -1;
  longint last_valid_cycle = -1;
  longint valid_cycles = 0;

  // random idle cycles between cells, 0 keeps the port busy
  int unsigned max_gap = 0;
  // fill the tuser fields of cells after the first with noise, which the
  // port must ignore
  bit scramble_sideband = 1'b1;

  initial begin
    tdata  = '0;
    tuser  = '0;
    tvalid = 1'b0;
  end

  function automatic logic [TUSER_W-1:0] sideband(bit start, int unsigned modcod,
                                                  int unsigned stream);
    logic [TUSER_W-1:0] user;
    user = '0;
    user[0] = start;
    user[7:1] = 7'(modcod);
    user[10:8] = 3'(stream);
    return user;
  endfunction

  function automatic void push_cell(logic [31:0] data, logic [TUSER_W-1:0] user, int unsigned gap);
    sat_cell_t item;
    item.data = data;
    item.user = user;
    item.gap  = gap;
    cells.push_back(item);
  endfunction

  // queue the first cell_limit cells of a frame; cell_limit 0 sends all
  function automatic void push_frame(ref logic [31:0] frame_cells[$], input int unsigned stream,
                                     input int unsigned modcod, input int unsigned cell_limit,
                                     input int unsigned gap_before);
    int unsigned count = frame_cells.size();
    if (cell_limit != 0 && cell_limit < count) count = cell_limit;
    for (int unsigned n = 0; n < count; n++) begin
      logic [TUSER_W-1:0] user = sideband(n == 0, modcod, stream);
      int unsigned gap = n == 0 ? gap_before : (max_gap == 0 ? 0 : $urandom_range(max_gap, 0));
      if (n != 0 && scramble_sideband) user[TUSER_W-1:1] = (TUSER_W - 1)'($urandom);
      push_cell(frame_cells[n], user, gap);
    end
  endfunction

  function automatic bit idle();
    return cells.size() == 0 && !tvalid && gap_left == 0;
  endfunction

  task automatic wait_idle(input int unsigned max_cycles, output bit ok);
    int unsigned waited = 0;
    ok = 1'b1;
    while (!idle()) begin
      @(posedge sat_clk);
      waited++;
      if (waited > max_cycles) begin
        ok = 1'b0;
        break;
      end
    end
  endtask

  function automatic void flush();
    cells.delete();
  endfunction

  function automatic void restart_span();
    first_valid_cycle = -1;
    last_valid_cycle = -1;
    valid_cycles = 0;
  endfunction

  always @(posedge sat_clk) begin
    port_cycle++;
    if (tvalid) begin
      if (tready) cells_taken++;
      else cells_lost++;
      if (tuser[0]) frames_started++;
      if (first_valid_cycle < 0) first_valid_cycle = port_cycle;
      last_valid_cycle = port_cycle;
      valid_cycles++;
    end
    if (cells.size() != 0 && gap_left == 0 && !presenting) begin
      gap_left   = cells[0].gap;
      presenting = 1'b1;
    end
    if (presenting && gap_left == 0) begin
      automatic sat_cell_t item = cells.pop_front();
      tdata  <= item.data;
      tuser  <= item.user;
      tvalid <= 1'b1;
      presenting = 1'b0;
    end else begin
      if (gap_left != 0) gap_left--;
      tvalid <= 1'b0;
      tdata  <= 'x;
      tuser  <= 'x;
    end
  end

endmodule
