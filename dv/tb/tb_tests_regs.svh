// register tests, included in tb

typedef struct {
  int unsigned offset;
  logic [31:0] value;
  logic [31:0] mask;
} reg_expect_t;

function automatic logic [31:0] build_word();
  return {8'(CHIEN_PAR), 4'(SLOTS), 4'(STREAMS), 16'(LANES)};
endfunction

// reset values of a stream context, from the register map
function automatic void stream_reset_values(ref reg_expect_t list[$]);
  reg_expect_t entry;
  int unsigned offsets[] = '{
      SC_CTRL,
      SC_DESC_BASE_LO,
      SC_DESC_BASE_HI,
      SC_DESC_SIZE,
      SC_DESC_WR,
      SC_DESC_RD,
      SC_OUT_BASE_LO,
      SC_OUT_BASE_HI,
      SC_OUT_SIZE,
      SC_OUT_WR,
      SC_OUT_RD,
      SC_IRQ_STATUS,
      SC_NEXT_INDEX,
      SC_FRAMES_IN,
      SC_FRAMES_OUT,
      SC_ITERATIONS,
      SC_NONCONVERGED,
      SC_BCH_CORRECTED,
      SC_BCH_FAILED,
      SC_FRAME_ERRORS,
      SC_RECORDS_LOST
  };
  list.delete();
  foreach (offsets[n]) begin
    entry.offset = offsets[n];
    entry.value  = 0;
    entry.mask   = '1;
    list.push_back(entry);
  end
  for (int unsigned cause = 0; cause < DROP_CAUSES; cause++) begin
    entry.offset = SC_DROPS + 4 * cause;
    entry.value  = 0;
    entry.mask   = '1;
    list.push_back(entry);
  end
  // idle, with the ring running
  entry.offset = SC_STATUS;
  entry.value  = SC_STATUS_IDLE_MASK;
  entry.mask   = SC_STATUS_IDLE_MASK | SC_STATUS_RING_STOPPED_MASK;
  list.push_back(entry);
  entry.offset = SC_NOISE_SCALE;
  entry.value  = SC_NOISE_SCALE_RESET;
  entry.mask   = '1;
  list.push_back(entry);
  entry.offset = SC_ITER;
  entry.value  = SC_ITER_RESET;
  entry.mask   = '1;
  list.push_back(entry);
  entry.offset = SC_QUOTA;
  entry.value  = SLOTS - 1;
  entry.mask   = '1;
  list.push_back(entry);
  entry.offset = SC_IRQ_COAL;
  entry.value  = SC_IRQ_COAL_RESET;
  entry.mask   = '1;
  list.push_back(entry);
endfunction

task automatic check_global_reset_values();
  u_axil.reg_check(REG_ID, ID_VALUE);
  u_axil.reg_check(REG_BUILD, build_word());
  u_axil.reg_check(REG_CTRL, 0);
  u_axil.reg_check(REG_STATUS, STATUS_IDLE_MASK, STATUS_IDLE_MASK | STATUS_SAT_RESET_MASK);
  u_axil.reg_check(REG_ERR_CAUSE, 0);
  u_axil.reg_check(REG_ERR_ENABLE, 0);
  u_axil.reg_check(REG_REFUSED_WRITES, 0);
  u_axil.reg_check(REG_VERSION, VERSION_VALUE);
  u_axil.reg_check(REG_CODE_ACTIVE, 0);
  u_axil.reg_check(REG_TABLE_ACTIVE, 0);
  u_axil.reg_check(REG_SAT_GAP_TIMEOUT, 0);
  u_axil.reg_check(REG_RB_SELECT, 0);
endtask

task automatic check_stream_reset_values(input int unsigned stream);
  reg_expect_t list[$];
  stream_reset_values(list);
  foreach (list[n]) begin
    u_axil.reg_check(stream_reg(stream, list[n].offset), list[n].value, list[n].mask);
  end
endtask

task automatic check_all_reset_values();
  check_global_reset_values();
  for (int unsigned slot = 0; slot < CODE_SLOTS; slot++) begin
    for (int unsigned bank = 0; bank < 2; bank++) begin
      u_axil.reg_check(code_inflight_reg(slot, bank), 0);
      for (int unsigned word = 0; word < 8; word++)
      u_axil.reg_check(header_reg(slot, bank, word), 0);
    end
  end
  for (int unsigned set = 0; set < TABLE_SETS; set++) begin
    for (int unsigned bank = 0; bank < 2; bank++)
    u_axil.reg_check(table_inflight_reg(set, bank), 0);
  end
  for (int unsigned modcod = 0; modcod < MODCOD_ENTRIES; modcod++) begin
    u_axil.reg_check(modcod_reg(modcod), 0);
  end
  for (int unsigned stream = 0; stream < STREAMS; stream++) check_stream_reset_values(stream);
  tb_check_eq(64'(irq_stream), 0, "irq_stream after reset");
  tb_check_eq(64'(irq_error), 0, "irq_error after reset");
endtask

task automatic test_regs_reset();
  power_on_reset();
  check_all_reset_values();
endtask

// write all ones and then a pattern to a read-write register and read back
// the bits it holds
task automatic check_rw(input int unsigned addr, input logic [31:0] mask,
                        input logic [31:0] restore);
  u_axil.reg_write(addr, 32'hFFFF_FFFF);
  u_axil.reg_check(addr, mask);
  u_axil.reg_write(addr, 32'hA5C3_3C5A);
  u_axil.reg_check(addr, 32'hA5C3_3C5A & mask);
  u_axil.reg_write(addr, restore);
  u_axil.reg_check(addr, restore & mask);
endtask

task automatic test_regs_access();
  logic [31:0] data;
  logic [ 1:0] resp;
  power_on_reset();

  // global read-write registers; ENABLE stays 0 so nothing is admitted
  check_rw(REG_CTRL, CTRL_ENABLE_MASK, 0);
  check_rw(REG_ERR_ENABLE, ERR_ALL_MASK, 0);
  check_rw(REG_SAT_GAP_TIMEOUT, SAT_GAP_TIMEOUT_MASK, 0);
  check_rw(REG_RB_SELECT,
           RB_SELECT_WORD_MASK | RB_SELECT_GROUP_MASK | RB_SELECT_SUBSLOT_MASK | RB_SELECT_HD_MASK,
           0);

  // stream contexts, control last and left disabled
  for (int unsigned s = 0; s < STREAMS; s++) begin
    check_rw(stream_reg(s, SC_DESC_BASE_LO), SC_DESC_BASE_LO_MASK, 0);
    check_rw(stream_reg(s, SC_DESC_BASE_HI), SC_BASE_HI_MASK, 0);
    check_rw(stream_reg(s, SC_DESC_SIZE), SC_SIZE_MASK, 0);
    check_rw(stream_reg(s, SC_DESC_WR), SC_INDEX_MASK, 0);
    check_rw(stream_reg(s, SC_OUT_BASE_LO), SC_OUT_BASE_LO_MASK, 0);
    check_rw(stream_reg(s, SC_OUT_BASE_HI), SC_BASE_HI_MASK, 0);
    check_rw(stream_reg(s, SC_OUT_SIZE), SC_SIZE_MASK, 0);
    check_rw(stream_reg(s, SC_OUT_RD), SC_INDEX_MASK, 0);
    check_rw(stream_reg(s, SC_NOISE_SCALE), SC_NOISE_SCALE_MASK, SC_NOISE_SCALE_RESET);
    check_rw(stream_reg(s, SC_ITER), SC_ITER_CAP_MASK | SC_ITER_BUDGET_MASK, SC_ITER_RESET);
    check_rw(stream_reg(s, SC_QUOTA), SC_QUOTA_MASK, SLOTS - 1);
    check_rw(stream_reg(s, SC_IRQ_COAL), SC_IRQ_COAL_COUNT_MASK | SC_IRQ_COAL_TIMEOUT_MASK,
             SC_IRQ_COAL_RESET);
    check_rw(stream_reg(s, SC_CTRL), SCTRL_ENABLE | SCTRL_SATELLITE | SCTRL_BYPASS | SCTRL_PAUSE,
             0);
    u_axil.reg_check(stream_reg(s, SC_IRQ_STATUS), 0);
    u_axil.reg_write(stream_reg(s, SC_IRQ_STATUS), SC_IRQ_STATUS_PENDING_MASK);
    u_axil.reg_check(stream_reg(s, SC_IRQ_STATUS), 0);
  end

  // MODCOD map
  check_rw(modcod_reg(0), MODCOD_CODE_SLOT_MASK | MODCOD_TABLE_SET_MASK | MODCOD_VALID_MASK, 0);
  check_rw(modcod_reg(MODCOD_ENTRIES - 1),
           MODCOD_CODE_SLOT_MASK | MODCOD_TABLE_SET_MASK | MODCOD_VALID_MASK, 0);

  // partial strobes and unmapped addresses
  u_axil.reg_write_raw(REG_SAT_GAP_TIMEOUT, 32'h0000_1234, 4'b0011, resp);
  tb_check_eq(64'(resp), 64'(RESP_DECERR), "partial-strobe write response");
  u_axil.reg_check(REG_SAT_GAP_TIMEOUT, 0);
  u_axil.reg_write_raw(REG_SAT_GAP_TIMEOUT, 32'h0000_1234, 4'b0000, resp);
  tb_check_eq(64'(resp), 64'(RESP_DECERR), "empty-strobe write response");
  u_axil.reg_check(REG_SAT_GAP_TIMEOUT, 0);
  u_axil.reg_check('h00300, 0, '1, RESP_DECERR);
  u_axil.reg_check('h08000, 0, '1, RESP_DECERR);
  u_axil.reg_check('h02000, 0, '1, RESP_DECERR);
  u_axil.reg_write('h00300, 32'h1, RESP_DECERR);
  u_axil.reg_write('h08000, 32'h1, RESP_DECERR);

  // unaligned addresses, read-only and write-only registers
  u_axil.reg_write(REG_SAT_GAP_TIMEOUT + 2, 32'h1, RESP_DECERR);
  u_axil.reg_check(REG_SAT_GAP_TIMEOUT + 1, 0, '1, RESP_DECERR);
  u_axil.reg_check(REG_SAT_GAP_TIMEOUT, 0);
  u_axil.reg_write(REG_ID, 32'h0);
  u_axil.reg_check(REG_ID, ID_VALUE);
  u_axil.reg_write(REG_VERSION, 32'hFFFF_FFFF);
  u_axil.reg_check(REG_VERSION, VERSION_VALUE);
  u_axil.reg_write(REG_REFUSED_WRITES, 32'h5);
  u_axil.reg_check(REG_REFUSED_WRITES, 0);
  u_axil.reg_write(stream_reg(0, SC_NEXT_INDEX), 32'h7);
  u_axil.reg_check(stream_reg(0, SC_NEXT_INDEX), 0);
  u_axil.reg_check(REG_CODE_COMMIT, 0);
  u_axil.reg_check(stream_reg(0, SC_FLUSH), 0);
  u_axil.reg_check(REG_REFUSED_WRITES, 0);
  u_axil.reg_check(REG_ERR_CAUSE, 0);

  // commits swap the banks
  u_axil.reg_write(REG_CODE_COMMIT, 3);
  u_axil.reg_check(REG_CODE_ACTIVE, 32'h8);
  u_axil.reg_write(REG_CODE_COMMIT, 31);
  u_axil.reg_check(REG_CODE_ACTIVE, 32'h8000_0008);
  u_axil.reg_write(REG_CODE_COMMIT, 3);
  u_axil.reg_check(REG_CODE_ACTIVE, 32'h8000_0000);
  u_axil.reg_write(REG_TABLE_COMMIT, 5);
  u_axil.reg_check(REG_TABLE_ACTIVE, 32'h20);
  u_axil.reg_write(REG_TABLE_COMMIT, 5);
  u_axil.reg_check(REG_TABLE_ACTIVE, 0);

  // a write and a read of one register presented in the same cycle: the
  // write is served first
  u_axil.max_delay = 0;
  for (int unsigned n = 0; n < 4; n++) begin
    logic [31:0] value = 32'(24'($urandom));
    fork
      u_axil.reg_write(REG_SAT_GAP_TIMEOUT, value);
      u_axil.reg_read(REG_SAT_GAP_TIMEOUT, data, resp);
    join
    tb_check_eq(64'(resp), 64'(RESP_OKAY), "read beside a write, response");
    tb_check_eq(64'(data), 64'(value), "read beside a write of the same register");
  end

  // random handshake delays on the register bus
  u_axil.max_delay = 5;
  for (int unsigned n = 0; n < 20; n++) begin
    logic [31:0] value = $urandom;
    int unsigned s = $urandom_range(STREAMS - 1, 0);
    u_axil.reg_write(stream_reg(s, SC_IRQ_COAL), value);
    u_axil.reg_check(stream_reg(s, SC_IRQ_COAL), value);
  end
  u_axil.max_delay = 0;
endtask

task automatic test_regs_refuse();
  int unsigned refused = 0;
  bit ok;
  power_on_reset();

  // bank 0 of every code slot and table set is active after reset
  u_axil.reg_write(header_reg(0, 0, 0), 32'h1, RESP_SLVERR);
  refused++;
  u_axil.reg_check(header_reg(0, 0, 0), 0);
  u_axil.reg_check(REG_REFUSED_WRITES, refused);
  u_axil.reg_check(REG_ERR_CAUSE, 32'h1 << ERRB_REFUSED_WRITE);
  u_axil.reg_write(table_reg(0, 0, 0), 32'h21, RESP_SLVERR);
  refused++;
  u_axil.reg_write(header_reg(7, 0, 2), 32'h21, RESP_SLVERR);
  refused++;
  u_axil.reg_check(REG_REFUSED_WRITES, refused);

  // the error interrupt follows ERR_CAUSE and ERR_ENABLE
  repeat (4) @(posedge clk);
  tb_check_eq(64'(irq_error), 0, "irq_error with ERR_ENABLE clear");
  u_axil.reg_write(REG_ERR_ENABLE, 32'h1 << ERRB_REFUSED_WRITE);
  u_irq.wait_error(64, ok);
  tb_check(ok, "irq_error did not rise with REFUSED_WRITE enabled");
  u_axil.reg_write(REG_ERR_CAUSE, 32'h1 << ERRB_REFUSED_WRITE);
  u_axil.reg_check(REG_ERR_CAUSE, 0);
  repeat (8) @(posedge clk);
  tb_check_eq(64'(irq_error), 0, "irq_error after ERR_CAUSE cleared");

  // the shadow bank takes writes
  u_axil.reg_write(header_reg(0, 1, 0), 32'h0000_0FF7);
  u_axil.reg_check(header_reg(0, 1, 0), 32'h0000_0FF7, 32'h0000_0FF7);
  u_axil.reg_write(header_reg(0, 1, 1), 32'hFFFF_FFFF);
  u_axil.reg_check(header_reg(0, 1, 1), 32'h7FFF_3FFF);
  u_axil.reg_write(header_reg(0, 1, 2), 32'h1234_5678);
  u_axil.reg_check(header_reg(0, 1, 2), 32'h0000_5678);
  u_axil.reg_write(header_reg(0, 1, 3), 32'h1234_5678);
  u_axil.reg_check(header_reg(0, 1, 3), 32'h1234_5678);
  u_axil.reg_write(table_reg(0, 1, 0), 32'hFFFF_FFFF);
  u_axil.reg_check(table_reg(0, 1, 0), 32'h003F_3FF3);
  u_axil.reg_write(table_reg(0, 1, 8), 32'hFFFF_FFFF);
  u_axil.reg_check(table_reg(0, 1, 8), 32'h1FFF_FFFF);
  u_axil.reg_write(table_reg(0, 1, 63), 32'hFFFF_FFFF);
  u_axil.reg_check(table_reg(0, 1, 63), 32'h001F_FFFF);

  // a valid header: descriptors 100 to 109
  u_axil.reg_write(header_reg(0, 1, 0), 32'h0000_0C11);
  u_axil.reg_write(header_reg(0, 1, 1), (32'd10 << 16) | 32'd100);
  u_axil.reg_write(header_reg(0, 1, 2), 32'h0000_5A02);
  u_axil.reg_write(header_reg(0, 1, 3), 32'h7C30_7E90);
  u_axil.reg_write(desc_reg(99), 32'h0008_0001);
  u_axil.reg_write(desc_reg(100), 32'h0008_0001);
  u_axil.reg_write(desc_reg(109), 32'h0002_0003);
  u_axil.reg_check(desc_reg(100), 32'h0008_0001, 32'h000F_FFFF);
  u_axil.reg_write(REG_CODE_COMMIT, 0);
  u_axil.reg_check(REG_CODE_ACTIVE, 32'h1);

  // now bank 1 is active and its descriptor range is closed
  u_axil.reg_write(header_reg(0, 1, 0), 32'h0, RESP_SLVERR);
  refused++;
  u_axil.reg_check(header_reg(0, 1, 0), 32'h0000_0C11, 32'h0000_0FF7);
  u_axil.reg_write(desc_reg(100), 32'h0, RESP_SLVERR);
  refused++;
  u_axil.reg_write(desc_reg(109), 32'h0, RESP_SLVERR);
  refused++;
  u_axil.reg_write(desc_reg(105), 32'h0, RESP_SLVERR);
  refused++;
  u_axil.reg_check(desc_reg(100), 32'h0008_0001, 32'h000F_FFFF);
  u_axil.reg_check(desc_reg(109), 32'h0002_0003, 32'h000F_FFFF);
  u_axil.reg_write(desc_reg(99), 32'h0000_0002);
  u_axil.reg_write(desc_reg(110), 32'h0000_0002);
  u_axil.reg_check(desc_reg(110), 32'h0000_0002, 32'h000F_FFFF);
  u_axil.reg_write(header_reg(0, 0, 0), 32'h0);
  u_axil.reg_check(REG_REFUSED_WRITES, refused);
  u_axil.reg_check(code_inflight_reg(0, 1), 0);

  // table set 0: commit and the other bank closes
  u_axil.reg_write(REG_TABLE_COMMIT, 0);
  u_axil.reg_check(REG_TABLE_ACTIVE, 32'h1);
  u_axil.reg_write(table_reg(0, 1, 1), 32'h5, RESP_SLVERR);
  refused++;
  u_axil.reg_write(table_reg(0, 0, 1), 32'h5);
  u_axil.reg_check(table_reg(0, 0, 1), 32'h5, 32'hFFF);

  // swap back: bank 0 of slot 0 is invalid, so no descriptor range is
  // closed
  u_axil.reg_write(REG_CODE_COMMIT, 0);
  u_axil.reg_check(REG_CODE_ACTIVE, 32'h0);
  u_axil.reg_write(desc_reg(100), 32'h0000_0004);
  u_axil.reg_check(desc_reg(100), 32'h0000_0004, 32'h000F_FFFF);
  u_axil.reg_write(header_reg(0, 1, 0), 32'h0);
  u_axil.reg_check(REG_REFUSED_WRITES, refused);
  u_axil.reg_check(REG_ERR_CAUSE, 32'h1 << ERRB_REFUSED_WRITE);
endtask

// a core reset with no traffic, and accesses presented during reset and
// in the first cycle after it ends
task automatic test_reset_core_access();
  logic [31:0] data;
  logic [ 1:0] resp;
  logic [ 1:0] write_resp;
  power_on_reset();
  u_axil.reg_write(REG_SAT_GAP_TIMEOUT, 32'h0000_0777);
  u_axil.reg_write(stream_reg(0, SC_ITER), 32'h0000_0505);
  u_axil.reg_write(REG_CODE_COMMIT, 2);
  u_axil.reg_check(REG_CODE_ACTIVE, 32'h4);

  for (int unsigned round = 0; round < 3; round++) begin
    @(posedge clk);
    #($urandom_range(2 * CORE_HALF_PS - 1, 1));
    rst_n = 1'b0;
    repeat (5 + round) @(posedge clk);
    fork
      begin
        // presented during reset, must wait for the block
        u_axil.reg_write_raw(REG_SAT_GAP_TIMEOUT, 32'h0000_0100 + round, 4'hF, write_resp);
      end
      begin
        #($urandom_range(2 * CORE_HALF_PS - 2, 1));
        rst_n = 1'b1;
        // presented in the first cycle after the reset input rises
        u_axil.reg_read_raw(REG_ID, data, resp);
      end
    join
    tb_check_eq(64'(write_resp), 64'(RESP_OKAY), "write presented during reset, response");
    tb_check_eq(64'(resp), 64'(RESP_OKAY), "read in the first cycle after reset, response");
    tb_check_eq(64'(data), 64'(ID_VALUE), "read in the first cycle after reset, data");
    u_axil.reg_check(REG_SAT_GAP_TIMEOUT, 32'h0000_0100 + round);
    u_axil.reg_check(stream_reg(0, SC_ITER), 32'h0000_0A32);
    u_axil.reg_check(REG_CODE_ACTIVE, 0);
    u_axil.reg_check(REG_STATUS, STATUS_IDLE_MASK, STATUS_IDLE_MASK | STATUS_SAT_RESET_MASK);
    u_axil.reg_write(stream_reg(0, SC_ITER), 32'h0000_0505);
  end

  // a plain reset, then every reset value
  @(posedge clk);
  rst_n = 1'b0;
  repeat (3) @(posedge clk);
  rst_n = 1'b1;
  check_all_reset_values();
endtask

// a satellite reset alone: the core side keeps its state and tready
// follows the reset
task automatic test_reset_sat_access();
  bit ok;
  power_on_reset();
  u_axil.reg_write(REG_SAT_GAP_TIMEOUT, 32'h0000_0321);
  for (int unsigned round = 0; round < 3; round++) begin
    @(posedge sat_clk);
    #($urandom_range(2 * SAT_HALF_PS - 1, 1));
    sat_rst_n = 1'b0;

    // the reset state crosses a synchronizer, so a few reads are allowed
    u_axil.reg_poll(REG_STATUS, 32'h2, 32'h2, 10, ok);
    tb_check(ok, "STATUS.SAT_RESET not set during the satellite reset");
    u_axil.reg_check(REG_SAT_GAP_TIMEOUT, 32'h0000_0321);
    repeat (6 + round) @(posedge sat_clk);
    #($urandom_range(2 * SAT_HALF_PS - 2, 1));
    sat_rst_n = 1'b1;

    // a lone frame-start cell in the first cycle after the reset input
    // rises; the port must not take it
    u_sat.push_cell(32'h0, 11'h1, 0);
    repeat (8) @(posedge sat_clk);
    tb_check(u_sat.cells_taken == 0, "satellite cell taken within two cycles of reset");
    u_axil.reg_poll(REG_STATUS, 32'h0, 32'h2, 50, ok);
    tb_check(ok, "STATUS.SAT_RESET still set after the satellite reset ended");
  end
  u_axil.reg_check(REG_SAT_GAP_TIMEOUT, 32'h0000_0321);
  for (int unsigned s = 0; s < STREAMS; s++) begin
    for (int unsigned cause = 0; cause < DROP_CAUSES; cause++) begin
      u_axil.reg_check(stream_reg(s, SC_DROPS + 4 * cause), 0);
    end
  end
  tb_check(u_ports.sat_faults == 0 && u_ports.sat_ready_drops == 0,
           "satellite tready broke its reset rule");
endtask
