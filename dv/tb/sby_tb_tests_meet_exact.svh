  // BUILDER OUTPUT AROUND A CLEAR
  // What the builder had sent when a clear came is not seen at the ports.
  // The clear test reads the builder's output handshake and the clear net of
  // the top, as the cover reads the units' valid signals, and files every
  // slot taken under the accepted index of its event.
  typedef struct {
    longint cycle;
    int event_index;
    bit ev_start;
    bit has_region;
    int ccol;
    int qrow;
    bit islast;
    bit ev_end;
    bit ev_trunc;
  } sent_slot_t;

  bit watch_builder = 0;
  int watch_first_event = 0;  // accepted index of the first event start seen
  int watch_starts = 0;
  sent_slot_t sent_slots[$];
  longint unit_clear_cycle = -1;  // last cycle in which a clear reached the units
  logic previous_unit_clear = 1'b0;

`ifndef SBY_NETLIST
  always @(posedge tb_top.smp) begin
    sby_pkg::sby_beat_t beat;
    sent_slot_t entry;
    if (watch_builder && tb_top.rst_n) begin
      if (tb_top.u_dut.clear && !previous_unit_clear) unit_clear_cycle = cycle;
      if (tb_top.u_dut.build_valid && tb_top.u_dut.build_ready) begin
        beat = tb_top.u_dut.build_beat;
        for (int s = 0; s < sby_pkg::BEAT_SLOTS; s++) begin
          if (!beat.slot[s].valid) continue;
          if (beat.slot[s].ev_start) watch_starts++;
          entry.cycle       = cycle;
          entry.event_index = watch_first_event + watch_starts - 1;
          entry.ev_start    = beat.slot[s].ev_start;
          entry.has_region  = beat.slot[s].has_region;
          entry.ccol        = int'(beat.slot[s].ccol);
          entry.qrow        = int'(beat.slot[s].qrow);
          entry.islast      = beat.slot[s].islast;
          entry.ev_end      = beat.slot[s].ev_end;
          entry.ev_trunc    = beat.slot[s].ev_trunc;
          sent_slots.push_back(entry);
        end
      end
    end
    previous_unit_clear = tb_top.rst_n && tb_top.u_dut.clear;
  end
`endif

  // CLEAR MEETING THE BEAT THAT ENDS AN EVENT
  // Two triggers, then a clear swept over 80 cycles, so that the clear falls
  // before, inside and after the first event's regions and on the beats that
  // end the two events. A beat taken in the cycle in which the clear reaches
  // the units counts as sent before the clear. Ccol 20 answers its probe
  // late, within COL_TIMEOUT, so that several clears fall after ccol 8 is
  // closed and before ccol 20 starts.
  localparam int CLEAR_SWEEP = 80;
  localparam int CCOL20_HOLD = 26;  // cycles added to the nominal answer

  typedef struct {
    int delay;
    int first;  // accepted index of the trial's first event
    int count;
    longint clear_at;  // cycle the clear reached the units
  } clear_trial_t;

  task automatic clear_end_trial(int delay, ref clear_trial_t trials[$]);
    /*verilator no_inline_task*/
    sby_tb_hit_set hits;
    clear_trial_t trial;
    longint previous = unit_clear_cycle;
    longint start;

    trial.delay = delay;
    trial.first = sb.accepted.size();
    trial.count = 2;
    hits = region_set(7, 10, 8);
    merge(hits, region_set(8, 40, 4, 3));
    merge(hits, region_set(20, 100, 3));
    send_stalled_trigger(STALL_STATUS, 20, CCOL20_HOLD, hits, 'h60 + delay, trial.first);
    hits = region_set(9, 60, 3);
    merge(hits, region_set(21, 5, 2));
    sb.gen.push_directed(hits);
    send_trigger('hE0 + delay % 32);
    cmd_idle(delay);
    cmd_clear();
    wait_cmds();
    start = cycle;
    while (unit_clear_cycle == previous) begin
      @(negedge i_clk);
      if (cycle - start > 100) tb_fail("the clear never reached the units");
    end
    trial.clear_at = unit_clear_cycle;
    wait_quiet(150);
    stall_kind = STALL_NONE;
    if (sb.accepted.size() != trial.first + trial.count)
      tb_fail($sformatf(
              "trial %0d: %0d of 2 triggers accepted", delay, sb.accepted.size() - trial.first));
    trials.push_back(trial);
  endtask

  // Checks one trial against the rules of the clear, returns what it reached
  task automatic check_clear_trial(clear_trial_t trial, output bit met, output bit closed,
                                   output bit after_last, ref string summary);
    /*verilator no_inline_task*/
    sent_slot_t mine[$];
    sent_slot_t sent_before[$];
    sent_slot_t sent_after[$];
    sby_tb_region_t got[$];
    sby_tb_trigger trig;
    int tag;
    int truncated;
    int stream;
    int first;
    int sent;
    bit started;
    bit ended;
    longint ended_at;
    string where;
    string outcome;

    met = 0;
    closed = 0;
    after_last = 0;
    for (int e = trial.first; e < trial.first + trial.count; e++) begin
      trig  = sb.accepted[e];
      where = $sformatf("clear %0d cycles after the second trigger, event %0d", trial.delay, e);
      mine.delete();
      sent_before.delete();
      sent_after.delete();
      foreach (sent_slots[i]) if (sent_slots[i].event_index == e) mine.push_back(sent_slots[i]);
      started  = 0;
      ended    = 0;
      ended_at = -1;
      sent     = 0;
      foreach (mine[i]) begin
        if (mine[i].cycle <= trial.clear_at && mine[i].ev_start) started = 1;
        if (mine[i].cycle <= trial.clear_at && mine[i].ev_end) begin
          ended = 1;
          ended_at = mine[i].cycle;
        end
        if (!mine[i].has_region) continue;
        sent++;
        if (mine[i].cycle <= trial.clear_at) sent_before.push_back(mine[i]);
        else sent_after.push_back(mine[i]);
      end
      sb.get_decoded(e, got, tag, truncated, stream, first);

      // The stream holds what the builder sent, a prefix of the event
      if (got.size() != sent)
        tb_fail($sformatf(
                "%s: builder sent %0d regions, the stream holds %0d", where, sent, got.size()));
      if (got.size() > trig.regions.size())
        tb_fail($sformatf(
                "%s: %0d regions decoded, %0d injected", where, got.size(), trig.regions.size()));
      foreach (got[i])
      if (got[i].ccol != trig.regions[i].ccol || got[i].qrow != trig.regions[i].qrow ||
            got[i].hitmap != trig.regions[i].hitmap)
        tb_fail($sformatf(
                "%s: region %0d is %s, the event's region %0d is %s",
                where,
                i,
                sby_tb_scoreboard::region_str(
                    got[i]
                ),
                i,
                sby_tb_scoreboard::region_str(
                    trig.regions[i]
                )
                ));

      if (ended && ended_at == trial.clear_at) begin
        // Last part handed on in the clear's cycle: sent before it, whole
        outcome = "ended-at-clear";
        met = 1;
        if (got.size() != trig.regions.size() || truncated != 0 || sent_after.size() != 0)
          tb_fail($sformatf(
                  "%s: its last part left the builder in cycle %0d, the cycle the clear reached the units, so it must leave whole and without the marker, yet it holds %0d of %0d regions with marker %0d and %0d regions sent after the clear",
                  where,
                  ended_at,
                  got.size(),
                  trig.regions.size(),
                  truncated,
                  sent_after.size()
                  ));
      end else if (ended) begin
        // Left before the clear
        outcome = "left";
        if (got.size() != trig.regions.size() || truncated != 0)
          tb_fail($sformatf(
                  "%s: its end left the builder in cycle %0d, the clear reached the units in %0d, yet it holds %0d of %0d regions with marker %0d",
                  where,
                  ended_at,
                  trial.clear_at,
                  got.size(),
                  trig.regions.size(),
                  truncated
                  ));
      end else if (started) begin
        // Being sent: one more region closes an open ccol, then the marker
        outcome = $sformatf("cut-%0d+%0d", sent_before.size(), sent_after.size());
        if (truncated == 0) tb_fail($sformatf("%s: cut by the clear without the marker", where));
        if (sent_before.size() > 0 && !sent_before[$].islast) begin
          if (sent_before.size() >= trig.regions.size())
            tb_fail($sformatf("%s: its last region was sent with islast clear", where));
          if (sent_after.size() != 1)
            tb_fail($sformatf(
                    "%s: last region sent before the clear (ccol %0d qrow %0d) has islast clear, and %0d regions followed it",
                    where,
                    sent_before[$].ccol,
                    sent_before[$].qrow,
                    sent_after.size()
                    ));
          if (sent_after[0].ccol != sent_before[$].ccol || sent_after[0].qrow != trig.regions[sent_before.size()].qrow ||
              sent_after[0].ccol != trig.regions[sent_before.size()].ccol || !sent_after[0].islast)
            tb_fail($sformatf(
                    "%s: after ccol %0d qrow %0d the clear sent ccol %0d qrow %0d islast %0d, expected ccol %0d qrow %0d with islast",
                    where,
                    sent_before[$].ccol,
                    sent_before[$].qrow,
                    sent_after[0].ccol,
                    sent_after[0].qrow,
                    sent_after[0].islast,
                    trig.regions[sent_before.size()].ccol,
                    trig.regions[sent_before.size()].qrow
                    ));
          closed = 1;
        end else begin
          if (sent_after.size() != 0)
            tb_fail($sformatf(
                    "%s: %0d regions sent after the clear, although the last one before it closed its ccol",
                    where,
                    sent_after.size()
                    ));
          if (sent_before.size() > 0) after_last = 1;
        end
      end else begin
        // In flight: its tag and the marker
        outcome = "empty";
        if (got.size() != 0 || truncated == 0)
          tb_fail($sformatf(
                  "%s: not started at the clear, yet it holds %0d regions with marker %0d",
                  where,
                  got.size(),
                  truncated
                  ));
      end
      summary = {summary, $sformatf(" %0d/%0d:%s", trial.delay, e - trial.first, outcome)};
    end
  endtask

  task automatic test_clear_event_end();
    /*verilator no_inline_task*/
    clear_trial_t trials[$];
    bit met;
    bit closed;
    bit after_last;
    int met_count = 0;
    int closed_count = 0;
    int after_last_count = 0;
    string summary = "";

`ifdef SBY_NETLIST
    tb_fail("the clear test needs the builder's handshake, which the netlist does not keep");
`endif
    watch_first_event = sb.accepted.size();
    watch_starts = 0;
    sent_slots.delete();
    watch_builder = 1;
    for (int delay = 0; delay < CLEAR_SWEEP; delay++) clear_end_trial(delay, trials);
    watch_builder = 0;
    sb.gen.occupancy = 1e-4;
    send_triggers(4, 3, 20);
    finish_checks();

    foreach (trials[i]) begin
      check_clear_trial(trials[i], met, closed, after_last, summary);
      met_count += int'(met);
      closed_count += int'(closed);
      after_last_count += int'(after_last);
    end
    $display("clear by cycles after the second trigger (trial/event:outcome):%s", summary);
    $display(
        "clears in the cycle of an ending beat: %0d, ccols closed after a clear: %0d, clears after a closed ccol: %0d",
        met_count, closed_count, after_last_count);
    if (met_count == 0)
      tb_fail("no clear reached the units in the cycle of a beat that ends an event");
    if (closed_count == 0) tb_fail("no clear came after a region with islast clear");
    if (after_last_count == 0) tb_fail("no clear came inside an event after a closed ccol");
  endtask

  // COL_TIMEOUT WRITE AT THE EDGE OF THE BOUND
  // The wait of k cycles after the probe is compared with the value in force
  // in cycle probe + k, the new one from the cycle the write is applied. The
  // column has missed at the end of the first cycle k with k at or above
  // that value and no answer, so an answer in cycle probe + k is still taken
  // only when k equals the value. The abort is raised in that cycle k, which
  // for the late answer is the cycle before it or the cycle of the answer.
  // Each setting is tried with the answer in the last cycle taken and in the
  // cycle after it.
  longint ccol10_answer = -1;  // last status answer on ccol 10

  always @(posedge tb_top.smp) if (tb_top.rst_n && tb_top.col_stat_valid[9]) ccol10_answer = cycle;

  function automatic int timeout_in_force(int old_timeout, int new_timeout, int write_at, int k);
    /*verilator no_inline_task*/
    return (k < write_at) ? old_timeout : new_timeout;
  endfunction

  function automatic int timeout_miss(int old_timeout, int new_timeout, int write_at);
    /*verilator no_inline_task*/
    for (int k = 1; k < 1024; k++)
    if (k >= timeout_in_force(old_timeout, new_timeout, write_at, k)) return k;
    return -1;
  endfunction

  function automatic int timeout_last_taken(int old_timeout, int new_timeout, int write_at);
    /*verilator no_inline_task*/
    int miss = timeout_miss(old_timeout, new_timeout, write_at);
    return (miss == timeout_in_force(old_timeout, new_timeout, write_at, miss)) ? miss : miss - 1;
  endfunction

  task automatic timeout_edge_trial(int old_timeout, int new_timeout, int write_at, bit late,
                                    ref int timeouts, ref int indices[$], ref bit expect_cut[$],
                                    ref string summary);
    /*verilator no_inline_task*/
    sby_tb_hit_set hits;
    int index;
    int idle;
    int counted;
    int answer_at;
    int miss;
    longint previous_probe;
    longint previous_abort;
    longint probe;
    longint start;
    longint applied;
    bit aborted;

    miss = timeout_miss(old_timeout, new_timeout, write_at);
    answer_at = timeout_last_taken(old_timeout, new_timeout, write_at) + int'(late);
    reg_write(ADDR_COL_TIMEOUT, old_timeout);
    hits = region_set(10, 20, 4);
    merge(hits, region_set(11, 5, 3));
    merge(hits, region_set(30, 100, 2));
    previous_probe = probe_cycle[9];
    previous_abort = abort_cycle[9];
    send_stalled_trigger(STALL_STATUS, 10, answer_at - 2, hits, 'h20 + indices.size(), index);
    start = cycle;
    while (probe_cycle[9] == previous_probe) begin
      @(negedge i_clk);
      if (cycle - start > 200) tb_fail("ccol 10 was never probed");
    end
    probe = probe_cycle[9];

    // New value from cycle probe + write_at
    align_commands(start);
    idle = int'(probe + longint'(write_at) - start - 9);
    if (idle < 0) tb_fail($sformatf("the write cannot land %0d cycles after the probe", write_at));
    cmd_idle(idle);
    cmd_write(ADDR_COL_TIMEOUT, new_timeout);
    wait_cmds();
    applied = sb.value_from[ADDR_COL_TIMEOUT][$];
    if (applied != probe + longint'(write_at))
      tb_fail($sformatf(
              "COL_TIMEOUT write applied in cycle %0d, expected %0d",
              applied,
              probe + longint'(write_at)
              ));
    wait_cycles(answer_at + 40);
    drain();
    stall_kind = STALL_NONE;
    counter_delta(ADDR_COL_TIMEOUTS, timeouts, counted);
    aborted = abort_cycle[9] != previous_abort;
    summary = {
      summary,
      $sformatf(
          " [%0d to %0d from probe + %0d, answer at + %0d: abort %0d, COL_TIMEOUTS +%0d]",
          old_timeout,
          new_timeout,
          write_at,
          answer_at,
          aborted ? abort_cycle[9] - probe : -1,
          counted
      )
    };

    if (!late) begin
      // Last cycle taken: the answer comes in it and nothing is aborted
      if (aborted || counted != 0)
        tb_fail($sformatf(
                "an answer %0d cycles after the probe is within the bound, yet abort %0d and COL_TIMEOUTS +%0d:%s",
                answer_at,
                aborted,
                counted,
                summary
                ));
      if (ccol10_answer != probe + longint'(answer_at))
        tb_fail($sformatf(
                "ccol 10 answered in cycle probe + %0d, the trial needs + %0d:%s",
                ccol10_answer - probe,
                answer_at,
                summary
                ));
    end else begin
      // One cycle later: aborted in the cycle it missed in
      sb.accepted[index].late_column(9);
      if (!aborted || counted != 1)
        tb_fail($sformatf(
                "an answer %0d cycles after the probe is past the bound, yet abort %0d and COL_TIMEOUTS +%0d:%s",
                answer_at,
                aborted,
                counted,
                summary
                ));
      if (abort_cycle[9] < probe + longint'(miss))
        tb_fail($sformatf(
                "ccol 10 aborted in cycle probe + %0d, before it missed the bound in probe + %0d:%s",
                abort_cycle[9] - probe,
                miss,
                summary
                ));
      if (abort_cycle[9] != probe + longint'(miss))
        tb_fail($sformatf(
                "ccol 10 aborted in cycle probe + %0d, expected probe + %0d, the first cycle past COL_TIMEOUT %0d in force or at it with no answer:%s",
                abort_cycle[9] - probe,
                miss,
                timeout_in_force(
                    old_timeout, new_timeout, write_at, miss
                ),
                summary
                ));
    end
    indices.push_back(index);
    expect_cut.push_back(late);
  endtask

  task automatic test_timeout_write_exact();
    /*verilator no_inline_task*/
    int timeouts = 0;
    int indices[$];
    bit expect_cut[$];
    string summary = "";

    for (int late = 0; late < 2; late++) begin
      // Raised from 20 to 40 in the last cycle of the old bound and one after
      timeout_edge_trial(20, 40, 20, late, timeouts, indices, expect_cut, summary);
      timeout_edge_trial(20, 40, 21, late, timeouts, indices, expect_cut, summary);

      // Lowered from 100 to 50 early in the wait
      timeout_edge_trial(100, 50, 20, late, timeouts, indices, expect_cut, summary);

      // Lowered from 100 to 30 just before the wait reaches 30, and in its cycle
      timeout_edge_trial(100, 30, 29, late, timeouts, indices, expect_cut, summary);
      timeout_edge_trial(100, 30, 30, late, timeouts, indices, expect_cut, summary);
    end

    // Lowered from 100 to 30 after the wait passed 30. The answer in the
    // cycle the new value is applied has waited longer than it, so it is cut.
    for (int write_at = 31; write_at <= 32; write_at++)
      for (int late = 0; late < 2; late++)
        timeout_edge_trial(100, 30, write_at, late, timeouts, indices, expect_cut, summary);
    $display("COL_TIMEOUT written while ccol 10 waits:%s", summary);
    reg_write(ADDR_COL_TIMEOUT, 32);

    sb.gen.occupancy = 1e-4;
    send_triggers(4, 3, 20);
    finish_checks(0);
    reg_expect(ADDR_COL_ERRORS, 0, "COL_ERRORS");
    reg_expect(ADDR_EOC_OVERFLOW, 0, "EOC_OVERFLOW");
    foreach (indices[i]) begin
      if (sb.event_truncated[indices[i]] != expect_cut[i])
        tb_fail($sformatf(
                "COL_TIMEOUT trial %0d: truncated %0d, expected %0d",
                i,
                sb.event_truncated[indices[i]],
                expect_cut[i]
                ));
      if (ccol_regions(indices[i], 10) != (expect_cut[i] ? 0 : 4))
        tb_fail($sformatf(
                "COL_TIMEOUT trial %0d: ccol 10 sent %0d regions, cut %0d",
                i,
                ccol_regions(
                    indices[i], 10
                ),
                expect_cut[i]
                ));
      if (ccol_regions(indices[i], 11) != 3 || ccol_regions(indices[i], 30) != 2)
        tb_fail($sformatf("COL_TIMEOUT trial %0d: ccol 11 or 30 lost regions", i));
    end
  endtask

  // READ WAITING FOR FREE SLOTS
  // The lanes are held and the oldest event fills group 0 with 330 regions,
  // so the read of ccol 4 for the next event waits. Its event also has
  // regions in ccol 30, which are read at once.
  task automatic watermark_wait_setup(int tag, output int held_index, output int waiting_index);
    /*verilator no_inline_task*/
    sby_tb_hit_set hits;
    longint previous_read;
    longint start;

    hold_lanes(1);
    wait_cycles(8);
    hits = region_set(1, 0, 110);
    merge(hits, region_set(2, 0, 110));
    merge(hits, region_set(3, 0, 110));
    held_index = sb.accepted.size();
    sb.gen.push_directed(hits);
    send_trigger(tag);
    hits = region_set(4, 50, 3);
    merge(hits, region_set(30, 10, 2));
    waiting_index = held_index + 1;
    sb.gen.push_directed(hits);
    send_trigger(tag + 1);
    wait_cmds();
    previous_read = read_cycle[3];

    start = cycle;
    while (read_cycle[2] < sb.accepted[held_index].accept_cycle || cycle - read_cycle[2] < 300) begin
      @(negedge i_clk);
      if (cycle - start > 3000) tb_fail("ccol 3 was never read");
    end
    if (read_cycle[3] != previous_read)
      tb_fail("ccol 4 was read although group 0 holds more than 300 regions");
    if (probe_cycle[3] < sb.accepted[waiting_index].accept_cycle)
      tb_fail("ccol 4 was not probed for the waiting event");
  endtask

  // EOC_WATERMARK LOWERED WHILE A READ WAITS
  // The waiting read goes in the first cycle that 0 is in force, the cycle
  // after the write is applied. With raise set, the watermark is first raised
  // to 512 and the read must wait through it.
  task automatic watermark_lower_trial(int tag, bit raise, ref string summary);
    /*verilator no_inline_task*/
    int held_index;
    int waiting_index;
    longint previous_read;
    longint applied;

    watermark_wait_setup(tag, held_index, waiting_index);
    previous_read = read_cycle[3];
    if (raise) begin
      reg_write(ADDR_EOC_WATERMARK, 512);
      wait_cycles(40);
      if (read_cycle[3] != previous_read)
        tb_fail("ccol 4 was read after EOC_WATERMARK rose to 512");
    end
    cmd_write(ADDR_EOC_WATERMARK, 0);
    wait_cmds();
    applied = sb.value_from[ADDR_EOC_WATERMARK][$];
    wait_cycles(40);
    summary = {
      summary,
      $sformatf(
          " [EOC_WATERMARK 0 from cycle %0d: ccol 4 read in %0d]",
          applied,
          (read_cycle[3] == previous_read) ? -1 : read_cycle[3]
      )
    };
    if (read_cycle[3] == previous_read)
      tb_fail($sformatf("the waiting read of ccol 4 never went after EOC_WATERMARK 0:%s", summary));
    if (read_cycle[3] < applied)
      tb_fail($sformatf(
              "the waiting read of ccol 4 went in cycle %0d, before EOC_WATERMARK 0 was applied in %0d",
              read_cycle[3],
              applied
              ));
    if (read_cycle[3] != applied)
      tb_fail($sformatf(
              "the waiting read of ccol 4 went in cycle %0d, expected %0d, the first cycle with EOC_WATERMARK 0 in force",
              read_cycle[3],
              applied
              ));
    ser_hold = 0;
    drain();
    reg_write(ADDR_EOC_WATERMARK, 192);
  endtask

  task automatic test_watermark_write_exact();
    /*verilator no_inline_task*/
    string summary = "";

    watermark_lower_trial('h51, 0, summary);
    watermark_lower_trial('h53, 1, summary);
    watermark_lower_trial('h55, 0, summary);
    $display("waiting read of ccol 4:%s", summary);
    finish_checks();
    for (int e = 0; e < sb.accepted.size(); e++)
      if (sb.event_truncated[e]) tb_fail($sformatf("event %0d truncated", e));
  endtask

  // SERVICE_PERIOD RAISED WHILE A READ-BACK BLOCK WAITS
  // As service_write_trial, from a lower period: the block waits behind a
  // backlog on one held lane with count data blocks dealt since the last
  // read-back block, and the raise must make it wait for the new period.
  task automatic service_raise_trial(int old_period, int held_after, int new_period);
    /*verilator no_inline_task*/
    sby_tb_hit_set big;
    int gap;
    int value;
    int first_readback;
    int data_start;
    int data_held;
    int id;
    int count;
    longint start;

    reg_write(ADDR_SERVICE_PERIOD, old_period);
    wait_quiet(100);
    reg_read(ADDR_CHIP_ID_CODE, value);
    first_readback = reasm.readback_gap.size();
    data_start = reasm.data_seen;

    big = sb.gen.random_hits(1e-2);
    if (model_bits(RESET_FORMAT, 'h93, big) < 120 * 63) tb_fail("the backlog event is too small");
    sb.gen.push_directed(big);
    send_trigger('h93);
    wait_data_blocks(data_start + 2, "backlog event");
    id = sb.next_read_id;
    cmd_read(ADDR_FORMAT);
    wait_data_blocks(data_start + held_after, "backlog event");
    hold_lanes(1);
    wait_cycles(40);
    data_held = reasm.data_seen;
    count = data_held - data_start + FRAMER_BLOCKS;
    if (count >= old_period || new_period <= old_period)
      tb_fail($sformatf(
              "SERVICE_PERIOD %0d to %0d with %0d data blocks counted is no raise during a wait",
              old_period,
              new_period,
              count
              ));
    if (reasm.readback_gap.size() != first_readback)
      tb_fail("the read-back block left before the SERVICE_PERIOD write");
    reg_write(ADDR_SERVICE_PERIOD, new_period);
    wait_cycles(20);
    if (reasm.data_seen != data_held) tb_fail("a data block left a held lane");

    ser_hold = 0;
    start = cycle;
    while (reasm.readback_gap.size() == first_readback) begin
      @(negedge i_clk);
      if (cycle - start > 20_000) tb_fail("the waiting read-back block never left");
    end
    drain();
    if (!sb.read_value.exists(id)) tb_fail("the waiting read got no read-back block");
    gap = reasm.readback_gap[first_readback];
    $display(
        "SERVICE_PERIOD %0d to %0d with %0d data blocks counted: read-back after %0d, expected %0d",
        old_period, new_period, count, gap, new_period);
    if (gap != new_period)
      tb_fail($sformatf(
              "SERVICE_PERIOD raised from %0d to %0d with %0d data blocks counted: read-back block after %0d data blocks, expected %0d",
              old_period,
              new_period,
              count,
              gap,
              new_period
              ));
  endtask

  task automatic test_service_period_raise();
    /*verilator no_inline_task*/
    service_raise_trial(10, 5, 11);
    service_raise_trial(10, 5, 12);
    service_raise_trial(10, 4, 30);
    service_raise_trial(20, 12, 60);
    reg_write(ADDR_SERVICE_PERIOD, 8);
    sb.gen.occupancy = 1e-4;
    send_triggers(4, 3, 20);
    finish_checks();
  endtask

  // EOC_WATERMARK RAISED ABOVE 384 WHILE A READ WAITS
  // The raise lets only the oldest trigger's readout start. The waiting read
  // of ccol 4 may go once the held event has retired, and a third event with
  // its only regions in the empty group 5 once the second has retired too.
  // Retirements are seen through IN_FLIGHT, read every six cycles after the
  // lanes are released. A read that samples 3 cycles or more after a
  // retirement shows it, so an event still counted in a sample of cycle s
  // retired in cycle s - 3 or later.
  localparam int POLL_SPACING = 6;
  localparam int RAISED_WATERMARK = 400;

  // EOC_WATERMARK RAISED TO THE FREE COUNT
  // The lanes hold the builder in an event of groups 1 to 4 that the back end
  // cannot take whole, while the next event stores a segment of count regions
  // in the empty group 0. Its first 12 regions wait for the builder after the
  // SRAM and are not counted, and the rest take one row per two regions. A
  // raise to that free count lets the read of ccol 4 for a third event go
  // while the lanes are held, and a raise to one above it holds the read
  // until they are released.
  localparam int RING_ENTRIES = EOC_GROUP_CAPACITY - EOC_SHOWN_FREE;

  function automatic int free_count_of(int count);
    /*verilator no_inline_task*/
    int rows = (count > RING_ENTRIES) ? (count - RING_ENTRIES + 1) / 2 : 0;
    return (2 * rows > EOC_SHOWN_FREE) ? 0 : EOC_SHOWN_FREE - 2 * rows;
  endfunction

  // Lanes held, the builder held, and a segment of count regions stored in group 0
  task automatic store_segment(int count, int tag);
    /*verilator no_inline_task*/
    sby_tb_hit_set hits;
    int stored_index;
    longint start;

    reg_write(ADDR_EOC_WATERMARK, 0);
    hold_lanes(1);
    wait_cycles(8);

    // Builder held, then the stored segment
    hits = region_set(7, 0, 192);
    merge(hits, region_set(13, 0, 192));
    merge(hits, region_set(19, 0, 192));
    merge(hits, region_set(25, 0, 192));
    stored_index = sb.accepted.size() + 1;
    sb.gen.push_directed(hits);
    send_trigger(tag);
    hits = region_set(1, 0, count - count / 2);
    merge(hits, region_set(2, 0, count / 2));
    sb.gen.push_directed(hits);
    send_trigger(tag + 2);
    wait_cmds();
    if (sb.accepted.size() != stored_index + 1) tb_fail("the two triggers were not both accepted");
    start = cycle;
    while (read_cycle[1] < sb.accepted[stored_index].accept_cycle || beat_cycle[1] <= read_cycle[1] ||
           cycle - beat_cycle[1] < 40) begin
      @(negedge i_clk);
      if (cycle - start > 3000) tb_fail("the segment in group 0 was never read");
    end
  endtask

  task automatic watermark_free_trial(int count, int above, ref string summary);
    /*verilator no_inline_task*/
    sby_tb_hit_set hits;
    int waiting_index;
    int free_count;
    int watermark;
    longint previous_read;
    longint applied;
    longint released;

    free_count = free_count_of(count);
    watermark  = free_count + above;
    store_segment(count, 'h5B + above);

    // Raise, then the waiting read
    reg_write(ADDR_EOC_WATERMARK, watermark);
    applied = sb.value_from[ADDR_EOC_WATERMARK][$];
    previous_read = read_cycle[3];
    hits = region_set(4, 50, 3);
    waiting_index = sb.accepted.size();
    sb.gen.push_directed(hits);
    send_trigger('h5F + above);
    wait_cmds();
    wait_cycles(200);
    if (sb.accepted.size() != waiting_index + 1) tb_fail("the third trigger was not accepted");
    if (probe_cycle[3] < sb.accepted[waiting_index].accept_cycle)
      tb_fail("ccol 4 was not probed for the third event");
    summary = {
      summary,
      $sformatf(
          " [%0d regions, free count %0d, EOC_WATERMARK %0d from cycle %0d: ccol 4 read %s]",
          count,
          free_count,
          watermark,
          applied,
          (read_cycle[3] == previous_read) ? "waits" : $sformatf(
              "%0d cycles after its probe", read_cycle[3] - probe_cycle[3])
      )
    };
    if (above == 0 && read_cycle[3] == previous_read)
      tb_fail($sformatf(
              "EOC_WATERMARK %0d: the read of ccol 4 waits, although group 0 holds %0d regions and shows %0d free:%s",
              watermark,
              count,
              free_count,
              summary
              ));
    if (above != 0 && read_cycle[3] != previous_read)
      tb_fail($sformatf(
              "EOC_WATERMARK %0d: ccol 4 read in cycle %0d, although group 0 holds %0d regions and shows only %0d free:%s",
              watermark,
              read_cycle[3],
              count,
              free_count,
              summary
              ));

    // Release
    align_commands(released);
    ser_hold = 0;
    drain();
    if (read_cycle[3] == previous_read) tb_fail("ccol 4 was never read after the release");
    if (above != 0 && read_cycle[3] < released)
      tb_fail("ccol 4 read before the lanes were released");
    reg_write(ADDR_EOC_WATERMARK, 192);
  endtask

  // EOC_WATERMARK WRITTEN WHILE REGIONS ARE ON THEIR WAY
  // Group 0 holds a stored segment of 200 regions and shows 196 free, and
  // EOC_WATERMARK is 196. The next event reads 10 regions from ccol 1, in
  // beats that end in cycle t, and waits to read ccol 2. A beat counts in the
  // free count two cycles after it, so the count is 188 in t, 187 in t + 1
  // and 186 from t + 2. A write of 187 or 186 is swept around t, and the read
  // of ccol 2 must go in the first cycle from t in which the count reaches
  // the value in force, or not at all while the lanes are held.
  localparam int STORED_REGIONS = 200;
  localparam int RACING_REGIONS = 10;  // ccol 1 regions of the event that waits
  localparam int HELD_WINDOW = 80;  // cycles after t with the lanes still held

  bit watch_ccol1 = 0;
  longint ccol1_beats[$];

  always @(posedge tb_top.smp)
    if (watch_ccol1 && tb_top.rst_n && tb_top.col_beat_valid[0]) ccol1_beats.push_back(cycle);

  // The open segment starts a new row, and its single region counts one
  function automatic int racing_free_count(int stored_free, longint beats[$], longint at);
    /*verilator no_inline_task*/
    int regions = 0;
    foreach (beats[i]) if (beats[i] <= at - 2) regions++;
    return stored_free - 2 * ((regions + 1) / 2) + regions % 2;
  endfunction

  // The sequencer issues the next read on the current column's last beat,
  // so the read of ccol 2 is first compared in the cycle of that beat.
  function automatic longint racing_read(int stored_free, longint beats[$], int watermark,
                                         longint applied, longint last);
    /*verilator no_inline_task*/
    int in_force;
    for (longint at = beats[$]; at <= last; at++) begin
      in_force = (at >= applied) ? watermark : stored_free;
      if (racing_free_count(stored_free, beats, at) >= in_force) return at;
    end
    return -1;
  endfunction

  function automatic string from_t(longint offset);
    /*verilator no_inline_task*/
    if (offset == 0) return "t";
    return $sformatf("t %s %0d", (offset < 0) ? "-" : "+", (offset < 0) ? -offset : offset);
  endfunction

  task automatic watermark_beat_trial(int watermark, int offset, int tag, ref string summary,
                                      ref string failures);
    /*verilator no_inline_task*/
    sby_tb_hit_set hits;
    int stored_free;
    int idle;
    longint previous_first;
    longint previous_second;
    longint start;
    longint last_beat;
    longint written;
    longint applied;
    longint expected;
    longint seen;
    longint released;
    string outcome;

    stored_free = free_count_of(STORED_REGIONS);
    store_segment(STORED_REGIONS, tag);
    reg_write(ADDR_EOC_WATERMARK, stored_free);
    previous_first = read_cycle[0];
    previous_second = read_cycle[1];
    ccol1_beats.delete();
    watch_ccol1 = 1;
    hits = region_set(1, 20, RACING_REGIONS);
    merge(hits, region_set(2, 60, 3));
    sb.gen.push_directed(hits);
    send_trigger(tag + 4);

    // Write placed from the read of ccol 1, whose beats end in read + 11
    start = cycle;
    while (read_cycle[0] == previous_first) begin
      @(negedge i_clk);
      #1;
      if (cycle - start > 200) tb_fail("ccol 1 was never read for the waiting event");
    end
    if (cmd_symbols.size() != 0) tb_fail("the trigger was still on the command port at the read");
    last_beat = read_cycle[0] + longint'(RACING_REGIONS) + 1;
    idle = int'(last_beat + longint'(offset) - cycle - 7);
    if (idle < 0)
      tb_fail($sformatf("a write cannot end %0d cycles after the last beat of ccol 1", offset));
    cmd_idle(idle);
    cmd_write(ADDR_EOC_WATERMARK, watermark);
    while (cycle <= last_beat + longint'(HELD_WINDOW)) @(negedge i_clk);
    watch_ccol1 = 0;

    if (ccol1_beats.size() != RACING_REGIONS)
      tb_fail($sformatf("ccol 1 sent %0d beats, %0d injected", ccol1_beats.size(), RACING_REGIONS));
    last_beat = ccol1_beats[$];
    applied = sb.value_from[ADDR_EOC_WATERMARK][$];
    written = applied - 2;
    if (written - last_beat != longint'(offset))
      tb_fail($sformatf(
              "the write of EOC_WATERMARK ended in %s, the trial needs %s",
              from_t(written - last_beat),
              from_t(longint'(offset))
              ));
    expected = racing_read(stored_free, ccol1_beats, watermark, applied,
                           last_beat + longint'(HELD_WINDOW));
    seen = (read_cycle[1] == previous_second) ? -1 : read_cycle[1];
    outcome = $sformatf(
        "EOC_WATERMARK %0d ending in %s: ccol 2 read %s, expected %s",
        watermark,
        from_t(longint'(offset)),
        (seen < 0) ? "none" : from_t(seen - last_beat),
        (expected < 0) ? "none" : from_t(expected - last_beat)
    );
    summary = {summary, " [", outcome, "]"};
    if (seen != expected)
      failures = {
        failures,
        $sformatf(
            " [%s, with t = %0d, ccol 1 read in %0d and the lanes held up to t + %0d]",
            outcome,
            last_beat,
            read_cycle[0],
            HELD_WINDOW
        )
      };

    // Release
    align_commands(released);
    ser_hold = 0;
    drain();
    if (read_cycle[1] == previous_second) tb_fail("ccol 2 was never read after the release");
    if (seen < 0 && read_cycle[1] < released)
      tb_fail("ccol 2 read after the held window but before the lanes were released");
  endtask

  task automatic test_watermark_raise();
    /*verilator no_inline_task*/
    sby_tb_hit_set hits;
    int held_index;
    int waiting_index;
    int third_index;
    int value;
    int ids[$];
    longint sampled[$];
    longint previous_read;
    longint previous_third;
    longint released;
    longint start;
    longint last_three = -1;
    longint last_two = -1;
    bit seen_one = 0;
    string summary = "";
    string failures = "";

    reg_write(ADDR_LANES, 2);
    reg_write(ADDR_SERVICE_PERIOD, 1);
    watermark_wait_setup('h57, held_index, waiting_index);
    previous_read  = read_cycle[3];
    previous_third = read_cycle[30];

    // Raise while the read waits, then a third trigger
    reg_write(ADDR_EOC_WATERMARK, RAISED_WATERMARK);
    hits = region_set(31, 70, 4);
    third_index = sb.accepted.size();
    sb.gen.push_directed(hits);
    send_trigger('h59);
    wait_cmds();
    wait_cycles(60);
    if (probe_cycle[30] < sb.accepted[third_index].accept_cycle)
      tb_fail("ccol 31 was not probed for the third event");
    if (read_cycle[3] != previous_read || read_cycle[30] != previous_third)
      tb_fail("a read went with the lanes held and EOC_WATERMARK above 384");

    // Release, and read IN_FLIGHT until all three have left
    align_commands(released);
    ser_hold = 0;
    start = cycle;
    while (!seen_one || read_cycle[3] == previous_read || read_cycle[30] == previous_third ||
           cycle - read_cycle[30] < 40) begin
      ids.push_back(sb.next_read_id);
      cmd_read(ADDR_IN_FLIGHT);
      cmd_idle(POLL_SPACING - 3);
      wait_cmds();
      foreach (ids[i]) if (sb.read_value.exists(ids[i]) && sb.read_value[ids[i]] <= 1) seen_one = 1;
      if (cycle - start > 20_000) tb_fail("the events never left after the lanes were released");
    end
    foreach (ids[i]) begin
      wait_read_value(ids[i], "IN_FLIGHT after the release");
      value = sb.read_value[ids[i]];
      sampled.push_back(sb.read_cmd_cycle[ids[i]] + 1);
      if (value > 3) tb_fail($sformatf("IN_FLIGHT reads %0d with three events", value));
      if (value == 3) last_three = sampled[i];
      if (value >= 2) last_two = sampled[i];
    end
    for (int i = 0; i < ids.size(); i += 8)
      summary = {summary, $sformatf(" %0d:%0d", sampled[i] - released, sb.read_value[ids[i]])};
    $display("IN_FLIGHT by cycles after the release:%s", summary);
    $display(
        "reads after the release: ccol 4 in + %0d, ccol 31 in + %0d; last samples of 3 and 2 in flight in + %0d and + %0d",
        read_cycle[3] - released, read_cycle[30] - released, last_three - released,
        last_two - released);
    if (last_three < released || last_two < released)
      tb_fail("no IN_FLIGHT sample after the release saw the first event still in flight");
    if (read_cycle[3] < last_three - longint'(COUNT_WINDOW))
      tb_fail($sformatf(
              "EOC_WATERMARK %0d: ccol 4 read in cycle %0d, while the older event was in flight up to cycle %0d at least",
              RAISED_WATERMARK,
              read_cycle[3],
              last_three - longint'(COUNT_WINDOW)
              ));
    if (read_cycle[30] < last_two - longint'(COUNT_WINDOW))
      tb_fail($sformatf(
              "EOC_WATERMARK %0d: ccol 31 read in cycle %0d, while an older event was in flight up to cycle %0d at least",
              RAISED_WATERMARK,
              read_cycle[30],
              last_two - longint'(COUNT_WINDOW)
              ));

    drain();
    reg_write(ADDR_EOC_WATERMARK, 192);
    reg_write(ADDR_SERVICE_PERIOD, 8);

    // Raises at and just above the free count
    summary = "";
    for (int count = 200; count <= 201; count++)
      for (int above = 0; above < 2; above++) watermark_free_trial(count, above, summary);
    $display("EOC_WATERMARK raised to the free count of group 0:%s", summary);

    // Written while the beats of ccol 1 count in
    summary = "";
    for (int counted = RACING_REGIONS - 1; counted <= RACING_REGIONS; counted++)
      for (int offset = -3; offset <= 3; offset++)
        watermark_beat_trial(free_count_of(STORED_REGIONS) - counted, offset,
                             'h70 + 8 * (offset + 3) + counted % 2, summary, failures);
    $display("EOC_WATERMARK written around the last beat t of ccol 1:%s", summary);
    reg_write(ADDR_EOC_WATERMARK, 192);

    sb.gen.occupancy = 1e-4;
    send_triggers(4, 3, 20);
    finish_checks();
    foreach (sb.event_truncated[e])
      if (sb.event_truncated[e]) tb_fail($sformatf("event %0d truncated", e));
    if (failures != "") tb_fail({"read of ccol 2 in the wrong cycle:", failures});
  endtask

  task automatic run_meet_exact_test(string name, output bit found);
    /*verilator no_inline_task*/
    found = 1;
    case (name)
      "clear_event_end": test_clear_event_end();
      "timeout_write_exact": test_timeout_write_exact();
      "watermark_write_exact": test_watermark_write_exact();
      "service_period_raise": test_service_period_raise();
      "watermark_raise": test_watermark_raise();
      default: found = 0;
    endcase
  endtask
