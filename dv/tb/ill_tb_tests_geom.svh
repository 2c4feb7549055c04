    // Geometry limit tests

    task run_geom_test(output bit found);
      found = 1'b1;
      case (test_name)
        default: found = 1'b0;
      endcase
    endtask
