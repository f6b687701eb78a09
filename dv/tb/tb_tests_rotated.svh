// rotated constellations (demapper class 2), included in tb

localparam logic [1:0] CLASS_ROTATED = 2'd2;
localparam int unsigned IQ_LIMIT = 2047;

function automatic bit frame_rotated(int unsigned frame);
  return frame_mode[frame][1:0] == CLASS_ROTATED;
endfunction

function automatic int unsigned frame_bits(int unsigned frame);
  return 32'(frame_mode[frame][7:4]);
endfunction

function automatic bit frame_is_short(int unsigned frame);
  logic [31:0] status0 = expected_word(frames[frame].stream, frames[frame].index, 0);
  return status0[19];
endfunction

function automatic logic [3:0] frame_error(int unsigned frame);
  logic [31:0] status1 = expected_word(frames[frame].stream, frames[frame].index, 1);
  return status1[19:16];
endfunction

// case checks

// a rotated memory frame of every size (BITS 2, 4, 6 and 8) in each frame
// length asked for
function automatic void check_rotated_sizes(string what, bit need_normal, bit need_short);
  for (int unsigned bits = 2; bits <= 8; bits += 2) begin
    bit seen[2] = '{1'b0, 1'b0};
    foreach (frames[n]) begin
      if (frames[n].lane == 0 && frame_rotated(n) && frame_bits(n) == bits) begin
        seen[frame_is_short(n)] = 1'b1;
      end
    end
    tb_check((seen[0] || !need_normal) && (seen[1] || !need_short) && (seen[0] || seen[1]),
             $sformatf(
             "%s has no rotated memory frame of %0d bits in each length asked for", what, bits));
  end
endfunction

// stream 0 alternates rotated and unrotated frames through one table set
// whose next contents are staged, so every frame after the first needs a
// shadow-bank load and a commit
function automatic void check_alternation();
  int previous = -1;
  int unsigned switches = 0;
  foreach (frames[n]) begin
    bit same_set;
    bit staged;
    if (frames[n].stream != 0) continue;
    if (previous >= 0) begin
      same_set = frames[n].table_set == frames[previous].table_set;
      staged   = case_set[n] != case_set[previous];
      tb_check(same_set && staged && frame_rotated(n) != frame_rotated(previous), $sformatf(
               "frames %0d and %0d of stream 0 do not alternate one table set", previous, n));
      switches++;
    end
    previous = n;
  end
  tb_check(switches >= 3, "stream 0 switches its table set fewer than three times");
endfunction

// the weights of received cell 0, cell 1 and the last cell, which each
// size must have at zero in some frame
task automatic check_pairing_patterns();
  cell_queue_t cells;
  bit ok;
  for (int unsigned bits = 2; bits <= 8; bits += 2) begin
    bit zero[3] = '{1'b0, 1'b0, 1'b0};
    foreach (frames[n]) begin
      if (!frame_rotated(n) || frame_bits(n) != bits) continue;
      read_cells(n, cells, ok);
      if (!ok) return;
      if (cells[0][31:24] == 0) zero[0] = 1'b1;
      if (cells[1][31:24] == 0) zero[1] = 1'b1;
      if (cells[cells.size()-1][31:24] == 0) zero[2] = 1'b1;
    end
    tb_check(
        zero[0] && zero[1] && zero[2], $sformatf(
        "no %0d-bit frame with a zero weight on received cell 0, cell 1 and the last cell", bits));
  end
  foreach (frames[n]) begin
    logic [31:0] status0 = expected_word(frames[n].stream, frames[n].index, 0);
    tb_check(frame_rotated(n) && status0[27], $sformatf("frame %0d: not rotated bypass", n));
  end
endtask

// sign-extended lattice basis of a table set
task automatic read_basis(input int unsigned set_number, output int basis[4], output bit ok);
  cell_queue_t words;
  read_table_set(set_number, words, ok);
  if (!ok) return;
  basis[0] = int'($signed(words[4][11:0]));
  basis[1] = int'($signed(words[4][23:12]));
  basis[2] = int'($signed(words[5][11:0]));
  basis[3] = int'($signed(words[5][23:12]));
endtask

function automatic int magnitude(int value);
  return value < 0 ? -value : value;
endfunction

// the larger of (2^h - 1)(|U1| + |U2|) and (2^h - 1)(|V1| + |V2|)
function automatic int basis_reach(int unsigned bits, int basis[4]);
  int side = (1 << (bits / 2)) - 1;
  int reach_i = side * (magnitude(basis[0]) + magnitude(basis[1]));
  int reach_q = side * (magnitude(basis[2]) + magnitude(basis[3]));
  return reach_i > reach_q ? reach_i : reach_q;
endfunction

// running a case

// every frame of a case on both lanes with staged loads, as the modes
// tests run them; records are compared whole against the model
task automatic run_rotated_case(input string name, output bit ok);
  int unsigned errors_before = error_count;
  test_modes_case(name);
  ok = error_count == errors_before && frames.size() != 0;
endtask

task automatic check_inflight_clear();
  foreach (frames[n]) begin
    for (int unsigned bank = 0; bank < 2; bank++) begin
      u_axil.reg_check(code_inflight_reg(frames[n].code_slot, bank), 0);
      u_axil.reg_check(table_inflight_reg(frames[n].table_set, bank), 0);
    end
  end
endtask

// tests

// rotated frames of every size in normal and short frames on one memory
// stream, each record against the model
task automatic test_rotated_sizes();
  test_modes_case("top_rotated_sizes");
  check_rotated_sizes("case top_rotated_sizes", 1'b1, 1'b1);
endtask

// stream 0 alternates rotated and unrotated frames through table set 0,
// whose next contents go to the shadow bank and are committed between
// frames, while a satellite stream alternates its own code and tables
task automatic test_rotated_alternate();
  test_modes_case("top_rotated_alternate");
  check_alternation();
endtask

// a bypass stream carries the hard decisions of every LLR, so the weight
// patterns (zero weights on received cell 0, cell 1 and the last cell, and
// every fifth cell of a frame) make a wrong Q pairing visible in the record
task automatic test_rotated_pairing();
  bit ok;
  start_case("top_rotated_pairing", 8, ok);
  if (!ok) return;
  set_stream_ctrl(0, SCTRL_ENABLE | SCTRL_BYPASS);
  check_pairing_patterns();
  run_whole_case(FRAME_CYCLES * frames.size());
  u_axil.reg_check(stream_reg(0, SC_ITERATIONS), 0);
endtask

// rotated frames whose descriptor cell count is one short of or four past
// N / BITS end with CELL_COUNT and read no cell, a rotated frame cut by a
// cell read error ends with CELL_READ, and a good rotated frame follows
// each of them, with satellite frames beside them
task automatic test_rotated_count();
  bit ok;
  bit ok_memory;
  bit ok_sat;
  int memory[$];
  int unsigned indices[$];
  int unsigned count_errors = 0;
  int unsigned followed = 0;
  int read_error_frame;
  start_case("top_rotated_count", 8, ok);
  if (!ok) return;
  pick_frames(0, frames_of(0), memory, ok);
  if (!ok) return;
  foreach (memory[n]) begin
    indices.push_back(frames[memory[n]].index);
    tb_check(frame_rotated(memory[n]), $sformatf("memory frame %0d is not rotated", memory[n]));
    if (frame_error(memory[n]) == 4'd3) begin
      count_errors++;
      if (n + 1 < memory.size() && frame_error(memory[n+1]) == 4'd0) followed++;
    end
  end
  tb_check(count_errors >= 2 && followed >= 2,
           "case top_rotated_count needs CELL_COUNT frames each followed by a good frame");

  // the last good frame but one loses a beat in the middle of its cells
  if (memory.size() < 3) begin
    tb_error("case top_rotated_count needs three memory frames or more");
    return;
  end
  read_error_frame = memory[memory.size()-2];
  tb_check(frame_error(read_error_frame) == 0 && frame_error(memory[memory.size()-1]) == 0,
           "case top_rotated_count needs two good frames last");
  u_mem.add_error_region(cell_buffer_base(read_error_frame) + 40'h800, 64, 1'b0, RESP_SLVERR);
  expect_all();
  u_score.expect_error(0, frames[read_error_frame].index, 4'd2);

  cell_read_first.delete();
  cell_read_last.delete();
  cell_reads_watched = 1'b1;
  fork
    offer_lane(0, ok_memory);
    offer_lane(1, ok_sat);
  join
  if (!ok_memory || !ok_sat) return;
  collect_or_report(FRAME_CYCLES * frames.size(), ok);
  cell_reads_watched = 1'b0;
  if (!ok) return;
  wait_idle(400, ok);

  foreach (memory[n]) begin
    if (frame_error(memory[n]) == 4'd3) begin
      tb_check(!cell_read_first.exists(memory[n]), $sformatf(
               "memory frame %0d with CELL_COUNT: its cells were read", memory[n]));
    end else begin
      tb_check(cell_read_first.exists(memory[n]), $sformatf(
               "memory frame %0d: no cell read", memory[n]));
    end
  end

  // CELL_COUNT sets no cause bit, the read error its own
  check_record_totals(0, indices);
  check_stream_counts(1, frames_of(1), frames_of(1));
  for (int unsigned s = 0; s < 2; s++) check_no_drops(s);
  u_axil.reg_check(REG_ERR_CAUSE, 32'h1 << ERRB_CELL_READ);
  u_axil.reg_check(REG_REFUSED_WRITES, 0);
  check_inflight_clear();
  tb_check(u_sat.cells_lost == 0, "satellite cells presented while tready was low");
endtask

// cell read beats taken since the watch began
bit cell_beats_watched = 1'b0;
int unsigned cell_beats = 0;

always @(posedge clk) begin
  if (cell_beats_watched && rst_n && m_axi_rvalid && m_axi_rready && m_axi_rid == AXI_ID_W'(1)) begin
    cell_beats++;
  end
end

// a core reset in the middle of a rotated memory frame, with cell reads
// outstanding and a satellite frame on its way; an access in the first
// cycle after it, the reset values, no request before set-up, then the
// whole case again from index 0
task automatic test_rotated_reset();
  bit ok;
  bit ok_memory;
  bit ok_sat;
  int first;
  int unsigned dropped_before;
  int unsigned requests = 0;
  logic [31:0] data;
  logic [1:0] resp;
  start_case("top_rotated_reset", 8, ok);
  if (!ok) return;
  first = frame_number(0, 0);
  if (first < 0 || frames[first].lane != 0) begin
    tb_error("case top_rotated_reset needs a memory frame first");
    return;
  end
  tb_check(frame_rotated(first), "case top_rotated_reset needs a rotated frame first");

  // a long read latency keeps cell bursts open
  u_mem.read_latency_min = 20;
  u_mem.read_latency_max = 40;
  cell_beats = 0;
  cell_beats_watched = 1'b1;
  fork
    offer_lane(0, ok_memory);
    offer_lane(1, ok_sat);
  join
  if (!ok_memory || !ok_sat) return;

  // half of the first frame's cells read: the lane is in the middle of it
  wait (cell_beats >= frames[first].cells / 8);
  cell_beats_watched = 1'b0;
  tb_check_eq(64'(u_mem.write_bursts), 0, "record writes before the reset");
  tb_check(!u_sat.idle(), "no satellite frame on its way at the reset");
  dropped_before = u_mem.dropped_by_reset;
  #($urandom_range(2 * CORE_HALF_PS - 1, 1));
  tb_check(u_cover.reads_open != 0, "no memory read outstanding when the core reset starts");
  tb_info($sformatf(
          "core reset after %0d of %0d cell beats of the first frame, %0d reads open",
          cell_beats,
          (frames[first].cells + 3) / 4,
          u_cover.reads_open
          ));
  rst_n = 1'b0;
  u_sat.flush();
  repeat (20) @(posedge clk);
  #($urandom_range(2 * CORE_HALF_PS - 2, 1));
  rst_n = 1'b1;
  u_axil.reg_read_raw(REG_ID, data, resp);
  tb_check_eq(64'(resp), 64'(RESP_OKAY), "read in the first cycle after core reset, response");
  tb_check_eq(64'(data), 64'(ID_VALUE), "read in the first cycle after core reset, data");
  tb_check(u_mem.dropped_by_reset > dropped_before, "the memory end dropped no transaction");

  // every frame was dropped and the engine is off, so the master stays quiet
  repeat (2000) begin
    @(posedge clk);
    if (m_axi_arvalid || m_axi_awvalid || m_axi_wvalid) requests++;
  end
  tb_check_eq(64'(requests), 0, "memory requests after the core reset, before any set-up");
  u_sat.wait_idle(100000, ok);
  check_global_reset_values();
  for (int unsigned s = 0; s < STREAMS; s++) check_stream_reset_values(s);
  tb_check_eq(64'(irq_stream), 0, "irq_stream after the core reset");
  tb_check_eq(64'(irq_error), 0, "irq_error after the core reset");

  // the engine starts again from nothing
  u_sat.cells_lost = 0;
  u_mem.read_latency_min = 4;
  u_mem.read_latency_max = 4;
  load_case("top_rotated_reset", ok);
  if (!ok) return;
  setup_case_streams(8);
  enable_engine();
  run_whole_case(FRAME_CYCLES * frames.size());
  check_inflight_clear();
endtask

// satellite frames mapped to rotated table sets are admitted, take all
// their cells and end with ERROR TABLE, between satellite frames that
// decode, while memory frames of the same table sets decode
task automatic test_rotated_sat();
  bit ok;
  int unsigned sat_tables = 0;
  int unsigned memory_rotated = 0;
  int unsigned memory_indices[$];
  int unsigned sat_indices[$];
  run_rotated_case("top_rotated_sat", ok);
  foreach (frames[n]) begin
    if (frames[n].lane == 0) memory_indices.push_back(frames[n].index);
    else sat_indices.push_back(frames[n].index);
    if (!frame_rotated(n)) continue;
    if (frames[n].lane == 1) begin
      tb_check(frame_error(n) == 4'd1, $sformatf(
               "satellite frame %0d of a rotated table set: model error %0d", n, frame_error(n)));
      if (n > 0 && n + 1 < frames.size()) begin
        bit good_ahead = frames[n-1].lane == 1 && frame_error(n - 1) == 0;
        bit good_behind = frames[n+1].lane == 1 && frame_error(n + 1) == 0;
        if (good_ahead && good_behind) sat_tables++;
      end
    end else if (frame_error(n) == 4'd0) begin
      memory_rotated++;
    end
  end
  tb_check(sat_tables != 0 && memory_rotated != 0,
           "case top_rotated_sat needs a rotated satellite frame between good ones and good rotated memory frames");
  if (!ok) return;
  check_record_totals(0, memory_indices);
  check_record_totals(1, sat_indices);
  check_inflight_clear();
  check_error_cause(ERRB_TABLE, "a satellite frame of a rotated table set");
endtask

// bases at the largest reach that the table check serves and one step
// past it, in I or in Q, for several sizes, and a size it never serves;
// each record's error code must also agree with the rule worked out here
// from the table words
task automatic test_rotated_basis();
  bit ok;
  bit inside_seen[int unsigned];
  bit outside_seen[int unsigned];
  int unsigned sizes = 0;
  bit unserved_size = 1'b0;
  int unsigned indices[$];
  logic [31:0] active;
  logic [1:0] resp;
  run_rotated_case("top_rotated_basis", ok);
  foreach (frames[n]) begin
    int basis[4];
    int unsigned bits = frame_bits(n);
    int side = (1 << (bits / 2)) - 1;
    int reach;
    bit served;
    logic [3:0] model_error;
    bit ok_basis;
    indices.push_back(frames[n].index);
    if (!frame_rotated(n) || frames[n].lane != 0) begin
      tb_error($sformatf("frame %0d is not a rotated memory frame", n));
      continue;
    end
    read_basis(frames[n].table_set, basis, ok_basis);
    if (!ok_basis) return;
    reach = basis_reach(bits, basis);
    served = bits inside {2, 4, 6, 8} && reach <= int'(IQ_LIMIT);
    model_error = frame_error(n);
    tb_check(served == (model_error == 0), $sformatf(
             "frame %0d: %0d bits, basis %p reaches %0d, model error %0d",
             n,
             bits,
             basis,
             reach,
             model_error
             ));
    if (!(bits inside {2, 4, 6, 8})) begin
      unserved_size = 1'b1;
      continue;
    end
    if (reach <= int'(IQ_LIMIT) && reach + side > int'(IQ_LIMIT)) inside_seen[bits] = 1'b1;
    if (reach > int'(IQ_LIMIT) && reach - side <= int'(IQ_LIMIT)) outside_seen[bits] = 1'b1;
  end
  foreach (inside_seen[bits]) if (outside_seen.exists(bits)) sizes++;
  tb_check(sizes >= 2,
           "case top_rotated_basis needs bases just inside and just outside for two sizes");
  tb_check(unserved_size, "case top_rotated_basis needs a rotated set of a size never served");

  // words 4 and 5 read back from each set's active bank as written
  u_axil.reg_read(REG_TABLE_ACTIVE, active, resp);
  tb_check_eq(64'(resp), 64'(RESP_OKAY), "TABLE_ACTIVE read");
  foreach (frames[n]) begin
    cell_queue_t words;
    int unsigned set = frames[n].table_set;
    read_table_set(set, words, ok);
    if (!ok) return;
    for (int unsigned word = 4; word < 6; word++) begin
      u_axil.reg_check(table_reg(set, 32'(active[set]), word), words[word]);
    end
  end
  check_record_totals(0, indices);
  check_inflight_clear();
  check_error_cause(ERRB_TABLE, "a rotated basis past the range");
endtask

`ifndef MGZ_GATE_LEVEL
// rotated frames of every size on the memory lane while the satellite lane
// sends: the demapper and the bit deinterleaver take every cell in the
// cycle it is offered, and back-to-back memory frames keep the gap of
// input_rate, one cycle longer before a rotated frame's first cell
task automatic test_input_rate_rotated();
  bit ok;
  int unsigned memory_frame = 0;
  int unsigned sat_frame = 0;
  int unsigned gaps = 0;
  int unsigned rotated_gaps = 0;
  int unsigned overlapped = 0;
  int unsigned held = 0;
  longint gap_max = -1;
  run_perf_case("top_rotated_input", 1_000_000, ok);
  if (!ok) tb_info("the case did not complete; the figures below cover the frames seen");
  check_rotated_sizes("case top_rotated_input", 1'b0, 1'b0);
  for (int lane = 0; lane < 2; lane++) begin
    tb_check_eq(64'(u_dut.u_perf_monitor.lane_frames[lane].size()),
                64'(u_dut.u_perf_monitor.llr_frame_stalls[lane].size()), $sformatf(
                "lane %0d frames at the demapper and the bit deinterleaver", lane));
  end
  $display("%5s %5s %4s %6s %7s %7s %7s %6s %6s %6s", "lane", "frame", "rot", "cells", "span",
           "stalls", "writer", "gap", "other", "idle");
  foreach (frames[n]) begin
    int lane = int'(frames[n].lane);
    int unsigned k = lane == 0 ? memory_frame : sat_frame;
    longint cells;
    longint span;
    longint stalls;
    longint writer_stalls;
    longint gap;
    longint other;
    longint idle;
    longint allowance;
    bit late;
    bit at_quota;
    if (lane == 0) memory_frame++;
    else sat_frame++;
    if (k >= u_dut.u_perf_monitor.lane_frames[lane].size()) begin
      tb_error($sformatf("frame %0d never reached the demapper whole", n));
      continue;
    end
    cells = longint'(u_dut.u_perf_monitor.lane_frames[lane][k].cells);
    span = u_dut.u_perf_monitor.lane_frames[lane][k].last_cell -
          u_dut.u_perf_monitor.lane_frames[lane][k].first_cell + 1;
    stalls = u_dut.u_perf_monitor.lane_frames[lane][k].stalls;
    gap = u_dut.u_perf_monitor.lane_frames[lane][k].gap;
    other = u_dut.u_perf_monitor.lane_frames[lane][k].gap_other_lane +
          u_dut.u_perf_monitor.lane_frames[lane][k].gap_stalls;
    idle = u_dut.u_perf_monitor.lane_frames[lane][k].gap_idle;
    writer_stalls = k < u_dut.u_perf_monitor.llr_frame_stalls[lane].size() ?
          u_dut.u_perf_monitor.llr_frame_stalls[lane][k] : -1;
    $display("%5s %5d %4d %6d %7d %7d %7d %6d %6d %6d", lane == 0 ? "mem" : "sat", n,
             frame_rotated(n), cells, span, stalls, writer_stalls, gap, other, idle);
    tb_check(
        !u_dut.u_perf_monitor.lane_frames[lane][k].aborted && cells == longint'(frames[n].cells),
        $sformatf("frame %0d: %0d cells at the demapper, %0d sent", n, cells, frames[n].cells));
    tb_check(stalls == 0, $sformatf(
             "frame %0d (lane %0d): demapper input stalled %0d cycles", n, lane, stalls));
    tb_check(
        writer_stalls == 0, $sformatf(
        "frame %0d (lane %0d): bit deinterleaver input stalled %0d cycles", n, lane, writer_stalls
        ));
    if (lane != 0) continue;

    // satellite cells inside the rotated frame's span
    if (frame_rotated(n)) begin
      longint first = u_dut.u_perf_monitor.lane_frames[0][k].first_cell;
      longint last = u_dut.u_perf_monitor.lane_frames[0][k].last_cell;
      for (int s = 0; s < u_dut.u_perf_monitor.lane_frames[1].size(); s++) begin
        if (u_dut.u_perf_monitor.lane_frames[1][s].first_cell <= last &&
            u_dut.u_perf_monitor.lane_frames[1][s].last_cell >= first) begin
          overlapped++;
          break;
        end
      end
    end

    // a frame that waited for a slot or for its stream's quota is left out,
    // as in input_rate
    if (gap < 0) continue;
    late = k >= u_dut.u_perf_monitor.memory_grants.size() ||
          (u_dut.u_perf_monitor.memory_grants[k] - u_dut.u_perf_monitor.memory_requests[k] >
           SLOT_ANSWER_CYCLES && u_dut.u_perf_monitor.memory_grants[k] >
           u_dut.u_perf_monitor.lane_frames[0][k-1].last_cell);
    at_quota = k < u_dut.u_perf_monitor.memory_room_lost.size() &&
          u_dut.u_perf_monitor.memory_room_lost[k] >
          u_dut.u_perf_monitor.lane_frames[0][k-1].last_cell;
    if (late || at_quota) begin
      held++;
      continue;
    end

    // the lane holds a rotated frame's first cell until the second arrives
    allowance = frame_rotated(n) ? 1 : 0;
    gaps++;
    if (frame_rotated(n)) rotated_gaps++;
    if (gap > gap_max) gap_max = gap;
    tb_check(idle <= allowance && gap - other <= MEMORY_GAP_BEATS + allowance, $sformatf(
             "frame %0d: memory gap of %0d cycles, %0d of them idle and %0d taken by the satellite lane or a stall",
             n,
             gap,
             idle,
             other
             ));
  end
  $display(
      "ROTATED MEMORY GAP at most %0d cycles over %0d back-to-back frames (%0d rotated), %0d more held for a slot or the quota",
      gap_max, gaps, rotated_gaps, held);
  tb_info($sformatf("%0d rotated memory frames overlapped by satellite frames", overlapped));
  tb_info($sformatf(
          "header or table beats refused while the other lane's frame was in assembly: %0d at the demapper, %0d at the bit deinterleaver; %0d cycles of chunk backpressure from the pool",
          u_dut.u_perf_monitor.cell_header_holds,
          u_dut.u_perf_monitor.llr_header_holds,
          u_dut.u_perf_monitor.chunk_stalls
          ));
  tb_check(overlapped != 0, "no rotated memory frame met satellite cells at the demapper");
  tb_check(gaps != 0, "no back-to-back memory frame to check the gap on");
endtask
`endif

task automatic run_rotated_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "rotated_sizes": test_rotated_sizes();
    "rotated_alternate": test_rotated_alternate();
    "rotated_pairing": test_rotated_pairing();
    "rotated_count": test_rotated_count();
    "rotated_reset": test_rotated_reset();
    "rotated_sat": test_rotated_sat();
    "rotated_basis": test_rotated_basis();
`ifndef MGZ_GATE_LEVEL
"input_rate_rotated": test_input_rate_rotated();
`endif
    default: found = 1'b0;
  endcase
endtask
