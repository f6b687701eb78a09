// shared test environment, included in tb

typedef struct {
  int unsigned stream;
  int unsigned lane;
  int unsigned index;
  int unsigned modcod;
  int unsigned code_slot;
  int unsigned table_set;
  int unsigned noise_scale;
  int unsigned cells;
} frame_info_t;

typedef logic [31:0] cell_queue_t[$];

string vector_root;
string dump_dir;
string case_dir;
frame_info_t frames[$];
// table-set word 0 (MOD) of each frame
logic [31:0] frame_mode[$];

// software view of each stream's rings
int unsigned desc_size[STREAMS];
int unsigned desc_wr[STREAMS];
int unsigned out_size[STREAMS];
int unsigned out_rd[STREAMS];
int unsigned records_seen[STREAMS];
// ring positions whose record write is made to fail
bit lost_position[STREAMS][int unsigned];
// core cycle at which each memory frame's descriptor was handed over
longint unsigned desc_posted_at[int unsigned];

localparam logic [AXI_ADDR_W-1:0] DESC_AREA = 40'h01_0000_0000;
localparam logic [AXI_ADDR_W-1:0] CELL_AREA = 40'h02_0000_0000;
localparam logic [AXI_ADDR_W-1:0] OUT_AREA = 40'h83_0000_0000;
localparam logic [AXI_ADDR_W-1:0] STREAM_STRIDE = 40'h00_0100_0000;
localparam logic [AXI_ADDR_W-1:0] CELL_BUFFER_STRIDE = 40'h00_0002_0000;

function automatic logic [AXI_ADDR_W-1:0] desc_ring_base(int unsigned stream);
  return DESC_AREA + STREAM_STRIDE * stream;
endfunction

function automatic logic [AXI_ADDR_W-1:0] cell_buffer_base(int unsigned frame);
  return CELL_AREA + CELL_BUFFER_STRIDE * frame;
endfunction

function automatic logic [AXI_ADDR_W-1:0] out_ring_base(int unsigned stream);
  return OUT_AREA + STREAM_STRIDE * stream;
endfunction

// resets

// asserts a reset at a random point inside a cycle, so assertion is
// asynchronous to the clock
task automatic core_reset_pulse(input int unsigned cycles);
  #($urandom_range(2 * CORE_HALF_PS - 1, 1));
  rst_n = 1'b0;
  repeat (cycles) @(posedge clk);
  #($urandom_range(2 * CORE_HALF_PS - 2, 1));
  rst_n = 1'b1;
endtask

task automatic sat_reset_pulse(input int unsigned cycles);
  #($urandom_range(2 * SAT_HALF_PS - 1, 1));
  sat_rst_n = 1'b0;
  repeat (cycles) @(posedge sat_clk);
  #($urandom_range(2 * SAT_HALF_PS - 2, 1));
  sat_rst_n = 1'b1;
endtask

// the first edge of each reset input comes after time 0, so every
// asynchronous reset sees it
task automatic power_on_reset();
  if ($time == 0) #1;
  rst_n = 1'b0;
  sat_rst_n = 1'b0;
  repeat (10) @(posedge clk);
  #($urandom_range(2 * CORE_HALF_PS - 2, 1));
  sat_rst_n = 1'b1;
  #($urandom_range(2 * CORE_HALF_PS - 2, 1));
  rst_n = 1'b1;
  repeat (4) @(posedge clk);
  repeat (4) @(posedge sat_clk);
  for (int unsigned s = 0; s < STREAMS; s++) begin
    desc_size[s] = 0;
    desc_wr[s] = 0;
    out_size[s] = 0;
    out_rd[s] = 0;
    records_seen[s] = 0;
  end
endtask

// vector files

task automatic open_vectors(input string file_name, output int fd);
  fd = $fopen(file_name, "r");
  if (fd == 0) tb_error($sformatf("missing vector file %s", file_name));
endtask

task automatic apply_register_script(input string file_name, output bit ok);
  int fd;
  string line;
  logic [31:0] addr;
  logic [31:0] data;
  int unsigned writes = 0;
  int unsigned errors_before = error_count;
  ok = 1'b0;
  open_vectors(file_name, fd);
  if (fd == 0) return;
  while (!$feof(
      fd
  )) begin
    line = "";
    void'($fgets(line, fd));
    if (line.len() < 2 || line.substr(0, 0) == "#") continue;
    if ($sscanf(line, "%h %h", addr, data) != 2) begin
      tb_error($sformatf("%s: unparsed line '%s'", file_name, line));
      $fclose(fd);
      return;
    end
    u_axil.reg_write(addr, data, RESP_OKAY);
    writes++;
  end
  $fclose(fd);
  ok = writes != 0 && error_count == errors_before;
  if (writes == 0) tb_error($sformatf("%s holds no register writes", file_name));
endtask

task automatic read_frame_list(input string file_name, output bit ok);
  int fd;
  string line;
  frame_info_t frame;
  ok = 1'b0;
  frames.delete();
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
            "%d %d %d %d %d %d %d %d",
            frame.stream,
            frame.lane,
            frame.index,
            frame.modcod,
            frame.code_slot,
            frame.table_set,
            frame.noise_scale,
            frame.cells
        ) != 8) begin
      tb_error($sformatf("%s: unparsed line '%s'", file_name, line));
      $fclose(fd);
      return;
    end
    if (frame.stream >= STREAMS) begin
      tb_error($sformatf(
               "%s: stream %0d in a build of %0d streams", file_name, frame.stream, STREAMS));
      $fclose(fd);
      return;
    end
    frames.push_back(frame);
  end
  $fclose(fd);
  ok = frames.size() != 0;
  if (!ok) tb_error($sformatf("%s lists no frame", file_name));
endtask

task automatic read_cells(input int unsigned frame, output cell_queue_t cells, output bit ok);
  u_score.read_words($sformatf("%s/cells_%0d.txt", case_dir, frame), cells, ok);
  if (ok && cells.size() != frames[frame].cells) begin
    tb_error($sformatf(
             "frame %0d: %0d cells in file, %0d in the frame list",
             frame,
             cells.size(),
             frames[frame].cells
             ));
    ok = 1'b0;
  end
endtask

// the 64 words of a table set of the case, by its number in the case
task automatic read_table_set(input int unsigned set_number, output cell_queue_t words,
                              output bit ok);
  u_score.read_words($sformatf("%s/tables_%0d.txt", case_dir, set_number), words, ok);
  if (ok && words.size() != 64) begin
    tb_error($sformatf("table file of set %0d holds %0d words", set_number, words.size()));
    ok = 1'b0;
  end
endtask

// word 0 of each frame's table set, so tests and cover points know its
// demapper class and bits a cell
task automatic read_frame_modes(output bit ok);
  logic [31:0] mode_word[int unsigned];
  cell_queue_t words;
  ok = 1'b1;
  frame_mode.delete();
  foreach (frames[n]) begin
    if (!mode_word.exists(frames[n].table_set)) begin
      read_table_set(frames[n].table_set, words, ok);
      if (!ok) return;
      mode_word[frames[n].table_set] = words[0];
    end
    frame_mode.push_back(mode_word[frames[n].table_set]);
    u_score.set_class(frames[n].stream, frames[n].index, 32'(frame_mode[n][1:0]));
  end
endtask

// loads the frame list and every expected record, and applies the
// register script
task automatic load_case(input string name, output bit ok);
  ok = 1'b0;
  if (vector_root == "") begin
    tb_error("no +VECTORS folder given");
    return;
  end
  case_dir = {vector_root, "/", name};
  read_frame_list({case_dir, "/frames.txt"}, ok);
  if (!ok) return;
  u_score.reset_expectations();
  foreach (frames[n]) begin
    u_score.load_expected($sformatf("%s/expect_%0d.txt", case_dir, n), frames[n].stream,
                          frames[n].index, ok);
    if (!ok) return;
  end
  read_frame_modes(ok);
  if (!ok) return;
  apply_register_script({case_dir, "/regs.txt"}, ok);
  tb_info($sformatf("case %s: %0d frames", name, frames.size()));
endtask

// stream set-up

task automatic setup_out_ring(input int unsigned stream, input int unsigned records);
  logic [AXI_ADDR_W-1:0] base = out_ring_base(stream);
  u_mem.clear_range(base, longint'(records) * RECORD_BYTES);
  u_axil.reg_write(stream_reg(stream, SC_OUT_BASE_LO), base[31:0]);
  u_axil.reg_write(stream_reg(stream, SC_OUT_BASE_HI), 32'(base[39:32]));
  u_axil.reg_write(stream_reg(stream, SC_OUT_SIZE), records);
  u_axil.reg_write(stream_reg(stream, SC_OUT_RD), 0);
  out_size[stream] = records;
  out_rd[stream] = 0;
  records_seen[stream] = 0;
endtask

task automatic setup_memory_stream(input int unsigned stream, input int unsigned entries,
                                   input int unsigned records);
  logic [AXI_ADDR_W-1:0] base = desc_ring_base(stream);
  u_axil.reg_write(stream_reg(stream, SC_DESC_BASE_LO), base[31:0]);
  u_axil.reg_write(stream_reg(stream, SC_DESC_BASE_HI), 32'(base[39:32]));
  u_axil.reg_write(stream_reg(stream, SC_DESC_SIZE), entries);
  u_axil.reg_write(stream_reg(stream, SC_DESC_WR), 0);
  desc_size[stream] = entries;
  desc_wr[stream]   = 0;
  setup_out_ring(stream, records);
  u_axil.reg_write(stream_reg(stream, SC_CTRL), SCTRL_ENABLE);
endtask

task automatic setup_sat_stream(input int unsigned stream, input int unsigned records);
  setup_out_ring(stream, records);
  u_axil.reg_write(stream_reg(stream, SC_CTRL), SCTRL_ENABLE | SCTRL_SATELLITE);
endtask

task automatic enable_engine();
  u_axil.reg_write(REG_CTRL, 32'h1);
endtask

// the streams and sources named in the frame list
task automatic setup_case_streams(input int unsigned out_records);
  bit done[int unsigned];
  foreach (frames[n]) begin
    if (done.exists(frames[n].stream)) continue;
    done[frames[n].stream] = 1'b1;
    if (frames[n].lane == 0) setup_memory_stream(frames[n].stream, 8, out_records);
    else setup_sat_stream(frames[n].stream, out_records);
  end
endtask

// offering frames

task automatic post_memory_frame(input int unsigned frame, output bit ok);
  cell_queue_t cells;
  logic [AXI_ADDR_W-1:0] buffer = cell_buffer_base(frame);
  logic [AXI_ADDR_W-1:0] entry;
  int unsigned stream = frames[frame].stream;
  logic [31:0] rd;
  logic [1:0] resp;
  read_cells(frame, cells, ok);
  if (!ok) return;
  for (int unsigned n = 0; n < cells.size(); n += 4) begin
    logic [127:0] beat = '0;
    for (int unsigned k = 0; k < 4 && n + k < cells.size(); k++) beat[32*k+:32] = cells[n+k];
    u_mem.write_beat(buffer + AXI_ADDR_W'(4 * n), beat);
  end

  // wait for ring space
  ok = 1'b0;
  for (int unsigned tries = 0; tries < 100000; tries++) begin
    u_axil.reg_read(stream_reg(stream, SC_DESC_RD), rd, resp);
    if (resp === RESP_OKAY && (desc_wr[stream] + 1) % desc_size[stream] != 32'(rd[15:0])) begin
      ok = 1'b1;
      break;
    end
    repeat (64) @(posedge clk);
  end
  if (!ok) begin
    tb_error($sformatf("stream %0d descriptor ring never drained", stream));
    return;
  end

  entry = desc_ring_base(stream) + AXI_ADDR_W'(DESC_ENTRY_BYTES * desc_wr[stream]);
  u_mem.write_word(entry + 0, {buffer[31:4], 4'h0});
  u_mem.write_word(entry + 4, 32'(buffer[39:32]));
  u_mem.write_word(entry + 8, frames[frame].cells);
  u_mem.write_word(entry + 12,
                   32'(frames[frame].code_slot) | (32'(frames[frame].table_set) << 8)
                     | (32'(frames[frame].modcod) << 16));
  u_mem.write_word(entry + 16, frames[frame].noise_scale);
  u_mem.write_word(entry + 20, 0);
  u_mem.write_word(entry + 24, 0);
  u_mem.write_word(entry + 28, 0);
  desc_wr[stream] = (desc_wr[stream] + 1) % desc_size[stream];
  u_axil.reg_write(stream_reg(stream, SC_DESC_WR), desc_wr[stream]);
  desc_posted_at[frame] = core_cycles;
endtask

// queue a satellite frame; cell_limit 0 sends it whole
task automatic post_sat_frame(input int unsigned frame, input int unsigned cell_limit,
                              input int unsigned gap_before, output bit ok);
  cell_queue_t cells;
  read_cells(frame, cells, ok);
  if (!ok) return;
  u_sat.push_frame(cells, frames[frame].stream, frames[frame].modcod, cell_limit, gap_before);
endtask

task automatic post_frame(input int unsigned frame, output bit ok);
  if (frames[frame].lane == 0) post_memory_frame(frame, ok);
  else post_sat_frame(frame, 0, 0, ok);
endtask

// port times of satellite frame starts and of record writes, which bound
// the slots a stream holds when one of its satellite frames is dropped
bit port_times_watched = 1'b0;
longint unsigned sat_start_at[$];
longint unsigned write_first_at[STREAMS][int unsigned];
longint unsigned write_last_b_at[STREAMS][int unsigned];
int unsigned write_order[$];
longint unsigned record_first_aw[int unsigned];
longint unsigned record_last_b[int unsigned];
// cycle by which the n-th NO_SLOT or QUOTA drop of each stream was counted
longint unsigned slot_drop_seen_at[STREAMS][$];

always @(posedge sat_clk) begin
  if (port_times_watched && s_axis_tvalid && s_axis_tready && s_axis_tuser[0]) begin
    sat_start_at.push_back(core_cycles);
  end
end

// a write burst to an output ring by stream and position; responses come
// in request order
always @(posedge clk) begin
  if (port_times_watched && m_axi_awvalid && m_axi_awready && m_axi_awaddr >= OUT_AREA) begin
    automatic int unsigned stream = int'((m_axi_awaddr - OUT_AREA) / STREAM_STRIDE);
    automatic
    int unsigned
    position = int'((m_axi_awaddr - out_ring_base(
        stream
    )) / AXI_ADDR_W'(RECORD_BYTES));
    if (stream < STREAMS) begin
      write_order.push_back((stream << 16) | position);
      if (!write_first_at[stream].exists(position)) write_first_at[stream][position] = core_cycles;
    end
  end
  if (port_times_watched && m_axi_bvalid && m_axi_bready && write_order.size() != 0) begin
    automatic int unsigned tag = write_order.pop_front();
    write_last_b_at[tag>>16][tag&'hFFFF] = core_cycles;
  end
end

function automatic void clear_port_times();
  sat_start_at.delete();
  write_order.delete();
  record_first_aw.delete();
  record_last_b.delete();
  foreach (write_first_at[s]) write_first_at[s].delete();
  foreach (write_last_b_at[s]) write_last_b_at[s].delete();
  foreach (slot_drop_seen_at[s]) slot_drop_seen_at[s].delete();
endfunction

// reads the NO_SLOT and QUOTA counts of every satellite stream of the case
// and notes when each new drop was first seen
task automatic note_slot_drops();
  bit satellite[int unsigned];
  foreach (frames[n]) if (frames[n].lane == 1) satellite[frames[n].stream] = 1'b1;
  foreach (satellite[s]) begin
    logic [31:0] no_slot;
    logic [31:0] quota;
    logic [1:0] resp[2];
    u_axil.reg_read(stream_reg(s, SC_DROPS + 4 * DROP_NO_SLOT), no_slot, resp[0]);
    u_axil.reg_read(stream_reg(s, SC_DROPS + 4 * DROP_QUOTA), quota, resp[1]);
    if (resp[0] !== RESP_OKAY || resp[1] !== RESP_OKAY) begin
      tb_error($sformatf("stream %0d drop counter read failed", s));
      continue;
    end
    while (64'(slot_drop_seen_at[s].size()) < 64'(no_slot) + 64'(quota)) begin
      slot_drop_seen_at[s].push_back(core_cycles);
    end
  end
endtask

// the times of a record move from its ring position to its index when it
// is taken, so the position can serve the next record
function automatic void note_record_times(int unsigned stream, int unsigned position,
                                          int unsigned index);
  int unsigned key = u_score.key(stream, index);
  if (!port_times_watched) return;
  if (write_first_at[stream].exists(position))
    record_first_aw[key] = write_first_at[stream][position];
  if (write_last_b_at[stream].exists(position))
    record_last_b[key] = write_last_b_at[stream][position];
  write_first_at[stream].delete(position);
  write_last_b_at[stream].delete(position);
endfunction

// collecting records

// the payload bit count in status word 2 gives the beats written
function automatic int unsigned record_beats(logic [31:0] status2);
  int unsigned bits = int'(status2[16:0]);
  return (16 + (bits + 7) / 8 + 15) / 16;
endfunction

task automatic take_record(input int unsigned stream, input int unsigned position);
  logic [AXI_ADDR_W-1:0] base = out_ring_base(stream) + AXI_ADDR_W'(RECORD_BYTES) * position;
  logic [31:0] words[$];
  int unsigned beats;
  bit beyond = 1'b0;
  beats = record_beats(u_mem.read_word(base + 8));
  if ($isunknown(u_mem.read_word(base))) begin
    tb_error($sformatf("stream %0d record %0d: status never written", stream, position));
  end
  for (int unsigned n = 0; n < 4 * beats; n++) words.push_back(u_mem.read_word(base + 4 * n));
  for (int unsigned b = beats; b < RECORD_BYTES / 16; b++) begin
    if (u_mem.written(base + AXI_ADDR_W'(16 * b))) beyond = 1'b1;
  end
  u_score.check_record(stream, words, beyond);
  note_record_times(stream, position, 32'(words[0][15:0]));
  u_mem.clear_range(base, longint'(RECORD_BYTES));
  records_seen[stream]++;
endtask

// take every new record of one stream and hand the ring entries back
task automatic drain_stream(input int unsigned stream, input bit release_ring);
  logic [31:0] wr;
  logic [ 1:0] resp;
  u_axil.reg_read(stream_reg(stream, SC_OUT_WR), wr, resp);
  if (resp !== RESP_OKAY) begin
    tb_error($sformatf("stream %0d OUT_WR read failed", stream));
    return;
  end
  if (32'(wr[15:0]) >= out_size[stream] && out_size[stream] != 0) begin
    tb_error($sformatf(
             "stream %0d OUT_WR %0d outside a ring of %0d", stream, wr[15:0], out_size[stream]));
    return;
  end
  while (out_rd[stream] != 32'(wr[15:0])) begin
    if (lost_position[stream].exists(out_rd[stream])) begin
      logic [AXI_ADDR_W-1:0] base = out_ring_base(
          stream
      ) + AXI_ADDR_W'(RECORD_BYTES) * out_rd[stream];
      tb_check(!u_mem.written(base), $sformatf(
               "stream %0d: lost record %0d was written", stream, out_rd[stream]));
      lost_position[stream].delete(out_rd[stream]);
      u_score.skip_lost(stream);
    end else begin
      take_record(stream, out_rd[stream]);
    end
    out_rd[stream] = (out_rd[stream] + 1) % out_size[stream];
    if (release_ring) u_axil.reg_write(stream_reg(stream, SC_OUT_RD), out_rd[stream]);
  end
endtask

// wait until every expected record has arrived
task automatic collect_all(input longint unsigned max_cycles, output bit ok);
  longint unsigned start = core_cycles;
  ok = 1'b0;
  while (core_cycles - start < max_cycles) begin
    for (int unsigned s = 0; s < STREAMS; s++) begin
      if (out_size[s] != 0) drain_stream(s, 1'b1);
    end
    if (u_score.outstanding_total() == 0) begin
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

// the counters of a stream after its traffic is done
task automatic check_stream_counts(input int unsigned stream, input int unsigned frames_in,
                                   input int unsigned frames_out);
  u_axil.reg_check(stream_reg(stream, SC_FRAMES_IN), frames_in);
  u_axil.reg_check(stream_reg(stream, SC_FRAMES_OUT), frames_out);
  u_axil.reg_check(stream_reg(stream, SC_OUT_WR), out_rd[stream]);
endtask

task automatic wait_idle(input int unsigned max_reads, output bit ok);
  u_axil.reg_poll(REG_STATUS, 32'h1, 32'h1, max_reads, ok);
  if (!ok) tb_error("STATUS.IDLE never read 1");
endtask
