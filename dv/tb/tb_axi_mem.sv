module tb_axi_mem #(
    parameter int unsigned ADDR_W = 40,
    parameter int unsigned DATA_W = 128,
    parameter int unsigned ID_W   = 4
) (
    input logic clk,
    input logic rst_n,

    input  logic [  ID_W-1:0] arid,
    input  logic [ADDR_W-1:0] araddr,
    input  logic [       7:0] arlen,
    input  logic [       2:0] arsize,
    input  logic [       1:0] arburst,
    input  logic [       3:0] arcache,
    input  logic [       2:0] arprot,
    input  logic              arvalid,
    output logic              arready,
    output logic [  ID_W-1:0] rid,
    output logic [DATA_W-1:0] rdata,
    output logic [       1:0] rresp,
    output logic              rlast,
    output logic              rvalid,
    input  logic              rready,

    input  logic [    ID_W-1:0] awid,
    input  logic [  ADDR_W-1:0] awaddr,
    input  logic [         7:0] awlen,
    input  logic [         2:0] awsize,
    input  logic [         1:0] awburst,
    input  logic [         3:0] awcache,
    input  logic [         2:0] awprot,
    input  logic                awvalid,
    output logic                awready,
    input  logic [  DATA_W-1:0] wdata,
    input  logic [DATA_W/8-1:0] wstrb,
    input  logic                wlast,
    input  logic                wvalid,
    output logic                wready,
    output logic [    ID_W-1:0] bid,
    output logic [         1:0] bresp,
    output logic                bvalid,
    input  logic                bready
);
  import tb_pkg::*;

  localparam int unsigned BEAT_BYTES = DATA_W / 8;
  localparam int unsigned BEAT_SHIFT = $clog2(BEAT_BYTES);
  localparam int unsigned IDS = 1 << ID_W;
  localparam int unsigned KEY_W = ADDR_W - BEAT_SHIFT;

  typedef logic [KEY_W-1:0] beat_key_t;

  typedef struct {
    logic [ID_W-1:0]   id;
    logic [ADDR_W-1:0] addr;
    int unsigned       beats;
    int unsigned       sent;
    longint unsigned   ready_cycle;
  } read_burst_t;

  typedef struct {
    logic [ID_W-1:0]   id;
    logic [ADDR_W-1:0] addr;
    int unsigned       beats;
  } write_burst_t;

  typedef struct {
    logic [DATA_W-1:0]   data;
    logic [DATA_W/8-1:0] strobe;
    logic                last;
  } write_beat_t;

  typedef struct {
    logic [ID_W-1:0] id;
    logic [1:0]      resp;
    longint unsigned ready_cycle;
  } write_resp_t;

  typedef struct {
    logic [ADDR_W-1:0] addr;
    int unsigned       beats;
    logic [1:0]        resp;
    longint unsigned   cycle;
  } write_record_t;

  typedef struct {
    logic [ADDR_W-1:0] base;
    logic [ADDR_W-1:0] limit;
    bit                on_write;
    logic [1:0]        resp;
  } error_region_t;

  // sparse memory image, one entry a beat
  logic [DATA_W-1:0] image[beat_key_t];

  // channel behaviour, percentages and cycles
  int unsigned ar_ready_pct = 100;
  int unsigned r_valid_pct = 100;
  int unsigned aw_ready_pct = 100;
  int unsigned w_ready_pct = 100;
  int unsigned b_valid_pct = 100;
  int unsigned read_latency_min = 4;
  int unsigned read_latency_max = 4;
  int unsigned write_latency_min = 2;
  int unsigned write_latency_max = 2;
  bit interleave_ids = 1'b0;

  error_region_t error_regions[$];

  // queues
  read_burst_t read_queue[IDS][$];
  write_burst_t aw_queue[$];
  write_beat_t w_queue[$];
  write_resp_t b_queue[$];
  write_record_t write_log[$];

  longint unsigned cycle = 0;
  int unsigned current_read_id = 0;
  bit current_read_locked = 1'b0;

  // statistics and protocol faults
  int unsigned read_bursts = 0;
  int unsigned read_beats = 0;
  int unsigned write_bursts = 0;
  int unsigned write_beats = 0;
  int unsigned uninitialized_reads = 0;
  int unsigned dropped_by_reset = 0;
  int unsigned protocol_errors = 0;
  // time of the latest write response handshake
  time last_b_time = 0;

  // previous cycle, for the stability rule
  logic ar_pending;
  logic aw_pending;
  logic w_pending;
  logic [ID_W+ADDR_W+8+3+2+4+3-1:0] ar_last;
  logic [ID_W+ADDR_W+8+3+2+4+3-1:0] aw_last;
  logic [DATA_W+DATA_W/8:0] w_last;

  function automatic beat_key_t key_of(logic [ADDR_W-1:0] addr);
    return beat_key_t'(addr >> BEAT_SHIFT);
  endfunction

  function automatic void protocol_error(string message);
    protocol_errors++;
    tb_error($sformatf("axi memory: %s", message));
  endfunction

  // memory access for tests
  function automatic void write_beat(logic [ADDR_W-1:0] addr, logic [DATA_W-1:0] data);
    image[key_of(addr)] = data;
  endfunction

  function automatic logic [DATA_W-1:0] read_beat(logic [ADDR_W-1:0] addr);
    beat_key_t key = key_of(addr);
    if (image.exists(key)) return image[key];
    return 'x;
  endfunction

  function automatic void write_word(logic [ADDR_W-1:0] addr, logic [31:0] data);
    logic [DATA_W-1:0] beat;
    int unsigned lane = int'(addr[BEAT_SHIFT-1:2]);
    beat_key_t key = key_of(addr);
    beat = image.exists(key) ? image[key] : '0;
    beat[32*lane+:32] = data;
    image[key] = beat;
  endfunction

  function automatic logic [31:0] read_word(logic [ADDR_W-1:0] addr);
    int unsigned lane = int'(addr[BEAT_SHIFT-1:2]);
    beat_key_t   key = key_of(addr);
    if (!image.exists(key)) return 'x;
    return image[key][32*lane+:32];
  endfunction

  function automatic bit written(logic [ADDR_W-1:0] addr);
    return image.exists(key_of(addr));
  endfunction

  function automatic void clear_range(logic [ADDR_W-1:0] addr, longint unsigned bytes);
    for (longint unsigned offset = 0; offset < bytes; offset += longint'(BEAT_BYTES)) begin
      beat_key_t key = key_of(addr + ADDR_W'(offset));
      if (image.exists(key)) image.delete(key);
    end
  endfunction

  function automatic void add_error_region(logic [ADDR_W-1:0] base, longint unsigned bytes,
                                           bit on_write, logic [1:0] resp);
    error_region_t region;
    region.base = base;
    region.limit = base + ADDR_W'(bytes);
    region.on_write = on_write;
    region.resp = resp;
    error_regions.push_back(region);
  endfunction

  function automatic void clear_error_regions();
    error_regions.delete();
  endfunction

  function automatic logic [1:0] region_resp(logic [ADDR_W-1:0] addr, bit on_write);
    foreach (error_regions[n]) begin
      if (error_regions[n].on_write == on_write && addr >= error_regions[n].base &&
          addr < error_regions[n].limit) begin
        return error_regions[n].resp;
      end
    end
    return RESP_OKAY;
  endfunction

  // every channel random at the given share; latency range in cycles
  function automatic void set_random(int unsigned ready_pct, int unsigned latency_min,
                                     int unsigned latency_max, bit interleave);
    ar_ready_pct = ready_pct;
    r_valid_pct = ready_pct;
    aw_ready_pct = ready_pct;
    w_ready_pct = ready_pct;
    b_valid_pct = ready_pct;
    read_latency_min = latency_min;
    read_latency_max = latency_max;
    write_latency_min = latency_min;
    write_latency_max = latency_max;
    interleave_ids = interleave;
  endfunction

  function automatic bit pending_transactions();
    int unsigned reads = 0;
    for (int unsigned id = 0; id < IDS; id++) reads += read_queue[id].size();
    return reads != 0 || aw_queue.size() != 0 || w_queue.size() != 0 || b_queue.size() != 0;
  endfunction

  // loads "ADDRESS DATA" lines, a byte address of a 16-byte beat and its 128
  // bits in hex; lines starting with # or // are skipped
  task automatic load_image(input string file_name, output bit ok);
    int fd;
    string line;
    logic [ADDR_W-1:0] addr;
    logic [DATA_W-1:0] data;
    int unsigned lines = 0;
    ok = 1'b0;
    fd = $fopen(file_name, "r");
    if (fd == 0) begin
      tb_error($sformatf("cannot open memory image %s", file_name));
      return;
    end
    while (!$feof(
        fd
    )) begin
      line = "";
      void'($fgets(line, fd));
      if (line.len() < 2 || line.substr(0, 0) == "#" || line.substr(0, 1) == "//") continue;
      if ($sscanf(line, "%h %h", addr, data) != 2) begin
        tb_error($sformatf("%s: unparsed line '%s'", file_name, line));
        $fclose(fd);
        return;
      end
      write_beat(addr, data);
      lines++;
    end
    $fclose(fd);
    ok = lines != 0;
    if (!ok) tb_error($sformatf("memory image %s is empty", file_name));
  endtask

  function automatic int unsigned pick_latency(int unsigned low, int unsigned high);
    if (high <= low) return low;
    return $urandom_range(high, low);
  endfunction

  function automatic bit chance(int unsigned pct);
    if (pct >= 100) return 1'b1;
    return $urandom_range(99, 0) < pct;
  endfunction

  function automatic bit crosses_4k(logic [ADDR_W-1:0] addr, int unsigned beats);
    logic [ADDR_W-1:0] last = addr + ADDR_W'(beats * BEAT_BYTES - 1);
    return addr[ADDR_W-1:12] != last[ADDR_W-1:12];
  endfunction

  // address channel checks shared by reads and writes
  function automatic void check_request(string channel, logic [ID_W-1:0] id,
                                        logic [ADDR_W-1:0] addr, logic [7:0] len, logic [2:0] size,
                                        logic [1:0] burst, logic [3:0] cache, logic [2:0] prot);
    if (size !== 3'd4) protocol_error($sformatf("%s size %0d", channel, size));
    if (burst !== 2'b01) protocol_error($sformatf("%s burst %0d, not INCR", channel, burst));
    if (cache !== 4'b0011) protocol_error($sformatf("%s cache 0x%0h", channel, cache));
    if (prot !== 3'b000) protocol_error($sformatf("%s prot 0x%0h", channel, prot));
    if (addr[BEAT_SHIFT-1:0] !== '0)
      protocol_error($sformatf("%s address 0x%0h unaligned", channel, addr));
    if (crosses_4k(addr, int'(len) + 1)) begin
      protocol_error($sformatf("%s burst 0x%0h len %0d crosses 4 KB", channel, addr, len));
    end
    if ($isunknown({id, addr, len}))
      protocol_error($sformatf("%s request has unknown bits", channel));
  endfunction

  task automatic commit_write();
    write_burst_t burst;
    write_beat_t beat;
    write_resp_t response;
    write_record_t record;
    logic [1:0] resp = RESP_OKAY;
    burst = aw_queue.pop_front();
    for (int unsigned n = 0; n < burst.beats; n++) begin
      logic [ADDR_W-1:0] addr = burst.addr + ADDR_W'(n * BEAT_BYTES);
      logic [1:0] beat_resp = region_resp(addr, 1'b1);
      beat = w_queue.pop_front();
      if (beat.last !== (n == burst.beats - 1)) begin
        protocol_error(
            $sformatf("wlast %0b on beat %0d of %0d at 0x%0h", beat.last, n, burst.beats, burst.addr
            ));
      end
      if (beat.strobe !== '1) protocol_error($sformatf("partial strobe at 0x%0h", addr));
      if (beat_resp != RESP_OKAY) resp = beat_resp;
      else write_beat(addr, beat.data);
    end
    response.id = burst.id;
    response.resp = resp;
    response.ready_cycle = cycle + longint'(pick_latency(write_latency_min, write_latency_max));
    b_queue.push_back(response);
    record.addr  = burst.addr;
    record.beats = burst.beats;
    record.resp  = resp;
    record.cycle = cycle;
    write_log.push_back(record);
    write_bursts++;
    write_beats += burst.beats;
  endtask

  // a beat's data, or a filler with the address in it where memory was never
  // written
  function automatic logic [DATA_W-1:0] fetch_beat(logic [ADDR_W-1:0] addr);
    beat_key_t key = key_of(addr);
    if (image.exists(key)) return image[key];
    uninitialized_reads++;
    return {DATA_W / 64{24'hBADBAD, addr}};
  endfunction

  function automatic bit read_ready(int unsigned id);
    return read_queue[id].size() != 0 && read_queue[id][0].ready_cycle <= cycle;
  endfunction

  // choose the id of the next read beat; with interleaving off a burst runs
  // to its end before another id is served
  function automatic int pick_read_id();
    int unsigned candidates[$];
    if (current_read_locked && read_ready(current_read_id)) return int'(current_read_id);
    if (current_read_locked) return -1;
    for (int unsigned id = 0; id < IDS; id++) begin
      if (read_ready(id)) candidates.push_back(id);
    end
    if (candidates.size() == 0) return -1;
    return int'(candidates[$urandom_range(candidates.size()-1, 0)]);
  endfunction

  task automatic drop_all();
    int unsigned dropped = 0;
    for (int unsigned id = 0; id < IDS; id++) begin
      dropped += read_queue[id].size();
      read_queue[id].delete();
    end
    dropped += aw_queue.size() + b_queue.size();
    aw_queue.delete();
    w_queue.delete();
    b_queue.delete();
    dropped_by_reset += dropped;
    current_read_locked = 1'b0;
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_all();
      arready <= 1'b0;
      awready <= 1'b0;
      wready <= 1'b0;
      rvalid <= 1'b0;
      rlast <= 1'b0;
      rid <= '0;
      rdata <= '0;
      rresp <= '0;
      bvalid <= 1'b0;
      bid <= '0;
      bresp <= '0;
      ar_pending <= 1'b0;
      aw_pending <= 1'b0;
      w_pending <= 1'b0;
    end else begin
      cycle++;

      // stability of requests held without ready
      if (ar_pending && ar_last !== {arid, araddr, arlen, arsize, arburst, arcache, arprot}) begin
        protocol_error("read request changed while waiting");
      end
      if (aw_pending && aw_last !== {awid, awaddr, awlen, awsize, awburst, awcache, awprot}) begin
        protocol_error("write request changed while waiting");
      end
      if (w_pending && w_last !== {wdata, wstrb, wlast})
        protocol_error("write data changed while waiting");
      if (ar_pending && !arvalid) protocol_error("arvalid dropped before arready");
      if (aw_pending && !awvalid) protocol_error("awvalid dropped before awready");
      if (w_pending && !wvalid) protocol_error("wvalid dropped before wready");
      ar_pending <= arvalid && !arready;
      aw_pending <= awvalid && !awready;
      w_pending <= wvalid && !wready;
      ar_last <= {arid, araddr, arlen, arsize, arburst, arcache, arprot};
      aw_last <= {awid, awaddr, awlen, awsize, awburst, awcache, awprot};
      w_last <= {wdata, wstrb, wlast};

      // read requests
      if (arvalid && arready) begin
        read_burst_t burst;
        check_request("read", arid, araddr, arlen, arsize, arburst, arcache, arprot);
        if (arid > 1) protocol_error($sformatf("read id %0d", arid));
        burst.id = arid;
        burst.addr = araddr;
        burst.beats = int'(arlen) + 1;
        burst.sent = 0;
        burst.ready_cycle = cycle + longint'(pick_latency(read_latency_min, read_latency_max));
        read_queue[arid].push_back(burst);
        read_bursts++;
      end
      arready <= chance(ar_ready_pct);

      // read data
      if (rvalid && rready) begin
        automatic int unsigned id = int'(rid);
        read_queue[id][0].sent++;
        read_beats++;
        if (read_queue[id][0].sent == read_queue[id][0].beats) begin
          void'(read_queue[id].pop_front());
          current_read_locked = 1'b0;
        end
      end
      if (!rvalid || rready) begin
        automatic int next_id = -1;
        if (chance(r_valid_pct)) next_id = pick_read_id();
        if (next_id >= 0) begin
          automatic read_burst_t head = read_queue[next_id][0];
          automatic logic [ADDR_W-1:0] addr = head.addr + ADDR_W'(head.sent * BEAT_BYTES);
          current_read_id = next_id;
          current_read_locked = !interleave_ids;
          rvalid <= 1'b1;
          rid <= ID_W'(next_id);
          rdata <= fetch_beat(addr);
          rresp <= region_resp(addr, 1'b0);
          rlast <= head.sent + 1 == head.beats;
        end else begin
          rvalid <= 1'b0;
          rlast  <= 1'b0;
        end
      end

      // write requests and data
      if (awvalid && awready) begin
        write_burst_t burst;
        check_request("write", awid, awaddr, awlen, awsize, awburst, awcache, awprot);
        if (awid != 0) protocol_error($sformatf("write id %0d", awid));
        burst.id = awid;
        burst.addr = awaddr;
        burst.beats = int'(awlen) + 1;
        aw_queue.push_back(burst);
      end
      if (wvalid && wready) begin
        write_beat_t beat;
        beat.data   = wdata;
        beat.strobe = wstrb;
        beat.last   = wlast;
        w_queue.push_back(beat);
      end
      while (aw_queue.size() != 0 && w_queue.size() >= aw_queue[0].beats) commit_write();
      awready <= chance(aw_ready_pct);
      wready  <= chance(w_ready_pct);

      // write responses, in order
      if (bvalid && bready) begin
        void'(b_queue.pop_front());
        last_b_time = $time;
      end
      if (!bvalid || bready) begin
        if (b_queue.size() != 0 && b_queue[0].ready_cycle <= cycle && chance(b_valid_pct)) begin
          bvalid <= 1'b1;
          bid <= b_queue[0].id;
          bresp <= b_queue[0].resp;
        end else begin
          bvalid <= 1'b0;
        end
      end
    end
  end

endmodule
