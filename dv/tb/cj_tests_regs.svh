  // STATISTICS, INTERRUPTS, COMMIT AND APB TESTS

  task automatic run_test_regs(string name, output bit found);
    found = 1;
    case (name)
      default: found = 0;
    endcase
  endtask
