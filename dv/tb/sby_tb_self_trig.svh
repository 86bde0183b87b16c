  // SELF-TRIGGERED MODE HELPERS

  // LANES and FORMAT from +LANES=<code>, +TREE=<0|1>, +TOT=<0|1> and
  // +CHIPID=<0..3>, which enables the chip ID
  task automatic st_plusargs();
    /*verilator no_inline_task*/
    int value;
    int lanes = 0;
    int format = 'h02;
    if ($value$plusargs("LANES=%d", value)) lanes = value;
    if ($value$plusargs("TREE=%d", value) && value != 0) format |= 'h01;
    if ($value$plusargs("TOT=%d", value) && value == 0) format &= ~'h02;
    if ($value$plusargs("CHIPID=%d", value)) format |= 'h04 | ((value & 3) << 3);
    reg_write(ADDR_LANES, lanes);
    reg_write(ADDR_FORMAT, format | (sb.shadow[ADDR_FORMAT] & FORMAT_TIMESTAMP));
  endtask

  task automatic st_matrix(bit on, int latency);
    /*verilator no_inline_task*/
    tb_top.u_matrix.st_on = on;
    tb_top.u_matrix.st_latency = latency;
  endtask

  task automatic st_enable(bit on, int groups = 'hFF);
    /*verilator no_inline_task*/
    reg_write(ADDR_SELF_TRIG, ((groups & 'hFF) << SELF_TRIG_GROUPS_LSB) | int'(on));
  endtask

  // The matrix latency follows the stored delay, so every strobe marks the
  // cycle of its pulse
  task automatic st_setup(int delay = 128, int dead = 16, int groups = 'hFF,
                          bit timestamp = 1);
    /*verilator no_inline_task*/
    reg_write(ADDR_FORMAT, (sb.shadow[ADDR_FORMAT] & 'h1F) | (timestamp ? FORMAT_TIMESTAMP : 0));
    reg_write(ADDR_SELF_TRIG_DELAY, delay);
    reg_write(ADDR_SELF_TRIG_DEAD, dead);
    st_matrix(1'b1, sb.shadow[ADDR_SELF_TRIG_DELAY]);
    st_enable(1'b1, groups);
    $display("self-triggered mode: SELF_TRIG_DELAY %0d, SELF_TRIG_DEAD %0d, GROUPS 0x%02h, %s",
             sb.shadow[ADDR_SELF_TRIG_DELAY], sb.shadow[ADDR_SELF_TRIG_DEAD], groups & 'hFF,
             fmt_str({sb.shadow[ADDR_FORMAT][5], 2'(sb.shadow[ADDR_LANES]),
                      sb.shadow[ADDR_FORMAT][4:0]}));
  endtask

  // HITS AND PULSES
  task automatic st_hits_at(longint at, sby_tb_hit_set hits);
    /*verilator no_inline_task*/
    if (at <= cycle)
      tb_fail($sformatf("hits for cycle %0d scheduled in cycle %0d", at, cycle));
    if (!tb_top.u_matrix.st_hits.exists(at)) tb_top.u_matrix.st_hits[at] = new();
    merge(tb_top.u_matrix.st_hits[at], hits);
  endtask

  task automatic st_pulse_at(longint at, int ccol);
    /*verilator no_inline_task*/
    sby_tb_hit_set hits = new();
    hits.add_hit(ccol, test_rng.below(MATRIX_QROWS), test_rng.below(16), test_rng.below(16));
    st_hits_at(at, hits);
  endtask

  // One cycle's clusters, at least one
  function automatic sby_tb_hit_set st_random_hits(real occupancy);
    /*verilator no_inline_task*/
    sby_tb_hit_set hits = sb.gen.random_hits(occupancy);
    real mean_size = 0.0;
    foreach (sb.gen.cluster_sizes[i]) mean_size += real'(sb.gen.cluster_sizes[i]);
    mean_size = mean_size / real'(sb.gen.cluster_sizes.size());
    while (hits.num_hits() == 0)
      hits = sb.gen.random_hits(mean_size / real'(MATRIX_ROWS * MATRIX_COLS));
    return hits;
  endfunction

  // Exponential gap with the given mean, never below the minimum
  function automatic int st_random_gap(real mean, int minimum);
    /*verilator no_inline_task*/
    int gap = int'(-$ln(1.0 - test_rng.uniform()) * mean);
    return (gap < minimum) ? minimum : gap;
  endfunction

  // Random clusters from the matrix model itself, in a cycle with the given
  // chance; a rate of 0 stops them
  task automatic st_rate(real rate, real occupancy);
    /*verilator no_inline_task*/
    if (tb_top.u_matrix.st_hit_rate == 0.0 && rate > 0.0)
      tb_top.u_matrix.st_rng.reseed(longint'(seed) * 389 + longint'(cycle));
    tb_top.u_matrix.st_occupancy = occupancy;
    tb_top.u_matrix.st_hit_rate = rate;
  endtask

  function automatic longint st_last_hit_cycle();
    /*verilator no_inline_task*/
    longint last = -1;
    if (tb_top.u_matrix.st_hits.num() > 0) void'(tb_top.u_matrix.st_hits.last(last));
    return last;
  endfunction

  // Hit cycles at random gaps, scheduled at most 100 cycles ahead
  task automatic st_random_run(int count, int min_gap, int max_gap, real occupancy);
    /*verilator no_inline_task*/
    longint at = cycle + 4;
    for (int i = 0; i < count; i++) begin
      while (at - cycle > 100) @(negedge i_clk);
      st_hits_at(at, st_random_hits(occupancy));
      at += longint'(min_gap + test_rng.below(max_gap - min_gap + 1));
    end
    while (cycle <= st_last_hit_cycle()) @(negedge i_clk);
  endtask

  // WAITS
  task automatic st_wait_due();
    /*verilator no_inline_task*/
    longint start = cycle;
    while (cycle <= st_last_hit_cycle() + 2 || sb.st_pending_decision.size() > 0 ||
           sb.st_next < sb.st_candidates.size()) begin
      @(negedge i_clk);
      if (cycle - start > 100_000) tb_fail("self-triggers still pending after 100,000 cycles");
    end
  endtask

  task automatic st_drain();
    /*verilator no_inline_task*/
    st_wait_due();
    drain();
  endtask

  // COUNTS AND THE PULSE-TO-LANE FIGURE
  function automatic int st_refused();
    /*verilator no_inline_task*/
    int refused = sb.st_refused_count;
    foreach (sb.trigger_outcome[i]) if (sb.trigger_outcome[i] == 0) refused++;
    return refused;
  endfunction

  task automatic st_check_refused();
    /*verilator no_inline_task*/
    reg_expect(ADDR_TRIG_REFUSED, st_refused(), $sformatf(
               "TRIG_REFUSED (%0d self-triggers, %0d commands refused)",
               sb.st_refused_count,
               st_refused() - sb.st_refused_count
               ));
    reg_expect(ADDR_TRIG_ACCEPTED, sb.accepted.size(), "TRIG_ACCEPTED");
  endtask

  task automatic st_report_latency();
    /*verilator no_inline_task*/
    if (sb.pulse_to_lane_max < 0) tb_fail("no event to measure the pulse-to-lane time on");
    $display("longest pulse-to-lane time: %0d cycles, bound %0d, at %s", sb.pulse_to_lane_max,
             TS_EXTEND_BOUND, sb.pulse_to_lane_where);
    if (sb.pulse_to_lane_max >= longint'(TS_EXTEND_BOUND))
      tb_fail($sformatf("an event left %0d cycles after its pulse, the block keeps it below %0d",
                        sb.pulse_to_lane_max, TS_EXTEND_BOUND));
  endtask

  // Streams that carried timestamps, so that their check ran
  function automatic int st_timestamp_streams();
    /*verilator no_inline_task*/
    int count = 0;
    for (int s = 0; s < sby_dec_num_streams(); s++) count += sby_dec_stream_ts_en(s);
    return count;
  endfunction

  task automatic st_finish();
    /*verilator no_inline_task*/
    st_drain();
    st_check_refused();
    finish_checks();
    if ((sb.shadow[ADDR_FORMAT] & FORMAT_TIMESTAMP) != 0 && st_timestamp_streams() == 0)
      tb_fail("FORMAT.TIMESTAMP is set and no stream carried timestamps");
    $display("self-triggers: %0d due, %0d accepted, %0d refused, %0d pulse cycles, %0d events found by tag and timestamp",
             sb.st_candidates.size(), sb.st_accepted_count, sb.st_refused_count,
             tb_top.u_matrix.st_pulse_cycles, sb.st_found_count);
    if ((sb.shadow[ADDR_FORMAT] & FORMAT_TIMESTAMP) != 0 && sb.st_accepted_count > 0 &&
        sb.st_found_count == 0)
      tb_fail("no self-triggered event was found again by its tag and timestamp");
    if (sb.st_output_refusals >= 0)
      $display("refusals taken from the output: %0d self-triggers with no event",
               sb.st_output_refusals);
    else if (sb.st_candidates.size() > 0)
      $display("refusals not taken from the output: an event carries no timestamp");
    st_report_latency();
  endtask
