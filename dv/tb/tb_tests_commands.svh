// Command queue and fault queue tests

  // Dispatch a test of this group by name
  task automatic run_test_commands(output bit found);
    found = 1;
    case (test_name)
      default: found = 0;
    endcase
  endtask
