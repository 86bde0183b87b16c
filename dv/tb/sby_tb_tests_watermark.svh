  // EOC_WATERMARK 384 AND ABOVE WITH YOUNGER TRIGGERS IN FLIGHT
  localparam int STALL_BOUND = 2000;  // cycles without a data block while events are in flight
  localparam int POLL_SPACING_HIGH = 40;
  localparam int FIRST_WATERMARK = 325;

  // Column reads seen at the ports
  bit watch_reads = 0;
  int read_log_column[$];
  int read_log_itagl[$];
  longint read_log_cycle[$];

  always @(posedge tb_top.smp) begin
    if (watch_reads && tb_top.rst_n)
      for (int c = 0; c < MATRIX_CCOLS; c++)
      if (tb_top.col_read[c]) begin
        read_log_column.push_back(c);
        read_log_itagl.push_back(int'(tb_top.col_read_itag[c/GROUP_CCOLS]));
        read_log_cycle.push_back(cycle);
      end
  end

  function automatic longint read_of(int ccol, int index);
    /*verilator no_inline_task*/
    foreach (read_log_cycle[i])
    if (read_log_column[i] == ccol - 1 && read_log_itagl[i] == sb.accepted[index].itagl &&
        read_log_cycle[i] >= sb.accepted[index].accept_cycle)
      return read_log_cycle[i];
    return -1;
  endfunction

  function automatic string read_summary(int index, int ccols[$]);
    /*verilator no_inline_task*/
    string  text = "";
    longint at;
    foreach (ccols[i]) begin
      at   = read_of(ccols[i], index);
      text = {text, $sformatf(" %0d:%s", ccols[i], (at < 0) ? "none" : $sformatf("%0d", at))};
    end
    return text;
  endfunction

  function automatic string second_event(int regions);
    /*verilator no_inline_task*/
    if (regions == 1) return "1 region in the second event";
    return $sformatf("%0d regions in the second event", regions);
  endfunction

  // Events in flight must keep leaving. IN_FLIGHT is polled, and a poll
  // that finds events in flight with no data block for STALL_BOUND cycles
  // ends the test.
  task automatic drain_bounded(string what);
    /*verilator no_inline_task*/
    int in_flight;
    int blocks_seen = sb.blocks.size();
    longint progress = cycle;
    do begin
      wait_cycles(POLL_SPACING_HIGH);
      reg_read(ADDR_IN_FLIGHT, in_flight);
      if (sb.blocks.size() != blocks_seen) begin
        blocks_seen = sb.blocks.size();
        progress = cycle;
      end
      if (in_flight != 0 && cycle - progress > STALL_BOUND)
        tb_fail($sformatf(
                "%s: events stopped, IN_FLIGHT reads %0d in cycle %0d with no data block since cycle %0d (%0d data blocks, %0d of %0d triggers decoded)",
                what,
                in_flight,
                cycle,
                progress,
                sb.blocks.size(),
                sby_dec_num_events(),
                sb.accepted.size()
                ));
    end while (in_flight != 0);
  endtask

  // FOUR TRIGGERS ACROSS GROUPS 0, 2, 3 AND 6
  // A has 46 regions in ccol 18, B one to three in ccol 38, C two in ccol 39
  // and one in each of ccol 15 and 16, and D one in each of ccol 1 to 4 and
  // in ccol 20. The triggers go back to back, one every three cycles.
  task automatic four_triggers(int tag, int b_regions, output int first);
    /*verilator no_inline_task*/
    sby_tb_hit_set hits;
    first = sb.accepted.size();
    sb.gen.push_directed(region_set(18, 10 + test_rng.below(100), 46));
    sb.gen.push_directed(region_set(38, test_rng.below(150), b_regions, 1 + test_rng.below(2)));
    hits = region_set(39, test_rng.below(190), 2);
    merge(hits, region_set(15, test_rng.below(192), 1));
    merge(hits, region_set(16, test_rng.below(192), 1));
    sb.gen.push_directed(hits);
    hits = new();
    for (int ccol = 1; ccol <= 4; ccol++) merge(hits, region_set(ccol, test_rng.below(192), 1));
    merge(hits, region_set(20, test_rng.below(192), 1));
    sb.gen.push_directed(hits);
    for (int t = 0; t < 4; t++) send_trigger(tag + t);
  endtask

  function automatic void clear_read_log();
    /*verilator no_inline_task*/
    read_log_column.delete();
    read_log_itagl.delete();
    read_log_cycle.delete();
  endfunction

  // RAISED WHILE GROUP 0 READS THE FOURTH TRIGGER
  // The write follows D's trigger command after idles symbols, so it is
  // applied 7 + idles cycles after D's strobe. At least one trial must apply
  // it between D's reads of ccol 1 and ccol 4. Above 384 only the oldest
  // trigger may start a read, so a read of D in group 0 that goes with the
  // raised value in force must come after C's reads in group 2.
  task automatic raised_trial(int watermark, int idles, int b_regions, int tag, ref string summary,
                              ref int between);
    /*verilator no_inline_task*/
    int first;
    int group_reads[$];
    longint applied;
    longint c_read;
    longint at;
    string what;

    reg_write(ADDR_EOC_WATERMARK, FIRST_WATERMARK);
    wait_quiet(50);
    clear_read_log();
    watch_reads = 1;
    four_triggers(tag, b_regions, first);
    cmd_idle(idles);
    cmd_write(ADDR_EOC_WATERMARK, watermark);
    wait_cmds();
    if (sb.accepted.size() != first + 4) tb_fail("the four triggers were not all accepted");
    applied = sb.value_from[ADDR_EOC_WATERMARK][$];
    what = $sformatf(
        "EOC_WATERMARK %0d from cycle %0d, %0d cycles after the fourth strobe, %s",
        watermark,
        applied,
        applied - sb.accepted[first+3].accept_cycle,
        second_event(b_regions)
    );
    drain_bounded(what);
    watch_reads = 0;

    // Reads of D in group 0 around the write
    for (int ccol = 1; ccol <= 4; ccol++) begin
      at = read_of(ccol, first + 3);
      if (at < 0) tb_fail($sformatf("%s: ccol %0d never read for the fourth event", what, ccol));
      group_reads.push_back(int'(at < applied));
    end
    if (group_reads[0] == 1 && group_reads[3] == 0) between++;
    c_read = read_of(15, first + 2);
    if (read_of(16, first + 2) > c_read) c_read = read_of(16, first + 2);
    if (watermark > EOC_SHOWN_FREE)
      for (int ccol = 1; ccol <= 4; ccol++) begin
        at = read_of(ccol, first + 3);
        if (at >= applied && at < c_read)
          tb_fail($sformatf(
                  "%s: ccol %0d read for the fourth event in cycle %0d, before the third event's last read in group 2, in cycle %0d",
                  what,
                  ccol,
                  at,
                  c_read
                  ));
      end
    summary = {summary, "\n  ", what, ": D read", read_summary(first + 3, '{1, 2, 3, 4, 20})};
    summary = {summary, ", C read", read_summary(first + 2, '{15, 16, 39})};
  endtask

  task automatic test_watermark_raised_mid();
    /*verilator no_inline_task*/
    int values[] = '{509, 384, 385, 448, 512};
    int between = 0;
    string summary = "";
    foreach (values[v])
      for (int idles = 0; idles < 6; idles++)
        raised_trial(values[v], idles, 1 + (v + idles) % 3, 'h20 + 4 * idles, summary, between);
    $display("EOC_WATERMARK raised from %0d behind four triggers, reads by ccol and cycle:%s",
             FIRST_WATERMARK, summary);
    if (between == 0)
      tb_fail(
          "no trial applied the write after the fourth event's read of ccol 1 and before its read of ccol 4");
    reg_write(ADDR_EOC_WATERMARK, 192);
    finish_checks();
    foreach (sb.event_truncated[e])
      if (sb.event_truncated[e]) tb_fail($sformatf("event %0d truncated", e));
  endtask

  // 384 AND ABOVE ON AN IDLE CHIP
  // The same four triggers with the value written before them, and each
  // count of B's regions.
  task automatic test_watermark_384_idle();
    /*verilator no_inline_task*/
    int values[] = '{384, 384, 384, 450, 512};
    int first;
    string what;
    foreach (values[v]) begin
      reg_write(ADDR_EOC_WATERMARK, values[v]);
      wait_quiet(50);
      clear_read_log();
      watch_reads = 1;
      four_triggers('h40 + 4 * v, 1 + v % 3, first);
      wait_cmds();
      if (sb.accepted.size() != first + 4) tb_fail("the four triggers were not all accepted");
      what = $sformatf("EOC_WATERMARK %0d written on the idle chip, %s", values[v],
                       second_event(1 + v % 3));
      drain_bounded(what);
      watch_reads = 0;
      $display("%s: D read%s, C read%s", what, read_summary(first + 3, '{1, 2, 3, 4, 20}),
               read_summary(first + 2, '{15, 16, 39}));
    end
    reg_write(ADDR_EOC_WATERMARK, 192);
    finish_checks();
    foreach (sb.event_truncated[e])
      if (sb.event_truncated[e]) tb_fail($sformatf("event %0d truncated", e));
  endtask

  // RANDOM CLUSTERS WITH A HIGH WATERMARK
  // Each round starts from 200 to 383, or from 384 in every fourth round, so
  // that younger triggers start their reads. A value from 384 to 512 is then
  // written before a random trigger of the round or after the last.
  localparam int HIGH_ROUNDS = 24;

  task automatic test_watermark_high_random();
    /*verilator no_inline_task*/
    int triggers;
    int raise_after;
    int watermark;
    int start_value;
    real occupancies[] = '{1e-4, 3e-4, 1e-3};
    string what;

    for (int round = 0; round < HIGH_ROUNDS; round++) begin
      sb.gen.occupancy = occupancies[test_rng.below(3)];
      reg_write(ADDR_FORMAT, 'h02 | test_rng.below(2));
      reg_write(ADDR_EVENTS_PER_STREAM, 1 + test_rng.below(16));
      start_value = (round % 4 == 3) ? 384 : 200 + test_rng.below(184);
      watermark = 384 + test_rng.below(129);
      triggers = 4 + test_rng.below(9);
      raise_after = test_rng.below(triggers + 1);
      reg_write(ADDR_EOC_WATERMARK, start_value);
      for (int t = 0; t < triggers; t++) begin
        if (t == raise_after) cmd_write(ADDR_EOC_WATERMARK, watermark);
        send_trigger(test_rng.below(256));
        cmd_idle(test_rng.below(3) == 0 ? 0 : test_rng.below(12));
      end
      if (raise_after == triggers) cmd_write(ADDR_EOC_WATERMARK, watermark);
      wait_cmds();
      what = $sformatf(
          "round %0d: occupancy %.0e, EOC_WATERMARK %0d, then %0d after %0d of %0d triggers",
          round,
          sb.gen.occupancy,
          start_value,
          watermark,
          raise_after,
          triggers
      );
      drain_bounded(what);
    end
    reg_write(ADDR_EOC_WATERMARK, 192);
    finish_checks();
    $display("EOC_WATERMARK 384 to 512 with random clusters: %0d rounds, %0d hits checked",
             HIGH_ROUNDS, sb.hits_checked);
  endtask

  task automatic run_watermark_test(string name, output bit found);
    /*verilator no_inline_task*/
    found = 1;
    case (name)
      "watermark_raised_mid": test_watermark_raised_mid();
      "watermark_384_idle": test_watermark_384_idle();
      "watermark_high_random": test_watermark_high_random();
      default: found = 0;
    endcase
  endtask
