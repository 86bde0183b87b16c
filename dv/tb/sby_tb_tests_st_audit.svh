  // SELF-TRIGGERED MODE TESTS: EVERY DEAD-TIME SPACING

  // CLUSTERS AT EVERY DEAD-TIME SPACING
  // The bursts of st_dead_spacing for DEAD 2, 3, 7 and 16 in one run, so
  // that each spacing meets the lane count and format of the seed's line.
  // A DEAD write clears the unit, so it is made with nothing pending.
  task automatic test_st_dead_spacing_sweep();
    /*verilator no_inline_task*/
    int deads[] = '{ST_DEAD_MIN, 3, 7, 16};
    int delay = 8 + test_rng.below(300);
    int first;
    longint expected[$];
    longint at;
    string what;
    st_plusargs();
    st_setup(delay, deads[0]);
    foreach (deads[d]) begin
      what = $sformatf("dead-time spacing at SELF_TRIG_DEAD %0d", deads[d]);
      st_drain();
      reg_write(ADDR_SELF_TRIG_DEAD, deads[d]);
      reg_expect(ADDR_SELF_TRIG_DEAD, deads[d], what);
      first = sb.st_candidates.size();
      expected.delete();
      for (int burst = 0; burst < 4; burst++) begin
        at = cycle + 8;
        for (int i = 0; i < 24; i++) begin
          st_hits_at(at, st_random_hits((test_rng.below(2) != 0) ? 1e-5 : 3e-4));
          expected.push_back(at);
          if (i % 3 == 1) st_hits_at(at + longint'(deads[d]), st_random_hits(1e-5));
          at += longint'(deads[d]) + 1;
        end
        st_drain();
      end
      st_expect_candidates(first, expected, what);
      st_expect_strobes(first, delay, what);
      st_expect_no_refusal(what);
      $display("%s: %0d candidates, each strobed in P + %0d", what, expected.size(), delay);
    end
    st_finish();
    st_expect_no_refusal("dead-time spacing sweep");
  endtask

  task automatic run_st_audit_test(input string name, output bit found);
    found = 1'b1;
    case (name)
      "st_dead_spacing_sweep": test_st_dead_spacing_sweep();
      default: found = 1'b0;
    endcase
  endtask
