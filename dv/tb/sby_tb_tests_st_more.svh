  // SELF-TRIGGERED MODE TESTS: MEETINGS, CLEAR, RESET AND TIMESTAMPS
  localparam int ST_ENABLE = 1 << sby_pkg::SELF_TRIG_ENABLE_BIT;
  localparam int ST_ALL_GROUPS = 'hFF << sby_pkg::SELF_TRIG_GROUPS_LSB;
  localparam int ST_FORMAT_TS = 1 << sby_pkg::FORMAT_TIMESTAMP_BIT;
  localparam int ST_COUNT_MOD = 1 << sby_pkg::TS_W;
  localparam int ST_ACCEPTED_TAG = 'hC0;  // command tags, above every self-trigger tag of a test
  localparam int ST_REFUSED_TAG = 'hE0;  // and those of commands that must be refused
  localparam int RST_SELF_TRIG_DELAY = int'(sby_pkg::RST_SELF_TRIG_DELAY);

  // PORT RECORD
  longint port_strobes[$];  // cycles of o_mat_trig
  longint port_clears[$];  // cycles of o_mat_clear outside reset
  longint port_reset_end = -1;  // first cycle with reset high after the last reset
  bit port_rst_n = 1'b0;

  // Format markers taken on lane 0, bits 7:0
  bit marker_watch = 0;
  bit [7:0] marker_bits[$];

  // Expected counter, one anchor per reset end and per TIMESTAMP load
  longint count_from[$];
  int count_value[$];

  always @(posedge tb_top.smp) begin
    if (tb_top.rst_n && !port_rst_n) begin
      port_reset_end = cycle;
      count_from = '{cycle};
      count_value = '{0};
    end
    if (tb_top.rst_n && tb_top.mat_trig) port_strobes.push_back(cycle);
    if (tb_top.rst_n && tb_top.mat_clear) port_clears.push_back(cycle);
    port_rst_n = tb_top.rst_n;
  end

  function automatic int count_at(longint at);
    /*verilator no_inline_task*/
    int anchor = -1;
    foreach (count_from[i]) if (count_from[i] <= at) anchor = i;
    if (anchor < 0) tb_fail($sformatf("no counter value known for cycle %0d", at));
    return int'((longint'(count_value[anchor]) + at - count_from[anchor]) % ST_COUNT_MOD);
  endfunction

  // Timestamp of a trigger decided in cycle decided
  function automatic int event_ts(longint decided, int delay);
    /*verilator no_inline_task*/
    return (count_at(decided) + 1 - delay + ST_COUNT_MOD) % ST_COUNT_MOD;
  endfunction

  // EXPECTED STROBES AND TIMESTAMPS
  longint expected_strobes[$];
  longint ts_strobe[$];  // strobe cycle of an event whose timestamp is checked
  int ts_expected[$];

  function automatic void expect_self_trigger(longint pulse, int delay);
    /*verilator no_inline_task*/
    expected_strobes.push_back(pulse + longint'(delay));
    ts_strobe.push_back(pulse + longint'(delay));
    ts_expected.push_back(event_ts(pulse + longint'(delay) - 1, delay));
  endfunction

  // The strobes seen from cycle from to cycle to must be exactly the expected ones
  function automatic void check_strobes(longint from, longint to, string what);
    /*verilator no_inline_task*/
    longint seen[$];
    longint wanted[$];
    foreach (port_strobes[i])
    if (port_strobes[i] >= from && port_strobes[i] <= to) seen.push_back(port_strobes[i]);
    foreach (expected_strobes[i])
    if (expected_strobes[i] >= from && expected_strobes[i] <= to) wanted.push_back(expected_strobes[i]);
    wanted.sort();
    if (seen.size() != wanted.size())
      tb_fail($sformatf(
              "%s: %0d strobes in cycles %0d to %0d, expected %0d (seen %p, expected %p)",
              what,
              seen.size(),
              from,
              to,
              wanted.size(),
              seen,
              wanted
              ));
    foreach (seen[i])
    if (seen[i] != wanted[i])
      tb_fail($sformatf("%s: strobe in cycle %0d, expected in %0d", what, seen[i], wanted[i]));
  endfunction

  function automatic int event_at_strobe(longint at);
    /*verilator no_inline_task*/
    foreach (sb.accepted[i]) if (sb.accepted[i].accept_cycle == at) return i;
    return -1;
  endfunction

  // After finish_checks, so that every event of the epoch is decoded
  function automatic void check_timestamps(string what);
    /*verilator no_inline_task*/
    int ev;
    int ts;
    foreach (ts_strobe[i]) begin
      ev = event_at_strobe(ts_strobe[i]);
      if (ev < 0) tb_fail($sformatf("%s: no event for the strobe in cycle %0d", what, ts_strobe[i]));
      ts = sby_dec_get_event_ts(ev);
      if (ts != ts_expected[i])
        tb_fail($sformatf(
                "%s: event %0d (strobe in cycle %0d) carries timestamp 0x%04h, expected 0x%04h",
                what,
                ev,
                ts_strobe[i],
                ts,
                ts_expected[i]
                ));
    end
    $display("%s: %0d event timestamps checked", what, ts_strobe.size());
  endfunction

  // COMMANDS PLACED ON KNOWN CYCLES
  // The symbols queue behind a lead of idle symbols. Once the driver has
  // taken the symbol of this cycle, the last queued symbol goes out in
  // cycle + the symbols still queued.
  task automatic queue_end(output longint last);
    /*verilator no_inline_task*/
    @(negedge i_clk);
    #1;
    last = cycle + longint'(cmd_symbols.size());
  endtask

  task automatic wait_empty_queue();
    /*verilator no_inline_task*/
    while (cmd_symbols.size() > 0) @(negedge i_clk);
  endtask

  // Returns W, the first cycle in which the register holds the value
  task automatic place_write(int addr, int data, int lead, output longint held);
    /*verilator no_inline_task*/
    longint last;
    wait_empty_queue();
    cmd_idle(lead);
    cmd_write(addr, data);
    queue_end(last);
    held = last + 2;
    if (addr == int'(sby_pkg::REG_TIMESTAMP)) begin
      count_from.push_back(held);
      count_value.push_back(data & 'hFFFF);
    end
  endtask

  // Returns the decision cycle
  task automatic place_trigger(int tag, int lead, output longint decided);
    /*verilator no_inline_task*/
    longint last;
    wait_empty_queue();
    cmd_idle(lead);
    cmd_trigger(tag);
    queue_end(last);
    decided = last + 1;
  endtask

  // Returns the cycle of the clear symbol
  task automatic place_clear(int lead, output longint last);
    /*verilator no_inline_task*/
    wait_empty_queue();
    cmd_idle(lead);
    cmd_clear();
    queue_end(last);
  endtask

  task automatic wait_until(longint at);
    /*verilator no_inline_task*/
    while (cycle < at) @(negedge i_clk);
  endtask

  // Starts a test's bookkeeping and the self-triggered mode
  task automatic st_more_begin(int delay, int dead);
    /*verilator no_inline_task*/
    expected_strobes.delete();
    ts_strobe.delete();
    ts_expected.delete();
    st_setup(delay, dead);
    wait_cycles(8);
  endtask

  // A TIMESTAMP read samples the counter in the cycle after its last symbol
  task automatic check_timestamp_read(string what);
    /*verilator no_inline_task*/
    int id = sb.next_read_id;
    int value;
    reg_read(int'(sby_pkg::REG_TIMESTAMP), value);
    if (value != count_at(sb.read_cmd_cycle[id] + 1))
      tb_fail($sformatf(
              "%s: TIMESTAMP reads 0x%04h sampled in cycle %0d, the counter holds 0x%04h",
              what,
              value,
              sb.read_cmd_cycle[id] + 1,
              count_at(
                  sb.read_cmd_cycle[id] + 1
              )
              ));
  endtask

  task automatic counter_value(int addr, output int value);
    /*verilator no_inline_task*/
    reg_read(addr, value);
  endtask

  // ENABLE CLEARED IN THE CYCLE OF A PULSE, WITH GATING ON
  // A pulse in cycle P is a candidate in P + 1 if ENABLE is held then, and a
  // clearing write held from W drops every candidate not yet due in W, so
  // only a pulse with P + 1 < W and P + D - 1 <= W strobes. The branch must
  // then be off until ENABLE is set again, and that write clears the port
  // register, so nothing strobes without a new pulse. Pulses in W2 - 1 and
  // W2 are ignored, and the pulse in W2 + 1 that follows them must not fall
  // in a dead time.
  task automatic test_st_enable_clear_pulse();
    /*verilator no_inline_task*/
    int delays[] = '{4, 128};
    int offsets[] = '{-4, -3, -2, -1, 0, 1};
    longint held;
    longint enabled;
    longint pulse;
    longint from;
    int trial = 0;
    string summary = "";

    st_more_begin(delays[0], 16);
    foreach (delays[d]) begin
      if (d > 0) st_setup(delays[d], 16);
      foreach (offsets[o]) begin
        from = cycle;

        // ENABLE cleared with a pulse around its first held cycle
        place_write(int'(sby_pkg::REG_SELF_TRIG), ST_ALL_GROUPS, 12, held);
        pulse = held + longint'(offsets[o]);
        st_pulse_at(pulse, 1 + test_rng.below(MATRIX_CCOLS));
        if (pulse + 1 < held && pulse + longint'(delays[d]) - 1 <= held)
          expect_self_trigger(pulse, delays[d]);
        wait_until(held + 4);

        // The branch stays off while ENABLE is clear
        while (cycle < held + longint'(delays[d]) + 120) begin
          if (branch_enabled(sby_pkg::BR_SELF_TRIG))
            tb_fail($sformatf(
                    "self-trigger branch enabled in cycle %0d with ENABLE clear since %0d",
                    cycle,
                    held
                    ));
          @(negedge i_clk);
        end

        // ENABLE set on the gated branch
        place_write(int'(sby_pkg::REG_SELF_TRIG), ST_ALL_GROUPS | ST_ENABLE, 12, enabled);
        if (trial % 2 == 0) begin
          wait_until(enabled + longint'(delays[d]) + 40);
          check_strobes(enabled - 2, cycle, "no pulse after ENABLE set");
          pulse = cycle + 20;
        end else begin
          st_pulse_at(enabled - 1, 1 + test_rng.below(MATRIX_CCOLS));
          st_pulse_at(enabled, 1 + test_rng.below(MATRIX_CCOLS));
          pulse = enabled + 1;
        end
        st_pulse_at(pulse, 1 + test_rng.below(MATRIX_CCOLS));
        expect_self_trigger(pulse, delays[d]);
        wait_until(pulse + longint'(delays[d]) + 40);
        check_strobes(from, cycle, $sformatf("delay %0d, pulse in W + (%0d)", delays[d], offsets[o]));
        summary = {summary, $sformatf(" %0d/%0d", delays[d], offsets[o])};
        trial++;
      end

      // SELF_TRIG_DELAY written again with a candidate pending
      from = cycle;
      place_write(int'(sby_pkg::REG_SELF_TRIG_DELAY), delays[d], 50, held);
      st_pulse_at(held - 40, 1 + test_rng.below(MATRIX_CCOLS));
      st_pulse_at(held - 2, 1 + test_rng.below(MATRIX_CCOLS));
      if (held - 40 + longint'(delays[d]) - 1 <= held) expect_self_trigger(held - 40, delays[d]);
      wait_until(held + longint'(delays[d]) + 40);
      check_strobes(from, cycle, $sformatf("SELF_TRIG_DELAY written with delay %0d", delays[d]));
    end
    $display("ENABLE cleared with a pulse in (delay/cycle):%s", summary);
    st_finish();
    check_strobes(0, cycle, "whole test");
    check_timestamps("ENABLE clear");
  endtask

  // TRIGGER COMMANDS IN SELF-TRIGGERED MODE
  // With ENABLE held a trigger command is refused, counted in TRIG_REFUSED,
  // and gives no strobe and no event. A trigger decided in the cycle in
  // which a self-trigger falls due is refused too, and with 64 in flight
  // both are refused, so TRIG_REFUSED counts two for that cycle. A command
  // cannot be decided in W - 1 of a SELF_TRIG write, because the write's
  // own symbols end in W - 2, so the nearest commands on either side of the
  // write are taken instead.
  int refused_tag = 0;
  int accepted_tag = 0;

  task automatic refused_command(int lead, output longint decided);
    /*verilator no_inline_task*/
    place_trigger(ST_REFUSED_TAG + refused_tag++ % 32, lead, decided);
  endtask

  task automatic accepted_command(int lead, int delay);
    /*verilator no_inline_task*/
    longint decided;
    place_trigger(ST_ACCEPTED_TAG + accepted_tag++ % 32, lead, decided);
    expected_strobes.push_back(decided + 1);
    ts_strobe.push_back(decided + 1);
    ts_expected.push_back(event_ts(decided, delay));
  endtask

  task automatic test_st_cmd_refused();
    /*verilator no_inline_task*/
    localparam int DELAY = 64;
    longint decided;
    longint last;
    longint held;
    longint pulse;
    int refused_before;
    int refused;
    int accepted_before;
    int accepted;
    int in_flight;
    int tag;
    int commands = 0;
    int self_triggers = 0;
    sby_tb_hit_set hits;

    st_more_begin(DELAY, 16);
    counter_value(ADDR_TRIG_REFUSED, refused_before);
    counter_value(ADDR_TRIG_ACCEPTED, accepted_before);

    // Commands alone, with pulses between them
    for (int i = 0; i < 10; i++) begin
      refused_command(3 + test_rng.below(20), decided);
      commands++;
      pulse = decided + 5 + longint'(test_rng.below(10));
      st_pulse_at(pulse, 1 + test_rng.below(MATRIX_CCOLS));
      expect_self_trigger(pulse, DELAY);
      self_triggers++;
      wait_until(pulse + 18);
    end

    // A command decided in the due cycle of a self-trigger
    for (int i = 0; i < 4; i++) begin
      refused_command(DELAY + 10, decided);
      pulse = decided - DELAY + 1;
      st_pulse_at(pulse, 1 + test_rng.below(MATRIX_CCOLS));
      expect_self_trigger(pulse, DELAY);
      self_triggers++;
      commands++;
      wait_until(decided + 2);
    end
    st_wait_due();
    wait_cycles(20);
    check_strobes(0, cycle, "self-triggers among refused commands");
    counter_value(ADDR_TRIG_REFUSED, refused);
    counter_value(ADDR_TRIG_ACCEPTED, accepted);
    if (refused - refused_before != commands)
      tb_fail($sformatf(
              "TRIG_REFUSED counts %0d for %0d commands with ENABLE set", refused - refused_before,
              commands));
    if (accepted - accepted_before != self_triggers)
      tb_fail($sformatf(
              "TRIG_ACCEPTED counts %0d for %0d self-triggers", accepted - accepted_before,
              self_triggers));
    st_drain();

    // 64 in flight behind an event too large for the blocks the lanes hold,
    // then a self-trigger and a command refused in one cycle, twice
    counter_value(ADDR_TRIG_REFUSED, refused_before);
    ser_hold = 1;
    for (int i = 0; i < TRIGGERS_IN_FLIGHT; i++) begin
      pulse = cycle + 10;
      if (i == 0) begin
        hits = region_set(7, 0, MATRIX_QROWS);
        merge(hits, region_set(8, 0, MATRIX_QROWS));
        st_hits_at(pulse, hits);
      end else begin
        st_pulse_at(pulse, 1 + test_rng.below(MATRIX_CCOLS));
      end
      expect_self_trigger(pulse, DELAY);
      wait_cycles(20);
    end
    st_wait_due();
    wait_cycles(20);

    // Answered once the lanes run again
    in_flight = sb.next_read_id;
    cmd_read(ADDR_IN_FLIGHT);
    for (int i = 0; i < 2; i++) begin
      refused_command(DELAY + 10, decided);
      pulse = decided - DELAY + 1;
      st_pulse_at(pulse, 1 + test_rng.below(MATRIX_CCOLS));
      wait_until(pulse + DELAY + 20);
    end
    check_strobes(0, cycle, "full table");
    ser_hold = 0;
    st_drain();
    if (sb.read_value[in_flight] != TRIGGERS_IN_FLIGHT)
      tb_fail($sformatf("IN_FLIGHT reads %0d behind held lanes", sb.read_value[in_flight]));
    counter_value(ADDR_TRIG_REFUSED, refused);
    if (refused - refused_before != 4)
      tb_fail($sformatf(
              "TRIG_REFUSED counts %0d for two cycles with a self-trigger and a command refused",
              refused - refused_before));

    // Command triggers in flight when ENABLE is set
    st_enable(0);
    ser_hold = 1;
    sb.gen.occupancy = 1e-4;
    for (int i = 0; i < 20; i++) accepted_command(3 + test_rng.below(6), DELAY);

    // The last command before the write is accepted, the first after it refused
    wait_empty_queue();
    cmd_trigger(ST_ACCEPTED_TAG + accepted_tag++ % 32);
    cmd_write(int'(sby_pkg::REG_SELF_TRIG), ST_ALL_GROUPS | ST_ENABLE);
    tag = ST_REFUSED_TAG + refused_tag++ % 32;
    cmd_trigger(tag);
    queue_end(last);
    held = last - 1;
    decided = last - 9;
    expected_strobes.push_back(decided + 1);
    ts_strobe.push_back(decided + 1);
    ts_expected.push_back(event_ts(decided, DELAY));
    wait_until(held);
    for (int i = 0; i < 6; i++) begin
      pulse = cycle + 10;
      st_pulse_at(pulse, 1 + test_rng.below(MATRIX_CCOLS));
      expect_self_trigger(pulse, DELAY);
      wait_cycles(25);
    end
    st_wait_due();
    wait_cycles(100);
    check_strobes(0, cycle, $sformatf("ENABLE set in cycle %0d with commands in flight", held));
    ser_hold = 0;
    st_drain();

    // ENABLE cleared, then commands accepted again
    st_enable(0);
    for (int i = 0; i < 5; i++) accepted_command(3 + test_rng.below(30), DELAY);
    wait_cmds();
    wait_cycles(20);
    check_strobes(0, cycle, "commands after ENABLE cleared");
    st_finish();
    check_strobes(0, cycle, "whole test");
    check_timestamps("commands and self-triggers");
    for (int ev = 0; ev < sby_dec_num_events(); ev++) begin
      int truncated;
      int regions;
      int stream;
      int first;
      sby_dec_get_event(ev, tag, truncated, regions, stream, first);
      if (tag >= ST_REFUSED_TAG)
        tb_fail($sformatf("event %0d carries the tag 0x%02h of a refused command", ev, tag));
    end
  endtask

  // TIMESTAMP LOAD WITH CANDIDATES PENDING
  // The load changes no strobe cycle. A trigger decided in t from a load
  // of V held from W carries V + (t - W) + 1 - D, so the decisions placed
  // from W - 2 to W + 4 put a strobe in W and take both sides of the load.
  task automatic test_st_timestamp_load();
    /*verilator no_inline_task*/
    localparam int DELAY = 200;
    int decisions[] = '{-2, 1, 4, -1, 2, 0, 3};
    int trial_of[] = '{0, 0, 0, 1, 1, 2, 2};
    int early[] = '{-150, -100, -47};
    longint held;
    longint pulse;
    longint from;
    int value;

    st_more_begin(DELAY, 2);
    from = cycle;
    for (int t = 0; t < 3; t++) begin
      value = (t == 1) ? 0 : int'(test_rng.below(ST_COUNT_MOD));
      place_write(int'(sby_pkg::REG_TIMESTAMP), value, DELAY + 60, held);
      foreach (early[i]) begin
        pulse = held + longint'(early[i]);
        st_pulse_at(pulse, 1 + test_rng.below(MATRIX_CCOLS));
        expect_self_trigger(pulse, DELAY);
      end
      foreach (decisions[i]) begin
        if (trial_of[i] != t) continue;
        pulse = held + longint'(decisions[i]) - DELAY + 1;
        st_pulse_at(pulse, 1 + test_rng.below(MATRIX_CCOLS));
        expect_self_trigger(pulse, DELAY);
      end
      pulse = held + 10;
      st_pulse_at(pulse, 1 + test_rng.below(MATRIX_CCOLS));
      expect_self_trigger(pulse, DELAY);
      wait_until(held + 20);
      check_timestamp_read($sformatf("after a load of 0x%04h", value));
      st_wait_due();
      wait_cycles(20);
      check_strobes(from, cycle, $sformatf("load of 0x%04h", value));
    end

    // A load right after a load, read back at once
    place_write(int'(sby_pkg::REG_TIMESTAMP), 'h1234, 4, held);
    place_write(int'(sby_pkg::REG_TIMESTAMP), 'hFEDC, 0, held);
    check_timestamp_read("after two loads back to back");
    st_finish();
    check_strobes(from, cycle, "whole test");
    check_timestamps("TIMESTAMP load");
  endtask

  // TIMESTAMP COUNTER THROUGH ITS WRAP
  // A load 800 cycles below the wrap, then pulses every 20 cycles while the
  // counter runs through it on its own. A pulse before the wrap that falls
  // due after it carries its pulse cycle's count. Then a load just below the
  // wrap with candidates pending.
  task automatic test_st_timestamp_wrap();
    /*verilator no_inline_task*/
    localparam int DELAY = 100;
    longint wrap_at;
    longint held;
    longint pulse;
    int below = 0;
    int above = 0;

    st_more_begin(DELAY, 16);
    place_write(int'(sby_pkg::REG_TIMESTAMP), ST_COUNT_MOD - 800, 4, held);
    wrap_at = held + 800;
    wait_until(wrap_at - 600);
    check_timestamp_read("before the wrap");
    for (int k = -18; k <= 18; k++) begin
      pulse = wrap_at - 1 + 20 * k;
      st_pulse_at(pulse, 1 + test_rng.below(MATRIX_CCOLS));
      expect_self_trigger(pulse, DELAY);
    end
    wait_until(wrap_at + 20);
    check_timestamp_read("after the wrap");
    st_wait_due();
    wait_cycles(20);

    // A load just below the wrap, with candidates pending
    place_write(int'(sby_pkg::REG_TIMESTAMP), 'hFF80, DELAY + 40, held);
    for (pulse = held - 80; pulse < held + 300; pulse += 20 + test_rng.below(20)) begin
      st_pulse_at(pulse, 1 + test_rng.below(MATRIX_CCOLS));
      expect_self_trigger(pulse, DELAY);
    end
    st_wait_due();
    check_timestamp_read("after a load below the wrap");
    st_finish();
    check_strobes(0, cycle, "whole test");
    check_timestamps("wrap");
    foreach (ts_expected[i]) begin
      if (ts_expected[i] >= ST_COUNT_MOD - 500) below++;
      if (ts_expected[i] < 500) above++;
    end
    if (below < 4 || above < 4)
      tb_fail($sformatf("%0d events just below and %0d just above the wrap", below, above));
    $display("timestamp wrap: %0d events just below and %0d just above it", below, above);
  endtask

  // FORMAT.TIMESTAMP CHANGED WHILE A BACKLOG WAITS
  // Four events per stream behind held lanes. Each stream must carry the
  // setting of its admission, and each change a format marker on lane 0.
  task automatic test_st_format_ts_backlog();
    /*verilator no_inline_task*/
    localparam int DELAY = 128;
    int base;
    int changes = 0;
    int markers = 0;
    int previous;
    int setting[] = '{0, 1, 0};
    bit seen_ts[2] = '{0, 0};
    bit [7:0] lane_fmt;
    longint scan_from;

    st_plusargs();
    reg_write(ADDR_EVENTS_PER_STREAM, 4);
    st_more_begin(DELAY, 16);
    base = sb.shadow[ADDR_FORMAT] & ~ST_FORMAT_TS;
    ser_hold = 1;
    marker_bits.delete();
    marker_watch = 1;
    scan_from = cycle;
    st_random_run(12, 20, 40, 1e-4);
    foreach (setting[s]) begin
      st_wait_due();
      wait_cycles(200);
      reg_write(ADDR_FORMAT, base | (setting[s] ? ST_FORMAT_TS : 0));
      st_random_run(10, 20, 40, 1e-4);
      if (s == 1) ser_hold = 0;
    end
    ser_hold = 0;
    st_finish();
    marker_watch = 0;

    previous = 0;
    for (int s = 0; s < sby_dec_num_streams(); s++) begin
      seen_ts[sby_dec_stream_ts_en(s)] = 1;
      if (sby_dec_stream_ts_en(s) != previous) changes++;
      previous = sby_dec_stream_ts_en(s);
    end
    lane_fmt = 8'h00;
    foreach (marker_bits[i]) begin
      if (marker_bits[i][7] != lane_fmt[7]) markers++;
      lane_fmt = marker_bits[i];
    end
    if (!seen_ts[0] || !seen_ts[1])
      tb_fail("the streams do not carry both settings of FORMAT.TIMESTAMP");
    if (markers != changes)
      tb_fail($sformatf(
              "%0d changes of FORMAT.TIMESTAMP between streams, %0d markers on lane 0 change it",
              changes,
              markers
              ));
    $display("FORMAT.TIMESTAMP: %0d streams, %0d changes, each with its marker",
             sby_dec_num_streams(), changes);
  endtask

  always @(posedge tb_top.smp)
    if (marker_watch && tb_top.rst_n && tb_top.lane_valid[0] && tb_top.lane_ready[0] &&
        tb_top.lane_ctrl[0] && tb_top.lane_data[0][63:56] == 8'(BLOCK_FORMAT))
      marker_bits.push_back(tb_top.lane_data[0][7:0]);

  // TIMESTAMPS IN TRIGGERED MODE
  // With ENABLE clear a command trigger decided in t carries C(t) + 1 - D,
  // for every SELF_TRIG_DELAY, after loads, and right after reset, where
  // the subtraction wraps below zero.
  task automatic test_ts_triggered();
    /*verilator no_inline_task*/
    int delays[] = '{1023, 4, 128, 77, 1023};
    int delay = 128;
    longint decided;
    longint held;
    bit [15:0] value;

    expected_strobes.delete();
    ts_strobe.delete();
    ts_expected.delete();
    reg_write(ADDR_FORMAT, sb.shadow[ADDR_FORMAT] | ST_FORMAT_TS);
    sb.gen.occupancy = 1e-4;
    foreach (delays[d]) begin
      if (d == 3) place_write(int'(sby_pkg::REG_TIMESTAMP), 'h0005, 3, held);
      if (d == 4) begin
        value = 16'(test_rng.below(ST_COUNT_MOD));
        place_write(int'(sby_pkg::REG_TIMESTAMP), int'(value), 3, held);
      end
      reg_write(int'(sby_pkg::REG_SELF_TRIG_DELAY), delays[d]);
      delay = delays[d];
      for (int i = 0; i < 8; i++) begin
        place_trigger(test_rng.below(256), i * 7, decided);
        expected_strobes.push_back(decided + 1);
        ts_strobe.push_back(decided + 1);
        ts_expected.push_back(event_ts(decided, delay));
      end
      wait_cycles(20);
      check_timestamp_read($sformatf("with SELF_TRIG_DELAY %0d", delay));
    end

    // Stream without timestamps
    wait_quiet(100);
    reg_write(ADDR_FORMAT, sb.shadow[ADDR_FORMAT] & ~ST_FORMAT_TS);
    for (int i = 0; i < 3; i++) begin
      place_trigger(test_rng.below(256), 3 + test_rng.below(20), decided);
      expected_strobes.push_back(decided + 1);
    end
    finish_checks();
    check_strobes(0, cycle, "command triggers");
    check_timestamps("triggered mode");
    for (int ev = sb.accepted.size() - 3; ev < sb.accepted.size(); ev++)
      if (sby_dec_get_event_ts(ev) != -1)
        tb_fail($sformatf("event %0d carries a timestamp with FORMAT.TIMESTAMP clear", ev));
    st_report_latency();
  endtask

  // SELF-TRIGGERS MEETING A CLEAR
  // A clear symbol in cycle c gives o_mat_clear in c + 1, which is checked
  // on the idle chip first. The sweep puts a self-trigger's strobe from three cycles before to three
  // after o_mat_clear. A strobe up to the clear's cycle leaves a truncated
  // event and a later one a whole event, as for command triggers. Then
  // self-triggers fall due while the events cut by a clear drain.
  function automatic bit strobe_seen(longint at);
    /*verilator no_inline_task*/
    foreach (port_strobes[i]) if (port_strobes[i] == at) return 1;
    return 0;
  endfunction

  task automatic test_st_clear();
    /*verilator no_inline_task*/
    localparam int DELAY = 64;
    longint last;
    longint clear_at;
    longint pulse;
    longint offset;
    longint cut_strobes[$];
    longint whole_strobes[$];
    int first_after;
    int clears;
    int ev;
    int together = 0;

    st_more_begin(DELAY, 8);

    // Clear latency on the idle chip
    clears = port_clears.size();
    place_clear(4, last);
    wait_until(last + 20);
    if (port_clears.size() != clears + 1) tb_fail("one clear gave no single o_mat_clear");
    offset = port_clears[$] - last;
    if (offset != 1)
      tb_fail($sformatf("o_mat_clear %0d cycles after the clear symbol, expected in the next cycle",
                        offset));

    // Strobes around the clear
    for (int s = -3; s <= 3; s++) begin
      wait_quiet(60);
      place_clear(DELAY + 60, last);
      clear_at = last + offset;
      pulse = clear_at + longint'(s) - DELAY;
      st_hits_at(pulse, region_set(3 + test_rng.below(40), test_rng.below(100), 3));
      st_hits_at(pulse - 30, region_set(5, 7, 2));
      expect_self_trigger(pulse, DELAY);
      expect_self_trigger(pulse - 30, DELAY);
      if (s <= 0) cut_strobes.push_back(pulse + DELAY);
      else whole_strobes.push_back(pulse + DELAY);
      wait_until(clear_at + 20);
      if (port_clears[$] != clear_at)
        tb_fail($sformatf("o_mat_clear in cycle %0d, expected %0d", port_clears[$], clear_at));
      if (s == 0 && strobe_seen(clear_at)) together++;
      st_drain();
    end
    if (together == 0) tb_fail("no self-trigger strobe came in the cycle of o_mat_clear");

    // Self-triggers due while the cut events drain
    ser_hold = 1;
    for (int i = 0; i < 30; i++) begin
      pulse = cycle + 10;
      st_hits_at(pulse, st_random_hits(1e-3));
      expect_self_trigger(pulse, DELAY);
      wait_cycles(12);
    end
    st_wait_due();
    wait_cycles(100);
    place_clear(4, last);
    clear_at = last + offset;
    for (longint gap = 1; gap < 400; gap += 13) begin
      pulse = clear_at + gap - DELAY;
      if (pulse <= cycle + 2) continue;
      st_hits_at(pulse, st_random_hits(1e-4));
      expect_self_trigger(pulse, DELAY);
      whole_strobes.push_back(pulse + DELAY);
    end
    wait_until(clear_at + 100);
    ser_hold = 0;
    st_finish();
    check_strobes(0, cycle, "whole test");
    check_timestamps("clear");

    // Cut up to the clear's cycle, whole after it
    foreach (cut_strobes[i]) begin
      ev = event_at_strobe(cut_strobes[i]);
      if (ev < 0 || !sb.event_truncated[ev])
        tb_fail($sformatf("the event strobed in cycle %0d, up to its clear, is not truncated",
                          cut_strobes[i]));
    end
    foreach (whole_strobes[i]) begin
      ev = event_at_strobe(whole_strobes[i]);
      if (ev < 0 || sb.event_truncated[ev])
        tb_fail($sformatf("the event strobed in cycle %0d, after its clear, is truncated",
                          whole_strobes[i]));
    end
    first_after = 0;
    foreach (sb.accepted[i]) if (sb.accepted[i].accept_cycle <= clear_at) first_after = i + 1;
    for (int e = first_after - 30; e < first_after; e++)
      if (!sb.event_truncated[e]) tb_fail($sformatf("event %0d in flight at the clear kept", e));
    $display("clear with 30 self-triggers held behind it and %0d due in its drain",
             sb.accepted.size() - first_after);
  endtask

  // SELF-TRIGGERS DURING A LINK TEST
  // No block leaves during the test, so the table fills once the pipeline
  // behind the builder is full. Every pulse strobes at P + D or is refused
  // and counted, the first 64 strobe, and every block of their events
  // leaves after the test's marker.
  task automatic test_st_link_test();
    /*verilator no_inline_task*/
    localparam int DELAY = 128;
    localparam int PULSES = 100;
    longint start_at;
    longint stop_at;
    longint test_end;
    longint pulse;
    longint pulses[$];
    int first_lane;
    int first_block;
    int refused_before;
    int refused;
    int strobed = 0;
    bit [63:0] marker_block;

    link_begin();
    st_more_begin(DELAY, 16);

    // One event, so that the format in effect has the timestamp
    pulse = cycle + 10;
    st_pulse_at(pulse, 1 + test_rng.below(MATRIX_CCOLS));
    expect_self_trigger(pulse, DELAY);
    st_drain();
    counter_value(ADDR_TRIG_REFUSED, refused_before);
    first_lane = link_seen[0].size();
    first_block = sb.blocks.size();
    link_write(ADDR_LINK_TEST, LINK_PRBS7, start_at);
    for (int i = 0; i < PULSES; i++) begin
      pulses.push_back(cycle + 10);
      st_pulse_at(pulses[$], 1 + test_rng.below(MATRIX_CCOLS));
      wait_cycles(20);
    end
    st_wait_due();
    wait_cycles(50);
    link_write(ADDR_LINK_TEST, 0, stop_at);
    foreach (pulses[i]) begin
      if (!strobe_seen(pulses[i] + DELAY)) begin
        if (i < TRIGGERS_IN_FLIGHT)
          tb_fail($sformatf("self-trigger %0d refused with fewer than 64 in flight", i));
        continue;
      end
      expect_self_trigger(pulses[i], DELAY);
      strobed++;
    end
    st_finish();

    counter_value(ADDR_TRIG_REFUSED, refused);
    if (strobed == PULSES) tb_fail("no self-trigger refused during the test");
    if (refused - refused_before != PULSES - strobed)
      tb_fail($sformatf(
              "TRIG_REFUSED counts %0d during the test, %0d pulses gave no strobe",
              refused - refused_before,
              PULSES - strobed
              ));
    marker_block = link_marker(sb.shadow[ADDR_FORMAT] & 'h1F, sb.shadow[ADDR_LANES]);
    marker_block[7] = 1'b1;
    test_end = link_seen[0][link_plain_test(
        0, first_lane, LINK_PRBS7, 0, marker_block, stop_at
    )].taken;
    for (int b = first_block; b < sb.blocks.size(); b++)
      if (sb.block_cycle[b] <= test_end)
        tb_fail($sformatf("data block %0d taken in cycle %0d, before the test ended in %0d", b,
                          sb.block_cycle[b], test_end));
    check_strobes(0, cycle, "whole test");
    check_timestamps("link test");
    $display("self-triggers during a PRBS7 test: %0d accepted, %0d refused", strobed,
             PULSES - strobed);
  endtask

  // RESET IN MID-RUN
  // Candidates pending and events in flight at the reset. Sync comes in the
  // first cycle after it, then reads of SELF_TRIG and TIMESTAMP, with pulses
  // in the last reset cycle and the first cycle after it. Nothing strobes
  // until the mode is set again, and then the tags start from 0 and the
  // timestamps count from the end of the reset.
  task automatic reset_round(int cycles, bit write_first, ref string summary);
    /*verilator no_inline_task*/
    localparam int DELAY = 300;
    longint last;
    longint after;
    longint pulse;
    longint held;
    int first_read;

    st_more_begin(DELAY, 8);
    sb.gen.occupancy = 0.0;
    for (int i = 0; i < 12; i++) begin
      st_hits_at(cycle + 10, st_random_hits(1e-3));
      wait_cycles(30);
    end

    // Reset, sync and the first commands
    wait_empty_queue();
    cmd_idle(12);
    cmd_reset(cycles);
    cmd_sync();
    if (write_first) cmd_write(int'(sby_pkg::REG_SELF_TRIG), ST_ALL_GROUPS | ST_ENABLE);
    first_read = sb.next_read_id;
    cmd_read(int'(sby_pkg::REG_SELF_TRIG));
    cmd_read(int'(sby_pkg::REG_TIMESTAMP));
    queue_end(last);
    after = last - (write_first ? 13 : 6);
    st_pulse_at(after - 1, 1 + test_rng.below(MATRIX_CCOLS));
    st_pulse_at(after, 1 + test_rng.below(MATRIX_CCOLS));
    if (write_first) begin
      held = after + 9;
      st_pulse_at(held - 1, 1 + test_rng.below(MATRIX_CCOLS));
      st_pulse_at(held + 2, 1 + test_rng.below(MATRIX_CCOLS));
    end

    // The matrix latency follows the delay's reset value once no strobe of
    // the old delay can come
    wait_until(after - longint'(cycles));
    st_matrix(1, RST_SELF_TRIG_DELAY);
    wait_cmds();
    if (port_reset_end != after)
      tb_fail($sformatf("reset ended in cycle %0d, expected %0d", port_reset_end, after));
    expected_strobes.delete();
    ts_strobe.delete();
    ts_expected.delete();
    // FORMAT is back at its reset value, so this event carries no timestamp
    if (write_first) expected_strobes.push_back(held + 2 + RST_SELF_TRIG_DELAY);
    wait_quiet(200);
    if (sb.read_value[first_read] != (write_first ? (ST_ALL_GROUPS | ST_ENABLE) : ST_ALL_GROUPS))
      tb_fail($sformatf("SELF_TRIG reads 0x%04h right after reset", sb.read_value[first_read]));
    if (sb.read_value[first_read+1] != count_at(sb.read_cmd_cycle[first_read+1] + 1))
      tb_fail($sformatf(
              "TIMESTAMP reads 0x%04h right after reset, sampled in cycle %0d after a reset ending in %0d",
              sb.read_value[first_read+1],
              sb.read_cmd_cycle[first_read+1] + 1,
              after
              ));
    wait_until(after + DELAY + RST_SELF_TRIG_DELAY + 50);
    check_strobes(after - longint'(cycles), cycle, "after reset");
    summary = {summary, $sformatf(" %0d cycles%s", cycles, write_first ? " with a write" : "")};
  endtask

  task automatic test_st_reset_mid_run();
    /*verilator no_inline_task*/
    string summary = "";
    longint pulse;
    reset_round(1, 0, summary);
    reset_round(5, 1, summary);
    reset_round(1, 1, summary);

    // The mode again, with the tags counting on from the last reset
    st_setup(128, 16);
    for (int i = 0; i < 6; i++) begin
      pulse = cycle + 10;
      st_pulse_at(pulse, 1 + test_rng.below(MATRIX_CCOLS));
      expect_self_trigger(pulse, 128);
      wait_cycles(40);
    end
    st_finish();
    check_strobes(port_reset_end, cycle, "after the last reset");
    check_timestamps("after reset");
    for (int ev = 0; ev < sby_dec_num_events(); ev++) begin
      int tag;
      int truncated;
      int regions;
      int stream;
      int first_in_stream;
      sby_dec_get_event(ev, tag, truncated, regions, stream, first_in_stream);
      if (tag != ev)
        tb_fail($sformatf("self-trigger %0d after the last reset carries tag %0d", ev, tag));
    end
    $display("reset in mid-run:%s", summary);
  endtask

  // CLOCK-ENABLED FLOPS AT 1E-6 IN SELF-TRIGGERED MODE
  // As power_low_occ, with a pulse cycle instead of a trigger command every
  // 80 cycles on average. The minimum dead time keeps every pulse a
  // candidate, and every pulse carries at least one cluster.
  task automatic test_st_power_low_occ();
    /*verilator no_inline_task*/
    longint table_total = longint'(SBY_FREE_FLOPS);
    longint next_pulse;
    real enabled = 0.0;
    real percent;
    real branch_percent;
    int window = 24_000;
    int in_window = 0;

    foreach (SBY_BRANCH_FLOPS[b]) table_total += longint'(SBY_BRANCH_FLOPS[b]);
    if (table_total != longint'(SBY_TOTAL_FLOPS))
      tb_fail($sformatf("flop table sums to %0d, its total is %0d", table_total, SBY_TOTAL_FLOPS));
    if ($size(SBY_BRANCH_FLOPS) != sby_pkg::NUM_BRANCHES)
      tb_fail($sformatf("flop table has %0d branches, the design %0d", $size(SBY_BRANCH_FLOPS),
                        sby_pkg::NUM_BRANCHES));

    st_more_begin(128, int'(sby_pkg::ST_DEAD_MIN));
    power_cycles = 0;
    foreach (branch_on_cycles[b]) branch_on_cycles[b] = 0;
    power_from = cycle + 2000;
    power_to = power_from + longint'(window);
    next_pulse = cycle + 20;
    while (next_pulse < power_to + 200) begin
      while (next_pulse > cycle + 400) @(negedge i_clk);
      st_hits_at(next_pulse, st_random_hits(1e-6));
      expected_strobes.push_back(next_pulse + 128);
      next_pulse += longint'(3 + int'(-$ln(1.0 - test_rng.uniform()) * 77.0));
    end
    while (cycle < power_to + 2) @(negedge i_clk);
    if (power_cycles != longint'(window))
      tb_fail($sformatf("%0d cycles sampled in a window of %0d", power_cycles, window));
    foreach (port_strobes[i]) if (port_strobes[i] >= power_from && port_strobes[i] < power_to) in_window++;
    if (in_window == 0) tb_fail("no self-trigger in the measurement window");
    st_finish();
    check_strobes(power_from - 2000, cycle, "power window");

    foreach (SBY_BRANCH_FLOPS[b]) enabled += real'(branch_on_cycles[b]) * real'(SBY_BRANCH_FLOPS[b]);
    enabled += real'(power_cycles) * real'(SBY_FREE_FLOPS);
    percent = 100.0 * enabled / (real'(power_cycles) * real'(SBY_TOTAL_FLOPS));
    branch_percent = 100.0 * real'(branch_on_cycles[sby_pkg::BR_SELF_TRIG]) / real'(power_cycles);
    $display("clock-enabled flops in self-triggered mode at occupancy 1e-6, a self-trigger every %0.1f cycles, %0d cycles: %0.2f %% of %0d",
             real'(window) / real'(in_window), window, percent, SBY_TOTAL_FLOPS);
    $display("  self-trigger branch enabled %0.1f %% of the time (%0d flops)", branch_percent,
             SBY_BRANCH_FLOPS[sby_pkg::BR_SELF_TRIG]);
  endtask

  // UPSETS OF THE TIMESTAMP COUNTER AND TABLE
  // Called from the upsets test, after its own upsets have been counted. One
  // copy of the counter and one copy of the timestamp entry of a trigger in
  // flight are flipped for one edge. The TIMESTAMP read, the event's
  // timestamp and the other copies must not change, and SEU_CORRECTED must
  // count both.
`ifndef SBY_NETLIST
  `define SBY_COUNT_COPY0 tb_top.u_dut.u_timestamp.u_count.u_copy0.value_r
  `define SBY_COUNT_COPY1 tb_top.u_dut.u_timestamp.u_count.u_copy1.value_r
  `define SBY_TS_ENTRY_COPY0 tb_top.u_dut.u_trigger_mgr.g_tag[5].u_tag.u_copy0.value_r
  `define SBY_TS_ENTRY_COPY2 tb_top.u_dut.u_trigger_mgr.g_tag[5].u_tag.u_copy2.value_r
  logic [sby_pkg::TS_W-1:0] upset_count_value;
  logic [sby_pkg::TS_W+sby_pkg::TAG_W-1:0] upset_entry_value;  // timestamp above the tag

  task automatic upset_count_copy(logic [sby_pkg::TS_W-1:0] flip);
    @(posedge i_clk);
    #1;
    upset_count_value = `SBY_COUNT_COPY1 ^ flip;
    force `SBY_COUNT_COPY1 = upset_count_value;
    #1;
    release `SBY_COUNT_COPY1;
  endtask

  function automatic bit count_copies_agree();
    return `SBY_COUNT_COPY1 === `SBY_COUNT_COPY0;
  endfunction

  // Timestamp bits of the table entry of ITAG 5
  task automatic upset_entry_copy(logic [sby_pkg::TS_W-1:0] flip);
    @(posedge i_clk);
    #1;
    upset_entry_value = `SBY_TS_ENTRY_COPY2 ^ {flip, sby_pkg::TAG_W'(0)};
    force `SBY_TS_ENTRY_COPY2 = upset_entry_value;
    #1;
    release `SBY_TS_ENTRY_COPY2;
  endtask

  function automatic bit entry_copies_agree();
    return `SBY_TS_ENTRY_COPY2 === `SBY_TS_ENTRY_COPY0;
  endfunction
`endif

  task automatic upsets_timestamp(int seu_before);
    longint pulse;
    int seu;
    int ts;
    expected_strobes.delete();
    ts_strobe.delete();
    ts_expected.delete();

    // Counter copy, between two TIMESTAMP reads
    check_timestamp_read("before the counter upset");
    upset_count_copy(16'h0401);
    wait_cycles(4);
    if (!count_copies_agree()) tb_fail("the upset counter copy was not rewritten from the vote");
    check_timestamp_read("after an upset of one counter copy");
    reg_read(ADDR_SEU_CORRECTED, seu);
    if (seu != seu_before + 1)
      tb_fail($sformatf("SEU_CORRECTED reads %0d after the counter upset, expected %0d", seu,
                        seu_before + 1));

    // Table entry of ITAG 5, held in flight behind the lanes
    drain();
    if (sb.next_itagl % TRIGGERS_IN_FLIGHT > 5) tb_fail("the upsets test moved past ITAG 5");
    reg_write(ADDR_FORMAT, sb.shadow[ADDR_FORMAT] | ST_FORMAT_TS);
    st_setup(64, 16);
    ser_hold = 1;
    while (sb.next_itagl % TRIGGERS_IN_FLIGHT <= 5) begin
      pulse = cycle + 10;
      st_pulse_at(pulse, 1 + test_rng.below(MATRIX_CCOLS));
      expect_self_trigger(pulse, 64);
      wait_until(pulse + 64 + 4);
    end
    upset_entry_copy(16'h8010);
    wait_cycles(4);
    if (!entry_copies_agree()) tb_fail("the upset timestamp entry copy was not rewritten from the vote");

    // A held lane carries no read-back block, so the lanes go first
    ser_hold = 0;
    reg_read(ADDR_SEU_CORRECTED, seu);
    if (seu != seu_before + 2)
      tb_fail($sformatf("SEU_CORRECTED reads %0d after the table upset, expected %0d", seu,
                        seu_before + 2));
    st_enable(0);
  endtask

  // SELF-TRIGGERS IN FLIGHT WHEN ENABLE IS CLEARED
  // Self-triggers wait behind held lanes when a write clears ENABLE. A
  // command decided before the write is refused and one decided after it is
  // accepted, behind the self-triggers in trigger order. Of the pending
  // candidates, the one due in W strobes in W + 1 and a later one is dropped
  // without stepping the tag counter, so the next self-trigger after ENABLE
  // is set again carries the next tag.
  task automatic test_st_enable_clear_in_flight();
    /*verilator no_inline_task*/
    localparam int DELAY = 64;
    longint last;
    longint held;
    longint decided;
    longint pulse;
    int refused_before;
    int refused;
    int self_count = 0;
    int first_command_tag;
    int commands = 0;
    int tag;
    int truncated;
    int regions;
    int stream;
    int first;

    st_more_begin(DELAY, 4);
    counter_value(ADDR_TRIG_REFUSED, refused_before);
    ser_hold = 1;
    for (int i = 0; i < 24; i++) begin
      pulse = cycle + 10;
      st_hits_at(pulse, st_random_hits(1e-4));
      expect_self_trigger(pulse, DELAY);
      self_count++;
      wait_cycles(9);
    end
    st_wait_due();

    // Command, ENABLE clear, command
    first_command_tag = ST_ACCEPTED_TAG + accepted_tag % 32;
    wait_empty_queue();
    cmd_idle(100);
    cmd_trigger(ST_REFUSED_TAG + refused_tag++ % 32);
    cmd_write(ADDR_SELF_TRIG, ST_ALL_GROUPS);
    cmd_trigger(ST_ACCEPTED_TAG + accepted_tag++ % 32);
    queue_end(last);
    held = last - 1;
    decided = last + 1;
    expected_strobes.push_back(decided + 1);
    ts_strobe.push_back(decided + 1);
    ts_expected.push_back(event_ts(decided, DELAY));
    commands++;

    // Pending at the write: due in W - 11 and W kept, due in W + 33 dropped.
    // The pulses in W - 1, W + 1 and W + 6 are ignored.
    pulse = held - DELAY - 10;
    st_pulse_at(pulse, 1 + test_rng.below(MATRIX_CCOLS));
    expect_self_trigger(pulse, DELAY);
    pulse = held - DELAY + 1;
    st_pulse_at(pulse, 1 + test_rng.below(MATRIX_CCOLS));
    expect_self_trigger(pulse, DELAY);
    self_count += 2;
    st_pulse_at(held - 30, 1 + test_rng.below(MATRIX_CCOLS));
    st_pulse_at(held - 1, 1 + test_rng.below(MATRIX_CCOLS));
    st_pulse_at(held + 1, 1 + test_rng.below(MATRIX_CCOLS));
    st_pulse_at(held + 6, 1 + test_rng.below(MATRIX_CCOLS));
    wait_until(held + DELAY + 40);

    // More commands while the self-triggers still wait
    for (int i = 0; i < 5; i++) begin
      accepted_command(3 + test_rng.below(20), DELAY);
      commands++;
    end
    wait_cmds();
    wait_cycles(50);
    check_strobes(0, cycle, $sformatf("ENABLE cleared in cycle %0d with self-triggers in flight", held));
    ser_hold = 0;
    st_drain();
    counter_value(ADDR_TRIG_REFUSED, refused);
    if (refused - refused_before != 1)
      tb_fail($sformatf("TRIG_REFUSED counts %0d around the ENABLE clear, expected the one command",
                        refused - refused_before));

    // ENABLE set again
    st_enable(1'b1);
    pulse = cycle + 10;
    st_pulse_at(pulse, 1 + test_rng.below(MATRIX_CCOLS));
    expect_self_trigger(pulse, DELAY);
    st_finish();
    check_strobes(0, cycle, "whole test");
    check_timestamps("ENABLE cleared with self-triggers in flight");

    // Self-triggers, then the commands, then the last self-trigger
    if (sby_dec_num_events() != self_count + commands + 1)
      tb_fail($sformatf("%0d events, expected %0d self-triggers and %0d commands",
                        sby_dec_num_events(), self_count + 1, commands));
    for (int ev = 0; ev < sby_dec_num_events(); ev++) begin
      int expected;
      sby_dec_get_event(ev, tag, truncated, regions, stream, first);
      if (ev < self_count) expected = ev;
      else if (ev < self_count + commands)
        expected = ST_ACCEPTED_TAG + (first_command_tag - ST_ACCEPTED_TAG + ev - self_count) % 32;
      else expected = self_count;
      if (tag != expected)
        tb_fail($sformatf("event %0d carries tag 0x%02h, expected 0x%02h", ev, tag, expected));
    end
  endtask

  // WRITES THAT LEAVE THE VALUE UNCHANGED
  // Under a pulse train, a write of SELF_TRIG, SELF_TRIG_DELAY or
  // SELF_TRIG_DEAD with the value it already holds clears the unit: pending
  // candidates not due by W are dropped, the dead time ends and W + 1 is the
  // next candidate. A TIMESTAMP write in the same place clears nothing.
  task automatic test_st_write_unchanged();
    /*verilator no_inline_task*/
    localparam int DELAY = 100;
    localparam int DEAD = 60;
    localparam int TRAIN = 260;
    int addrs[] = '{ADDR_SELF_TRIG, ADDR_SELF_TRIG_DELAY, ADDR_SELF_TRIG_DEAD, ADDR_TIMESTAMP};
    int values[] = '{ST_ALL_GROUPS | ST_ENABLE, DELAY, DEAD, 0};
    longint held;
    longint start;
    longint from;
    longint dead_until;
    bit clears;
    int strobes;
    string summary = "";

    st_more_begin(DELAY, DEAD);
    foreach (addrs[a]) begin
      clears = addrs[a] != ADDR_TIMESTAMP;
      if (!clears) values[a] = test_rng.below(ST_COUNT_MOD);
      from = cycle;
      strobes = expected_strobes.size();
      place_write(addrs[a], values[a], 150, held);
      start = held - 130;
      st_pulse_train(start, TRAIN);

      dead_until = -1_000_000;
      for (longint p = start; p < start + TRAIN; p++) begin
        if (clears && (p == held - 1 || p == held)) continue;
        if (clears && p == held + 1) dead_until = -1_000_000;
        if (p <= dead_until) continue;
        dead_until = p + DEAD;
        if (clears && p < held - 1 && p + DELAY - 1 > held) continue;
        expect_self_trigger(p, DELAY);
      end
      wait_until(start + TRAIN + DELAY + 20);
      check_strobes(from, cycle, $sformatf("write of 0x%04h to 0x%02h under a pulse train",
                                           values[a], addrs[a]));
      summary = {summary, $sformatf(" 0x%02h: %0d strobes;", addrs[a],
                                    expected_strobes.size() - strobes)};
    end
    reg_expect(ADDR_SELF_TRIG, ST_ALL_GROUPS | ST_ENABLE, "after the writes");
    st_finish();
    check_strobes(0, cycle, "whole test");
    check_timestamps("unchanged writes");
    $display("writes under a pulse train:%s", summary);
  endtask

  // SELF_TRIG_DELAY CHANGED WITH A SELF-TRIGGER DUE IN W
  // With the old delay D0 and the new D1, a candidate due in W - 1 is decided
  // with D0 and one due in W with D1, so its timestamp is C(P) + D0 - D1,
  // and both strobe in P + D0. One due in W + 1 is dropped and does not step
  // the tag counter, so every event's tag is its index.
  task automatic test_st_delay_write_due();
    /*verilator no_inline_task*/
    int olds[] = '{100, 40, ST_DELAY_MAX, ST_DELAY_MIN};
    int news[] = '{40, 100, ST_DELAY_MIN, ST_DELAY_MAX};
    int offsets[] = '{-1, 0, 1};
    longint held;
    longint pulse;
    longint due;
    longint from;
    int tag;
    int truncated;
    int regions;
    int stream;
    int first;

    st_more_begin(olds[0], ST_DEAD_MIN);
    foreach (olds[d]) begin
      foreach (offsets[k]) begin
        reg_write(ADDR_SELF_TRIG_DELAY, olds[d]);
        st_matrix(1'b1, olds[d]);
        wait_cycles(10);
        from = cycle;
        place_write(ADDR_SELF_TRIG_DELAY, news[d], olds[d] + 30, held);

        // An earlier candidate, the one due near W, and one after W
        pulse = held + longint'(offsets[k]) - longint'(olds[d]) - 9;
        st_pulse_at(pulse, 1 + test_rng.below(MATRIX_CCOLS));
        expect_self_trigger(pulse, olds[d]);
        pulse = held + longint'(offsets[k]) - longint'(olds[d]) + 1;
        due = pulse + longint'(olds[d]) - 1;
        st_pulse_at(pulse, 1 + test_rng.below(MATRIX_CCOLS));
        if (due <= held) begin
          expected_strobes.push_back(pulse + longint'(olds[d]));
          ts_strobe.push_back(pulse + longint'(olds[d]));
          ts_expected.push_back(event_ts(due, (due == held) ? news[d] : olds[d]));
        end
        pulse = held + 1;
        st_pulse_at(pulse, 1 + test_rng.below(MATRIX_CCOLS));
        expect_self_trigger(pulse, news[d]);

        // The matrix latency follows once the strobes of D0 are past
        wait_until(held + 2);
        st_matrix(1'b1, news[d]);
        wait_until(held + longint'(news[d]) + 20);
        check_strobes(from, cycle, $sformatf("SELF_TRIG_DELAY %0d to %0d, due in W + (%0d)", olds[d],
                                             news[d], offsets[k]));
      end
    end
    st_finish();
    check_strobes(0, cycle, "whole test");
    check_timestamps("SELF_TRIG_DELAY written with a self-trigger due");
    for (int ev = 0; ev < sby_dec_num_events(); ev++) begin
      sby_dec_get_event(ev, tag, truncated, regions, stream, first);
      if (tag != ev % 256)
        tb_fail($sformatf("self-trigger %0d carries tag 0x%02h", ev, tag));
    end
    st_expect_no_refusal("delay write");
  endtask

  // 65TH SELF-TRIGGER MEETING A RETIREMENT
  // As refuse_retire, with self-triggers. The oldest of 64 events is held by
  // its status answer on ccol 20, and the time from that answer to the
  // first retirement is taken from IN_FLIGHT reads. The 65th self-trigger,
  // decided in cycle t, is refused when the retirement is at the edge that
  // ends cycle t or later, because a retirement in its own cycle does not
  // rescue it.
  localparam int RETIRE_DELAY = 100;
  localparam longint RETIRE_FIRST = 20;  // first pulse, after the trial start

  // Reads whose last symbol lands in the given cycle
  task automatic place_read(int addr, longint last_symbol);
    /*verilator no_inline_task*/
    longint now;
    longint last;
    wait_empty_queue();
    queue_end(now);
    if (last_symbol - now < 3)
      tb_fail($sformatf("a read cannot end in cycle %0d from cycle %0d", last_symbol, now));
    cmd_idle(int'(last_symbol - now) - 3);
    cmd_read(addr);
    queue_end(last);
    if (last != last_symbol)
      tb_fail($sformatf("read placed for cycle %0d ends in %0d", last_symbol, last));
  endtask

  function automatic longint retire_pulse(longint start, int i);
    /*verilator no_inline_task*/
    return start + RETIRE_FIRST + 3 * longint'(i);
  endfunction

  task automatic st_retire_trial(longint answer_at, longint early_at, longint late_at,
                                 bit extra, output int outcome, output int early_value,
                                 output int late_value);
    /*verilator no_inline_task*/
    longint start;
    int first_index;
    int first_id;
    int reads = 0;
    sby_tb_hit_set hits;

    wait_empty_queue();
    wait_cycles(4);
    first_index = sb.accepted.size();
    first_id = sb.next_read_id;
    start = cycle;
    hold_status_use = first_index;
    hold_status_ccol = 20;
    hold_status_until = start + answer_at;
    for (int i = 0; i < TRIGGERS_IN_FLIGHT + int'(extra); i++) begin
      hits = new();
      hits.add_hit(1 + (i * 7) % MATRIX_CCOLS, i, i % 16, 1 + i % 15);
      st_hits_at(retire_pulse(start, i), hits);
      if (i < TRIGGERS_IN_FLIGHT) expected_strobes.push_back(retire_pulse(start, i) + RETIRE_DELAY);
    end
    if (early_at >= 0) begin
      place_read(ADDR_IN_FLIGHT, start + early_at - 1);
      reads++;
    end
    if (late_at >= 0) begin
      place_read(ADDR_IN_FLIGHT, start + late_at - 1);
      reads++;
    end
    wait_until(retire_pulse(start, TRIGGERS_IN_FLIGHT) + RETIRE_DELAY + 10);
    wait_until(start + answer_at + 2);
    hold_status_use = -1;
    for (int i = 0; i < TRIGGERS_IN_FLIGHT; i++)
      if (!strobe_seen(retire_pulse(start, i) + RETIRE_DELAY))
        tb_fail($sformatf("self-trigger %0d of 64 gave no strobe", i));
    outcome = extra ? int'(strobe_seen(retire_pulse(start, TRIGGERS_IN_FLIGHT) + RETIRE_DELAY)) : -1;
    if (outcome == 1) expected_strobes.push_back(retire_pulse(start, TRIGGERS_IN_FLIGHT) + RETIRE_DELAY);
    st_drain();
    if (sb.next_read_id < first_id + reads) tb_fail("not every IN_FLIGHT read was decoded");
    early_value = (early_at >= 0) ? sb.read_value[first_id] : -1;
    late_value = (late_at >= 0) ? sb.read_value[first_id+reads-1] : -1;
    if (early_at >= 0 && sb.read_cmd_cycle[first_id] + 1 != start + early_at)
      tb_fail($sformatf("IN_FLIGHT read sampled in cycle %0d, placed for %0d",
                        sb.read_cmd_cycle[first_id] + 1, start + early_at));
    if (late_at >= 0 && sb.read_cmd_cycle[first_id+reads-1] + 1 != start + late_at)
      tb_fail($sformatf("IN_FLIGHT read sampled in cycle %0d, placed for %0d",
                        sb.read_cmd_cycle[first_id+reads-1] + 1, start + late_at));
  endtask

  task automatic test_st_refuse_retire();
    /*verilator no_inline_task*/
    localparam longint CAL_ANSWER = 330;
    longint decided = retire_pulse(0, TRIGGERS_IN_FLIGHT) + RETIRE_DELAY - 1;
    int latency = 0;
    bit found = 0;
    int outcome;
    int early_value;
    int late_value;
    int refused_before;
    int refused;
    int expected_refused = 0;
    string pattern = "";

    reg_write(ADDR_LANES, 2);
    reg_write(ADDR_COL_TIMEOUT, 255);
    st_more_begin(RETIRE_DELAY, ST_DEAD_MIN);
    counter_value(ADDR_TRIG_REFUSED, refused_before);

    // Retirement after the held answer
    for (int distance = 0; distance <= 40 && !found; distance++) begin
      st_retire_trial(CAL_ANSWER, CAL_ANSWER - 6, CAL_ANSWER + longint'(distance), 1'b0, outcome,
                      early_value, late_value);
      if (early_value != TRIGGERS_IN_FLIGHT)
        tb_fail($sformatf("IN_FLIGHT reads %0d with 64 self-triggers held", early_value));
      if (late_value < TRIGGERS_IN_FLIGHT) begin
        found = 1;
        latency = distance - 1;
      end
    end
    if (!found) tb_fail("no retirement within 40 cycles of the held status answer");
    $display("first retirement at the edge that ends cycle answer + %0d", latency);

    // The 65th self-trigger is decided in cycle start + decided
    for (int delta = -2; delta <= 2; delta++) begin
      st_retire_trial(decided + longint'(delta) - longint'(latency), -1, -1, 1'b1, outcome,
                      early_value, late_value);
      pattern = {pattern, $sformatf(" %0d %s;", delta, outcome ? "accepted" : "refused")};
      if (outcome == 0) expected_refused++;
      if (outcome != (delta < 0 ? 1 : 0))
        tb_fail($sformatf(
                "65th self-trigger %s with the retirement %0d edge(s) after its decision cycle",
                outcome ? "accepted" : "refused",
                delta
                ));
    end
    $display("65th self-trigger against the retirement edge (edges after the decision):%s", pattern);
    counter_value(ADDR_TRIG_REFUSED, refused);
    if (refused - refused_before != expected_refused)
      tb_fail($sformatf("TRIG_REFUSED counts %0d for %0d refused self-triggers",
                        refused - refused_before, expected_refused));
    st_finish();
    check_strobes(0, cycle, "whole test");
  endtask

  // UPSETS MEETING A TIMESTAMP LOAD AND A TABLE WRITE
  // One copy of the counter is flipped for one edge in the cycle before, in
  // and after the edge that loads a TIMESTAMP write, and one copy of the
  // timestamp entry of ITAG 5 likewise around the decision of the
  // self-trigger that takes that entry. Whichever edge writes, the written
  // value must reach all three copies, SEU_CORRECTED must count exactly one,
  // and the counter and the event's timestamp must be those of the load.
  task automatic test_st_upset_meets_load();
    localparam int DELAY = 64;
    int offsets[] = '{-1, 0, 1};
    longint held;
    longint pulse;
    longint due;
    int seu_before;
    int seu;
    int value;

    st_more_begin(DELAY, ST_DEAD_MIN);
    foreach (offsets[o]) begin
      // Counter copy near the load, with the load edge at the end of W - 1
      counter_value(ADDR_SEU_CORRECTED, seu_before);
      value = test_rng.below(ST_COUNT_MOD);
      place_write(ADDR_TIMESTAMP, value, 20, held);
      pulse = held + 5;
      st_pulse_at(pulse, 1 + test_rng.below(MATRIX_CCOLS));
      expect_self_trigger(pulse, DELAY);
      wait_until(held - 2 + longint'(offsets[o]));
`ifndef SBY_NETLIST
      upset_count_copy(16'h2104);
      wait_cycles(4);
      if (!count_copies_agree())
        tb_fail($sformatf("counter copies differ after an upset %0d cycle(s) from a load",
                          offsets[o]));
`endif
      check_timestamp_read($sformatf("after a load of 0x%04h with an upset %0d cycle(s) from it",
                                     value, offsets[o]));
      counter_value(ADDR_SEU_CORRECTED, seu);
      if (seu - seu_before != 1)
        tb_fail($sformatf("SEU_CORRECTED +%0d for a counter upset %0d cycle(s) from a load",
                          seu - seu_before, offsets[o]));
      st_wait_due();

      // Table entry of ITAG 5 near its write
      while (sb.next_itagl % TRIGGERS_IN_FLIGHT != 5) begin
        pulse = cycle + 6;
        st_pulse_at(pulse, 1 + test_rng.below(MATRIX_CCOLS));
        expect_self_trigger(pulse, DELAY);
        wait_until(pulse + DELAY + 2);
      end
      counter_value(ADDR_SEU_CORRECTED, seu_before);
      pulse = cycle + 10;
      due = pulse + DELAY - 1;
      st_hits_at(pulse, st_random_hits(1e-4));
      expect_self_trigger(pulse, DELAY);
      wait_until(due - 1 + longint'(offsets[o]));
`ifndef SBY_NETLIST
      upset_entry_copy(16'h0420);
      wait_cycles(4);
      if (!entry_copies_agree())
        tb_fail($sformatf("timestamp entry copies differ after an upset %0d cycle(s) from its write",
                          offsets[o]));
`endif
      counter_value(ADDR_SEU_CORRECTED, seu);
      if (seu - seu_before != 1)
        tb_fail($sformatf("SEU_CORRECTED +%0d for an entry upset %0d cycle(s) from its write",
                          seu - seu_before, offsets[o]));
      st_drain();
    end
    st_finish();
    check_strobes(0, cycle, "whole test");
    check_timestamps("upsets near loads and table writes");
  endtask

  task automatic run_st_more_test(input string name, output bit found);
    found = 1'b1;
    case (name)
      "st_enable_clear_pulse": test_st_enable_clear_pulse();
      "st_cmd_refused": test_st_cmd_refused();
      "st_timestamp_load": test_st_timestamp_load();
      "st_timestamp_wrap": test_st_timestamp_wrap();
      "st_format_ts_backlog": test_st_format_ts_backlog();
      "ts_triggered": test_ts_triggered();
      "st_clear": test_st_clear();
      "st_link_test": test_st_link_test();
      "st_reset_mid_run": test_st_reset_mid_run();
      "st_power_low_occ": test_st_power_low_occ();
      "st_enable_clear_in_flight": test_st_enable_clear_in_flight();
      "st_write_unchanged": test_st_write_unchanged();
      "st_delay_write_due": test_st_delay_write_due();
      "st_refuse_retire": test_st_refuse_retire();
      "st_upset_meets_load": test_st_upset_meets_load();
      default: found = 1'b0;
    endcase
  endtask
