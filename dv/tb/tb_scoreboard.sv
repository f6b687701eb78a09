module tb_scoreboard #(
    parameter int unsigned STREAMS = 8
);
  import tb_pkg::*;

  typedef logic [31:0] word_queue_t[$];

  // expected records by stream and index, and the order each stream must
  // produce them in
  word_queue_t expected[int unsigned];
  int unsigned expected_order[STREAMS][$];

  int unsigned records_checked = 0;
  int unsigned records_failed = 0;
  int unsigned records_unexpected = 0;

  // records that may be discarded (flush, satellite drop); a missing one is
  // skipped when a later record of its stream arrives
  bit optional[int unsigned];
  int unsigned optional_skipped[STREAMS];

  // indices of the records taken, by stream
  int unsigned taken[STREAMS][$];

  // demapper class of each expected record's table set, where the case
  // gives it
  int unsigned record_class[int unsigned];

  int dump_fd = 0;

  // status fields of the records taken from the output rings
  covergroup record_cg with function sample (
      logic lane_bit,
      logic short_bit,
      logic bypass_bit,
      logic [1:0] stop_code,
      logic [4:0] bch_code,
      logic [3:0] error_code
  );
    cp_lane: coverpoint lane_bit {bins memory = {1'b0}; bins satellite = {1'b1};}
    cp_size: coverpoint short_bit {bins normal = {1'b0}; bins short_frame = {1'b1};}
    cp_bypass: coverpoint bypass_bit {bins decoded = {1'b0}; bins bypass = {1'b1};}
    cp_stop: coverpoint stop_code {
      bins converged = {2'd0}; bins cap = {2'd1}; bins budget = {2'd2}; bins none = {2'd3};
    }
    cp_bch: coverpoint bch_code {
      bins clean = {5'd0}; bins corrected = {[5'd1 : 5'd12]}; bins failed = {[5'd16 : 5'd31]};
    }
    cp_error: coverpoint error_code {
      bins none = {4'd0};
      bins table_error = {4'd1};
      bins cell_read = {4'd2};
      bins cell_count = {4'd3};
      bins code_invalid = {4'd4};
    }
  endgroup

  record_cg record_cover = new;

  // records of rotated frames by outcome
  covergroup rotated_cg with function sample (logic [3:0] error_code);
    cp_rotated: coverpoint error_code {
      bins decoded = {4'd0};
      bins table_error = {4'd1};
      bins cell_read = {4'd2};
      bins cell_count = {4'd3};
    }
  endgroup

  rotated_cg rotated_cover = new;

  function automatic int unsigned key(int unsigned stream, int unsigned index);
    return (stream << 16) | (index & 'hFFFF);
  endfunction

  function automatic void reset_expectations();
    expected.delete();
    optional.delete();
    record_class.delete();
    foreach (expected_order[s]) expected_order[s].delete();
    foreach (optional_skipped[s]) optional_skipped[s] = 0;
    foreach (taken[s]) taken[s].delete();
  endfunction

  // one 32-bit hex word a line, # lines skipped
  task automatic read_words(input string file_name, output word_queue_t words, output bit ok);
    int fd;
    string line;
    logic [31:0] word;
    words.delete();
    ok = 1'b0;
    fd = $fopen(file_name, "r");
    if (fd == 0) begin
      tb_error($sformatf("cannot open %s", file_name));
      return;
    end
    while (!$feof(
        fd
    )) begin
      line = "";
      void'($fgets(line, fd));
      if (line.len() < 2 || line.substr(0, 0) == "#") continue;
      if ($sscanf(line, "%h", word) != 1) begin
        tb_error($sformatf("%s: unparsed line '%s'", file_name, line));
        $fclose(fd);
        return;
      end
      words.push_back(word);
    end
    $fclose(fd);
    ok = words.size() != 0;
    if (!ok) tb_error($sformatf("%s holds no words", file_name));
  endtask

  task automatic load_expected(input string file_name, input int unsigned stream,
                               input int unsigned index, output bit ok);
    word_queue_t words;
    read_words(file_name, words, ok);
    if (!ok) return;
    if (words.size() < 4 || words.size() % 4 != 0) begin
      tb_error($sformatf("%s: %0d words is not whole beats of a record", file_name, words.size()));
      ok = 1'b0;
      return;
    end
    if (words[0][15:0] != 16'(index) || words[0][18:16] != 3'(stream)) begin
      tb_error($sformatf(
               "%s: status names stream %0d index %0d, frame list says %0d %0d",
               file_name,
               words[0][18:16],
               words[0][15:0],
               stream,
               index
               ));
      ok = 1'b0;
      return;
    end
    expected[key(stream, index)] = words;
  endtask

  // a frame that must finish with an error code keeps its status word 0 and
  // carries no payload (interface.rst, Output record)
  function automatic void expect_error(int unsigned stream, int unsigned index, logic [3:0] code);
    word_queue_t want;
    if (!expected.exists(key(stream, index))) begin
      tb_error($sformatf(
               "stream %0d index %0d: no expected record to turn into an error", stream, index));
      return;
    end
    want = expected[key(stream, index)];
    while (want.size() > 4) void'(want.pop_back());
    want[1] = {12'h0, code, 16'h0300};
    want[2] = 0;
    want[3] = 0;
    expected[key(stream, index)] = want;
  endfunction

  function automatic int unsigned next_expected(int unsigned stream);
    return expected_order[stream].size() == 0 ? 'hFFFF_FFFF : expected_order[stream][0];
  endfunction

  // a record whose write failed is never seen; it still takes its place in
  // the stream's order
  function automatic void skip_lost(int unsigned stream);
    records_checked++;
    if (expected_order[stream].size() == 0) begin
      tb_error($sformatf("stream %0d: a lost record where none was due", stream));
      return;
    end
    void'(expected_order[stream].pop_front());
  endfunction

  function automatic void set_class(int unsigned stream, int unsigned index,
                                    int unsigned class_code);
    record_class[key(stream, index)] = class_code;
  endfunction

  function automatic bit is_rotated(int unsigned stream, int unsigned index);
    return record_class.exists(key(stream, index)) && record_class[key(stream, index)] == 2;
  endfunction

  function automatic void expect_record(int unsigned stream, int unsigned index);
    expected_order[stream].push_back(index & 'hFFFF);
  endfunction

  function automatic void expect_optional(int unsigned stream, int unsigned index);
    expected_order[stream].push_back(index & 'hFFFF);
    optional[key(stream, index)] = 1'b1;
  endfunction

  function automatic bit is_optional(int unsigned stream, int unsigned index);
    return optional.exists(key(stream, index));
  endfunction

  // optional records still due at the end were discarded
  function automatic void close_optional(int unsigned stream);
    while (expected_order[stream].size() != 0 && is_optional(
        stream, expected_order[stream][$]
    )) begin
      void'(expected_order[stream].pop_back());
      optional_skipped[stream]++;
    end
  endfunction

  // records still due, optional ones not counted
  function automatic int unsigned outstanding(int unsigned stream);
    int unsigned count = 0;
    for (int unsigned n = 0; n < expected_order[stream].size(); n++) begin
      if (!is_optional(stream, expected_order[stream][n])) count++;
    end
    return count;
  endfunction

  function automatic int unsigned outstanding_total();
    int unsigned total = 0;
    foreach (expected_order[s]) total += outstanding(s);
    return total;
  endfunction

  function automatic void open_dump(string file_name);
    if (dump_fd != 0) $fclose(dump_fd);
    dump_fd = $fopen(file_name, "w");
    if (dump_fd == 0) tb_error($sformatf("cannot write %s", file_name));
    else $fdisplay(dump_fd, "# records written by the top-level testbench");
  endfunction

  function automatic void close_dump();
    if (dump_fd != 0) $fclose(dump_fd);
    dump_fd = 0;
  endfunction

  function automatic void dump(int unsigned stream, int unsigned index, ref word_queue_t words);
    if (dump_fd == 0) return;
    $fdisplay(dump_fd, "# stream %0d index %0d", stream, index);
    foreach (words[n]) $fdisplay(dump_fd, "%08h", words[n]);
  endfunction

  // check one record taken from a stream's output ring; beyond holds whether
  // any beat past the expected ones was written
  function automatic void check_record(int unsigned stream, ref word_queue_t seen,
                                       input bit beyond);
    int unsigned index;
    int unsigned expected_index;
    int unsigned mismatches = 0;
    word_queue_t want;
    records_checked++;
    if (seen.size() >= 2) begin
      record_cover.sample(seen[0][28], seen[0][19], seen[0][27], seen[1][9:8], seen[1][14:10],
                          seen[1][19:16]);
      if (is_rotated(stream, 32'(seen[0][15:0]))) rotated_cover.sample(seen[1][19:16]);
    end
    index = 32'(seen[0][15:0]);
    dump(stream, index, seen);
    if (seen[0][18:16] != 3'(stream)) begin
      tb_error($sformatf("stream %0d ring holds a record of stream %0d", stream, seen[0][18:16]));
    end
    if (expected_order[stream].size() == 0) begin
      records_unexpected++;
      records_failed++;
      tb_error($sformatf("stream %0d: unexpected record index %0d", stream, index));
      return;
    end
    expected_index = expected_order[stream].pop_front();
    while (index != expected_index && is_optional(
        stream, expected_index
    ) && expected_order[stream].size() != 0) begin
      optional_skipped[stream]++;
      expected_index = expected_order[stream].pop_front();
    end
    if (index != expected_index) begin
      records_failed++;
      tb_error($sformatf(
               "stream %0d: record index %0d where %0d was due (lost, duplicated or out of order)",
               stream,
               index,
               expected_index
               ));
      return;
    end
    if (!expected.exists(key(stream, index))) begin
      records_failed++;
      tb_error($sformatf("stream %0d index %0d: no expected record loaded", stream, index));
      return;
    end
    taken[stream].push_back(index);
    want = expected[key(stream, index)];
    if (seen.size() != want.size()) begin
      tb_error($sformatf(
               "stream %0d index %0d: %0d words compared, %0d expected",
               stream,
               index,
               seen.size(),
               want.size()
               ));
      mismatches++;
    end
    for (int unsigned n = 0; n < want.size() && n < seen.size(); n++) begin
      if (seen[n] !== want[n]) begin
        mismatches++;
        if (mismatches <= 6) begin
          tb_error($sformatf(
                   "stream %0d index %0d word %0d (%s): 0x%08h, expected 0x%08h",
                   stream,
                   index,
                   n,
                   n < 4 ? "status" : "payload",
                   seen[n],
                   want[n]
                   ));
        end
      end
    end
    if (mismatches > 6) begin
      tb_error($sformatf("stream %0d index %0d: %0d words differ in all", stream, index, mismatches
               ));
    end
    if (beyond) begin
      mismatches++;
      tb_error($sformatf("stream %0d index %0d: beats past the payload were written", stream, index
               ));
    end
    if (mismatches != 0) records_failed++;
  endfunction

endmodule
