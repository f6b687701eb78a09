// descriptor, code, stream and register fields at the edges of their widths, included in tb

// every ring and cell buffer of stream 0 straddles a 2^32 boundary, so an
// address sum that drops its carry reads or writes outside them
localparam logic [AXI_ADDR_W-1:0] FIELDS_DESC_RING = 40'h5A_FFFF_FFC0;
localparam logic [AXI_ADDR_W-1:0] FIELDS_LONG_RING = 40'h5A_FFF0_0000;
localparam logic [AXI_ADDR_W-1:0] FIELDS_OUT_RING = 40'h5C_FFFF_C000;
localparam logic [31:0] FIELDS_CELL_LOW = 32'hFFFF_F7F0;
localparam int unsigned FIELDS_CELL_HIGH = 'h10;
localparam int unsigned FIELDS_DESC_SIZE = 3;
localparam int unsigned FIELDS_OUT_SIZE = 3;
localparam int unsigned FIELDS_LONG_SIZE = 65535;

// memory frames of top_fields tagged by their MODCOD
localparam int unsigned FIELDS_ZERO_COUNT_MODCOD = 90;
localparam int unsigned FIELDS_CAP_ZERO_MODCOD = 91;
localparam int unsigned FIELDS_CAP_TOP_MODCOD = 92;
localparam int unsigned FIELDS_LONG_RING_MODCOD = 93;

// descriptors of the code variants sit above the case's own
localparam int unsigned FIELDS_VARIANT_BASE = 4096;
localparam int unsigned FIELDS_MAX_DEGREE = 32;
localparam int unsigned FIELDS_MAX_LAYERS = 135;
localparam int unsigned FIELDS_MAX_CIRCULANTS = 1024;
localparam int unsigned FIELDS_MAX_REPEATS = 4;
localparam int unsigned FIELDS_SHORT_N = 16200;

// satellite table sets and MODCODs of the admission probes
localparam int unsigned FIELDS_SAT_SET = 20;
localparam int unsigned FIELDS_SAT_MODCOD = 110;

typedef enum int unsigned {
  VARY_LAYERS,
  VARY_K_GROUPS,
  VARY_COUNT,
  VARY_SHIFT,
  VARY_REPEATS,
  VARY_SPLIT
} fields_vary_t;

// a case code slot loaded again with one field changed; entry names the
// descriptor that a shift, repeat or split change applies to
typedef struct {
  int unsigned  slot;
  fields_vary_t kind;
  int unsigned  value;
  int unsigned  entry;
  bit           table_error;
} fields_variant_t;

typedef struct {
  logic [AXI_ADDR_W-1:0] addr;
  int unsigned beats;
} fields_burst_t;

bit fields_watch = 1'b0;
bit fields_offering = 1'b0;
fields_burst_t fields_desc_reads[$];
fields_burst_t fields_cell_reads[$];
fields_burst_t fields_writes[$];
bit fields_entries[logic [AXI_ADDR_W-1:0]];
logic [AXI_ADDR_W-1:0] fields_ring_base;
int unsigned fields_out_rd = 0;
int unsigned fields_refused = 0;
int unsigned fields_variant_next = FIELDS_VARIANT_BASE;

always @(posedge clk) begin
  if (fields_watch && m_axi_arvalid && m_axi_arready) begin
    automatic fields_burst_t burst;
    burst.addr  = m_axi_araddr;
    burst.beats = int'(m_axi_arlen) + 1;
    if (m_axi_arid == 0) fields_desc_reads.push_back(burst);
    else fields_cell_reads.push_back(burst);
  end
  if (fields_watch && m_axi_awvalid && m_axi_awready) begin
    automatic fields_burst_t burst;
    burst.addr  = m_axi_awaddr;
    burst.beats = int'(m_axi_awlen) + 1;
    fields_writes.push_back(burst);
  end
end

function automatic logic [AXI_ADDR_W-1:0] fields_cell_buffer(int unsigned frame);
  return {8'(FIELDS_CELL_HIGH + frame), FIELDS_CELL_LOW};
endfunction

function automatic bit fields_read_at(ref fields_burst_t bursts[$],
                                      input logic [AXI_ADDR_W-1:0] addr);
  foreach (bursts[n]) begin
    if (addr >= bursts[n].addr && addr < bursts[n].addr + AXI_ADDR_W'(16 * bursts[n].beats)) begin
      return 1'b1;
    end
  end
  return 1'b0;
endfunction

function automatic longint unsigned fields_cell_bytes(int unsigned cells);
  return (longint'(cells) * 4 + 15) / 16 * 16;
endfunction

// the descriptor rules, from the header words and the list as loaded;
// returns the first rule broken or an empty string
function automatic string fields_rule_broken(ref logic [31:0] header[8], ref logic [31:0] list[$],
                                             input int unsigned frame_groups);
  int unsigned count = 32'(header[HDR_DESC][30:16]);
  int unsigned layers_field = 32'(header[HDR_SHAPE][7:0]);
  int unsigned k_groups = 32'(header[HDR_SHAPE][15:8]);
  int unsigned layers = 0;
  int unsigned degree = 0;
  int unsigned seen[int unsigned];
  if (count < 1 || count > FIELDS_MAX_CIRCULANTS) return "DESC_COUNT outside 1 to 1,024";
  if (k_groups >= frame_groups) return "K_GROUPS not below the group count";
  if (count > list.size()) return "list shorter than DESC_COUNT";
  for (int unsigned e = 0; e < count; e++) begin
    int unsigned group = 32'(list[e][7:0]);
    if (group >= frame_groups) return "group at or above N / 360";
    if (list[e][16:8] > 9'd359) return "shift above 359";
    if (list[e][19]) begin
      if (degree == 0 || list[e-1][7:0] != list[e][7:0]) return "repeat flag on a different group";
    end else if (seen.exists(group)) begin
      return "a group again in a layer";
    end
    seen[group] = seen.exists(group) ? seen[group] + 1 : 1;
    if (seen[group] > FIELDS_MAX_REPEATS) return "a group more than four times in a layer";
    degree++;
    if (degree > FIELDS_MAX_DEGREE) return "layer degree above 32";
    if (list[e][17]) begin
      layers++;
      degree = 0;
      seen.delete();
    end
  end
  if (!list[count-1][17]) return "final entry without LAST_IN_LAYER";
  if (layers > layers_field) return "more layers than LAYERS";
  if (layers > FIELDS_MAX_LAYERS) return "more than 135 layers";
  return "";
endfunction

// BITS that the satellite lane admits for a frame of N bits
function automatic bit fields_sat_bits_admitted(int unsigned bits, int unsigned n);
  return bits >= 2 && bits <= 12 && n % bits == 0;
endfunction

// register probes

// unmapped addresses next to mapped blocks and under the top address
// bits, read and written, and the registers they would alias unchanged
task automatic fields_unmapped_probes();
  int unsigned unmapped[] = '{
      'h00034,
      'h0004C,
      'h000C0,
      'h000FC,
      'h003FC,
      'h00600,
      'h007FC,
      'h01144,
      'h01160,
      'h011FC,
      'h0C000,
      'h21018,
      'h30000,
      'h41018,
      'h81018,
      'h90000,
      'hF0400
  };
  u_axil.reg_write(desc_reg(0), 32'h0002_5A03);
  u_axil.reg_write(stream_reg(0, SC_DESC_SIZE), 32'd5);
  u_axil.reg_write(modcod_reg(0), 32'h8000_0102);
  foreach (unmapped[n]) begin
    u_axil.reg_check(unmapped[n], 0, '1, RESP_DECERR);
    u_axil.reg_write(unmapped[n], 32'hFFFF_FFFF, RESP_DECERR);
  end
  for (int unsigned s = STREAMS; s < 8; s++) begin
    u_axil.reg_check(stream_reg(s, SC_DESC_SIZE), 0, '1, RESP_DECERR);
    u_axil.reg_write(stream_reg(s, SC_DESC_SIZE), 32'h1234, RESP_DECERR);
    u_axil.reg_write(stream_reg(s, SC_CTRL), SCTRL_ENABLE, RESP_DECERR);
  end
  u_axil.reg_check(desc_reg(0), 32'h0002_5A03, 32'h000F_FFFF);
  u_axil.reg_check(stream_reg(0, SC_DESC_SIZE), 32'd5);
  for (int unsigned s = 1; s < STREAMS; s++) u_axil.reg_check(stream_reg(s, SC_DESC_SIZE), 0);
  for (int unsigned s = 0; s < STREAMS; s++) u_axil.reg_check(stream_reg(s, SC_CTRL), 0);
  u_axil.reg_check(modcod_reg(0), 32'h8000_0102);
  u_axil.reg_check(REG_RB_SELECT, 0);
  u_axil.reg_check(REG_SAT_GAP_TIMEOUT, 0);
  u_axil.reg_write(stream_reg(0, SC_DESC_SIZE), 0);
  u_axil.reg_write(modcod_reg(0), 0);
  u_axil.reg_check(REG_REFUSED_WRITES, fields_refused);
endtask

// a valid header committed to bank 1 of a slot, its descriptor range
// probed at both ends, then the slot swapped back to its invalid bank 0
task automatic fields_range_probe(input int unsigned slot, input int unsigned base,
                                  input int unsigned count, input int unsigned closed_entries[$],
                                  input int unsigned open_entries[$]);
  u_axil.reg_write(header_reg(slot, 1, HDR_CFG), 32'h0000_0C13);
  u_axil.reg_write(header_reg(slot, 1, HDR_DESC), (count << 16) | base);
  u_axil.reg_write(header_reg(slot, 1, HDR_SHAPE), 32'h0000_2904);
  u_axil.reg_write(header_reg(slot, 1, HDR_BCH), 32'h3458_3F48);
  u_axil.reg_write(REG_CODE_COMMIT, slot);
  foreach (closed_entries[n]) begin
    u_axil.reg_write(desc_reg(closed_entries[n]), 32'h0000_0007, RESP_SLVERR);
    fields_refused++;
  end
  foreach (open_entries[n]) begin
    u_axil.reg_write(desc_reg(open_entries[n]), 32'h0000_0009);
    u_axil.reg_check(desc_reg(open_entries[n]), 32'h0000_0009, 32'h000F_FFFF);
  end
  u_axil.reg_write(REG_CODE_COMMIT, slot);
  u_axil.reg_check(REG_CODE_ACTIVE, 0, 32'h1 << slot);
  foreach (closed_entries[n]) u_axil.reg_write(desc_reg(closed_entries[n]), 32'h0000_0009);
endtask

// ranges whose end lies past the store (DESC_BASE + DESC_COUNT above
// 2^14), whose DESC_COUNT is 2^14 plus a small count, and an empty one
task automatic fields_range_probes();
  int unsigned closed_entries[$];
  int unsigned open_entries  [$];
  closed_entries = '{16380, 16383};
  open_entries   = '{16379};
  fields_range_probe(25, 16380, 10, closed_entries, open_entries);
  closed_entries = '{16000, 16100, 16383};
  open_entries   = '{15999};
  fields_range_probe(26, 16000, 16384 + 10, closed_entries, open_entries);
  closed_entries.delete();
  open_entries = '{199, 200, 201};
  fields_range_probe(27, 200, 0, closed_entries, open_entries);
  u_axil.reg_check(REG_REFUSED_WRITES, fields_refused);
endtask

// code and table variants

task automatic fields_write_header(input int unsigned slot, input int unsigned bank,
                                   ref logic [31:0] header[8]);
  for (int unsigned w = 0; w < 8; w++) u_axil.reg_write(header_reg(slot, bank, w), header[w]);
endtask

// loads one variant into the shadow bank of its slot and commits it;
// returns whether the descriptor rules call it a table error
task automatic fields_load_variant(input fields_variant_t variant, output bit rule_error,
                                   output bit ok);
  logic [31:0] words[$];
  logic [31:0] list[$];
  logic [31:0] header[8];
  int unsigned count;
  int unsigned frame_groups;
  int unsigned place;
  string broken;
  u_score.read_words($sformatf("%s/code_%0d.txt", case_dir, variant.slot), words, ok);
  if (!ok) return;
  for (int unsigned w = 0; w < 8; w++) header[w] = words[w];
  for (int unsigned e = 8; e < words.size(); e++) list.push_back(words[e]);
  frame_groups = header[HDR_CFG][1] ? SHORT_GROUPS : NORMAL_GROUPS;
  broken = fields_rule_broken(header, list, frame_groups);
  if (broken != "") begin
    tb_error(
        $sformatf(
        "code slot %0d of the case breaks a rule before it is changed: %s", variant.slot, broken));
    ok = 1'b0;
    return;
  end
  count = list.size();
  case (variant.kind)
    VARY_LAYERS: header[HDR_SHAPE][7:0] = 8'(variant.value);
    VARY_K_GROUPS: header[HDR_SHAPE][15:8] = 8'(variant.value);
    VARY_COUNT: begin
      count = variant.value;
      while (count <= FIELDS_MAX_CIRCULANTS + 1 && list.size() < count) list.push_back(0);
    end
    VARY_SHIFT: list[variant.entry][16:8] = 9'(variant.value);
    VARY_REPEATS: begin
      logic [31:0] copy = list[variant.entry];
      copy[19] = 1'b1;
      copy[17] = 1'b0;
      for (int unsigned k = 1; k <= variant.value; k++) begin
        copy[16:8] = 9'((32'(list[variant.entry][16:8]) + 17 * k) % 360);
        list.insert(variant.entry + k, copy);
      end
      count = list.size();
    end
    VARY_SPLIT: begin
      list[variant.entry][17] = 1'b1;
      header[HDR_SHAPE][7:0]  = header[HDR_SHAPE][7:0] + 8'd1;
    end
    default: ;
  endcase
  header[HDR_DESC][30:16] = 15'(count);
  broken = fields_rule_broken(header, list, frame_groups);
  rule_error = broken != "";
  if (rule_error != variant.table_error) begin
    tb_error($sformatf("code slot %0d variant: the rules give '%s'", variant.slot, broken));
    ok = 1'b0;
    return;
  end
  // a count past the store's end keeps the real list at its top
  place = count > FIELDS_MAX_CIRCULANTS + 1 ? DESC_ENTRIES - list.size() : fields_variant_next;
  header[HDR_DESC][13:0] = 14'(place);
  for (int unsigned e = 0; e < list.size(); e++) u_axil.reg_write(desc_reg(place + e), list[e]);
  if (place == fields_variant_next) fields_variant_next += list.size();
  fields_write_header(variant.slot, 0, header);
  u_axil.reg_write(REG_CODE_COMMIT, variant.slot);
  u_axil.reg_check(REG_CODE_ACTIVE, 0, 32'h1 << variant.slot);
  tb_info($sformatf(
          "code slot %0d: DESC_COUNT %0d LAYERS %0d K_GROUPS %0d, %s",
          variant.slot,
          header[HDR_DESC][30:16],
          header[HDR_SHAPE][7:0],
          header[HDR_SHAPE][15:8],
          rule_error ? broken : "no rule broken"
          ));
endtask

// a case table set with BITS replaced, into a given bank of another set
task automatic fields_load_bits(input int unsigned from_set, input int unsigned to_set,
                                input int unsigned bank, input int unsigned bits, output bit ok);
  logic [31:0] words[$];
  read_table_set(from_set, words, ok);
  if (!ok) return;
  words[TBL_MOD][7:4] = 4'(bits);
  for (int unsigned w = 0; w < 64; w++) u_axil.reg_write(table_reg(to_set, bank, w), words[w]);
  u_axil.reg_write(REG_TABLE_COMMIT, to_set);
endtask

// memory lane of stream 0

task automatic fields_setup_ring(input logic [AXI_ADDR_W-1:0] base, input int unsigned entries);
  fields_ring_base = base;
  u_axil.reg_write(stream_reg(0, SC_DESC_BASE_LO), base[31:0]);
  u_axil.reg_write(stream_reg(0, SC_DESC_BASE_HI), 32'(base[39:32]));
  u_axil.reg_write(stream_reg(0, SC_DESC_SIZE), entries);
  desc_size[0] = entries;
endtask

task automatic fields_post(input int unsigned frame, input int unsigned count, output bit ok);
  cell_queue_t cells;
  logic [AXI_ADDR_W-1:0] buffer = fields_cell_buffer(frame);
  logic [AXI_ADDR_W-1:0] entry;
  logic [31:0] rd;
  logic [1:0] resp;
  read_cells(frame, cells, ok);
  if (!ok) return;
  for (int unsigned n = 0; n < cells.size(); n += 4) begin
    logic [127:0] beat = '0;
    for (int unsigned k = 0; k < 4 && n + k < cells.size(); k++) beat[32*k+:32] = cells[n+k];
    u_mem.write_beat(buffer + AXI_ADDR_W'(4 * n), beat);
  end
  ok = 1'b0;
  for (int unsigned tries = 0; tries < 100000; tries++) begin
    u_axil.reg_read(stream_reg(0, SC_DESC_RD), rd, resp);
    if (resp === RESP_OKAY && (desc_wr[0] + 1) % desc_size[0] != 32'(rd[15:0])) begin
      ok = 1'b1;
      break;
    end
    repeat (64) @(posedge clk);
  end
  if (!ok) begin
    tb_error("stream 0 descriptor ring never drained");
    return;
  end
  entry = fields_ring_base + AXI_ADDR_W'(DESC_ENTRY_BYTES) * AXI_ADDR_W'(desc_wr[0]);
  u_mem.write_word(entry + 0, {buffer[31:4], 4'h0});
  u_mem.write_word(entry + 4, 32'(buffer[39:32]));
  u_mem.write_word(entry + 8, count);
  u_mem.write_word(entry + 12,
                   32'(frames[frame].code_slot) | (32'(frames[frame].table_set) << 8)
                     | (32'(frames[frame].modcod) << 16));
  u_mem.write_word(entry + 16, frames[frame].noise_scale);
  for (int unsigned w = 5; w < 8; w++) u_mem.write_word(entry + 4 * w, 0);
  fields_entries[entry] = 1'b1;
  desc_wr[0] = (desc_wr[0] + 1) % desc_size[0];
  u_axil.reg_write(stream_reg(0, SC_DESC_WR), desc_wr[0]);
endtask

// waits until a stream has taken a number of records
task automatic fields_wait_records_taken(input int unsigned stream, input int unsigned target,
                                         output bit ok);
  longint unsigned start = core_cycles;
  ok = 1'b1;
  while (records_seen[stream] < target) begin
    if (core_cycles - start > 2 * FRAME_CYCLES) begin
      tb_error($sformatf("stream %0d: %0d records of %0d", stream, records_seen[stream], target));
      ok = 1'b0;
      return;
    end
    repeat (200) @(posedge clk);
  end
endtask

task automatic fields_wait_admitted(output bit ok);
  u_axil.reg_poll(stream_reg(0, SC_DESC_RD), desc_wr[0], 32'hFFFF, 40000, ok);
  if (!ok) tb_error("stream 0: posted descriptors never all admitted");
endtask

// records of stream 0 from its own output ring
task automatic fields_drain();
  logic [31:0] wr;
  logic [ 1:0] resp;
  u_axil.reg_read(stream_reg(0, SC_OUT_WR), wr, resp);
  if (resp !== RESP_OKAY || 32'(wr[15:0]) >= FIELDS_OUT_SIZE) begin
    tb_error(
        $sformatf(
        "stream 0 OUT_WR read %0d (response %0d) in a ring of %0d", wr[15:0], resp, FIELDS_OUT_SIZE
        ));
    return;
  end
  while (fields_out_rd != 32'(wr[15:0])) begin
    logic [AXI_ADDR_W-1:0] base = FIELDS_OUT_RING + AXI_ADDR_W'(RECORD_BYTES) * fields_out_rd;
    logic [31:0] words[$];
    int unsigned beats = record_beats(u_mem.read_word(base + 8));
    bit beyond = 1'b0;
    if ($isunknown(u_mem.read_word(base))) begin
      tb_error($sformatf("stream 0 record %0d: status never written", fields_out_rd));
    end
    for (int unsigned n = 0; n < 4 * beats; n++) words.push_back(u_mem.read_word(base + 4 * n));
    for (int unsigned b = beats; b < RECORD_BYTES / 16; b++) begin
      if (u_mem.written(base + AXI_ADDR_W'(16 * b))) beyond = 1'b1;
    end
    u_score.check_record(0, words, beyond);
    u_mem.clear_range(base, longint'(RECORD_BYTES));
    records_seen[0]++;
    fields_out_rd = (fields_out_rd + 1) % FIELDS_OUT_SIZE;
    u_axil.reg_write(stream_reg(0, SC_OUT_RD), fields_out_rd);
  end
endtask

task automatic fields_collect(input longint unsigned max_cycles, output bit ok);
  longint unsigned start = core_cycles;
  ok = 1'b0;
  while (core_cycles - start < max_cycles) begin
    fields_drain();
    drain_stream(1, 1'b1);
    if (!fields_offering && u_score.outstanding_total() == 0) begin
      ok = 1'b1;
      break;
    end
    repeat (200) @(posedge clk);
  end
  if (!ok) begin
    for (int unsigned s = 0; s < 2; s++) begin
      report_stream(s);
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

// every memory frame in list order; the last ones go through a ring of
// 65,535 entries from entry 65,534 on, which a flush of a paused ring
// reaches
task automatic fields_offer_memory(output bit ok);
  int long_frames[$];
  ok = 1'b1;
  foreach (frames[n]) begin
    if (frames[n].lane != 0) continue;
    if (frames[n].modcod == FIELDS_LONG_RING_MODCOD) begin
      long_frames.push_back(n);
      continue;
    end
    if (frames[n].modcod == FIELDS_CAP_ZERO_MODCOD) begin
      fields_wait_admitted(ok);
      if (!ok) return;
      u_axil.reg_write(stream_reg(0, SC_ITER), 32'hFF00);
    end
    fields_post(n, frames[n].modcod == FIELDS_ZERO_COUNT_MODCOD ? 0 : frames[n].cells, ok);
    if (!ok) return;
    if (frames[n].modcod == FIELDS_CAP_ZERO_MODCOD) begin
      fields_wait_admitted(ok);
      if (!ok) return;
      u_axil.reg_write(stream_reg(0, SC_ITER), 32'hFFFF);
    end
  end

  // a flush discards frames waiting for the decoder, so the ring moves only
  // once every earlier record is out
  fields_wait_admitted(ok);
  if (!ok) return;
  fields_wait_records_taken(0, frames_of(0) - long_frames.size(), ok);
  if (!ok) return;
  set_stream_ctrl(0, SCTRL_ENABLE | SCTRL_PAUSE);
  fields_setup_ring(FIELDS_LONG_RING, FIELDS_LONG_SIZE);
  u_axil.reg_write(stream_reg(0, SC_DESC_WR), FIELDS_LONG_SIZE - 1);
  u_axil.reg_write(stream_reg(0, SC_FLUSH), SC_FLUSH_FLUSH_MASK);
  u_axil.reg_check(stream_reg(0, SC_DESC_RD), FIELDS_LONG_SIZE - 1);
  desc_wr[0] = FIELDS_LONG_SIZE - 1;
  set_stream_ctrl(0, SCTRL_ENABLE);
  foreach (long_frames[k]) begin
    fields_post(long_frames[k], frames[long_frames[k]].cells, ok);
    if (!ok) return;
  end
  fields_wait_admitted(ok);
  u_axil.reg_check(stream_reg(0, SC_DESC_RD), long_frames.size() - 1);
endtask

// satellite lane of stream 1

// the first frame pauses for far longer than the low bits of the gap
// timeout, and the coalescing timeout and count have their top bits set
// above low bits that the frames of the test reach
localparam logic [31:0] FIELDS_GAP_TIMEOUT = 32'h0080_012C;
localparam logic [31:0] FIELDS_IRQ_COAL = {24'h80_0064, 8'd130};
// a BITS that divides N and is not served passes admission
localparam int unsigned FIELDS_SAT_ODD_BITS = 9;
localparam int unsigned FIELDS_GAP_CELL = 600;
localparam int unsigned FIELDS_GAP_PORT_CYCLES = 1500;

task automatic fields_sat_drop(input int unsigned frame, input int unsigned modcod,
                               input int unsigned cause, input int unsigned count, output bit ok);
  post_sat_cells(frame, modcod, 16, 0, ok);
  if (!ok) return;
  wait_sat_sent(32'(FRAME_CYCLES), ok);
  if (!ok) return;
  wait_drop(1, cause, count, ok);
endtask

task automatic fields_offer_sat(input int sat[$], input int unsigned bits_list[$], output bit ok);
  cell_queue_t cells;
  logic [31:0] index_before[2];
  int unsigned unmapped = 0;
  ok = 1'b1;

  // a gap of about 3,000 core cycles inside the first frame
  read_cells(sat[0], cells, ok);
  if (!ok) return;
  u_sat.push_frame(cells, 1, frames[sat[0]].modcod, FIELDS_GAP_CELL, 0);
  for (int unsigned n = FIELDS_GAP_CELL; n < cells.size(); n++) begin
    u_sat.push_cell(cells[n], u_sat.sideband(1'b0, frames[sat[0]].modcod, 1),
                    n == FIELDS_GAP_CELL ? FIELDS_GAP_PORT_CYCLES : 0);
  end
  fields_wait_records_taken(1, 1, ok);
  if (!ok) return;
  u_axil.reg_check(stream_reg(1, SC_DROPS + 4 * DROP_GAP), 0);
  post_sat_frame(sat[1], 0, 0, ok);
  if (!ok) return;
  fields_wait_records_taken(1, 2, ok);
  if (!ok) return;

  // the MODCOD mapped to a set of 9 bits a cell: the frame takes N / 9
  // cells, repeated from its start, and ends with TABLE
  u_axil.reg_write(modcod_reg(frames[sat[2]].modcod),
                   (32'(FIELDS_SAT_SET + bits_list.size()) << 8) | 32'(frames[sat[2]].code_slot) |
                       (32'h1 << 31));
  read_cells(sat[2], cells, ok);
  if (!ok) return;
  for (int unsigned n = 0; cells.size() < FIELDS_SHORT_N / FIELDS_SAT_ODD_BITS; n++) begin
    cells.push_back(cells[n]);
  end
  u_sat.push_frame(cells, 1, frames[sat[2]].modcod, 0, 0);
  fields_wait_records_taken(1, 3, ok);
  if (!ok) return;
  u_axil.reg_write(
      modcod_reg(frames[sat[2]].modcod),
      (32'(frames[sat[2]].table_set) << 8) | 32'(frames[sat[2]].code_slot) | (32'h1 << 31));

  // three completions of a coalescing count of 130, long after the first
  u_axil.reg_check(stream_reg(1, SC_IRQ_STATUS), 0);
  tb_check_eq(64'(u_irq.stream_rises[1]), 0, "irq_stream[1] rises before 130 completions");

  // BITS values that the admission check refuses
  foreach (bits_list[k]) begin
    unmapped++;
    fields_sat_drop(sat[1], FIELDS_SAT_MODCOD + k, DROP_UNMAPPED, unmapped, ok);
    if (!ok) return;
  end

  // a quota of 0 admits nothing
  u_axil.reg_write(stream_reg(1, SC_QUOTA), 0);
  fields_sat_drop(sat[1], frames[sat[1]].modcod, DROP_QUOTA, 1, ok);
  if (!ok) return;
  u_axil.reg_write(stream_reg(1, SC_QUOTA), SLOTS - 1);

  // stream fields past STREAMS that a narrow decode would take for a
  // stream of the build
  if (STREAMS < 8) begin
    for (int unsigned s = 0; s < 2; s++) read_reg(stream_reg(s, SC_NEXT_INDEX), index_before[s]);
    for (int unsigned field = STREAMS + 1; field < 8; field += 4) begin
      u_sat.push_cell(32'h0001_0001, u_sat.sideband(1'b1, frames[sat[1]].modcod, field), 20);
      u_sat.push_cell(32'h0001_0001, u_sat.sideband(1'b0, frames[sat[1]].modcod, field), 0);
    end
    wait_sat_sent(1000, ok);
    repeat (100) @(posedge clk);
    u_axil.reg_check(REG_ERR_CAUSE, ERR_SAT_PROTOCOL_MASK, ERR_SAT_PROTOCOL_MASK);
    for (int unsigned s = 0; s < 2; s++) begin
      u_axil.reg_check(stream_reg(s, SC_NEXT_INDEX), index_before[s]);
    end
  end
endtask

// registers, codes, descriptors, rings and both lanes at the edges of
// their fields
task automatic test_fields_edges();
  bit ok;
  bit ok_memory;
  bit ok_sat;
  bit ok_collect;
  int memory[$];
  int sat[$];
  int unsigned memory_indices[$];
  int unsigned sat_indices[$];
  int unsigned bits_list[$] = '{0, 1, 7, 11, 13, 14, 15};
  int unsigned table_bits[int unsigned];
  int unsigned drops[DROP_CAUSES];
  int unsigned beats_read[int unsigned];
  bit rule_error;
  bit table_error_slot[int unsigned];
  fields_variant_t variants[$];

  power_on_reset();
  fields_refused = 0;
  fields_variant_next = FIELDS_VARIANT_BASE;
  fields_unmapped_probes();
  fields_range_probes();

  load_case("top_fields", ok);
  if (!ok) return;
  pick_frames(1, 3, sat, ok);
  if (!ok) return;
  pick_frames(0, frames_of(0), memory, ok);
  if (!ok) return;

  // code variants: LAYERS, K_GROUPS, DESC_COUNT, SHIFT, degree, repeats and
  // layer count at and past their limits and at the top of their fields
  variants = '{
      '{1, VARY_LAYERS, 0, 0, 1'b1},
      '{2, VARY_LAYERS, 3, 0, 1'b1},
      '{3, VARY_LAYERS, 131, 0, 1'b0},
      '{4, VARY_LAYERS, 255, 0, 1'b0},
      '{5, VARY_LAYERS, 5, 0, 1'b0},
      '{6, VARY_K_GROUPS, 169, 0, 1'b1},
      '{7, VARY_K_GROUPS, 45, 0, 1'b1},
      '{8, VARY_COUNT, 0, 0, 1'b1},
      '{9, VARY_COUNT, 1025, 0, 1'b1},
      '{10, VARY_COUNT, 16384 + 128, 0, 1'b1},
      '{11, VARY_SHIFT, 360, 25, 1'b1},
      '{12, VARY_SHIFT, 511, 25, 1'b1},
      '{14, VARY_REPEATS, 1, 2, 1'b1},
      '{15, VARY_REPEATS, 3, 1, 1'b1},
      '{16, VARY_SPLIT, 0, 1, 1'b1},
      '{17, VARY_LAYERS, 136, 0, 1'b0}
  };
  foreach (variants[k]) begin
    fields_load_variant(variants[k], rule_error, ok);
    if (!ok) return;
    table_error_slot[variants[k].slot] = rule_error;
  end

  // memory table sets whose BITS does not divide N, so the cell count of
  // N / BITS rounded down is wrong
  table_bits[9]  = 7;
  table_bits[10] = 11;
  foreach (table_bits[set]) begin
    fields_load_bits(set, set, 0, table_bits[set], ok);
    if (!ok) return;
  end

  // satellite table sets with BITS that admission refuses, and one it
  // admits
  foreach (bits_list[k]) begin
    tb_check(!fields_sat_bits_admitted(bits_list[k], FIELDS_SHORT_N), $sformatf(
             "BITS %0d passes the satellite admission rule", bits_list[k]));
    fields_load_bits(frames[sat[0]].table_set, FIELDS_SAT_SET + k, 1, bits_list[k], ok);
    if (!ok) return;
    u_axil.reg_write(
        modcod_reg(FIELDS_SAT_MODCOD + k),
        (32'(FIELDS_SAT_SET + k) << 8) | 32'(frames[sat[0]].code_slot) | (32'h1 << 31));
  end
  tb_check(fields_sat_bits_admitted(FIELDS_SAT_ODD_BITS, FIELDS_SHORT_N),
           "BITS 9 fails the satellite admission rule");
  fields_load_bits(frames[sat[0]].table_set, FIELDS_SAT_SET + bits_list.size(), 1,
                   FIELDS_SAT_ODD_BITS, ok);
  if (!ok) return;

  // expected records: the model's, and TABLE where a variant or a set
  // breaks a rule that the model was not given
  expect_all();
  foreach (memory[n]) begin
    int unsigned frame = memory[n];
    int unsigned set = frames[frame].table_set;
    int unsigned slot = frames[frame].code_slot;
    if (table_error_slot.exists(slot) && table_error_slot[slot]) begin
      u_score.expect_error(0, frames[frame].index, 4'(ERROR_TABLE));
    end
    if (table_bits.exists(set)) begin
      tb_check(frames[frame].cells * table_bits[set] != FIELDS_SHORT_N && expected_word(
               0, frames[frame].index, 1) == ((32'(ERROR_CELL_COUNT) << 16) | 32'h0300), $sformatf(
               "memory frame %0d of %0d cells: no CELL_COUNT from the count or the model",
               frame,
               frames[frame].cells
               ));
    end
    memory_indices.push_back(frames[frame].index);
    beats_read[frame] = 0;
  end
  foreach (sat[n]) sat_indices.push_back(frames[sat[n]].index);
  u_score.expect_error(1, frames[sat[2]].index, 4'(ERROR_TABLE));
  foreach (memory[n]) begin
    if (frames[memory[n]].modcod == FIELDS_CAP_TOP_MODCOD) begin
      tb_check_eq(64'(expected_word(0, frames[memory[n]].index, 1)), 64'h0000_41FF,
                  "model record of the frame at CAP 255");
    end
    if (frames[memory[n]].modcod == FIELDS_CAP_ZERO_MODCOD) begin
      tb_check_eq(64'(expected_word(0, frames[memory[n]].index, 1)), 64'h0000_4101,
                  "model record of the frame at CAP 0");
    end
  end

  // rings of stream 0 at the 2^32 boundary, three entries and records each
  fields_setup_ring(FIELDS_DESC_RING, FIELDS_DESC_SIZE);
  u_axil.reg_write(stream_reg(0, SC_DESC_WR), 0);
  desc_wr[0] = 0;
  u_mem.clear_range(FIELDS_OUT_RING, longint'(FIELDS_OUT_SIZE) * RECORD_BYTES);
  u_axil.reg_write(stream_reg(0, SC_OUT_BASE_LO), FIELDS_OUT_RING[31:0]);
  u_axil.reg_write(stream_reg(0, SC_OUT_BASE_HI), 32'(FIELDS_OUT_RING[39:32]));
  u_axil.reg_write(stream_reg(0, SC_OUT_SIZE), FIELDS_OUT_SIZE);
  u_axil.reg_write(stream_reg(0, SC_OUT_RD), 0);
  fields_out_rd   = 0;
  records_seen[0] = 0;
  set_stream_ctrl(0, SCTRL_ENABLE);
  setup_sat_stream(1, 8);
  u_axil.reg_write(stream_reg(1, SC_IRQ_COAL), FIELDS_IRQ_COAL);
  u_axil.reg_write(REG_SAT_GAP_TIMEOUT, FIELDS_GAP_TIMEOUT);
  u_score.open_dump($sformatf("%s/records_%s.txt", dump_dir, test_name));
  fields_desc_reads.delete();
  fields_cell_reads.delete();
  fields_writes.delete();
  fields_entries.delete();
  fields_watch = 1'b1;
  fields_offering = 1'b1;
  enable_engine();

  fork
    begin
      fields_offer_memory(ok_memory);
      if (ok_memory) fields_offer_sat(sat, bits_list, ok_sat);
      fields_offering = 1'b0;
    end
    fields_collect(4 * FRAME_CYCLES, ok_collect);
  join
  fields_watch = 1'b0;
  if (!ok_memory || !ok_sat || !ok_collect) return;

  // every descriptor read at a posted entry, every cell read inside its
  // frame's buffer, every write inside an output ring
  foreach (fields_desc_reads[n]) begin
    tb_check(fields_entries.exists(fields_desc_reads[n].addr
             ) && fields_desc_reads[n].beats * 16 <= DESC_ENTRY_BYTES, $sformatf(
             "descriptor read of %0d beats at 0x%010h",
             fields_desc_reads[n].beats,
             fields_desc_reads[n].addr
             ));
  end
  foreach (fields_cell_reads[n]) begin
    fields_burst_t burst = fields_cell_reads[n];
    int unsigned frame = int'(burst.addr[39:32]) - FIELDS_CELL_HIGH;
    logic [AXI_ADDR_W-1:0] buffer = fields_cell_buffer(frame);
    if (burst.addr < buffer) begin
      frame--;
      buffer = fields_cell_buffer(frame);
    end
    if (!beats_read.exists(
            frame
        ) || burst.addr + AXI_ADDR_W'(16 * burst.beats) > buffer + AXI_ADDR_W'(fields_cell_bytes(
            frames[frame].cells
        ))) begin
      tb_error(
          $sformatf(
          "cell read of %0d beats at 0x%010h outside every cell buffer", burst.beats, burst.addr));
    end else begin
      beats_read[frame] += burst.beats;
    end
  end
  foreach (memory[n]) begin
    int unsigned frame = memory[n];
    logic [31:0] result = expected_word(0, frames[frame].index, 1);
    longint unsigned want = fields_cell_bytes(frames[frame].cells) / 16;
    // a frame that ends with TABLE may or may not have its cells read
    if (result[19:16] == 4'(ERROR_CELL_COUNT)) want = 0;
    if (result[19:16] == 4'(ERROR_TABLE) && beats_read[frame] == 0) want = 0;
    tb_check_eq(64'(beats_read[frame]), 64'(want), $sformatf(
                "memory frame %0d: cell beats read", frame));
  end
  foreach (fields_writes[n]) begin
    logic [AXI_ADDR_W-1:0] addr = fields_writes[n].addr;
    logic [AXI_ADDR_W-1:0] own_end = FIELDS_OUT_RING + AXI_ADDR_W'(RECORD_BYTES * FIELDS_OUT_SIZE);
    logic [AXI_ADDR_W-1:0] sat_end = out_ring_base(1) + AXI_ADDR_W'(RECORD_BYTES * 8);
    tb_check((addr >= FIELDS_OUT_RING && addr < own_end) || (addr >= out_ring_base(1
             ) && addr < sat_end), $sformatf(
             "record write at 0x%010h outside both output rings", addr));
  end
  tb_check(fields_cell_reads.size() != 0 && fields_writes.size() != 0,
           "no cell read or record write was seen");

  // the accesses that cross 2^32 were made
  tb_check(fields_read_at(fields_desc_reads, FIELDS_DESC_RING + 2 * DESC_ENTRY_BYTES),
           "no descriptor read of entry 2 of the three-entry ring");
  tb_check(fields_read_at(
           fields_desc_reads, FIELDS_LONG_RING + 40'(DESC_ENTRY_BYTES) * 40'(FIELDS_LONG_SIZE - 1)),
           "no descriptor read of entry 65,534 of the long ring");
  tb_check(fields_read_at(fields_writes, FIELDS_OUT_RING + 2 * RECORD_BYTES),
           "no record write at position 2 of the output ring");
  foreach (memory[n]) begin
    int unsigned frame = memory[n];
    if (beats_read[frame] != 0) begin
      logic [AXI_ADDR_W-1:0] upper = {8'(FIELDS_CELL_HIGH + frame + 1), 32'h0};
      tb_check(fields_read_at(fields_cell_reads, upper), $sformatf(
               "memory frame %0d: no cell read at 0x%010h", frame, upper));
    end
  end

  // counters and state after the traffic
  check_record_totals(0, memory_indices);
  check_record_totals(1, sat_indices);
  u_axil.reg_check(stream_reg(0, SC_FRAMES_IN), memory.size());
  u_axil.reg_check(stream_reg(0, SC_OUT_WR), fields_out_rd);
  u_axil.reg_check(stream_reg(1, SC_FRAMES_IN), sat.size());
  u_axil.reg_check(stream_reg(1, SC_NEXT_INDEX), sat.size() + bits_list.size() + 1);
  foreach (drops[c]) drops[c] = 0;
  drops[DROP_UNMAPPED] = bits_list.size();
  drops[DROP_QUOTA] = 1;
  check_drops(1, drops);
  drops[DROP_UNMAPPED] = 0;
  drops[DROP_QUOTA] = 0;
  check_drops(0, drops);
  u_axil.reg_check(REG_ERR_CAUSE,
                   ERR_REFUSED_WRITE_MASK | ERR_SAT_DROP_MASK | ERR_TABLE_MASK |
                       (STREAMS < 8 ? ERR_SAT_PROTOCOL_MASK : 0));
  u_axil.reg_check(REG_REFUSED_WRITES, fields_refused);
  wait_idle(400, ok);
  for (int unsigned slot = 0; slot < CODE_SLOTS; slot++) begin
    for (int unsigned bank = 0; bank < 2; bank++) begin
      u_axil.reg_check(code_inflight_reg(slot, bank), 0);
      u_axil.reg_check(table_inflight_reg(slot, bank), 0);
    end
  end
  tb_check(u_sat.cells_lost == 0, "satellite cells presented while tready was low");
endtask

// slot quota at its field's top and at 0, the pool readback window past
// the subslots, in-flight counts of frames held behind a full ring, and a
// budget above 127 with no whole slot free

localparam int unsigned FIELDS_HOLD_CYCLES = 30_000;
localparam int unsigned FIELDS_BUDGET_MODCOD = 62;
localparam int unsigned FIELDS_BUDGET_STOP = 200;

// FRAMES_IN reaches a count and stays there
task automatic fields_hold_at(input int unsigned admitted, input string what, output bit ok);
  u_axil.reg_poll(stream_reg(0, SC_FRAMES_IN), admitted, '1, 20000, ok);
  if (!ok) begin
    report_stream(0);
    tb_error($sformatf("%s: FRAMES_IN never reached %0d", what, admitted));
    return;
  end
  repeat (FIELDS_HOLD_CYCLES) @(posedge clk);
  u_axil.reg_check(stream_reg(0, SC_FRAMES_IN), admitted);
  u_axil.reg_check(stream_reg(0, SC_DESC_RD), admitted % desc_size[0]);
endtask

task automatic fields_wait_records(input int unsigned count, output bit ok);
  longint unsigned start = core_cycles;
  ok = 1'b0;
  while (core_cycles - start < FRAME_CYCLES) begin
    drain_stream(0, 1'b1);
    if (records_seen[0] >= count) begin
      ok = 1'b1;
      break;
    end
    repeat (200) @(posedge clk);
  end
  if (!ok) tb_error($sformatf("stream 0: %0d records of %0d", records_seen[0], count));
endtask

task automatic test_fields_slots();
  bit ok;
  int normal[$];
  int counted[$];
  int filler[$];
  int budget_frame = -1;
  int unsigned indices[$];
  int unsigned quota_limit;
  int unsigned refused = 0;
  int unsigned held;
  int unsigned bursts_before;
  logic [31:0] value;
  logic [31:0] inflight[2];
  logic [31:0] header[8];
  logic [31:0] words[64];

  power_on_reset();
  load_case("top_fields_slots", ok);
  if (!ok) return;
  foreach (frames[n]) begin
    if (frames[n].stream == 1) filler.push_back(n);
    else if (frames[n].modcod == FIELDS_BUDGET_MODCOD) budget_frame = n;
    else if (frames[n].code_slot == 0) normal.push_back(n);
    else counted.push_back(n);
    if (frames[n].stream == 0) indices.push_back(frames[n].index);
  end
  if (normal.size() != 6 || counted.size() < 64 || budget_frame < 0 || filler.size() < SLOTS - 1)
  begin
    tb_error("case top_fields_slots lacks the frames of a phase");
    return;
  end
  expect_all();
  u_score.load_expected($sformatf(
                        "%s/expect_%0d_at_%0d.txt", case_dir, budget_frame, FIELDS_BUDGET_STOP), 0,
                        frames[budget_frame].index, ok);
  if (!ok) return;
  u_score.open_dump($sformatf("%s/records_%s.txt", dump_dir, test_name));

  // an output ring of one record is always full
  setup_memory_stream(0, 8, 1);
  u_axil.reg_write(stream_reg(0, SC_QUOTA), 4);
  enable_engine();
  bursts_before = u_mem.write_bursts;
  foreach (normal[k]) begin
    post_memory_frame(normal[k], ok);
    if (!ok) return;
  end
  quota_limit = 4 < SLOTS - 1 ? 4 : SLOTS - 1;
  fields_hold_at(quota_limit, "QUOTA 4", ok);
  if (!ok) return;
  u_axil.reg_write(stream_reg(0, SC_QUOTA), 7);
  fields_hold_at(SLOTS - 1, "QUOTA 7", ok);
  if (!ok) return;
  u_axil.reg_check(stream_reg(0, SC_OUT_WR), 0);
  tb_check_eq(64'(u_mem.write_bursts), 64'(bursts_before), "record writes into a ring of one");

  // readback of subslots 16 and up, which a 4-bit subslot would alias to
  // the slots holding the frames
  if (4 * SLOTS <= 16) begin
    held = 0;
    for (int unsigned p = 0; p < SLOTS; p++) begin
      for (int unsigned w = 0; w < 4; w++) begin
        read_pool(4 * p, 0, w, 1'b0, value);
        if (value != 0) held++;
        read_pool(4 * p + 16, 0, w, 1'b0, value);
        tb_check_eq(64'(value), 0, $sformatf("readback of subslot %0d word %0d", 4 * p + 16, w));
      end
    end
    tb_check(held != 0, "no held frame read back from its subslot");
  end

  // a quota of 0 admits nothing, also once the slots are free
  u_axil.reg_write(stream_reg(0, SC_QUOTA), 0);
  u_axil.reg_write(stream_reg(0, SC_OUT_SIZE), 8);
  out_size[0] = 8;
  fields_wait_records(SLOTS - 1, ok);
  if (!ok) return;
  fields_hold_at(SLOTS - 1, "QUOTA 0", ok);
  if (!ok) return;
  u_axil.reg_write(stream_reg(0, SC_QUOTA), 7);
  fields_wait_records(normal.size(), ok);
  if (!ok) return;

  // frames with a wrong cell count behind a full ring; the banks they use
  // are copied to the other banks and committed, so the frames still to be
  // admitted see the same code and tables
  for (int unsigned w = 0; w < 8; w++) begin
    read_reg(header_reg(1, 1, w), header[w]);
    u_axil.reg_write(header_reg(1, 0, w), header[w]);
  end
  for (int unsigned w = 0; w < 64; w++) begin
    read_reg(table_reg(1, 1, w), words[w]);
    u_axil.reg_write(table_reg(1, 0, w), words[w]);
  end
  u_axil.reg_write(stream_reg(0, SC_OUT_SIZE), 0);
  out_size[0] = 0;
  u_axil.reg_write(stream_reg(0, SC_DESC_SIZE), 128);
  desc_size[0]  = 128;
  bursts_before = u_mem.write_bursts;
  foreach (counted[k]) begin
    post_memory_frame(counted[k], ok);
    if (!ok) return;
  end
  repeat (FIELDS_HOLD_CYCLES) @(posedge clk);
  read_reg(stream_reg(0, SC_FRAMES_IN), value);
  held = value - normal.size();
  read_reg(code_inflight_reg(1, 1), inflight[0]);
  read_reg(table_inflight_reg(1, 1), inflight[1]);
  tb_info($sformatf("%0d frames with a wrong count admitted behind the full ring", held));
  tb_check(held != 0, "no frame admitted behind the full ring");
  tb_check_eq(64'(inflight[0]), 64'(held), "code slot 1 bank 1 in-flight count");
  tb_check_eq(64'(inflight[1]), 64'(held), "table set 1 bank 1 in-flight count");
  u_axil.reg_check(stream_reg(0, SC_OUT_WR), normal.size() % 8);
  tb_check_eq(64'(u_mem.write_bursts), 64'(bursts_before), "record writes into a ring of size 0");
  u_axil.reg_write(REG_CODE_COMMIT, 1);
  u_axil.reg_write(REG_TABLE_COMMIT, 1);
  u_axil.reg_write(header_reg(1, 1, HDR_CFG), header[HDR_CFG], RESP_SLVERR);
  u_axil.reg_write(table_reg(1, 1, TBL_QAM), words[TBL_QAM], RESP_SLVERR);
  refused += 2;
  u_axil.reg_write(stream_reg(0, SC_OUT_SIZE), 8);
  out_size[0] = 8;
  fields_wait_records(normal.size() + counted.size(), ok);
  if (!ok) return;
  u_axil.reg_check(code_inflight_reg(1, 1), 0);
  u_axil.reg_check(table_inflight_reg(1, 1), 0);
  u_axil.reg_write(header_reg(1, 1, HDR_CFG), header[HDR_CFG]);

  // a frame that never converges, at CAP 255 and BUDGET 200, while the
  // normal frames of stream 1 hold every other slot behind a full ring
  setup_memory_stream(1, 8, 8);
  u_axil.reg_write(stream_reg(1, SC_OUT_SIZE), 0);
  out_size[1] = 0;
  foreach (filler[k]) begin
    post_memory_frame(filler[k], ok);
    if (!ok) return;
  end
  u_axil.reg_poll(stream_reg(1, SC_FRAMES_IN), SLOTS - 1, '1, 20000, ok);
  tb_check(ok, "stream 1 never held SLOTS - 1 slots");
  if (!ok) return;
  u_axil.reg_write(stream_reg(0, SC_ITER), (FIELDS_BUDGET_STOP << 8) | 255);
  post_memory_frame(budget_frame, ok);
  if (!ok) return;
  fields_wait_records(indices.size(), ok);
  if (!ok) return;
  u_axil.reg_write(stream_reg(1, SC_OUT_SIZE), 8);
  out_size[1] = 8;
  collect_or_report(FRAME_CYCLES, ok);
  if (!ok) return;

  check_record_totals(0, indices);
  u_axil.reg_check(stream_reg(0, SC_FRAMES_IN), indices.size());
  u_axil.reg_check(stream_reg(1, SC_FRAMES_IN), filler.size());
  u_axil.reg_check(REG_REFUSED_WRITES, refused);
  wait_idle(400, ok);
endtask

// memory frames whose BITS divides N but is not served: the cell count
// N / BITS is right, so each ends with TABLE, not CELL_COUNT; four of
// rotated sets from the model, and square QAM with BITS 15 and 1, which
// the test writes over two sets of the case
task automatic test_fields_bits();
  bit ok;
  int memory[$];
  int unsigned indices[$];
  int unsigned square_bits[int unsigned];
  int unsigned table_errors = 0;
  logic [31:0] words[$];
  logic [31:0] status1;
  start_case("top_fields_bits", 8, ok);
  if (!ok) return;
  pick_frames(0, frames_of(0), memory, ok);
  if (!ok) return;
  square_bits[5] = 15;
  square_bits[6] = 1;
  foreach (square_bits[set]) begin
    read_table_set(set, words, ok);
    if (!ok) return;
    words[TBL_MOD][7:4] = 4'(square_bits[set]);
    for (int unsigned w = 0; w < 64; w++) u_axil.reg_write(table_reg(set, 0, w), words[w]);
    u_axil.reg_write(REG_TABLE_COMMIT, set);
  end
  expect_all();
  foreach (memory[n]) begin
    int unsigned frame = memory[n];
    int unsigned set = frames[frame].table_set;
    if (square_bits.exists(set)) begin
      tb_check_eq(64'(frames[frame].cells * square_bits[set]), 64'(FIELDS_SHORT_N), $sformatf(
                  "cells of the square QAM frame of %0d bits a cell", square_bits[set]));
      u_score.expect_error(0, frames[frame].index, 4'(ERROR_TABLE));
    end
    status1 = expected_word(0, frames[frame].index, 1);
    if (status1[19:16] == 4'(ERROR_TABLE)) table_errors++;
    indices.push_back(frames[frame].index);
  end
  tb_check(table_errors >= 6 && table_errors < memory.size(),
           "case top_fields_bits needs TABLE frames and good ones");
  offer_lane(0, ok);
  if (!ok) return;
  collect_or_report(FRAME_CYCLES, ok);
  if (!ok) return;
  check_record_totals(0, indices);
  u_axil.reg_check(REG_ERR_CAUSE, ERR_TABLE_MASK);
  wait_idle(400, ok);
endtask

task automatic run_fields_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "fields_edges": test_fields_edges();
    "fields_slots": test_fields_slots();
    "fields_bits": test_fields_bits();
    default: found = 1'b0;
  endcase
endtask
