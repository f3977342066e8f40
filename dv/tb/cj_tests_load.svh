  // FULL-LOAD, RANDOM-CONFIGURATION AND TARGET TESTS

  task automatic run_test_load(string name, output bit found);
    found = 1;
    case (name)
      default: found = 0;
    endcase
  endtask
