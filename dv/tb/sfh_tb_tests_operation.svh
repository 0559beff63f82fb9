  // corruption campaign, table loading, statistics, resets and backpressure
  task automatic run_operation_test(input string name, output bit found);
    found = 1'b1;
    case (name)
      default: found = 1'b0;
    endcase
  endtask
