  localparam int PACE_WINDOWS = 8;
  localparam int PACE_TRIGGERS = 32;  // per window, one every three cycles
  localparam int PACE_WATERMARK = 16;
  localparam longint PACE_SLACK = 2;  // cycles per event over the architecture figure
  localparam longint SINGLE_WARMUP = 500;
  localparam longint SINGLE_WINDOW = 2500;
  localparam int SINGLE_OUTSTANDING = 32;  // events kept outstanding while a point runs
  localparam int CLEAR_IN_FLIGHT = 40;
  localparam int CLEAR_STAGES = 15;  // units of the cover's record

  // COLUMN READOUT PACE
  // Per group and ITAGL, the last cycle with a status answer or a beat for it
  bit pace_on = 0;
  longint pace_end[COLUMN_GROUPS][NUM_ITAGL];
  longint pace_cycles[COLUMN_GROUPS];
  longint pace_bounds[COLUMN_GROUPS];
  int pace_events = 0;
  int pace_worst_excess = -1000;
  string pace_failures = "";

  always @(posedge tb_top.smp) begin
    if (pace_on && tb_top.rst_n) begin
      if (tb_top.mat_trig)
        for (int g = 0; g < COLUMN_GROUPS; g++) pace_end[g][int'(tb_top.mat_trig_itag)] = -1;
      for (int c = 0; c < MATRIX_CCOLS; c++) begin
        if (tb_top.col_stat_valid[c])
          pace_end[c/GROUP_CCOLS][int'(tb_top.col_stat_itag[c])] = cycle;
        if (tb_top.col_beat_valid[c])
          pace_end[c/GROUP_CCOLS][int'(tb_top.col_beat_itag[c])] = cycle;
      end
    end
  end

  function automatic int columns_with_hits(sby_tb_trigger trig, int group);
    /*verilator no_inline_task*/
    bit [MATRIX_CCOLS-1:0] seen = '0;
    int count = 0;
    foreach (trig.regions[i])
    if ((trig.regions[i].ccol - 1) / GROUP_CCOLS == group) seen[trig.regions[i].ccol-1] = 1'b1;
    foreach (seen[c]) count += int'(seen[c]);
    return count;
  endfunction

  // A window starts on idle groups and needs fewer slots than the buffer shows
  // above the watermark, so no read waits for the output.
  task automatic pace_window();
    /*verilator no_inline_task*/
    sby_tb_hit_set hits[PACE_TRIGGERS];
    sby_tb_region_t regions[$];
    sby_tb_trigger trig;
    int slots[COLUMN_GROUPS];
    int group_regions[COLUMN_GROUPS];
    int attempts = 0;
    int first;
    int group_bound;
    longint bound;
    bit fits;
    longint previous_end;
    longint start;
    longint cost;

    do begin
      fits = 1;
      foreach (slots[g]) slots[g] = 0;
      foreach (hits[i]) begin
        hits[i] = sb.gen.random_hits(1e-3);
        hits[i].to_regions(regions);
        foreach (group_regions[g]) group_regions[g] = 0;
        foreach (regions[r]) group_regions[(regions[r].ccol-1)/GROUP_CCOLS]++;
        foreach (slots[g]) slots[g] += group_regions[g] + group_regions[g] % 2;
      end
      foreach (slots[g]) if (slots[g] > EOC_SHOWN_FREE - PACE_WATERMARK) fits = 0;
      if (++attempts > 20) tb_fail("no pace window fits the end-of-column buffers");
    end while (!fits);

    first = sb.accepted.size();
    foreach (hits[i]) sb.gen.push_directed(hits[i]);
    pace_on = 1;
    for (int i = 0; i < PACE_TRIGGERS; i++) send_trigger(test_rng.below(256));
    wait_cmds();
    wait_quiet(50);
    pace_on = 0;
    if (sb.accepted.size() != first + PACE_TRIGGERS)
      tb_fail("a trigger of the pace window was refused");

    // An event starts at its strobe or at the end of the group's previous one
    for (int g = 0; g < COLUMN_GROUPS; g++) begin
      previous_end = -1;
      for (int i = first; i < first + PACE_TRIGGERS; i++) begin
        trig = sb.accepted[i];
        if (pace_end[g][trig.itagl] < 0)
          tb_fail($sformatf("group %0d never answered for ITAGL %0d", g, trig.itagl));
        start = (previous_end > trig.accept_cycle) ? previous_end : trig.accept_cycle;
        cost  = pace_end[g][trig.itagl] - start;
        if (cost < 0) cost = 0;
        group_bound = 3 + trig.group_regions[g] + columns_with_hits(trig, g);
        bound = longint'(group_bound);
        if (cost - bound > longint'(pace_worst_excess)) pace_worst_excess = int'(cost - bound);
        if (cost > bound + PACE_SLACK)
          pace_failures = {
            pace_failures,
            $sformatf(
                " group %0d event %0d: %0d cycles, bound %0d;", g, i, cost, bound + PACE_SLACK
            )
          };
        pace_cycles[g] += cost;
        pace_bounds[g] += bound;
        if (pace_end[g][trig.itagl] > previous_end) previous_end = pace_end[g][trig.itagl];
      end
    end
    pace_events += PACE_TRIGGERS;
  endtask

  task automatic test_readout_pace();
    /*verilator no_inline_task*/
    longint all_cycles = 0;
    longint all_bounds = 0;
    string  failures;

    reg_write(ADDR_LANES, 2);
    reg_write(ADDR_EOC_WATERMARK, PACE_WATERMARK);
    sb.gen.cluster_sizes = '{1, 2, 3, 5, 10};
    foreach (pace_cycles[g]) begin
      pace_cycles[g] = 0;
      pace_bounds[g] = 0;
    end
    for (int w = 0; w < PACE_WINDOWS; w++) pace_window();
    finish_checks();

    $display(
        "column readout pace, 1e-3 random clusters, %0d windows of %0d triggers every 3 cycles, four lanes, EOC_WATERMARK %0d",
        PACE_WINDOWS, PACE_TRIGGERS, PACE_WATERMARK);
    foreach (pace_cycles[g]) begin
      $display(
          "  group %0d: %0.2f cycles per event, bound %0.2f per event (3 + regions + columns with hits), %0.3f events per cycle",
          g, real'(pace_cycles[g]) / real'(pace_events), real'(pace_bounds[g]) / real'(pace_events),
          real'(pace_events) / real'(pace_cycles[g] > 0 ? pace_cycles[g] : 1));
      all_cycles += pace_cycles[g];
      all_bounds += pace_bounds[g];
    end
    $display(
        "  all groups: %0.2f cycles per event and group, bound %0.2f, largest excess over the bound %0d cycles (slack %0d)",
        real'(all_cycles) / real'(pace_events * COLUMN_GROUPS),
        real'(all_bounds) / real'(pace_events * COLUMN_GROUPS), pace_worst_excess, PACE_SLACK);
    foreach (sb.event_truncated[e]) if (sb.event_truncated[e]) tb_fail("event truncated");
    failures = (pace_failures.len() > 600) ? pace_failures.substr(0, 599) : pace_failures;
    if (failures != "")
      tb_fail({"column readout slower than 3 + regions + columns with hits:", failures});
  endtask

  // PAYLOAD UTILIZATION OF SINGLE CLUSTER SIZES
  function automatic sby_tb_hit_set single_size_hits(int size, bit along_eta);
    /*verilator no_inline_task*/
    int sizes[] = '{size};
    real mean_clusters = 1e-3 * real'(MATRIX_ROWS * MATRIX_COLS) / real'(size);
    int clusters = int'($floor(mean_clusters));
    if (test_rng.uniform() < mean_clusters - $floor(mean_clusters)) clusters++;
    return line_clusters(clusters, sizes, along_eta);
  endfunction

  task automatic test_utilization_single_sizes();
    /*verilator no_inline_task*/
    int sizes[] = '{1, 2, 3, 5, 10};
    longint window_start[$];
    longint window_end[$];
    longint taken[$];
    longint payload[$];
    int lowest[$];
    string labels[$];
    int point;
    int outstanding;
    int block;
    int payload_width;
    int last_bits;
    longint start;
    real ratio;

    reg_write(ADDR_LANES, 2);
    for (int mode = 0; mode < 2; mode++) begin
      reg_write(ADDR_FORMAT, 'h02 | mode);
      foreach (sizes[s]) begin
        for (int eta = 0; eta < 2; eta++) begin
          point = labels.size();
          labels.push_back($sformatf(
                           "%-11s size %2d along %s",
                           (mode == 1) ? "binary tree" : "plain",
                           sizes[s],
                           (eta == 1) ? "eta" : "phi"
                           ));
          lowest.push_back(SINGLE_OUTSTANDING);
          window_start.push_back(-1);
          start = cycle;
          while (cycle < start + SINGLE_WARMUP + SINGLE_WINDOW) begin
            outstanding = sb.accepted.size() - sby_dec_num_events();
            if (window_start[point] < 0 && cycle >= start + SINGLE_WARMUP) begin
              window_start[point] = cycle;
              taken.push_back(blocks_taken);
            end
            if (window_start[point] >= 0 && outstanding < lowest[point])
              lowest[point] = outstanding;
            if (outstanding < SINGLE_OUTSTANDING && cmd_symbols.size() == 0) begin
              sb.gen.push_directed(single_size_hits(sizes[s], eta == 1));
              send_trigger(test_rng.below(256));
            end
            @(negedge i_clk);
          end
          window_end.push_back(cycle);
          taken[point] = blocks_taken - taken[point];
          wait_cmds();
          wait_quiet(50);
        end
      end
    end
    finish_checks();
    foreach (sb.trigger_outcome[i])
      if (sb.trigger_outcome[i] != 1) tb_fail("a trigger of the utilization runs was refused");
    foreach (sb.event_truncated[e]) if (sb.event_truncated[e]) tb_fail("event truncated");

    // Payload bits of the data blocks taken inside each window
    foreach (labels[p]) payload.push_back(0);
    block = 0;
    foreach (sb.stream_blocks[s]) begin
      payload_width = sb.block_format[block].chipid_en ? 61 : 63;
      last_bits = sb.stream_bits[s] - (sb.stream_blocks[s] - 1) * payload_width;
      for (int b = 0; b < sb.stream_blocks[s]; b++)
      foreach (labels[p])
      if (sb.block_cycle[block+b] >= window_start[p] && sb.block_cycle[block+b] < window_end[p])
        payload[p] += (b == sb.stream_blocks[s] - 1) ? longint'(last_bits) : longint'(payload_width);
      block += sb.stream_blocks[s];
    end
    $display(
        "payload utilization, four lanes, 1e-3, one cluster size and direction per point, ToT on, %0d-cycle windows:",
        SINGLE_WINDOW);
    foreach (labels[p]) begin
      ratio = real'(payload[p]) / (64.0 * real'(taken[p]));
      $display("  %s: %5.1f %% (%0d bits in %0d blocks, at least %0d events outstanding)",
               labels[p], 100.0 * ratio, payload[p], taken[p], lowest[p]);
      if (lowest[p] < 8)
        tb_fail($sformatf("%s: only %0d events outstanding in the window", labels[p], lowest[p]));
    end
  endtask

  // LANE-COUNT CHANGE WITH 64 TRIGGERS IN FLIGHT
  // The first event of each round is far larger than the back end holds, so
  // no ITAG retires while the serializers are held. The count is read from
  // IN_FLIGHT on both sides of the LANES write, and a trigger between them
  // must be refused.
  task automatic test_lane_change_64();
    /*verilator no_inline_task*/
    int codes[] = '{0, 2};  // four lanes to one, then one to four
    int first;
    int decoded;
    int outcome;
    int read_before;
    int read_after;
    int big_bits;
    sby_tb_hit_set big;

    reg_write(ADDR_LANES, 2);
    sb.gen.occupancy = 1e-4;
    send_triggers(4, 3, 30);
    drain();
    foreach (codes[r]) begin
      big = sb.gen.random_hits(1e-2);
      big_bits = model_bits(RESET_FORMAT, 'h00, big);
      if (big_bits < 10_000) tb_fail($sformatf("first event holds only %0d bits", big_bits));
      ser_hold = 1;
      wait_cycles(8);
      first   = sb.accepted.size();
      decoded = sby_dec_num_events();
      outcome = sb.trigger_outcome.size();
      sb.gen.push_directed(big);
      for (int i = 1; i < TRIGGERS_IN_FLIGHT; i++) sb.gen.push_directed(sb.gen.random_hits(1e-3));
      for (int i = 0; i < TRIGGERS_IN_FLIGHT; i++) send_trigger(i);
      cmd_idle(8);
      read_before = sb.next_read_id;
      cmd_read(ADDR_IN_FLIGHT);
      send_trigger('hFF);
      cmd_write(ADDR_LANES, codes[r]);
      read_after = sb.next_read_id + 1;
      cmd_read(ADDR_IN_FLIGHT);
      wait_cmds();
      if (sb.next_read_id != read_after + 1) tb_fail("an IN_FLIGHT read was not decoded");
      if (sb.accepted.size() - first != TRIGGERS_IN_FLIGHT)
        tb_fail($sformatf("%0d of 64 triggers accepted", sb.accepted.size() - first));
      if (sb.trigger_outcome.size() != outcome + TRIGGERS_IN_FLIGHT + 1 ||
          sb.trigger_outcome[outcome+TRIGGERS_IN_FLIGHT] != 0)
        tb_fail("the trigger beside the LANES write was not refused");
      wait_cycles(300);
      if (sby_dec_num_events() != decoded) tb_fail("an event left while the serializers were held");

      ser_stall_percent = 30;
      ser_hold = 0;
      drain();
      ser_stall_percent = 0;
      expect_read_value(read_before, TRIGGERS_IN_FLIGHT, "IN_FLIGHT just before the LANES write");
      expect_read_value(read_after, TRIGGERS_IN_FLIGHT, "IN_FLIGHT just after the LANES write");
      if (reasm.active_lanes != lanes_of_code(2'(codes[r])))
        tb_fail($sformatf("%0d lanes active after LANES %0d", reasm.active_lanes, codes[r]));
      $display("round %0d: 64 in flight at the change to %0d lane(s), first event %0d bits", r,
               lanes_of_code(2'(codes[r])), big_bits);
    end
    reg_expect(ADDR_TRIG_REFUSED, codes.size(), "TRIG_REFUSED");
    finish_checks();
    if (reasm.markers_seen < codes.size())
      tb_fail($sformatf(
              "%0d format markers for %0d lane-count changes", reasm.markers_seen, codes.size()));
    foreach (sb.event_truncated[e]) if (sb.event_truncated[e]) tb_fail("event truncated");
  endtask

  // UNITS BUSY AT A CLEAR
  // Each round holds the serializers behind an event far larger than the back
  // end, so 40 triggers are in flight at the clear. The clear comes either a
  // number of cycles after the last trigger with the serializers still held,
  // or a number of cycles after they are released.
`ifndef SBY_NETLIST
  final begin
    logic [CLEAR_STAGES-1:0] busy;
    string names;
    foreach (tb_top.u_cover.clear_busy_record[i]) begin
      busy  = tb_top.u_cover.clear_busy_record[i];
      names = "";
      for (int s = 0; s < CLEAR_STAGES; s++)
      if (busy[s]) names = {names, " ", tb_top.u_cover.clear_stage_names[s]};
      $display("clear %0d in cycle %0d, busy:%s", i, tb_top.u_cover.clear_cycle_record[i],
               names == "" ? " none" : names);
    end
  end
`endif

  task automatic clear_round(int lane_code, bit released, int delay, output int first,
                             output int read_id, output int after);
    /*verilator no_inline_task*/
    sby_tb_hit_set big;
    int records;

    reg_write(ADDR_LANES, lane_code);
    ser_hold = 1;
    wait_cycles(8);
    big = sb.gen.random_hits(1e-2);
    if (model_bits(RESET_FORMAT, 0, big) < 10_000) tb_fail("the first event is too small");
    first = sb.accepted.size();
    sb.gen.push_directed(big);
    for (int i = 1; i < CLEAR_IN_FLIGHT; i++) sb.gen.push_directed(sb.gen.random_hits(1e-4));
    for (int i = 0; i < CLEAR_IN_FLIGHT; i++) send_trigger(i);
    if (released) begin
      wait_cmds();
      wait_cycles(300);
      ser_hold = 0;
      cmd_idle(delay);
    end else begin
      cmd_idle(delay - 4);
    end

    // The read samples IN_FLIGHT in the cycle of the clear symbol
    records = tb_top.u_cover.clear_busy_record.size();
    read_id = sb.next_read_id;
    cmd_read(ADDR_IN_FLIGHT);
    cmd_clear();
    wait_cmds();
    wait_cycles(20);
    ser_hold = 0;
    if (tb_top.u_cover.clear_busy_record.size() != records + 1)
      tb_fail("the clear was not recorded");
    if (sb.accepted.size() != first + CLEAR_IN_FLIGHT)
      tb_fail($sformatf("%0d of %0d triggers accepted", sb.accepted.size() - first, CLEAR_IN_FLIGHT
              ));

    // Two triggers after the clear are read out whole
    after = sb.accepted.size();
    sb.gen.push_directed(region_set(5 + 7 * (delay % 6), 40, 3));
    sb.gen.push_directed(region_set(44, 100, 2));
    send_trigger('hC0);
    cmd_idle(5);
    send_trigger('hC1);
    drain();
  endtask

  task automatic test_clear_busy_units();
    /*verilator no_inline_task*/
    int after_trigger[] = '{6, 8, 10, 13, 17, 24, 40, 70, 120};
    int after_release[] = '{0, 1, 2, 3, 4, 5, 6, 8, 11, 16, 24, 40};
    int delays[$];
    bit released[$];
    int first[$];
    int read_ids[$];
    int after[$];
    int records;
    int index;
    int read_id;
    int start;
    int next;
    string after_what;
    logic [CLEAR_STAGES-1:0] reached;
    string missing = "";

`ifdef SBY_NETLIST
    tb_fail("the busy units are read from the unit ports, which the netlist does not keep");
`endif
    if ($size(tb_top.u_cover.clear_stage_names) != CLEAR_STAGES)
      tb_fail("the cover's record of busy units has another length");
    sb.gen.occupancy = 1e-4;
    records = tb_top.u_cover.clear_busy_record.size();
    foreach (after_trigger[i]) begin
      delays.push_back(after_trigger[i]);
      released.push_back(0);
    end
    foreach (after_release[i]) begin
      delays.push_back(after_release[i]);
      released.push_back(1);
    end
    foreach (delays[r]) begin
      clear_round((r % 2 == 0) ? 2 : 0, released[r], delays[r], index, read_id, start);
      first.push_back(index);
      read_ids.push_back(read_id);
      after.push_back(start);
    end
    finish_checks(0);
    reg_expect(ADDR_COL_ERRORS, 0, "COL_ERRORS");
    reg_expect(ADDR_TRIG_REFUSED, 0, "TRIG_REFUSED");

    // Every accepted tag once and in order is the scoreboard's check. Each
    // round adds the shape the clear must give.
    reached = '0;
    foreach (delays[r]) begin
      expect_read_value(read_ids[r], CLEAR_IN_FLIGHT, $sformatf("IN_FLIGHT at clear %0d", r));
      if (!sb.event_truncated[first[r]] || !is_prefix(first[r]))
        tb_fail($sformatf(
                "round %0d: the event being sent at the clear is not a prefix with the marker", r));
      for (int e = first[r] + 1; e < first[r] + CLEAR_IN_FLIGHT; e++)
      if (!sb.event_truncated[e] || sb.event_regions[e] != 0)
        tb_fail($sformatf(
                "round %0d: event %0d in flight at the clear is not its tag and the marker", r, e));
      next = (r + 1 < delays.size()) ? first[r+1] : sb.accepted.size();
      for (int e = after[r]; e < next; e++)
      if (sb.event_truncated[e] || sb.event_regions[e] != sb.accepted[e].regions.size())
        tb_fail($sformatf("round %0d: event %0d after the clear is not whole", r, e));
      reached |= tb_top.u_cover.clear_busy_record[records+r];
      after_what = "last trigger";
      if (released[r]) after_what = "release";
      $display(
          "round %0d: %0d lane(s), clear %0d cycles after the %s, first event kept %0d regions", r,
          (r % 2 == 0) ? 4 : 1, delays[r], after_what, sb.event_regions[first[r]]);
    end
    for (int s = 0; s < CLEAR_STAGES; s++)
      if (!reached[s]) missing = {missing, " ", tb_top.u_cover.clear_stage_names[s]};
    if (missing != "") tb_fail({"no clear of the test found these units busy:", missing});
  endtask

  task automatic run_review_test(string name, output bit found);
    /*verilator no_inline_task*/
    found = 1;
    case (name)
      "readout_pace": test_readout_pace();
      "utilization_single_sizes": test_utilization_single_sizes();
      "lane_change_64": test_lane_change_64();
      "clear_busy_units": test_clear_busy_units();
      default: found = 0;
    endcase
  endtask
