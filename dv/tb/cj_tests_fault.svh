  // MODE CHANGES, FAILURES AND ERRORS UNDER LOAD

  task automatic run_test_fault(string name, output bit found);
    found = 1;
    case (name)
      default: found = 0;
    endcase
  endtask
