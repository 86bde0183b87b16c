  // AGGREGATION TESTS
  task automatic run_agg_test(input string name, output bit found);
    found = 1'b0;
  endtask
