  // modulations, frame lengths, interleaver modes and corner cases, included in tb

  task automatic run_modes_test(input string name, output bit found);
    found = 1'b1;
    case (name)
      default: found = 1'b0;
    endcase
  endtask
