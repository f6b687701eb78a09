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

// table set names from the comments of the case's register script
function automatic string table_name(int unsigned set);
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
    if ($sscanf(line, "# table set %d: %s", found, name) != 2 || found != set) name = "";
  end
  $fclose(fd);
  return name == "" ? "?" : name;
endfunction

// every satellite frame goes to the port at once, so the port sends a cell
// every satellite cycle from the first frame start to the last cell, while
// memory frames are posted as their rings make room
task automatic run_input_short_case(input string name, input longint unsigned max_cycles,
                                    output bit ok);
  logic [31:0] bypass_ctrl[int unsigned];
  int pending[$];
  bit satellite[int unsigned];
  longint unsigned start;
  logic [31:0] rd;
  logic [1:0] resp;
  watchdog_limit = core_cycles + max_cycles + 200_000;
  start_case(name, 16, ok);
  if (!ok) return;

  // BYPASS is a stream setting, so a stream whose records the model flags
  // as bypass runs in bypass from its first frame, and every frame of it
  // must carry the flag
  foreach (frames[n]) begin
    logic [31:0] status = expected_word(frames[n].stream, frames[n].index, 0);
    if (status[REC_ID_BYPASS_SHIFT] !== 1'b1) continue;
    bypass_ctrl[frames[n].stream] = SCTRL_ENABLE | SCTRL_BYPASS |
        (frames[n].lane == 0 ? 32'h0 : SCTRL_SATELLITE);
  end
  foreach (frames[n]) begin
    logic [31:0] status = expected_word(frames[n].stream, frames[n].index, 0);
    if (!bypass_ctrl.exists(frames[n].stream)) continue;
    tb_check(
        status[REC_ID_BYPASS_SHIFT] === 1'b1, $sformatf(
        "frame %0d: stream %0d runs in bypass but the model decodes this frame", n, frames[n].stream
        ));
  end
  foreach (bypass_ctrl[s]) set_stream_ctrl(s, bypass_ctrl[s]);
  u_dut.u_perf_monitor.clear();
  u_sat.restart_span();
  expect_all();
  foreach (frames[n]) begin
    if (frames[n].lane == 0) begin
      pending.push_back(n);
      continue;
    end
    satellite[frames[n].stream] = 1'b1;
    post_sat_frame(n, 0, 0, ok);
    if (!ok) return;
  end

  ok = 1'b0;
  start = core_cycles;
  while (core_cycles - start < max_cycles) begin
    while (pending.size() != 0) begin
      int unsigned stream = frames[pending[0]].stream;
      u_axil.reg_read(stream_reg(stream, SC_DESC_RD), rd, resp);
      if (resp !== RESP_OKAY || (desc_wr[stream] + 1) % desc_size[stream] == 32'(rd[15:0])) break;
      post_memory_frame(pending.pop_front(), ok);
      if (!ok) return;
      ok = 1'b0;
    end
    for (int unsigned s = 0; s < STREAMS; s++) if (out_size[s] != 0) drain_stream(s, 1'b1);
    if (pending.size() == 0 && u_score.outstanding_total() == 0) begin
      ok = 1'b1;
      break;
    end
    repeat (100) @(posedge clk);
  end
  if (!ok) begin
    tb_error($sformatf(
             "%0d memory frames not posted and %0d records missing after %0d cycles",
             pending.size(),
             u_score.outstanding_total(),
             max_cycles
             ));
  end

  // a satellite frame that found no slot would be dropped, which is no
  // stall but leaves its record missing
  foreach (satellite[s]) begin
    for (int unsigned cause = 0; cause < DROP_CAUSES; cause++) begin
      u_axil.reg_check(stream_reg(s, SC_DROPS + 4 * cause), 32'h0);
    end
  end
  if (!ok) return;
  for (int unsigned s = 0; s < STREAMS; s++) begin
    if (frames_of(s) != 0) check_stream_counts(s, frames_of(s), frames_of(s));
  end
  wait_idle(200, ok);
  tb_check(u_sat.cells_lost == 0, "satellite cells presented while tready was low");
  ok = ok && error_count == 0;
endtask

// short frames of every modulation on both lanes at once and on every
// stream of the build: no cell refused at the demapper or the bit
// deinterleaver input inside a frame, with the longest refused run of each
// frame reported
task automatic test_input_rate_short();
  bit ok;
  string name = STREAMS >= 8 ? "top_input_short_large" : "top_input_short_small";
  run_input_short_case(name, 3_000_000, ok);
  if (!ok) tb_info("the case did not complete; the figures below cover the frames seen");
  check_input_short("INPUT RATE SHORT");
endtask

// every frame of the case at the demapper exactly once, whole, and with no
// cell refused at either input; label starts the summary lines
task automatic check_input_short(input string label);
  bit seen[int unsigned];
  bit streams_used[int unsigned];
  int unsigned sent[2];
  int unsigned seen_count = 0;
  longint refused_total[2];
  int unsigned refused_frames[2];
  longint worst_run[2];
  int worst_frame[2];
  longint worst_start[2];
  longint lane_first[2];
  longint lane_last[2];
  int unsigned overlapped = 0;
  string where[2];
  sent[0] = 0;
  sent[1] = 0;
  foreach (frames[n]) begin
    streams_used[frames[n].stream] = 1'b1;
    sent[frames[n].lane]++;
  end
  tb_check_eq(64'(streams_used.size()), 64'(STREAMS), "streams used by the case");
  tb_check(frames.size() > 4 * SLOTS, $sformatf(
           "%0d frames do not turn over a pool of %0d subslots", frames.size(), 4 * SLOTS));
  tb_check(sent[0] != 0 && sent[1] != 0, "the case needs frames on both lanes");

  where[0] = "demapper";
  where[1] = "bit deinterleaver";
  for (int i = 0; i < 2; i++) begin
    refused_total[i] = 0;
    refused_frames[i] = 0;
    worst_run[i] = 0;
    worst_frame[i] = -1;
    worst_start[i] = -1;
  end
  $display("%5s %5s %6s %5s %18s %6s %7s %8s %7s %9s %8s %7s %9s", "lane", "frame", "stream",
           "index", "tables", "cells", "span", "refused", "longest", "at", "writer", "longest",
           "at");
  for (int lane = 0; lane < 2; lane++) begin
    lane_first[lane] = -1;
    lane_last[lane]  = -1;
    tb_check_eq(64'(u_dut.u_perf_monitor.lane_frames[lane].size()), 64'(sent[lane]), $sformatf(
                "%s frames seen at the demapper", lane == 0 ? "memory" : "satellite"));
    tb_check_eq(64'(u_dut.u_perf_monitor.llr_frame_stalls[lane].size()),
                64'(u_dut.u_perf_monitor.lane_frames[lane].size()), $sformatf(
                "lane %0d frames at the bit deinterleaver and the demapper", lane));
    for (int k = 0; k < u_dut.u_perf_monitor.lane_frames[lane].size(); k++) begin
      int unsigned id;
      int n;
      longint cells;
      longint span;
      longint first;
      longint last;
      longint stalls;
      longint longest;
      longint longest_start;
      longint writer_stalls = -1;
      longint writer_longest = -1;
      longint writer_start = -1;
      if (k >= u_dut.u_perf_monitor.lane_frame_ids[lane].size()) begin
        tb_error($sformatf("lane %0d frame %0d at the demapper had no slot", lane, k));
        continue;
      end
      id = u_dut.u_perf_monitor.lane_frame_ids[lane][k];
      n  = frame_of(id >> 16, id & 'hFFFF);
      if (n < 0 || frames[n].lane != lane) begin
        tb_error($sformatf(
                 "lane %0d frame %0d at the demapper is stream %0d index %0d, which the case does not send on that lane",
                 lane,
                 k,
                 id >> 16,
                 id & 'hFFFF
                 ));
        continue;
      end
      if (seen.exists(n)) begin
        tb_error($sformatf("frame %0d reached the demapper twice", n));
        continue;
      end
      seen[n] = 1'b1;
      seen_count++;

      first = u_dut.u_perf_monitor.lane_frames[lane][k].first_cell;
      last = u_dut.u_perf_monitor.lane_frames[lane][k].last_cell;
      cells = longint'(u_dut.u_perf_monitor.lane_frames[lane][k].cells);
      span = last - first + 1;
      stalls = u_dut.u_perf_monitor.lane_frames[lane][k].stalls;
      longest = u_dut.u_perf_monitor.lane_frames[lane][k].longest_stall;
      longest_start = longest == 0 ? -1 :
            u_dut.u_perf_monitor.lane_frames[lane][k].longest_stall_end - longest + 1;
      if (k < u_dut.u_perf_monitor.llr_frame_stalls[lane].size()) begin
        writer_stalls = u_dut.u_perf_monitor.llr_frame_stalls[lane][k];
        writer_longest = u_dut.u_perf_monitor.llr_frame_longest[lane][k];
        writer_start = writer_longest == 0 ? -1 :
              u_dut.u_perf_monitor.llr_frame_longest_end[lane][k] - writer_longest + 1;
      end
      if (lane_first[lane] < 0 || first < lane_first[lane]) lane_first[lane] = first;
      if (last > lane_last[lane]) lane_last[lane] = last;

      $display("%5s %5d %6d %5d %18s %6d %7d %8d %7d %9d %8d %7d %9d", lane == 0 ? "mem" : "sat",
               n, frames[n].stream, frames[n].index, table_name(frames[n].table_set), cells, span,
               stalls, longest, longest_start, writer_stalls, writer_longest, writer_start);

      if (stalls != 0) begin
        refused_total[0] += stalls;
        refused_frames[0]++;
      end
      if (longest > worst_run[0]) begin
        worst_run[0]   = longest;
        worst_frame[0] = n;
        worst_start[0] = longest_start;
      end
      if (writer_stalls > 0) begin
        refused_total[1] += writer_stalls;
        refused_frames[1]++;
      end
      if (writer_longest > worst_run[1]) begin
        worst_run[1]   = writer_longest;
        worst_frame[1] = n;
        worst_start[1] = writer_start;
      end

      tb_check(
          !u_dut.u_perf_monitor.lane_frames[lane][k].aborted && cells == longint'(frames[n].cells),
          $sformatf("frame %0d: %0d cells at the demapper, %0d sent", n, cells, frames[n].cells));
      tb_check(stalls == 0, $sformatf(
               "frame %0d (stream %0d, %s lane, %s): demapper input refused cells for %0d cycles, longest run %0d from cycle %0d",
               n,
               frames[n].stream,
               lane == 0 ? "memory" : "satellite",
               table_name(
                   frames[n].table_set
               ),
               stalls,
               longest,
               longest_start
               ));
      tb_check(writer_stalls == 0, $sformatf(
               "frame %0d (stream %0d, %s lane, %s): bit deinterleaver input refused LLRs for %0d cycles, longest run %0d from cycle %0d",
               n,
               frames[n].stream,
               lane == 0 ? "memory" : "satellite",
               table_name(
                   frames[n].table_set
               ),
               writer_stalls,
               writer_longest,
               writer_start
               ));
    end
  end
  foreach (frames[n]) begin
    if (!seen.exists(n)) begin
      tb_error($sformatf(
               "frame %0d (stream %0d index %0d, %s lane) never reached the demapper whole",
               n,
               frames[n].stream,
               frames[n].index,
               frames[n].lane == 0 ? "memory" : "satellite"
               ));
    end
  end
  tb_check(seen_count != 0, "no frame reached the demapper");

  for (int i = 0; i < 2; i++) begin
    if (worst_frame[i] < 0) begin
      $display("%s %s input: no cell refused inside a frame in %0d frames", label, where[i],
               seen_count);
    end else begin
      $display(
          "%s %s input: worst refused run %0d cycles from cycle %0d in frame %0d (stream %0d, %s lane, %s); %0d cycles refused in %0d of %0d frames",
          label, where[i], worst_run[i], worst_start[i], worst_frame[i],
          frames[worst_frame[i]].stream, frames[worst_frame[i]].lane == 0 ? "memory" : "satellite",
          table_name(frames[worst_frame[i]].table_set), refused_total[i], refused_frames[i],
          seen_count);
    end
  end

  // both lanes in assembly together
  for (int k = 0; k < u_dut.u_perf_monitor.lane_frames[0].size(); k++) begin
    for (int j = 0; j < u_dut.u_perf_monitor.lane_frames[1].size(); j++) begin
      if (u_dut.u_perf_monitor.lane_frames[1][j].first_cell <=
              u_dut.u_perf_monitor.lane_frames[0][k].last_cell &&
          u_dut.u_perf_monitor.lane_frames[1][j].last_cell >=
              u_dut.u_perf_monitor.lane_frames[0][k].first_cell) begin
        overlapped++;
        break;
      end
    end
  end
  $display(
      "%s frames: %0d memory and %0d satellite seen of %0d and %0d sent; memory cells from cycle %0d to %0d, satellite cells from %0d to %0d; %0d memory frames overlapped by satellite frames",
      label, u_dut.u_perf_monitor.lane_frames[0].size(), u_dut.u_perf_monitor.lane_frames[1].size(),
      sent[0], sent[1], lane_first[0], lane_last[0], lane_first[1], lane_last[1], overlapped);
  $display("%s satellite port: %0d cells in %0d port cycles from the first to the last", label,
           u_sat.valid_cycles, u_sat.last_valid_cycle - u_sat.first_valid_cycle + 1);
  tb_check(
      u_sat.valid_cycles != 0 &&
               u_sat.valid_cycles == u_sat.last_valid_cycle - u_sat.first_valid_cycle + 1,
      "the satellite port was idle between its first and last cell");
  tb_check(overlapped != 0, "no memory frame met satellite cells at the demapper");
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

// short 4096-QAM frames that each take one pass, a cap of one iteration on
// some streams and bypass on the others, back to back on the memory lane
// while the satellite port sends a cell every satellite cycle; consecutive
// short frames fill quarters of a normal slot while its other quarters are
// being decoded, whose first touches hold the pool against their chunks
task automatic test_input_rate_onepass();
  bit ok;
  string name = STREAMS >= 8 ? "top_input_onepass_large" : "top_input_onepass_small";
  int unsigned capped[2];
  int unsigned bypassed[2];
  int unsigned beside = 0;
  int unsigned run = 0;
  int unsigned longest_run = 0;
  int longest_last = -1;
  int last_slot = -1;
  int unsigned memory_frames;
  longint gap_min = -1;
  longint gap_max = -1;
  longint gap_idle = 0;
  run_input_short_case(name, 1_000_000, ok);
  if (!ok) tb_info("the case did not complete; the figures below cover the frames seen");

  // the case must hold one-pass frames only, of both kinds
  for (int lane = 0; lane < 2; lane++) begin
    capped[lane]   = 0;
    bypassed[lane] = 0;
  end
  foreach (frames[n]) begin
    logic [31:0] status0 = expected_word(frames[n].stream, frames[n].index, 0);
    logic [31:0] status1 = expected_word(frames[n].stream, frames[n].index, 1);
    if (status0[REC_ID_BYPASS_SHIFT] === 1'b1) bypassed[frames[n].lane]++;
    else if (status1[7:0] === 8'd1) capped[frames[n].lane]++;
    else
      tb_error($sformatf(
               "frame %0d: the model runs it %0d iterations, not one pass", n, status1[7:0]));
  end
  tb_check(capped[0] != 0, "the case needs memory frames capped at one iteration");
  tb_check(bypassed[0] + bypassed[1] != 0, "the case needs bypass frames");
  $display(
      "INPUT RATE ONEPASS case %s: memory lane %0d capped and %0d bypass frames, satellite lane %0d capped and %0d bypass frames",
      name, capped[0], bypassed[0], capped[1], bypassed[1]);

  check_input_short("INPUT RATE ONEPASS");

  // consecutive memory frames in one normal slot (subslot 4p + q is quarter
  // q of slot p), and frames whose cells arrived while another quarter of
  // their slot was being decoded
  memory_frames = u_dut.u_perf_monitor.lane_frames[0].size();
  tb_check_eq(64'(u_dut.u_perf_monitor.lane_frame_subslots[0].size()), 64'(memory_frames),
              "memory frames with a slot and memory frames at the demapper");
  for (
      int k = 0; k < memory_frames && k < u_dut.u_perf_monitor.lane_frame_subslots[0].size(); k++
  ) begin
    int slot = int'(u_dut.u_perf_monitor.lane_frame_subslots[0][k]);
    longint first = u_dut.u_perf_monitor.lane_frames[0][k].first_cell;
    longint last = u_dut.u_perf_monitor.lane_frames[0][k].last_cell;
    run = k > 0 && slot / 4 == last_slot / 4 ? run + 1 : 1;
    if (run > longest_run) begin
      longest_run  = run;
      longest_last = k;
    end
    last_slot = slot;
    foreach (u_dut.u_perf_monitor.decoded[d]) begin
      if (int'(u_dut.u_perf_monitor.decoded[d].subslot) / 4 == slot / 4 &&
          int'(u_dut.u_perf_monitor.decoded[d].subslot) != slot &&
          u_dut.u_perf_monitor.decoded[d].first_issue >= 0 &&
          u_dut.u_perf_monitor.decoded[d].first_issue <= last &&
          u_dut.u_perf_monitor.decoded[d].last_issue >= first) begin
        beside++;
        break;
      end
    end
  end
  for (int k = 1; k < memory_frames; k++) begin
    longint gap = u_dut.u_perf_monitor.lane_frames[0][k].gap;
    if (gap < 0) continue;
    if (gap_min < 0 || gap < gap_min) gap_min = gap;
    if (gap > gap_max) gap_max = gap;
    gap_idle += u_dut.u_perf_monitor.lane_frames[0][k].gap_idle;
  end
  $display(
      "INPUT RATE ONEPASS memory lane: %0d to %0d cycles between the last cell of a frame and the first of the next, %0d of them idle in all",
      gap_min, gap_max, gap_idle);
  $display(
      "INPUT RATE ONEPASS pool: %0d of %0d memory frames filled a quarter while another quarter of their normal slot was decoded; longest run of consecutive memory frames in one normal slot %0d (memory frames %0d to %0d); %0d frames decoded or bypassed",
      beside, memory_frames, longest_run, longest_last - int'(longest_run) + 1, longest_last,
      u_dut.u_perf_monitor.decoded.size());
  tb_check(
      longest_run >= 3, $sformatf(
      "no three consecutive memory frames went into one normal slot (longest run %0d)", longest_run
      ));
  tb_check(2 * beside >= memory_frames, $sformatf(
           "only %0d of %0d memory frames filled a quarter beside a decode in their normal slot",
           beside,
           memory_frames
           ));
endtask

task automatic run_perf_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "throughput": test_throughput();
    "hazard_share": test_hazard_share();
    "input_rate": test_input_rate("top_input");
    "input_rate_memory": test_input_rate("top_input_memory");
    "input_rate_short": test_input_rate_short();
    "input_rate_onepass": test_input_rate_onepass();
    default: found = 1'b0;
  endcase
endtask
