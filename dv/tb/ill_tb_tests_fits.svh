    // Sub-sample fit, median and strain tests

    task run_fits_test(output bit found);
      found = 1'b1;
      case (test_name)
        default: found = 1'b0;
      endcase
    endtask
