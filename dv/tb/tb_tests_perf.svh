// throughput, hazard share and input rate, included in tb

localparam real ISSUE_SHARE_MIN = 92.0;
localparam real HAZARD_SHARE_MAX = 8.0;
localparam int unsigned QUARTERS = 360 / LANES;

// a memory frame's header and 64 table words fill the gap after the frame
// before it, and the demapper input is never idle in that gap unless the
// lane waits for a slot
localparam longint MEMORY_GAP_BEATS = 65;
localparam longint SLOT_ANSWER_CYCLES = 16;

// every frame of the case in and every record out; memory frames are
// posted as their rings make room, while the output rings are drained
task automatic run_perf_case(input string name, input longint unsigned max_cycles, output bit ok);
  int pending[$];
  int sat_pending[$];
  int unsigned sat_sent[STREAMS];
  longint unsigned start;
  logic [31:0] rd;
  logic [1:0] resp;
  string forced;
  if ($value$plusargs("PERF_CASE=%s", forced)) name = forced;
  watchdog_limit = core_cycles + max_cycles + 200_000;
  start_case(name, 8, ok);
  if (!ok) return;
  u_dut.u_perf_monitor.clear();
  expect_all();
  foreach (frames[n]) begin
    if (frames[n].lane == 0) pending.push_back(n);
    else sat_pending.push_back(n);
  end

  ok = 1'b0;
  start = core_cycles;
  foreach (sat_sent[s]) sat_sent[s] = 0;
  while (core_cycles - start < max_cycles) begin
    // a satellite frame that finds no free slot is dropped, so each one
    // is sent only once the stream's frame before it has left
    while (sat_pending.size() != 0) begin
      int unsigned stream = frames[sat_pending[0]].stream;
      if (records_seen[stream] != sat_sent[stream]) break;
      post_sat_frame(sat_pending.pop_front(), 0, 0, ok);
      if (!ok) return;
      sat_sent[stream]++;
    end
    while (pending.size() != 0) begin
      int unsigned stream = frames[pending[0]].stream;
      u_axil.reg_read(stream_reg(stream, SC_DESC_RD), rd, resp);
      if (resp !== RESP_OKAY || (desc_wr[stream] + 1) % desc_size[stream] == 32'(rd[15:0])) break;
      post_memory_frame(pending.pop_front(), ok);
      if (!ok) return;
      ok = 1'b0;
    end
    for (int unsigned s = 0; s < STREAMS; s++) if (out_size[s] != 0) drain_stream(s, 1'b1);
    if (pending.size() == 0 && sat_pending.size() == 0 && u_score.outstanding_total() == 0) begin
      ok = 1'b1;
      break;
    end
    repeat (200) @(posedge clk);
  end
  if (!ok) begin
    tb_error($sformatf(
             "%0d frames not posted and %0d records missing after %0d cycles",
             pending.size() + sat_pending.size(),
             u_score.outstanding_total(),
             max_cycles
             ));
    tb_info($sformatf(
            "seen: %0d memory and %0d satellite frames at the demapper (%0d and %0d cells of the frames in assembly), %0d frames ended at the bit deinterleaver output, %0d handed to the decoder",
            u_dut.u_perf_monitor.lane_frames[0].size(),
            u_dut.u_perf_monitor.lane_frames[1].size(),
            u_dut.u_perf_monitor.in_frame[0] ? u_dut.u_perf_monitor.current[0].cells : 0,
            u_dut.u_perf_monitor.in_frame[1] ? u_dut.u_perf_monitor.current[1].cells : 0,
            u_dut.u_perf_monitor.chunk_ends,
            u_dut.u_perf_monitor.decoded.size()
            ));
    return;
  end
  for (int unsigned s = 0; s < STREAMS; s++) begin
    if (frames_of(s) != 0) check_stream_counts(s, frames_of(s), frames_of(s));
  end
  wait_idle(200, ok);
  tb_check(u_sat.cells_lost == 0, "satellite cells presented while tready was low");
  ok = ok && error_count == 0;
endtask

function automatic real percent(longint part, longint whole);
  return whole == 0 ? 0.0 : 100.0 * real'(part) / real'(whole);
endfunction

// each decoded frame issues whole iterations, each circulant once a
// quarter; returns the completed iterations of all frames
function automatic longint check_decoded_frames();
  longint iterations = 0;
  u_dut.u_perf_monitor.finish();
  tb_check(u_dut.u_perf_monitor.interleaved == 0, "issues of two frames interleaved");
  tb_check(u_dut.u_perf_monitor.unknown_writes == 0,
           "hard decisions written for a subslot with no frame");
  tb_check_eq(64'(u_dut.u_perf_monitor.decoded.size()), 64'(frames.size()),
              "frames handed to the decoder");
  foreach (u_dut.u_perf_monitor.decoded[n]) begin
    longint per_iteration = longint'(u_dut.u_perf_monitor.decoded[n].circulants) * QUARTERS;
    longint committed = u_dut.u_perf_monitor.decoded[n].committed;
    tb_check(per_iteration != 0 && committed % per_iteration == 0, $sformatf(
             "decoded frame %0d (stream %0d index %0d): %0d hard-decision writes, not whole iterations of %0d",
             n,
             u_dut.u_perf_monitor.decoded[n].stream,
             u_dut.u_perf_monitor.decoded[n].index,
             committed,
             per_iteration
             ));
    if (per_iteration != 0) iterations += committed / per_iteration;
  end
  return iterations;
endfunction

function automatic void check_hazard_share(input string what, input longint hazards,
                                           input longint window);
  real share = percent(hazards, window);
  $display("HAZARD SHARE %s %.2f%% (target at most %.0f%%)", what, share, HAZARD_SHARE_MAX);
  tb_check(window > 0 && share <= HAZARD_SHARE_MAX, $sformatf(
           "%s: hazard share %.2f%% above %.0f%%", what, share, HAZARD_SHARE_MAX));
endfunction

// 40 decoder-bound frames back to back: from the first issue to the last
// one that is not squashed, a circulant (a quarter in the small build)
// issues on at least 92% of cycles
task automatic test_throughput();
  bit ok;
  string name = STREAMS >= 8 ? "top_throughput" : "top_throughput_small";
  longint window;
  longint committed;
  longint squashed;
  longint hazards;
  longint starved;
  longint full;
  longint idle;
  longint first;
  longint last;
  longint iterations;
  real share;
  run_perf_case(name, 2_500_000, ok);
  if (!ok) return;
  tb_check_eq(64'(frames.size()), 40, "frames in the throughput case");
  iterations = check_decoded_frames();

  first = u_dut.u_perf_monitor.first_commit;
  last = u_dut.u_perf_monitor.last_commit;
  window = last - first + 1;
  committed = u_dut.u_perf_monitor.committed_total;
  squashed = u_dut.u_perf_monitor.issues_in(first, last) - committed;
  hazards = u_dut.u_perf_monitor.hazards_in(first, last);
  starved = u_dut.u_perf_monitor.starved_in(first, last);
  full = u_dut.u_perf_monitor.full_in(first, last);
  idle = window - committed - squashed - hazards - starved - full;
  share = percent(committed, window);
  tb_info($sformatf(
          "throughput %s: %0d frames, %0d iterations (%.1f a frame), window %0d cycles",
          name,
          u_dut.u_perf_monitor.decoded.size(),
          iterations,
          real'(iterations) / real'(frames.size()),
          window
          ));
  tb_info($sformatf(
          "throughput: issued %0d (%.2f%%), squashed %0d (%.2f%%), hazard stalls %0d (%.2f%%), window empty %0d (%.2f%%), held downstream %0d (%.2f%%), other idle %0d (%.2f%%), %0d squashes",
          committed,
          share,
          squashed,
          percent(
              squashed, window
          ),
          hazards,
          percent(
              hazards, window
          ),
          starved,
          percent(
              starved, window
          ),
          full,
          percent(
              full, window
          ),
          idle,
          percent(
              idle, window
          ),
          u_dut.u_perf_monitor.squashes
          ));
  tb_check(iterations >= 10 * longint'(frames.size()),
           "fewer than 10 iterations a frame, so the decoder is not the bottleneck");
  $display("ISSUE SHARE %s %.2f%% (target at least %.0f%%)", name, share, ISSUE_SHARE_MIN);
  tb_check(window > 0 && share >= ISSUE_SHARE_MIN, $sformatf(
           "issue share %.2f%% below %.0f%%", share, ISSUE_SHARE_MIN));
  check_hazard_share(name, hazards, window);
endtask

// code names from the comments of the case's register script
function automatic string code_name(int unsigned slot);
  int fd = $fopen({case_dir, "/regs.txt"}, "r");
  string line;
  string name = "";
  int unsigned found;
  if (fd == 0) return "?";
  while (!$feof(
      fd
  ) && name == "") begin
    line = "";
    void'($fgets(line, fd));
    if ($sscanf(line, "# code slot %d: %s", found, name) != 2 || found != slot) name = "";
  end
  $fclose(fd);
  if (name.len() > 1 && name.substr(name.len() - 1, name.len() - 1) == ",") begin
    name = name.substr(0, name.len() - 2);
  end
  return name == "" ? "?" : name;
endfunction

// frames of every code the team loads: per code, hazard stalls within
// each frame's issue window take at most 8% of its cycles
task automatic test_hazard_share();
  bit ok;
  longint window[int unsigned];
  longint stalls[int unsigned];
  longint idle[int unsigned];
  longint issued[int unsigned];
  int unsigned seen[int unsigned];
  run_perf_case("top_hazard", 2_500_000, ok);
  if (!ok) return;
  void'(check_decoded_frames());
  foreach (u_dut.u_perf_monitor.decoded[n]) begin
    int unsigned slot = u_dut.u_perf_monitor.decoded[n].code_slot;
    longint first = u_dut.u_perf_monitor.decoded[n].first_issue;
    longint last = u_dut.u_perf_monitor.decoded[n].last_commit;
    if (first < 0 || last < first) begin
      tb_error($sformatf("decoded frame %0d issued nothing", n));
      continue;
    end
    if (!window.exists(slot)) begin
      window[slot] = 0;
      stalls[slot] = 0;
      idle[slot]   = 0;
      issued[slot] = 0;
      seen[slot]   = 0;
    end
    window[slot] += last - first + 1;
    stalls[slot] += u_dut.u_perf_monitor.hazards_in(first, last);
    idle[slot] += last - first + 1 - u_dut.u_perf_monitor.issues_in(
        first, last
    ) - u_dut.u_perf_monitor.hazards_in(
        first, last
    );
    issued[slot] += u_dut.u_perf_monitor.decoded[n].committed;
    seen[slot]++;
  end
  $display("%12s %7s %9s %9s %9s %9s", "code", "frames", "cycles", "issued", "hazards", "idle");
  foreach (window[slot]) begin
    $display("%12s %7d %9d %9d %9d %9d", code_name(slot), seen[slot], window[slot], issued[slot],
             stalls[slot], idle[slot]);
    check_hazard_share(code_name(slot), stalls[slot], window[slot]);
  end
  tb_check_eq(64'(window.size()), 22, "codes decoded");
endtask

// every modulation: the demapper and the bit deinterleaver take every cell
// of a frame in the cycle it is offered
task automatic test_input_rate(input string name);
  bit ok;
  int unsigned lane_frame[2];
  longint gap_min = -1;
  longint gap_max = -1;
  int unsigned gaps = 0;
  int unsigned held = 0;
  int unsigned quota_held = 0;
  longint quota_start_min = -1;
  longint quota_start_max = -1;
  longint quota_start_limit;
  run_perf_case(name, name == "top_input" ? 1_500_000 : 1_000_000, ok);
  if (!ok) tb_info("the case did not complete; the figures below cover the frames seen");

  // a frame held by its quota reads its descriptor once room returns (the
  // address, the memory's read latency and two beats), takes up to
  // SLOT_ANSWER_CYCLES for the pick, admission and slot answer, sends its
  // header and 64 table words, then waits one address and read latency for
  // its first cell, 93 cycles at the fixed 4-cycle latency of these cases
  quota_start_limit = 2 * longint'(u_mem.read_latency_max) + 4 + SLOT_ANSWER_CYCLES +
        MEMORY_GAP_BEATS;
  for (int lane = 0; lane < 2; lane++) begin
    lane_frame[lane] = 0;
    tb_check_eq(64'(u_dut.u_perf_monitor.lane_frames[lane].size()),
                64'(u_dut.u_perf_monitor.llr_frame_stalls[lane].size()), $sformatf(
                "lane %0d frames at the demapper and the bit deinterleaver", lane));
  end
  tb_check(u_dut.u_perf_monitor.alloc_unpaired == 0, "slot answer without a request");
  $display("%5s %5s %4s %6s %7s %7s %7s %7s %6s %6s %6s %6s %6s", "lane", "frame", "set", "cells",
           "span", "stalls", "writer", "bubbles", "gap", "other", "idle", "slot", "quota");
  foreach (frames[n]) begin
    int lane = int'(frames[n].lane);
    int unsigned k = lane_frame[lane];
    longint cells;
    longint span;
    longint stalls;
    longint writer_stalls;
    longint gap;
    longint other;
    longint idle;
    longint slot_wait;
    longint quota_start;
    bit late;
    bit at_quota;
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
    lane_frame[lane]++;
    slot_wait = lane == 0 && k < u_dut.u_perf_monitor.memory_grants.size() ?
          u_dut.u_perf_monitor.memory_grants[k] - u_dut.u_perf_monitor.memory_requests[k] : -1;

    // the stream was at its slot quota after the last cell of the memory
    // frame before; the first cell counts from the return of its room
    at_quota = lane == 0 && gap >= 0 && k < u_dut.u_perf_monitor.memory_room_lost.size() &&
          u_dut.u_perf_monitor.memory_room_lost[k] >
          u_dut.u_perf_monitor.lane_frames[0][k-1].last_cell;
    quota_start = at_quota && u_dut.u_perf_monitor.memory_room_back[k] >= 0 ?
          u_dut.u_perf_monitor.lane_frames[0][k].first_cell -
          u_dut.u_perf_monitor.memory_room_back[k] : -1;
    $display("%5s %5d %4d %6d %7d %7d %7d %7d %6d %6d %6d %6d %6d", lane == 0 ? "mem" : "sat", n,
             frames[n].table_set, cells, span, stalls, writer_stalls, span - cells, gap, other,
             idle, slot_wait, quota_start);
    tb_check(
        !u_dut.u_perf_monitor.lane_frames[lane][k].aborted && cells == longint'(frames[n].cells),
        $sformatf("frame %0d: %0d cells at the demapper, %0d sent", n, cells, frames[n].cells));
    tb_check(stalls == 0, $sformatf(
             "frame %0d (lane %0d, table set %0d): demapper input stalled %0d cycles",
             n,
             lane,
             frames[n].table_set,
             stalls
             ));
    tb_check(writer_stalls == 0, $sformatf(
             "frame %0d (lane %0d, table set %0d): bit deinterleaver input stalled %0d cycles",
             n,
             lane,
             frames[n].table_set,
             writer_stalls
             ));

    // back-to-back memory frames; a frame whose slot request was not
    // granted at once, and granted only after the last cell of the one
    // before it, waited for a slot
    if (lane != 0 || gap < 0) continue;
    late = k >= u_dut.u_perf_monitor.memory_grants.size() ||
          (u_dut.u_perf_monitor.memory_grants[k] - u_dut.u_perf_monitor.memory_requests[k] >
           SLOT_ANSWER_CYCLES && u_dut.u_perf_monitor.memory_grants[k] >
           u_dut.u_perf_monitor.lane_frames[0][k-1].last_cell);
    if (late) begin
      held++;
      continue;
    end

    // a frame held by its stream's quota must start once the room is back
    if (at_quota) begin
      quota_held++;
      if (quota_start_min < 0 || quota_start < quota_start_min) quota_start_min = quota_start;
      if (quota_start > quota_start_max) quota_start_max = quota_start;
      if (quota_start < 0) begin
        tb_error($sformatf("frame %0d: slot requested while its stream was at its slot quota", n));
      end else begin
        tb_check(quota_start <= quota_start_limit, $sformatf(
                 "frame %0d: first cell %0d cycles after its stream's slot quota made room, above %0d",
                 n,
                 quota_start,
                 quota_start_limit
                 ));
      end
      continue;
    end
    gaps++;
    if (gap_min < 0 || gap < gap_min) gap_min = gap;
    if (gap > gap_max) gap_max = gap;
    tb_check(idle == 0 && gap - other <= MEMORY_GAP_BEATS, $sformatf(
             "frame %0d: memory gap of %0d cycles, %0d of them idle and %0d taken by the satellite lane or a stall",
             n,
             gap,
             idle,
             other
             ));
  end
  $display(
      "MEMORY FRAME GAP %0d to %0d cycles over %0d back-to-back frames (%0d more held, %0d waiting for a slot and %0d for the stream's slot quota)",
      gap_min, gap_max, gaps, held + quota_held, held, quota_held);
  if (quota_held != 0) begin
    $display(
        "MEMORY QUOTA START %0d to %0d cycles from the return of room to the first cell (at most %0d)",
        quota_start_min, quota_start_max, quota_start_limit);
  end
  tb_info($sformatf(
          "stalls with no frame in assembly: %0d at the demapper, %0d at the bit deinterleaver",
          u_dut.u_perf_monitor.cell_stalls_outside,
          u_dut.u_perf_monitor.llr_stalls_outside
          ));
  tb_info($sformatf(
          "header or table beats of one lane refused while the other lane's frame was in assembly: %0d at the demapper, %0d at the bit deinterleaver; %0d cycles of chunk backpressure from the pool",
          u_dut.u_perf_monitor.cell_header_holds,
          u_dut.u_perf_monitor.llr_header_holds,
          u_dut.u_perf_monitor.chunk_stalls
          ));
endtask

task automatic run_perf_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "throughput": test_throughput();
    "hazard_share": test_hazard_share();
    "input_rate": test_input_rate("top_input");
    "input_rate_memory": test_input_rate("top_input_memory");
    default: found = 1'b0;
  endcase
endtask
