  // busy symbols, long chains, FIFO holds and request scheduling
  task automatic run_load_test(input string name, output bit found);
    found = 1'b1;
    case (name)
      default: found = 1'b0;
    endcase
  endtask
