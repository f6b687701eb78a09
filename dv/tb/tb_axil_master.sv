module tb_axil_master #(
    parameter int unsigned ADDR_W = 20
) (
    input logic clk,
    input logic rst_n,

    output logic [ADDR_W-1:0] awaddr,
    output logic [       2:0] awprot,
    output logic              awvalid,
    input  logic              awready,
    output logic [      31:0] wdata,
    output logic [       3:0] wstrb,
    output logic              wvalid,
    input  logic              wready,
    input  logic [       1:0] bresp,
    input  logic              bvalid,
    output logic              bready,
    output logic [ADDR_W-1:0] araddr,
    output logic [       2:0] arprot,
    output logic              arvalid,
    input  logic              arready,
    input  logic [      31:0] rdata,
    input  logic [       1:0] rresp,
    input  logic              rvalid,
    output logic              rready
);
  import tb_pkg::*;

  // largest random delay before a valid or ready, in cycles; 0 keeps the bus
  // back to back
  int unsigned max_delay = 0;
  int unsigned response_timeout = 20000;

  // a core reset drops every transaction in progress
  int unsigned reset_epoch = 0;
  int unsigned aborted = 0;

  // accesses done, for the closing summary
  int unsigned writes_done = 0;
  int unsigned reads_done = 0;

  // the bus is shared by forked callers, so accesses are serialized
  bit write_busy = 1'b0;
  bit read_busy = 1'b0;

  initial begin
    awaddr  = '0;
    awprot  = '0;
    awvalid = 1'b0;
    wdata   = '0;
    wstrb   = '0;
    wvalid  = 1'b0;
    bready  = 1'b0;
    araddr  = '0;
    arprot  = '0;
    arvalid = 1'b0;
    rready  = 1'b0;
  end

  always @(negedge rst_n) reset_epoch++;

  task automatic random_wait();
    int unsigned cycles;
    if (max_delay == 0) return;
    cycles = $urandom_range(max_delay, 0);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic drive_aw(input logic [31:0] addr, input int unsigned epoch, output bit ok);
    int unsigned waited = 0;
    random_wait();
    awaddr  <= ADDR_W'(addr);
    awprot  <= 3'b000;
    awvalid <= 1'b1;
    ok = 1'b1;
    forever begin
      @(posedge clk);
      if (reset_epoch != epoch) begin
        ok = 1'b0;
        break;
      end
      if (awready) break;
      waited++;
      if (waited > response_timeout) begin
        tb_error($sformatf("axil write address 0x%05h not accepted", addr));
        ok = 1'b0;
        break;
      end
    end
    awvalid <= 1'b0;
  endtask

  task automatic drive_w(input logic [31:0] data, input logic [3:0] strobe,
                         input int unsigned epoch, output bit ok);
    int unsigned waited = 0;
    random_wait();
    wdata  <= data;
    wstrb  <= strobe;
    wvalid <= 1'b1;
    ok = 1'b1;
    forever begin
      @(posedge clk);
      if (reset_epoch != epoch) begin
        ok = 1'b0;
        break;
      end
      if (wready) break;
      waited++;
      if (waited > response_timeout) begin
        tb_error("axil write data not accepted");
        ok = 1'b0;
        break;
      end
    end
    wvalid <= 1'b0;
  endtask

  // write one register; resp returns what the slave answered, or 2'bxx when a
  // reset dropped the access
  task automatic reg_write_raw(input logic [31:0] addr, input logic [31:0] data,
                               input logic [3:0] strobe, output logic [1:0] resp);
    int unsigned epoch;
    int unsigned waited = 0;
    bit aw_ok;
    bit w_ok;
    while (write_busy) @(posedge clk);
    write_busy = 1'b1;
    epoch = reset_epoch;
    resp = 2'bxx;
    fork
      drive_aw(addr, epoch, aw_ok);
      drive_w(data, strobe, epoch, w_ok);
    join
    if (aw_ok && w_ok) begin
      random_wait();
      bready <= 1'b1;
      forever begin
        @(posedge clk);
        if (reset_epoch != epoch) break;
        if (bvalid) begin
          resp = bresp;
          break;
        end
        waited++;
        if (waited > response_timeout) begin
          tb_error($sformatf("axil write 0x%05h got no response", addr));
          break;
        end
      end
      bready <= 1'b0;
    end
    if (reset_epoch != epoch) aborted++;
    else writes_done++;
    write_busy = 1'b0;
  endtask

  task automatic reg_read_raw(input logic [31:0] addr, output logic [31:0] data,
                              output logic [1:0] resp);
    int unsigned epoch;
    int unsigned waited = 0;
    bit ok = 1'b1;
    while (read_busy) @(posedge clk);
    read_busy = 1'b1;
    epoch = reset_epoch;
    data = 'x;
    resp = 2'bxx;
    random_wait();
    araddr  <= ADDR_W'(addr);
    arprot  <= 3'b000;
    arvalid <= 1'b1;
    forever begin
      @(posedge clk);
      if (reset_epoch != epoch) begin
        ok = 1'b0;
        break;
      end
      if (arready) break;
      waited++;
      if (waited > response_timeout) begin
        tb_error($sformatf("axil read address 0x%05h not accepted", addr));
        ok = 1'b0;
        break;
      end
    end
    arvalid <= 1'b0;
    if (ok) begin
      random_wait();
      rready <= 1'b1;
      waited = 0;
      forever begin
        @(posedge clk);
        if (reset_epoch != epoch) break;
        if (rvalid) begin
          data = rdata;
          resp = rresp;
          break;
        end
        waited++;
        if (waited > response_timeout) begin
          tb_error($sformatf("axil read 0x%05h got no data", addr));
          break;
        end
      end
      rready <= 1'b0;
    end
    if (reset_epoch != epoch) aborted++;
    else reads_done++;
    read_busy = 1'b0;
  endtask

  task automatic reg_write(input logic [31:0] addr, input logic [31:0] data,
                           input logic [1:0] expected_resp = RESP_OKAY);
    logic [1:0] resp;
    reg_write_raw(addr, data, 4'hF, resp);
    check_count++;
    if (resp !== expected_resp) begin
      tb_error($sformatf(
               "write 0x%05h = 0x%08h: response %0d, expected %0d", addr, data, resp, expected_resp
               ));
    end
  endtask

  task automatic reg_read(input logic [31:0] addr, output logic [31:0] data,
                          output logic [1:0] resp);
    reg_read_raw(addr, data, resp);
  endtask

  // read and compare the bits under mask
  task automatic reg_check(input logic [31:0] addr, input logic [31:0] expected,
                           input logic [31:0] mask = 32'hFFFF_FFFF,
                           input logic [1:0] expected_resp = RESP_OKAY);
    logic [31:0] data;
    logic [ 1:0] resp;
    reg_read_raw(addr, data, resp);
    check_count++;
    if (resp !== expected_resp) begin
      tb_error($sformatf("read 0x%05h: response %0d, expected %0d", addr, resp, expected_resp));
    end else if ((data & mask) !== (expected & mask)) begin
      tb_error($sformatf(
               "read 0x%05h: 0x%08h, expected 0x%08h under mask 0x%08h", addr, data, expected, mask
               ));
    end
  endtask

  // poll a register until the bits under mask match, up to a number of reads
  task automatic reg_poll(input logic [31:0] addr, input logic [31:0] expected,
                          input logic [31:0] mask, input int unsigned max_reads, output bit ok);
    logic [31:0] data;
    logic [ 1:0] resp;
    ok = 1'b0;
    for (int unsigned n = 0; n < max_reads; n++) begin
      reg_read_raw(addr, data, resp);
      if (resp === RESP_OKAY && (data & mask) === (expected & mask)) begin
        ok = 1'b1;
        break;
      end
      repeat (16) @(posedge clk);
    end
  endtask

endmodule
