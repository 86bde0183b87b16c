  // LANE AND SCHEDULE HELPERS
  localparam int READBACK_QUEUE = 4;  // read-back blocks the queue holds
  localparam int FRAMER_BLOCKS = 2;  // blocks a lane's framer holds
  localparam int COUNT_WINDOW = 3;  // cycles a status read or a request may lag its cause

  // The hold is changed just after a clock edge, so the serializer models
  // see it at the next falling edge whatever order the processes run in.
  task automatic hold_lanes(bit hold);
    /*verilator no_inline_task*/
    next_cycle();
    ser_hold = hold;
  endtask

  // Earliest cycle from the given one in which lane 0 may raise ready
  function automatic longint lane0_slot(longint from);
    /*verilator no_inline_task*/
    longint phase = longint'(tb_top.g_lane[0].u_serializer.phase);
    return from + (phase - from % 4 + 4) % 4;
  endfunction

  task automatic wait_data_blocks(int count, string what);
    /*verilator no_inline_task*/
    longint start = cycle;
    while (reasm.data_seen < count) begin
      @(negedge i_clk);
      if (cycle - start > 20_000) tb_fail($sformatf("data blocks never came: %s", what));
    end
  endtask

  // READ MEETING A BLOCK THAT LEAVES A FULL READ-BACK QUEUE
  // One lane, serializer held. The first reads fill the framer and the
  // queue, and two more are dropped. A single ready in cycle P lets the
  // framer take one block, so exactly one block leaves the full queue, some
  // cycles later. The judging cycle of one more read is swept from before P
  // to well after, so one of the trials judges it in the cycle of the leave.
  localparam int FILL_READS = FRAMER_BLOCKS + READBACK_QUEUE + 2;

  task automatic readback_meet_trial(int offset, int limit_value, ref int dropped_total,
                                     output bit taken);
    /*verilator no_inline_task*/
    int fill_addrs[FILL_READS] = '{
        ADDR_FORMAT,
        ADDR_LANES,
        ADDR_EVENTS_PER_STREAM,
        ADDR_COL_TIMEOUT,
        ADDR_EOC_WATERMARK,
        ADDR_SERVICE_PERIOD,
        ADDR_POWER,
        ADDR_CHIP_ID_CODE
    };
    int first_id;
    int late_id;
    int counted;
    int missing = 0;
    string verdict;
    longint start;
    longint pulse;
    longint judged;

    reg_write(ADDR_HIT_LIMIT, limit_value);
    wait_quiet(50);
    hold_lanes(1);
    wait_cycles(8);

    // Fill: framer, queue, then two drops
    first_id = sb.next_read_id;
    foreach (fill_addrs[i]) cmd_read(fill_addrs[i]);
    wait_cmds();

    // Ready pulse in cycle P, the read judged in cycle P + offset
    align_commands(start);
    pulse   = lane0_slot(start + 12);
    judged  = pulse + longint'(offset);
    late_id = sb.next_read_id;
    cmd_idle(int'(judged - start - 4));
    cmd_read(ADDR_HIT_LIMIT);
    while (cycle < pulse) next_cycle();
    ser_hold = 0;
    next_cycle();
    ser_hold = 1;
    wait_cmds();
    wait_cycles(20);
    if (!sb.read_taken_cycle.exists(first_id) || sb.read_taken_cycle[first_id] != pulse)
      tb_fail($sformatf("the ready in cycle %0d took no read-back block (offset %0d)", pulse, offset
              ));
    if (sb.read_cmd_cycle[late_id] + 1 != judged)
      tb_fail(
          $sformatf(
          "read judged in cycle %0d, the trial needs %0d", sb.read_cmd_cycle[late_id] + 1, judged));

    ser_hold = 0;
    wait_quiet(100);
    counter_delta(ADDR_READBACK_DROPPED, dropped_total, counted);

    // The framer and the queue answer the first reads, the rest are dropped
    for (int i = 0; i < FILL_READS; i++) begin
      if (i < FRAMER_BLOCKS + READBACK_QUEUE && !sb.read_value.exists(first_id + i))
        tb_fail($sformatf(
                "read %0d of 0x%02h got no read-back block with room in the framer or queue",
                i,
                fill_addrs[i]
                ));
      if (i >= FRAMER_BLOCKS + READBACK_QUEUE && sb.read_value.exists(first_id + i))
        tb_fail($sformatf(
                "read %0d of 0x%02h got a read-back block with the framer and queue full",
                i,
                fill_addrs[i]
                ));
      if (!sb.read_value.exists(first_id + i)) missing++;
    end
    taken   = sb.read_value.exists(late_id);
    verdict = taken ? "taken" : "dropped";
    if (!taken) missing++;
    if (taken && sb.read_value[late_id] != limit_value)
      tb_fail($sformatf(
              "read of HIT_LIMIT at the meeting returned 0x%04h, expected 0x%04h",
              sb.read_value[late_id],
              limit_value
              ));
    if (counted != missing)
      tb_fail($sformatf(
              "READBACK_DROPPED +%0d with %0d reads unanswered (read %0d cycle(s) after the ready, %s)",
              counted,
              missing,
              offset,
              verdict
              ));
    sb.allowed_read_drops += counted;
  endtask

  task automatic test_readback_full_meet();
    /*verilator no_inline_task*/
    int offsets[$];
    bit outcome[$];
    bit taken;
    int dropped_total = 0;
    int first_taken = -1;
    string verdict;
    string pattern = "";

    reg_expect(ADDR_LANES, 0, "LANES");
    for (int offset = -3; offset <= 8; offset++) begin
      readback_meet_trial(offset, 'h0100 + offset + 3, dropped_total, taken);
      offsets.push_back(offset);
      outcome.push_back(taken);
      verdict = taken ? "taken" : "dropped";
      pattern = {pattern, $sformatf(" %0d:%s", offset, verdict)};
    end
    $display("read judged against the leave after a ready in cycle P, by cycles after P:%s",
             pattern);

    // Dropped while nothing can leave, taken once room was made, one change
    foreach (offsets[i]) begin
      if (offsets[i] < 0 && outcome[i])
        tb_fail($sformatf(
                "a read judged %0d cycle(s) before the ready found room in a full queue (%s)",
                -offsets[i],
                pattern
                ));
      if (outcome[i] && first_taken < 0) first_taken = i;
      if (!outcome[i] && first_taken >= 0)
        tb_fail($sformatf("a read was dropped after an earlier one was taken (%s)", pattern));
    end
    if (first_taken <= 0 || !outcome[$])
      tb_fail($sformatf("the leave from the full queue is not inside the sweep (%s)", pattern));
    $display("block leaves the full queue in cycle P + %0d or P + %0d, both judged by a read",
             offsets[first_taken-1], offsets[first_taken]);

    reg_write(ADDR_HIT_LIMIT, 0);
    sb.gen.push_directed(region_set(14, 30, 3));
    send_trigger('hA1);
    sb.gen.occupancy = 1e-4;
    send_triggers(4, 3, 20);
    finish_checks();
  endtask

  // REGISTER WRITE MEETING A WAIT IN PROGRESS
  // SERVICE_PERIOD. A read-back block waits behind a data backlog on one
  // lane. The lane is held, so the count of data blocks dealt since the
  // last read-back block stands still, while SERVICE_PERIOD is lowered.
  // The count is the data taken since then plus the held framer. With
  // relative set, the new value is the count plus the given period.
  task automatic service_write_trial(int held_after, int period_given, bit relative);
    /*verilator no_inline_task*/
    sby_tb_hit_set big;
    int period;
    int gap;
    int expected;
    int value;
    int first_readback;
    int data_start;
    int data_held;
    int id;
    int count;
    longint start;

    reg_write(ADDR_SERVICE_PERIOD, 40);
    wait_quiet(100);
    reg_read(ADDR_CHIP_ID_CODE, value);
    first_readback = reasm.readback_gap.size();
    data_start = reasm.data_seen;

    big = sb.gen.random_hits(1e-2);
    if (model_bits(RESET_FORMAT, 'h91, big) < 120 * 63) tb_fail("the backlog event is too small");
    sb.gen.push_directed(big);
    send_trigger('h91);
    wait_data_blocks(data_start + 2, "backlog event");
    id = sb.next_read_id;
    cmd_read(ADDR_FORMAT);
    wait_data_blocks(data_start + held_after, "backlog event");
    hold_lanes(1);
    wait_cycles(40);
    data_held = reasm.data_seen;
    count = data_held - data_start + FRAMER_BLOCKS;
    period = relative ? count + period_given : period_given;
    reg_write(ADDR_SERVICE_PERIOD, period);
    wait_cycles(20);
    if (reasm.data_seen != data_held) tb_fail("a data block left a held lane");
    if (reasm.readback_gap.size() != first_readback)
      tb_fail("the read-back block left before the SERVICE_PERIOD write");

    ser_hold = 0;
    start = cycle;
    while (reasm.readback_gap.size() == first_readback) begin
      @(negedge i_clk);
      if (cycle - start > 20_000) tb_fail("the waiting read-back block never left");
    end
    drain();
    if (!sb.read_value.exists(id)) tb_fail("the waiting read got no read-back block");
    gap = reasm.readback_gap[first_readback];
    expected = (count >= period) ? count : period;
    $display(
        "SERVICE_PERIOD 40 to %0d with %0d data blocks dealt: read-back after %0d, expected %0d",
        period, count, gap, expected);
    if (gap != expected)
      tb_fail($sformatf(
              "SERVICE_PERIOD lowered from 40 to %0d with %0d data blocks counted: read-back block after %0d data blocks, expected %0d",
              period,
              count,
              gap,
              expected
              ));
  endtask

  // COL_TIMEOUT. Ccol 10 holds its status answer until answer_at cycles
  // after its probe, and the write makes the new value hold from write_at
  // cycles after the probe. A silent column is aborted no earlier than the
  // bound and at most three cycles after it, as in top_col_timeout_max.
  task automatic timeout_write_trial(int old_timeout, int new_timeout, int write_at, int answer_at,
                                     ref int timeouts, ref int indices[$], ref bit expect_cut[$],
                                     ref string summary);
    /*verilator no_inline_task*/
    sby_tb_hit_set hits;
    int index;
    int idle;
    int counted;
    bit cut;
    longint previous_probe;
    longint previous_abort;
    longint probe;
    longint start;
    longint applied;
    longint bound;

    reg_write(ADDR_COL_TIMEOUT, old_timeout);
    hits = region_set(10, 20, 4);
    merge(hits, region_set(11, 5, 3));
    merge(hits, region_set(30, 100, 2));
    previous_probe = probe_cycle[9];
    previous_abort = abort_cycle[9];
    send_stalled_trigger(STALL_STATUS, 10, answer_at - 2, hits, 'h40 + indices.size(), index);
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
      tb_fail(
          $sformatf(
          "COL_TIMEOUT write lands in cycle %0d, expected %0d", applied, probe + longint'(write_at)
          ));
    wait_cycles(answer_at + 40);
    drain();
    stall_kind = STALL_NONE;
    counter_delta(ADDR_COL_TIMEOUTS, timeouts, counted);

    // The answer is taken unless the bound in force runs out first
    if (answer_at <= old_timeout && answer_at < write_at) cut = 0;
    else if (answer_at <= new_timeout) cut = (write_at > old_timeout);
    else cut = 1;
    bound = probe + ((write_at > old_timeout) ? longint'(old_timeout) : longint'(new_timeout));
    if (bound < applied && write_at <= old_timeout) bound = applied;
    summary = {
      summary,
      $sformatf(
          " [%0d to %0d at probe + %0d, answer at + %0d: abort %0d, COL_TIMEOUTS +%0d]",
          old_timeout,
          new_timeout,
          write_at,
          answer_at,
          (abort_cycle[9] != previous_abort) ? abort_cycle[9] - probe : -1,
          counted
      )
    };
    if (counted != int'(cut))
      tb_fail($sformatf("COL_TIMEOUTS +%0d, expected +%0d:%s", counted, cut, summary));
    if (cut && (abort_cycle[9] == previous_abort || abort_cycle[9] < bound ||
                abort_cycle[9] > bound + longint'(COUNT_WINDOW)))
      tb_fail($sformatf(
              "ccol 10 aborted in cycle probe + %0d, expected probe + %0d to + %0d:%s",
              abort_cycle[9] - probe,
              bound - probe,
              bound - probe + longint'(COUNT_WINDOW),
              summary
              ));
    if (!cut && abort_cycle[9] != previous_abort)
      tb_fail($sformatf("ccol 10 aborted although its answer came in time:%s", summary));
    indices.push_back(index);
    expect_cut.push_back(cut);
  endtask

  // EOC_WATERMARK. The builder is held in an event that fills group 0, so
  // the column read of the next event waits for free slots. Lowering the
  // watermark to zero must let the read go at once.
  task automatic watermark_write_trial(output int held_index, output int waiting_index);
    /*verilator no_inline_task*/
    sby_tb_hit_set hits;
    longint previous_read;
    longint start;
    longint applied;

    hold_lanes(1);
    wait_cycles(8);
    hits = region_set(1, 0, 110);
    merge(hits, region_set(2, 0, 110));
    merge(hits, region_set(3, 0, 110));
    held_index = sb.accepted.size();
    sb.gen.push_directed(hits);
    send_trigger('h51);
    hits = region_set(4, 50, 3);
    merge(hits, region_set(30, 10, 2));
    waiting_index = held_index + 1;
    sb.gen.push_directed(hits);
    send_trigger('h52);
    wait_cmds();
    previous_read = read_cycle[3];

    // Ccol 3 has been read, so the group holds its regions
    start = cycle;
    while (read_cycle[2] < sb.accepted[held_index].accept_cycle || cycle - read_cycle[2] < 300) begin
      @(negedge i_clk);
      if (cycle - start > 3000) tb_fail("ccol 3 was never read");
    end
    if (read_cycle[3] != previous_read)
      tb_fail("ccol 4 was read although group 0 holds more than 300 regions");
    if (probe_cycle[3] < sb.accepted[waiting_index].accept_cycle)
      tb_fail("ccol 4 was not probed for the waiting event");

    cmd_write(ADDR_EOC_WATERMARK, 0);
    wait_cmds();
    applied = sb.value_from[ADDR_EOC_WATERMARK][$];
    wait_cycles(10);
    $display("EOC_WATERMARK 0 from cycle %0d: ccol 4 read in cycle %0d, %0d cycles after its probe",
             applied, read_cycle[3], read_cycle[3] - probe_cycle[3]);
    if (read_cycle[3] == previous_read || read_cycle[3] < applied ||
        read_cycle[3] > applied + longint'(COUNT_WINDOW))
      tb_fail($sformatf(
              "EOC_WATERMARK 0 holds from cycle %0d, and the waiting read of ccol 4 went in cycle %0d",
              applied,
              read_cycle[3] == previous_read ? -1 : read_cycle[3]
              ));
    ser_hold = 0;
    drain();
    reg_write(ADDR_EOC_WATERMARK, 192);
  endtask

  task automatic test_write_meets_wait();
    /*verilator no_inline_task*/
    int timeouts = 0;
    int indices[$];
    bit expect_cut[$];
    int held_index;
    int waiting_index;
    string summary = "";

    // SERVICE_PERIOD lowered above and below the count, and to one less,
    // equal to and one more than the count
    service_write_trial(8, 25, 1'b0);
    service_write_trial(20, 5, 1'b0);
    for (int delta = -1; delta <= 1; delta++) service_write_trial(12, delta, 1'b1);
    reg_write(ADDR_SERVICE_PERIOD, 8);

    // COL_TIMEOUT lowered below the elapsed wait, lowered above it, raised
    timeout_write_trial(100, 20, 40, 80, timeouts, indices, expect_cut, summary);
    timeout_write_trial(100, 50, 20, 80, timeouts, indices, expect_cut, summary);
    timeout_write_trial(40, 100, 20, 60, timeouts, indices, expect_cut, summary);

    // Lowered to 30, landing from 3 cycles before to 3 cycles after the
    // cycle in which the wait reaches 30
    for (int write_at = 27; write_at <= 33; write_at++)
      timeout_write_trial(100, 30, write_at, 70, timeouts, indices, expect_cut, summary);
    $display("COL_TIMEOUT written while ccol 10 waits:%s", summary);
    reg_write(ADDR_COL_TIMEOUT, 32);

    // EOC_WATERMARK lowered while a read waits for free slots
    watermark_write_trial(held_index, waiting_index);

    sb.gen.occupancy = 1e-4;
    send_triggers(4, 3, 20);
    finish_checks(0);
    reg_expect(ADDR_COL_ERRORS, 0, "COL_ERRORS");
    reg_expect(ADDR_EOC_OVERFLOW, 0, "EOC_OVERFLOW");

    // A cut column loses its regions, the others keep theirs
    foreach (indices[i]) begin
      if (sb.event_truncated[indices[i]] != expect_cut[i])
        tb_fail($sformatf(
                "COL_TIMEOUT trial %0d: truncated %0d, expected %0d",
                i,
                sb.event_truncated[indices[i]],
                expect_cut[i]
                ));
      if (expect_cut[i] && ccol_regions(indices[i], 10) != 0)
        tb_fail($sformatf("COL_TIMEOUT trial %0d: the aborted ccol 10 sent regions", i));
      if (ccol_regions(indices[i], 11) != 3 || ccol_regions(indices[i], 30) != 2)
        tb_fail($sformatf("COL_TIMEOUT trial %0d: ccol 11 or 30 lost regions", i));
      if (!expect_cut[i] && ccol_regions(indices[i], 10) != 4)
        tb_fail($sformatf("COL_TIMEOUT trial %0d: ccol 10 lost regions", i));
    end
    if (sb.event_truncated[held_index] || sb.event_truncated[waiting_index])
      tb_fail("an event of the watermark trial is truncated");
  endtask

  // IN_FLIGHT READ MEETING A STROBE OR A RETIREMENT
  // Strobes. The oldest trigger's status answer on ccol 20 is held, so
  // nothing retires. Each trial sends one trigger and one read of IN_FLIGHT
  // sampling d cycles after its strobe. The read and the trigger share the
  // command port, so d = -3 to 1 cannot be reached.
  task automatic strobe_window_trials(ref string summary);
    /*verilator no_inline_task*/
    int offsets[] = '{-7, -6, -5, -4, 2, 3, 4, 5, 6, 7};
    int ids[$];
    longint sampled[$];
    longint strobes[$];
    int first;
    int in_flight;
    int value;
    longint start;

    next_cycle();
    first = sb.accepted.size();
    hold_status_use = first;
    hold_status_ccol = 20;
    hold_status_until = cycle + 240;
    send_trigger('hB0);
    send_trigger('hB1);
    wait_cmds();
    foreach (offsets[i]) begin
      align_commands(start);
      ids.push_back(sb.next_read_id);
      if (offsets[i] < 0) begin
        cmd_read(ADDR_IN_FLIGHT);
        cmd_idle(-offsets[i] - 4);
        send_trigger('hB2 + i);
        sampled.push_back(start + 4);
        strobes.push_back(start + 4 - longint'(offsets[i]));
      end else begin
        send_trigger('hB2 + i);
        cmd_idle(offsets[i] - 2);
        cmd_read(ADDR_IN_FLIGHT);
        strobes.push_back(start + 5);
        sampled.push_back(start + 5 + longint'(offsets[i]));
      end
      wait_cmds();
    end
    wait_cycles(4);
    if (cycle + 4 >= hold_status_until) tb_fail("the strobe trials outlasted the held answer");
    hold_status_use = -1;
    if (sb.accepted.size() != first + 2 + offsets.size())
      tb_fail("not every trigger of the strobe trials was accepted");

    foreach (ids[i]) begin
      if (sb.accepted[first+2+i].accept_cycle != strobes[i])
        tb_fail($sformatf(
                "strobe in cycle %0d, expected %0d", sb.accepted[first+2+i].accept_cycle, strobes[i]
                ));
      if (sb.read_cmd_cycle[ids[i]] + 1 != sampled[i])
        tb_fail($sformatf(
                "IN_FLIGHT read samples in cycle %0d, expected %0d",
                sb.read_cmd_cycle[ids[i]] + 1,
                sampled[i]
                ));
      // In flight before this strobe, with every earlier strobe settled
      in_flight = 0;
      for (int k = first; k < sb.accepted.size(); k++) begin
        if (sb.accepted[k].accept_cycle < strobes[i]) in_flight++;
        if (sb.accepted[k].accept_cycle != strobes[i] &&
            sb.accepted[k].accept_cycle <= sampled[i] &&
            sb.accepted[k].accept_cycle > sampled[i] - 1 - longint'(COUNT_WINDOW))
          tb_fail($sformatf("read %0d samples inside the window of another strobe", i));
      end
      wait_read_value(ids[i], "IN_FLIGHT near a strobe");
      value   = sb.read_value[ids[i]];
      summary = {summary, $sformatf(" %0d:%0d/%0d", offsets[i], value, in_flight)};
      if (offsets[i] < 0 && value != in_flight)
        tb_fail($sformatf(
                "IN_FLIGHT reads %0d %0d cycle(s) before a strobe, %0d in flight",
                value,
                -offsets[i],
                in_flight
                ));
      if (offsets[i] >= 0 && offsets[i] <= COUNT_WINDOW && value != in_flight && value != in_flight + 1)
        tb_fail($sformatf(
                "IN_FLIGHT reads %0d %0d cycle(s) after a strobe, %0d or %0d allowed",
                value,
                offsets[i],
                in_flight,
                in_flight + 1
                ));
      if (offsets[i] > COUNT_WINDOW && value != in_flight + 1)
        tb_fail($sformatf(
                "IN_FLIGHT reads %0d %0d cycles after a strobe, %0d in flight",
                value,
                offsets[i],
                in_flight + 1
                ));
    end
    drain();
  endtask

  // Retirements. The oldest of 64 triggers is held by its answer on ccol 20
  // until cycle A, and the second by its answer on ccol 40 until about
  // A + 45, so exactly one retirement falls between. Its cycle is not seen
  // at the ports. It is found with a 65th trigger: with 64 in flight, one
  // decided in the cycle of the retirement is refused and one decided a
  // cycle later is accepted. Reads of IN_FLIGHT sample every third cycle
  // from A + first_read to A + 42.
  localparam int HELD_ANSWER = 200;  // cycle A, counted from the cycle before the first symbol
  localparam int SECOND_ANSWER = 45;  // second oldest answers about this long after A
  localparam int LAST_READ = 42;
  localparam int NO_TRIGGER = -1000;

  longint ccol20_answer = -1;  // first status answer on ccol 20 since the trial began

  always @(posedge tb_top.smp)
    if (tb_top.rst_n && tb_top.col_stat_valid[19] && ccol20_answer < 0)
      ccol20_answer = cycle;

  task automatic retire_trial(int decided, int first_read, ref int ids[$], ref int offsets[$],
                              output int outcome);
    /*verilator no_inline_task*/
    int first;
    int first_outcome;
    int first_id;
    int reads = 0;
    longint start;
    longint base;
    longint answer;
    longint next_free;

    // Same phase of the lanes in every trial
    align_commands(start);
    base = start + (4 - start % 4) % 4;
    cmd_idle(int'(base - start));
    answer = base + longint'(HELD_ANSWER);
    ccol20_answer = -1;
    first = sb.accepted.size();
    first_outcome = sb.trigger_outcome.size();
    hold_status_use = first;
    hold_status_ccol = 20;
    hold_status_until = answer;
    stall_kind = STALL_STATUS;
    stall_use = first + 1;
    stall_ccol = 40;
    stall_cycles = HELD_ANSWER + SECOND_ANSWER - 12;  // its probe comes about 10 cycles in
    for (int i = 0; i < TRIGGERS_IN_FLIGHT; i++) send_trigger(i);
    next_free = base + 3 * TRIGGERS_IN_FLIGHT + 1;

    outcome   = -1;
    if (decided != NO_TRIGGER) begin
      if (answer + longint'(decided) - 3 < next_free)
        tb_fail($sformatf("a 65th trigger cannot be decided in cycle A + %0d", decided));
      cmd_idle(int'(answer + longint'(decided) - 3 - next_free));
      send_trigger('hC0);
    end else begin
      if (answer + longint'(first_read) - 3 < next_free)
        tb_fail($sformatf("a read cannot sample in cycle A + %0d", first_read));
      cmd_idle(int'(answer + longint'(first_read) - 3 - next_free));
      first_id = sb.next_read_id;
      for (int r = first_read; r <= LAST_READ; r += 3) begin
        ids.push_back(first_id + reads);
        offsets.push_back(r);
        cmd_read(ADDR_IN_FLIGHT);
        reads++;
      end
    end
    wait_cmds();
    wait_cycles(SECOND_ANSWER + 10);
    if (ccol20_answer != answer)
      tb_fail($sformatf("held answer on ccol 20 in cycle %0d, expected %0d", ccol20_answer, answer
              ));
    if (sb.trigger_outcome.size() != first_outcome + TRIGGERS_IN_FLIGHT + int'(decided != NO_TRIGGER))
      tb_fail("not every trigger was decoded");
    for (int i = 0; i < TRIGGERS_IN_FLIGHT; i++)
      if (sb.trigger_outcome[first_outcome+i] != 1)
        tb_fail($sformatf("trigger %0d of 64 refused", i));
    if (decided != NO_TRIGGER) outcome = sb.trigger_outcome[first_outcome+TRIGGERS_IN_FLIGHT];
    for (int i = ids.size() - reads; i < ids.size(); i++)
      if (sb.read_cmd_cycle[ids[i]] + 1 != answer + longint'(offsets[i]))
        tb_fail($sformatf(
                "IN_FLIGHT read samples in cycle A + %0d, expected A + %0d",
                sb.read_cmd_cycle[ids[i]] + 1 - answer,
                offsets[i]
                ));
    hold_status_use = -1;
    drain();
    stall_kind = STALL_NONE;
  endtask

  task automatic test_in_flight_meets_trigger();
    /*verilator no_inline_task*/
    int ids[$];
    int offsets[$];
    int value_at[int];
    int outcome;
    int first_new = NO_TRIGGER;
    int retired = NO_TRIGGER;
    int first_decided;
    bit accepted_seen = 0;
    string verdict;
    string summary = "";

    reg_write(ADDR_LANES, 2);
    reg_write(ADDR_COL_TIMEOUT, 255);
    reg_write(ADDR_SERVICE_PERIOD, 1);

    strobe_window_trials(summary);
    $display("IN_FLIGHT by cycles after a strobe (read, in flight before the strobe):%s", summary);

    // IN_FLIGHT around the retirement, every cycle from A - 2
    for (int k = 0; k < 3; k++) retire_trial(NO_TRIGGER, -2 + k, ids, offsets, outcome);
    foreach (ids[i]) begin
      wait_read_value(ids[i], "IN_FLIGHT near a retirement");
      value_at[offsets[i]] = sb.read_value[ids[i]];
    end
    summary = "";
    for (int r = -2; r <= LAST_READ; r++) begin
      if (!value_at.exists(r)) tb_fail($sformatf("no IN_FLIGHT read sampled in cycle A + %0d", r));
      summary = {summary, $sformatf(" %0d:%0d", r, value_at[r])};
      if (value_at[r] != TRIGGERS_IN_FLIGHT && value_at[r] != TRIGGERS_IN_FLIGHT - 1)
        tb_fail($sformatf("IN_FLIGHT reads %0d with 64 in flight and one retiring", value_at[r]));
      if (value_at[r] == TRIGGERS_IN_FLIGHT - 1 && first_new == NO_TRIGGER) first_new = r;
      if (value_at[r] == TRIGGERS_IN_FLIGHT && first_new != NO_TRIGGER)
        tb_fail($sformatf("IN_FLIGHT went back to 64 after a retirement:%s", summary));
    end
    $display("IN_FLIGHT by cycles after the held answer A:%s", summary);
    if (first_new == NO_TRIGGER) tb_fail("IN_FLIGHT never showed the retirement");

    // Retirement cycle from the 65th trigger
    summary = "";
    first_decided = (first_new - 5 < -4) ? -4 : first_new - 5;
    for (int d = first_decided; d <= first_new + 1; d++) begin
      retire_trial(d, 0, ids, offsets, outcome);
      verdict = (outcome != 0) ? "accepted" : "refused";
      summary = {summary, $sformatf(" %0d:%s", d, verdict)};
      if (outcome == 0 && accepted_seen)
        tb_fail($sformatf("65th trigger refused after an earlier one was accepted:%s", summary));
      if (outcome == 0) retired = d;
      if (outcome == 1) accepted_seen = 1;
    end
    $display("65th trigger by decision cycle after A:%s", summary);
    if (retired == NO_TRIGGER || !accepted_seen)
      tb_fail($sformatf("the retirement is not inside the decision sweep:%s", summary));
    $display("retirement in cycle A + %0d, IN_FLIGHT first reads 63 in cycle A + %0d", retired,
             first_new);

    // Either value inside the window, the settled one outside it
    for (int r = -2; r <= LAST_READ; r++) begin
      if (r < retired && value_at[r] != TRIGGERS_IN_FLIGHT)
        tb_fail($sformatf(
                "IN_FLIGHT reads %0d in cycle A + %0d, before the retirement in A + %0d",
                value_at[r],
                r,
                retired
                ));
      if (r > retired + COUNT_WINDOW && value_at[r] != TRIGGERS_IN_FLIGHT - 1)
        tb_fail($sformatf(
                "IN_FLIGHT reads %0d in cycle A + %0d, more than %0d cycles after the retirement in A + %0d",
                value_at[r],
                r,
                COUNT_WINDOW,
                retired
                ));
    end
    if (!value_at.exists(retired) || !value_at.exists(retired + COUNT_WINDOW))
      tb_fail("the reads do not cover the window of the retirement");

    reg_write(ADDR_SERVICE_PERIOD, 8);
    reg_write(ADDR_COL_TIMEOUT, 32);
    sb.gen.occupancy = 1e-4;
    send_triggers(4, 3, 20);
    finish_checks();
  endtask

  task automatic run_meet_test(string name, output bit found);
    /*verilator no_inline_task*/
    found = 1;
    case (name)
      "readback_full_meet": test_readback_full_meet();
      "write_meets_wait": test_write_meets_wait();
      "in_flight_meets_trigger": test_in_flight_meets_trigger();
      default: run_meet_exact_test(name, found);
    endcase
  endtask
