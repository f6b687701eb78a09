  // pause, flush, bypass, readback, interrupts, statistics and random mixes, included in tb

  task automatic run_periph_test(input string name, output bit found);
    found = 1'b1;
    case (name)
      default: found = 1'b0;
    endcase
  endtask
