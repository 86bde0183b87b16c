  // AGGREGATION REVIEW TESTS
  task automatic run_agg_review_test(input string name, output bit found);
    found = 1'b0;
  endtask
