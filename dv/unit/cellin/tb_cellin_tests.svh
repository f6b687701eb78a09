// scenario set-up shared by the tests
localparam logic [AXI_ADDR_W-1:0] RING_BASE = 40'h10_0000_0000;
localparam logic [AXI_ADDR_W-1:0] CELL_BASE = 40'h20_0000_0000;
localparam int unsigned RING_SIZE = 8;
localparam int unsigned SET_BITS[8] = '{12, 8, 2, 7, 12, 10, 6, 12};
// table sets 16 to 23 are rotated (CLASS 2) with the BITS of sets 0 to 7, and
// set 24 is rotated with BITS 4
localparam int unsigned ROTATED_FIRST = 16;
localparam int unsigned ROTATED_LAST = 23;
localparam int unsigned ROTATED_BITS4_SET = 24;
localparam int unsigned SAT_ROTATED_MODCOD = 44;
localparam int unsigned SAT_ROTATED_BITS7_MODCOD = 45;

// stream roles; the small build has one satellite and one memory stream,
// so every role of a kind falls on it
function automatic int sat_stream(int role);
  return (STREAMS > 2) ? role : 0;
endfunction

function automatic int mem_stream(int role);
  return (STREAMS > 2) ? 4 + role : 1;
endfunction
bit skip_bank_check = 1'b0;
int frame_tag = 0;
longint unsigned cell_cursor = 0;

function automatic int frame_cells(int slot, int set);
  int length;
  length = code_hdrs[slot][code_active[slot]].is_short ? N_SHORT : N_NORMAL;
  return length / SET_BITS[set%8];
endfunction

task automatic configure();
  global_cfg = '0;
  global_cfg.enable = 1'b1;
  for (int s = 0; s < STREAMS; s++) begin
    stream_cfg[s] = '0;
    stream_cfg[s].enable = 1'b1;
    stream_cfg[s].source = (s < STREAMS / 2) ? LANE_SAT : LANE_MEM;
    stream_cfg[s].sat_noise_scale = NOISE_W'(16'h0100 + s);
    stream_cfg[s].iter_cap = ITER_W'(50 - s);
    stream_cfg[s].iter_budget = ITER_W'(10 + s);
    stream_cfg[s].slot_quota = 3'd5;
    stream_cfg[s].bypass = (s == 2);
    stream_cfg[s].desc_ring_base = RING_BASE + AXI_ADDR_W'(s * 32'h1_0000);
    stream_cfg[s].desc_ring_size = INDEX_W'(RING_SIZE);
    stream_cfg[s].desc_wr_index = '0;
    next_index[s] = 0;
  end
  stream_room = '1;
  for (int m = 0; m < MODCOD_ENTRIES; m++) begin
    modcod_map[m] = '0;
    if (m < 40)
      modcod_map[m] = '{valid: 1'b1, table_set: TSET_W'(m % 8), code_slot: CODE_W'(m % 8)};
  end
  modcod_map[41] = '{valid: 1'b1, table_set: TSET_W'(0), code_slot: CODE_W'(20)};
  modcod_map[42] = '{valid: 1'b1, table_set: TSET_W'(3), code_slot: CODE_W'(0)};
  modcod_map[43] = '{valid: 1'b1, table_set: TSET_W'(0), code_slot: CODE_W'(1)};
  modcod_map[SAT_ROTATED_MODCOD] = '{
      valid: 1'b1,
      table_set: TSET_W'(ROTATED_BITS4_SET),
      code_slot: CODE_W'(0)
  };
  modcod_map[SAT_ROTATED_BITS7_MODCOD] = '{
      valid: 1'b1,
      table_set: TSET_W'(ROTATED_FIRST + 3),
      code_slot: CODE_W'(0)
  };
  for (int slot = 0; slot < CODE_SLOTS; slot++) begin
    code_active[slot] = 1'b0;
    load_code(slot, 0, slot < 8, (slot % 2) == 0, 20 + slot);
    load_code(slot, 1, slot < 8, (slot % 2) == 1, 90 + slot);
  end
  for (int set = 0; set < TABLE_SETS; set++) begin
    table_active[set] = 1'b0;
    load_table(set, 0, SET_BITS[set%8]);
    load_table(set, 1, SET_BITS[(set+4)%8]);
  end
  for (int bank = 0; bank < 2; bank++) begin
    for (int set = ROTATED_FIRST; set <= ROTATED_LAST; set++) tables[bank][set][0][1:0] = 2'd2;
    tables[bank][ROTATED_BITS4_SET][0] = 32'h0000_0442;
  end
endtask

task automatic cycles(int count);
  repeat (count) @(posedge clk);
endtask

task automatic sat_frame_cells(int stream, int modcod, int send, output logic [31:0] sent[$],
                               input int gap_at = -1, input int gap_cycles = 0);
  sat_frame_t frame;
  frame = '{
      stream: stream,
      modcod: modcod,
      cells: send,
      send: send,
      gap_at: gap_at,
      gap_cycles: gap_cycles
  };
  frame_tag++;
  sat_send(frame, frame_tag, sent);
endtask

// a complete, admitted satellite frame
task automatic check_sat_frame(int stream, int modcod, logic [31:0] sent[$], bit aborted = 0,
                               int exact = -1);
  int slot;
  int set;
  int subslot;
  slot = int'(modcod_map[modcod].code_slot);
  set  = int'(modcod_map[modcod].table_set);
  expect_alloc(stream, LANE_SAT, next_index[stream], modcod, slot, set,
               int'(stream_cfg[stream].sat_noise_scale));
  subslot = (granted_subslots.size() != 0) ? int'(granted_subslots.pop_front()) : -1;
  expect_frame(LANE_SAT, stream, subslot, code_hdrs[slot][code_active[slot]].is_short,
               int'(code_hdrs[slot][code_active[slot]].k_groups),
               int'(stream_cfg[stream].sat_noise_scale), set, int'(table_active[set]), sent,
               aborted, 0, exact);
  expect_event(EVT_FRAME_IN, stream, 0);
  if (skip_bank_check) begin
  end else if (bank_uses.size() == 0) begin
    error("no bank admission");
  end else begin
    mgz_bank_use_t use_seen;
    use_seen = bank_uses.pop_front();
    if (use_seen.code_slot != CODE_W'(slot) || use_seen.table_set != TSET_W'(set)
          || use_seen.code_bank != code_active[slot] || use_seen.table_bank != table_active[set]) begin
      error($sformatf("bank admission %p for slot %0d set %0d", use_seen, slot, set));
    end
  end
  next_index[stream]++;
endtask

// memory frames
typedef struct {
  int stream;
  int slot;
  int set;
  int modcod;
  int noise;
  int cells;
  logic [AXI_ADDR_W-1:0] addr;
  logic [31:0] data[$];
} mem_frame_t;

task automatic put_descriptor(int stream, inout mem_frame_t frame, input int cells = -1,
                              input int offset_beats = 3);
  logic [AXI_ADDR_W-1:0] entry;
  logic [31:0] words[8];
  int index;
  frame.stream = stream;
  frame.cells  = (cells >= 0) ? cells : frame_cells(frame.slot, frame.set);
  frame.addr   = CELL_BASE + AXI_ADDR_W'((cell_cursor + longint'(offset_beats)) * 16);
  cell_cursor  = cell_cursor + longint'(offset_beats) + longint'((frame.cells + 3) / 4) + 1;
  frame.data.delete();
  frame_tag++;
  for (int position = 0; position < frame.cells; position++) begin
    logic [AXI_ADDR_W-5:0] key;
    logic [31:0] value;
    value = cell_value(stream, frame_tag, position);
    frame.data.push_back(value);
    key = frame.addr[AXI_ADDR_W-1:4] + (AXI_ADDR_W - 4)'(position / 4);
    if (!memory.exists(key)) memory[key] = '0;
    memory[key][(position%4)*32+:32] = value;
  end
  index = int'(stream_cfg[stream].desc_wr_index);
  words = '{default: '0};
  words[0] = {frame.addr[31:4], 4'h0};
  words[1] = {24'h0, frame.addr[39:32]};
  words[2] = 32'(frame.cells);
  words[3] = {9'h0, 7'(frame.modcod), 3'h0, 5'(frame.set), 3'h0, 5'(frame.slot)};
  words[4] = 32'(frame.noise);
  words[5] = 32'hFFFF_FFFF;
  entry = stream_cfg[stream].desc_ring_base + AXI_ADDR_W'(index * 32);
  memory[entry[AXI_ADDR_W-1:4]] = {words[3], words[2], words[1], words[0]};
  memory[entry[AXI_ADDR_W-1:4]+1] = {words[7], words[6], words[5], words[4]};
  stream_cfg[stream].desc_wr_index = INDEX_W'((index + 1) % RING_SIZE);
endtask

function automatic mem_frame_t make_mem_frame(int slot, int set, int noise);
  mem_frame_t frame;
  frame.slot = slot;
  frame.set = set;
  frame.modcod = 64 + slot + set;
  frame.noise = noise;
  return frame;
endfunction

task automatic check_mem_frame(mem_frame_t frame, bit aborted = 0, int abort_err = 0,
                               int exact = -1);
  int subslot;
  expect_alloc(frame.stream, LANE_MEM, next_index[frame.stream], frame.modcod, frame.slot,
               frame.set, frame.noise);
  subslot = (granted_subslots.size() != 0) ? int'(granted_subslots.pop_front()) : -1;
  expect_frame(LANE_MEM, frame.stream, subslot,
               code_hdrs[frame.slot][code_active[frame.slot]].is_short,
               int'(code_hdrs[frame.slot][code_active[frame.slot]].k_groups), frame.noise,
               frame.set, int'(table_active[frame.set]), frame.data, aborted, abort_err, exact);
  expect_event(EVT_FRAME_IN, frame.stream, 0);
  if (skip_bank_check) begin
  end else if (bank_uses.size() != 0) begin
    void'(bank_uses.pop_front());
  end else begin
    error("no bank admission");
  end
  next_index[frame.stream]++;
endtask

// overwrites one cell of a frame already placed in memory
task automatic set_cell(inout mem_frame_t frame, input int position, input logic [31:0] value);
  logic [AXI_ADDR_W-5:0] key;
  key = frame.addr[AXI_ADDR_W-1:4] + (AXI_ADDR_W - 4)'(position / 4);
  memory[key][(position%4)*32+:32] = value;
  frame.data[position] = value;
endtask

// extreme and zero weights and components at both ends of a frame, each
// unlike its neighbours, so that a cell paired with the wrong one shows
task automatic mark_ends(inout mem_frame_t frame);
  int last;
  last = frame.cells - 1;
  set_cell(frame, 0, {8'hFF, 12'h801, 12'h7FF});
  set_cell(frame, 1, {8'h00, 12'h7FE, 12'h800});
  set_cell(frame, last - 1, {8'h5A, 12'h000, 12'hA5A});
  set_cell(frame, last, {8'h01, 12'hFFF, 12'h001});
endtask

function automatic int memory_cells_seen();
  int count;
  count = 0;
  foreach (beats[0][index]) if (beats[0][index].kind == BEAT_CELL) count++;
  return count;
endfunction

task automatic check_bursts();
  foreach (ar_log[index]) begin
    logic [AXI_ADDR_W-1:0] last_byte;
    last_byte = ar_log[index].addr + AXI_ADDR_W'(ar_log[index].beats * 16 - 1);
    if (ar_log[index].addr[3:0] != 0 || last_byte[AXI_ADDR_W-1:12] != ar_log[index].addr[AXI_ADDR_W-1:12]) begin
      error($sformatf(
            "burst at %h of %0d beats is unaligned or crosses 4 KB",
            ar_log[index].addr,
            ar_log[index].beats
            ));
    end
    if (ar_log[index].id == 0 && ar_log[index].beats != 2)
      error("descriptor read is not two beats");
  end
endtask

// tests
task automatic test_sat_single();
  logic [31:0] sent[$];
  begin_test("sat_single_frame");
  sat_frame_cells(0, 0, frame_cells(0, 0), sent);
  wait_idle();
  check_sat_frame(0, 0, sent);
  if (bank_uses.size() != 0) error("extra bank admissions");
  end_test();
endtask

task automatic test_sat_streams();
  logic [31:0] sent[3][$];
  begin_test("sat_frames_on_two_streams");
  sat_idle_percent = 20;
  sat_frame_cells(sat_stream(1), 2 + 8, frame_cells(2, 2 + 8), sent[0]);
  sat_frame_cells(sat_stream(3), 4, frame_cells(4, 4), sent[1]);
  sat_frame_cells(sat_stream(1), 0, frame_cells(0, 0), sent[2]);
  sat_idle_percent = 0;
  wait_idle();
  check_sat_frame(sat_stream(1), 10, sent[0]);
  check_sat_frame(sat_stream(3), 4, sent[1]);
  check_sat_frame(sat_stream(1), 0, sent[2]);
  end_test();
endtask

task automatic test_sat_head_drops();
  logic [31:0] sent[$];
  logic [31:0] sent_cut[$];
  begin_test("sat_drops_at_head");
  // each drop spends the stream's index and sends nothing to the demapper
  sat_frame_cells(0, 100, 30, sent);
  sat_frame_cells(0, 41, 30, sent);
  sat_frame_cells(0, 42, 30, sent);
  sat_frame_cells(0, 0, 30, sent_cut);
  sat_frame_cells(mem_stream(0), 0, 30, sent);
  stream_cfg[sat_stream(1)].pause = 1'b1;
  sat_frame_cells(sat_stream(1), 0, 30, sent);
  cycles(40);
  stream_cfg[sat_stream(1)].pause  = 1'b0;
  stream_cfg[sat_stream(3)].enable = 1'b0;
  sat_frame_cells(sat_stream(3), 0, 30, sent);
  cycles(40);
  stream_cfg[sat_stream(3)].enable = 1'b1;
  global_cfg.enable = 1'b0;
  sat_frame_cells(sat_stream(3), 0, 30, sent);
  cycles(40);
  global_cfg.enable = 1'b1;
  wait_idle();
  expect_event(EVT_DROP, 0, DROP_UNMAPPED);
  expect_event(EVT_DROP, 0, DROP_UNMAPPED);
  expect_event(EVT_DROP, 0, DROP_UNMAPPED);
  expect_event(EVT_DROP, mem_stream(0), DROP_DISABLED);
  expect_event(EVT_DROP, sat_stream(1), DROP_PAUSED);
  expect_event(EVT_DROP, sat_stream(3), DROP_DISABLED);
  expect_event(EVT_DROP, sat_stream(3), DROP_DISABLED);
  // indices in the order the frames were sent, since roles may share a stream
  next_index[0] += 3;
  // the short frame on stream 0 was cut by the next frame start
  check_sat_frame(0, 0, sent_cut, 1, 30);
  expect_event(EVT_DROP, 0, DROP_EARLY_START);
  next_index[mem_stream(0)] += 1;
  next_index[sat_stream(1)] += 1;
  next_index[sat_stream(3)] += 2;
  if (err_counts[1] != 8)
    error($sformatf("%0d satellite drop error pulses, expected 8", err_counts[1]));
  end_test();
endtask

task automatic test_sat_pool_refusal();
  logic [31:0] sent[$];
  logic [31:0] sent_ok[$];
  begin_test("sat_drops_by_pool");
  pool_script.push_back('{granted: 1'b0, cause: DROP_NO_SLOT});
  pool_script.push_back('{granted: 1'b0, cause: DROP_QUOTA});
  sat_frame_cells(sat_stream(2), 1, 40, sent);
  sat_frame_cells(sat_stream(2), 1, 40, sent);
  sat_frame_cells(sat_stream(2), 1, frame_cells(1, 1), sent_ok);
  wait_idle();
  expect_alloc(sat_stream(2), LANE_SAT, next_index[sat_stream(2)], 1, 1, 1,
               int'(stream_cfg[sat_stream(2)].sat_noise_scale));
  expect_alloc(sat_stream(2), LANE_SAT, next_index[sat_stream(2)] + 1, 1, 1, 1,
               int'(stream_cfg[sat_stream(2)].sat_noise_scale));
  expect_event(EVT_DROP, sat_stream(2), DROP_NO_SLOT);
  expect_event(EVT_DROP, sat_stream(2), DROP_QUOTA);
  next_index[sat_stream(2)] += 2;
  check_sat_frame(sat_stream(2), 1, sent_ok);
  end_test();
endtask

task automatic test_sat_early_start();
  logic [31:0] sent[$];
  logic [31:0] sent_ok[$];
  begin_test("sat_early_frame_start");
  sat_frame_cells(sat_stream(1), 0, 500, sent);
  sat_frame_cells(sat_stream(1), 0, frame_cells(0, 0), sent_ok);
  wait_idle();
  check_sat_frame(sat_stream(1), 0, sent, 1, 500);
  expect_event(EVT_DROP, sat_stream(1), DROP_EARLY_START);
  check_sat_frame(sat_stream(1), 0, sent_ok);
  end_test();
endtask

task automatic test_sat_gap();
  logic [31:0] sent[$];
  begin_test("sat_gap_below_timeout");
  // idle cycles and one pause of about 240 core cycles stay below the timeout
  global_cfg.sat_gap_timeout = 24'd300;
  sat_idle_percent = 30;
  sat_frame_cells(0, 0, frame_cells(0, 0), sent, 100, 110);
  sat_idle_percent = 0;
  wait_idle();
  global_cfg.sat_gap_timeout = '0;
  check_sat_frame(0, 0, sent);
  end_test();
endtask

task automatic test_sat_gap_drop();
  logic [31:0] sent[$];
  logic [31:0] sent_ok[$];
  begin_test("sat_cell_gap_drop");
  global_cfg.sat_gap_timeout = 24'd300;
  sat_frame_cells(0, 0, 400, sent);
  cycles(1000);
  sat_frame_cells(0, 0, frame_cells(0, 0), sent_ok);
  wait_idle();
  global_cfg.sat_gap_timeout = '0;
  check_sat_frame(0, 0, sent, 1, 400);
  expect_event(EVT_DROP, 0, DROP_GAP);
  check_sat_frame(0, 0, sent_ok);
  end_test();
endtask

task automatic test_sat_overflow();
  logic [31:0] sent[$];
  logic [31:0] sent_lost[$];
  logic [31:0] sent_ok[$];
  int seen;
  begin_test("sat_fifo_overflow");
  // the fifo fills while the demapper waits, and the next frame start
  // arrives before the table words have left, so it is lost as well
  demap_ready_percent = 0;
  sat_frame_cells(0, 1, frame_cells(1, 1), sent);
  cycles(20);
  demap_ready_percent = 100;
  sat_frame_cells(sat_stream(1), 0, 200, sent_lost);
  wait_idle();
  sat_frame_cells(0, 0, frame_cells(0, 0), sent_ok);
  wait_idle();
  seen = 0;
  foreach (beats[1][index]) if (beats[1][index].kind == BEAT_CELL) seen++;
  check_sat_frame(0, 1, sent, 1, -1);
  expect_event(EVT_DROP, 0, DROP_OVERFLOW);
  expect_event(EVT_DROP, sat_stream(1), DROP_OVERFLOW);
  next_index[sat_stream(1)]++;
  check_sat_frame(0, 0, sent_ok);
  if (seen < SAT_FIFO_DEPTH - 1 + frame_cells(
          0, 0
      ) || seen > SAT_FIFO_DEPTH + 2 + frame_cells(
          0, 0
      )) begin
    error($sformatf(
          "%0d cells delivered, the fifo holds %0d", seen - frame_cells(0, 0), SAT_FIFO_DEPTH));
  end
  end_test();
endtask

task automatic test_sat_lost_starts();
  logic [31:0] sent[$];
  logic [31:0] lost[$];
  logic [31:0] sent_ok[$];
  int other;
  begin_test("sat_lost_starts_with_fifo_full");
  // the demapper holds the lane until the fifo and its last entry are full,
  // then three frame starts arrive back to back before any marker fits
  other = int'(STREAMS) - 1;
  demap_ready_percent = 0;
  sat_frame_cells(0, 1, frame_cells(1, 1), sent);
  sat_frame_cells(sat_stream(1), 0, 6, lost);
  sat_frame_cells(sat_stream(1), 0, 6, lost);
  sat_frame_cells(other, 0, 6, lost);
  cycles(20);
  demap_ready_percent = 100;
  wait_idle();
  sat_frame_cells(sat_stream(1), 0, frame_cells(0, 0), sent_ok);
  wait_idle();
  check_sat_frame(0, 1, sent, 1, -1);
  expect_event(EVT_DROP, 0, DROP_OVERFLOW);
  expect_event(EVT_DROP, sat_stream(1), DROP_OVERFLOW);
  expect_event(EVT_DROP, sat_stream(1), DROP_OVERFLOW);
  expect_event(EVT_DROP, other, DROP_OVERFLOW);
  next_index[sat_stream(1)] += 2;
  next_index[other] += 1;
  check_sat_frame(sat_stream(1), 0, sent_ok);
  if (err_counts[1] != 4)
    error($sformatf("%0d satellite drop error pulses, expected 4", err_counts[1]));
  if (err_counts[2] != 0) error("protocol error raised for lost frame starts");
  end_test();
endtask

task automatic test_sat_core_clock_stopped();
  localparam int unsigned CROSSING_CELLS = 8;
  logic [31:0] sent[$];
  logic [31:0] lost[$];
  logic [31:0] sent_ok[$];
  begin_test("sat_loss_with_core_clock_stopped");
  // the crossing fills while the core clock is held low; the cells and the
  // two frame starts lost at the port reach the core side as markers once
  // the clock runs again. The clock stops with the lane idle, so the
  // crossing's output register is empty and only its eight entries pass.
  @(negedge clk);
  core_clock_run = 1'b0;
  sat_frame_cells(sat_stream(1), 0, 100, sent);
  sat_frame_cells(sat_stream(1), 0, 8, lost);
  sat_frame_cells(0, 0, 8, lost);
  repeat (4) @(posedge sat_clk);
  core_clock_run = 1'b1;
  wait_idle();
  sat_frame_cells(sat_stream(1), 0, frame_cells(0, 0), sent_ok);
  wait_idle();
  check_sat_frame(sat_stream(1), 0, sent, 1, CROSSING_CELLS);
  expect_event(EVT_DROP, sat_stream(1), DROP_OVERFLOW);
  expect_event(EVT_DROP, sat_stream(1), DROP_OVERFLOW);
  expect_event(EVT_DROP, 0, DROP_OVERFLOW);
  next_index[sat_stream(1)]++;
  next_index[0]++;
  check_sat_frame(sat_stream(1), 0, sent_ok);
  if (err_counts[1] != 3)
    error($sformatf("%0d satellite drop error pulses, expected 3", err_counts[1]));
  end_test();
endtask

// the drops that a field's lost frame starts give, as the port counts them
// modulo 65,536
function automatic int lost_drops(int lost);
  return lost % 65536;
endfunction

task automatic test_sat_crossing_counts();
  localparam int unsigned CROSSING_CELLS = 8;
  localparam int unsigned WRAPPED_STARTS = 65538;
  int fields[$];
  int lost_of[8];
  int protocol_starts;
  int assembly;
  int wrapped;
  int first;
  int unsigned presented;
  logic [31:0] sent[$];
  logic [31:0] sent_ok[$];
  logic [31:0] sent_last[$];
  begin_test("sat_crossing_loss_counts");
  // with the core clock held, the crossing keeps the first cells of a frame
  // and the port counts every frame start lost behind them by its stream
  // field, several to a field, and in the small build one whose field is
  // STREAMS or more (a protocol error, no drop and no index)
  if (STREAMS > 2) fields = '{3, 1, 3, 6, 1, 1, 0};
  else fields = '{1, 0, 2, 1, 1, 0};
  foreach (lost_of[s]) lost_of[s] = 0;
  protocol_starts = 0;
  foreach (fields[n]) begin
    if (fields[n] < int'(STREAMS)) lost_of[fields[n]]++;
    else protocol_starts++;
  end
  assembly  = sat_stream(2);
  presented = sat_cells_presented;
  @(negedge clk);
  core_clock_run = 1'b0;
  sat_frame_cells(assembly, 0, 100, sent);
  sat_send_starts(fields, 2, 0);
  repeat (4) @(posedge sat_clk);
  core_clock_run = 1'b1;
  if (sat_cells_presented - presented != 100 + 2 * fields.size()) begin
    error($sformatf(
          "%0d cells presented, %0d sent", sat_cells_presented - presented, 100 + 2 * fields.size()
          ));
  end
  wait_idle();
  check_sat_frame(assembly, 0, sent, 1, CROSSING_CELLS);
  expect_event(EVT_DROP, assembly, DROP_OVERFLOW);
  for (int s = 0; s < int'(STREAMS); s++) begin
    repeat (lost_drops(lost_of[s])) expect_event(EVT_DROP, s, DROP_OVERFLOW);
    next_index[s] += lost_of[s];
  end
  if (err_counts[2] != protocol_starts) begin
    error($sformatf("%0d protocol pulses, expected %0d", err_counts[2], protocol_starts));
  end
  if (err_counts[1] == 0) error("no satellite drop error pulse");
  sat_frame_cells(sat_stream(1), 0, frame_cells(0, 0), sent_ok);
  wait_idle();
  check_sat_frame(sat_stream(1), 0, sent_ok);
  expect_quiet();

  // 65,538 frame starts of one field lost behind another frame give two
  // drops, and the next frame of that field takes index 65,538 on
  wrapped = sat_stream(1);
  first   = sat_stream(3);
  fields.delete();
  repeat (WRAPPED_STARTS) fields.push_back(wrapped);
  presented = sat_cells_presented;
  @(negedge clk);
  core_clock_run = 1'b0;
  sat_frame_cells(first, 0, 100, sent);
  sat_send_starts(fields, 1, 0);
  repeat (4) @(posedge sat_clk);
  core_clock_run = 1'b1;
  if (sat_cells_presented - presented != 100 + WRAPPED_STARTS) begin
    error($sformatf(
          "%0d cells presented, %0d sent", sat_cells_presented - presented, 100 + WRAPPED_STARTS));
  end
  wait_idle();
  check_sat_frame(first, 0, sent, 1, CROSSING_CELLS);
  expect_event(EVT_DROP, first, DROP_OVERFLOW);
  repeat (lost_drops(WRAPPED_STARTS)) expect_event(EVT_DROP, wrapped, DROP_OVERFLOW);
  next_index[wrapped] += WRAPPED_STARTS;
  sat_frame_cells(wrapped, 0, frame_cells(0, 0), sent_last);
  wait_idle();
  check_sat_frame(wrapped, 0, sent_last);
  end_test();
endtask

task automatic test_sat_stream_field();
  logic [31:0] sent[$];
  logic [31:0] sent_ok[$];
  begin_test("sat_stream_field_range");
  // the highest stream is taken, and in the small build a field of STREAMS
  // is a protocol error with neither a drop nor an index
  sat_frame_cells(int'(STREAMS) - 1, 0, 20, sent);
  if (STREAMS < 8) sat_frame_cells(int'(STREAMS), 0, 20, sent);
  sat_frame_cells(0, 0, frame_cells(0, 0), sent_ok);
  wait_idle();
  expect_event(EVT_DROP, int'(STREAMS) - 1, DROP_DISABLED);
  next_index[STREAMS-1]++;
  check_sat_frame(0, 0, sent_ok);
  if (err_counts[2] != ((STREAMS < 8) ? 1 : 0)) begin
    error($sformatf("%0d protocol pulses for the stream field", err_counts[2]));
  end
  if (err_counts[1] != 1) error($sformatf("%0d satellite drop pulses, expected 1", err_counts[1]));
  end_test();
endtask

task automatic test_sat_reset();
  logic [31:0] sent[$];
  logic [31:0] sent_ok[$];
  begin_test("sat_reset_mid_frame");
  sat_frame_cells(sat_stream(3), 0, 600, sent);
  cycles(100);
  sat_rst_n_raw = 1'b0;
  repeat (2) @(posedge sat_clk);
  if (s_axis_tready) error("tready high during satellite reset");
  repeat (5) @(posedge sat_clk);
  sat_rst_n_raw = 1'b1;
  // a frame that starts in the first cycle in which tready is high
  @(posedge sat_clk);
  while (!s_axis_tready) @(posedge sat_clk);
  sat_frame_cells(sat_stream(3), 0, frame_cells(0, 0), sent_ok);
  wait_idle();
  check_sat_frame(sat_stream(3), 0, sent, 1, 600);
  expect_event(EVT_DROP, sat_stream(3), DROP_SAT_RESET);
  check_sat_frame(sat_stream(3), 0, sent_ok);
  end_test();
endtask

task automatic test_sat_reset_in_table();
  logic [31:0] sent[$];
  logic [31:0] none[$];
  begin_test("sat_reset_while_table_waits");
  // the demapper holds the table words back while the satellite side resets
  demap_ready_percent = 0;
  sat_frame_cells(sat_stream(1), 0, 50, sent);
  cycles(60);
  sat_rst_n_raw = 1'b0;
  repeat (4) @(posedge sat_clk);
  sat_rst_n_raw = 1'b1;
  cycles(20);
  demap_ready_percent = 100;
  wait_idle();
  check_sat_frame(sat_stream(1), 0, none, 1, 0);
  expect_event(EVT_DROP, sat_stream(1), DROP_SAT_RESET);
  end_test();
endtask

task automatic test_sat_protocol();
  logic [31:0] sent[$];
  begin_test("sat_cell_outside_frame");
  // cells after a complete frame, not after a drop, are protocol errors
  sat_frame_cells(sat_stream(1), 0, frame_cells(0, 0), sent);
  sat_stray_cell();
  sat_stray_cell();
  wait_idle();
  check_sat_frame(sat_stream(1), 0, sent);
  if (err_counts[2] != 2) error($sformatf("%0d protocol pulses, expected 2", err_counts[2]));
  end_test();
endtask

task automatic test_mem_basic();
  mem_frame_t frames[3];
  begin_test("mem_descriptor_frames");
  frames[0] = make_mem_frame(0, 0, 16'h0123);
  frames[1] = make_mem_frame(1, 5, 16'h0456);
  frames[2] = make_mem_frame(2, 1, 16'h0789);
  put_descriptor(mem_stream(0), frames[0], -1, 13);
  put_descriptor(mem_stream(0), frames[1], -1, 0);
  put_descriptor(mem_stream(0), frames[2], -1, 250);
  wait_idle();
  check_bursts();
  foreach (frames[index]) check_mem_frame(frames[index]);
  if (desc_rd_index[mem_stream(0)] != 3) begin
    error($sformatf("read index %0d, expected 3", desc_rd_index[mem_stream(0)]));
  end
  end_test();
endtask

task automatic test_mem_round_robin();
  mem_frame_t frames[4];
  int order[$];
  begin_test("mem_round_robin");
  stream_cfg[5].pause = 1'b1;
  stream_cfg[6].pause = 1'b1;
  for (int index = 0; index < 2; index++) begin
    frames[2*index]   = make_mem_frame(0, 0, 16'h1000 + index);
    frames[2*index+1] = make_mem_frame(0, 0, 16'h2000 + index);
    put_descriptor(5, frames[2*index]);
    put_descriptor(6, frames[2*index+1]);
  end
  cycles(50);
  stream_cfg[5].pause = 1'b0;
  stream_cfg[6].pause = 1'b0;
  wait_idle();
  foreach (accepted_frames[index]) order.push_back(int'(accepted_frames[index].frame.stream));
  if (order.size() != 4 || order[0] == order[1] || order[1] == order[2] || order[2] == order[3]) begin
    error($sformatf("stream order %p is not round robin", order));
  end
  if (order.size() == 4 && order[0] == 6) begin
    check_mem_frame(frames[1]);
    check_mem_frame(frames[0]);
    check_mem_frame(frames[3]);
    check_mem_frame(frames[2]);
  end else begin
    check_mem_frame(frames[0]);
    check_mem_frame(frames[1]);
    check_mem_frame(frames[2]);
    check_mem_frame(frames[3]);
  end
  end_test();
endtask

task automatic test_mem_retry();
  mem_frame_t frame;
  begin_test("mem_retry_while_refused");
  repeat (3) pool_script.push_back('{granted: 1'b0, cause: DROP_NO_SLOT});
  frame = make_mem_frame(3, 0, 16'h0042);
  put_descriptor(mem_stream(3), frame);
  wait_idle();
  repeat (3)
    expect_alloc(mem_stream(3), LANE_MEM, next_index[mem_stream(3)], frame.modcod, 3, 0, 16'h0042);
  check_mem_frame(frame);
  end_test();
endtask

task automatic test_mem_desc_error();
  mem_frame_t frames[2];
  logic [AXI_ADDR_W-1:0] entry;
  int rd_before;
  begin_test("mem_descriptor_read_error");
  rd_before = int'(desc_rd_index[mem_stream(1)]);
  frames[0] = make_mem_frame(0, 0, 16'h0001);
  frames[1] = make_mem_frame(0, 0, 16'h0002);
  entry = stream_cfg[mem_stream(1)].desc_ring_base + AXI_ADDR_W'(rd_before * 32);
  error_beats[entry[AXI_ADDR_W-1:4]+1] = 1'b1;
  put_descriptor(mem_stream(1), frames[0]);
  put_descriptor(mem_stream(1), frames[1]);
  wait_idle();
  if (!ring_error[mem_stream(1)]) error("ring not stopped");
  if (int'(desc_rd_index[mem_stream(1)]) != rd_before)
    error("read index moved after a descriptor error");
  if (err_counts[5] != 1) error($sformatf("%0d descriptor error pulses", err_counts[5]));
  if (accepted_frames.size() != 0) error("frame requested from a failed descriptor");
  error_beats.delete();
  stream_cfg[mem_stream(1)].flush = 1'b1;
  @(posedge clk);
  stream_cfg[mem_stream(1)].flush = 1'b0;
  cycles(4);
  if (ring_error[mem_stream(1)]) error("flush did not restart the ring");
  if (desc_rd_index[mem_stream(1)] != stream_cfg[mem_stream(1)].desc_wr_index)
    error("flush did not move the read index");
  frames[0] = make_mem_frame(0, 0, 16'h0003);
  put_descriptor(mem_stream(1), frames[0]);
  wait_idle();
  check_mem_frame(frames[0]);
  end_test();
endtask

task automatic test_mem_cell_error();
  mem_frame_t frames[2];
  begin_test("mem_cell_read_error");
  frames[0] = make_mem_frame(0, 0, 16'h0011);
  frames[1] = make_mem_frame(0, 0, 16'h0012);
  put_descriptor(mem_stream(0), frames[0]);
  put_descriptor(mem_stream(0), frames[1]);
  error_beats[frames[0].addr[AXI_ADDR_W-1:4]+100] = 1'b1;
  wait_idle();
  error_beats.delete();
  check_mem_frame(frames[0], 1, ERR_CELL_READ, -1);
  check_mem_frame(frames[1]);
  if (err_counts[4] != 1) error($sformatf("%0d cell read error pulses", err_counts[4]));
  end_test();
endtask

task automatic test_mem_frame_errors();
  mem_frame_t frames[3];
  begin_test("mem_code_and_count_errors");
  frames[0] = make_mem_frame(20, 0, 16'h0021);
  frames[1] = make_mem_frame(0, 0, 16'h0022);
  frames[2] = make_mem_frame(0, 3, 16'h0023);
  put_descriptor(mem_stream(0), frames[0], 100);
  put_descriptor(mem_stream(0), frames[1], 1349);
  put_descriptor(mem_stream(0), frames[2], 100);
  wait_idle();
  foreach (ar_log[index]) if (ar_log[index].id != 0) error("cells read for a frame in error");
  frames[0].data.delete();
  frames[1].data.delete();
  frames[2].data.delete();
  check_mem_frame(frames[0], 1, ERR_CODE_INVALID, 0);
  check_mem_frame(frames[1], 1, ERR_CELL_COUNT, 0);
  check_mem_frame(frames[2], 1, ERR_CELL_COUNT, 0);
  end_test();
endtask

task automatic test_mem_rate();
  mem_frame_t frames[2];
  begin_test("mem_one_cell_a_cycle");
  latency_min = 10;
  latency_max = 60;
  frames[0]   = make_mem_frame(1, 0, 16'h0031);
  frames[1]   = make_mem_frame(0, 1, 16'h0032);
  put_descriptor(mem_stream(2), frames[0]);
  put_descriptor(mem_stream(2), frames[1]);
  wait_idle();
  for (int index = 0; index < 2; index++) begin
    longint unsigned first;
    longint unsigned last;
    int position;
    position = 0;
    first = 0;
    last = 0;
    foreach (beats[0][beat]) begin
      if (beats[0][beat].kind == BEAT_HDR) position++;
      if (position == index + 1 && beats[0][beat].kind == BEAT_CELL) begin
        if (first == 0) first = beat_cycles[0][beat];
        last = beat_cycles[0][beat];
      end
    end
    if (last - first != longint'(frames[index].cells - 1)) begin
      error($sformatf(
            "frame %0d took %0d cycles for %0d cells", index, last - first + 1, frames[index].cells
            ));
    end
  end
  check_mem_frame(frames[0]);
  check_mem_frame(frames[1]);
  latency_min = 4;
  latency_max = 40;
  end_test();
endtask

task automatic test_mem_back_to_back();
  localparam int unsigned FRAMES = 5;
  localparam int unsigned TABLE_BEATS = 1 + TABLE_WORDS;
  mem_frame_t frames[FRAMES];
  int slots[FRAMES] = '{0, 2, 4, 6, 0};
  int sets[FRAMES] = '{0, 1, 2, 5, 6};
  int between;
  int frame;
  bit in_frame;
  begin_test("mem_back_to_back_frames");
  // fixed latency, so that each frame's cell reads land while its header
  // and table words stream; from the first cell on, the demapper port must
  // take a beat in every cycle, and only the next frame's header and table
  // words may stand between two frames
  latency_min = 30;
  latency_max = 30;
  stream_cfg[mem_stream(1)].pause = 1'b1;
  for (int index = 0; index < FRAMES; index++) begin
    frames[index] = make_mem_frame(slots[index], sets[index], 16'h0070 + index);
    put_descriptor(mem_stream(1), frames[index]);
  end
  stream_cfg[mem_stream(1)].pause = 1'b0;
  wait_idle();
  frame = 0;
  between = 0;
  in_frame = 1'b0;
  foreach (beats[0][index]) begin
    if (frame > 0 && beat_cycles[0][index] != beat_cycles[0][index-1] + 1) begin
      error($sformatf(
            "%0d idle cycles before beat %0d, after frame %0d started",
            beat_cycles[0][index] - beat_cycles[0][index-1] - 1,
            index,
            frame
            ));
    end
    if (beats[0][index].kind == BEAT_CELL) begin
      if (!in_frame) begin
        if (frame > 0 && between != int'(TABLE_BEATS)) begin
          error($sformatf(
                "%0d beats between frames %0d and %0d, expected %0d",
                between,
                frame,
                frame + 1,
                TABLE_BEATS
                ));
        end
        frame++;
        in_frame = 1'b1;
      end
      if (beats[0][index].last) begin
        in_frame = 1'b0;
        between  = 0;
      end
    end else if (!in_frame) begin
      between++;
    end
  end
  if (frame != FRAMES) error($sformatf("%0d frames seen, expected %0d", frame, FRAMES));
  foreach (frames[index]) check_mem_frame(frames[index]);
  latency_min = 4;
  latency_max = 40;
  end_test();
endtask

// Both lanes at once. The second run refuses header and table beats alone,
// so that table words inside a header run wait while the other lane has
// beats to offer.
task automatic test_both_lanes(bit tables_refused);
  mem_frame_t frames[4];
  logic [31:0] sent[4][$];
  if (tables_refused) begin
    begin_test("both_lanes_with_tables_refused");
    demap_gap_percent = 40;
  end else begin
    begin_test("both_lanes_with_backpressure");
    demap_ready_percent = 70;
    rvalid_percent = 80;
    arready_percent = 70;
    alloc_ready_percent = 60;
    sat_idle_percent = 10;
  end
  frames[0] = make_mem_frame(0, 0, 16'h0041);
  frames[1] = make_mem_frame(1, 4, 16'h0042);
  frames[2] = make_mem_frame(2, 5, 16'h0043);
  frames[3] = make_mem_frame(4, 7, 16'h0044);
  put_descriptor(mem_stream(0), frames[0]);
  put_descriptor(mem_stream(0), frames[1]);
  put_descriptor(mem_stream(0), frames[2]);
  put_descriptor(mem_stream(0), frames[3]);
  sat_frame_cells(0, 0, frame_cells(0, 0), sent[0]);
  sat_frame_cells(sat_stream(1), 4, frame_cells(4, 4), sent[1]);
  sat_frame_cells(0, 6, frame_cells(6, 6), sent[2]);
  sat_frame_cells(sat_stream(1), 0, frame_cells(0, 0), sent[3]);
  wait_idle();
  demap_ready_percent = 100;
  demap_gap_percent = 100;
  rvalid_percent = 100;
  arready_percent = 100;
  alloc_ready_percent = 100;
  sat_idle_percent = 0;
  check_bursts();
  begin
    // requests of the two lanes interleave, so split them per lane
    mgz_alloc_req_t all[$];
    mgz_alloc_req_t mem_requests[$];
    mgz_alloc_req_t sat_requests[$];
    logic [SUBSLOT_W-1:0] all_subslots[$];
    logic [SUBSLOT_W-1:0] mem_subslots[$];
    logic [SUBSLOT_W-1:0] sat_subslots[$];
    all = accepted_frames;
    all_subslots = granted_subslots;
    foreach (all[index]) begin
      if (all[index].frame.lane == LANE_MEM) begin
        mem_requests.push_back(all[index]);
        mem_subslots.push_back(all_subslots[index]);
      end else begin
        sat_requests.push_back(all[index]);
        sat_subslots.push_back(all_subslots[index]);
      end
    end
    accepted_frames  = mem_requests;
    granted_subslots = mem_subslots;
    skip_bank_check  = 1'b1;
    foreach (frames[index]) check_mem_frame(frames[index]);
    accepted_frames  = sat_requests;
    granted_subslots = sat_subslots;
    check_sat_frame(0, 0, sent[0]);
    check_sat_frame(sat_stream(1), 4, sent[1]);
    check_sat_frame(0, 6, sent[2]);
    check_sat_frame(sat_stream(1), 0, sent[3]);
    skip_bank_check = 1'b0;
    if (bank_uses.size() != 8)
      error($sformatf("%0d bank admissions, expected 8", bank_uses.size()));
    bank_uses.delete();
  end
  end_test();
endtask

task automatic test_bank_switch();
  logic [31:0] sent[$];
  begin_test("sat_frame_after_bank_commit");
  // the frame must use the banks active at its admission
  code_active[0]  = 1'b1;
  table_active[0] = 1'b1;
  sat_frame_cells(sat_stream(2), 0, frame_cells(0, 0), sent);
  wait_idle();
  check_sat_frame(sat_stream(2), 0, sent);
  code_active[0]  = 1'b0;
  table_active[0] = 1'b0;
  end_test();
endtask

task automatic test_mem_pause_flush();
  mem_frame_t frames[3];
  int rd_before;
  begin_test("mem_pause_then_flush");
  rd_before = int'(desc_rd_index[mem_stream(3)]);
  stream_cfg[mem_stream(3)].pause = 1'b1;
  frames[0] = make_mem_frame(0, 0, 16'h0061);
  frames[1] = make_mem_frame(0, 0, 16'h0062);
  put_descriptor(mem_stream(3), frames[0]);
  put_descriptor(mem_stream(3), frames[1]);
  cycles(2000);
  if (ar_log.size() != 0 || accepted_frames.size() != 0) error("a paused stream read its ring");
  if (int'(desc_rd_index[mem_stream(3)]) != rd_before) error("read index of a paused stream moved");
  stream_cfg[mem_stream(3)].flush = 1'b1;
  @(posedge clk);
  stream_cfg[mem_stream(3)].flush = 1'b0;
  stream_cfg[mem_stream(3)].pause = 1'b0;
  cycles(2000);
  if (desc_rd_index[mem_stream(3)] != stream_cfg[mem_stream(3)].desc_wr_index)
    error("flush did not discard the pending entries");
  if (ar_log.size() != 0 || accepted_frames.size() != 0) error("flushed descriptors were read");
  frames[2] = make_mem_frame(0, 0, 16'h0063);
  put_descriptor(mem_stream(3), frames[2]);
  wait_idle();
  check_mem_frame(frames[2]);
  end_test();
endtask

task automatic test_core_reset();
  mem_frame_t frames[2];
  mem_frame_t after;
  logic [31:0] sent[$];
  logic [31:0] sent_ok[$];
  begin_test("core_reset_mid_traffic");
  frames[0] = make_mem_frame(1, 0, 16'h0051);
  frames[1] = make_mem_frame(0, 0, 16'h0052);
  put_descriptor(mem_stream(0), frames[0]);
  put_descriptor(mem_stream(0), frames[1]);
  demap_ready_percent = 80;
  sat_frame_cells(sat_stream(2), 0, 600, sent);
  rst_n_raw = 1'b0;
  cycles(3);
  if (m_axi_arvalid || m_axi_rready || demap_valid || alloc_valid)
    error("ports active in core reset");
  if (s_axis_tready) error("satellite port ready in core reset");
  // the register block and the bus models are reset with the core
  configure();
  clear_logs();
  cycles(5);
  rst_n_raw = 1'b1;
  demap_ready_percent = 100;
  after = make_mem_frame(0, 0, 16'h0053);
  put_descriptor(mem_stream(0), after);
  while (!s_axis_tready) @(posedge sat_clk);
  sat_frame_cells(sat_stream(2), 0, frame_cells(0, 0), sent_ok);
  wait_idle();
  if (desc_rd_index[mem_stream(0)] != 1)
    error($sformatf("read index %0d after reset and one frame", desc_rd_index[mem_stream(0)]));
  // the two admissions may come in either order
  skip_bank_check = 1'b1;
  if (accepted_frames.size() != 0 && accepted_frames[0].frame.lane == LANE_SAT) begin
    check_sat_frame(sat_stream(2), 0, sent_ok);
    check_mem_frame(after);
  end else begin
    check_mem_frame(after);
    check_sat_frame(sat_stream(2), 0, sent_ok);
  end
  skip_bank_check = 1'b0;
  if (bank_uses.size() != 2) error($sformatf("%0d bank admissions, expected 2", bank_uses.size()));
  bank_uses.delete();
  end_test();
endtask

task automatic test_rot_pairing();
  mem_frame_t frames[4];
  begin_test("rot_mem_pairing_first_and_last");
  // rotated frames of three sizes and an unrotated one of the same BITS
  frames[0] = make_mem_frame(0, ROTATED_FIRST + 1, 16'h0B01);
  frames[1] = make_mem_frame(0, 1, 16'h0B02);
  frames[2] = make_mem_frame(1, ROTATED_FIRST + 6, 16'h0B03);
  frames[3] = make_mem_frame(2, ROTATED_FIRST + 2, 16'h0B04);
  foreach (frames[index]) begin
    put_descriptor(mem_stream(0), frames[index]);
    mark_ends(frames[index]);
  end
  wait_idle();
  foreach (frames[index]) check_mem_frame(frames[index]);
  end_test();
endtask

task automatic test_rot_backpressure();
  mem_frame_t frames[3];
  begin_test("rot_mem_pairing_with_backpressure");
  // the demapper and memory stall at random, so the last cell of a frame
  // often finds the lane's output queue full
  demap_ready_percent = 55;
  rvalid_percent = 75;
  arready_percent = 70;
  frames[0] = make_mem_frame(0, ROTATED_FIRST + 1, 16'h0C01);
  frames[1] = make_mem_frame(2, ROTATED_FIRST + 6, 16'h0C02);
  frames[2] = make_mem_frame(0, 6, 16'h0C03);
  foreach (frames[index]) begin
    put_descriptor(mem_stream(1), frames[index]);
    mark_ends(frames[index]);
  end
  wait_idle();
  demap_ready_percent = 100;
  rvalid_percent = 100;
  arready_percent = 100;
  foreach (frames[index]) check_mem_frame(frames[index]);
  end_test();
endtask

task automatic test_rot_back_to_back();
  localparam int unsigned FRAMES = 6;
  mem_frame_t frames[FRAMES];
  int sets[FRAMES] = '{1, ROTATED_FIRST + 1, 6, ROTATED_FIRST + 6, ROTATED_FIRST + 1, 1};
  bit rotated[FRAMES];
  int frame;
  int between;
  int cells;
  bit in_frame;
  bit started;
  longint unsigned first_cycle;
  begin_test("rot_mem_back_to_back_timing");
  // a rotated frame's cells leave one cycle late, so exactly one empty cycle
  // sits between its last table word and its first cell; every other beat
  // follows the one before it at once, the next header included
  latency_min = 30;
  latency_max = 30;
  stream_cfg[mem_stream(2)].pause = 1'b1;
  for (int index = 0; index < FRAMES; index++) begin
    frames[index] = make_mem_frame(0, sets[index], 16'h0D00 + index);
    put_descriptor(mem_stream(2), frames[index]);
    mark_ends(frames[index]);
    rotated[index] = (sets[index] >= ROTATED_FIRST);
  end
  stream_cfg[mem_stream(2)].pause = 1'b0;
  wait_idle();
  frame = 0;
  between = 0;
  cells = 0;
  in_frame = 1'b0;
  started = 1'b0;
  first_cycle = 0;
  foreach (beats[0][index]) begin
    int gap;
    int expected_gap;
    gap = (index > 0) ? int'(beat_cycles[0][index] - beat_cycles[0][index-1]) - 1 : 0;
    expected_gap = 0;
    if (beats[0][index].kind == BEAT_CELL && !in_frame && frame < FRAMES && rotated[frame]) begin
      expected_gap = 1;
    end
    if (started && gap != expected_gap) begin
      error($sformatf(
            "%0d idle cycles before beat %0d (kind %0d) of frame %0d, expected %0d",
            gap,
            index,
            beats[0][index].kind,
            frame,
            expected_gap
            ));
    end
    if (beats[0][index].kind == BEAT_CELL) begin
      if (!in_frame) begin
        if (between != int'(1 + TABLE_WORDS)) begin
          error($sformatf(
                "%0d beats before frame %0d, expected %0d", between, frame, 1 + TABLE_WORDS));
        end
        in_frame = 1'b1;
        started = 1'b1;
        cells = 0;
        first_cycle = beat_cycles[0][index];
      end
      cells++;
      if (beats[0][index].last) begin
        if (frame < FRAMES && (cells != frames[frame].cells
            || beat_cycles[0][index] - first_cycle != longint'(cells - 1))) begin
          error($sformatf(
                "frame %0d: %0d cells in %0d cycles, expected %0d",
                frame,
                cells,
                beat_cycles[0][index] - first_cycle + 1,
                frames[frame].cells
                ));
        end
        in_frame = 1'b0;
        between  = 0;
        frame++;
      end
    end else if (!in_frame) begin
      between++;
    end
  end
  if (frame != FRAMES) error($sformatf("%0d frames seen, expected %0d", frame, FRAMES));
  foreach (frames[index]) check_mem_frame(frames[index]);
  latency_min = 4;
  latency_max = 40;
  end_test();
endtask

task automatic test_rot_read_error();
  mem_frame_t frames[3];
  int before_abort;
  begin_test("rot_mem_read_error_then_good_frame");
  // the error ends the rotated frame while a cell is held; the held cell and
  // the saved first Q must not reach the next frames
  frames[0] = make_mem_frame(0, ROTATED_FIRST + 1, 16'h0E01);
  frames[1] = make_mem_frame(0, ROTATED_FIRST + 6, 16'h0E02);
  frames[2] = make_mem_frame(0, 1, 16'h0E03);
  foreach (frames[index]) begin
    put_descriptor(mem_stream(3), frames[index]);
    mark_ends(frames[index]);
  end
  error_beats[frames[0].addr[AXI_ADDR_W-1:4]+100] = 1'b1;
  wait_idle();
  error_beats.delete();
  before_abort = 0;
  foreach (beats[0][index]) begin
    if (beats[0][index].kind == BEAT_ABORT) break;
    if (beats[0][index].kind == BEAT_CELL) before_abort++;
  end
  // cells from the failed beat on are never sent, and the last received
  // one is still held when the abort comes
  if (before_abort >= 400) begin
    error($sformatf("%0d cells before the abort, the error was at cell 400", before_abort));
  end
  check_mem_frame(frames[0], 1, ERR_CELL_READ, -1);
  check_mem_frame(frames[1]);
  check_mem_frame(frames[2]);
  if (err_counts[4] != 1) error($sformatf("%0d cell read error pulses", err_counts[4]));
  end_test();
endtask

task automatic test_rot_count_error();
  mem_frame_t frames[2];
  begin_test("rot_mem_count_error_then_good_frame");
  frames[0] = make_mem_frame(0, ROTATED_FIRST + 1, 16'h0F01);
  frames[1] = make_mem_frame(0, ROTATED_FIRST + 1, 16'h0F02);
  put_descriptor(mem_stream(0), frames[0], 100);
  put_descriptor(mem_stream(0), frames[1]);
  mark_ends(frames[1]);
  wait_idle();
  frames[0].data.delete();
  check_mem_frame(frames[0], 1, ERR_CELL_COUNT, 0);
  check_mem_frame(frames[1]);
  end_test();
endtask

task automatic test_rot_core_reset();
  mem_frame_t frames[2];
  mem_frame_t after;
  begin_test("rot_mem_core_reset_mid_frame");
  frames[0] = make_mem_frame(0, ROTATED_FIRST + 2, 16'h1001);
  frames[1] = make_mem_frame(0, ROTATED_FIRST + 1, 16'h1002);
  put_descriptor(mem_stream(1), frames[0]);
  put_descriptor(mem_stream(1), frames[1]);
  demap_ready_percent = 80;
  while (memory_cells_seen() < 300) @(posedge clk);
  if (!dut.u_mem_out.hold_valid_q) error("no cell held when the reset came");
  rst_n_raw = 1'b0;
  cycles(3);
  if (m_axi_arvalid || m_axi_rready || demap_valid || alloc_valid)
    error("ports active in core reset");
  configure();
  clear_logs();
  cycles(5);
  rst_n_raw = 1'b1;
  demap_ready_percent = 100;
  after = make_mem_frame(0, ROTATED_FIRST + 1, 16'h1003);
  put_descriptor(mem_stream(1), after);
  mark_ends(after);
  wait_idle();
  check_mem_frame(after);
  end_test();
endtask

task automatic test_rot_satellite();
  mem_frame_t frame;
  logic [31:0] dropped[$];
  logic [31:0] sent[$];
  begin_test("rot_sat_frame_passes_unpaired");
  // a satellite frame mapped to a rotated table set is admitted when its BITS
  // passes the admission check and streams its cells unpaired, while a
  // rotated memory frame pairs beside it; with BITS 7 it is dropped
  sat_frame_cells(sat_stream(2), SAT_ROTATED_BITS7_MODCOD, 30, dropped);
  frame = make_mem_frame(0, ROTATED_FIRST + 1, 16'h1101);
  stream_cfg[mem_stream(2)].pause = 1'b1;
  put_descriptor(mem_stream(2), frame);
  mark_ends(frame);
  fork
    sat_frame_cells(sat_stream(2), SAT_ROTATED_MODCOD, N_SHORT / 4, sent);
    begin
      cycles(200);
      stream_cfg[mem_stream(2)].pause = 1'b0;
    end
  join
  wait_idle();
  expect_event(EVT_DROP, sat_stream(2), DROP_UNMAPPED);
  next_index[sat_stream(2)]++;
  check_sat_frame(sat_stream(2), SAT_ROTATED_MODCOD, sent);
  check_mem_frame(frame);
  end_test();
endtask

initial begin
  if (!$value$plusargs("seed=%d", seed)) seed = 1;
  trace = $test$plusargs("trace");
  void'($urandom(seed));
  #1;
  rst_n_raw = 1'b0;
  sat_rst_n_raw = 1'b0;
  configure();
  demap_cell_room = 1'b0;
  demap_gap_room = 1'b0;
  alloc_ready = 1'b0;
  m_axi_arready = 1'b0;
  m_axi_rvalid = 1'b0;
  repeat (4) @(posedge sat_clk);
  rst_n_raw = 1'b1;
  sat_rst_n_raw = 1'b1;
  cycles(20);

  test_sat_single();
  test_sat_streams();
  test_sat_head_drops();
  test_sat_pool_refusal();
  test_sat_early_start();
  test_sat_gap();
  test_sat_gap_drop();
  test_sat_overflow();
  test_sat_lost_starts();
  test_sat_core_clock_stopped();
  test_sat_crossing_counts();
  test_sat_stream_field();
  test_sat_reset();
  test_sat_reset_in_table();
  test_sat_protocol();
  test_bank_switch();
  test_mem_basic();
  // two memory streams are needed for round robin
  if (STREAMS > 2) test_mem_round_robin();
  test_mem_retry();
  test_mem_desc_error();
  test_mem_cell_error();
  test_mem_frame_errors();
  test_mem_rate();
  test_mem_back_to_back();
  test_both_lanes(1'b0);
  test_both_lanes(1'b1);
  test_mem_pause_flush();
  test_core_reset();
  test_rot_pairing();
  test_rot_backpressure();
  test_rot_back_to_back();
  test_rot_read_error();
  test_rot_count_error();
  test_rot_core_reset();
  test_rot_satellite();

  $display("%0d passed, %0d failed", passed, failed);
  if (failed != 0) $fatal(1, "cell input tests failed");
  $finish;
end
