  // YOUNGER OF TWO OUTSTANDING PROBES
  // Trigger A has a long read in ccol 1, so group 0 probes trigger B while
  // A's segment is open. A wait misses in the first cycle t + n with n above
  // the COL_TIMEOUT in force, or equal to it with no answer or beat. A's
  // columns are aborted in that cycle, and B's column in the first cycle from
  // it in which group 0 aborts no column for A. The expected cycles are
  // computed from the probe and beat cycles seen on the ports.
  localparam int YOUNGER_TIMEOUT = 20;
  localparam int RELAXED_TIMEOUT = 255;
  localparam int HELD_CYCLES = 400;  // a held answer stays back this long after the trial starts
  localparam int WRITE_IN_FORCE = 9;  // cycles from align_commands to a write's new value

  typedef struct {
    longint cycle;
    int column;
    int itagl;
  } bus_event_t;

  typedef struct {
    longint cycle;
    int column;
    int itagl;
    string what;
  } expected_abort_t;

  typedef struct {
    int index;
    bit truncated;
    int cut_ccol[$];  // ccols that lose regions to an abort
    int kept[$];  // regions each of them keeps, in qrow order
    string what;
  } expected_event_t;

  typedef enum int {
    PAIR_YOUNGER_ONLY,  // only B's ccol 2 answer is held
    PAIR_BOTH_HELD,  // A's ccol 2 answer is held, and B's waits behind it
    PAIR_LOWERED,  // as both held, then COL_TIMEOUT lowered while both wait
    PAIR_LOWERED_BEAT  // as lowered, and A's ccol 1 stops after its first beat
  } pair_kind_e;

  bit probe_watch = 0;
  bus_event_t group0_probes[$];
  bus_event_t group0_answers[$];
  bus_event_t group0_beats[$];
  bus_event_t seen_aborts[$];  // every column

  always @(posedge tb_top.smp) begin
    if (probe_watch && tb_top.rst_n) begin
      bus_event_t entry;
      entry.cycle = cycle;
      if (tb_top.col_probe[0]) begin
        entry.column = -1;
        entry.itagl  = int'(tb_top.col_probe_itag[0]);
        group0_probes.push_back(entry);
      end
      for (int c = 0; c < GROUP_CCOLS; c++) begin
        entry.column = c;
        if (tb_top.col_stat_valid[c]) begin
          entry.itagl = int'(tb_top.col_stat_itag[c]);
          group0_answers.push_back(entry);
        end
        if (tb_top.col_beat_valid[c]) begin
          entry.itagl = int'(tb_top.col_beat_itag[c]);
          group0_beats.push_back(entry);
        end
      end
      for (int c = 0; c < MATRIX_CCOLS; c++)
        if (tb_top.col_abort[c]) begin
          entry.column = c;
          entry.itagl  = int'(tb_top.col_abort_itag[c/GROUP_CCOLS]);
          seen_aborts.push_back(entry);
        end
    end
  end

  // PREDICTION FROM THE RULE
  function automatic int timeout_at(longint at);
    /*verilator no_inline_task*/
    int value = sb.value_held[ADDR_COL_TIMEOUT][0];
    foreach (sb.value_from[ADDR_COL_TIMEOUT][i])
      if (sb.value_from[ADDR_COL_TIMEOUT][i] <= at) value = sb.value_held[ADDR_COL_TIMEOUT][i];
    return value;
  endfunction

  // First cycle in which a wait from start has missed, or -1 when the
  // answer or beat in answer_at is taken
  function automatic longint wait_miss(longint start, longint answer_at);
    /*verilator no_inline_task*/
    int bound;
    int waited;
    for (longint at = start + 1; at <= start + 1024; at++) begin
      waited = int'(at - start);
      bound  = timeout_at(at);
      if (at == answer_at && waited <= bound) return -1;
      if (waited > bound || (waited == bound && at != answer_at)) return at;
    end
    tb_fail($sformatf("no miss predicted within 1024 cycles of cycle %0d", start));
    return -1;
  endfunction

  function automatic longint younger_abort(longint miss, longint older_aborts[$]);
    /*verilator no_inline_task*/
    longint at = miss;
    bit taken = 1;
    while (taken) begin
      taken = 0;
      foreach (older_aborts[i]) if (older_aborts[i] == at) taken = 1;
      if (taken) at++;
    end
    return at;
  endfunction

  function automatic longint probe_of(int itagl);
    /*verilator no_inline_task*/
    foreach (group0_probes[i]) if (group0_probes[i].itagl == itagl) return group0_probes[i].cycle;
    return -1;
  endfunction

  function automatic longint answer_of(int column, int itagl);
    /*verilator no_inline_task*/
    foreach (group0_answers[i])
      if (group0_answers[i].column == column && group0_answers[i].itagl == itagl)
        return group0_answers[i].cycle;
    return -1;
  endfunction

  function automatic longint beat_of(int column, int itagl, int number);
    /*verilator no_inline_task*/
    int count = 0;
    foreach (group0_beats[i])
      if (group0_beats[i].column == column && group0_beats[i].itagl == itagl) begin
        if (count == number) return group0_beats[i].cycle;
        count++;
      end
    return -1;
  endfunction

  function automatic longint last_beat_of(int itagl);
    /*verilator no_inline_task*/
    longint last = -1;
    foreach (group0_beats[i]) if (group0_beats[i].itagl == itagl) last = group0_beats[i].cycle;
    return last;
  endfunction

  function automatic void add_abort(ref expected_abort_t expected[$], input longint at,
                                    input int column, input int itagl, input string what);
    /*verilator no_inline_task*/
    expected_abort_t entry;
    entry.cycle  = at;
    entry.column = column;
    entry.itagl  = itagl;
    entry.what   = what;
    expected.push_back(entry);
  endfunction

  function automatic string abort_list(bus_event_t aborts[$], longint origin);
    /*verilator no_inline_task*/
    string text = "";
    foreach (aborts[i])
      text = {
        text,
        $sformatf(
            " ccol %0d ITAGL %0d in %0d (+ %0d)",
            aborts[i].column + 1,
            aborts[i].itagl,
            aborts[i].cycle,
            aborts[i].cycle - origin
        )
      };
    return (text == "") ? " none" : text;
  endfunction

  // Every abort seen since first_abort is expected, in its cycle, and no other
  task automatic check_aborts(string label, int first_abort, expected_abort_t expected[$],
                              longint origin, ref string summary);
    /*verilator no_inline_task*/
    bus_event_t seen[$];
    bus_event_t wanted[$];
    bus_event_t entry;
    bit matched[$];
    bit found;

    for (int i = first_abort; i < seen_aborts.size(); i++) seen.push_back(seen_aborts[i]);
    foreach (expected[e]) begin
      entry.cycle  = expected[e].cycle;
      entry.column = expected[e].column;
      entry.itagl  = expected[e].itagl;
      wanted.push_back(entry);
    end
    summary = {
      summary,
      $sformatf(
          "\n    aborts expected%s\n    aborts seen%s", abort_list(wanted, origin), abort_list(seen, origin)
      )
    };
    foreach (seen[i]) matched.push_back(0);
    foreach (expected[e]) begin
      found = 0;
      foreach (seen[i])
        if (!found && !matched[i] && seen[i].column == expected[e].column &&
            seen[i].itagl == expected[e].itagl) begin
          matched[i] = 1;
          found = 1;
          if (seen[i].cycle != expected[e].cycle)
            tb_fail($sformatf(
                    "%s: ccol %0d aborted for ITAGL %0d in cycle %0d, expected %0d, as %s:%s",
                    label,
                    expected[e].column + 1,
                    expected[e].itagl,
                    seen[i].cycle,
                    expected[e].cycle,
                    expected[e].what,
                    summary
                    ));
        end
      if (!found)
        tb_fail($sformatf(
                "%s: no abort of ccol %0d for ITAGL %0d, expected in cycle %0d, as %s:%s",
                label,
                expected[e].column + 1,
                expected[e].itagl,
                expected[e].cycle,
                expected[e].what,
                summary
                ));
    end
    foreach (seen[i])
      if (!matched[i])
        tb_fail($sformatf(
                "%s: unexpected abort of ccol %0d for ITAGL %0d in cycle %0d:%s",
                label,
                seen[i].column + 1,
                seen[i].itagl,
                seen[i].cycle,
                summary
                ));
  endtask

  function automatic expected_event_t event_expect(int index, bit truncated, string what);
    /*verilator no_inline_task*/
    expected_event_t entry;
    entry.index = index;
    entry.truncated = truncated;
    entry.what = what;
    return entry;
  endfunction

  // Regions of the cut ccols are a prefix of the given length, every other
  // region arrives
  task automatic check_pair_event(expected_event_t expect_event);
    /*verilator no_inline_task*/
    sby_tb_trigger trig = sb.accepted[expect_event.index];
    int kept_so_far[int];
    int allowed;
    bit present;
    string where;

    where = $sformatf("%s, event %0d", expect_event.what, expect_event.index);
    if (sb.event_truncated[expect_event.index] != expect_event.truncated)
      tb_fail($sformatf(
              "%s: truncated %0d, expected %0d",
              where,
              sb.event_truncated[expect_event.index],
              expect_event.truncated
              ));
    foreach (trig.regions[i]) begin
      allowed = -1;
      foreach (expect_event.cut_ccol[k])
        if (expect_event.cut_ccol[k] == trig.regions[i].ccol) allowed = expect_event.kept[k];
      present = has_region(expect_event.index, trig.regions[i].ccol, trig.regions[i].qrow);
      if (allowed < 0 && !present)
        tb_fail($sformatf(
                "%s: region ccol %0d qrow %0d missing", where, trig.regions[i].ccol,
                trig.regions[i].qrow));
      if (allowed >= 0) begin
        if (!kept_so_far.exists(trig.regions[i].ccol)) kept_so_far[trig.regions[i].ccol] = 0;
        if (present != (kept_so_far[trig.regions[i].ccol] < allowed))
          tb_fail($sformatf(
                  "%s: region ccol %0d qrow %0d present %0d, the ccol keeps its first %0d regions",
                  where,
                  trig.regions[i].ccol,
                  trig.regions[i].qrow,
                  present,
                  allowed
                  ));
        kept_so_far[trig.regions[i].ccol]++;
      end
    end
  endtask

  // ONE PAIR OF TRIGGERS
  // younger_answer is the cycle after the probe of B in which ccol 2 would
  // answer B, 0 for never.
  task automatic younger_pair_trial(pair_kind_e kind, int younger_answer, string label,
                                    ref int timeouts, ref expected_event_t events[$],
                                    ref string summary);
    /*verilator no_inline_task*/
    sby_tb_hit_set hits;
    expected_abort_t expected[$];
    expected_event_t older_event;
    expected_event_t younger_event;
    longint older_aborts[$];
    longint start;
    longint now;
    longint older_probe;
    longint younger_probe;
    longint first_beat;
    longint applied;
    longint miss;
    longint younger_at;
    longint hold_end;
    int older;
    int younger;
    int older_itagl;
    int younger_itagl;
    int first_abort;
    int counted;
    int idle;
    bit lowered;

    lowered = kind inside {PAIR_LOWERED, PAIR_LOWERED_BEAT};
    reg_write(ADDR_COL_TIMEOUT, lowered ? RELAXED_TIMEOUT : YOUNGER_TIMEOUT);
    group0_probes.delete();
    group0_answers.delete();
    group0_beats.delete();
    first_abort = seen_aborts.size();
    probe_watch = 1;

    // A, then B three cycles later
    older = sb.accepted.size();
    younger = older + 1;
    hold_end = cycle + longint'(HELD_CYCLES);
    if (kind != PAIR_YOUNGER_ONLY) begin
      hold_status_use   = older;
      hold_status_ccol  = 2;
      hold_status_until = hold_end;
    end
    if (kind == PAIR_LOWERED_BEAT) begin
      stall_kind   = STALL_BEAT;
      stall_use    = older;
      stall_ccol   = 1;
      stall_cycles = HELD_CYCLES;
    end
    hits = region_set(1, 0, 48);
    merge(hits, region_set(2, 10, 3));
    merge(hits, region_set(30, 100, 2));
    sb.gen.push_directed(hits);
    send_trigger('h40 + older);
    hits = region_set(2, 60, 3);
    merge(hits, region_set(4, 30, 3));
    merge(hits, region_set(31, 7, 2));
    if (kind == PAIR_YOUNGER_ONLY) begin
      stall_kind   = STALL_STATUS;
      stall_use    = younger;
      stall_ccol   = 2;
      stall_cycles = (younger_answer > 0) ? younger_answer - 2 : HELD_CYCLES;
    end
    sb.gen.push_directed(hits);
    send_trigger('h40 + younger);
    wait_cmds();
    wait_cycles(2);  // strobe of B
    if (sb.accepted.size() != younger + 1)
      tb_fail($sformatf("%s: the two triggers were not both accepted", label));
    older_itagl   = sb.accepted[older].itagl;
    younger_itagl = sb.accepted[younger].itagl;

    start = cycle;
    while (probe_of(younger_itagl) < 0) begin
      @(negedge i_clk);
      if (cycle - start > 200) tb_fail($sformatf("%s: group 0 never probed B", label));
    end
    older_probe   = probe_of(older_itagl);
    younger_probe = probe_of(younger_itagl);
    if (older_probe < 0 || older_probe >= younger_probe)
      tb_fail($sformatf(
              "%s: group 0 probed A in cycle %0d and B in %0d", label, older_probe, younger_probe));

    // COL_TIMEOUT lowered while both wait, for the stalled ccol 1 in the
    // cycle before its wait reaches the new value
    if (lowered) begin
      if (kind == PAIR_LOWERED_BEAT) begin
        while (beat_of(0, older_itagl, 0) < 0) begin
          @(negedge i_clk);
          if (cycle - start > 200)
            tb_fail($sformatf("%s: ccol 1 never sent its first beat for A", label));
        end
        first_beat = beat_of(0, older_itagl, 0);
        align_commands(now);
        idle = int'(first_beat - now) + YOUNGER_TIMEOUT - 1 - WRITE_IN_FORCE;
        if (idle < 0)
          tb_fail($sformatf("%s: the write cannot land one cycle before ccol 1 misses", label));
      end else begin
        align_commands(now);
        idle = int'(younger_probe - now) + YOUNGER_TIMEOUT + 4 - WRITE_IN_FORCE;
        if (idle < 0) idle = 0;
      end
      cmd_idle(idle);
      cmd_write(ADDR_COL_TIMEOUT, YOUNGER_TIMEOUT);
      wait_cmds();
      applied = sb.value_from[ADDR_COL_TIMEOUT][$];
    end

    wait_cycles(HELD_CYCLES / 2);
    drain();
    while (cycle < hold_end) @(negedge i_clk);
    probe_watch = 0;
    hold_status_use = -1;
    stall_kind = STALL_NONE;

    // The stimulus reached two probes outstanding
    if (kind == PAIR_YOUNGER_ONLY) begin
      if (answer_of(1, older_itagl) < 0)
        tb_fail($sformatf("%s: the hold of B's answer on ccol 2 also held A's", label));
      if (last_beat_of(older_itagl) <= younger_probe + longint'(YOUNGER_TIMEOUT))
        tb_fail($sformatf(
                "%s: A's last beat in cycle %0d, before B's wait reached COL_TIMEOUT",
                label,
                last_beat_of(
                    older_itagl
                )
                ));
    end

    // Older probe: aborted in its own first miss
    older_event = event_expect(older, 0, {label, ", A"});
    younger_event = event_expect(younger, 0, {label, ", B"});
    if (kind != PAIR_YOUNGER_ONLY) begin
      miss = wait_miss(older_probe, hold_end);
      if (miss < 0) tb_fail($sformatf("%s: the held answer of ccol 2 for A is in time", label));
      add_abort(expected, miss, 1, older_itagl, "the first cycle ccol 2 misses its answer for A");
      older_aborts.push_back(miss);
      older_event.truncated = 1;
      older_event.cut_ccol.push_back(2);
      older_event.kept.push_back(0);
    end
    if (kind == PAIR_LOWERED_BEAT) begin
      miss = wait_miss(first_beat, first_beat + longint'(HELD_CYCLES) + 1);
      if (miss < 0) tb_fail($sformatf("%s: the stalled beat of ccol 1 for A is in time", label));
      add_abort(expected, miss, 0, older_itagl, "the first cycle ccol 1 misses its next beat for A");
      older_aborts.push_back(miss);
      older_event.cut_ccol.push_back(1);
      older_event.kept.push_back(1);
    end
    if (older_aborts.size() > 0 && older_aborts[0] <= younger_probe)
      tb_fail($sformatf(
              "%s: A's abort predicted in cycle %0d, not after the probe of B in %0d",
              label,
              older_aborts[0],
              younger_probe
              ));

    // Younger probe: its first miss in a cycle without an abort for A
    miss = (kind == PAIR_YOUNGER_ONLY && younger_answer > 0) ?
        wait_miss(younger_probe, younger_probe + longint'(younger_answer)) : wait_miss(younger_probe, -1);
    younger_at = -1;
    if (miss >= 0) begin
      younger_at = younger_abort(miss, older_aborts);
      add_abort(expected, younger_at, 1, younger_itagl, $sformatf(
                "ccol 2 misses its answer for B in cycle %0d and the first cycle from it without an abort for A is %0d",
                miss,
                younger_at
                ));
      younger_event.truncated = 1;
      younger_event.cut_ccol.push_back(2);
      younger_event.kept.push_back(0);
    end else if (answer_of(1, younger_itagl) != younger_probe + longint'(younger_answer)) begin
      tb_fail($sformatf(
              "%s: ccol 2 answered B in cycle %0d, the trial needs probe + %0d = %0d",
              label,
              answer_of(
                  1, younger_itagl
              ),
              younger_answer,
              younger_probe + longint'(younger_answer)
              ));
    end

    summary = {
      summary,
      $sformatf(
          "\n  %s: probes of A and B in %0d and %0d, COL_TIMEOUT %0d%s",
          label,
          older_probe,
          younger_probe,
          lowered ? RELAXED_TIMEOUT : YOUNGER_TIMEOUT,
          lowered ? $sformatf(" then %0d from %0d", YOUNGER_TIMEOUT, applied) : ""
      )
    };
    if (kind == PAIR_LOWERED_BEAT)
      summary = {summary, $sformatf(", first beat of ccol 1 for A in %0d", first_beat)};
    if (miss >= 0)
      summary = {
        summary,
        $sformatf(
            ", B misses in %0d (probe + %0d) and is aborted %0d cycles later", miss, miss - younger_probe,
            younger_at - miss)
      };
    else
      summary = {
        summary,
        $sformatf(
            ", ccol 2 answers B in %0d (probe + %0d)",
            answer_of(
                1, younger_itagl
            ),
            younger_answer
        )
      };
    check_aborts(label, first_abort, expected, younger_probe, summary);

    counter_delta(ADDR_COL_TIMEOUTS, timeouts, counted);
    if (counted != expected.size())
      tb_fail($sformatf("%s: COL_TIMEOUTS +%0d, expected +%0d", label, counted, expected.size()));
    events.push_back(older_event);
    events.push_back(younger_event);
  endtask

  task automatic test_probe_younger_abort();
    /*verilator no_inline_task*/
    expected_event_t events[$];
    int timeouts = 0;
    string summary = "";

    younger_pair_trial(PAIR_YOUNGER_ONLY, 0, "ccol 2 holds B's answer", timeouts, events, summary);
    younger_pair_trial(PAIR_BOTH_HELD, 0, "ccol 2 holds A's answer", timeouts, events, summary);
    younger_pair_trial(PAIR_LOWERED, 0, "ccol 2 holds A's answer, COL_TIMEOUT lowered", timeouts,
                       events, summary);
    younger_pair_trial(PAIR_LOWERED_BEAT, 0,
                       "ccol 2 holds A's answer, ccol 1 stalls, COL_TIMEOUT lowered", timeouts,
                       events, summary);
    younger_pair_trial(PAIR_YOUNGER_ONLY, YOUNGER_TIMEOUT, "ccol 2 answers B at the bound",
                       timeouts, events, summary);
    younger_pair_trial(PAIR_YOUNGER_ONLY, YOUNGER_TIMEOUT + 1, "ccol 2 answers B one cycle late",
                       timeouts, events, summary);
    $display("younger of two probes:%s", summary);
    reg_write(ADDR_COL_TIMEOUT, 32);

    sb.gen.occupancy = 1e-4;
    send_triggers(4, 3, 20);
    finish_checks(0);
    reg_expect(ADDR_COL_ERRORS, 0, "COL_ERRORS");
    reg_expect(ADDR_EOC_OVERFLOW, 0, "EOC_OVERFLOW");
    foreach (events[i]) check_pair_event(events[i]);
    for (int e = events[$].index + 1; e < sb.accepted.size(); e++)
      if (sb.event_truncated[e]) tb_fail($sformatf("event %0d after the trials truncated", e));
  endtask

  task automatic run_probe_test(string name, output bit found);
    /*verilator no_inline_task*/
    found = 1;
    case (name)
      "probe_younger_abort": test_probe_younger_abort();
      default: found = 0;
    endcase
  endtask
