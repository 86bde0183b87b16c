  // CLEAR AND STROBE AT THE PORTS
  longint strobe_clear_cycles = 0;  // cycles with o_mat_trig and o_mat_clear together
  longint clear_strobes = 0;  // cycles with o_mat_clear outside reset

  always @(posedge tb_top.smp) begin
    if (tb_top.rst_n && tb_top.mat_clear) begin
      clear_strobes++;
      if (tb_top.mat_trig) strobe_clear_cycles++;
    end
  end

  // STATUS ANSWER AND BEAT ON ONE COLUMN
  longint answer_beat_cycles = 0;  // cycles with a status answer and a beat on the same column

  always @(posedge tb_top.smp) begin
    if (tb_top.rst_n && (tb_top.col_stat_valid & tb_top.col_beat_valid) != '0) answer_beat_cycles++;
  end

  // HELPERS
  task automatic wait_read_value(int id, string what);
    /*verilator no_inline_task*/
    longint start = cycle;
    while (!sb.read_value.exists(
        id
    )) begin
      @(negedge i_clk);
      if (cycle - start > 20_000) tb_fail($sformatf("no read-back block for %s", what));
    end
  endtask

  task automatic expect_read_value(int id, int expected, string what);
    /*verilator no_inline_task*/
    wait_read_value(id, what);
    if (sb.read_value[id] != expected)
      tb_fail($sformatf("%s reads 0x%04h, expected 0x%04h", what, sb.read_value[id], expected));
  endtask

  // Commands pushed here start in the next cycle, so the last symbol of the
  // first command lands a known number of cycles later.
  task automatic align_commands(output longint now);
    /*verilator no_inline_task*/
    wait_cmds();
    #1;
    now = cycle;
  endtask

  // The decoded regions are the first regions of the event in stream order
  function automatic bit is_prefix(int index);
    /*verilator no_inline_task*/
    sby_tb_region_t region;
    sby_tb_trigger  trig = sb.accepted[index];
    if (sb.event_regions[index] > trig.regions.size()) return 0;
    for (int r = 0; r < sb.event_regions[index]; r++) begin
      sby_dec_get_region(index, r, region.ccol, region.qrow, region.hitmap, region.tot);
      if (region.ccol != trig.regions[r].ccol || region.qrow != trig.regions[r].qrow ||
          region.hitmap != trig.regions[r].hitmap)
        return 0;
    end
    return 1;
  endfunction

  // Format of the stream that starts with the given event, -1 if none does
  function automatic int stream_format_of(int index);
    /*verilator no_inline_task*/
    int block = 0;
    foreach (sb.stream_first[s]) begin
      if (sb.stream_first[s] == index) return int'(sb.block_format[block]);
      block += sb.stream_blocks[s];
    end
    return -1;
  endfunction

  // WRITE AND READ OF ONE ADDRESS BACK TO BACK
  // Every configuration register gets a read, a write, a read, two writes
  // and a read, with no idle symbol between the commands.
  task automatic test_write_read_back_to_back();
    /*verilator no_inline_task*/
    int addrs[] = '{
        ADDR_FORMAT,
        ADDR_LANES,
        ADDR_EVENTS_PER_STREAM,
        ADDR_HIT_LIMIT,
        ADDR_COL_TIMEOUT,
        ADDR_EOC_WATERMARK,
        ADDR_SERVICE_PERIOD,
        ADDR_POWER
    };
    int reset_values[] = '{'h0002, 0, 16, 0, 32, 192, 8, 1};
    int first_values[] = '{'h03, 1, 5, 'h1234, 100, 300, 20, 0};
    int middle_values[] = '{'h1D, 3, 'h0101, 7, 2, 600, 0, 1};
    int last_values[] = '{'h0B, 1, 9, 'h0FFF, 77, 250, 5, 0};
    int expected[3];
    int first_id;
    int accepted;
    string what;

    foreach (addrs[i]) begin
      expected[0] = reset_values[i];
      expected[1] = sby_tb_scoreboard::clamp(addrs[i], first_values[i]);
      expected[2] = sby_tb_scoreboard::clamp(addrs[i], last_values[i]);
      first_id = sb.next_read_id;
      cmd_read(addrs[i]);
      cmd_write(addrs[i], first_values[i]);
      cmd_read(addrs[i]);
      cmd_write(addrs[i], middle_values[i]);
      cmd_write(addrs[i], last_values[i]);
      cmd_read(addrs[i]);
      wait_cmds();
      if (sb.next_read_id != first_id + 3)
        tb_fail($sformatf("reads of 0x%02h were not all decoded", addrs[i]));
      for (int k = 0; k < 3; k++) begin
        what = $sformatf("register 0x%02h, read %0d of the back-to-back sequence", addrs[i], k);
        expect_read_value(first_id + k, expected[k], what);
      end
    end

    // Traffic under the last values
    sb.gen.occupancy = 1e-4;
    send_triggers(8, 3, 30);
    drain();

    // Counter and read-only registers
    accepted = sb.accepted.size();
    first_id = sb.next_read_id;
    cmd_read(ADDR_TRIG_ACCEPTED);
    cmd_write(ADDR_TRIG_ACCEPTED, 'h5555);
    cmd_read(ADDR_TRIG_ACCEPTED);
    cmd_write(ADDR_IN_FLIGHT, 'h0005);
    cmd_read(ADDR_IN_FLIGHT);
    cmd_write(ADDR_CHIP_ID_CODE, 'h1234);
    cmd_read(ADDR_CHIP_ID_CODE);
    wait_cmds();
    expect_read_value(first_id, accepted, "TRIG_ACCEPTED read just before its write");
    expect_read_value(first_id + 1, 0, "TRIG_ACCEPTED read just after its write");
    expect_read_value(first_id + 2, 0, "IN_FLIGHT read just after a write to it");
    expect_read_value(first_id + 3, 'h5B01, "CHIP_ID_CODE read just after a write to it");

    // Writes that land while the read-back blocks of the same registers wait.
    // The first reads fill the framers of the held lanes, so the last two
    // blocks wait in the read-back queue.
    send_triggers(3, 3, 30);
    drain();
    ser_hold = 1;
    wait_cycles(8);
    for (int i = 0; i < 2 * reasm.active_lanes; i++) cmd_read(ADDR_CHIP_ID_CODE);
    wait_cmds();
    first_id = sb.next_read_id;
    cmd_read(ADDR_COL_TIMEOUT);
    cmd_write(ADDR_COL_TIMEOUT, 90);
    cmd_read(ADDR_TRIG_ACCEPTED);
    cmd_write(ADDR_TRIG_ACCEPTED, 0);
    wait_cmds();
    wait_cycles(100);
    ser_hold = 0;
    expect_read_value(first_id, 77, "COL_TIMEOUT read-back held across a write");
    expect_read_value(first_id + 1, sb.accepted.size() - accepted,
                      "TRIG_ACCEPTED read-back held across a write");
    reg_expect(ADDR_COL_TIMEOUT, 90, "COL_TIMEOUT after the held read-back");

    foreach (addrs[i]) reg_write(addrs[i], reset_values[i]);
    send_triggers(4, 3, 30);
    finish_checks();
  endtask

  // CLEAR MEETING TRIGGERS, COLUMN ANSWERS AND REGISTER ACCESS
  task automatic test_clear_meets();
    /*verilator no_inline_task*/
    sby_tb_hit_set hits;
    int before_clear[4];
    int after_clear[4];
    int during_readout[$];
    int delays[] = '{4, 5, 6, 7, 8, 9, 10, 12, 14, 17, 20, 24, 30, 40};
    int errors = 0;
    int timeouts = 0;
    int delta;
    int first_id;
    int accepted;
    longint coincident;
    longint sweep_start;
    string summary = "";

    // Trigger, then a clear 0 to 3 cycles after its last symbol
    sweep_start = strobe_clear_cycles;
    foreach (before_clear[gap]) begin
      hits = region_set(9, 30, 4);
      merge(hits, region_set(20, 100, 3));
      merge(hits, region_set(44, 5, 2));
      before_clear[gap] = sb.accepted.size();
      coincident = strobe_clear_cycles;
      sb.gen.push_directed(hits);
      send_trigger('h10 + gap);
      cmd_idle(gap);
      cmd_clear();
      wait_cmds();
      drain();
      summary = {summary, $sformatf(" %0d:%0d", gap, strobe_clear_cycles - coincident)};
      counter_delta(ADDR_COL_ERRORS, errors, delta);
      if (delta != 0)
        tb_fail($sformatf("COL_ERRORS +%0d for a clear %0d cycles after a trigger", delta, gap));
    end
    $display("clear after a trigger, cycles with strobe and clear together per gap:%s", summary);

    // The specification fixes the strobe cycle but not the clear cycle, so
    // the sweep must have put the two in one cycle at least once.
    if (strobe_clear_cycles == sweep_start)
      tb_fail("no clear 0 to 3 cycles after a trigger came in the cycle of its strobe");

    // Clear, then a trigger 0 to 3 cycles after it
    foreach (after_clear[gap]) begin
      hits = region_set(10, 60, 3);
      merge(hits, region_set(29, 0, 2));
      after_clear[gap] = sb.accepted.size();
      sb.gen.push_directed(hits);
      cmd_clear();
      cmd_idle(gap);
      send_trigger('h20 + gap);
      wait_cmds();
      drain();
    end

    // Clear while status answers and beats of one event arrive
    foreach (delays[i]) begin
      hits = region_set(7, 0, 60);
      merge(hits, region_set(8, 70, 5));
      merge(hits, region_set(27, 10, 4));
      during_readout.push_back(sb.accepted.size());
      sb.gen.push_directed(hits);
      send_trigger('h30 + i);
      cmd_idle(delays[i]);
      cmd_clear();
      wait_cmds();
      drain();
      counter_delta(ADDR_COL_ERRORS, errors, delta);
      if (delta != 0)
        tb_fail($sformatf(
                "COL_ERRORS +%0d for a clear %0d cycles after a trigger, during its readout",
                delta,
                delays[i]
                ));
    end
    reg_read(ADDR_COL_TIMEOUTS, timeouts);
    $display("COL_TIMEOUTS after %0d clears during a readout: %0d", delays.size(), timeouts);

    // Register access on both sides of a clear, on an idle chip and with a backlog
    reg_write(ADDR_SERVICE_PERIOD, 12);
    for (int backlog = 0; backlog < 2; backlog++) begin
      if (backlog != 0) begin
        ser_hold = 1;
        sb.gen.occupancy = 1e-3;
        send_triggers(20, 3, 6);
        wait_cycles(200);
      end
      accepted = sb.accepted.size();
      first_id = sb.next_read_id;
      cmd_write(ADDR_COL_TIMEOUT, 60 + backlog);
      cmd_read(ADDR_SERVICE_PERIOD);
      cmd_clear();
      cmd_read(ADDR_COL_TIMEOUT);
      cmd_read(ADDR_TRIG_ACCEPTED);
      cmd_write(ADDR_EOC_WATERMARK, 222 + backlog);
      cmd_read(ADDR_EOC_WATERMARK);
      wait_cmds();
      wait_cycles(50);
      ser_hold = 0;
      expect_read_value(first_id, 12, "SERVICE_PERIOD read just before a clear");
      expect_read_value(first_id + 1, 60 + backlog, "COL_TIMEOUT written before a clear");
      expect_read_value(first_id + 2, accepted, "TRIG_ACCEPTED read just after a clear");
      expect_read_value(first_id + 3, 222 + backlog, "EOC_WATERMARK written just after a clear");
      drain();
    end
    reg_write(ADDR_SERVICE_PERIOD, 8);
    reg_write(ADDR_COL_TIMEOUT, 32);
    reg_write(ADDR_EOC_WATERMARK, 192);
    sb.gen.occupancy = 1e-4;
    send_triggers(6, 3, 30);
    finish_checks(0);
    reg_expect(ADDR_COL_ERRORS, 0, "COL_ERRORS after every clear");

    foreach (before_clear[gap])
      if (!sb.event_truncated[before_clear[gap]] || sb.event_regions[before_clear[gap]] != 0)
        tb_fail($sformatf(
                "trigger %0d cycle(s) before a clear: %0d regions, truncated %0d, expected its tag and the marker",
                gap,
                sb.event_regions[before_clear[gap]],
                sb.event_truncated[before_clear[gap]]
                ));
    foreach (after_clear[gap])
      if (sb.event_truncated[after_clear[gap]] ||
          sb.event_regions[after_clear[gap]] != sb.accepted[after_clear[gap]].regions.size())
        tb_fail($sformatf(
                "trigger %0d cycle(s) after a clear: %0d of %0d regions, truncated %0d",
                gap,
                sb.event_regions[after_clear[gap]],
                sb.accepted[after_clear[gap]].regions.size(),
                sb.event_truncated[after_clear[gap]]
                ));
    summary = "";
    foreach (during_readout[i]) begin
      summary = {summary, $sformatf(" %0d:%0d", delays[i], sb.event_regions[during_readout[i]])};
      if (!sb.event_truncated[during_readout[i]])
        tb_fail($sformatf("clear %0d cycles into a readout left the event whole", delays[i]));
      if (!is_prefix(during_readout[i]))
        tb_fail($sformatf(
                "clear %0d cycles into a readout: the regions sent are not the first of the event",
                delays[i]
                ));
    end
    $display("regions kept per clear delay during the readout:%s", summary);
    $display("o_mat_clear strobes %0d, %0d of them with o_mat_trig", clear_strobes,
             strobe_clear_cycles);
  endtask

  // CLEAR WITH 64 TRIGGERS IN FLIGHT
  // The serializers hold an event far larger than the back end, so no ITAG
  // retires. Every event still leaves through the builder after a clear, so
  // the clear frees no ITAG and triggers right after it are refused.
  task automatic test_clear_table_full();
    /*verilator no_inline_task*/
    sby_tb_hit_set big;
    int first_outcome;
    int first_index;
    int after_index;
    int refused_tags[] = '{'hE0, 'hE1};

    ser_hold = 1;
    wait_cycles(8);
    big = sb.gen.random_hits(1e-2);
    if (model_bits(RESET_FORMAT, 0, big) < 10_000) tb_fail("the first event is too small");
    first_index   = sb.accepted.size();
    first_outcome = sb.trigger_outcome.size();
    sb.gen.push_directed(big);
    for (int i = 1; i < TRIGGERS_IN_FLIGHT; i++) sb.gen.push_directed(sb.gen.random_hits(1e-4));
    for (int i = 0; i < TRIGGERS_IN_FLIGHT; i++) send_trigger(i);
    wait_cmds();
    wait_cycles(300);

    cmd_clear();
    send_trigger(refused_tags[0]);
    cmd_idle(2);
    send_trigger(refused_tags[1]);
    wait_cmds();
    wait_cycles(200);
    if (sb.trigger_outcome.size() != first_outcome + TRIGGERS_IN_FLIGHT + 2)
      tb_fail("not every trigger was decoded");
    for (int i = 0; i < TRIGGERS_IN_FLIGHT; i++)
      if (sb.trigger_outcome[first_outcome+i] != 1)
        tb_fail($sformatf("trigger %0d of 64 refused", i));
    foreach (refused_tags[i])
      if (sb.trigger_outcome[first_outcome+TRIGGERS_IN_FLIGHT+i] != 0)
        tb_fail($sformatf(
                "trigger 0x%02h right after a clear accepted with 64 in flight", refused_tags[i]));

    ser_hold = 0;
    drain();
    after_index = sb.accepted.size();
    sb.gen.push_directed(region_set(22, 80, 3));
    send_trigger('hE2);
    wait_cmds();
    drain();
    reg_expect(ADDR_TRIG_REFUSED, 2, "TRIG_REFUSED");
    finish_checks(0);
    reg_expect(ADDR_COL_ERRORS, 0, "COL_ERRORS");

    if (!sb.event_truncated[first_index] || !is_prefix(first_index))
      tb_fail("the event being sent at the clear is not a prefix with the marker");
    for (int e = first_index + 1; e < first_index + TRIGGERS_IN_FLIGHT; e++)
      if (!sb.event_truncated[e] || sb.event_regions[e] != 0)
        tb_fail($sformatf("event %0d in flight at the clear is not its tag and the marker", e));
    if (sb.event_truncated[after_index] ||
        sb.event_regions[after_index] != sb.accepted[after_index].regions.size())
      tb_fail("the trigger after the release was not read out whole");
    $display("clear with 64 in flight: first event kept %0d regions, two triggers refused",
             sb.event_regions[first_index]);
  endtask

  // UPSET MEETING A WRITE OF THE SAME REGISTER
  // One FORMAT copy is upset for one cycle, from two cycles before the cycle
  // whose edge applies a write to two cycles after it. Offset 0 is the upset
  // in the same cycle as the write.
  task automatic test_upset_meets_write();
    int values[] = '{'h03, 'h0A, 'h15, 'h1E, 'h07};
    int offsets[] = '{-2, -1, 0, 1, 2};
    int read_offsets[] = '{-1, 0, 1};
    int seu = 0;
    int delta;
    int current = 'h02;
    int id;
    logic [4:0] wrong;
    longint start;
    longint last_symbol;

    reg_expect(ADDR_SEU_CORRECTED, 0, "SEU_CORRECTED after reset");

    // Upset around the cycle in which a read samples FORMAT, before any write
    foreach (read_offsets[i]) begin
      wrong = 5'(current ^ 'h11);
      align_commands(start);
      id = sb.next_read_id;
      cmd_read(ADDR_FORMAT);
      last_symbol = start + 3;
      $display("FORMAT read with its last symbol in cycle %0d, copy upset in cycle %0d",
               last_symbol, last_symbol + longint'(read_offsets[i]) + 1);
      while (cycle < last_symbol + longint'(read_offsets[i])) @(negedge i_clk);
      upset_format_copy(wrong);
      wait_cmds();
      expect_read_value(
          id, current, $sformatf(
          "FORMAT with an upset %0d cycle(s) from the read's sampling cycle", read_offsets[i]));
      counter_delta(ADDR_SEU_CORRECTED, seu, delta);
      if (delta != 1)
        tb_fail($sformatf("SEU_CORRECTED +%0d for an upset near a read, expected +1", delta));
    end

    // Upset around the edge that applies a write
    foreach (offsets[i]) begin
      wrong = 5'(values[i] ^ 'h11);
      if (int'(wrong) == current) wrong = 5'(values[i] ^ 'h06);
      align_commands(start);
      cmd_write(ADDR_FORMAT, values[i]);
      last_symbol = start + 7;
      $display("FORMAT write of 0x%02h with its last symbol in cycle %0d, copy upset in cycle %0d",
               values[i], last_symbol, last_symbol + longint'(offsets[i]) + 1);
      while (cycle < last_symbol + longint'(offsets[i])) @(negedge i_clk);
      upset_format_copy(wrong);
      wait_cmds();
      wait_cycles(4);
      if (sb.value_from[ADDR_FORMAT][$] != last_symbol + 2)
        tb_fail($sformatf(
                "FORMAT write decoded for cycle %0d, expected %0d",
                sb.value_from[ADDR_FORMAT][$],
                last_symbol + 2
                ));
      reg_expect(ADDR_FORMAT, values[i], $sformatf(
                 "with an upset %0d cycle(s) from the write", offsets[i]));
      if (`SBY_FORMAT_COPY1 !== 5'(values[i]))
        tb_fail($sformatf(
                "FORMAT copy holds 0x%02h after an upset %0d cycle(s) from a write of 0x%02h",
                `SBY_FORMAT_COPY1,
                offsets[i],
                values[i]
                ));
      counter_delta(ADDR_SEU_CORRECTED, seu, delta);
      if (delta != 1)
        tb_fail($sformatf(
                "SEU_CORRECTED +%0d for an upset %0d cycle(s) from a write, expected +1",
                delta,
                offsets[i]
                ));
      current = values[i];
    end

    sb.gen.occupancy = 1e-4;
    send_triggers(8, 3, 20);
    finish_checks();
  endtask

  // UPSET CORRECTION MEETING A WRITE OF SEU_CORRECTED
  // The edge at which SEU_CORRECTED counts an upset is measured with reads
  // first. A write of the counter is then placed one edge before, on and
  // one edge after that increment. FORMAT is never written here, so no
  // upset meets a write of its own register.
  task automatic upset_at(longint upset_cycle);
    while (cycle < upset_cycle - 1) @(negedge i_clk);
    upset_format_copy(5'h1F);
  endtask

  task automatic test_seu_counter_race();
    int deltas[] = '{-1, 0, 1};
    int latency = -1;
    int count = 0;
    int id;
    int after;
    int expected;
    longint start;
    longint sample;
    longint write_edge;
    string pattern = "";

    for (int distance = 0; distance < 7 && latency < 0; distance++) begin
      align_commands(start);
      id = sb.next_read_id;
      cmd_idle(6);
      cmd_read(ADDR_SEU_CORRECTED);
      sample = start + 10;
      upset_at(sample - longint'(distance));
      wait_cmds();
      wait_read_value(id, "SEU_CORRECTED");
      reg_read(ADDR_SEU_CORRECTED, after);
      if (after != count + 1)
        tb_fail($sformatf("SEU_CORRECTED went from %0d to %0d for one upset", count, after));
      pattern = {pattern, (sb.read_value[id] == after) ? "1" : "0"};
      if (sb.read_value[id] == after && distance == 0)
        tb_fail("a read sampling in the cycle of the upset already sees it counted");
      if (sb.read_value[id] == after) latency = distance - 1;
      count = after;
    end
    $display("SEU_CORRECTED seen by a read sampling 0 to 6 cycles after the upset: %s", pattern);
    if (latency < 0) tb_fail("SEU_CORRECTED never counted an upset within 6 cycles");
    $display("SEU_CORRECTED counts an upset at the edge that ends cycle upset + %0d", latency);

    pattern = "";
    foreach (deltas[i]) begin
      align_commands(start);
      cmd_idle(6);
      cmd_write(ADDR_SEU_CORRECTED, 'h0042);
      write_edge = start + 14;
      upset_at(write_edge + longint'(deltas[i]) - longint'(latency));
      wait_cmds();
      wait_cycles(8);
      reg_read(ADDR_SEU_CORRECTED, after);
      expected = (deltas[i] > 0) ? 1 : 0;
      pattern = {
        pattern, $sformatf(" increment %0d edge(s) after the write: %0d;", deltas[i], after)
      };
      if (after != expected)
        tb_fail($sformatf(
                "SEU_CORRECTED reads %0d with the increment %0d edge(s) after the write, expected %0d",
                after,
                deltas[i],
                expected
                ));
    end
    $display("counter write against the upset count:%s", pattern);
    reg_expect(ADDR_FORMAT, 'h02, "FORMAT after the upsets");
    sb.gen.occupancy = 1e-4;
    send_triggers(4, 3, 20);
    finish_checks();
  endtask

  // READ-BACK BLOCKS WAITING ACROSS A LANE-COUNT CHANGE
  // SERVICE_PERIOD 255 keeps the read-back blocks behind the data that
  // waits, so they are still queued when the format changes.
  task automatic readback_lane_trial(int from_code, int to_code, ref string summary);
    /*verilator no_inline_task*/
    sby_tb_hit_set hits;
    int first_id;
    int markers_before;
    int markers_seen_by[2];
    longint start;

    reg_write(ADDR_LANES, from_code);
    sb.gen.push_directed(region_set(5, 20, 2));
    send_trigger('h41);
    drain();
    if (reasm.active_lanes != lanes_of_code(2'(from_code)))
      tb_fail($sformatf(
              "%0d lanes active, %0d expected", reasm.active_lanes, lanes_of_code(2'(from_code))));

    // Old-format data fills the held lanes
    ser_hold = 1;
    wait_cycles(8);
    hits = region_set(3, 0, 40);
    merge(hits, region_set(15, 50, 20));
    sb.gen.push_directed(hits);
    send_trigger('h42);
    wait_cmds();
    wait_cycles(300);

    // Lane-count write, reads and an event of the new format
    first_id = sb.next_read_id;
    cmd_write(ADDR_LANES, to_code);
    cmd_read(ADDR_LANES);
    sb.gen.push_directed(region_set(33, 7, 3));
    send_trigger('h43);
    cmd_read(ADDR_SERVICE_PERIOD);
    wait_cmds();
    wait_cycles(300);
    markers_before = reasm.markers_seen;

    ser_hold = 0;
    start = cycle;
    markers_seen_by = '{-1, -1};
    while (markers_seen_by[0] < 0 || markers_seen_by[1] < 0) begin
      @(negedge i_clk);
      for (int k = 0; k < 2; k++)
      if (markers_seen_by[k] < 0 && sb.read_value.exists(first_id + k))
        markers_seen_by[k] = reasm.markers_seen - markers_before;
      if (cycle - start > 20_000) tb_fail("read-back blocks never left after the release");
    end
    drain();
    expect_read_value(first_id, to_code, "LANES read just after its write");
    expect_read_value(first_id + 1, 255, "SERVICE_PERIOD");
    summary = {
      summary,
      $sformatf(
          " [%0d to %0d lanes: markers before the read-back blocks %0d and %0d, markers in all %0d]",
          lanes_of_code(
              2'(from_code)
          ),
          lanes_of_code(
              2'(to_code)
          ),
          markers_seen_by[0],
          markers_seen_by[1],
          reasm.markers_seen - markers_before
      )
    };
    for (int k = 0; k < 2; k++)
      if (markers_seen_by[k] < 1)
        tb_fail($sformatf(
                "read-back block %0d waited across a change from %0d to %0d lanes and left before the markers",
                k,
                lanes_of_code(
                    2'(from_code)
                ),
                lanes_of_code(
                    2'(to_code)
                )
                ));
    if (reasm.markers_seen - markers_before != 1)
      tb_fail($sformatf(
              "%0d format markers for one change from %0d to %0d lanes",
              reasm.markers_seen - markers_before,
              lanes_of_code(
                  2'(from_code)
              ),
              lanes_of_code(
                  2'(to_code)
              )
              ));
  endtask

  // READ-BACK BLOCKS DUE WHILE THE MARKERS WAIT
  // With SERVICE_PERIOD 1, the reads come once the first block of the new
  // format waits for its markers. An old-format stream of two blocks fills
  // the framer of the one held lane, so the marker cannot be taken. Data was
  // dealt since the last read-back block, so each read-back block is due at
  // once and only the pending change holds it.
  task automatic readback_marker_trial(ref string summary);
    /*verilator no_inline_task*/
    sby_tb_hit_set old_hits;
    int bits;
    int first_id;
    int markers_before;
    int markers_seen_by[2];
    longint start;

    reg_write(ADDR_SERVICE_PERIOD, 1);
    reg_write(ADDR_LANES, 0);
    sb.gen.push_directed(region_set(5, 20, 2));
    send_trigger('h44);
    drain();
    if (reasm.active_lanes != 1)
      tb_fail($sformatf("%0d lanes active, 1 expected", reasm.active_lanes));

    // Old-format stream of exactly two blocks
    old_hits = new();
    old_hits.add_region(5, 20, 'h0001, 64'h7);
    old_hits.add_region(30, 40, 'h0100, 64'h5 << 32);
    bits = model_bits(RESET_FORMAT, 'h45, old_hits);
    if (bits <= 63 || bits > 2 * 63)
      tb_fail($sformatf("the old-format stream has %0d payload bits, not two blocks", bits));
    ser_hold = 1;
    wait_cycles(8);
    sb.gen.push_directed(old_hits);
    send_trigger('h45);
    wait_cmds();
    wait_cycles(300);

    // First stream of the new format
    cmd_write(ADDR_LANES, 2);
    sb.gen.push_directed(region_set(33, 7, 3));
    send_trigger('h46);
    wait_cmds();
    wait_cycles(300);

    // Reads while the markers wait
    first_id = sb.next_read_id;
    cmd_read(ADDR_LANES);
    cmd_read(ADDR_CHIP_ID_CODE);
    wait_cmds();
    wait_cycles(100);
`ifdef SBY_NETLIST
    tb_fail(
        "the reach check needs the distributor's change state, which the netlist does not keep");
`else
    if (!tb_top.u_dut.u_lane_distributor.change_r)
      tb_fail("the reads did not meet a pending format change");
`endif
    markers_before = reasm.markers_seen;

    ser_hold = 0;
    start = cycle;
    markers_seen_by = '{-1, -1};
    while (markers_seen_by[0] < 0 || markers_seen_by[1] < 0) begin
      @(negedge i_clk);
      for (int k = 0; k < 2; k++)
      if (markers_seen_by[k] < 0 && sb.read_value.exists(first_id + k))
        markers_seen_by[k] = reasm.markers_seen - markers_before;
      if (cycle - start > 20_000) tb_fail("read-back blocks never left after the release");
    end
    drain();
    expect_read_value(first_id, 2, "LANES read while the markers wait");
    expect_read_value(first_id + 1, 'h5B01, "CHIP_ID_CODE read while the markers wait");
    summary = {
      summary,
      $sformatf(
          " [1 to 4 lanes, read-back blocks due: markers before them %0d and %0d, markers in all %0d]",
          markers_seen_by[0],
          markers_seen_by[1],
          reasm.markers_seen - markers_before
      )
    };
    for (int k = 0; k < 2; k++)
      if (markers_seen_by[k] < 1)
        tb_fail($sformatf(
                "read-back block %0d, due while the markers waited, left before the markers", k));
    if (reasm.markers_seen - markers_before != 1)
      tb_fail(
          $sformatf(
          "%0d format markers for one change from 1 to 4 lanes", reasm.markers_seen - markers_before
          ));
  endtask

  task automatic test_readback_lane_change();
    /*verilator no_inline_task*/
    string summary = "";
    reg_write(ADDR_SERVICE_PERIOD, 255);
    readback_lane_trial(2, 0, summary);
    readback_lane_trial(0, 2, summary);
    readback_lane_trial(1, 2, summary);
    readback_marker_trial(summary);
    $display("read-back blocks across lane-count changes:%s", summary);
    reg_write(ADDR_SERVICE_PERIOD, 8);
    sb.gen.occupancy = 1e-4;
    send_triggers(6, 3, 30);
    finish_checks();
  endtask

  // FORMAT WRITES MEETING THE SNAPSHOT
  // An event far larger than the back end holds the builder while the lanes
  // are held, so no stream is admitted until they are released. Writes that
  // land then all meet the admission of the next stream.
  task automatic snapshot_trial(int values[], output int held_index, output int next_index,
                                output int markers);
    /*verilator no_inline_task*/
    sby_tb_hit_set big;
    int first_block;
    int markers_before;
    longint start;

    big = sb.gen.random_hits(1e-2);
    if (model_bits(RESET_FORMAT, 'h51, big) < 10_000) tb_fail("the holding event is too small");
    first_block = sb.blocks.size();
    held_index  = sb.accepted.size();
    sb.gen.push_directed(big);
    send_trigger('h51);
    wait_cmds();

    // The stream of the big event has been admitted once a block of it left
    start = cycle;
    while (sb.blocks.size() == first_block) begin
      @(negedge i_clk);
      if (cycle - start > 5_000) tb_fail("the holding event never left the framer");
    end
    ser_hold = 1;
    wait_cycles(20);
    markers_before = reasm.markers_seen;
    foreach (values[i]) cmd_write(values[i] >> 16, values[i] & 'hFFFF);
    wait_cmds();
    next_index = sb.accepted.size();
    sb.gen.push_directed(region_set(12, 40, 3));
    send_trigger('h52);
    wait_cmds();
    wait_cycles(300);
    ser_hold = 0;
    drain();
    markers = reasm.markers_seen - markers_before;
  endtask

  // A FORMAT write inside a stream. Six events complete behind a held
  // builder, so the last five join the stream of the first when it is
  // admitted. The first is far larger than the back end, so the lanes are
  // held again at its first block and the write lands before the others are
  // admitted. They must keep the format of their stream. Their lengths
  // differ, so that some of them start on a fresh beat of the builder.
  localparam int JOINED_EVENTS = 5;

  task automatic stream_write_trial(output int open_index, output int joined_index,
                                    output int next_index);
    /*verilator no_inline_task*/
    int joined_ccols[JOINED_EVENTS] = '{40, 20, 44, 2, 31};
    int joined_regions[JOINED_EVENTS] = '{12, 5, 3, 6, 7};
    sby_tb_hit_set hits;
    int first_block;
    bit stream_started;
    longint start;

    reg_write(ADDR_FORMAT, 'h02);
    hits = sb.gen.random_hits(1e-2);
    if (model_bits(RESET_FORMAT, 'h53, hits) < 10_000) tb_fail("the holding event is too small");
    first_block = sb.blocks.size();
    sb.gen.push_directed(hits);
    send_trigger('h53);
    wait_cmds();
    start = cycle;
    while (sb.blocks.size() == first_block) begin
      @(negedge i_clk);
      if (cycle - start > 5_000) tb_fail("the holding event never left the framer");
    end
    ser_hold = 1;
    wait_cycles(20);

    // Every event is read out while the builder is held
    open_index = sb.accepted.size();
    hits = sb.gen.random_hits(1e-2);
    if (model_bits(RESET_FORMAT, 'h54, hits) < 10_000) tb_fail("the open event is too small");
    sb.gen.push_directed(hits);
    send_trigger('h54);
    joined_index = open_index + 1;
    foreach (joined_ccols[i]) begin
      sb.gen.push_directed(region_set(joined_ccols[i], 20 + 30 * i, joined_regions[i]));
      send_trigger('h55 + i);
    end
    wait_cmds();
    wait_cycles(1000);

    // Release until the first block of the next stream is taken
    first_block = sb.blocks.size();
    ser_hold = 0;
    start = cycle;
    stream_started = 0;
    while (!stream_started) begin
      @(negedge i_clk);
      for (int b = first_block; b < sb.blocks.size(); b++) if (sb.blocks[b][63]) stream_started = 1;
      if (cycle - start > 20_000) tb_fail("the stream after the holding event never started");
    end
    ser_hold = 1;
    wait_cycles(20);

    cmd_write(ADDR_FORMAT, 'h03);
    wait_cmds();
    wait_cycles(50);
    ser_hold = 0;
    drain();

    next_index = sb.accepted.size();
    sb.gen.push_directed(region_set(12, 40, 3));
    send_trigger('h5F);
    wait_cmds();
    drain();
  endtask

  task automatic test_format_snapshot();
    /*verilator no_inline_task*/
    int back_and_forth[] = '{
        (ADDR_FORMAT << 16) | 'h03,
        (ADDR_LANES << 16) | 2,
        (ADDR_FORMAT << 16) | 'h02,
        (ADDR_LANES << 16) | 0
    };
    int one_change[] = '{(ADDR_FORMAT << 16) | 'h0B};
    int held[2];
    int next[2];
    int markers[2];
    int sweep_index[$];
    int sweep_value[$];
    longint value_cycle[$];
    longint first_block_cycle[$];
    int first_block;
    int value = 'h0B;
    int fmt;
    int open_index;
    int joined_index;
    int after_index;
    sby_tb_hit_set hits;
    string summary = "";

    snapshot_trial(back_and_forth, held[0], next[0], markers[0]);
    if (markers[0] != 0)
      tb_fail($sformatf(
              "%0d format markers for writes that left FORMAT and LANES unchanged", markers[0]));
    snapshot_trial(one_change, held[1], next[1], markers[1]);
    if (markers[1] != 1)
      tb_fail($sformatf("%0d format markers for one change of FORMAT", markers[1]));

    // Writes from 12 cycles before a trigger to 40 cycles after it
    for (int offset = -12; offset <= 40; offset += 2) begin
      value = (value == 'h0B) ? 'h0A : 'h0B;
      hits  = region_set(1 + test_rng.below(48), test_rng.below(190), 2);
      sweep_value.push_back(value);
      sweep_index.push_back(sb.accepted.size());
      first_block = sb.blocks.size();
      sb.gen.push_directed(hits);
      if (offset < 0) begin
        cmd_write(ADDR_FORMAT, value);
        cmd_idle(-offset - 1);
        send_trigger('h60);
      end else begin
        send_trigger('h60);
        cmd_idle(offset);
        cmd_write(ADDR_FORMAT, value);
      end
      wait_cmds();
      value_cycle.push_back(sb.value_from[ADDR_FORMAT][$]);
      drain();
      first_block_cycle.push_back(sb.block_cycle[first_block]);
    end
    stream_write_trial(open_index, joined_index, after_index);
    finish_checks();

    for (int e = joined_index; e < joined_index + JOINED_EVENTS; e++)
      if (stream_format_of(e) >= 0)
        tb_fail($sformatf(
                "event %0d behind the open stream started its own stream, so no write met it", e));
    foreach (sb.stream_first[s])
      if (sb.stream_first[s] == open_index)
        $display(
            "FORMAT write inside a stream of %0d events, written after its first block",
            sb.stream_events[s]
        );
    if ((stream_format_of(open_index) & 'h1F) != 'h02)
      tb_fail($sformatf(
              "stream open at the FORMAT write has format 0x%02h, expected FORMAT 0x02",
              stream_format_of(
                  open_index
              )
              ));
    if ((stream_format_of(after_index) & 'h1F) != 'h03)
      tb_fail($sformatf(
              "stream admitted after the write inside a stream has format 0x%02h, expected FORMAT 0x03",
              stream_format_of(
                  after_index
              )
              ));

    if (stream_format_of(held[0]) != int'(RESET_FORMAT))
      tb_fail($sformatf("holding stream has format 0x%02h", stream_format_of(held[0])));
    if (stream_format_of(next[0]) != int'(RESET_FORMAT))
      tb_fail($sformatf(
              "stream after the writes back and forth has format 0x%02h, expected 0x%02h",
              stream_format_of(
                  next[0]
              ),
              int'(RESET_FORMAT)
              ));
    if (stream_format_of(held[1]) != int'(RESET_FORMAT))
      tb_fail($sformatf(
              "stream admitted before the FORMAT write has format 0x%02h", stream_format_of(held[1])
              ));
    if ((stream_format_of(next[1]) & 'h1F) != 'h0B)
      tb_fail($sformatf(
              "stream admitted after the FORMAT write has format 0x%02h, expected FORMAT 0x0B",
              stream_format_of(
                  next[1]
              )
              ));

    // Before the strobe the new value must be taken, after the first block the old one
    foreach (sweep_index[i]) begin
      fmt = stream_format_of(sweep_index[i]);
      if (fmt < 0) tb_fail($sformatf("sweep event %0d does not start a stream", i));
      fmt = fmt & 'h1F;
      summary = {
        summary,
        $sformatf(
            " %0d:%s",
            value_cycle[i] - sb.accepted[sweep_index[i]].accept_cycle,
            (fmt == sweep_value[i]) ? "new" : "old"
        )
      };
      if (value_cycle[i] <= sb.accepted[sweep_index[i]].accept_cycle && fmt != sweep_value[i])
        tb_fail($sformatf(
                "FORMAT 0x%02h held from cycle %0d, before the strobe in cycle %0d, and the stream has 0x%02h",
                sweep_value[i],
                value_cycle[i],
                sb.accepted[sweep_index[i]].accept_cycle,
                fmt
                ));
      if (value_cycle[i] > first_block_cycle[i] && fmt == sweep_value[i])
        tb_fail($sformatf(
                "FORMAT 0x%02h held from cycle %0d, after the stream's first block in cycle %0d, and the stream has it",
                sweep_value[i],
                value_cycle[i],
                first_block_cycle[i]
                ));
    end
    $display("format taken by a stream, by first cycle of the new FORMAT value after the strobe:%s",
             summary);
  endtask

  // SYNC CUTTING A COMMAND SHORT
  // Each cut command is followed at once by one that must act.
  task automatic test_sync_cuts();
    /*verilator no_inline_task*/
    int outcomes;
    int first_id;
    int errors = 0;
    int delta;

    // Trigger cut after its header and after one nibble
    for (int nibbles = 0; nibbles < 2; nibbles++) begin
      outcomes = sb.trigger_outcome.size();
      cmd_raw(SYMBOL_TRIGGER);
      cmd_nibbles('h7, nibbles);
      cmd_sync();
      sb.gen.push_directed(region_set(17, 11, 2));
      send_trigger('h70 + nibbles);
      wait_cmds();
      if (sb.trigger_outcome.size() != outcomes + 1 || sb.trigger_outcome[outcomes] != 1)
        tb_fail($sformatf("trigger after a trigger cut by sync (%0d nibbles) not accepted", nibbles
                ));
      counter_delta(ADDR_CMD_ERRORS, errors, delta);
      if (delta != 1) tb_fail($sformatf("CMD_ERRORS +%0d for a trigger cut by sync", delta));
    end

    // Read cut after one nibble, then a read
    first_id = sb.next_read_id;
    cmd_raw(SYMBOL_READ);
    cmd_nibbles(ADDR_TRIG_ACCEPTED >> 4, 1);
    cmd_sync();
    cmd_read(ADDR_CHIP_ID_CODE);
    wait_cmds();
    if (sb.next_read_id != first_id + 1)
      tb_fail("the read after a read cut by sync was not decoded");
    expect_read_value(first_id, 'h5B01, "CHIP_ID_CODE read after a read cut by sync");
    counter_delta(ADDR_CMD_ERRORS, errors, delta);
    if (delta != 1) tb_fail($sformatf("CMD_ERRORS +%0d for a read cut by sync", delta));

    // Write cut before its last nibble, then a write of the same register
    cmd_raw(SYMBOL_WRITE);
    cmd_nibbles(ADDR_HIT_LIMIT, 2);
    cmd_nibbles('h012, 3);
    cmd_sync();
    cmd_write(ADDR_HIT_LIMIT, 'h0345);
    wait_cmds();
    reg_expect(ADDR_HIT_LIMIT, 'h0345, "HIT_LIMIT after a cut write and a whole one");
    counter_delta(ADDR_CMD_ERRORS, errors, delta);
    if (delta != 1) tb_fail($sformatf("CMD_ERRORS +%0d for a write cut by sync", delta));

    // Write cut before its last nibble, then a read of the same register,
    // which must show that the cut write was dropped
    first_id = sb.next_read_id;
    cmd_raw(SYMBOL_WRITE);
    cmd_nibbles(ADDR_HIT_LIMIT, 2);
    cmd_nibbles('h067, 3);
    cmd_sync();
    cmd_read(ADDR_HIT_LIMIT);
    wait_cmds();
    if (sb.next_read_id != first_id + 1)
      tb_fail("the read after a write cut by sync was not decoded");
    expect_read_value(first_id, 'h0345, "HIT_LIMIT read at once after a cut write");
    counter_delta(ADDR_CMD_ERRORS, errors, delta);
    if (delta != 1) tb_fail($sformatf("CMD_ERRORS +%0d for a second write cut by sync", delta));
    reg_write(ADDR_HIT_LIMIT, 0);
    reg_expect(ADDR_CHIP_STATUS, 1, "CHIP_STATUS after the cuts");
    if (cmd_errors != 5) tb_fail($sformatf("decoder model counts %0d errors", cmd_errors));
    finish_checks();
  endtask

  // STATUS ANSWER MEETING A BEAT OF THE SAME COLUMN
  // The probe of the next trigger overlaps the drain of the current one, so
  // a column that is being read answers the next probe between its beats.
  task automatic test_answer_meets_beat();
    /*verilator no_inline_task*/
    sby_tb_hit_set hits;
    for (int pass = 0; pass < 2; pass++) begin
      col_gap_percent = pass * 20;
      for (int i = 0; i < 6; i++) begin
        hits = region_set(1 + i % 3, 2 * i, 24);
        merge(hits, region_set(14 + i % 2, 100, 3));
        sb.gen.push_directed(hits);
        send_trigger('h80 + i);
      end
      wait_cmds();
      drain();
    end
    col_gap_percent = 0;
    $display("cycles with a status answer and a beat on the same column: %0d", answer_beat_cycles);
    if (answer_beat_cycles == 0) tb_fail("no status answer met a beat of the same column");
    finish_checks();
    foreach (sb.event_truncated[e])
      if (sb.event_truncated[e]) tb_fail($sformatf("event %0d truncated", e));
  endtask

  // ONE BUS ERROR ON AN IDLE GROUP
  // With clock gating on and nothing in flight, one column answers or sends
  // a beat for an ITAGL that is not yet allocated. The answer is forced onto
  // the column ports for one cycle, because the matrix model answers only
  // requests. Each dropped answer or beat counts once.
  logic [MATRIX_CCOLS-1:0] idle_valid;
  logic [MATRIX_CCOLS-1:0][6:0] idle_itag;
  logic [MATRIX_CCOLS-1:0][7:0] idle_qrow;
  logic [MATRIX_CCOLS-1:0][15:0] idle_hitmap;

`ifdef SBY_NETLIST
  function automatic bit branch_enabled(int branch);
    return tb_top.u_gls_probe.branch_en[branch];
  endfunction
`else
  function automatic bit branch_enabled(int branch);
    return tb_top.u_dut.u_power_ctrl.o_en[branch];
  endfunction
`endif

  // Gated tells whether the group's sequencer clock was off in the cycle
  // before the error.
  task automatic idle_bus_error(int column, bit beat, output bit gated);
    idle_valid = '0;
    idle_valid[column] = 1'b1;
    idle_itag = '0;
    idle_itag[column] = 7'((sb.next_itagl + 9) % NUM_ITAGL);
    idle_qrow = '0;
    idle_qrow[column] = 8'd5;
    idle_hitmap = '0;
    idle_hitmap[column] = 16'h0001;
    @(negedge i_clk);
    #1;
    gated = !branch_enabled(sby_pkg::BR_SEQ + column / GROUP_CCOLS);
    @(negedge i_clk);
    #1;
    if (beat) begin
      force tb_top.col_beat_valid = idle_valid;
      force tb_top.col_beat_itag = idle_itag;
      force tb_top.col_beat_qrow = idle_qrow;
      force tb_top.col_beat_hitmap = idle_hitmap;
      force tb_top.col_beat_last = idle_valid;
    end else begin
      force tb_top.col_stat_valid = idle_valid;
      force tb_top.col_stat_hits = idle_valid;
      force tb_top.col_stat_itag = idle_itag;
    end
    // The valids are held low for one more cycle before the release. A
    // released variable keeps its forced value until the matrix model next
    // writes it, which would show the answer for a second cycle.
    @(negedge i_clk);
    #1;
    if (beat) force tb_top.col_beat_valid = '0;
    else force tb_top.col_stat_valid = '0;
    @(negedge i_clk);
    #1;
    if (beat) begin
      release tb_top.col_beat_valid;
      release tb_top.col_beat_itag;
      release tb_top.col_beat_qrow;
      release tb_top.col_beat_hitmap;
      release tb_top.col_beat_last;
    end else begin
      release tb_top.col_stat_valid;
      release tb_top.col_stat_hits;
      release tb_top.col_stat_itag;
    end
  endtask

  task automatic test_col_error_idle();
    int columns[] = '{14, 31, 2, 45};
    bit beats  [] = '{1, 0, 0, 1};
    int count;
    bit gated;

    reg_expect(ADDR_POWER, 1, "POWER with clock gating on after reset");
    sb.gen.occupancy = 1e-4;
    send_triggers(6, 3, 20);
    drain();
    reg_expect(ADDR_IN_FLIGHT, 0, "IN_FLIGHT before the bus errors");

    foreach (columns[i]) begin
      wait_cycles(100);
      idle_bus_error(columns[i], beats[i], gated);
      if (!gated)
        tb_fail($sformatf(
                "the group of ccol %0d was clocked in the cycle before the %s, so no gated group met it",
                columns[i] + 1,
                beats[i] ? "beat" : "status answer"
                ));
      wait_cycles(50);
      reg_read(ADDR_COL_ERRORS, count);
      if (count != i + 1)
        tb_fail($sformatf(
                "COL_ERRORS reads %0d after %0d single %s on idle groups, expected %0d",
                count,
                i + 1,
                beats[i] ? "beat" : "status answer",
                i + 1
                ));
      wait_cycles(200);
      reg_expect(ADDR_COL_ERRORS, i + 1, "COL_ERRORS 200 cycles later");
    end
    reg_expect(ADDR_COL_TIMEOUTS, 0, "COL_TIMEOUTS");
    finish_checks(0);
  endtask

  task automatic run_collide_test(string name, output bit found);
    found = 1;
    case (name)
      "write_read_back_to_back": test_write_read_back_to_back();
      "clear_meets": test_clear_meets();
      "upset_meets_write": test_upset_meets_write();
      "readback_lane_change": test_readback_lane_change();
      "format_snapshot": test_format_snapshot();
      "sync_cuts": test_sync_cuts();
      "answer_meets_beat": test_answer_meets_beat();
      "seu_counter_race": test_seu_counter_race();
      "clear_table_full": test_clear_table_full();
      "col_error_idle": test_col_error_idle();
      default: found = 0;
    endcase
  endtask
