module tb_lpddr #(
    parameter int unsigned ID_W      = 4,
    parameter int unsigned ADDR_W    = 40,
    parameter int unsigned DATA_W    = 128,
    parameter int unsigned BANKS     = 8,
    parameter int unsigned ROW_BYTES = 2048
) (
    input logic clk,
    input logic rst_n,

    input  logic [    ID_W-1:0] s_ddr_awid,
    input  logic [  ADDR_W-1:0] s_ddr_awaddr,
    input  logic [         7:0] s_ddr_awlen,
    input  logic [         2:0] s_ddr_awsize,
    input  logic [         1:0] s_ddr_awburst,
    input  logic [         3:0] s_ddr_awcache,
    input  logic [         2:0] s_ddr_awprot,
    input  logic                s_ddr_awvalid,
    output logic                s_ddr_awready,
    input  logic [  DATA_W-1:0] s_ddr_wdata,
    input  logic [DATA_W/8-1:0] s_ddr_wstrb,
    input  logic                s_ddr_wlast,
    input  logic                s_ddr_wvalid,
    output logic                s_ddr_wready,
    output logic [    ID_W-1:0] s_ddr_bid,
    output logic [         1:0] s_ddr_bresp,
    output logic                s_ddr_bvalid,
    input  logic                s_ddr_bready,

    input  logic [  ID_W-1:0] s_ddr_arid,
    input  logic [ADDR_W-1:0] s_ddr_araddr,
    input  logic [       7:0] s_ddr_arlen,
    input  logic [       2:0] s_ddr_arsize,
    input  logic [       1:0] s_ddr_arburst,
    input  logic [       3:0] s_ddr_arcache,
    input  logic [       2:0] s_ddr_arprot,
    input  logic              s_ddr_arvalid,
    output logic              s_ddr_arready,
    output logic [  ID_W-1:0] s_ddr_rid,
    output logic [DATA_W-1:0] s_ddr_rdata,
    output logic [       1:0] s_ddr_rresp,
    output logic              s_ddr_rlast,
    output logic              s_ddr_rvalid,
    input  logic              s_ddr_rready
);

  localparam int unsigned BEAT_BYTES = DATA_W / 8;
  localparam int unsigned BEAT_SHIFT = $clog2(BEAT_BYTES);
  localparam int unsigned BURST_BEATS = 4;
  localparam int unsigned BURST_BYTES = BURST_BEATS * BEAT_BYTES;
  localparam int unsigned CELLS_PER_BEAT = DATA_W / 32;
  localparam int unsigned MAX_READS = 64;
  localparam int unsigned MAX_WRITES = 64;
  localparam int unsigned MAX_W_BEATS = MAX_WRITES * BURST_BEATS;
  // a W run without wlast is closed here so that the model cannot hang
  localparam int unsigned MAX_W_RUN = 256;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam int WRITE = 0;
  localparam int READ = 1;

  typedef enum int unsigned {
    RULE_BURST,
    RULE_LEN,
    RULE_SIZE,
    RULE_ALIGN,
    RULE_STROBE,
    RULE_LAST,
    RULE_ID,
    RULE_HANDSHAKE,
    RULE_UNKNOWN,
    RULE_COUNT
  } rule_e;

  typedef struct {
    logic [ID_W-1:0] id;
    longint unsigned addr;
    int unsigned     beats;
    bit              error;
  } request_t;

  typedef struct {
    logic [DATA_W-1:0]   data;
    logic [DATA_W/8-1:0] strobe;
  } write_beat_t;

  typedef struct {
    logic [ID_W-1:0]   id;
    logic [DATA_W-1:0] data;
    logic [1:0]        resp;
    bit                last;
    longint unsigned   due;
  } read_beat_t;

  typedef struct {
    logic [ID_W-1:0] id;
    logic [1:0]      resp;
    int unsigned     beats;
    longint unsigned due;
  } write_resp_t;

  // knobs
  int unsigned hit_latency = 20;
  int unsigned miss_latency = 40;
  longint unsigned refresh_period = 0;
  longint unsigned refresh_length = 0;
  int unsigned aw_stall_pct = 0;
  int unsigned w_stall_pct = 0;
  int unsigned ar_stall_pct = 0;
  int unsigned r_stall_pct = 0;
  int unsigned b_stall_pct = 0;
  bit hold_aw = 1'b0;
  bit hold_w = 1'b0;
  bit hold_ar = 1'b0;
  bit hold_r = 1'b0;
  bit hold_b = 1'b0;
  // set by a test that provokes violations on purpose
  bit expect_violations = 1'b0;

  // results
  longint bytes_written = 0;
  longint bytes_read = 0;
  longint bursts_written = 0;
  longint bursts_read = 0;
  longint row_hits = 0;
  longint row_misses = 0;
  int violations = 0;
  int rule_violations[RULE_COUNT];

  // sparse memory, one entry a beat
  logic [DATA_W-1:0] image[longint unsigned];

  // banks
  bit row_open[BANKS];
  longint unsigned open_row[BANKS];

  // error injection, by direction
  longint unsigned error_addrs[2][$];
  longint unsigned error_indices[2][$];
  longint unsigned requests_seen[2] = '{0, 0};

  // first id seen by direction
  bit id_known[2] = '{1'b0, 1'b0};
  logic [ID_W-1:0] id_first[2];

  // transactions
  request_t aw_queue[$];
  write_beat_t w_queue[$];
  int unsigned w_bursts[$];
  request_t ar_queue[$];
  read_beat_t r_queue[$];
  write_resp_t b_queue[$];
  int unsigned reads_outstanding = 0;
  int unsigned writes_outstanding = 0;

  // the W burst being received
  int unsigned w_run_beats = 0;
  bit w_run_strobe_bad = 1'b0;

  // handshake stability
  bit aw_waiting = 1'b0;
  bit w_waiting = 1'b0;
  bit ar_waiting = 1'b0;
  logic [ID_W+ADDR_W+8+3+2+4+3-1:0] aw_held;
  logic [ID_W+ADDR_W+8+3+2+4+3-1:0] ar_held;
  logic [DATA_W+DATA_W/8:0] w_held;

  // clock edges since time 0, in reset or not, which refresh windows follow
  longint unsigned cycle = 0;

  logic aw_ready_q;
  logic w_ready_q;
  logic ar_ready_q;

  assign s_ddr_awready = aw_ready_q;
  assign s_ddr_wready  = w_ready_q;
  assign s_ddr_arready = ar_ready_q;

  initial begin
    foreach (rule_violations[rule]) rule_violations[rule] = 0;
    foreach (row_open[bank]) row_open[bank] = 1'b0;
  end

  // knobs and results
  task automatic set_latency(int hit, int miss);
    hit_latency  = hit < 0 ? 0 : hit;
    miss_latency = miss < 0 ? 0 : miss;
  endtask

  task automatic set_refresh(int period, int length);
    if (period > 0 && length >= period) begin
      $error("lpddr: refresh length %0d not below period %0d", length, period);
      return;
    end
    refresh_period = period > 0 && length > 0 ? longint'(period) : 0;
    refresh_length = period > 0 && length > 0 ? longint'(length) : 0;
  endtask

  function automatic int unsigned percent(int value);
    if (value < 0) return 0;
    if (value > 100) return 100;
    return value;
  endfunction

  task automatic set_stalls(int aw_pct, int w_pct, int ar_pct, int r_pct, int b_pct);
    aw_stall_pct = percent(aw_pct);
    w_stall_pct  = percent(w_pct);
    ar_stall_pct = percent(ar_pct);
    r_stall_pct  = percent(r_pct);
    b_stall_pct  = percent(b_pct);
  endtask

  task automatic inject_write_error(longint addr);
    error_addrs[WRITE].push_back(longint'(addr));
  endtask

  task automatic inject_read_error(longint addr);
    error_addrs[READ].push_back(longint'(addr));
  endtask

  // n counts from 1, the next burst accepted
  task automatic inject_write_error_nth(int n);
    error_indices[WRITE].push_back(requests_seen[WRITE] + (n < 1 ? 64'd1 : longint'(n)));
  endtask

  task automatic inject_read_error_nth(int n);
    error_indices[READ].push_back(requests_seen[READ] + (n < 1 ? 64'd1 : longint'(n)));
  endtask

  task automatic clear_counters();
    bytes_written = 0;
    bytes_read = 0;
    bursts_written = 0;
    bursts_read = 0;
    row_hits = 0;
    row_misses = 0;
  endtask

  function automatic bit idle();
    return reads_outstanding == 0 && writes_outstanding == 0 && w_queue.size() == 0;
  endfunction

  // backdoor
  function automatic logic [31:0] unwritten_cell(longint unsigned byte_addr);
    return {8'hDD, 24'(byte_addr >> 2)};
  endfunction

  function automatic logic [DATA_W-1:0] fetch_beat(longint unsigned byte_addr);
    longint unsigned key = byte_addr >> BEAT_SHIFT;
    logic [DATA_W-1:0] beat;
    if (image.exists(key)) return image[key];
    for (int unsigned word = 0; word < CELLS_PER_BEAT; word++) begin
      beat[32*word+:32] = unwritten_cell((key << BEAT_SHIFT) + longint'(4 * word));
    end
    return beat;
  endfunction

  function automatic void store_beat(longint unsigned byte_addr, logic [DATA_W-1:0] data,
                                     logic [DATA_W/8-1:0] strobe);
    logic [DATA_W-1:0] beat = fetch_beat(byte_addr);
    for (int unsigned lane = 0; lane < BEAT_BYTES; lane++) begin
      if (strobe[lane]) beat[8*lane+:8] = data[8*lane+:8];
    end
    image[byte_addr>>BEAT_SHIFT] = beat;
  endfunction

  function automatic logic [31:0] peek_cell(longint byte_addr);
    longint unsigned addr = longint'(byte_addr);
    int unsigned word = int'((addr >> 2) % longint'(CELLS_PER_BEAT));
    logic [DATA_W-1:0] beat = fetch_beat(addr);
    return beat[32*word+:32];
  endfunction

  task automatic poke_cell(longint byte_addr, logic [31:0] value);
    longint unsigned addr = longint'(byte_addr);
    int unsigned word = int'((addr >> 2) % longint'(CELLS_PER_BEAT));
    logic [DATA_W-1:0] beat = fetch_beat(addr);
    beat[32*word+:32] = value;
    image[addr>>BEAT_SHIFT] = beat;
  endtask

  // checks
  function automatic void violation(rule_e rule, string message);
    violations++;
    rule_violations[rule]++;
    if (expect_violations) $display("[%0t] lpddr: expected violation: %s", $time, message);
    else $error("lpddr: %s", message);
  endfunction

  function automatic void check_request(int direction, logic [ID_W-1:0] id, logic [ADDR_W-1:0] addr,
                                        logic [7:0] len, logic [2:0] size, logic [1:0] burst);
    string name = direction == WRITE ? "write" : "read";
    if ($isunknown({id, addr, len, size, burst})) begin
      violation(RULE_UNKNOWN, $sformatf("%s request with unknown bits", name));
      return;
    end
    if (burst != 2'b01)
      violation(RULE_BURST, $sformatf("%s burst type %0d, not INCR", name, burst));
    if (len != 8'(BURST_BEATS - 1)) violation(RULE_LEN, $sformatf("%s len %0d", name, len));
    if (size != 3'(BEAT_SHIFT)) violation(RULE_SIZE, $sformatf("%s size %0d", name, size));
    if (addr[$clog2(BURST_BYTES)-1:0] != '0) begin
      violation(RULE_ALIGN, $sformatf(
                "%s address 0x%0h not %0d-byte aligned", name, addr, BURST_BYTES));
    end
    if (!id_known[direction]) begin
      id_known[direction] = 1'b1;
      id_first[direction] = id;
    end else if (id != id_first[direction]) begin
      violation(RULE_ID, $sformatf("%s id %0d after id %0d", name, id, id_first[direction]));
    end
  endfunction

  // an injected error is used by the first burst that matches it
  function automatic bit take_error(int direction, longint unsigned addr, int unsigned beats);
    requests_seen[direction]++;
    for (int n = 0; n < error_indices[direction].size(); n++) begin
      if (error_indices[direction][n] == requests_seen[direction]) begin
        error_indices[direction].delete(n);
        return 1'b1;
      end
    end
    for (int n = 0; n < error_addrs[direction].size(); n++) begin
      if (error_addrs[direction][n] >= addr &&
          error_addrs[direction][n] < addr + longint'(beats * BEAT_BYTES)) begin
        error_addrs[direction].delete(n);
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic bit chance(int unsigned pct);
    if (pct == 0) return 1'b0;
    return $urandom_range(99, 0) < pct;
  endfunction

  // banks and refresh
  function automatic bit in_refresh(longint unsigned at);
    if (refresh_period == 0) return 1'b0;
    return at % refresh_period >= refresh_period - refresh_length;
  endfunction

  function automatic bit open_bank_row(longint unsigned addr);
    longint unsigned chunk = addr / longint'(ROW_BYTES);
    int unsigned bank = int'(chunk % longint'(BANKS));
    longint unsigned row = chunk / longint'(BANKS);
    if (row_open[bank] && open_row[bank] == row) begin
      row_hits++;
      return 1'b1;
    end
    row_open[bank] = 1'b1;
    open_row[bank] = row;
    row_misses++;
    return 1'b0;
  endfunction

  function automatic void close_rows();
    foreach (row_open[bank]) row_open[bank] = 1'b0;
  endfunction

  function automatic longint unsigned start_due(bit hit);
    return cycle + (hit ? longint'(hit_latency) : longint'(miss_latency));
  endfunction

  // bursts start in order, at most one a cycle in each direction, a write
  // ahead of a read so that a read starting in the same cycle sees its data
  function automatic void start_write();
    request_t request = aw_queue.pop_front();
    int unsigned beats = w_bursts.pop_front();
    write_resp_t response;
    bit hit = open_bank_row(request.addr);
    if (beats != request.beats) begin
      violation(
          RULE_LAST, $sformatf(
          "write 0x%0h with %0d data beats for len %0d", request.addr, beats, request.beats - 1));
    end
    for (int unsigned n = 0; n < beats; n++) begin
      write_beat_t beat = w_queue.pop_front();
      if (!request.error) begin
        store_beat(request.addr + longint'(n * BEAT_BYTES), beat.data, beat.strobe);
      end
    end
    response.id = request.id;
    response.resp = request.error ? RESP_SLVERR : RESP_OKAY;
    response.beats = beats;
    response.due = start_due(hit);
    b_queue.push_back(response);
  endfunction

  function automatic void start_read();
    request_t request = ar_queue.pop_front();
    read_beat_t beat;
    bit hit = open_bank_row(request.addr);
    beat.id   = request.id;
    beat.resp = request.error ? RESP_SLVERR : RESP_OKAY;
    beat.due  = start_due(hit);
    for (int unsigned n = 0; n < request.beats; n++) begin
      beat.data = fetch_beat(request.addr + longint'(n * BEAT_BYTES));
      beat.last = n + 1 == request.beats;
      r_queue.push_back(beat);
    end
  endfunction

  function automatic request_t make_request(int direction, logic [ID_W-1:0] id,
                                            logic [ADDR_W-1:0] addr, logic [7:0] len);
    request_t request;
    request.id = id;
    request.addr = longint'(addr) >> BEAT_SHIFT << BEAT_SHIFT;
    request.beats = int'(len) + 1;
    request.error = take_error(direction, request.addr, request.beats);
    return request;
  endfunction

  function automatic void clear_transactions();
    aw_queue.delete();
    w_queue.delete();
    w_bursts.delete();
    ar_queue.delete();
    r_queue.delete();
    b_queue.delete();
    reads_outstanding = 0;
    writes_outstanding = 0;
    w_run_beats = 0;
    w_run_strobe_bad = 1'b0;
    aw_waiting = 1'b0;
    w_waiting = 1'b0;
    ar_waiting = 1'b0;
    close_rows();
  endfunction

  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_transactions();
      aw_ready_q <= 1'b0;
      w_ready_q <= 1'b0;
      ar_ready_q <= 1'b0;
      s_ddr_rvalid <= 1'b0;
      s_ddr_rlast <= 1'b0;
      s_ddr_rid <= '0;
      s_ddr_rdata <= '0;
      s_ddr_rresp <= '0;
      s_ddr_bvalid <= 1'b0;
      s_ddr_bid <= '0;
      s_ddr_bresp <= '0;
    end else begin
      // valid held until ready, with its payload
      if ($isunknown(
              {s_ddr_awvalid, s_ddr_wvalid, s_ddr_arvalid, s_ddr_rready, s_ddr_bready}
          )) begin
        violation(RULE_UNKNOWN, "unknown valid or ready from the master");
      end
      if (aw_waiting && !s_ddr_awvalid) violation(RULE_HANDSHAKE, "awvalid dropped before awready");
      else if (aw_waiting && aw_held !== {s_ddr_awid, s_ddr_awaddr, s_ddr_awlen, s_ddr_awsize,
                                          s_ddr_awburst, s_ddr_awcache, s_ddr_awprot}) begin
        violation(RULE_HANDSHAKE, "write request changed before awready");
      end
      if (w_waiting && !s_ddr_wvalid) violation(RULE_HANDSHAKE, "wvalid dropped before wready");
      else if (w_waiting && w_held !== {s_ddr_wdata, s_ddr_wstrb, s_ddr_wlast}) begin
        violation(RULE_HANDSHAKE, "write data changed before wready");
      end
      if (ar_waiting && !s_ddr_arvalid) violation(RULE_HANDSHAKE, "arvalid dropped before arready");
      else if (ar_waiting && ar_held !== {s_ddr_arid, s_ddr_araddr, s_ddr_arlen, s_ddr_arsize,
                                          s_ddr_arburst, s_ddr_arcache, s_ddr_arprot}) begin
        violation(RULE_HANDSHAKE, "read request changed before arready");
      end
      aw_waiting = s_ddr_awvalid === 1'b1 && !s_ddr_awready;
      w_waiting = s_ddr_wvalid === 1'b1 && !s_ddr_wready;
      ar_waiting = s_ddr_arvalid === 1'b1 && !s_ddr_arready;
      aw_held = {
        s_ddr_awid,
        s_ddr_awaddr,
        s_ddr_awlen,
        s_ddr_awsize,
        s_ddr_awburst,
        s_ddr_awcache,
        s_ddr_awprot
      };
      w_held = {s_ddr_wdata, s_ddr_wstrb, s_ddr_wlast};
      ar_held = {
        s_ddr_arid,
        s_ddr_araddr,
        s_ddr_arlen,
        s_ddr_arsize,
        s_ddr_arburst,
        s_ddr_arcache,
        s_ddr_arprot
      };

      // write requests
      if (s_ddr_awvalid === 1'b1 && s_ddr_awready) begin
        check_request(WRITE, s_ddr_awid, s_ddr_awaddr, s_ddr_awlen, s_ddr_awsize, s_ddr_awburst);
        aw_queue.push_back(make_request(WRITE, s_ddr_awid, s_ddr_awaddr, s_ddr_awlen));
        writes_outstanding++;
      end

      // write data, split into bursts at wlast
      if (s_ddr_wvalid === 1'b1 && s_ddr_wready) begin
        write_beat_t beat;
        beat.data   = s_ddr_wdata;
        beat.strobe = s_ddr_wstrb;
        w_queue.push_back(beat);
        w_run_beats++;
        if (s_ddr_wstrb !== '1 && !w_run_strobe_bad) begin
          w_run_strobe_bad = 1'b1;
          violation(RULE_STROBE, $sformatf(
                    "write strobe 0x%0h on beat %0d", s_ddr_wstrb, w_run_beats));
        end
        if (s_ddr_wlast === 1'b1 && w_run_beats < BURST_BEATS) begin
          violation(RULE_LAST, $sformatf("wlast on beat %0d", w_run_beats));
        end else if (s_ddr_wlast !== 1'b1 && w_run_beats == BURST_BEATS) begin
          violation(RULE_LAST, $sformatf("no wlast on beat %0d", BURST_BEATS));
        end
        if (s_ddr_wlast === 1'b1 || w_run_beats == MAX_W_RUN) begin
          w_bursts.push_back(w_run_beats);
          w_run_beats = 0;
          w_run_strobe_bad = 1'b0;
        end
      end

      // read requests
      if (s_ddr_arvalid === 1'b1 && s_ddr_arready) begin
        check_request(READ, s_ddr_arid, s_ddr_araddr, s_ddr_arlen, s_ddr_arsize, s_ddr_arburst);
        ar_queue.push_back(make_request(READ, s_ddr_arid, s_ddr_araddr, s_ddr_arlen));
        reads_outstanding++;
      end

      // responses taken
      if (s_ddr_rvalid && s_ddr_rready === 1'b1) begin
        read_beat_t beat;
        beat = r_queue.pop_front();
        bytes_read += longint'(BEAT_BYTES);
        if (beat.last) begin
          bursts_read++;
          reads_outstanding--;
        end
      end
      if (s_ddr_bvalid && s_ddr_bready === 1'b1) begin
        write_resp_t response;
        response = b_queue.pop_front();
        bytes_written += longint'(response.beats * BEAT_BYTES);
        bursts_written++;
        writes_outstanding--;
      end

      // bursts start outside refresh, which closes every row
      if (in_refresh(cycle)) begin
        close_rows();
      end else begin
        if (aw_queue.size() != 0 && w_bursts.size() != 0) start_write();
        if (ar_queue.size() != 0) start_read();
      end

      // read data in order, an offered beat held until taken
      if (!s_ddr_rvalid || s_ddr_rready === 1'b1) begin
        if (r_queue.size() != 0 && r_queue[0].due <= cycle && !hold_r && !chance(r_stall_pct)) begin
          s_ddr_rvalid <= 1'b1;
          s_ddr_rid <= r_queue[0].id;
          s_ddr_rdata <= r_queue[0].data;
          s_ddr_rresp <= r_queue[0].resp;
          s_ddr_rlast <= r_queue[0].last;
        end else begin
          s_ddr_rvalid <= 1'b0;
          s_ddr_rlast  <= 1'b0;
        end
      end

      // write responses, in order
      if (!s_ddr_bvalid || s_ddr_bready === 1'b1) begin
        if (b_queue.size() != 0 && b_queue[0].due <= cycle && !hold_b && !chance(b_stall_pct)) begin
          s_ddr_bvalid <= 1'b1;
          s_ddr_bid <= b_queue[0].id;
          s_ddr_bresp <= b_queue[0].resp;
        end else begin
          s_ddr_bvalid <= 1'b0;
        end
      end

      aw_ready_q <= !hold_aw && writes_outstanding < MAX_WRITES && !chance(aw_stall_pct);
      w_ready_q  <= !hold_w && w_queue.size() < MAX_W_BEATS && !chance(w_stall_pct);
      ar_ready_q <= !hold_ar && reads_outstanding < MAX_READS && !chance(ar_stall_pct);
    end
  end

endmodule
