// pause, flush, bypass, readback, interrupts, statistics and random mixes, included in tb

localparam int unsigned RB_LLR_WORDS = 72;
localparam int unsigned RB_HD_WORDS = 12;
localparam int unsigned GROUP_LANES = 360;
localparam int unsigned SHORT_GROUPS = 45;
localparam int unsigned NORMAL_GROUPS = 180;

typedef logic [7:0] llr_queue_t[$];
typedef logic [31:0] hard_queue_t[$];

// groups of the normal frame read back whole
int unsigned normal_groups_read[$] = '{0, 1, 2, 89, 90, 135, 177, 178, 179};
bit check_ok;
bit periph_offering;
llr_queue_t readback_llrs[4];
hard_queue_t readback_hard[4];

function automatic logic [31:0] expected_word(int unsigned stream, int unsigned index,
                                              int unsigned word);
  int unsigned key = u_score.key(stream, index);
  if (!u_score.expected.exists(key) || u_score.expected[key].size() <= word) return 'x;
  return u_score.expected[key][word];
endfunction

// the n-th frame of a stream, or an error when the case has too few
task automatic pick_frames(input int unsigned stream, input int unsigned count,
                           output int picked[$], output bit ok);
  picked.delete();
  ok = 1'b1;
  for (int unsigned n = 0; n < count; n++) begin
    int frame = frame_number(stream, n);
    if (frame < 0) begin
      tb_error($sformatf("case %s needs %0d frames on stream %0d", case_dir, count, stream));
      ok = 1'b0;
      return;
    end
    picked.push_back(frame);
  end
endtask

task automatic read_reg(input logic [31:0] addr, output logic [31:0] data);
  logic [1:0] resp;
  u_axil.reg_read(addr, data, resp);
  if (resp !== RESP_OKAY) tb_error($sformatf("read 0x%05h: response %0d", addr, resp));
endtask

task automatic set_stream_ctrl(input int unsigned stream, input logic [31:0] value);
  u_axil.reg_write(stream_reg(stream, SC_CTRL), value);
endtask

task automatic wait_stream_idle(input int unsigned stream, input int unsigned max_reads,
                                output bit ok);
  u_axil.reg_poll(stream_reg(stream, SC_STATUS), 32'h1, 32'h1, max_reads, ok);
  if (!ok) tb_error($sformatf("stream %0d STATUS.IDLE never read 1", stream));
endtask

// drain every ring while the lanes are still offering frames
task automatic collect_while(input longint unsigned max_cycles, output bit ok);
  longint unsigned start = core_cycles;
  ok = 1'b0;
  while (core_cycles - start < max_cycles) begin
    for (int unsigned s = 0; s < STREAMS; s++) begin
      if (out_size[s] != 0) drain_stream(s, 1'b1);
    end
    if (port_times_watched) note_slot_drops();
    if (!periph_offering && u_score.outstanding_total() == 0) begin
      ok = 1'b1;
      break;
    end
    repeat (200) @(posedge clk);
  end
  if (!ok) begin
    for (int unsigned s = 0; s < STREAMS; s++) begin
      if (u_score.outstanding(s) != 0) begin
        tb_error($sformatf(
                 "stream %0d: %0d records missing after %0d cycles",
                 s,
                 u_score.outstanding(
                     s
                 ),
                 max_cycles
                 ));
      end
    end
  end
endtask

// counters of a stream, printed when a test gives up waiting
task automatic report_stream(input int unsigned stream);
  logic [31:0] value[6];
  logic [31:0] drops[DROP_CAUSES];
  int unsigned offsets[6] = '{
      SC_FRAMES_IN,
      SC_FRAMES_OUT,
      SC_NEXT_INDEX,
      SC_STATUS,
      SC_OUT_WR,
      SC_DESC_RD
  };
  foreach (offsets[n]) read_reg(stream_reg(stream, offsets[n]), value[n]);
  foreach (drops[c]) read_reg(stream_reg(stream, SC_DROPS + 4 * c), drops[c]);
  tb_info($sformatf(
          "stream %0d: FRAMES_IN %0d FRAMES_OUT %0d NEXT_INDEX %0d STATUS %0h OUT_WR %0d DESC_RD %0d drops %p",
          stream,
          value[0],
          value[1],
          value[2],
          value[3],
          value[4],
          value[5],
          drops
          ));
endtask

task automatic collect_or_report(input longint unsigned max_cycles, output bit ok);
  collect_all(max_cycles, ok);
  if (!ok) for (int unsigned s = 0; s < STREAMS; s++) report_stream(s);
endtask

task automatic check_drops(input int unsigned stream, input int unsigned expected[DROP_CAUSES]);
  for (int unsigned cause = 0; cause < DROP_CAUSES; cause++) begin
    u_axil.reg_check(stream_reg(stream, SC_DROPS + 4 * cause), expected[cause]);
  end
endtask

// pause

// a paused memory stream finishes what it admitted and leaves the rest in
// its ring; a paused satellite stream drops new frames; both report idle
task automatic test_pause_flush();
  bit ok;
  int memory[$];
  int sat[$];
  logic [31:0] data;
  int unsigned admitted;
  int unsigned records_before;
  int unsigned drops[DROP_CAUSES];
  start_case("top_periph_flush", 8, ok);
  if (!ok) return;
  pick_frames(0, 8, memory, ok);
  if (!ok) return;
  pick_frames(1, 3, sat, ok);
  if (!ok) return;

  // three easy frames, then pause once the first is admitted
  for (int unsigned n = 0; n < 3; n++) begin
    u_score.expect_record(0, frames[memory[n]].index);
    post_memory_frame(memory[n], ok);
    if (!ok) return;
  end
  u_axil.reg_poll(stream_reg(0, SC_FRAMES_IN), 1, '1, 4000, ok);
  set_stream_ctrl(0, SCTRL_ENABLE | SCTRL_PAUSE);
  read_reg(stream_reg(0, SC_FRAMES_IN), data);
  admitted = 32'(data);
  tb_info($sformatf("stream 0 paused after %0d admitted frames", admitted));
  tb_check(admitted >= 1 && admitted <= 3, $sformatf("%0d frames admitted", admitted));
  wait_stream_idle(0, 4000, ok);
  if (!ok) return;
  drain_stream(0, 1'b1);
  tb_check_eq(64'(records_seen[0]), 64'(admitted), "records of the paused stream");
  repeat (20000) @(posedge clk);
  u_axil.reg_check(stream_reg(0, SC_FRAMES_IN), admitted);
  u_axil.reg_check(stream_reg(0, SC_DESC_RD), admitted, 32'hFFFF);
  u_axil.reg_check(stream_reg(0, SC_NEXT_INDEX), admitted, 32'hFFFF);
  u_axil.reg_check(stream_reg(0, SC_STATUS), 32'h1, 32'h3);

  // resume: the frames left in the ring follow in order
  set_stream_ctrl(0, SCTRL_ENABLE);
  collect_or_report(FRAME_CYCLES * 3, ok);
  if (!ok) return;
  u_axil.reg_check(stream_reg(0, SC_FRAMES_IN), 3);

  // satellite: one frame through, one dropped while paused, one after
  u_score.expect_record(1, frames[sat[0]].index);
  post_sat_frame(sat[0], 0, 0, ok);
  collect_or_report(FRAME_CYCLES, ok);
  if (!ok) return;
  set_stream_ctrl(1, SCTRL_ENABLE | SCTRL_SATELLITE | SCTRL_PAUSE);
  wait_stream_idle(1, 400, ok);
  post_sat_frame(sat[1], 0, 0, ok);
  wait_sat_sent(32'(FRAME_CYCLES), ok);
  wait_drop(1, DROP_PAUSED, 1, ok);
  wait_stream_idle(1, 400, ok);
  u_axil.reg_check(stream_reg(1, SC_NEXT_INDEX), frames[sat[1]].index + 1, 32'hFFFF);
  set_stream_ctrl(1, SCTRL_ENABLE | SCTRL_SATELLITE);
  u_score.expect_record(1, frames[sat[2]].index);
  post_sat_frame(sat[2], 0, 50, ok);
  collect_or_report(FRAME_CYCLES, ok);
  if (!ok) return;
  foreach (drops[c]) drops[c] = 0;
  drops[DROP_PAUSED] = 1;
  check_drops(1, drops);
  u_axil.reg_check(stream_reg(1, SC_FRAMES_OUT), 2);

  // flush: a frame that runs to its cap holds the decoder while three more
  // are admitted behind it; the one being decoded and the head of the
  // decode queue finish, the others may be discarded
  records_before = records_seen[0];
  u_score.expect_record(0, frames[memory[3]].index);
  u_score.expect_record(0, frames[memory[4]].index);
  u_score.expect_optional(0, frames[memory[5]].index);
  u_score.expect_optional(0, frames[memory[6]].index);
  for (int unsigned n = 3; n < 7; n++) begin
    post_memory_frame(memory[n], ok);
    if (!ok) return;
  end
  u_axil.reg_poll(stream_reg(0, SC_FRAMES_IN), 7, '1, 4000, ok);
  tb_check(ok, "stream 0 did not admit the frames behind the long one");

  // two more descriptors wait in the ring behind a pause, then the flush
  set_stream_ctrl(0, SCTRL_ENABLE | SCTRL_PAUSE);
  post_memory_frame(memory[5], ok);
  post_memory_frame(memory[6], ok);
  u_axil.reg_check(stream_reg(0, SC_DESC_RD), (desc_wr[0] + desc_size[0] - 2) % desc_size[0],
                   32'hFFFF);
  u_axil.reg_write(stream_reg(0, SC_FLUSH), 32'h1);
  u_axil.reg_poll(stream_reg(0, SC_DESC_RD), desc_wr[0], 32'hFFFF, 4, ok);
  tb_check(ok, "DESC_RD did not jump to DESC_WR at the flush");
  collect_or_report(FRAME_CYCLES * 4, ok);
  if (!ok) return;
  wait_stream_idle(0, 4000, ok);
  drain_stream(0, 1'b1);
  u_score.close_optional(0);
  tb_info($sformatf(
          "flush discarded %0d of the frames behind the long one", u_score.optional_skipped[0]));
  u_axil.reg_check(stream_reg(0, SC_FRAMES_IN), 7);
  u_axil.reg_check(stream_reg(0, SC_FRAMES_OUT), records_seen[0]);
  u_axil.reg_check(stream_reg(0, SC_NEXT_INDEX), 7, 32'hFFFF);
  u_axil.reg_check(stream_reg(0, SC_DESC_RD), desc_wr[0], 32'hFFFF);
  tb_check_eq(64'(records_seen[0]) - 64'(records_before) + 64'(u_score.optional_skipped[0]), 4,
              "records and discarded frames after the flush");
  repeat (5000) @(posedge clk);
  u_axil.reg_check(stream_reg(0, SC_FRAMES_IN), 7);

  // resume: the next frame takes the next index
  set_stream_ctrl(0, SCTRL_ENABLE);
  u_score.expect_record(0, frames[memory[7]].index);
  post_memory_frame(memory[7], ok);
  collect_or_report(FRAME_CYCLES, ok);
  if (!ok) return;
  u_axil.reg_check(stream_reg(0, SC_NEXT_INDEX), 8, 32'hFFFF);
  u_axil.reg_check(stream_reg(0, SC_OUT_WR), out_rd[0]);
  wait_idle(400, ok);
endtask

// bypass

// raw hard decisions of the whole codeword with the bypass flag, then the
// same streams decode again once BYPASS is cleared
task automatic test_bypass();
  bit ok;
  int memory[$];
  int sat[$];
  start_case("top_periph_bypass", 8, ok);
  if (!ok) return;
  pick_frames(0, 3, memory, ok);
  if (!ok) return;
  pick_frames(1, 2, sat, ok);
  if (!ok) return;
  set_stream_ctrl(0, SCTRL_ENABLE | SCTRL_BYPASS);
  set_stream_ctrl(1, SCTRL_ENABLE | SCTRL_SATELLITE | SCTRL_BYPASS);
  // COUNT 0 acts as 1 on the satellite stream
  u_axil.reg_write(stream_reg(1, SC_IRQ_COAL), 32'h0);
  for (int unsigned n = 0; n < 2; n++) begin
    u_score.expect_record(0, frames[memory[n]].index);
    post_memory_frame(memory[n], ok);
    if (!ok) return;
  end
  u_score.expect_record(1, frames[sat[0]].index);
  post_sat_frame(sat[0], 0, 0, ok);
  collect_or_report(FRAME_CYCLES * 3, ok);
  if (!ok) return;
  wait_stream_idle(0, 400, ok);
  wait_stream_idle(1, 400, ok);
  u_axil.reg_check(stream_reg(1, SC_IRQ_STATUS), 1);
  tb_check_eq(64'(u_irq.stream_rises[1]), 1, "irq_stream[1] rises with COUNT 0");
  u_axil.reg_write(stream_reg(1, SC_IRQ_STATUS), 1);
  u_axil.reg_check(stream_reg(0, SC_ITERATIONS), 0);
  u_axil.reg_check(stream_reg(1, SC_ITERATIONS), 0);

  set_stream_ctrl(0, SCTRL_ENABLE);
  set_stream_ctrl(1, SCTRL_ENABLE | SCTRL_SATELLITE);
  u_score.expect_record(0, frames[memory[2]].index);
  u_score.expect_record(1, frames[sat[1]].index);
  post_memory_frame(memory[2], ok);
  post_sat_frame(sat[1], 0, 0, ok);
  collect_or_report(FRAME_CYCLES * 2, ok);
  if (!ok) return;
  check_stream_counts(0, 3, 3);
  check_stream_counts(1, 2, 2);
  wait_idle(400, ok);
endtask

// pool readback

task automatic read_llr_file(input int unsigned frame, output llr_queue_t llrs, output bit ok);
  int fd;
  string line;
  logic [7:0] value;
  llrs.delete();
  ok = 1'b0;
  open_vectors($sformatf("%s/llr_%0d.txt", case_dir, frame), fd);
  if (fd == 0) return;
  while (!$feof(
      fd
  )) begin
    line = "";
    void'($fgets(line, fd));
    if (line.len() < 2 || line.substr(0, 0) == "#") continue;
    if ($sscanf(line, "%h", value) != 1) begin
      tb_error($sformatf("llr_%0d.txt: unparsed line '%s'", frame, line));
      $fclose(fd);
      return;
    end
    llrs.push_back(value);
  end
  $fclose(fd);
  ok = llrs.size() != 0 && llrs.size() % GROUP_LANES == 0;
  if (!ok) tb_error($sformatf("llr_%0d.txt holds %0d values", frame, llrs.size()));
endtask

// expected pool words of held frame n, from the model's files
function automatic logic [31:0] llr_word(int unsigned held, int unsigned group, int unsigned word);
  logic [31:0] value = '0;
  for (int unsigned n = 0; n < 5; n++) begin
    value[6*n+:6] = readback_llrs[held][GROUP_LANES*group+5*word+n][5:0];
  end
  return value;
endfunction

function automatic logic [31:0] hard_word(int unsigned held, int unsigned group, int unsigned word);
  logic [31:0] value = '0;
  for (int unsigned n = 0; n < 32; n++) begin
    int unsigned lane = 32 * word + n;
    int unsigned bit_index = GROUP_LANES * group + lane;
    if (lane < GROUP_LANES) value[n] = readback_hard[held][bit_index/32][bit_index%32];
  end
  return value;
endfunction

task automatic read_pool(input int unsigned subslot, input int unsigned group,
                         input int unsigned word, input bit hd, output logic [31:0] data);
  logic [1:0] resp;
  u_axil.reg_write(REG_RB_SELECT, (32'(hd) << 24) | (subslot << 15) | (group << 7) | word);
  u_axil.reg_read(REG_RB_DATA, data, resp);
  if (resp !== RESP_OKAY) tb_error($sformatf("RB_DATA read response %0d", resp));
endtask

task automatic check_pool_group(input int unsigned subslot, input int unsigned held,
                                input int unsigned group);
  logic [31:0] data;
  for (int unsigned w = 0; w < RB_LLR_WORDS; w++) begin
    read_pool(subslot, group, w, 1'b0, data);
    tb_check_eq(64'(data), 64'(llr_word(held, group, w)), $sformatf(
                "frame %0d subslot %0d group %0d LLR word %0d", held, subslot, group, w));
  end
  for (int unsigned w = 0; w < RB_HD_WORDS; w++) begin
    read_pool(subslot, group, w, 1'b1, data);
    tb_check_eq(64'(data), 64'(hard_word(held, group, w)), $sformatf(
                "frame %0d subslot %0d group %0d hard word %0d", held, subslot, group, w));
  end
endtask

// frames held in the pool behind full output rings (OUT_SIZE 0) are read
// back through the window, LLRs and hard decisions, against the model
task automatic test_readback();
  bit ok;
  int held[$];
  int found[4];
  logic [31:0] data;
  logic [31:0] probe[4][2];
  int unsigned groups;
  start_case("top_periph_pool", 0, ok);
  if (!ok) return;
  held = {frame_number(0, 0), frame_number(0, 1), frame_number(0, 2), frame_number(1, 0)};
  foreach (held[n]) begin
    if (held[n] < 0) begin
      tb_error("case top_periph_pool needs three frames on stream 0 and one on stream 1");
      return;
    end
    read_llr_file(held[n], readback_llrs[n], ok);
    if (!ok) return;
    u_score.read_words($sformatf("%s/hard_%0d.txt", case_dir, held[n]), readback_hard[n], ok);
    if (!ok) return;
    found[n] = -1;
    probe[n][0] = llr_word(n, 0, 0);
    probe[n][1] = llr_word(n, 1, 3);
    u_score.expect_record(frames[held[n]].stream, frames[held[n]].index);
  end
  for (int unsigned n = 0; n < 3; n++) begin
    post_memory_frame(held[n], ok);
    if (!ok) return;
  end
  post_sat_frame(held[3], 0, 0, ok);
  u_axil.reg_poll(stream_reg(0, SC_FRAMES_IN), 3, '1, 4000, ok);
  tb_check(ok, "stream 0 did not admit its three frames");
  u_axil.reg_poll(stream_reg(1, SC_FRAMES_IN), 1, '1, 4000, ok);
  tb_check(ok, "stream 1 did not admit its frame");
  wait_sat_sent(32'(FRAME_CYCLES), ok);

  // decoding and BCH end long before this
  repeat (100000) @(posedge clk);
  u_axil.reg_check(stream_reg(0, SC_OUT_WR), 0);
  u_axil.reg_check(stream_reg(1, SC_OUT_WR), 0);

  // find each frame's subslot by two of its LLR words
  for (int unsigned subslot = 0; subslot < 4 * SLOTS; subslot++) begin
    logic [31:0] first;
    logic [31:0] second;
    read_pool(subslot, 0, 0, 1'b0, first);
    read_pool(subslot, 1, 3, 1'b0, second);
    foreach (held[n]) begin
      if (found[n] < 0 && first === probe[n][0] && second === probe[n][1]) found[n] = subslot;
    end
  end
  foreach (held[n]) begin
    tb_check(found[n] >= 0, $sformatf("frame %0d not found in any pool subslot", held[n]));
    if (found[n] < 0) continue;
    tb_info($sformatf(
            "frame %0d (stream %0d index %0d) in subslot %0d",
            held[n],
            frames[held[n]].stream,
            frames[held[n]].index,
            found[n]
            ));
  end

  foreach (found[n]) begin
    if (found[n] < 0) begin
      for (int unsigned st = 0; st < 2; st++) report_stream(st);
      return;
    end
  end

  // placement: the short frames share one normal slot, the normal frame
  // takes a slot of its own
  tb_check(found[2] % 4 == 0, "normal frame not in quarter 0 of its slot");
  tb_check(found[0] / 4 == found[1] / 4 && found[0] / 4 == found[3] / 4,
           "short frames spread over several normal slots");
  tb_check(found[2] / 4 != found[0] / 4, "normal frame in a slot holding short frames");

  // every group of the first short frame, a spread of the others
  for (int unsigned g = 0; g < SHORT_GROUPS; g++) begin
    check_pool_group(found[0], 0, g);
  end
  for (int unsigned n = 1; n < 4; n += 2) begin
    for (int unsigned g = 0; g < SHORT_GROUPS; g += 11) begin
      check_pool_group(found[n], n, g);
    end
    check_pool_group(found[n], n, SHORT_GROUPS - 1);
  end
  groups = readback_llrs[2].size() / GROUP_LANES;
  tb_check_eq(64'(groups), 64'(NORMAL_GROUPS), "groups of the normal frame");
  foreach (normal_groups_read[k]) begin
    check_pool_group(found[2], 2, normal_groups_read[k]);
  end

  // outside the frame and the pool
  read_pool(found[2], 0, RB_LLR_WORDS, 1'b0, data);
  tb_check_eq(64'(data), 0, "LLR word past the group");
  read_pool(found[2], 0, 127, 1'b0, data);
  tb_check_eq(64'(data), 0, "LLR word 127");
  read_pool(found[2], 0, RB_HD_WORDS, 1'b1, data);
  tb_check_eq(64'(data), 0, "hard-decision word past the group");
  read_pool(found[2], NORMAL_GROUPS, 0, 1'b0, data);
  tb_check_eq(64'(data), 0, "group past the slot");
  read_pool(found[2], 255, 5, 1'b1, data);
  tb_check_eq(64'(data), 0, "group 255");
  read_pool(4 * SLOTS, 0, 0, 1'b0, data);
  tb_check_eq(64'(data), 0, "subslot past the pool");
  read_pool(31, 3, 0, 1'b1, data);
  tb_check_eq(64'(data), 0, "subslot 31");

  // open the rings; the held records are written and compared
  for (int unsigned s = 0; s < 2; s++) begin
    u_axil.reg_write(stream_reg(s, SC_OUT_SIZE), 8);
    out_size[s] = 8;
  end
  collect_or_report(FRAME_CYCLES * 4, ok);
  if (!ok) return;
  check_stream_counts(0, 3, 3);
  check_stream_counts(1, 1, 1);
  wait_idle(400, ok);
endtask

// interrupt coalescing

function automatic longint unsigned core_cycles_between(time first, time last);
  return longint'((last - first) / (2 * CORE_HALF_PS));
endfunction

// COUNT 3 on a memory stream whose ring takes two records at a time;
// COUNT 8 with a timeout and COUNT 2 with a long timeout on a satellite
// stream
task automatic test_irq_coalesce();
  bit ok;
  int memory[$];
  int sat[$];
  time first_completion;
  longint unsigned delay;
  localparam int unsigned TIMEOUT = 3000;
  start_case("top_mixed", 8, ok);
  if (!ok) return;
  setup_out_ring(0, 3);
  pick_frames(0, 3, memory, ok);
  if (!ok) return;
  pick_frames(1, 3, sat, ok);
  if (!ok) return;

  // count 3: two completions leave PENDING low
  u_axil.reg_write(stream_reg(0, SC_IRQ_COAL), 32'd3);
  foreach (memory[n]) begin
    u_score.expect_record(0, frames[memory[n]].index);
    post_memory_frame(memory[n], ok);
    if (!ok) return;
  end
  wait_out_wr(0, 2, ok);
  if (!ok) return;
  repeat (3000) @(posedge clk);
  u_axil.reg_check(stream_reg(0, SC_IRQ_STATUS), 0);
  tb_check_eq(64'(u_irq.stream_rises[0]), 0, "irq_stream[0] rose after two of three completions");
  drain_stream(0, 1'b1);
  u_irq.wait_stream(0, 32'(FRAME_CYCLES), ok);
  tb_check(ok, "irq_stream[0] never rose after the third completion");
  u_axil.reg_check(stream_reg(0, SC_IRQ_STATUS), 1);
  u_axil.reg_check(stream_reg(0, SC_OUT_WR), 0);
  drain_stream(0, 1'b1);
  tb_check_eq(64'(u_irq.stream_rises[0]), 1, "irq_stream[0] rises");
  u_axil.reg_write(stream_reg(0, SC_IRQ_STATUS), 1);
  u_axil.reg_check(stream_reg(0, SC_IRQ_STATUS), 0);
  repeat (4) @(posedge clk);
  tb_check_eq(64'(irq_stream[0]), 0, "irq_stream[0] after PENDING cleared");

  // count 8 and a timeout: one completion raises PENDING after the timeout
  u_axil.reg_write(stream_reg(1, SC_IRQ_COAL), 32'd8 | (TIMEOUT << 8));
  u_score.expect_record(1, frames[sat[0]].index);
  post_sat_frame(sat[0], 0, 0, ok);
  wait_out_wr(1, 1, ok);
  if (!ok) return;
  first_completion = u_mem.last_b_time;
  u_axil.reg_check(stream_reg(1, SC_IRQ_STATUS), 0);
  u_irq.wait_stream(1, 2 * TIMEOUT, ok);
  tb_check(ok, "irq_stream[1] never rose after the timeout");
  // the watcher records the edge in the same time step
  @(posedge clk);
  delay = core_cycles_between(first_completion, u_irq.stream_rise_time[1]);
  tb_info($sformatf("PENDING rose %0d cycles after the last write response", delay));
  // the completion follows the last write response by a few cycles, so
  // the rise is judged against that response with a margin above it
  tb_check(delay >= 64'(TIMEOUT) + 1 && delay <= 64'(TIMEOUT) + 2 + 4, $sformatf(
           "PENDING rose %0d cycles after the completion, timeout %0d", delay, TIMEOUT));
  u_axil.reg_check(stream_reg(1, SC_IRQ_STATUS), 1);
  u_axil.reg_write(stream_reg(1, SC_IRQ_STATUS), 1);
  repeat (4) @(posedge clk);
  tb_check_eq(64'(irq_stream[1]), 0, "irq_stream[1] after PENDING cleared");
  drain_stream(1, 1'b1);

  // count 2 with a long timeout: the second completion raises it
  u_axil.reg_write(stream_reg(1, SC_IRQ_COAL), 32'd2 | (32'd1_000_000 << 8));
  u_score.expect_record(1, frames[sat[1]].index);
  u_score.expect_record(1, frames[sat[2]].index);
  post_sat_frame(sat[1], 0, 0, ok);
  wait_out_wr(1, 2, ok);
  if (!ok) return;
  repeat (2000) @(posedge clk);
  u_axil.reg_check(stream_reg(1, SC_IRQ_STATUS), 0);
  tb_check_eq(64'(u_irq.stream_rises[1]), 1, "irq_stream[1] rose after one of two completions");
  post_sat_frame(sat[2], 0, 0, ok);
  wait_out_wr(1, 3, ok);
  if (!ok) return;
  u_irq.wait_stream(1, 200, ok);
  tb_check(ok, "irq_stream[1] did not rise at the second completion");
  u_axil.reg_check(stream_reg(1, SC_IRQ_STATUS), 1);
  u_axil.reg_write(stream_reg(1, SC_IRQ_STATUS), 1);
  u_axil.reg_check(stream_reg(1, SC_IRQ_STATUS), 0);
  collect_or_report(FRAME_CYCLES, ok);
  if (!ok) return;
  tb_check_eq(64'(u_irq.stream_rises[1]), 2, "irq_stream[1] rises");
  check_stream_counts(0, 3, 3);
  check_stream_counts(1, 3, 3);
  wait_idle(400, ok);
endtask

// statistics

// expected totals of one stream over the records it must write, from the
// model's status words
task automatic check_record_totals(input int unsigned stream, ref int unsigned indices[$]);
  int unsigned iterations = 0;
  int unsigned nonconverged = 0;
  int unsigned corrected = 0;
  int unsigned failed = 0;
  int unsigned errors = 0;
  foreach (indices[n]) begin
    logic [31:0] result = expected_word(stream, indices[n], 1);
    iterations += record_iterations(result);
    if (record_nonconverged(result)) nonconverged++;
    if (result[14]) failed++;
    else corrected += 32'(result[13:10]);
    if (result[19:16] != 4'd0) errors++;
  end
  tb_info($sformatf(
          "stream %0d: %0d records, %0d iterations, %0d not converged, %0d corrected, %0d failed",
          stream,
          indices.size(),
          iterations,
          nonconverged,
          corrected,
          failed
          ));
  u_axil.reg_check(stream_reg(stream, SC_FRAMES_OUT), indices.size());
  u_axil.reg_check(stream_reg(stream, SC_ITERATIONS), iterations);
  u_axil.reg_check(stream_reg(stream, SC_NONCONVERGED), nonconverged);
  u_axil.reg_check(stream_reg(stream, SC_BCH_CORRECTED), corrected);
  u_axil.reg_check(stream_reg(stream, SC_BCH_FAILED), failed);
  u_axil.reg_check(stream_reg(stream, SC_FRAME_ERRORS), errors);
  u_axil.reg_check(stream_reg(stream, SC_RECORDS_LOST), 0);
endtask

// a satellite frame start of the case with a MODCOD of its own choosing
task automatic post_sat_cells(input int unsigned frame, input int unsigned modcod,
                              input int unsigned cell_limit, input int unsigned gap_before,
                              output bit ok);
  cell_queue_t cells;
  read_cells(frame, cells, ok);
  if (!ok) return;
  u_sat.push_frame(cells, frames[frame].stream, modcod, cell_limit, gap_before);
endtask

task automatic sat_drop_step(input int unsigned frame, input int unsigned modcod,
                             input int unsigned cause, input int unsigned count, output bit ok);
  post_sat_cells(frame, modcod, 16, 0, ok);
  if (!ok) return;
  wait_sat_sent(32'(FRAME_CYCLES), ok);
  wait_drop(frames[frame].stream, cause, count, ok);
endtask

// decoded frames of every outcome, a table error and a bypass frame on a
// memory stream and satellite drops of six causes, then every counter
// against the model's results
task automatic test_stats();
  bit ok;
  int memory[$];
  int sat[$];
  int unsigned memory_indices[$];
  int unsigned sat_indices[$];
  int unsigned drops[DROP_CAUSES];
  int unsigned unmapped = 127;
  logic [31:0] frames_in;
  logic [31:0] error_status;
  logic [31:0] bypass_status;
  start_case("top_periph_stats", 8, ok);
  if (!ok) return;
  pick_frames(0, 9, memory, ok);
  if (!ok) return;
  pick_frames(1, 13, sat, ok);
  if (!ok) return;
  u_axil.reg_write(REG_SAT_GAP_TIMEOUT, 32'd3000);
  u_sat.max_gap = 1;

  // memory frames run beside the satellite steps, all but the bypass one
  for (int unsigned n = 0; n < 8; n++) begin
    u_score.expect_record(0, frames[memory[n]].index);
    memory_indices.push_back(frames[memory[n]].index);
  end
  for (int unsigned n = 0; n < 8; n++) begin
    post_memory_frame(memory[n], ok);
    if (!ok) return;
  end

  // admitted, then unmapped, disabled and paused
  u_score.expect_record(1, frames[sat[0]].index);
  sat_indices.push_back(frames[sat[0]].index);
  post_sat_frame(sat[0], 0, 0, ok);
  wait_sat_sent(32'(FRAME_CYCLES), ok);
  sat_drop_step(sat[1], unmapped, DROP_UNMAPPED, 1, ok);
  set_stream_ctrl(1, SCTRL_SATELLITE);
  sat_drop_step(sat[2], frames[sat[2]].modcod, DROP_DISABLED, 1, ok);
  set_stream_ctrl(1, SCTRL_ENABLE | SCTRL_SATELLITE | SCTRL_PAUSE);
  sat_drop_step(sat[3], frames[sat[3]].modcod, DROP_PAUSED, 1, ok);
  set_stream_ctrl(1, SCTRL_ENABLE | SCTRL_SATELLITE);
  wait_out_wr(1, 1, ok);
  drain_stream(1, 1'b1);
  wait_stream_idle(1, 400, ok);

  // bypass once the decoded frames are out
  collect_or_report(FRAME_CYCLES * 8, ok);
  if (!ok) return;
  wait_stream_idle(0, 40000, ok);
  set_stream_ctrl(0, SCTRL_ENABLE | SCTRL_BYPASS);
  u_score.expect_record(0, frames[memory[8]].index);
  memory_indices.push_back(frames[memory[8]].index);
  post_memory_frame(memory[8], ok);
  if (!ok) return;
  collect_or_report(FRAME_CYCLES, ok);
  if (!ok) return;
  wait_stream_idle(0, 400, ok);
  set_stream_ctrl(0, SCTRL_ENABLE);

  // quota: four short frames fill one normal slot behind a full ring, the
  // fifth would need a second slot
  u_axil.reg_write(stream_reg(1, SC_QUOTA), 1);
  u_axil.reg_write(stream_reg(1, SC_OUT_SIZE), 0);
  for (int unsigned n = 4; n < 8; n++) begin
    u_score.expect_record(1, frames[sat[n]].index);
    sat_indices.push_back(frames[sat[n]].index);
    post_sat_frame(sat[n], 0, 0, ok);
  end
  wait_sat_sent(32'(FRAME_CYCLES) * 4, ok);
  u_axil.reg_poll(stream_reg(1, SC_FRAMES_IN), 5, '1, 4000, ok);
  tb_check(ok, "stream 1 did not admit the four frames of its slot");
  sat_drop_step(sat[8], frames[sat[8]].modcod, DROP_QUOTA, 1, ok);
  u_axil.reg_write(stream_reg(1, SC_OUT_SIZE), out_size[1]);
  u_axil.reg_write(stream_reg(1, SC_QUOTA), SLOTS - 1);
  collect_or_report(FRAME_CYCLES * 8, ok);
  if (!ok) return;

  // early start and gap
  u_score.expect_record(1, frames[sat[10]].index);
  u_score.expect_record(1, frames[sat[12]].index);
  sat_indices.push_back(frames[sat[10]].index);
  sat_indices.push_back(frames[sat[12]].index);
  post_sat_frame(sat[9], frames[sat[9]].cells / 2, 0, ok);
  post_sat_frame(sat[10], 0, 0, ok);
  post_sat_frame(sat[11], frames[sat[11]].cells / 3, 0, ok);
  wait_sat_sent(32'(FRAME_CYCLES) * 2, ok);
  wait_drop(1, DROP_GAP, 1, ok);
  post_sat_frame(sat[12], 0, 50, ok);
  collect_or_report(FRAME_CYCLES * 8, ok);
  if (!ok) return;
  wait_idle(400, ok);

  // the counted frames include a table error and a bypass frame
  error_status  = expected_word(0, frames[memory[7]].index, 1);
  bypass_status = expected_word(0, frames[memory[8]].index, 0);
  tb_check(error_status[19:16] != 4'd0 && error_status[9:8] == STOP_NONE,
           "stream 0 frame 7 of the case must end with an error code");
  tb_check(bypass_status[27] == 1'b1, "stream 0 frame 8 of the case must be a bypass frame");
  check_record_totals(0, memory_indices);
  check_record_totals(1, sat_indices);
  u_axil.reg_check(stream_reg(0, SC_FRAMES_IN), memory_indices.size());
  // the early-start and gap frames were admitted before they were dropped
  read_reg(stream_reg(1, SC_FRAMES_IN), frames_in);
  tb_check_eq(64'(frames_in), 64'(sat_indices.size() + 2), "stream 1 FRAMES_IN");
  u_axil.reg_check(stream_reg(1, SC_NEXT_INDEX), frames[sat[12]].index + 1, 32'hFFFF);
  foreach (drops[c]) drops[c] = 0;
  check_drops(0, drops);
  drops[DROP_UNMAPPED] = 1;
  drops[DROP_DISABLED] = 1;
  drops[DROP_PAUSED] = 1;
  drops[DROP_QUOTA] = 1;
  drops[DROP_EARLY_START] = 1;
  drops[DROP_GAP] = 1;
  check_drops(1, drops);
  u_axil.reg_check(REG_ERR_CAUSE, 32'h1 << ERRB_SAT_DROP, 32'h1 << ERRB_SAT_DROP);
  tb_check(u_sat.cells_lost == 0, "satellite cells presented while tready was low");
endtask

// error interrupt

// the cause bit of one error, irq_error only while it is enabled, and its
// clear
task automatic check_error_cause(input int unsigned cause, input string what);
  logic [31:0] others = 32'h7F & ~(32'h1 << cause);
  u_axil.reg_poll(REG_ERR_CAUSE, 32'h1 << cause, 32'h1 << cause, 400, check_ok);
  tb_check(check_ok, $sformatf("ERR_CAUSE bit %0d not set by %s", cause, what));
  u_axil.reg_check(REG_ERR_CAUSE, 32'h1 << cause);
  u_axil.reg_write(REG_ERR_ENABLE, others);
  repeat (4) @(posedge clk);
  tb_check_eq(64'(irq_error), 0, $sformatf("irq_error with %s masked", what));
  u_axil.reg_write(REG_ERR_ENABLE, 32'h1 << cause);
  repeat (4) @(posedge clk);
  tb_check_eq(64'(irq_error), 1, $sformatf("irq_error with %s enabled", what));
  u_axil.reg_write(REG_ERR_CAUSE, others);
  u_axil.reg_check(REG_ERR_CAUSE, 32'h1 << cause);
  u_axil.reg_write(REG_ERR_CAUSE, 32'h1 << cause);
  u_axil.reg_check(REG_ERR_CAUSE, 0);
  repeat (4) @(posedge clk);
  tb_check_eq(64'(irq_error), 0, $sformatf("irq_error after %s cleared", what));
  u_axil.reg_write(REG_ERR_ENABLE, 0);
endtask

task automatic test_error_irq();
  bit ok;
  int memory[$];
  int sat[$];
  logic [AXI_ADDR_W-1:0] entry;
  logic [31:0] active;
  logic [31:0] index_before[2];
  int unsigned rises_before;
  start_case("top_periph_errors", 8, ok);
  if (!ok) return;
  pick_frames(0, 5, memory, ok);
  if (!ok) return;
  pick_frames(1, 3, sat, ok);
  if (!ok) return;
  u_axil.reg_check(REG_ERR_CAUSE, 0);
  tb_check_eq(64'(irq_error), 0, "irq_error after reset");

  // table errors on both lanes
  u_score.expect_record(0, frames[memory[0]].index);
  post_memory_frame(memory[0], ok);
  collect_or_report(FRAME_CYCLES, ok);
  if (!ok) return;
  check_error_cause(ERRB_TABLE, "a memory frame's table error");
  u_score.expect_record(1, frames[sat[0]].index);
  post_sat_frame(sat[0], 0, 0, ok);
  collect_or_report(FRAME_CYCLES, ok);
  if (!ok) return;
  check_error_cause(ERRB_TABLE, "a satellite frame's table error");

  // cell read error
  u_mem.add_error_region(cell_buffer_base(memory[1]) + 40'h200, 64, 1'b0, RESP_SLVERR);
  u_score.expect_error(0, frames[memory[1]].index, 4'd2);
  u_score.expect_record(0, frames[memory[1]].index);
  post_memory_frame(memory[1], ok);
  collect_or_report(FRAME_CYCLES, ok);
  if (!ok) return;
  u_mem.clear_error_regions();
  check_error_cause(ERRB_CELL_READ, "a cell read error");

  // record write error
  u_mem.add_error_region(out_ring_base(0) + 40'(RECORD_BYTES) * out_rd[0], longint'(RECORD_BYTES),
                         1'b1, RESP_SLVERR);
  lost_position[0][out_rd[0]] = 1'b1;
  u_score.expect_record(0, frames[memory[2]].index);
  post_memory_frame(memory[2], ok);
  collect_or_report(FRAME_CYCLES, ok);
  if (!ok) return;
  u_mem.clear_error_regions();
  check_error_cause(ERRB_RECORD_WRITE, "a record write error");

  // descriptor read error, then the flush that restarts the ring
  entry = desc_ring_base(0) + AXI_ADDR_W'(DESC_ENTRY_BYTES * desc_wr[0]);
  u_mem.add_error_region(entry, longint'(DESC_ENTRY_BYTES), 1'b0, RESP_SLVERR);
  post_memory_frame(memory[3], ok);
  u_axil.reg_poll(stream_reg(0, SC_STATUS), 32'h2, 32'h2, 400, ok);
  tb_check(ok, "RING_STOPPED not set after a descriptor read error");
  u_mem.clear_error_regions();
  check_error_cause(ERRB_DESC_READ, "a descriptor read error");
  u_axil.reg_write(stream_reg(0, SC_FLUSH), 32'h1);
  u_axil.reg_poll(stream_reg(0, SC_STATUS), 32'h1, 32'h3, 400, ok);
  tb_check(ok, "stream 0 not idle with RING_STOPPED clear after the flush");
  u_score.expect_record(0, frames[memory[3]].index);
  post_memory_frame(memory[3], ok);
  collect_or_report(FRAME_CYCLES, ok);
  if (!ok) return;

  // satellite drop: an unmapped MODCOD
  post_sat_cells(sat[1], 127, 16, 0, ok);
  wait_sat_sent(32'(FRAME_CYCLES), ok);
  wait_drop(1, DROP_UNMAPPED, 1, ok);
  check_error_cause(ERRB_SAT_DROP, "a satellite drop");

  // satellite protocol errors: a cell outside any frame and, where the
  // field can name one, a frame start of a stream the build lacks
  u_score.expect_record(1, frames[sat[2]].index);
  post_sat_frame(sat[2], 0, 0, ok);
  collect_or_report(FRAME_CYCLES, ok);
  if (!ok) return;
  for (int unsigned s = 0; s < 2; s++) read_reg(stream_reg(s, SC_NEXT_INDEX), index_before[s]);
  u_sat.push_cell(32'h0001_0001, 11'(frames[sat[2]].modcod << 1) | 11'(1 << 8), 20);
  wait_sat_sent(1000, ok);
  check_error_cause(ERRB_SAT_PROTOCOL, "a cell without frame start");
  if (STREAMS < 8) begin
    u_sat.push_cell(32'h0001_0001, 11'(1) | 11'(frames[sat[2]].modcod << 1) | 11'(STREAMS << 8),
                    20);
    u_sat.push_cell(32'h0001_0001, 11'(STREAMS << 8), 0);
    wait_sat_sent(1000, ok);
    check_error_cause(ERRB_SAT_PROTOCOL, "a frame start of a stream past STREAMS");
  end
  for (int unsigned s = 0; s < 2; s++) begin
    u_axil.reg_check(stream_reg(s, SC_NEXT_INDEX), index_before[s]);
  end
  u_axil.reg_check(stream_reg(1, SC_DROPS + 4 * DROP_UNMAPPED), 1);

  // refused write: the header of an active bank
  read_reg(REG_CODE_ACTIVE, active);
  u_axil.reg_write(header_reg(
                   frames[memory[1]].code_slot, 32'(active[frames[memory[1]].code_slot]), 0), 32'h0,
                   RESP_SLVERR);
  check_error_cause(ERRB_REFUSED_WRITE, "a refused write");
  u_axil.reg_check(REG_REFUSED_WRITES, 1);

  // each enable above raised irq_error once
  rises_before = u_irq.error_rises;
  tb_check(rises_before >= 8, $sformatf("irq_error rose %0d times", rises_before));
  u_axil.reg_check(stream_reg(0, SC_FRAME_ERRORS), 2);
  u_axil.reg_check(stream_reg(1, SC_FRAME_ERRORS), 1);
  u_axil.reg_check(stream_reg(0, SC_RECORDS_LOST), 1);
  wait_idle(400, ok);
endtask

// drop causes

// cycles after a record's last write response within which its slot is
// taken as free again; a drop decided later than that is judged with the
// slot free
localparam longint unsigned SLOT_FREE_CYCLES = 1000;

// A dropped satellite frame's admission is decided at some instant between
// its frame start at the port and the first record write of the next
// satellite frame that was admitted, or the read that first showed its
// drop counted, if earlier (the stream's drops are counted in port order,
// and other causes are checked to be 0). Frames behind it in port order are
// admitted after that instant, and every frame ahead of it before. A frame
// ahead of it may still hold its slot until SLOT_FREE_CYCLES after its
// record's last write response, and surely holds it until that response.
// Where the frames ahead that may hold a slot stay below the quota the
// cause must be NO_SLOT, and where those surely held reach it the cause
// must be QUOTA, since a short frame that fits a free quarter of the
// stream's slots is admitted; the rest may be either.
task automatic check_drop_causes(input int unsigned stream, input int unsigned missing,
                                 input logic [31:0] no_slot, input logic [31:0] quota);
  int sat[$];
  bit admitted[$];
  int unsigned quota_slots = SLOTS - 1;
  int unsigned sure_no_slot = 0;
  int unsigned sure_quota = 0;
  int unsigned dropped = 0;
  foreach (frames[n]) begin
    if (frames[n].lane != 1) continue;
    sat.push_back(n);
    admitted.push_back(1'b0);
  end
  if (sat_start_at.size() != sat.size()) begin
    tb_error(
        $sformatf(
        "%0d satellite frame starts seen at the port, %0d sent", sat_start_at.size(), sat.size()));
    return;
  end
  foreach (sat[k]) begin
    int unsigned key = u_score.key(frames[sat[k]].stream, frames[sat[k]].index);
    admitted[k] = record_first_aw.exists(key) && record_last_b.exists(key);
  end
  foreach (sat[k]) begin
    longint unsigned low = sat_start_at[k];
    longint unsigned high = core_cycles;
    int unsigned may_hold = 0;
    int unsigned normal_held = 0;
    int unsigned short_held = 0;
    if (frames[sat[k]].stream != stream || admitted[k]) continue;
    if (dropped < slot_drop_seen_at[stream].size()) high = slot_drop_seen_at[stream][dropped];
    dropped++;
    for (int unsigned j = k + 1; j < sat.size(); j++) begin
      int unsigned key = u_score.key(frames[sat[j]].stream, frames[sat[j]].index);
      if (admitted[j] && record_first_aw[key] < high) high = record_first_aw[key];
    end

    // frames of the stream ahead in port order, each counted as a slot of
    // its own where it may hold one; four short frames may share a slot
    for (int unsigned f = 0; f < k; f++) begin
      int unsigned key = u_score.key(frames[sat[f]].stream, frames[sat[f]].index);
      if (!admitted[f] || frames[sat[f]].stream != stream) continue;
      if (record_last_b[key] + SLOT_FREE_CYCLES >= low) may_hold++;
      if (record_last_b[key] >= high) begin
        if (1'(expected_word(frames[sat[f]].stream, frames[sat[f]].index, 0) >> 19)) short_held++;
        else normal_held++;
      end
    end
    if (may_hold < quota_slots) sure_no_slot++;
    else if (normal_held + (short_held + 3) / 4 >= quota_slots) sure_quota++;
    tb_info($sformatf(
            "stream %0d index %0d dropped between cycles %0d and %0d: %0d frames may hold a slot, %0d normal and %0d short surely do",
            stream,
            frames[sat[k]].index,
            low,
            high,
            may_hold,
            normal_held,
            short_held
            ));
  end
  tb_info($sformatf(
          "stream %0d: %0d satellite frames dropped, %0d surely NO_SLOT, %0d surely QUOTA, counted NO_SLOT %0d QUOTA %0d",
          stream,
          dropped,
          sure_no_slot,
          sure_quota,
          no_slot,
          quota
          ));
  tb_check_eq(64'(dropped), 64'(missing), $sformatf(
              "stream %0d dropped frames against records missing", stream));
  tb_check_eq(64'(no_slot) + 64'(quota), 64'(missing), $sformatf(
              "stream %0d NO_SLOT and QUOTA drops against frames missing", stream));
  tb_check(32'(no_slot) >= sure_no_slot, $sformatf(
           "stream %0d: %0d NO_SLOT drops, %0d frames dropped with the stream below its quota",
           stream,
           no_slot,
           sure_no_slot
           ));
  tb_check(32'(quota) >= sure_quota, $sformatf(
           "stream %0d: %0d QUOTA drops, %0d frames dropped with the stream at its quota",
           stream,
           quota,
           sure_quota
           ));
endtask

// random mixes

// every stream and both lanes with random modulation, length and code per
// frame, random memory latency and backpressure; satellite frames may be
// dropped when the pool is full, each such gap must be counted
task automatic test_random(input string name);
  bit ok;
  bit ok_memory;
  bit ok_sat;
  string case_name = $sformatf("top_random_%s_%s", name, STREAMS == 8 ? "large" : "small");
  int unsigned sat_frames[STREAMS];
  start_case(case_name, 8, ok);
  if (!ok) return;
  u_mem.set_random(60, 1, 80, 1'b1);
  u_axil.max_delay = 3;
  u_sat.max_gap = 2;
  clear_port_times();
  port_times_watched = 1'b1;
  foreach (sat_frames[s]) sat_frames[s] = 0;
  foreach (frames[n]) begin
    if (frames[n].lane == 1) begin
      u_score.expect_optional(frames[n].stream, frames[n].index);
      sat_frames[frames[n].stream]++;
    end else begin
      u_score.expect_record(frames[n].stream, frames[n].index);
    end
  end
  periph_offering = 1'b1;
  fork
    begin
      fork
        offer_lane(0, ok_memory);
        offer_lane(1, ok_sat);
      join
      wait_sat_sent(32'(FRAME_CYCLES) * 40, ok_sat);
      periph_offering = 1'b0;
    end
    collect_while(FRAME_CYCLES * frames.size(), ok);
  join
  if (!ok || !ok_memory || !ok_sat) return;
  wait_idle(4000, ok);
  for (int unsigned s = 0; s < STREAMS; s++) begin
    if (out_size[s] != 0) drain_stream(s, 1'b1);
    u_score.close_optional(s);
  end
  port_times_watched = 1'b0;
  for (int unsigned s = 0; s < STREAMS; s++) begin
    logic [31:0] no_slot;
    logic [31:0] quota;
    if (frames_of(s) == 0) continue;
    read_reg(stream_reg(s, SC_DROPS + 4 * DROP_NO_SLOT), no_slot);
    read_reg(stream_reg(s, SC_DROPS + 4 * DROP_QUOTA), quota);
    check_drop_causes(s, u_score.optional_skipped[s], no_slot, quota);
    if (u_score.optional_skipped[s] != 0) begin
      tb_info($sformatf(
              "stream %0d: %0d satellite frames dropped for want of a slot",
              s,
              u_score.optional_skipped[s]
              ));
    end
    for (int unsigned cause = DROP_UNMAPPED; cause < DROP_CAUSES; cause++) begin
      u_axil.reg_check(stream_reg(s, SC_DROPS + 4 * cause), 0);
    end
    u_axil.reg_check(stream_reg(s, SC_FRAMES_OUT), frames_of(s) - u_score.optional_skipped[s]);
    u_axil.reg_check(stream_reg(s, SC_NEXT_INDEX), frames_of(s), 32'hFFFF);
    u_axil.reg_check(stream_reg(s, SC_OUT_WR), out_rd[s]);
  end
  tb_info($sformatf(
          "memory: %0d read bursts, %0d write bursts", u_mem.read_bursts, u_mem.write_bursts));
  tb_check(u_sat.cells_lost == 0, "satellite cells presented while tready was low");
endtask

// pool filled

// cycles between the end of one memory frame's cell reads (or its
// descriptor, if later) and the next frame's first cell read, beyond which
// the frame counts as having waited for a slot; back to back the gap is
// the 65 header and table cycles plus memory latency
localparam longint unsigned SLOT_WAIT_CYCLES = 4000;

// first and last cell read address handshake of each frame's buffer
bit cell_reads_watched = 1'b0;
longint unsigned cell_read_first[int unsigned];
longint unsigned cell_read_last[int unsigned];

always @(posedge clk) begin
  if (cell_reads_watched && m_axi_arvalid && m_axi_arready && m_axi_araddr >= CELL_AREA &&
        m_axi_araddr < CELL_AREA + CELL_BUFFER_STRIDE * AXI_ADDR_W'(frames.size())) begin
    automatic int unsigned frame = int'((m_axi_araddr - CELL_AREA) / CELL_BUFFER_STRIDE);
    if (!cell_read_first.exists(frame)) cell_read_first[frame] = core_cycles;
    cell_read_last[frame] = core_cycles;
  end
end

// memory frames whose cells were read long after the lane was free and
// their descriptor was posted
task automatic count_slot_waits(output int unsigned waited);
  int order[$];
  longint unsigned longest = 0;
  waited = 0;
  foreach (frames[n]) begin
    int at;
    if (frames[n].lane != 0) continue;
    if (!cell_read_first.exists(n) || !desc_posted_at.exists(n)) begin
      tb_error($sformatf("memory frame %0d: no cell read or descriptor seen", n));
      continue;
    end
    at = order.size();
    while (at > 0 && cell_read_first[order[at-1]] > cell_read_first[n]) at--;
    order.insert(at, n);
  end
  foreach (order[k]) begin
    longint unsigned free_at = desc_posted_at[order[k]];
    longint unsigned gap;
    if (k != 0 && cell_read_last[order[k-1]] > free_at) free_at = cell_read_last[order[k-1]];
    gap = cell_read_first[order[k]] > free_at ? cell_read_first[order[k]] - free_at : 0;
    if (gap > longest) longest = gap;
    if (gap > SLOT_WAIT_CYCLES) waited++;
  end
  tb_info($sformatf(
          "%0d of %0d memory frames waited over %0d cycles for a slot, longest %0d",
          waited,
          order.size(),
          SLOT_WAIT_CYCLES,
          longest
          ));
endtask

// wait until the memory streams have had count frames admitted
task automatic wait_memory_admitted(input int unsigned count, output bit ok);
  longint unsigned start = core_cycles;
  ok = 1'b0;
  while (core_cycles - start < FRAME_CYCLES) begin
    int unsigned admitted = 0;
    logic [31:0] data;
    for (int unsigned s = 0; s < STREAMS; s++) begin
      int frame = frame_number(s, 0);
      if (frame < 0 || frames[frame].lane != 0) continue;
      read_reg(stream_reg(s, SC_FRAMES_IN), data);
      admitted += 32'(data);
    end
    if (admitted >= count) begin
      ok = 1'b1;
      break;
    end
    repeat (200) @(posedge clk);
  end
  if (!ok) tb_error($sformatf("the memory streams never had %0d frames admitted", count));
endtask

// every stream and both lanes at full load with frames that take many
// iterations, so satellite frames find no slot and memory frames wait;
// each missing satellite frame must be one NO_SLOT or QUOTA drop that
// spent its index
task automatic test_random_full();
  bit ok;
  bit ok_memory;
  bit ok_sat;
  string case_name = $sformatf("top_random_full_%s", STREAMS == 8 ? "large" : "small");
  int unsigned no_slot_total = 0;
  int unsigned drop_total = 0;
  int unsigned waited;
  int unsigned taken[$];
  logic [31:0] no_slot;
  logic [31:0] quota;
  start_case(case_name, 8, ok);
  if (!ok) return;
  u_mem.set_random(60, 1, 80, 1'b1);
  u_axil.max_delay = 3;
  u_sat.max_gap = 0;
  foreach (frames[n]) begin
    if (frames[n].lane == 1) u_score.expect_optional(frames[n].stream, frames[n].index);
    else u_score.expect_record(frames[n].stream, frames[n].index);
  end
  cell_read_first.delete();
  cell_read_last.delete();
  desc_posted_at.delete();
  cell_reads_watched = 1'b1;
  clear_port_times();
  port_times_watched = 1'b1;
  periph_offering = 1'b1;
  fork
    begin
      // The satellite lane starts once the memory lane holds all but one
      // slot. Otherwise a satellite stream takes two of the three slots of
      // the small build at once and each later frame finds it at its
      // quota, so none is dropped as NO_SLOT.
      fork
        offer_lane(0, ok_memory);
        begin
          wait_memory_admitted(SLOTS - 1, ok_sat);
          if (ok_sat) offer_lane(1, ok_sat);
        end
      join
      if (ok_sat) wait_sat_sent(32'(FRAME_CYCLES) * 40, ok_sat);
      periph_offering = 1'b0;
    end
    collect_while(FRAME_CYCLES * frames.size(), ok);
  join
  cell_reads_watched = 1'b0;
  if (!ok || !ok_memory || !ok_sat) begin
    for (int unsigned s = 0; s < STREAMS; s++) report_stream(s);
    return;
  end
  wait_idle(4000, ok);
  for (int unsigned s = 0; s < STREAMS; s++) begin
    if (out_size[s] != 0) drain_stream(s, 1'b1);
    u_score.close_optional(s);
  end
  port_times_watched = 1'b0;

  for (int unsigned s = 0; s < STREAMS; s++) begin
    int unsigned skipped = u_score.optional_skipped[s];
    if (frames_of(s) == 0) continue;
    read_reg(stream_reg(s, SC_DROPS + 4 * DROP_NO_SLOT), no_slot);
    read_reg(stream_reg(s, SC_DROPS + 4 * DROP_QUOTA), quota);
    tb_info($sformatf(
            "stream %0d: %0d of %0d frames missing, NO_SLOT %0d, QUOTA %0d",
            s,
            skipped,
            frames_of(
                s
            ),
            no_slot,
            quota
            ));
    check_drop_causes(s, skipped, no_slot, quota);
    for (int unsigned cause = DROP_UNMAPPED; cause < DROP_CAUSES; cause++) begin
      u_axil.reg_check(stream_reg(s, SC_DROPS + 4 * cause), 0);
    end
    no_slot_total += 32'(no_slot);
    drop_total += 32'(no_slot) + 32'(quota);
    u_axil.reg_check(stream_reg(s, SC_FRAMES_IN), frames_of(s) - skipped);
    u_axil.reg_check(stream_reg(s, SC_NEXT_INDEX), frames_of(s), 32'hFFFF);
    u_axil.reg_check(stream_reg(s, SC_OUT_WR), out_rd[s]);
    taken = u_score.taken[s];
    check_record_totals(s, taken);
  end
  if (drop_total != 0) begin
    u_axil.reg_check(REG_ERR_CAUSE, 32'h1 << ERRB_SAT_DROP, 32'h1 << ERRB_SAT_DROP);
  end

  // the case must reach a full pool
  tb_check(no_slot_total != 0, "no satellite frame was dropped for want of a slot");
  count_slot_waits(waited);
  tb_check(waited != 0, "no memory frame waited for a slot");
  tb_info($sformatf(
          "memory: %0d read bursts, %0d write bursts", u_mem.read_bursts, u_mem.write_bursts));
  tb_check(u_sat.cells_lost == 0, "satellite cells presented while tready was low");
endtask

// descriptor errors

// memory frames whose descriptor gives a wrong cell count or names a code
// slot with an invalid header are admitted without a cell read and end
// with CELL_COUNT and CODE_INVALID, which have no ERR_CAUSE bit; frames
// with both end with CODE_INVALID, and the frames around them and a
// satellite stream run on
task automatic test_frame_errors();
  bit ok;
  bit ok_memory;
  bit ok_sat;
  int memory[$];
  int unsigned indices[$];
  int unsigned error_frames = 0;
  int unsigned invalid_miscounted = 0;
  int unsigned good_cells[int unsigned];
  int unsigned rises_before;
  logic [31:0] status1;
  start_case("top_frame_errors", 8, ok);
  if (!ok) return;
  pick_frames(0, frames_of(0), memory, ok);
  if (!ok) return;
  foreach (memory[n]) begin
    status1 = expected_word(0, frames[memory[n]].index, 1);
    if (status1[19:16] == 4'd3 || status1[19:16] == 4'd4) error_frames++;
    indices.push_back(frames[memory[n]].index);
  end
  tb_check(error_frames >= 2 && error_frames < memory.size(),
           "case top_frame_errors needs CELL_COUNT or CODE_INVALID frames and good ones");
  foreach (memory[n]) begin
    status1 = expected_word(0, frames[memory[n]].index, 1);
    if (status1[19:16] == 4'd0) good_cells[frames[memory[n]].table_set] = frames[memory[n]].cells;
  end
  foreach (memory[n]) begin
    status1 = expected_word(0, frames[memory[n]].index, 1);
    if (status1[19:16] == 4'd4 && good_cells.exists(
            frames[memory[n]].table_set
        ) && good_cells[frames[memory[n]].table_set] != frames[memory[n]].cells) begin
      invalid_miscounted++;
    end
  end
  tb_check(invalid_miscounted != 0,
           "case top_frame_errors needs a CODE_INVALID frame whose cell count is also wrong");

  // any cause bit would raise irq_error
  u_axil.reg_write(REG_ERR_ENABLE, 32'h7F);
  rises_before = u_irq.error_rises;
  cell_read_first.delete();
  cell_read_last.delete();
  cell_reads_watched = 1'b1;
  expect_all();
  fork
    offer_lane(0, ok_memory);
    offer_lane(1, ok_sat);
  join
  if (!ok_memory || !ok_sat) return;
  collect_or_report(FRAME_CYCLES * frames.size(), ok);
  cell_reads_watched = 1'b0;
  if (!ok) return;
  wait_idle(400, ok);

  // cells are read for the good frames only
  foreach (memory[n]) begin
    status1 = expected_word(0, frames[memory[n]].index, 1);
    if (status1[19:16] == 4'd0) begin
      tb_check(cell_read_first.exists(memory[n]), $sformatf(
               "memory frame %0d: no cell read", memory[n]));
    end else begin
      tb_check(!cell_read_first.exists(memory[n]), $sformatf(
               "memory frame %0d with error %0d: its cells were read", memory[n], status1[19:16]));
    end
  end

  // counters from the model's records, no drop, no error cause
  check_record_totals(0, indices);
  u_axil.reg_check(stream_reg(0, SC_FRAMES_IN), frames_of(0));
  u_axil.reg_check(stream_reg(0, SC_NEXT_INDEX), frames_of(0), 32'hFFFF);
  u_axil.reg_check(stream_reg(0, SC_DESC_RD), desc_wr[0], 32'hFFFF);
  u_axil.reg_check(stream_reg(0, SC_STATUS), 32'h1, 32'h3);
  check_stream_counts(1, frames_of(1), frames_of(1));
  for (int unsigned s = 0; s < 2; s++) begin
    for (int unsigned cause = 0; cause < DROP_CAUSES; cause++) begin
      u_axil.reg_check(stream_reg(s, SC_DROPS + 4 * cause), 0);
    end
    check_stream_interrupt(s);
  end
  u_axil.reg_check(REG_ERR_CAUSE, 0);
  u_axil.reg_check(REG_REFUSED_WRITES, 0);
  tb_check_eq(64'(irq_error), 0, "irq_error after CELL_COUNT and CODE_INVALID");
  tb_check_eq(64'(u_irq.error_rises - rises_before), 0, "irq_error rises");

  // no bank the frames used, the invalid slot's included, keeps an
  // in-flight count once they are out
  foreach (memory[n]) begin
    for (int unsigned bank = 0; bank < 2; bank++) begin
      u_axil.reg_check(code_inflight_reg(frames[memory[n]].code_slot, bank), 0);
      u_axil.reg_check(table_inflight_reg(frames[memory[n]].table_set, bank), 0);
    end
  end
  tb_check(u_sat.cells_lost == 0, "satellite cells presented while tready was low");
endtask

// satellite frames that the model's MODCOD map drops: frame number, code
// slot and table set the map entry names and drop cause, from drops.txt
typedef struct {
  int unsigned frame;
  int unsigned code_slot;
  int unsigned table_set;
  int unsigned cause;
} map_drop_t;

task automatic read_map_drops(output map_drop_t drops[$], output bit ok);
  string file_name = {case_dir, "/drops.txt"};
  int fd;
  string line;
  map_drop_t drop;
  int unsigned stream;
  int unsigned index;
  int unsigned modcod;
  drops.delete();
  ok = 1'b0;
  open_vectors(file_name, fd);
  if (fd == 0) return;
  while (!$feof(
      fd
  )) begin
    line = "";
    void'($fgets(line, fd));
    if (line.len() < 2 || line.substr(0, 0) == "#") continue;
    if ($sscanf(
            line,
            "%d %d %d %d %d %d %d",
            drop.frame,
            stream,
            index,
            modcod,
            drop.code_slot,
            drop.table_set,
            drop.cause
        ) != 7 || drop.frame >= frames.size() || frames[drop.frame].stream != stream ||
            frames[drop.frame].index != index || frames[drop.frame].modcod != modcod) begin
      tb_error($sformatf("%s: line '%s' does not match the frame list", file_name, line));
      $fclose(fd);
      return;
    end
    drops.push_back(drop);
  end
  $fclose(fd);
  ok = 1'b1;
endtask

// satellite frames through a MODCOD map entry that is valid but names a
// code slot whose header was never written: each is dropped as UNMAPPED
// with its index spent, raises ERR_CAUSE.SAT_DROP and no completion, and
// the frames before and after it come through
task automatic test_sat_drop_unmapped();
  bit ok;
  map_drop_t drops[$];
  bit dropped[int unsigned];
  int unsigned cause_of[int unsigned];
  int unsigned slot_of[int unsigned];
  int unsigned set_of[int unsigned];
  int unsigned indices[$];
  int unsigned expected_drops[DROP_CAUSES];
  int unsigned admitted = 0;
  int unsigned drops_seen = 0;
  int unsigned error_rises_before;
  int unsigned stream_rises_before;
  int unsigned stream = 1;
  logic [31:0] out_wr;
  logic [31:0] frames_in;
  start_case("top_sat_unmapped", 8, ok);
  if (!ok) return;
  read_map_drops(drops, ok);
  if (!ok) return;
  foreach (drops[n]) begin
    dropped[drops[n].frame]  = 1'b1;
    cause_of[drops[n].frame] = drops[n].cause;
    slot_of[drops[n].frame]  = drops[n].code_slot;
    set_of[drops[n].frame]   = drops[n].table_set;
  end
  foreach (expected_drops[c]) expected_drops[c] = 0;
  foreach (frames[n]) begin
    if (frames[n].stream != stream || frames[n].lane != 1) begin
      tb_error("case top_sat_unmapped holds satellite frames of stream 1 only");
      return;
    end
  end
  tb_check(drops.size() != 0 && !dropped.exists(0) && !dropped.exists(frames.size() - 1),
           "case top_sat_unmapped needs a dropped frame between admitted ones");
  foreach (drops[n]) begin
    tb_check(drops[n].cause == DROP_UNMAPPED, $sformatf(
             "frame %0d: the model gives drop cause %0d", drops[n].frame, drops[n].cause));
  end

  // any cause bit would raise irq_error
  u_axil.reg_write(REG_ERR_ENABLE, 32'h7F);
  error_rises_before = u_irq.error_rises;
  foreach (frames[n]) begin
    if (!dropped.exists(n)) begin
      u_score.expect_record(stream, frames[n].index);
      indices.push_back(frames[n].index);
      post_sat_frame(n, 0, 0, ok);
      if (!ok) return;
      collect_or_report(FRAME_CYCLES, ok);
      if (!ok) return;
      admitted++;
      continue;
    end

    // the drop: no admission, no record, no completion, its index spent
    wait_stream_idle(stream, 400, ok);
    u_axil.reg_write(stream_reg(stream, SC_IRQ_STATUS), 32'h1);
    repeat (4) @(posedge clk);
    stream_rises_before = u_irq.stream_rises[stream];
    read_reg(stream_reg(stream, SC_OUT_WR), out_wr);
    tb_check_eq(64'(irq_error), 64'(drops_seen != 0), "irq_error before the drop");
    post_sat_frame(n, 0, 0, ok);
    if (!ok) return;
    wait_sat_sent(32'(FRAME_CYCLES), ok);
    if (!ok) return;
    expected_drops[cause_of[n]]++;
    drops_seen++;
    wait_drop(stream, cause_of[n], expected_drops[cause_of[n]], ok);
    if (!ok) return;
    repeat (200) @(posedge clk);
    u_axil.reg_check(stream_reg(stream, SC_NEXT_INDEX), frames[n].index + 1, 32'hFFFF);
    u_axil.reg_check(stream_reg(stream, SC_FRAMES_IN), admitted);
    u_axil.reg_check(stream_reg(stream, SC_OUT_WR), out_wr);
    u_axil.reg_check(stream_reg(stream, SC_IRQ_STATUS), 32'h0);
    tb_check_eq(64'(u_irq.stream_rises[stream] - stream_rises_before), 0,
                "irq_stream rises for a dropped frame");
    u_axil.reg_check(REG_ERR_CAUSE, 32'h1 << ERRB_SAT_DROP);
    tb_check_eq(64'(irq_error), 1, "irq_error with ERR_CAUSE.SAT_DROP enabled");
    for (int unsigned bank = 0; bank < 2; bank++) begin
      u_axil.reg_check(code_inflight_reg(slot_of[n], bank), 0);
      u_axil.reg_check(table_inflight_reg(set_of[n], bank), 0);
    end
  end
  wait_idle(400, ok);

  // indices around the gap, counters from the model's records and drops
  tb_check_eq(64'(u_irq.error_rises - error_rises_before), 1, "irq_error rises");
  check_record_totals(stream, indices);
  read_reg(stream_reg(stream, SC_FRAMES_IN), frames_in);
  tb_check_eq(64'(frames_in), 64'(admitted), "FRAMES_IN");
  tb_info($sformatf(
          "stream %0d: %0d frames admitted, %0d dropped by the map", stream, frames_in, drops_seen
          ));
  u_axil.reg_check(stream_reg(stream, SC_NEXT_INDEX), frames_of(stream), 32'hFFFF);
  check_drops(stream, expected_drops);
  check_stream_interrupt(stream);
  u_axil.reg_check(REG_REFUSED_WRITES, 0);

  // ERR_CAUSE is write-one-to-clear and takes irq_error down with it
  u_axil.reg_write(REG_ERR_CAUSE, 32'h1 << ERRB_SAT_DROP);
  u_axil.reg_check(REG_ERR_CAUSE, 0);
  repeat (4) @(posedge clk);
  tb_check_eq(64'(irq_error), 0, "irq_error after ERR_CAUSE cleared");
  tb_check(u_sat.cells_lost == 0, "satellite cells presented while tready was low");
endtask

// satellite loss accounting

// the core clock stops while the satellite port sends: the first frame
// fills the FIFO and loses its tail, and the frame starts of two more
// frames, of both streams, are lost behind it; each of the three is counted
// as OVERFLOW and spends its index
task automatic test_sat_overflow_loss();
  bit ok;
  int first [$];
  int second[$];
  start_case("top_sat", 8, ok);
  if (!ok) return;
  pick_frames(1, 3, second, ok);
  if (!ok) return;
  pick_frames(0, 2, first, ok);
  if (!ok) return;
  repeat (100) @(posedge clk);

  @(negedge clk);
  core_clock_held = 1'b1;
  post_sat_frame(second[0], 0, 0, ok);
  post_sat_frame(second[1], 8, 0, ok);
  post_sat_frame(first[0], 8, 0, ok);
  u_sat.wait_idle(100000, ok);
  tb_check(ok, "satellite source did not finish with the core clock stopped");
  repeat (8) @(posedge sat_clk);
  core_clock_held = 1'b0;

  wait_drop(1, DROP_OVERFLOW, 2, ok);
  wait_drop(0, DROP_OVERFLOW, 1, ok);
  u_axil.reg_check(stream_reg(1, SC_NEXT_INDEX), frames[second[1]].index + 1, 32'hFFFF);
  u_axil.reg_check(stream_reg(0, SC_NEXT_INDEX), frames[first[0]].index + 1, 32'hFFFF);
  u_axil.reg_check(REG_ERR_CAUSE, 32'h1 << ERRB_SAT_DROP, 32'h1 << ERRB_SAT_DROP);

  // the next frames pass with the following indices
  u_score.expect_record(1, frames[second[2]].index);
  u_score.expect_record(0, frames[first[1]].index);
  post_sat_frame(second[2], 0, 20, ok);
  post_sat_frame(first[1], 0, 20, ok);
  collect_or_report(FRAME_CYCLES * 2, ok);
  if (!ok) return;
  for (int unsigned s = 0; s < 2; s++) begin
    u_axil.reg_check(stream_reg(s, SC_FRAMES_OUT), 1);
    for (int unsigned cause = 0; cause < DROP_CAUSES; cause++) begin
      u_axil.reg_check(stream_reg(s, SC_DROPS + 4 * cause),
                       cause == DROP_OVERFLOW ? (s == 1 ? 2 : 1) : 0);
    end
  end
  tb_check(u_sat.cells_lost == 0, "satellite cells presented while tready was low");
  wait_idle(400, ok);
endtask

// an expected record of the case moved to a later index of its stream,
// for frames that follow indices spent by drops the model does not list
function automatic void expect_moved(int unsigned stream, int unsigned index, int unsigned offset);
  int unsigned moved = (index + offset) & 'hFFFF;
  cell_queue_t words;
  words = u_score.expected[u_score.key(stream, index)];
  words[0][15:0] = 16'(moved);
  u_score.expected.delete(u_score.key(stream, index));
  u_score.expected[u_score.key(stream, moved)] = words;
  u_score.expect_record(stream, moved);
endfunction

// one-cell frames of an unmapped MODCOD at the port's rate, over every
// stream field in turn; returns once each stream's UNMAPPED and OVERFLOW
// drops add up to the frames it was sent, and the core cycles that took
localparam int unsigned UNMAPPED_MODCOD = 100;

task automatic sat_unmapped_burst(
    input int unsigned count, ref int unsigned sent[STREAMS], ref int unsigned unmapped[STREAMS],
    ref int unsigned overflow[STREAMS], output longint unsigned cycles, output bit ok);
  longint unsigned start = core_cycles;
  logic [31:0] value;
  for (int unsigned n = 0; n < count; n++) begin
    u_sat.push_cell(32'(n), u_sat.sideband(1'b1, UNMAPPED_MODCOD, n % STREAMS), 0);
    sent[n%STREAMS]++;
  end
  wait_sat_sent(2 * count + 1000, ok);
  if (!ok) return;
  // the FIFO drains at its own pace after the port is done
  for (int unsigned s = 0; s < STREAMS; s++) begin
    ok = 1'b0;
    for (int unsigned tries = 0; tries < 1000 && !ok; tries++) begin
      read_reg(stream_reg(s, SC_DROPS + 4 * DROP_UNMAPPED), value);
      unmapped[s] = value;
      read_reg(stream_reg(s, SC_DROPS + 4 * DROP_OVERFLOW), value);
      overflow[s] = value;
      ok = unmapped[s] + overflow[s] >= sent[s];
      if (!ok) repeat (200) @(posedge clk);
    end
    tb_check_eq(64'(unmapped[s]) + 64'(overflow[s]), 64'(sent[s]), $sformatf(
                "stream %0d: UNMAPPED and OVERFLOW drops of %0d frames sent", s, sent[s]));
    tb_info($sformatf(
            "stream %0d: %0d frames sent, %0d UNMAPPED, %0d OVERFLOW",
            s,
            sent[s],
            unmapped[s],
            overflow[s]
            ));
  end
  cycles = core_cycles - start;
endtask

// dropped one-cell frames back to back fill the FIFO with the core clock at
// its rate: a burst shorter than the FIFO loses nothing, and in a long one
// each frame is one UNMAPPED or OVERFLOW drop of its stream with its index
// spent; the case's frames then decode with the indices after them
task automatic test_sat_overflow_rate();
  localparam int unsigned SHORT_BURST = 2000;
  localparam int unsigned LONG_BURST = 20000;
  bit ok;
  int unsigned sent[STREAMS];
  int unsigned unmapped[STREAMS];
  int unsigned overflow[STREAMS];
  int unsigned overflow_total = 0;
  int unsigned expected_drops[DROP_CAUSES];
  longint unsigned cycles;
  start_case("top_sat", 8, ok);
  if (!ok) return;
  u_axil.reg_check(modcod_reg(UNMAPPED_MODCOD), 0);
  repeat (100) @(posedge clk);
  foreach (sent[s]) sent[s] = 0;

  sat_unmapped_burst(SHORT_BURST, sent, unmapped, overflow, cycles, ok);
  if (!ok) return;
  foreach (overflow[s])
    tb_check_eq(64'(overflow[s]), 0, "OVERFLOW drops of a burst the FIFO holds");
  tb_info($sformatf(
          "DROP RATE %0d dropped frame starts in %0d core cycles, %.2f cycles each",
          SHORT_BURST,
          cycles,
          real'(cycles) / real'(SHORT_BURST)
          ));

  sat_unmapped_burst(LONG_BURST, sent, unmapped, overflow, cycles, ok);
  if (!ok) return;
  foreach (overflow[s]) overflow_total += overflow[s];
  tb_check(overflow_total != 0, "the FIFO never overflowed");
  for (int unsigned s = 0; s < STREAMS; s++) begin
    foreach (expected_drops[c]) expected_drops[c] = 0;
    expected_drops[DROP_UNMAPPED] = unmapped[s];
    expected_drops[DROP_OVERFLOW] = overflow[s];
    check_drops(s, expected_drops);
    u_axil.reg_check(stream_reg(s, SC_NEXT_INDEX), sent[s], 32'hFFFF);
    u_axil.reg_check(stream_reg(s, SC_FRAMES_IN), 0);
  end
  u_axil.reg_check(REG_ERR_CAUSE, 32'h1 << ERRB_SAT_DROP,
                   (32'h1 << ERRB_SAT_DROP) | (32'h1 << ERRB_SAT_PROTOCOL));

  // the case's frames follow on the spent indices
  foreach (frames[n]) expect_moved(frames[n].stream, frames[n].index, sent[frames[n].stream]);
  foreach (frames[n]) begin
    post_sat_frame(n, 0, 0, ok);
    if (!ok) return;
  end
  collect_or_report(FRAME_CYCLES * frames.size(), ok);
  if (!ok) return;
  for (int unsigned s = 0; s < STREAMS; s++) begin
    foreach (expected_drops[c]) expected_drops[c] = 0;
    expected_drops[DROP_UNMAPPED] = unmapped[s];
    expected_drops[DROP_OVERFLOW] = overflow[s];
    check_drops(s, expected_drops);
    u_axil.reg_check(stream_reg(s, SC_NEXT_INDEX), sent[s] + frames_of(s), 32'hFFFF);
    u_axil.reg_check(stream_reg(s, SC_FRAMES_IN), frames_of(s));
    u_axil.reg_check(stream_reg(s, SC_FRAMES_OUT), frames_of(s));
  end
  tb_check(u_sat.cells_lost == 0, "satellite cells presented while tready was low");
  wait_idle(400, ok);
endtask

task automatic run_periph_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "pause_flush": test_pause_flush();
    "bypass": test_bypass();
    "readback": test_readback();
    "irq_coalesce": test_irq_coalesce();
    "stats": test_stats();
    "error_irq": test_error_irq();
    "frame_errors": test_frame_errors();
    "sat_drop_unmapped": test_sat_drop_unmapped();
    "random_a": test_random("a");
    "random_b": test_random("b");
    "random_c": test_random("c");
    "random_full": test_random_full();
    "powerup_a", "powerup_b", "powerup_c": test_case_frames("top_mixed");
    "sat_overflow_loss": test_sat_overflow_loss();
    "sat_overflow_rate": test_sat_overflow_rate();
    default: found = 1'b0;
  endcase
endtask
