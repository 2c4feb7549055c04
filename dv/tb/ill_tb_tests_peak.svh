// Peak unit stress tests

    // Run a test of this file by name
    task run_peak_test(output bit found);
      found = 1'b1;
      case (test_name)
        default: found = 1'b0;
      endcase
    endtask
