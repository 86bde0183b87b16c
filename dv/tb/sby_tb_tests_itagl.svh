  // WRONG AND LATE ITAGLS AROUND RESET AND CLEAR
  localparam int WRONG_ITAGL_CCOL = 9;
  localparam int LATE_CCOL = 15;  // group 2
  localparam int DRAIN_TRIGGERS = 20;  // triggers with hits behind the empty ones
  localparam int DRAIN_REGIONS = 80;  // long enough for every group to drain at once

  typedef struct {
    longint cycle;
    int column;
    int itagl;
  } port_beat_t;

  bit beat_watch = 0;
  port_beat_t watched_beats[$];
  longint watched_reset = -1;  // last cycle with i_rst_n low
  longint watched_clear = -1;  // last cycle with o_mat_clear high outside reset

  always @(posedge tb_top.smp) begin
    if (beat_watch) begin
      if (!tb_top.rst_n) watched_reset = cycle;
      else if (tb_top.mat_clear) watched_clear = cycle;
      else
        for (int c = 0; c < MATRIX_CCOLS; c++)
          if (tb_top.col_beat_valid[c]) begin
            port_beat_t entry;
            entry.cycle  = cycle;
            entry.column = c;
            entry.itagl  = int'(tb_top.col_beat_itag[c]);
            watched_beats.push_back(entry);
          end
    end
  end

  function automatic string beat_list(port_beat_t beats[$]);
    /*verilator no_inline_task*/
    string text = "";
    foreach (beats[i])
      text = {
        text, $sformatf(" ccol %0d ITAGL %0d in %0d", beats[i].column + 1, beats[i].itagl, beats[i].cycle)
      };
    return (text == "") ? " none" : text;
  endfunction

  // Beats seen in the two cycles after the given one, and a failure for any
  // beat later than that up to now
  function automatic void beats_after(longint origin, string what, ref port_beat_t beats[$]);
    /*verilator no_inline_task*/
    beats.delete();
    foreach (watched_beats[i]) begin
      if (watched_beats[i].cycle <= origin) continue;
      if (watched_beats[i].cycle > origin + 2)
        tb_fail($sformatf(
                "beat on ccol %0d in cycle %0d, %0d cycles after the %s, when every read was dropped",
                watched_beats[i].column + 1,
                watched_beats[i].cycle,
                watched_beats[i].cycle - origin,
                what
                ));
      beats.push_back(watched_beats[i]);
    end
  endfunction

  // Column of trigger k in group k % 8, one per group for the first eight
  function automatic int drain_ccol(int k);
    /*verilator no_inline_task*/
    int group = k % COLUMN_GROUPS;
    int offset = (k < COLUMN_GROUPS) ? group : group + 1;
    return group * GROUP_CCOLS + 1 + offset % GROUP_CCOLS;
  endfunction

  // Empty triggers that all leave, then DRAIN_TRIGGERS triggers with one
  // column each, and a wait for a cycle in which all eight groups send beats,
  // plus up to 29 cycles by the seed
  task automatic drain_in_every_group(int empty);
    /*verilator no_inline_task*/
    longint start;
    bit every;

    sb.gen.push_empty(empty);
    for (int i = 0; i < empty; i++) send_trigger(i);
    wait_cmds();
    drain();

    for (int k = 0; k < DRAIN_TRIGGERS; k++) begin
      sb.gen.push_directed(region_set(drain_ccol(k), 0, (k < COLUMN_GROUPS) ? DRAIN_REGIONS : 6, 2));
      send_trigger('h80 + k);
    end
    wait_cmds();
    wait_cycles(2);
    if (sb.accepted.size() != empty + DRAIN_TRIGGERS)
      tb_fail($sformatf("%0d of %0d triggers accepted", sb.accepted.size(), empty + DRAIN_TRIGGERS));

    start = cycle;
    every = 0;
    while (!every) begin
      @(negedge i_clk);
      every = 1;
      for (int k = 0; k < COLUMN_GROUPS; k++) if (beat_cycle[drain_ccol(k)-1] < cycle - 1) every = 0;
      if (cycle - start > 300) tb_fail("the eight groups never sent beats in the same cycle");
    end
    wait_cycles(test_rng.below(30));
  endtask

  function automatic void place_beat(longint at, int ccol, int itagl, int qrow);
    /*verilator no_inline_task*/
    sby_tb_extra_beat_t beat;
    beat.at = at;
    beat.ccol = ccol;
    beat.itagl = itagl;
    beat.qrow = qrow;
    beat.hitmap = 1 + test_rng.below('hFFFF);
    beat.last = 1'b1;
    extra_beats.push_back(beat);
  endfunction

  // Two late beats on an idle group, dropped without a count
  task automatic late_beats_on_idle(int first_itagl, int second_itagl, string what);
    /*verilator no_inline_task*/
    int count;
    int seen = 0;
    watched_beats.delete();
    beat_watch = 1;
    place_beat(cycle + 5, LATE_CCOL, first_itagl, 100);
    place_beat(cycle + 25, LATE_CCOL, second_itagl, 101);
    wait_cycles(60);
    beat_watch = 0;
    foreach (watched_beats[i])
      if (watched_beats[i].column == LATE_CCOL - 1 &&
          watched_beats[i].itagl inside {first_itagl, second_itagl})
        seen++;
    if (seen != 2 || watched_beats.size() != 2)
      tb_fail($sformatf("the two late beats did not go out alone:%s", beat_list(watched_beats)));
    reg_read(ADDR_COL_ERRORS, count);
    if (count != 0)
      tb_fail($sformatf(
              "COL_ERRORS reads %0d after late beats on ccol %0d for ITAGLs %0d and %0d, %s",
              count,
              LATE_CCOL,
              first_itagl,
              second_itagl,
              what
              ));
  endtask

  // A late beat in a gap of the read of a new trigger, which must stay whole
  task automatic late_beat_in_gap(int itagl, string what, output int index);
    /*verilator no_inline_task*/
    int count;
    index = sb.accepted.size();
    col_gap_percent = 100;
    gap_beat_use = index;
    gap_beat_ccol = LATE_CCOL;
    gap_beat_after = 1;
    gap_beat_itagl = itagl;
    gap_beat_sent = -1;
    sb.gen.push_directed(region_set(LATE_CCOL, 20, 4, 3));
    send_trigger('hC0 + index);
    drain();
    col_gap_percent = 0;
    gap_beat_use = -1;
    if (gap_beat_sent < 0) tb_fail($sformatf("no gap after the first beat of ccol %0d", LATE_CCOL));
    reg_read(ADDR_COL_ERRORS, count);
    if (count != 0)
      tb_fail($sformatf(
              "COL_ERRORS reads %0d after a late beat for ITAGL %0d in a gap of the read for ITAGL %0d, %s",
              count,
              itagl,
              sb.accepted[index].itagl,
              what
              ));
  endtask

  task automatic expect_whole(int index, string what);
    /*verilator no_inline_task*/
    if (sb.event_truncated[index] || sb.event_regions[index] != sb.accepted[index].regions.size())
      tb_fail($sformatf(
              "event %0d (ITAGL %0d, %s) truncated %0d with %0d of %0d regions",
              index,
              sb.accepted[index].itagl,
              what,
              sb.event_truncated[index],
              sb.event_regions[index],
              sb.accepted[index].regions.size()
              ));
  endtask

  // WRONG ITAGL FROM THE UPPER HALF SOON AFTER RESET
  // Trigger 0 reads four regions of one ccol with gaps, and in the gap after
  // the first beat the column sends one beat with another ITAGL.
  task automatic test_col_wrong_itag_after_reset();
    /*verilator no_inline_task*/
    sby_tb_hit_set hits;
    sby_tb_region_t regions[$];
    int wrong_itagl = 88;
    int errors;
    int timeouts;
    int first_later;
    bit missing = 0;
    string summary;

    void'($value$plusargs("WRONG_ITAGL=%d", wrong_itagl));
    hits = region_set(WRONG_ITAGL_CCOL, 20, 4, 3);
    hits.to_regions(regions);
    col_gap_percent = 100;
    gap_beat_use = 0;
    gap_beat_ccol = WRONG_ITAGL_CCOL;
    gap_beat_after = 1;
    gap_beat_itagl = wrong_itagl;
    gap_beat_sent = -1;
    sb.gen.push_directed(hits);
    send_trigger('h5A);
    wait_cmds();
    wait_cycles(2);
    if (sb.accepted.size() != 1 || sb.accepted[0].itagl != 0)
      tb_fail("the first trigger after reset did not get ITAGL 0");
    drain();
    col_gap_percent = 0;
    gap_beat_use = -1;
    if (gap_beat_sent < 0)
      tb_fail($sformatf("no gap after the first beat of ccol %0d", WRONG_ITAGL_CCOL));
    sb.accepted[0].error_column(WRONG_ITAGL_CCOL - 1);
    reg_read(ADDR_COL_ERRORS, errors);
    reg_read(ADDR_COL_TIMEOUTS, timeouts);

    first_later = sb.accepted.size();
    sb.gen.occupancy = 1e-4;
    send_triggers(6, 3, 30);
    finish_checks(0);

    foreach (regions[i])
      if (!has_region(0, regions[i].ccol, regions[i].qrow)) missing = 1;
    summary = $sformatf(
        "beat with ITAGL %0d and qrow %0d in cycle %0d, in the gap after qrow %0d of the read of ccol %0d for ITAGL 0: COL_ERRORS %0d, COL_TIMEOUTS %0d, event marker %0d, %0d of %0d regions",
        wrong_itagl,
        regions[0].qrow + 1,
        gap_beat_sent,
        regions[0].qrow,
        WRONG_ITAGL_CCOL,
        errors,
        timeouts,
        sb.event_truncated[0],
        sb.event_regions[0],
        regions.size()
    );
    $display("%s", summary);
    if (errors != 1 || timeouts != 0)
      tb_fail($sformatf("%s; expected COL_ERRORS 1 and COL_TIMEOUTS 0", summary));
    if (!sb.event_truncated[0]) tb_fail($sformatf("%s; the event must carry the marker", summary));
    if (missing || sb.event_regions[0] != regions.size())
      tb_fail($sformatf("%s; a dropped beat keeps every region of the segment", summary));
    for (int e = first_later; e < sb.accepted.size(); e++) expect_whole(e, "a later trigger");
    reg_expect(ADDR_COL_ERRORS, 1, "COL_ERRORS after the later triggers");
  endtask

  // BEATS LAUNCHED BEFORE A ONE-CYCLE RESET
  // ITAGLs 0 to 59 are empty and leave. ITAGLs 60 to 67 each drain a long
  // column in their own group when the reset comes, so the beats that
  // arrive after it carry ITAGLs on both sides of 64.
  task automatic test_col_beats_across_reset();
    /*verilator no_inline_task*/
    port_beat_t launched[$];
    int below = 0;
    int above = 0;
    int errors;
    longint origin;
    string summary;

    beat_watch = 1;
    drain_in_every_group(60);
    launched_beats = 0;
    launch_through_clear = 1;
    cmd_reset(1);
    cmd_sync();
    cmd_idle(12);
    wait_cmds();
    launch_through_clear = 0;
    origin = watched_reset;
    beats_after(origin, "reset", launched);
    foreach (launched[i])
      if (launched[i].itagl < 64) below++;
      else above++;
    if (launched.size() != launched_beats)
      tb_fail($sformatf(
              "the matrix launched %0d beats, the ports show%s", launched_beats, beat_list(launched)));
    if (below == 0 || above == 0)
      tb_fail($sformatf("no launched beats on both sides of ITAGL 64:%s", beat_list(launched)));

    reg_read(ADDR_COL_ERRORS, errors);
    summary = $sformatf(
        "reset in cycle %0d, then %0d beats (%0d of ITAGLs 60 to 63, %0d of 64 and above):%s; COL_ERRORS %0d",
        origin,
        launched.size(),
        below,
        above,
        beat_list(
            launched
        ),
        errors
    );
    $display("%s", summary);
    if (errors != launched.size())
      tb_fail($sformatf("%s; expected one count per beat", summary));
    reg_expect(ADDR_COL_TIMEOUTS, 0, "COL_TIMEOUTS after the reset");
    beat_watch = 0;

    // Normal operation, past one lap of ITAGLs
    if (sb.accepted.size() != 0) tb_fail("a trigger was accepted across the reset");
    sb.gen.occupancy = 1e-3;
    send_triggers(70, 3, 30);
    finish_checks(0);
    reg_expect(ADDR_COL_ERRORS, launched.size(), "COL_ERRORS after the triggers that follow");
    reg_expect(ADDR_COL_TIMEOUTS, 0, "COL_TIMEOUTS");
    reg_expect(ADDR_EOC_OVERFLOW, 0, "EOC_OVERFLOW");
    if (sb.accepted[0].itagl != 0) tb_fail("the first trigger after the reset did not get ITAGL 0");
    foreach (sb.accepted[e]) expect_whole(e, "after the reset");
  endtask

  // LATE BEATS AFTER A CLEAR
  // Fewer than 64 triggers since reset, so the clear alone closes what is
  // behind. The beats launched at the clear, late beats for an ITAGL cleared
  // and for one closed after the clear, on an idle group and in a gap of a
  // read, are all dropped without a count.
  task automatic test_col_late_after_clear();
    /*verilator no_inline_task*/
    port_beat_t launched[$];
    int cleared_itagl;
    int closed_itagl;
    int gap_first;
    int gap_second;
    int count;
    int first_after;

    beat_watch = 1;
    drain_in_every_group(30);
    launched_beats = 0;
    launch_through_clear = 1;
    cmd_clear();
    cmd_idle(12);
    wait_cmds();
    launch_through_clear = 0;
    beats_after(watched_clear, "clear", launched);
    beat_watch = 0;
    if (launched.size() == 0 || launched.size() != launched_beats)
      tb_fail($sformatf(
              "the matrix launched %0d beats at the clear, the ports show%s",
              launched_beats,
              beat_list(
                  launched
              )
              ));
    reg_read(ADDR_COL_ERRORS, count);
    $display("clear in cycle %0d, then %0d beats:%s; COL_ERRORS %0d", watched_clear,
             launched.size(), beat_list(launched), count);
    if (count != 0)
      tb_fail($sformatf("COL_ERRORS reads %0d after beats for ITAGLs older than the clear", count));
    drain();

    // Segments closed after the clear
    first_after = sb.accepted.size();
    for (int i = 0; i < 4; i++) begin
      sb.gen.push_directed(region_set(LATE_CCOL, 10 + 30 * i, 3));
      send_trigger('hB0 + i);
    end
    drain();
    cleared_itagl = sb.accepted[first_after-DRAIN_TRIGGERS+2].itagl;
    closed_itagl = sb.accepted[first_after+2].itagl;
    late_beats_on_idle(closed_itagl, cleared_itagl, "one closed after the clear and one cleared");
    late_beat_in_gap(sb.accepted[first_after+3].itagl, "closed after the clear", gap_first);
    late_beat_in_gap(cleared_itagl, "cleared", gap_second);
    if (sb.accepted.size() >= TRIGGERS_IN_FLIGHT)
      tb_fail($sformatf("%0d triggers since reset, the test needs fewer than 64", sb.accepted.size()));

    finish_checks();
    for (int e = first_after; e < sb.accepted.size(); e++) expect_whole(e, "after the clear");
  endtask

  // LATE BEATS BEFORE AND AFTER ONE LAP OF ITAGLS
  // Late beats for ITAGLs the group has closed since reset, with fewer than
  // 64 triggers and with 70, on an idle group and in a gap of a read.
  task automatic test_col_late_after_lap();
    /*verilator no_inline_task*/
    int gap_first;
    int gap_second;

    for (int i = 0; i < 6; i++) begin
      sb.gen.push_directed(region_set(LATE_CCOL, 10 + 25 * i, 2));
      send_trigger(i);
    end
    drain();
    late_beats_on_idle(5, 2, "closed after fewer than 64 triggers");

    for (int i = 6; i < 70; i++) begin
      sb.gen.push_directed(region_set(LATE_CCOL, test_rng.below(180), 2));
      send_trigger(i);
      cmd_idle(3);
    end
    wait_cmds();
    drain();
    if (sb.accepted.size() != 70 || sb.accepted[69].itagl != 69)
      tb_fail($sformatf("%0d of 70 triggers accepted", sb.accepted.size()));
    late_beats_on_idle(69, 30, "closed after 70 triggers");
    late_beat_in_gap(69, "closed just before the read", gap_first);
    late_beat_in_gap(20, "closed 51 ITAGLs before the read", gap_second);

    finish_checks();
    expect_whole(gap_first, "a late beat in a gap");
    expect_whole(gap_second, "a late beat in a gap");
  endtask

  task automatic run_itagl_test(string name, output bit found);
    /*verilator no_inline_task*/
    found = 1;
    case (name)
      "col_wrong_itag_after_reset": test_col_wrong_itag_after_reset();
      "col_beats_across_reset": test_col_beats_across_reset();
      "col_late_after_clear": test_col_late_after_clear();
      "col_late_after_lap": test_col_late_after_lap();
      default: found = 0;
    endcase
  endtask
