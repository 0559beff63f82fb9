  // snapshots, stale symbols, and the builds without speculation or line B
  task automatic run_recovery_test(input string name, output bit found);
    found = 1'b1;
    case (name)
      default: found = 1'b0;
    endcase
  endtask
