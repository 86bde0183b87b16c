  // SELF-TRIGGERED MODE TESTS

  // Pulse cycles of the candidates from the given one on
  function automatic void st_candidate_pulses(int from, ref longint pulses[$]);
    /*verilator no_inline_task*/
    pulses.delete();
    for (int c = from; c < sb.st_candidates.size(); c++) pulses.push_back(sb.st_candidates[c].pulse);
  endfunction

  // The candidates from the given one on must be exactly the expected pulse cycles
  task automatic st_expect_candidates(int from, longint expected[$], string what);
    /*verilator no_inline_task*/
    longint seen[$];
    st_candidate_pulses(from, seen);
    if (seen.size() != expected.size())
      tb_fail($sformatf("%s: %0d self-triggers fell due, expected %0d", what, seen.size(),
                        expected.size()));
    foreach (expected[i])
      if (seen[i] != expected[i])
        tb_fail($sformatf("%s: self-trigger %0d is the pulse of cycle %0d, expected cycle %0d",
                          what, i, seen[i], expected[i]));
  endtask

  // Every accepted self-trigger from the given candidate on strobed at P + D
  task automatic st_expect_strobes(int from, int delay, string what);
    /*verilator no_inline_task*/
    longint strobe;
    for (int c = from; c < sb.st_candidates.size(); c++) begin
      if (sb.st_candidates[c].outcome != 1) continue;
      strobe = sb.accepted[sb.st_candidates[c].index].accept_cycle;
      if (strobe != sb.st_candidates[c].pulse + longint'(delay))
        tb_fail($sformatf(
                "%s: pulse in cycle %0d strobed in cycle %0d, SELF_TRIG_DELAY %0d puts it in %0d",
                what,
                sb.st_candidates[c].pulse,
                strobe,
                delay,
                sb.st_candidates[c].pulse + longint'(delay)
                ));
    end
  endtask

  // A pulse in every cycle of a train
  task automatic st_pulse_train(longint from, int cycles);
    /*verilator no_inline_task*/
    for (int k = 0; k < cycles; k++) st_pulse_at(from + longint'(k), 1 + test_rng.below(MATRIX_CCOLS));
  endtask

  // Under a pulse train, a clearing write with W its first cycle drops every
  // candidate that falls due after W, and the pulse of W + 1 is the first
  // candidate of the new setting, then one every DEAD + 1 cycles
  task automatic st_expect_train_after_write(int first, longint written, longint train_end,
                                             int dead, string what);
    /*verilator no_inline_task*/
    longint expected[$];
    for (longint pulse = written + 1; pulse < train_end; pulse += longint'(dead + 1))
      expected.push_back(pulse);
    st_expect_candidates(first, expected, what);
  endtask

  task automatic st_expect_no_refusal(string what);
    /*verilator no_inline_task*/
    if (sb.st_refused_count != 0)
      tb_fail($sformatf("%s: %0d self-triggers refused with fewer than 64 in flight", what,
                        sb.st_refused_count));
  endtask

  // SINGLE PULSE ON AN IDLE CHIP
  task automatic test_st_single_pulse();
    /*verilator no_inline_task*/
    int delay = 20 + test_rng.below(200);
    int ccols[] = '{1, MATRIX_CCOLS, 1 + test_rng.below(MATRIX_CCOLS)};
    int first_block;
    int index;
    longint pulse;
    longint strobe;
    longint lane;
    st_setup(delay, 16);
    wait_cycles(100);
    foreach (ccols[i]) begin
      first_block = sb.blocks.size();
      pulse = cycle + 10;
      st_pulse_at(pulse, ccols[i]);
      st_wait_due();
      while (sb.blocks.size() == first_block) begin
        @(negedge i_clk);
        if (cycle - pulse > delay + 2000) tb_fail("the self-triggered event never left");
      end
      if (sb.st_candidates.size() != i + 1 || sb.accepted.size() != i + 1)
        tb_fail($sformatf("pulse %0d on ccol %0d: %0d self-triggers due, %0d accepted", i,
                          ccols[i], sb.st_candidates.size(), sb.accepted.size()));
      index = sb.st_candidates[i].index;
      strobe = sb.accepted[index].accept_cycle;
      lane = sb.block_cycle[first_block];
      if (sb.st_candidates[i].pulse != pulse)
        tb_fail($sformatf("self-trigger from the pulse of cycle %0d, sent in %0d",
                          sb.st_candidates[i].pulse, pulse));
      if (strobe != pulse + longint'(delay))
        tb_fail($sformatf("pulse in cycle %0d on ccol %0d strobed in cycle %0d, expected %0d",
                          pulse, ccols[i], strobe, pulse + longint'(delay)));
      if (sb.accepted[index].tag != i)
        tb_fail($sformatf("self-trigger %0d after reset carries tag 0x%02h", i,
                          sb.accepted[index].tag));
      if (sb.event_ts[index] != int'((pulse - sb.epoch_start) & 'hFFFF) ||
          sb.event_ts[index] != sby_st_timestamp(pulse))
        tb_fail($sformatf("event timestamp 0x%04h, the counter held 0x%04h in the pulse cycle",
                          sb.event_ts[index], (pulse - sb.epoch_start) & 'hFFFF));
      $display("ccol %0d: pulse in cycle %0d, strobe %0d cycles later, first block %0d cycles after the pulse and %0d after the strobe",
               ccols[i], pulse, strobe - pulse, lane - pulse, lane - strobe);
      drain();
    end
    st_finish();
  endtask

  // RANDOM CLUSTERS
  task automatic test_st_random();
    /*verilator no_inline_task*/
    real occupancies[] = '{1e-5, 1e-4, 1e-3};
    int delay = 16 + test_rng.below(600);
    int dead = ST_DEAD_MIN + test_rng.below(30);
    longint at;
    st_plusargs();
    reg_write(ADDR_EVENTS_PER_STREAM, 1 + test_rng.below(16));
    st_setup(delay, dead);
    col_extra_latency = test_rng.below(3);
    ser_stall_percent = test_rng.below(2) * 20;
    at = cycle + 4;
    for (int i = 0; i < 60; i++) begin
      while (at - cycle > 100) @(negedge i_clk);
      st_hits_at(at, st_random_hits(occupancies[test_rng.below(3)]));
      at += longint'(st_random_gap(80.0, 1));
    end
    while (cycle <= at) @(negedge i_clk);

    // The same rate from the matrix model, one occupancy at a time
    foreach (occupancies[o]) begin
      st_rate(1.0 / 80.0, occupancies[o]);
      wait_cycles(2000);
    end
    st_rate(0.0, 0.0);
    st_finish();
    st_expect_strobes(0, delay, "random clusters");
    if (sb.st_accepted_count < 60)
      tb_fail($sformatf("only %0d self-triggers in about 10,800 cycles", sb.st_accepted_count));
  endtask

  // CLUSTERS AT THE DEAD-TIME SPACING
  // Every burst puts a candidate every DEAD + 1 cycles, and every third gap
  // carries an extra hit cycle at P + DEAD that the dead time must ignore.
  task automatic test_st_dead_spacing();
    /*verilator no_inline_task*/
    int deads[] = '{2, 3, 7, 16};
    int dead = deads[test_rng.below(4)];
    int delay = 8 + test_rng.below(300);
    longint expected[$];
    longint at;
    st_plusargs();
    st_setup(delay, dead);
    for (int burst = 0; burst < 4; burst++) begin
      at = cycle + 8;
      for (int i = 0; i < 24; i++) begin
        st_hits_at(at, st_random_hits(test_rng.below(2) ? 1e-5 : 3e-4));
        expected.push_back(at);
        if (i % 3 == 1) st_hits_at(at + longint'(dead), st_random_hits(1e-5));
        at += longint'(dead + 1);
      end
      st_drain();
    end
    st_finish();
    st_expect_candidates(0, expected, "dead-time spacing");
    st_expect_strobes(0, delay, "dead-time spacing");
    st_expect_no_refusal("dead-time spacing");
  endtask

  // GROUP MASK
  // A cycle is a candidate only with a pulse in an unmasked group. A cycle
  // with pulses in both kinds of group is strobed, and its event holds the
  // hits of the masked group too.
  task automatic test_st_group_mask();
    /*verilator no_inline_task*/
    int masks[] = '{'h00, 'h01, 'h80, 'h5A, 1 + test_rng.below(254)};
    int delay = 40 + test_rng.below(100);
    int first;
    int group;
    int other;
    bit unmasked;
    longint expected[$];
    longint at;
    st_setup(delay, 16, masks[0]);
    foreach (masks[m]) begin
      st_enable(1'b1, masks[m]);
      first = sb.st_candidates.size();
      expected.delete();
      at = cycle + 8;
      for (int i = 0; i < 24; i++) begin
        group = (i < COLUMN_GROUPS) ? i : test_rng.below(COLUMN_GROUPS);
        st_pulse_at(at, group * GROUP_CCOLS + 1 + test_rng.below(GROUP_CCOLS));
        unmasked = masks[m][group];
        if (i >= COLUMN_GROUPS && test_rng.below(3) == 0) begin
          other = test_rng.below(COLUMN_GROUPS);
          st_pulse_at(at, other * GROUP_CCOLS + 1 + test_rng.below(GROUP_CCOLS));
          unmasked |= masks[m][other];
        end
        if (unmasked) expected.push_back(at);
        at += 20 + test_rng.below(20);
      end
      st_drain();
      st_expect_candidates(first, expected, $sformatf("GROUPS 0x%02h", masks[m]));
    end
    st_finish();
    st_expect_strobes(0, delay, "group mask");
  endtask

  // DEAD-TIME EDGES
  // After a candidate at P, pulses at P + 1 and P + DEAD are ignored and
  // P + DEAD + 1 is the next candidate. Written values outside the range
  // store the nearest legal one.
  task automatic test_st_dead_edges();
    /*verilator no_inline_task*/
    int writes[] = '{2, 16, 255, 0, 1, 300, 'hFFFF, 3};
    int dead;
    int first;
    bit start_due;
    longint pulse;
    longint written;
    longint expected[$];
    st_setup(50 + test_rng.below(50), 16);
    foreach (writes[w]) begin
      reg_write(ADDR_SELF_TRIG_DEAD, writes[w]);
      dead = (writes[w] < ST_DEAD_MIN) ? ST_DEAD_MIN : (writes[w] > ST_DEAD_MAX) ? ST_DEAD_MAX :
          writes[w];
      reg_expect(ADDR_SELF_TRIG_DEAD, dead, $sformatf("after writing 0x%04h", writes[w]));
      first = sb.st_candidates.size();
      pulse = cycle + 10;
      st_pulse_at(pulse, 1 + test_rng.below(MATRIX_CCOLS));
      st_pulse_at(pulse + 1, 1 + test_rng.below(MATRIX_CCOLS));
      st_pulse_at(pulse + longint'(dead), 1 + test_rng.below(MATRIX_CCOLS));
      st_pulse_at(pulse + longint'(dead) + 1, 1 + test_rng.below(MATRIX_CCOLS));
      st_pulse_at(pulse + longint'(dead) + 2, 1 + test_rng.below(MATRIX_CCOLS));
      expected = '{pulse, pulse + longint'(dead) + 1};
      st_drain();
      st_expect_candidates(first, expected, $sformatf("SELF_TRIG_DEAD %0d", dead));
    end

    // A write of 2 in the middle of a dead time of 255 under a pulse train.
    // The candidate at the start of the train is dropped unless it falls due
    // by the cycle of the write.
    reg_write(ADDR_SELF_TRIG_DEAD, ST_DEAD_MAX);
    first = sb.st_candidates.size();
    pulse = cycle + 10;
    st_pulse_train(pulse, 200);
    while (cycle < pulse + 60) @(negedge i_clk);
    reg_write(ADDR_SELF_TRIG_DEAD, ST_DEAD_MIN);
    written = sb.st_write_cycles[$];
    st_drain();
    start_due = pulse + longint'(sb.shadow[ADDR_SELF_TRIG_DELAY]) - 1 <= written;
    if (start_due && (sb.st_candidates.size() <= first || sb.st_candidates[first].pulse != pulse))
      tb_fail($sformatf("the train's first pulse in cycle %0d falls due by the write in cycle %0d and was no candidate",
                        pulse, written));
    st_expect_train_after_write(first + int'(start_due), written, pulse + 200, ST_DEAD_MIN,
                                "SELF_TRIG_DEAD written during a dead time");
    st_finish();
  endtask

  // DELAY AT ITS LIMITS
  // Writes below the minimum or above 1023 store the nearest legal value, and
  // the mode runs on it with every strobe at P + D.
  task automatic test_st_delay_range();
    /*verilator no_inline_task*/
    int writes[] = '{0, ST_DELAY_MIN, 3, ST_DELAY_MAX, 1024, 'hFFFF, 5, 1};
    int delay;
    int first;
    longint at;
    st_setup(128, ST_DEAD_MIN);
    foreach (writes[w]) begin
      reg_write(ADDR_SELF_TRIG_DELAY, writes[w]);
      delay = (writes[w] < ST_DELAY_MIN) ? ST_DELAY_MIN : (writes[w] > ST_DELAY_MAX) ?
          ST_DELAY_MAX : writes[w];
      reg_expect(ADDR_SELF_TRIG_DELAY, delay, $sformatf("after writing 0x%04h", writes[w]));
      st_matrix(1'b1, delay);
      first = sb.st_candidates.size();
      at = cycle + 6;
      for (int i = 0; i < 6; i++) begin
        st_hits_at(at, st_random_hits(1e-5));
        at += longint'(ST_DEAD_MIN + 1 + test_rng.below(2) * 10);
      end
      st_drain();
      if (sb.st_candidates.size() != first + 6)
        tb_fail($sformatf("SELF_TRIG_DELAY %0d: %0d of 6 pulses fell due", delay,
                          sb.st_candidates.size() - first));
      st_expect_strobes(first, delay, $sformatf("SELF_TRIG_DELAY %0d", delay));
    end

    // A write of 0 with candidates of delay 1023 pending under a pulse train.
    // None of them falls due near the write, so the matrix latency can follow
    // the write at once.
    reg_write(ADDR_SELF_TRIG_DELAY, ST_DELAY_MAX);
    st_matrix(1'b1, ST_DELAY_MAX);
    first = sb.st_candidates.size();
    at = cycle + 10;
    st_pulse_train(at, 200);
    while (cycle < at + 100) @(negedge i_clk);
    reg_write(ADDR_SELF_TRIG_DELAY, 0);
    st_matrix(1'b1, ST_DELAY_MIN);
    st_drain();
    st_expect_train_after_write(first, sb.st_write_cycles[$], at + 200, ST_DEAD_MIN,
                                "SELF_TRIG_DELAY written with candidates pending");
    st_expect_strobes(first, ST_DELAY_MIN, "SELF_TRIG_DELAY written with candidates pending");
    st_finish();
    st_expect_no_refusal("delay range");
  endtask

  // BURSTS WITH THE DELAY AT 1023
  // Nine pulses three cycles apart, a burst of 30, and one candidate every
  // 80 cycles, so that up to 30 candidates wait in the ring at once. The
  // same bursts run at the minimum delay.
  task automatic test_st_burst_delay_max();
    /*verilator no_inline_task*/
    int delays[] = '{ST_DELAY_MAX, ST_DELAY_MIN};
    int lengths[] = '{9, 30};
    int first;
    longint expected[$];
    longint at;
    st_setup(ST_DELAY_MAX, ST_DEAD_MIN);
    foreach (delays[d]) begin
      reg_write(ADDR_SELF_TRIG_DELAY, delays[d]);
      st_matrix(1'b1, delays[d]);
      first = sb.st_candidates.size();
      expected.delete();
      at = cycle + 8;
      foreach (lengths[b]) begin
        for (int i = 0; i < lengths[b]; i++) begin
          while (at - cycle > 100) @(negedge i_clk);
          st_hits_at(at, st_random_hits(1e-5));
          expected.push_back(at);
          at += longint'(ST_DEAD_MIN + 1);
        end
        at += 200;
      end
      for (int i = 0; i < 20; i++) begin
        while (at - cycle > 100) @(negedge i_clk);
        st_hits_at(at, st_random_hits(1e-4));
        expected.push_back(at);
        at += 80;
      end
      st_drain();
      st_expect_candidates(first, expected, $sformatf("bursts at SELF_TRIG_DELAY %0d", delays[d]));
      st_expect_strobes(first, delays[d], $sformatf("bursts at SELF_TRIG_DELAY %0d", delays[d]));
    end
    st_finish();
    st_expect_no_refusal("bursts");
  endtask

  // REFUSALS BEHIND STALLED SERIALIZERS
  // The serializers hold ready low for at least 500 cycles while a pulse
  // comes every five cycles, so 64 triggers are in flight and the later
  // self-triggers are refused. Refusals are taken from the missing strobes
  // and events and counted against TRIG_REFUSED.
  task automatic test_st_stall_refusals();
    /*verilator no_inline_task*/
    int delay = 64 + test_rng.below(100);
    longint stall_from;
    sb.gen.occupancy = 0.0;
    st_setup(delay, 4);
    wait_cycles(50);
    ser_hold = 1;
    stall_from = cycle;
    st_random_run(65, 5, 5, 1e-5);
    st_random_run(65, 5, 5, 1e-4);
    st_wait_due();
    while (cycle - stall_from < 500) @(negedge i_clk);
    $display("serializers held for %0d cycles", cycle - stall_from);
    ser_hold = 0;
    st_finish();
    if (sb.st_refused_count == 0) tb_fail("no self-trigger refused behind the stall");
    if (sb.st_accepted_count < TRIGGERS_IN_FLIGHT)
      tb_fail($sformatf("only %0d self-triggers accepted", sb.st_accepted_count));
    foreach (sb.refusal_accepted[r])
      if (sb.refusal_accepted[r] < TRIGGERS_IN_FLIGHT)
        tb_fail($sformatf("self-trigger refused after only %0d accepted", sb.refusal_accepted[r]));
    $display("%0d of %0d self-triggers refused with 64 in flight", sb.st_refused_count,
             sb.st_candidates.size());
  endtask

  // DELAY RING DEEPER THAN THE TRIGGER TABLE
  // At the delay 1023, pulses 12 cycles apart put about 85 candidates in the
  // ring at once, more than the 64 triggers the table holds, and a train at
  // the dead-time spacing of three cycles puts about 330 there. Every
  // candidate must fall due in its own cycle and strobe in P + D, or be
  // refused with 64 in flight.
  task automatic test_st_ring_depth();
    /*verilator no_inline_task*/
    int spacings[] = '{12, ST_DEAD_MIN + 1};
    int counts[] = '{100, 330};
    int minimum[] = '{80, 300};
    int first;
    int most;
    longint expected[$];
    longint at;
    st_plusargs();
    st_setup(ST_DELAY_MAX, ST_DEAD_MIN);
    foreach (spacings[s]) begin
      first = sb.st_candidates.size();
      expected.delete();
      most = 0;
      at = cycle + 8;
      for (int i = 0; i < counts[s]; i++) begin
        while (at - cycle > 100) begin
          @(negedge i_clk);
          if (sb.st_pending_decision.size() > most) most = sb.st_pending_decision.size();
        end
        st_hits_at(at, st_random_hits(1e-5));
        expected.push_back(at);
        at += longint'(spacings[s]);
      end
      while (cycle < at + longint'(ST_DELAY_MAX)) begin
        @(negedge i_clk);
        if (sb.st_pending_decision.size() > most) most = sb.st_pending_decision.size();
      end
      st_drain();
      st_expect_candidates(first, expected, $sformatf("pulses %0d cycles apart", spacings[s]));
      st_expect_strobes(first, ST_DELAY_MAX, $sformatf("pulses %0d cycles apart", spacings[s]));
      if (most < minimum[s])
        tb_fail($sformatf("at most %0d candidates waited at once, the stimulus needs %0d", most,
                          minimum[s]));
      $display("pulses %0d cycles apart: up to %0d candidates waiting, %0d refused so far",
               spacings[s], most, sb.st_refused_count);
    end
    st_finish();
  endtask

  task automatic run_st_test(input string name, output bit found);
    found = 1'b1;
    case (name)
      "st_single_pulse": test_st_single_pulse();
      "st_random": test_st_random();
      "st_dead_spacing": test_st_dead_spacing();
      "st_group_mask": test_st_group_mask();
      "st_dead_edges": test_st_dead_edges();
      "st_delay_range": test_st_delay_range();
      "st_burst_delay_max": test_st_burst_delay_max();
      "st_stall_refusals": test_st_stall_refusals();
      "st_ring_depth": test_st_ring_depth();
      default: found = 1'b0;
    endcase
  endtask
