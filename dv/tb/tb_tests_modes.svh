// modulations, frame lengths, interleaver modes and corner cases, included in tb

localparam longint unsigned MODES_FRAME_CYCLES = 200_000;

// a whole case gets a fixed start plus a share a frame, far above what
// the frames of these cases take
function automatic longint unsigned case_cycles();
  return MODES_FRAME_CYCLES + 60_000 * longint'(frames.size());
endfunction

// descriptors of codes loaded while frames flow sit above the cases' own
localparam int unsigned RELOAD_BASE = 12288;
localparam int unsigned RELOAD_REGION = 1024;

// case code slots and table sets of every frame; frames[] holds them
// mod 32, the slot or set they are loaded into
int unsigned case_slot[$];
int unsigned case_set[$];
// per code slot, the case code its active bank holds
int unsigned loaded_code[int unsigned];
int unsigned loaded_tables[int unsigned];
int unsigned reload_slot_index[int unsigned];
int unsigned sat_posted[STREAMS];
bit collecting;
bit offers_done;

task automatic modes_start(input string name, input int unsigned out_records, output bit ok);
  start_case(name, out_records, ok);
  if (!ok) return;
  case_slot.delete();
  case_set.delete();
  loaded_code.delete();
  loaded_tables.delete();
  reload_slot_index.delete();
  foreach (frames[n]) begin
    case_slot.push_back(frames[n].code_slot);
    case_set.push_back(frames[n].table_set);
    frames[n].code_slot = frames[n].code_slot % CODE_SLOTS;
    frames[n].table_set = frames[n].table_set % TABLE_SETS;
    // the register script loads every slot and set below 32
    if (case_slot[n] < CODE_SLOTS) loaded_code[case_slot[n]] = case_slot[n];
    if (case_set[n] < TABLE_SETS) loaded_tables[case_set[n]] = case_set[n];
  end
  foreach (sat_posted[s]) sat_posted[s] = 0;
endtask

// shadow-bank loads

task automatic shadow_of(input int unsigned active_reg, input int unsigned index,
                         output int unsigned bank);
  logic [31:0] active;
  logic [ 1:0] resp;
  u_axil.reg_read(active_reg, active, resp);
  tb_check_eq(64'(resp), 64'(RESP_OKAY), "active bank read");
  bank = active[index] ? 0 : 1;
endtask

// a bank may be written once no frame uses it
task automatic wait_bank_free(input int unsigned inflight_reg, output bit ok);
  logic [31:0] count;
  logic [ 1:0] resp;
  u_axil.reg_poll(inflight_reg, 0, 32'h3F, 8000, ok);
  if (!ok) begin
    u_axil.reg_read(inflight_reg, count, resp);
    tb_error($sformatf(
             "in-flight count at 0x%05h stays at %0d (response %0d)", inflight_reg, count, resp));
    report_state();
  end
endtask

// the code of case slot `code` into the shadow bank of slot code mod 32,
// then a commit
task automatic load_code(input int unsigned code, output bit ok);
  logic [31:0] words[$];
  int unsigned slot = code % CODE_SLOTS;
  int unsigned bank;
  int unsigned base;
  int unsigned count;
  u_score.read_words($sformatf("%s/code_%0d.txt", case_dir, code), words, ok);
  if (!ok) return;
  count = words.size() - 8;
  if (words.size() <= 8 || count > RELOAD_REGION || 32'(words[1][30:16]) != count) begin
    tb_error($sformatf(
             "code file of slot %0d: %0d words do not hold its descriptors", code, words.size()));
    ok = 1'b0;
    return;
  end
  if (!reload_slot_index.exists(slot)) begin
    if (reload_slot_index.num() >= 2) begin
      tb_error("only two code slots can be reloaded in one test");
      ok = 1'b0;
      return;
    end
    reload_slot_index[slot] = reload_slot_index.num();
  end
  shadow_of(REG_CODE_ACTIVE, slot, bank);
  wait_bank_free(code_inflight_reg(slot, bank), ok);
  if (!ok) return;
  base = RELOAD_BASE + RELOAD_REGION * (2 * reload_slot_index[slot] + bank);
  for (int unsigned e = 0; e < count; e++) u_axil.reg_write(desc_reg(base + e), words[8+e]);
  words[1][13:0] = 14'(base);
  for (int unsigned w = 0; w < 8; w++) u_axil.reg_write(header_reg(slot, bank, w), words[w]);
  u_axil.reg_write(REG_CODE_COMMIT, slot);
  loaded_code[slot] = code;
endtask

task automatic load_tables(input int unsigned set_number, output bit ok);
  logic [31:0] words[$];
  int unsigned set = set_number % TABLE_SETS;
  int unsigned bank;
  u_score.read_words($sformatf("%s/tables_%0d.txt", case_dir, set_number), words, ok);
  if (!ok) return;
  if (words.size() != 64) begin
    tb_error($sformatf("table file of set %0d holds %0d words", set_number, words.size()));
    ok = 1'b0;
    return;
  end
  shadow_of(REG_TABLE_ACTIVE, set, bank);
  wait_bank_free(table_inflight_reg(set, bank), ok);
  if (!ok) return;
  for (int unsigned w = 0; w < 64; w++) u_axil.reg_write(table_reg(set, bank, w), words[w]);
  u_axil.reg_write(REG_TABLE_COMMIT, set);
  loaded_tables[set] = set_number;
endtask

function automatic bit code_differs(int unsigned frame);
  int unsigned slot = frames[frame].code_slot;
  return !loaded_code.exists(slot) || loaded_code[slot] != case_slot[frame];
endfunction

function automatic bit tables_differ(int unsigned frame);
  int unsigned set = frames[frame].table_set;
  return !loaded_tables.exists(set) || loaded_tables[set] != case_set[frame];
endfunction

function automatic bit needs_load(int unsigned frame);
  return code_differs(frame) || tables_differ(frame);
endfunction

task automatic load_for(input int unsigned frame, output bit ok);
  ok = 1'b1;
  if (code_differs(frame)) load_code(case_slot[frame], ok);
  if (ok && tables_differ(frame)) load_tables(case_set[frame], ok);
endtask

// admission

// every frame posted on the stream has been admitted, so a commit can no
// longer reach it
task automatic wait_admitted(input int unsigned stream, output bit ok);
  if (frames_lane_of(stream) == 0) begin
    u_axil.reg_poll(stream_reg(stream, SC_DESC_RD), desc_wr[stream], 32'hFFFF, 20000, ok);
  end else begin
    u_axil.reg_poll(stream_reg(stream, SC_FRAMES_IN), sat_posted[stream], '1, 20000, ok);
  end
  if (!ok) tb_error($sformatf("stream %0d: posted frames never all admitted", stream));
endtask

function automatic int unsigned frames_lane_of(int unsigned stream);
  foreach (frames[n]) if (frames[n].stream == stream) return frames[n].lane;
  return 0;
endfunction

// a satellite frame goes out only when the stream's frames before it
// have left, so it always finds the slot that the memory lane leaves free
task automatic post_sat_paced(input int unsigned frame, output bit ok);
  int unsigned stream = frames[frame].stream;
  post_sat_frame(frame, 0, 40, ok);
  if (!ok) return;
  sat_posted[stream]++;
  wait (records_seen[stream] >= sat_posted[stream] || !collecting);
endtask

task automatic post_any(input int unsigned frame, output bit ok);
  if (frames[frame].lane == 0) post_memory_frame(frame, ok);
  else post_sat_paced(frame, ok);
endtask

// collecting

// the only reader of the output rings while frames are offered; it ends
// once the offers are done and every expected record is in
task automatic collector(input longint unsigned max_cycles, output bit ok);
  longint unsigned start = core_cycles;
  ok = 1'b0;
  while (collecting && core_cycles - start < max_cycles) begin
    for (int unsigned s = 0; s < STREAMS; s++) if (out_size[s] != 0) drain_stream(s, 1'b1);
    if (offers_done && u_score.outstanding_total() == 0) begin
      ok = 1'b1;
      break;
    end
    repeat (100) @(posedge clk);
  end
  collecting = 1'b0;
  for (int unsigned s = 0; s < STREAMS && !ok; s++) begin
    if (u_score.outstanding(s) != 0) begin
      tb_error(
          $sformatf(
          "stream %0d: %0d records missing after %0d cycles", s, u_score.outstanding(s), max_cycles
          ));
    end
  end
  if (!ok) report_state();
endtask

// what the registers say when records are missing
task automatic report_state();
  logic [31:0] data [4];
  logic [ 1:0] resp;
  u_axil.reg_read(REG_STATUS, data[0], resp);
  u_axil.reg_read(REG_ERR_CAUSE, data[1], resp);
  tb_info($sformatf("STATUS 0x%08h ERR_CAUSE 0x%08h (response %0d)", data[0], data[1], resp));
  for (int unsigned s = 0; s < STREAMS; s++) begin
    if (frames_of(s) == 0) continue;
    u_axil.reg_read(stream_reg(s, SC_FRAMES_IN), data[0], resp);
    u_axil.reg_read(stream_reg(s, SC_FRAMES_OUT), data[1], resp);
    u_axil.reg_read(stream_reg(s, SC_DESC_RD), data[2], resp);
    u_axil.reg_read(stream_reg(s, SC_STATUS), data[3], resp);
    tb_info($sformatf(
            "stream %0d: FRAMES_IN %0d FRAMES_OUT %0d DESC_RD %0d STATUS 0x%0h",
            s,
            data[0],
            data[1],
            data[2],
            data[3]
            ));
  end
endtask

task automatic check_no_drops(input int unsigned stream);
  for (int unsigned cause = 0; cause < DROP_CAUSES; cause++) begin
    u_axil.reg_check(stream_reg(stream, SC_DROPS + 4 * cause), 0);
  end
endtask

// counters, interrupts and an idle engine once every record is in
task automatic close_case(input bit interrupts);
  bit ok;
  for (int unsigned s = 0; s < STREAMS; s++) begin
    if (frames_of(s) == 0) continue;
    check_stream_counts(s, frames_of(s), frames_of(s));
    check_no_drops(s);
    if (interrupts) check_stream_interrupt(s);
  end
  u_axil.reg_check(REG_REFUSED_WRITES, 0);
  tb_check(u_sat.cells_lost == 0, "satellite cells presented while tready was low");
  wait_idle(200, ok);
  if (!ok) tb_info("engine not idle at the end");
endtask

// both lanes at once in list order, loading staged codes and tables
// before the first frame that needs them
task automatic offer_lane_loading(input int unsigned lane, output bit ok);
  ok = 1'b1;
  foreach (frames[n]) begin
    if (frames[n].lane != lane) continue;
    if (needs_load(n)) begin
      wait_admitted(frames[n].stream, ok);
      if (ok) load_for(n, ok);
    end
    if (ok) post_any(n, ok);
    if (!ok) return;
  end
endtask

// every frame of a case, the memory lane back to back and the satellite
// lane paced; each record is compared whole against the model
task automatic test_modes_case(input string name);
  bit ok;
  bit ok_memory;
  bit ok_sat;
  modes_start(name, 8, ok);
  if (!ok) return;
  expect_all();
  collecting  = 1'b1;
  offers_done = 1'b0;
  fork
    collector(case_cycles(), ok);
    begin
      fork
        offer_lane_loading(0, ok_memory);
        offer_lane_loading(1, ok_sat);
      join
      offers_done = 1'b1;
      // a failed offer ends the collection, since its records never come
      if (!ok_memory || !ok_sat) collecting = 1'b0;
    end
  join
  if (!ok_memory || !ok_sat || !ok) return;
  close_case(1'b1);
endtask

// every frame in list order over one thread, each staged load waiting for
// the frames before it to be admitted on both lanes, so a code slot is
// rewritten while the frames that used its other bank still decode
task automatic test_modes_pairs();
  bit ok;
  bit ok_post;
  int unsigned streams_used[int unsigned];
  int unsigned loads = 0;
  modes_start("top_modes_pairs", 8, ok);
  if (!ok) return;
  tb_check(frames.size() > CODE_SLOTS, "case has more (code, modulation) pairs than code slots");
  expect_all();
  foreach (frames[n]) streams_used[frames[n].stream] = 1;
  collecting = 1'b1;
  offers_done = 1'b0;
  ok_post = 1'b1;
  fork
    collector(case_cycles(), ok);
    begin
      foreach (frames[n]) begin
        if (needs_load(n)) begin
          foreach (streams_used[s]) begin
            wait_admitted(s, ok_post);
            if (!ok_post) break;
          end
          if (ok_post) load_for(n, ok_post);
          loads++;
        end
        if (ok_post) post_any(n, ok_post);
        if (!ok_post) break;
      end
      offers_done = 1'b1;
      if (!ok_post) collecting = 1'b0;
    end
  join
  if (!ok_post || !ok) return;
  tb_check(loads != 0, "no code slot or table set was rewritten while frames flowed");
  u_axil.reg_check(REG_REFUSED_WRITES, 0);
  close_case(1'b0);
endtask

// short frames of a stalled stream fill its normal-slot quota and no
// more, packed four to a slot, while normal satellite frames of the other
// stream pass
task automatic test_modes_subslots();
  bit ok;
  int unsigned short_frames = 0;
  int unsigned held;
  logic [31:0] seen;
  logic [1:0] resp;
  // QUOTA is 3 bits; 7 acts as SLOTS - 1
  int unsigned quota = SLOTS - 1 > 2 ? 2 : SLOTS - 1;
  modes_start("top_modes_subslots", 16, ok);
  if (!ok) return;
  u_axil.reg_write(stream_reg(0, SC_QUOTA), SLOTS - 1 > 2 ? 2 : 7);
  u_axil.reg_write(stream_reg(0, SC_DESC_SIZE), 16);
  desc_size[0] = 16;
  u_axil.reg_write(stream_reg(0, SC_OUT_SIZE), 0);
  out_size[0] = 0;
  expect_all();
  foreach (frames[n]) begin
    if (frames[n].stream != 0) continue;
    post_memory_frame(n, ok);
    if (!ok) return;
    short_frames++;
  end
  // the memory lane picks a stream only while it holds fewer normal slots
  // than its quota, before it knows the frame's size, so the last slot
  // takes one short frame
  held = 4 * (quota - 1) + 1;
  if (short_frames <= held) begin
    tb_error("case top_modes_subslots needs more short frames than the quota holds");
    return;
  end
  u_axil.reg_poll(stream_reg(0, SC_FRAMES_IN), held, '1, 4000, ok);
  tb_check(ok, $sformatf("stream 0 did not admit %0d short frames", held));

  // the other stream's normal frames pass one after another
  foreach (frames[n]) begin
    longint unsigned start = core_cycles;
    if (frames[n].stream != 1) continue;
    post_sat_frame(n, 0, 40, ok);
    if (!ok) return;
    sat_posted[1]++;
    while (records_seen[1] < sat_posted[1] && core_cycles - start < MODES_FRAME_CYCLES) begin
      repeat (200) @(posedge clk);
      drain_stream(1, 1'b1);
    end
  end
  tb_check_eq(64'(records_seen[1]), 64'(frames_of(1)), "stream 1 records with stream 0 stalled");
  u_axil.reg_check(stream_reg(0, SC_FRAMES_IN), held);
  u_axil.reg_read(stream_reg(0, SC_DESC_RD), seen, resp);
  tb_check_eq(64'(resp), 64'(RESP_OKAY), "DESC_RD read response");
  tb_check_eq(64'(seen[15:0]), 64'(held), "stream 0 DESC_RD at its quota");
  u_axil.reg_check(stream_reg(0, SC_OUT_WR), 0);

  // the held short frames fill one normal slot before they take another
  begin
    int unsigned per_slot[int unsigned];
    int found;
    int unsigned number = 0;
    foreach (frames[n]) begin
      if (frames[n].stream != 0 || number == held) continue;
      number++;
      find_subslot(n, found);
      if (found >= 0) begin
        if (!per_slot.exists(found / 4)) per_slot[found/4] = 0;
        per_slot[found/4]++;
      end
    end
    tb_check_eq(64'(per_slot.num()), 64'(quota), "normal slots holding stream 0's short frames");
    foreach (per_slot[slot]) begin
      tb_check(per_slot[slot] == 4 || per_slot[slot] == held % 4, $sformatf(
               "normal slot %0d holds %0d short frames", slot, per_slot[slot]));
    end
  end

  // a ring of 16 records lets the stalled stream go on
  u_axil.reg_write(stream_reg(0, SC_OUT_SIZE), 16);
  out_size[0] = 16;
  collect_all(case_cycles(), ok);
  if (!ok) return;
  close_case(1'b1);
endtask

// budget cuts

int unsigned stream_cap[STREAMS];
int unsigned stream_budget[STREAMS];

function automatic int frame_of(int unsigned stream, int unsigned index);
  foreach (frames[n]) if (frames[n].stream == stream && frames[n].index == index) return n;
  return -1;
endfunction

// a record stopped by the budget must be allowed to stop there, and is
// then compared with the model replayed at its iteration count
task automatic drain_with_cuts(input int unsigned stream, input bit cut_wanted);
  logic [31:0] wr;
  logic [ 1:0] resp;
  u_axil.reg_read(stream_reg(stream, SC_OUT_WR), wr, resp);
  if (resp !== RESP_OKAY) begin
    tb_error($sformatf("stream %0d OUT_WR read failed", stream));
    return;
  end
  while (out_rd[stream] != 32'(wr[15:0])) begin
    logic [AXI_ADDR_W-1:0] base = out_ring_base(
        stream
    ) + AXI_ADDR_W'(RECORD_BYTES) * out_rd[stream];
    logic [31:0] status0 = u_mem.read_word(base);
    logic [31:0] status1 = u_mem.read_word(base + 4);
    int frame = frame_of(stream, 32'(status0[15:0]));
    int unsigned iterations = 32'(status1[7:0]);
    if (status1[9:8] == 2'd2 && frame >= 0) begin
      logic [31:0] words[$];
      bit ok;
      tb_check(iterations >= stream_budget[stream] && iterations < stream_cap[stream], $sformatf(
               "stream %0d index %0d cut after %0d iterations, budget %0d cap %0d",
               stream,
               status0[15:0],
               iterations,
               stream_budget[stream],
               stream_cap[stream]
               ));
      tb_check(cut_wanted, $sformatf(
               "stream %0d index %0d cut while a slot was free", stream, status0[15:0]));
      // the pool stayed full from the first iteration on, so the cut
      // comes at the budget exactly
      tb_check_eq(64'(iterations), 64'(stream_budget[stream]), $sformatf(
                  "stream %0d index %0d iterations when cut", stream, status0[15:0]));
      u_score.read_words($sformatf("%s/expect_%0d_at_%0d.txt", case_dir, frame, iterations), words,
                         ok);
      if (ok) u_score.expected[u_score.key(stream, 32'(status0[15:0]))] = words;
    end
    take_record(stream, out_rd[stream]);
    out_rd[stream] = (out_rd[stream] + 1) % out_size[stream];
    u_axil.reg_write(stream_reg(stream, SC_OUT_RD), out_rd[stream]);
  end
endtask

task automatic collect_cuts(input bit cut_wanted[STREAMS], input longint unsigned max_cycles,
                            output bit ok);
  longint unsigned start = core_cycles;
  ok = 1'b0;
  while (core_cycles - start < max_cycles) begin
    for (int unsigned s = 0; s < STREAMS; s++) begin
      if (out_size[s] != 0) drain_with_cuts(s, cut_wanted[s]);
    end
    if (u_score.outstanding_total() == 0) begin
      ok = 1'b1;
      break;
    end
    repeat (200) @(posedge clk);
  end
  if (!ok)
    tb_error($sformatf(
             "%0d records missing after %0d cycles", u_score.outstanding_total(), max_cycles));
endtask

task automatic post_and_expect(input int unsigned frame, output bit ok);
  u_score.expect_record(frames[frame].stream, frames[frame].index);
  post_memory_frame(frame, ok);
endtask

task automatic stall_ring(input int unsigned stream, input bit stalled);
  u_axil.reg_write(stream_reg(stream, SC_OUT_SIZE), stalled ? 0 : 8);
  out_size[stream] = stalled ? 0 : 8;
endtask

// one phase of the budget test: the frames in `fill` take every whole
// slot behind stalled rings, then the frames in `hard` decode in the slot
// that is left and are cut at their streams' budgets
task automatic budget_phase(input int unsigned fill[$], input int unsigned hard[$], output bit ok);
  bit stalled[int unsigned];
  bit cut_wanted[STREAMS];
  int unsigned held = 0;
  ok = 1'b1;
  foreach (cut_wanted[s]) cut_wanted[s] = 1'b0;
  foreach (fill[n]) stalled[frames[fill[n]].stream] = 1'b1;
  foreach (stalled[s]) stall_ring(s, 1'b1);
  foreach (fill[n]) begin
    post_and_expect(fill[n], ok);
    if (!ok) return;
  end
  foreach (stalled[s]) begin
    u_axil.reg_poll(stream_reg(s, SC_FRAMES_IN), records_seen[s] + frames_in_list(fill, s), '1,
                    4000, ok);
    if (!ok) begin
      tb_error($sformatf("stream %0d did not admit its frames that fill the pool", s));
      return;
    end
  end
  foreach (hard[n]) begin
    cut_wanted[frames[hard[n]].stream] = 1'b1;
    post_and_expect(hard[n], ok);
    if (!ok) return;
  end

  // the hard frames come out while the pool is still full
  for (int unsigned tries = 0; tries < 400; tries++) begin
    held = 0;
    foreach (hard[n]) begin
      if (out_size[frames[hard[n]].stream] != 0) drain_with_cuts(frames[hard[n]].stream, 1'b1);
    end
    foreach (hard[n]) if (u_score.outstanding(frames[hard[n]].stream) == 0) held++;
    if (held == hard.size()) break;
    repeat (500) @(posedge clk);
  end
  tb_check(held == hard.size(), "records of the hard frames did not arrive with the pool full");
  foreach (stalled[s]) u_axil.reg_check(stream_reg(s, SC_OUT_WR), records_seen[s], 32'hFFFF);
  foreach (stalled[s]) stall_ring(s, 1'b0);
  collect_cuts(cut_wanted, MODES_FRAME_CYCLES * 8, ok);
endtask

function automatic int unsigned frames_in_list(int unsigned list[$], int unsigned stream);
  int unsigned count = 0;
  foreach (list[n]) if (frames[list[n]].stream == stream) count++;
  return count;
endfunction

// hard frames alone run to their caps; with the pool full they are cut
// at their budgets, each stream with its own cap and budget
task automatic test_modes_budget();
  bit ok;
  bit none[STREAMS];
  int unsigned fill[$];
  int unsigned hard[$];
  logic [31:0] word;
  logic [1:0] resp;
  longint unsigned iterations[STREAMS];
  int unsigned nonconverged[STREAMS];
  modes_start(STREAMS > 2 ? "top_modes_budget_large" : "top_modes_budget_small", 8, ok);
  if (!ok) return;
  foreach (none[s]) none[s] = 1'b0;
  for (int unsigned s = 0; s < STREAMS; s++) begin
    u_axil.reg_read(stream_reg(s, SC_ITER), word, resp);
    tb_check_eq(64'(resp), 64'(RESP_OKAY), "ITER read response");
    stream_cap[s] = 32'(word[7:0]);
    stream_budget[s] = 32'(word[15:8]);
  end

  // phase 1: two hard frames share one normal slot, every other slot free
  post_and_expect(0, ok);
  post_and_expect(1, ok);
  collect_cuts(none, MODES_FRAME_CYCLES * 2, ok);
  if (!ok) return;

  if (STREAMS > 2) begin
    // phase 2: streams 1 to 5 hold five slots, the hard frames of streams 0
    // and 6 and an easy short frame of stream 7 share the sixth
    fill = '{2, 3, 4, 5, 6};
    hard = '{7, 8, 9};
    budget_phase(fill, hard, ok);
  end else begin
    // phase 2: stream 1 holds two slots, stream 0's hard and easy short
    // frames share the third; phase 3 the other way round
    fill = '{2, 3};
    hard = '{4, 5};
    budget_phase(fill, hard, ok);
    if (!ok) return;
    fill = '{6, 7};
    hard = '{8, 9};
    budget_phase(fill, hard, ok);
  end
  if (!ok) return;

  // statistics agree with the records compared
  foreach (iterations[s]) begin
    iterations[s]   = 0;
    nonconverged[s] = 0;
  end
  foreach (frames[n]) begin
    logic [31:0] status1 = u_score.expected[u_score.key(frames[n].stream, frames[n].index)][1];
    iterations[frames[n].stream] += 64'(record_iterations(status1));
    if (record_nonconverged(status1)) nonconverged[frames[n].stream]++;
  end
  for (int unsigned s = 0; s < STREAMS; s++) begin
    if (frames_of(s) == 0) continue;
    u_axil.reg_check(stream_reg(s, SC_ITERATIONS), 32'(iterations[s]));
    u_axil.reg_check(stream_reg(s, SC_NONCONVERGED), nonconverged[s]);
  end
  close_case(1'b0);
endtask

// pool readback

task automatic readback(input int unsigned subslot, input int unsigned group,
                        input int unsigned word, input bit hard, output logic [31:0] data);
  logic [1:0] resp;
  u_axil.reg_write(REG_RB_SELECT, (32'(hard) << 24) | (subslot << 15) | (group << 7) | word);
  u_axil.reg_read(REG_RB_DATA, data, resp);
  tb_check_eq(64'(resp), 64'(RESP_OKAY), "RB_DATA read response");
endtask

// the subslot whose first channel LLRs are the frame's own
task automatic find_subslot(input int unsigned frame, output int found);
  logic [31:0] llr[$];
  logic [31:0] data;
  bit ok;
  bit short_frame = u_score.expected[u_score.key(frames[frame].stream, frames[frame].index)][0][19];
  found = -1;
  u_score.read_words($sformatf("%s/llr_%0d.txt", case_dir, frame), llr, ok);
  if (!ok) return;
  for (int unsigned subslot = 0; subslot < 4 * SLOTS; subslot++) begin
    bit match = 1'b1;
    if (!short_frame && subslot % 4 != 0) continue;
    for (int unsigned w = 0; w < 4 && match; w++) begin
      readback(subslot, 0, w, 1'b0, data);
      for (int unsigned n = 0; n < 5; n++) begin
        if (data[6*n+:6] !== llr[5*w+n][5:0]) match = 1'b0;
      end
    end
    if (match) begin
      if (found >= 0)
        tb_error($sformatf("frame %0d: LLRs found in subslots %0d and %0d", frame, found, subslot));
      found = subslot;
    end
  end
  if (found < 0) tb_error($sformatf("frame %0d: no subslot holds its LLRs", frame));
endtask

int unsigned hard_dumped;

// the hard decisions of a held frame, dumped for the parity checker
task automatic dump_hard(input int fd, input int unsigned frame);
  int found;
  logic [31:0] data;
  int unsigned groups;
  find_subslot(frame, found);
  if (found < 0) return;
  groups = u_score.expected[u_score.key(frames[frame].stream, frames[frame].index)][0][19] ? 45 :
      180;
  $fdisplay(fd, "# frame %0d %0d %0d %0d", frames[frame].stream, frames[frame].index,
            frames[frame].code_slot, groups);
  for (int unsigned g = 0; g < groups; g++) begin
    for (int unsigned w = 0; w < 12; w++) begin
      readback(32'(found), g, w, 1'b1, data);
      $fdisplay(fd, "%08h", data);
    end
  end
  hard_dumped++;
endtask

// stream 0's frames wait behind a ring of size 0; a frame of stream 1
// posted after them comes out only once they are decoded
task automatic parity_round(input int fd, input int unsigned held[$], input int unsigned marker,
                            output bit ok);
  stall_ring(0, 1'b1);
  foreach (held[n]) begin
    post_and_expect(held[n], ok);
    if (!ok) return;
  end
  u_axil.reg_poll(stream_reg(0, SC_FRAMES_IN), records_seen[0] + held.size(), '1, 4000, ok);
  if (!ok) begin
    tb_error("stream 0 did not admit its held frames");
    return;
  end
  post_and_expect(marker, ok);
  if (!ok) return;
  wait_out_wr(1, (records_seen[1] + 1) % out_size[1], ok);
  if (!ok) return;
  drain_stream(1, 1'b1);
  foreach (held[n]) dump_hard(fd, held[n]);
  stall_ring(0, 1'b0);
  collect_all(MODES_FRAME_CYCLES * held.size(), ok);
endtask

// every frame reported as converged satisfies all parity checks, checked
// by a galois script on the hard decisions read back from its slot
task automatic test_modes_parity();
  bit ok;
  int fd;
  int rc;
  int unsigned held[$];
  string hard_file;
  string records_file;
  string result_file;
  string line;
  int unsigned checked = 0;
  int unsigned failed = 0;
  int unsigned lines = 0;
  modes_start("top_modes_parity", 8, ok);
  if (!ok) return;
  hard_file = $sformatf("%s/hard_%s.txt", dump_dir, test_name);
  records_file = $sformatf("%s/records_%s.txt", dump_dir, test_name);
  result_file = $sformatf("%s/parity_%s.txt", dump_dir, test_name);
  fd = $fopen(hard_file, "w");
  if (fd == 0) begin
    tb_error($sformatf("cannot write %s", hard_file));
    return;
  end
  $fdisplay(fd, "# hard decisions read back by the top-level testbench");
  hard_dumped = 0;

  // normal frames, then short ones with one that stops at its cap
  held = '{0, 1};
  parity_round(fd, held, 2, ok);
  if (ok) begin
    held = '{3, 4, 5, 6, 7};
    parity_round(fd, held, 8, ok);
  end
  $fclose(fd);
  if (!ok) return;
  tb_check_eq(64'(hard_dumped), 64'(frames.size() - 2), "frames read back");
  close_case(1'b0);

  u_score.close_dump();
  rc = $system(
      $sformatf(
          "python3 dv/tb/parity_check.py %s/regs.txt %s %s > %s 2>&1",
          case_dir,
          hard_file,
          records_file,
          result_file
      )
  );
  fd = $fopen(result_file, "r");
  if (fd == 0) begin
    tb_error($sformatf("parity checker left no %s", result_file));
    return;
  end
  while (!$feof(
      fd
  )) begin
    line = "";
    void'($fgets(line, fd));
    if (line.len() < 2) continue;
    lines++;
    if (line.substr(0, 3) == "FAIL" || line.substr(0, 4) == "Trace") tb_error(line);
    void'($sscanf(line, "parity: %d checked, %d failed", checked, failed));
  end
  $fclose(fd);
  tb_info($sformatf("parity checker: %0d frames checked, %0d failed", checked, failed));
  tb_check(rc == 0, $sformatf("parity checker exit %0d, see %s", rc, result_file));
  tb_check(checked != 0, "parity checker checked no frame");
  tb_check(failed == 0, "a converged frame fails a parity check");
endtask

task automatic run_modes_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "modes_psk": test_modes_case("top_modes_psk");
    "modes_qam": test_modes_case("top_modes_qam");
    "modes_s2_tiles": test_modes_case("s2_tiles");
    "modes_subslots": test_modes_subslots();
    "modes_alternate": test_modes_case("top_modes_alternate");
    "modes_alternate_t2": test_modes_case("top_modes_alternate_t2");
    "modes_budget": test_modes_budget();
    "modes_llr_edges": test_modes_case("top_modes_llr");
    "modes_bch_edges": test_modes_case("top_modes_bch");
    "modes_pairs": test_modes_pairs();
    "modes_parity": test_modes_parity();
    default: found = 1'b0;
  endcase
endtask
