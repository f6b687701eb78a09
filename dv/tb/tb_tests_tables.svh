// table sets at the edges of the served list, included in tb

localparam longint unsigned TABLES_WATCHDOG_CYCLES = 400_000;
localparam longint unsigned TABLES_COLLECT_CYCLES = 150_000;
localparam int unsigned TABLES_DESC_ENTRIES = 16;
localparam int unsigned TABLES_OUT_RECORDS = 8;
localparam int unsigned NORMAL_FRAME_BITS = 64800;
localparam int unsigned SHORT_FRAME_BITS = 16200;
localparam int unsigned SEQUENTIAL_Q_LIMIT = 135;
localparam int unsigned COLUMN_ROW_Q_LIMIT = 72;
localparam int unsigned PARITY_COLUMN_LIMIT = 2;

// the probes' own sets; the cases' sets lie below
localparam int unsigned PROBE_FIRST_SET = 3;
localparam logic [31:0] PROBE_SHIFT = 32'd13;
localparam logic [31:0] PROBE_STEP = 32'h88;
localparam logic [31:0] UNUSED_COLUMN_WORD = TBL_COLUMN_TWIST_MASK | TBL_COLUMN_DEMUX_MASK;

typedef logic [31:0] table_words_t[64];

typedef struct {
  int unsigned demapper_class;
  int unsigned bits;
  int unsigned mode;
  int unsigned columns;
  int unsigned rows;
  int twist_column;
  int unsigned twist;
  int demux_column;
  int unsigned demux;
  bit normal;
} table_probe_t;

table_probe_t table_probes[$];

// words of a probe

// identity demultiplexer and no twist over the columns the words hold
function automatic void probe_words(input table_probe_t probe, output table_words_t words);
  int unsigned held = probe.columns < TBL_COLUMNS ? probe.columns : TBL_COLUMNS;
  words = '{default: '0};
  words[TBL_MOD] = 32'(probe.demapper_class) | (32'(probe.bits) << TBL_MOD_BITS_SHIFT) |
      (PROBE_SHIFT << TBL_MOD_SHIFT_SHIFT);
  words[TBL_QAM] = PROBE_STEP;
  words[TBL_ILV] = 32'(probe.mode) | (32'(probe.columns) << TBL_ILV_COLUMNS_SHIFT);
  words[TBL_ROWS] = probe.rows;
  for (int unsigned c = 0; c < held; c++) words[tbl_column_reg(c)] = c << TBL_COLUMN_DEMUX_SHIFT;
  if (probe.twist_column >= 0) begin
    words[tbl_column_reg(probe.twist_column)] &= ~TBL_COLUMN_TWIST_MASK;
    words[tbl_column_reg(probe.twist_column)] |= probe.twist;
  end
  if (probe.demux_column >= 0) begin
    words[tbl_column_reg(probe.demux_column)] &= ~TBL_COLUMN_DEMUX_MASK;
    words[tbl_column_reg(probe.demux_column)] |= probe.demux << TBL_COLUMN_DEMUX_SHIFT;
  end
endfunction

function automatic string probe_label(table_probe_t probe);
  string label = $sformatf(
      "CLASS %0d BITS %0d MODE %0d COLUMNS %0d ROWS %0d",
      probe.demapper_class,
      probe.bits,
      probe.mode,
      probe.columns,
      probe.rows
  );
  if (probe.normal) label = {label, " (normal frame)"};
  if (probe.twist_column >= 0) begin
    label = {label, $sformatf(", TWIST[%0d] %0d", probe.twist_column, probe.twist)};
  end
  if (probe.demux_column >= 0) begin
    label = {label, $sformatf(", D[%0d] %0d", probe.demux_column, probe.demux)};
  end
  return label;
endfunction

// the served list of the interface, worked out from the words alone
function automatic bit table_served(input table_words_t words, input int unsigned n_bits,
                                    input int unsigned k_bits, input int unsigned lane);
  int unsigned demapper_class = 32'(words[TBL_MOD][1:0]);
  int unsigned bits = 32'(words[TBL_MOD][7:4]);
  int unsigned mode = 32'(words[TBL_ILV][1:0]);
  bit reorder = words[TBL_ILV][TBL_ILV_PARITY_REORDER_SHIFT];
  int unsigned columns = 32'(words[TBL_ILV][12:8]);
  longint unsigned rows = longint'(words[TBL_ROWS][15:0]);
  int unsigned q = (n_bits - k_bits) / GROUP_LANES;
  logic [31:0] used = '0;
  int unsigned parity_columns = 0;
  int basis[4];

  // demapper class
  case (demapper_class)
    0: if (bits < 2 || bits > 5) return 1'b0;
    1: if (bits % 2 != 0 || bits < 2 || bits > 12) return 1'b0;
    2: begin
      if (lane != 0 || !(bits inside {2, 4, 6, 8})) return 1'b0;
      basis[0] = int'($signed(words[TBL_ROT_I][11:0]));
      basis[1] = int'($signed(words[TBL_ROT_I][23:12]));
      basis[2] = int'($signed(words[TBL_ROT_Q][11:0]));
      basis[3] = int'($signed(words[TBL_ROT_Q][23:12]));
      if (basis_reach(bits, basis) > int'(IQ_LIMIT)) return 1'b0;
    end
    default: return 1'b0;
  endcase

  // sequential
  if (mode == 0) return !reorder || (bits <= q && q <= SEQUENTIAL_Q_LIMIT);
  if (mode != 1) return 1'b0;

  // column-row
  if ((columns != bits && columns != 2 * bits) || columns > TBL_COLUMNS) return 1'b0;
  if (rows * longint'(columns) != longint'(n_bits)) return 1'b0;
  for (int unsigned c = 0; c < columns; c++) begin
    logic [31:0] column = words[tbl_column_reg(c)];
    if (longint'(column[15:0]) >= rows) return 1'b0;
    used[column[20:16]] = 1'b1;
    if ((longint'(c) + 1) * rows > longint'(k_bits)) begin
      parity_columns++;
      if (reorder && column[15:0] != 0) return 1'b0;
    end
  end
  if (used != (32'h1 << columns) - 1) return 1'b0;
  return !reorder || (parity_columns <= PARITY_COLUMN_LIMIT && q <= COLUMN_ROW_Q_LIMIT);
endfunction

// N and K of a frame's code, from the header words of its slot
task automatic frame_geometry(input int unsigned frame, output int unsigned n_bits,
                              output int unsigned k_bits, output bit ok);
  cell_queue_t header;
  u_score.read_words($sformatf("%s/code_%0d.txt", case_dir, frames[frame].code_slot), header, ok);
  if (!ok) return;
  n_bits = header[HDR_CFG][HDR_CFG_SHORT_SHIFT] ? SHORT_FRAME_BITS : NORMAL_FRAME_BITS;
  k_bits = 32'(header[HDR_SHAPE][15:8]) * GROUP_LANES;
endtask

// loading

// the words go to the shadow bank, which the commit makes active; the words
// named in check are read back from it
task automatic load_table_words(input int unsigned set, input table_words_t words,
                                input int unsigned check[$], output bit ok);
  int unsigned bank;
  shadow_of(REG_TABLE_ACTIVE, set, bank);
  wait_bank_free(table_inflight_reg(set, bank), ok);
  if (!ok) return;
  for (int unsigned w = 0; w < 64; w++) u_axil.reg_write(table_reg(set, bank, w), words[w]);
  u_axil.reg_write(REG_TABLE_COMMIT, set);
  u_axil.reg_check(REG_TABLE_ACTIVE, 32'(bank) << set, 32'h1 << set);
  foreach (check[n]) u_axil.reg_check(table_reg(set, bank, check[n]), words[check[n]]);
endtask

// every word of a set
function automatic void all_words(ref int unsigned check[$]);
  check.delete();
  for (int unsigned w = 0; w < 64; w++) check.push_back(w);
endfunction

// case set-up

task automatic tables_load_case(input string name, output bit ok);
  watchdog_limit = core_cycles + TABLES_WATCHDOG_CYCLES;
  power_on_reset();
  load_case(name, ok);
  if (!ok) return;
  case_set.delete();
  foreach (frames[n]) begin
    case_set.push_back(frames[n].table_set);
    frames[n].table_set = frames[n].table_set % TABLE_SETS;
  end
endtask

task automatic tables_enable();
  bit done[int unsigned];
  foreach (frames[n]) begin
    if (done.exists(frames[n].stream)) continue;
    done[frames[n].stream] = 1'b1;
    if (frames[n].lane == 0) begin
      setup_memory_stream(frames[n].stream, TABLES_DESC_ENTRIES, TABLES_OUT_RECORDS);
    end else begin
      setup_sat_stream(frames[n].stream, TABLES_OUT_RECORDS);
    end
  end
  u_score.open_dump($sformatf("%s/records_%s.txt", dump_dir, test_name));
  enable_engine();
endtask

// the set of the frame's staged number gets BITS 8, COLUMNS 16 and ROWS
// 20434, whose product is N + 2^18; the model refuses the set it stands
// for, and a TABLE record carries nothing of the set
task automatic load_wrapped_set(input int unsigned frame, output bit ok);
  table_probe_t probe;
  table_words_t words;
  int unsigned n_bits;
  int unsigned k_bits;
  int unsigned check[$];
  bit wrapped;
  bit refused;
  frame_geometry(frame, n_bits, k_bits, ok);
  if (!ok) return;
  probe = column_row_probe(8, 16, 20434, 1'b1);
  probe_words(probe, words);
  wrapped = longint'(probe.rows) * probe.columns == longint'(n_bits) + (64'd1 << 18);
  refused = frame_error(frame) == 4'd1 && !table_served(words, n_bits, k_bits, frames[frame].lane);
  tb_check(
      case_set[frame] >= TABLE_SETS && frames[frame].cells * probe.bits == n_bits &&
               wrapped && refused,
      $sformatf("frame %0d does not stand for the wrapped set", frame));
  all_words(check);
  load_table_words(frames[frame].table_set, words, check, ok);
endtask

function automatic void expect_frame(int unsigned frame);
  u_score.expect_record(frames[frame].stream, frames[frame].index);
endfunction

// an idle engine, then every counter against the model's records of the
// frames posted, the banks' in-flight counts and ERR_CAUSE.TABLE
task automatic tables_finish(input int posted[$]);
  bit ok;
  wait_idle(200, ok);
  if (!ok) for (int unsigned s = 0; s < STREAMS; s++) report_stream(s);
  for (int unsigned s = 0; s < STREAMS; s++) begin
    int unsigned indices[$];
    int unsigned zero[DROP_CAUSES] = '{default: 0};
    foreach (posted[n]) begin
      if (frames[posted[n]].stream == s) indices.push_back(frames[posted[n]].index);
    end
    if (indices.size() == 0) continue;
    check_record_totals(s, indices);
    check_stream_counts(s, indices.size(), indices.size());
    if (frames_lane_of(s) == 1) check_drops(s, zero);
  end
  check_inflight_clear();
  check_error_cause(ERRB_TABLE, "a table set that is not served");
endtask

// the n-th frame of a stream, which must decode in the model or end with
// TABLE
task automatic pick_table_frame(input int unsigned stream, input int unsigned nth,
                                input bit table_error, output int frame, output bit ok);
  frame = frame_number(stream, nth);
  ok = frame >= 0;
  if (!ok) begin
    tb_error($sformatf("case %s: no frame %0d on stream %0d", case_dir, nth, stream));
    return;
  end
  tb_check((frame_error(frame) == 4'd1) == table_error && frame_error(frame) <= 4'd1, $sformatf(
           "case %s: frame %0d has model error %0d", case_dir, frame, frame_error(frame)));
endtask

// wrapped rows

// a normal frame of the wrapped set and a short frame behind it on one ring
task automatic test_tables_wrap();
  bit ok;
  int bad;
  int good;
  tables_load_case("top_tables_wrap", ok);
  if (!ok) return;
  pick_table_frame(0, 0, 1'b1, bad, ok);
  if (!ok) return;
  pick_table_frame(0, 1, 1'b0, good, ok);
  if (!ok) return;
  load_wrapped_set(bad, ok);
  if (!ok) return;
  tables_enable();

  expect_frame(bad);
  expect_frame(good);
  post_memory_frame(bad, ok);
  if (!ok) return;
  post_memory_frame(good, ok);
  if (!ok) return;
  collect_or_report(TABLES_COLLECT_CYCLES, ok);
  if (!ok) return;
  for (int unsigned s = 1; s < STREAMS; s++) u_axil.reg_check(stream_reg(s, SC_FRAMES_IN), 0);
  tables_finish('{bad, good});
endtask

// the same frame, then a frame of a second memory stream posted once the
// first is admitted, and the short frame of the first stream
task automatic test_tables_wrap_streams();
  bit ok;
  int bad;
  int good;
  int other;
  tables_load_case("top_tables_wrap", ok);
  if (!ok) return;
  pick_table_frame(0, 0, 1'b1, bad, ok);
  if (!ok) return;
  pick_table_frame(0, 1, 1'b0, good, ok);
  if (!ok) return;
  pick_table_frame(1, 0, 1'b0, other, ok);
  if (!ok) return;
  load_wrapped_set(bad, ok);
  if (!ok) return;
  tables_enable();

  foreach (frames[n]) expect_frame(n);
  post_memory_frame(bad, ok);
  if (!ok) return;
  u_axil.reg_poll(stream_reg(0, SC_DESC_RD), 1, 32'hFFFF, 2000, ok);
  tb_check(ok, "the frame of the wrapped set was never admitted");
  post_memory_frame(other, ok);
  if (!ok) return;
  post_memory_frame(good, ok);
  if (!ok) return;
  collect_or_report(TABLES_COLLECT_CYCLES, ok);
  if (!ok) return;
  tables_finish('{bad, other, good});
endtask

// the wrapped set on a satellite frame, two short satellite frames behind
// it, then a memory frame
task automatic test_tables_wrap_sat();
  bit ok;
  int bad;
  int sat[2];
  int memory;
  tables_load_case("top_tables_wrap_sat", ok);
  if (!ok) return;
  pick_table_frame(1, 0, 1'b1, bad, ok);
  if (!ok) return;
  for (int unsigned n = 0; n < 2; n++) begin
    pick_table_frame(1, n + 1, 1'b0, sat[n], ok);
    if (!ok) return;
  end
  pick_table_frame(0, 0, 1'b0, memory, ok);
  if (!ok) return;
  tb_check(frames[bad].lane == 1 && frames[sat[1]].lane == 1 && frames[memory].lane == 0,
           "case top_tables_wrap_sat: stream 1 must be a satellite and stream 0 a memory stream");
  load_wrapped_set(bad, ok);
  if (!ok) return;
  tables_enable();

  foreach (frames[n]) expect_frame(n);
  post_sat_frame(bad, 0, 0, ok);
  if (!ok) return;
  foreach (sat[n]) begin
    post_sat_frame(sat[n], 0, 40, ok);
    if (!ok) return;
  end
  wait_sat_sent(32'(TABLES_COLLECT_CYCLES), ok);
  if (!ok) return;
  post_memory_frame(memory, ok);
  if (!ok) return;
  collect_or_report(TABLES_COLLECT_CYCLES, ok);
  if (!ok) return;
  tb_check(u_sat.cells_lost == 0, "satellite cells presented while tready was low");
  tables_finish('{bad, sat[0], sat[1], memory});
endtask

// probes

function automatic table_probe_t column_row_probe(int unsigned bits, int unsigned columns,
                                                  int unsigned rows, bit normal);
  table_probe_t probe;
  probe.demapper_class = 1;
  probe.bits = bits;
  probe.mode = 1;
  probe.columns = columns;
  probe.rows = rows;
  probe.twist_column = -1;
  probe.twist = 0;
  probe.demux_column = -1;
  probe.demux = 0;
  probe.normal = normal;
  return probe;
endfunction

function automatic table_probe_t sequential_probe(int unsigned demapper_class, int unsigned bits,
                                                  int unsigned mode, bit normal);
  table_probe_t probe = column_row_probe(bits, 0, 0, normal);
  probe.demapper_class = demapper_class;
  probe.mode = mode;
  return probe;
endfunction

// ROWS 2^15 above N / COLUMNS, short frames unless normal is set
function automatic void push_wrap(int unsigned bits, int unsigned columns, bit normal);
  int unsigned n_bits = normal ? NORMAL_FRAME_BITS : SHORT_FRAME_BITS;
  table_probes.push_back(column_row_probe(bits, columns, n_bits / columns + 32768, normal));
endfunction

function automatic void push_twist(int unsigned column, int unsigned twist);
  table_probe_t probe = column_row_probe(12, 24, 675, 1'b0);
  probe.twist_column = column;
  probe.twist = twist;
  table_probes.push_back(probe);
endfunction

function automatic void push_demux(int unsigned bits, int unsigned columns, int unsigned column,
                                   int unsigned demux);
  table_probe_t probe = column_row_probe(bits, columns, SHORT_FRAME_BITS / columns, 1'b0);
  probe.demux_column = column;
  probe.demux = demux;
  table_probes.push_back(probe);
endfunction

// in the order of the staged frames of top_tables_edges: ROWS 2^15 above
// N / COLUMNS for column counts whose product with it cannot wrap in 18
// bits, twists at ROWS and above it by powers of two, demultiplexer
// entries that alias a column modulo COLUMNS or in their low bits,
// COLUMNS 25 to 31 and 0, and the CLASS, BITS and MODE limits
function automatic void build_edge_probes();
  table_probe_t probe;
  table_probes.delete();
  push_wrap(4, 4, 1'b0);
  push_wrap(6, 6, 1'b0);
  push_wrap(6, 12, 1'b0);
  push_wrap(10, 10, 1'b0);
  push_wrap(10, 20, 1'b0);
  push_wrap(12, 12, 1'b0);

  push_twist(0, 675);
  push_twist(1, 676);
  push_twist(10, 675 + 1024);
  push_twist(15, 675 + 32768);
  push_twist(23, 65535);

  push_demux(12, 24, 0, 24);
  push_demux(12, 24, 7, 31);
  push_demux(12, 12, 0, 12);
  push_demux(12, 12, 3, 27);
  push_demux(8, 8, 0, 8);

  table_probes.push_back(column_row_probe(12, 25, SHORT_FRAME_BITS / 25, 1'b0));
  table_probes.push_back(column_row_probe(12, 30, SHORT_FRAME_BITS / 30, 1'b0));
  table_probes.push_back(column_row_probe(12, 31, SHORT_FRAME_BITS / 31, 1'b0));
  table_probes.push_back(column_row_probe(12, 0, SHORT_FRAME_BITS, 1'b0));

  probe = column_row_probe(12, 24, 675, 1'b0);
  probe.demapper_class = 3;
  table_probes.push_back(probe);
  probe = column_row_probe(6, 12, 1350, 1'b0);
  probe.demapper_class = 0;
  table_probes.push_back(probe);
  table_probes.push_back(sequential_probe(1, 9, 0, 1'b0));
  table_probes.push_back(sequential_probe(2, 12, 0, 1'b0));
  probe = column_row_probe(12, 24, 675, 1'b0);
  probe.mode = 3;
  table_probes.push_back(probe);
  table_probes.push_back(sequential_probe(1, 12, 2, 1'b0));
endfunction

// the staged frames of top_tables_columns: ROWS 2^15 above N / COLUMNS
// for 8, 16 and 24 columns, whose product with it is N modulo 2^18
function automatic void build_column_probes();
  table_probes.delete();
  push_wrap(4, 8, 1'b0);
  push_wrap(8, 8, 1'b0);
  push_wrap(12, 24, 1'b0);
  push_wrap(8, 16, 1'b1);
endfunction

// the staged frames of top_tables_bits: BITS 15, whose N / BITS cells
// make exactly N LLRs, in each class and mode
function automatic void build_bits_probes();
  table_probes.delete();
  table_probes.push_back(column_row_probe(15, 15, SHORT_FRAME_BITS / 15, 1'b0));
  table_probes.push_back(sequential_probe(0, 15, 0, 1'b0));
  table_probes.push_back(sequential_probe(2, 15, 0, 1'b0));
  table_probes.push_back(sequential_probe(1, 15, 0, 1'b1));
endfunction

// the case's own sets get TWIST 65535 and DEMUX 31 in the words past
// COLUMNS, which lie outside the set
task automatic fill_unused_columns(output bit ok);
  bit done[int unsigned];
  ok = 1'b1;
  foreach (frames[n]) begin
    cell_queue_t case_words;
    table_words_t words;
    int unsigned check[$];
    int unsigned n_bits;
    int unsigned k_bits;
    int unsigned columns;
    if (case_set[n] >= TABLE_SETS || done.exists(case_set[n])) continue;
    done[case_set[n]] = 1'b1;
    read_table_set(case_set[n], case_words, ok);
    if (!ok) return;
    frame_geometry(n, n_bits, k_bits, ok);
    if (!ok) return;
    foreach (words[w]) words[w] = case_words[w];
    columns = 32'(words[TBL_ILV][12:8]);
    for (int unsigned c = columns; c < TBL_COLUMNS; c++) begin
      words[tbl_column_reg(c)] = UNUSED_COLUMN_WORD;
      check.push_back(tbl_column_reg(c));
    end
    tb_check(table_served(words, n_bits, k_bits, frames[n].lane) && frame_error(n) == 4'd0,
             $sformatf("case set %0d is not served with its unused columns filled", case_set[n]));
    if (check.size() == 0) continue;
    tb_info($sformatf("set %0d: columns %0d to 23 filled", case_set[n], columns));
    load_table_words(frames[n].table_set, words, check, ok);
    if (!ok) return;
  end
endtask

// each probe takes the next staged frame of the case, whose set the model
// refuses, and a set of its own from PROBE_FIRST_SET up; the frames of the
// case's own sets are posted as they are
task automatic offer_table_probes(output bit ok);
  int unsigned probe = 0;
  ok = 1'b1;
  foreach (frames[n]) begin
    table_words_t words;
    int unsigned check[$];
    int unsigned n_bits;
    int unsigned k_bits;
    int unsigned set = PROBE_FIRST_SET + probe;
    if (case_set[n] >= TABLE_SETS) begin
      if (probe >= table_probes.size() || set >= TABLE_SETS) begin
        tb_error($sformatf("case frame %0d has no probe or no table set", n));
        ok = 1'b0;
        break;
      end
      frame_geometry(n, n_bits, k_bits, ok);
      if (!ok) break;
      probe_words(table_probes[probe], words);
      tb_check(frame_error(n
               ) == 4'd1 && frames[n].lane == 0 &&
                   table_probes[probe].normal == (n_bits == NORMAL_FRAME_BITS) &&
                   frames[n].cells * table_probes[probe].bits == n_bits,
               $sformatf("case frame %0d does not fit probe %0d", n, probe));
      tb_check(!table_served(words, n_bits, k_bits, 0), $sformatf(
               "probe %0d is served: %s", probe, probe_label(table_probes[probe])));
      check = '{TBL_MOD, TBL_QAM, TBL_ILV, TBL_ROWS, tbl_column_reg(0), tbl_column_reg(23)};
      if (table_probes[probe].twist_column >= 0) begin
        check.push_back(tbl_column_reg(table_probes[probe].twist_column));
      end
      if (table_probes[probe].demux_column >= 0) begin
        check.push_back(tbl_column_reg(table_probes[probe].demux_column));
      end
      load_table_words(set, words, check, ok);
      if (!ok) break;
      frames[n].table_set = set;
      frame_mode[n] = words[TBL_MOD];
      u_score.set_class(frames[n].stream, frames[n].index, 32'(words[TBL_MOD][1:0]));
      tb_info($sformatf(
              "index %0d, set %0d: %s", frames[n].index, set, probe_label(table_probes[probe])));
      probe++;
    end
    expect_frame(n);
    post_memory_frame(n, ok);
    if (!ok) break;
  end
  tb_check(probe == table_probes.size(), $sformatf(
           "%0d probes and %0d staged frames in the case", table_probes.size(), probe));
  periph_offering = 1'b0;
endtask

// every probe ends with TABLE between frames that decode, while the
// records are taken
task automatic run_table_probes(input string name);
  bit ok;
  bit ok_offer;
  int posted[$];
  tables_load_case(name, ok);
  if (!ok) return;
  fill_unused_columns(ok);
  if (!ok) return;
  tables_enable();
  periph_offering = 1'b1;
  fork
    offer_table_probes(ok_offer);
    collect_while(TABLES_COLLECT_CYCLES, ok);
  join
  if (!ok || !ok_offer) begin
    for (int unsigned s = 0; s < STREAMS; s++) report_stream(s);
    return;
  end
  foreach (frames[n]) posted.push_back(n);
  tables_finish(posted);
endtask

task automatic run_tables_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "tables_wrap": test_tables_wrap();
    "tables_wrap_streams": test_tables_wrap_streams();
    "tables_wrap_sat": test_tables_wrap_sat();
    "tables_wrap_columns": begin
      build_column_probes();
      run_table_probes("top_tables_columns");
    end
    "tables_bits_limit": begin
      build_bits_probes();
      run_table_probes("top_tables_bits");
    end
    "tables_edges": begin
      build_edge_probes();
      run_table_probes("top_tables_edges");
    end
    default: found = 1'b0;
  endcase
endtask
