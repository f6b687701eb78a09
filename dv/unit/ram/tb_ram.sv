`timescale 1ns / 1ps

module tb_ram;

  import mgz_ram_pkg::*;

  localparam int unsigned CYCLES = 40000;
  localparam int unsigned MIN_CHECKS = 1000;
  localparam int unsigned MIN_HOLDS = 100;
  localparam int unsigned MIN_COLLISIONS = 50;
  localparam int unsigned MIN_UNKNOWNS = 100;
  localparam int unsigned SP_CASES = 6;
  localparam int unsigned TP_CASES = 6;

  logic clk = 1'b0;
  logic run = 1'b0;
  always #1 clk = ~clk;

  int unsigned sp_checks[SP_CASES];
  int unsigned sp_holds[SP_CASES];
  int unsigned sp_unknowns[SP_CASES];
  int unsigned sp_errors[SP_CASES];
  int unsigned tp_checks[TP_CASES];
  int unsigned tp_holds[TP_CASES];
  int unsigned tp_collisions[TP_CASES];
  int unsigned tp_unknowns[TP_CASES];
  int unsigned tp_errors[TP_CASES];

  // contract of each case below, in order
  localparam bit SP_HOLD[SP_CASES] = '{1, 0, 1, 0, 1, 0};
  localparam bit TP_HOLD[TP_CASES] = '{0, 1, 1, 0, 0, 1};
  localparam bit TP_COLLIDE[TP_CASES] = '{0, 1, 1, 1, 1, 0};

  // single port: descriptor store, pool bank, a two-by-two tiling, one wide
  // macro, a flop array and an odd row count just over the flop limit
  tb_ram_sp_pair #(
      .DEPTH(16384),
      .WIDTH(20),
      .HOLD(1),
      .MACRO_DEPTH(2048)
  ) u_sp_16384x20 (
      .clk   (clk),
      .run   (run),
      .checks(sp_checks[0]),
      .holds (sp_holds[0]),
      .unknowns(sp_unknowns[0]),
      .errors(sp_errors[0])
  );

  tb_ram_sp_pair #(
      .DEPTH(180),
      .WIDTH(144),
      .HOLD(0),
      .MACRO_DEPTH(256)
  ) u_sp_180x144 (
      .clk   (clk),
      .run   (run),
      .checks(sp_checks[1]),
      .holds (sp_holds[1]),
      .unknowns(sp_unknowns[1]),
      .errors(sp_errors[1])
  );

  tb_ram_sp_pair #(
      .DEPTH(512),
      .WIDTH(100),
      .HOLD(1),
      .MACRO_DEPTH(256)
  ) u_sp_512x100 (
      .clk   (clk),
      .run   (run),
      .checks(sp_checks[2]),
      .holds (sp_holds[2]),
      .unknowns(sp_unknowns[2]),
      .errors(sp_errors[2])
  );

  tb_ram_sp_pair #(
      .DEPTH(200),
      .WIDTH(250),
      .HOLD(0),
      .MACRO_DEPTH(256)
  ) u_sp_200x250 (
      .clk   (clk),
      .run   (run),
      .checks(sp_checks[3]),
      .holds (sp_holds[3]),
      .unknowns(sp_unknowns[3]),
      .errors(sp_errors[3])
  );

  tb_ram_sp_pair #(
      .DEPTH(64),
      .WIDTH(48),
      .HOLD(1),
      .MACRO_DEPTH(64)
  ) u_sp_64x48 (
      .clk   (clk),
      .run   (run),
      .checks(sp_checks[4]),
      .holds (sp_holds[4]),
      .unknowns(sp_unknowns[4]),
      .errors(sp_errors[4])
  );

  tb_ram_sp_pair #(
      .DEPTH(4097),
      .WIDTH(1),
      .HOLD(0),
      .MACRO_DEPTH(256)
  ) u_sp_4097x1 (
      .clk   (clk),
      .run   (run),
      .checks(sp_checks[5]),
      .holds (sp_holds[5]),
      .unknowns(sp_unknowns[5]),
      .errors(sp_errors[5])
  );

  // one read one write: satellite FIFO, error list, cell buffer, decision
  // bank, a flop array and a partly used last row
  tb_ram_1r1w_pair #(
      .DEPTH(4096),
      .WIDTH(44),
      .HOLD(0),
      .READ_DURING_WRITE(RDW_NEVER),
      .MACRO_DEPTH(128)
  ) u_tp_4096x44 (
      .clk       (clk),
      .run       (run),
      .checks    (tp_checks[0]),
      .holds     (tp_holds[0]),
      .collisions(tp_collisions[0]),
      .unknowns  (tp_unknowns[0]),
      .errors    (tp_errors[0])
  );

  tb_ram_1r1w_pair #(
      .DEPTH(24),
      .WIDTH(216),
      .HOLD(1),
      .READ_DURING_WRITE(RDW_UNDEFINED),
      .MACRO_DEPTH(32)
  ) u_tp_24x216 (
      .clk       (clk),
      .run       (run),
      .checks    (tp_checks[1]),
      .holds     (tp_holds[1]),
      .collisions(tp_collisions[1]),
      .unknowns  (tp_unknowns[1]),
      .errors    (tp_errors[1])
  );

  tb_ram_1r1w_pair #(
      .DEPTH(64),
      .WIDTH(128),
      .HOLD(1),
      .READ_DURING_WRITE(RDW_NEW_DATA),
      .MACRO_DEPTH(64)
  ) u_tp_64x128 (
      .clk       (clk),
      .run       (run),
      .checks    (tp_checks[2]),
      .holds     (tp_holds[2]),
      .collisions(tp_collisions[2]),
      .unknowns  (tp_unknowns[2]),
      .errors    (tp_errors[2])
  );

  tb_ram_1r1w_pair #(
      .DEPTH(180),
      .WIDTH(90),
      .HOLD(0),
      .READ_DURING_WRITE(RDW_NEW_DATA),
      .MACRO_DEPTH(128)
  ) u_tp_180x90 (
      .clk       (clk),
      .run       (run),
      .checks    (tp_checks[3]),
      .holds     (tp_holds[3]),
      .collisions(tp_collisions[3]),
      .unknowns  (tp_unknowns[3]),
      .errors    (tp_errors[3])
  );

  tb_ram_1r1w_pair #(
      .DEPTH(16),
      .WIDTH(100),
      .HOLD(0),
      .READ_DURING_WRITE(RDW_UNDEFINED),
      .MACRO_DEPTH(16)
  ) u_tp_16x100 (
      .clk       (clk),
      .run       (run),
      .checks    (tp_checks[4]),
      .holds     (tp_holds[4]),
      .collisions(tp_collisions[4]),
      .unknowns  (tp_unknowns[4]),
      .errors    (tp_errors[4])
  );

  tb_ram_1r1w_pair #(
      .DEPTH(1000),
      .WIDTH(5),
      .HOLD(1),
      .READ_DURING_WRITE(RDW_NEVER),
      .MACRO_DEPTH(128)
  ) u_tp_1000x5 (
      .clk       (clk),
      .run       (run),
      .checks    (tp_checks[5]),
      .holds     (tp_holds[5]),
      .collisions(tp_collisions[5]),
      .unknowns  (tp_unknowns[5]),
      .errors    (tp_errors[5])
  );

  // the macro each tiling is expected to pick, seen through its last tile
  int unsigned structure_errors = 0;

  task automatic expect_bits(string name, int unsigned seen, int unsigned expected);
    if (seen != expected) begin
      $display("  %s: port width %0d, expected %0d", name, seen, expected);
      structure_errors++;
    end
  endtask

  initial begin
    expect_bits("sp 16384x20", $bits(
                u_sp_16384x20.u_macros.g_macros.g_row[7].g_col[0].g_2048x39.u_macro.rd_out), 39);
    expect_bits("sp 180x144", $bits(
                u_sp_180x144.u_macros.g_macros.g_row[0].g_col[2].g_256x64.u_macro.rd_out), 64);
    expect_bits("sp 512x100", $bits(
                u_sp_512x100.u_macros.g_macros.g_row[1].g_col[1].g_256x64.u_macro.rd_out), 64);
    expect_bits("sp 200x250", $bits(
                u_sp_200x250.u_macros.g_macros.g_row[0].g_col[0].g_256x256.u_macro.rd_out), 256);
    expect_bits("sp 64x48", $bits(u_sp_64x48.u_macros.g_flops.mem[0]), 48);
    expect_bits("sp 4097x1", $bits(
                u_sp_4097x1.u_macros.g_macros.g_row[16].g_col[0].g_256x32.u_macro.rd_out), 32);
    expect_bits("1r1w 4096x44", $bits(
                u_tp_4096x44.u_macros.g_macros.g_row[63].g_col[0].g_64x64.u_macro.rdata_out), 64);
    expect_bits("1r1w 24x216", $bits(
                u_tp_24x216.u_macros.g_macros.g_row[0].g_col[4].g_32x46.u_macro.rdata_out), 46);
    expect_bits("1r1w 64x128", $bits(
                u_tp_64x128.u_macros.g_macros.g_row[0].g_col[1].g_64x64.u_macro.rdata_out), 64);
    expect_bits("1r1w 180x90", $bits(
                u_tp_180x90.u_macros.g_macros.g_row[2].g_col[1].g_64x64.u_macro.rdata_out), 64);
    expect_bits("1r1w 16x100", $bits(u_tp_16x100.u_macros.g_flops.mem[0]), 100);
    expect_bits("1r1w 1000x5", $bits(
                u_tp_1000x5.u_macros.g_macros.g_row[15].g_col[0].g_64x64.u_macro.rdata_out), 64);
  end

  int unsigned passed = 0;
  int unsigned failed = 0;

  task automatic report(string name, bit ok, string detail);
    if (ok) begin
      $display("PASS %s %s", name, detail);
      passed++;
    end else begin
      $display("FAIL %s %s", name, detail);
      failed++;
    end
  endtask

  initial begin
    string detail;
    repeat (4) @(posedge clk);
    run = 1'b1;
    repeat (CYCLES) @(posedge clk);
    run = 1'b0;
    repeat (4) @(posedge clk);

    report("structure", structure_errors == 0, $sformatf("(%0d mismatches)", structure_errors));
    for (int index = 0; index < SP_CASES; index++) begin
      detail = $sformatf(
          "(%0d reads, %0d held cycles, %0d unknown cycles, %0d errors)",
          sp_checks[index],
          sp_holds[index],
          sp_unknowns[index],
          sp_errors[index]
      );
      report($sformatf("sp-%0d", index),
             sp_errors[index] == 0 && sp_checks[index] >= MIN_CHECKS &&
                 (SP_HOLD[index] ? sp_holds[index] >= MIN_HOLDS : sp_unknowns[index] >= MIN_UNKNOWNS),
             detail);
    end
    for (int index = 0; index < TP_CASES; index++) begin
      detail = $sformatf(
          "(%0d reads, %0d held cycles, %0d same-address, %0d unknown cycles, %0d errors)",
          tp_checks[index],
          tp_holds[index],
          tp_collisions[index],
          tp_unknowns[index],
          tp_errors[index]
      );
      report($sformatf("1r1w-%0d", index),
             tp_errors[index] == 0 && tp_checks[index] >= MIN_CHECKS &&
                 (TP_HOLD[index] ? tp_holds[index] >= MIN_HOLDS : tp_unknowns[index] >= MIN_UNKNOWNS) &&
                 (TP_COLLIDE[index] ? tp_collisions[index] >= MIN_COLLISIONS
                  : tp_collisions[index] == 0),
             detail);
    end
    $display("ram: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
