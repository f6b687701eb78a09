  // throughput, hazard share and input rate, included in tb

  task automatic run_perf_test(input string name, output bit found);
    found = 1'b1;
    case (name)
      default: found = 1'b0;
    endcase
  endtask
