// Snoop and coherence tests

  // Dispatch a test of this group by name
  task automatic run_test_coherence(output bit found);
    found = 1;
    case (test_name)
      default: found = 0;
    endcase
  endtask
