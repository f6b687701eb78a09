// last passes of a code whose final layer leaves a circulant behind the
// LAST_IN_LAYER entry, included in tb

// a record is due RECORD_DUE_CYCLES after its frame's last cell read, or
// after the record of the frame whose cells came before, if later, plus
// PASS_CYCLES_PER_CIRCULANT for every circulant of the passes it runs
localparam longint unsigned RECORD_DUE_CYCLES = 3_700;
localparam longint unsigned PASS_CYCLES_PER_CIRCULANT = 10;

bit last_pass_watched = 1'b0;
// core cycle of each frame's last cell: the read request that covers the
// end of a memory frame's buffer, the last cell taken at the satellite port
longint unsigned last_cell_at[int unsigned];
int sat_timed_frame = -1;
int unsigned sat_timed_cells = 0;

always @(posedge clk) begin
  if (last_pass_watched && m_axi_arvalid && m_axi_arready && m_axi_araddr >= CELL_AREA &&
        m_axi_araddr < CELL_AREA + CELL_BUFFER_STRIDE * AXI_ADDR_W'(frames.size())) begin
    automatic int unsigned frame = int'((m_axi_araddr - CELL_AREA) / CELL_BUFFER_STRIDE);
    automatic logic [AXI_ADDR_W-1:0] burst_end = m_axi_araddr + 16 * (AXI_ADDR_W'(m_axi_arlen) + 1);
    if (burst_end >= cell_buffer_base(frame) + AXI_ADDR_W'(4 * frames[frame].cells)) begin
      last_cell_at[frame] = core_cycles;
    end
  end
end

always @(posedge sat_clk) begin
  if (last_pass_watched && s_axis_tvalid && s_axis_tready && sat_timed_frame >= 0) begin
    sat_timed_cells++;
    if (sat_timed_cells == frames[sat_timed_frame].cells)
      last_cell_at[sat_timed_frame] = core_cycles;
  end
end

task automatic start_last_pass_case(input string name, input longint unsigned max_cycles,
                                    output bit ok);
  watchdog_limit = core_cycles + max_cycles;
  start_case(name, 8, ok);
  if (!ok) return;
  last_cell_at.delete();
  sat_timed_frame = -1;
  clear_port_times();
  port_times_watched = 1'b1;
  last_pass_watched  = 1'b1;
endtask

// the cycles a frame's record may take: passes as the model counts them,
// each of all the circulants of its code slot
task automatic record_due(input int unsigned frame, output longint unsigned due, output bit ok);
  cell_queue_t header;
  cell_queue_t record;
  longint unsigned passes;
  u_score.read_words($sformatf("%s/code_%0d.txt", case_dir, frames[frame].code_slot), header, ok);
  if (!ok) return;
  u_score.read_words($sformatf("%s/expect_%0d.txt", case_dir, frame), record, ok);
  if (!ok) return;
  passes = longint'(record[1][7:0]);
  due = RECORD_DUE_CYCLES + passes * PASS_CYCLES_PER_CIRCULANT * longint'(header[1][30:16]);
endtask

// status word 1 of the model's record of a frame: ITERATIONS, STOP, ERROR
task automatic model_status(input int unsigned frame, output logic [31:0] status);
  cell_queue_t record;
  bit ok;
  u_score.read_words($sformatf("%s/expect_%0d.txt", case_dir, frame), record, ok);
  status = ok ? record[1] : '1;
endtask

function automatic longint unsigned record_done_at(int unsigned frame);
  int unsigned key = u_score.key(frames[frame].stream, frames[frame].index);
  return record_last_b.exists(key) ? record_last_b[key] : 0;
endfunction

function automatic bit record_done(int unsigned frame);
  return record_last_b.exists(u_score.key(frames[frame].stream, frames[frame].index));
endfunction

// the cycle from which a frame's record is due, or 0 while a frame whose
// cells came earlier has no record yet
function automatic longint unsigned due_from(int unsigned frame, ref int unsigned sent[$]);
  longint unsigned from = last_cell_at[frame];
  foreach (sent[n]) begin
    int unsigned other = sent[n];
    if (other == frame || !last_cell_at.exists(other)) continue;
    if (last_cell_at[other] > last_cell_at[frame]) continue;
    if (!record_done(other)) return 0;
    if (record_done_at(other) > from) from = record_done_at(other);
  end
  return from;
endfunction

// takes the records of the frames sent and fails as soon as one of them is
// overdue; every record is checked whole by the scoreboard
task automatic collect_in_time(input int unsigned sent[$], input longint unsigned max_cycles,
                               output bit ok);
  longint unsigned due[int unsigned];
  longint unsigned start = core_cycles;
  bit late = 1'b0;
  ok = 1'b1;
  foreach (sent[n]) begin
    record_due(sent[n], due[sent[n]], ok);
    if (!ok) return;
  end
  ok = 1'b0;
  while (!late && core_cycles - start < max_cycles) begin
    for (int unsigned s = 0; s < STREAMS; s++) if (out_size[s] != 0) drain_stream(s, 1'b1);
    if (u_score.outstanding_total() == 0) begin
      ok = 1'b1;
      break;
    end
    foreach (sent[n]) begin
      longint unsigned from;
      if (record_done(sent[n]) || !last_cell_at.exists(sent[n])) continue;
      from = due_from(sent[n], sent);
      if (from != 0 && core_cycles > from + due[sent[n]]) late = 1'b1;
    end
    repeat (100) @(posedge clk);
  end

  foreach (sent[n]) begin
    int unsigned frame = sent[n];
    string what = $sformatf(
        "frame %0d (stream %0d index %0d)", frame, frames[frame].stream, frames[frame].index
    );
    longint unsigned from;
    if (!last_cell_at.exists(frame)) begin
      tb_error($sformatf("%s: its last cell was never taken", what));
      continue;
    end
    from = due_from(frame, sent);
    if (!record_done(frame)) begin
      tb_error($sformatf(
               "%s: no record at cycle %0d, last cell at cycle %0d, due %0d cycles after %s",
               what,
               core_cycles,
               last_cell_at[frame],
               due[frame],
               from == 0 ? "an earlier frame's record, which is missing" : $sformatf(
                   "cycle %0d", from
               )
               ));
      continue;
    end
    tb_info($sformatf(
            "LAST PASS %s: record %0d cycles after cycle %0d, due within %0d",
            what,
            record_done_at(
                frame
            ) - from,
            from,
            due[frame]
            ));
    tb_check(record_done_at(frame) <= from + due[frame], $sformatf(
             "%s: record %0d cycles late", what, record_done_at(frame) - from - due[frame]));
  end
  if (!ok) begin
    tb_error($sformatf("%0d records missing", u_score.outstanding_total()));
    for (int unsigned s = 0; s < STREAMS; s++) report_stream(s);
  end
endtask

task automatic post_timed_frame(input int unsigned frame, output bit ok);
  u_score.expect_record(frames[frame].stream, frames[frame].index);
  if (frames[frame].lane == 0) begin
    post_memory_frame(frame, ok);
    return;
  end
  sat_timed_cells = 0;
  sat_timed_frame = frame;
  post_sat_frame(frame, 0, 0, ok);
endtask

// one frame alone, then an idle engine and the counters of its stream
task automatic run_alone(input int unsigned frame, input int unsigned frames_in, output bit ok);
  int unsigned sent[$];
  post_timed_frame(frame, ok);
  if (!ok) return;
  sent.push_back(frame);
  collect_in_time(sent, 400_000, ok);
  if (!ok) return;
  wait_idle(200, ok);
  check_stream_counts(frames[frame].stream, frames_in, frames_in);
endtask

// a capped memory or satellite frame with nothing sent behind it
task automatic test_last_pass_alone(input int unsigned lane);
  bit ok;
  logic [31:0] status;
  start_last_pass_case("top_last_pass", 300_000, ok);
  if (!ok) return;
  foreach (frames[n]) begin
    if (frames[n].lane != lane) continue;
    model_status(n, status);
    tb_check(status[9:0] == {2'd1, 8'd1}, $sformatf(
             "case top_last_pass: frame %0d must stop at a cap of 1 in the model", n));
    run_alone(n, 1, ok);
    return;
  end
  tb_error($sformatf("case top_last_pass has no frame on lane %0d", lane));
endtask

// frames that converge in exactly their cap iteration, one at a time
task automatic test_last_pass_converged();
  bit ok;
  logic [31:0] iter;
  logic [1:0] resp;
  logic [31:0] status;
  start_last_pass_case("top_last_pass_cap", 300_000, ok);
  if (!ok) return;
  foreach (frames[n]) begin
    u_axil.reg_read(stream_reg(frames[n].stream, SC_ITER), iter, resp);
    tb_check_eq(64'(resp), 64'(RESP_OKAY), "ITER read");
    model_status(n, status);
    tb_check(status[9:8] == 2'd0 && status[7:0] == iter[7:0], $sformatf(
             "case top_last_pass_cap: frame %0d converges after %0d iterations, its cap is %0d",
             n,
             status[7:0],
             iter[7:0]
             ));
    run_alone(n, 1, ok);
    if (!ok) return;
  end
endtask

// a capped frame, then a long frame of a good code behind it on the same
// ring: the first record must not wait for the second frame
task automatic test_last_pass_behind();
  bit ok;
  int capped;
  int behind;
  int unsigned sent[$];
  longint unsigned due;
  start_last_pass_case("top_last_pass", 300_000, ok);
  if (!ok) return;
  capped = frame_number(0, 0);
  behind = frame_number(0, 1);
  if (capped < 0 || behind < 0) begin
    tb_error("case top_last_pass needs two frames on stream 0");
    return;
  end
  post_timed_frame(capped, ok);
  if (!ok) return;
  post_timed_frame(behind, ok);
  if (!ok) return;
  sent = '{capped, behind};
  collect_in_time(sent, 400_000, ok);
  if (!ok) return;

  // the case holds: the frame behind was still arriving when the record was due
  record_due(capped, due, ok);
  tb_check(last_cell_at[behind] > last_cell_at[capped] + due,
           "the frame behind ended its cells before the capped frame's record was due");
  wait_idle(200, ok);
  check_stream_counts(0, 2, 2);
endtask

// a hard frame of stream 1 decodes while a capped frame and a frame whose
// first descriptor names a group past N / 360 wait behind it; then frames
// of good codes on both streams
task automatic test_last_pass_table();
  bit ok;
  int hard;
  int capped;
  int broken;
  int unsigned sent[$];
  logic [31:0] status;
  start_last_pass_case("top_last_pass_queue", 600_000, ok);
  if (!ok) return;
  hard   = frame_number(1, 0);
  capped = frame_number(0, 0);
  broken = frame_number(0, 1);
  if (hard < 0 || capped < 0 || broken < 0 || frames.size() != 5) begin
    tb_error(
        "case top_last_pass_queue needs a frame of stream 1, then three of stream 0 and one more of stream 1");
    return;
  end
  model_status(broken, status);
  tb_check(status[19:16] == 4'd1,
           "case top_last_pass_queue: the second frame of stream 0 must end with TABLE");

  // the memory lane takes the two rings in turn, so the good frames are
  // posted once the broken frame's cells are read and queue behind it
  foreach (frames[n]) begin
    if (n == 3) begin
      wait (last_cell_at.exists(broken));
    end
    post_timed_frame(n, ok);
    if (!ok) return;
    sent.push_back(n);
  end
  collect_in_time(sent, 500_000, ok);
  if (!ok) return;
  tb_check(record_done_at(hard) > last_cell_at[broken],
           "the hard frame's record came before the frames behind it were in");
  tb_check(
      last_cell_at[capped] < last_cell_at[broken] && last_cell_at[broken] < last_cell_at[3] &&
             last_cell_at[broken] < last_cell_at[4],
      "the cells of the capped frame, the broken frame and the good frames came out of order");
  u_axil.reg_check(REG_ERR_CAUSE, 32'h1 << ERRB_TABLE, 32'h1 << ERRB_TABLE);
  u_axil.reg_check(stream_reg(0, SC_FRAME_ERRORS), 1);
  wait_idle(200, ok);
  check_stream_counts(0, frames_of(0), frames_of(0));
  check_stream_counts(1, frames_of(1), frames_of(1));
endtask

task automatic run_last_pass_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "last_pass_memory": test_last_pass_alone(0);
    "last_pass_sat": test_last_pass_alone(1);
    "last_pass_converged": test_last_pass_converged();
    "last_pass_behind": test_last_pass_behind();
    "last_pass_table": test_last_pass_table();
    default: found = 1'b0;
  endcase
endtask
