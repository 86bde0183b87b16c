  // AGGREGATION TESTS
  localparam int AGG_OUR_CHIP_ID = 0;
  localparam real AGG_LOAD = 0.7;  // share of the capacity table's rate a neighbor may peak at

  // LANES code and hit-map mode from +LANES=<code> and +TREE=<0|1>
  task automatic agg_plusargs(output int lane_code, output int tree);
    /*verilator no_inline_task*/
    int value;
    lane_code = 2;
    tree = 0;
    if ($value$plusargs("LANES=%d", value)) lane_code = value;
    if ($value$plusargs("TREE=%d", value)) tree = (value != 0) ? 1 : 0;
  endtask

  // Our chip with chip ID enabled, and one trigger so that the deal opens
  task automatic agg_our_chip(int lane_code, int tree);
    /*verilator no_inline_task*/
    longint start = cycle;
    reg_write(ADDR_LANES, lane_code);
    reg_write(ADDR_FORMAT, 'h02 | tree | 'h04 | (AGG_OUR_CHIP_ID << 3));
    sb.gen.push_directed(region_set(1 + test_rng.below(48), test_rng.below(190), 2));
    send_trigger(test_rng.below(256));
    while (!reasm.fmt.chipid_en ||
           lanes_of_code(reasm.fmt.lane_code) != lanes_of_code(2'(lane_code))) begin
      @(negedge i_clk);
      if (cycle - start > 20_000) tb_fail("our format with chip ID never reached the lanes");
    end
  endtask

  // Gap rate that keeps a neighbor's peak below its part of the capacity
  // table: L/4 blocks per cycle while ours do not wait, 3L/16 while they do.
  function automatic real agg_gap_for(int lane_code, int neighbors);
    /*verilator no_inline_task*/
    real peak = AGG_LOAD * 3.0 * real'(lanes_of_code(2'(lane_code))) / 16.0 / real'(neighbors);
    real extra;
    if (peak >= 0.25) return 0.0;
    extra = 1.0 / peak - 4.0;
    return extra / (extra + 1.0);
  endfunction

  // Our triggers at the given occupancy, with a mean gap, for a number of cycles
  task automatic agg_our_traffic(real occupancy, int mean_gap, longint cycles);
    /*verilator no_inline_task*/
    longint end_cycle = cycle + cycles;
    sb.gen.occupancy = occupancy;
    while (cycle < end_cycle) begin
      send_trigger(test_rng.below(256));
      cmd_idle(test_rng.below(2 * mean_gap));
      wait_cmds();
    end
  endtask

  // ONE, TWO AND THREE NEIGHBORS
  // Each neighbor starts before its input is enabled, so its input meets the
  // start rule in the middle of traffic. A neighbor peaks at 70 % of its
  // part of the capacity and averages half of that.
  task automatic agg_neighbors_test(int inputs[$], int same_id_input);
    /*verilator no_inline_task*/
    int lane_code;
    int tree;
    int data;
    int format;
    int control_types[] = '{'h00, 'h05, 'h92, 'hFF};
    real gap;
    real peak;
    real blocks_per_event = 50.0;
    longint phase_cycles;
    agg_plusargs(lane_code, tree);
    gap  = agg_gap_for(lane_code, inputs.size());
    peak = 1.0 / (4.0 + gap / (1.0 - gap));
    foreach (inputs[i]) begin
      format = tree | 'h02 | (test_rng.below(2) ? 'h80 : 0);
      agg_neighbor(inputs[i], inputs[i] + 1, format);
      agg_workload(inputs[i], 1e-3, 1 + test_rng.below(4), 0.5 * peak / blocks_per_event);
      agg_traffic(inputs[i], gap, 0.002, 0.2, 0.0);
      agg_start(inputs[i]);
    end
    agg_our_chip(lane_code, tree);
    phase_cycles = longint'(6000 * (3 - lane_code));
    wait_cycles(300);
    foreach (inputs[i]) agg_start_input(inputs[i]);

    // Traffic with reads, a link test and stray control blocks of each neighbor
    agg_our_traffic(1e-4, 300, phase_cycles);
    foreach (inputs[i]) sby_nb_link_test(inputs[i], 1, 0, 12 + test_rng.below(20));
    agg_read_all(ADDR_CHIP_ID_CODE, data);
    foreach (inputs[i]) foreach (control_types[t])
      agg_inject(inputs[i], 1'b1, {8'(control_types[t]), 56'(test_rng.next())});
    for (int k = 0; k < 3 && same_id_input >= 0; k++) begin
      agg_inject_our_id_stream(same_id_input, 1 + k);
      wait_cycles(500);
    end
    agg_our_traffic(1e-4, 300, phase_cycles);
    agg_read_all(ADDR_FORMAT, data);
    agg_our_traffic(1e-4, 300, phase_cycles);
    agg_finish(1, same_id_input < 0);

    foreach (inputs[i]) begin
      if (agg_result_cuts[inputs[i]] != 0 ||
          (inputs[i] != same_id_input && agg_result_missing[inputs[i]] != 0))
        tb_fail($sformatf("input %0d: %0d blocks dropped and %0d cuts within the capacity",
                          inputs[i], agg_result_missing[inputs[i]], agg_result_cuts[inputs[i]]));
      if (agg_result_streams[inputs[i]] < 3)
        tb_fail($sformatf("input %0d: only %0d neighbor streams reproduced", inputs[i],
                          agg_result_streams[inputs[i]]));
      if (agg_result_errors[inputs[i]] !=
          control_types.size() + ((inputs[i] == same_id_input) ? 3 : 0))
        tb_fail($sformatf("input %0d: %0d errors counted for %0d control blocks of unknown type and %0d streams with our chip ID",
                          inputs[i], agg_result_errors[inputs[i]], control_types.size(),
                          (inputs[i] == same_id_input) ? 3 : 0));
      if (inputs[i] == same_id_input && agg_result_missing[inputs[i]] != 6)
        tb_fail($sformatf("input %0d: %0d blocks dropped, the streams with our chip ID hold 6",
                          inputs[i], agg_result_missing[inputs[i]]));
    end
    $display("neighbors on inputs %p at %0d lane(s), %s mode: gap rate %0.2f, longest neighbor run %0d",
             inputs, lanes_of_code(2'(lane_code)), tree ? "binary-tree" : "plain", gap,
             reasm.agg_longest_run);
  endtask

  task automatic test_agg_one_neighbor();
    /*verilator no_inline_task*/
    agg_neighbors_test('{0}, -1);
  endtask

  task automatic test_agg_two_neighbors();
    /*verilator no_inline_task*/
    agg_neighbors_test('{0, 2}, 2);
  endtask

  task automatic test_agg_three_neighbors();
    /*verilator no_inline_task*/
    agg_neighbors_test('{0, 1, 2}, -1);
  endtask

  // THREE FULL-RATE NEIGHBORS ON FOUR LANES
  // Our triggers come as fast as the command port allows, so ours always
  // wait and the own share alone carries our data.
  task automatic test_agg_full_rate_1e3();
    /*verilator no_inline_task*/
    int refused_read;
    int accepted_read;
    int refused = 0;
    int accepted = 0;
    for (int n = 0; n < AGG_INPUTS; n++) begin
      agg_neighbor(n, n + 1, 'h02 | (n & 1));
      agg_workload(n, 1e-3, 16, 1.0);
      agg_start(n);
    end
    agg_our_chip(2, 0);
    for (int n = 0; n < AGG_INPUTS; n++) agg_start_input(n);
    sb.gen.occupancy = 1e-3;
    for (int i = 0; i < 1200; i++) begin
      send_trigger(test_rng.below(256));
      while (cmd_symbols.size() > 3) @(negedge i_clk);
    end
    wait_cmds();
    agg_drain();
    reg_read(ADDR_TRIG_REFUSED, refused_read);
    reg_read(ADDR_TRIG_ACCEPTED, accepted_read);
    agg_finish();
    foreach (sb.trigger_outcome[i])
      if (sb.trigger_outcome[i] == 1) accepted++;
      else refused++;
    $display("full rate: %0d of our triggers accepted and %0d refused, %0d turns of our share, longest neighbor run %0d, %0d inside a stream of ours",
             accepted, refused, reasm.agg_own_turns, reasm.agg_longest_run,
             reasm.agg_longest_inner_run);
    if (refused == 0) tb_fail("our triggers never reached 64 in flight");
    if (refused_read != refused || accepted_read != accepted)
      tb_fail($sformatf("TRIG_REFUSED %0d and TRIG_ACCEPTED %0d, the scoreboard %0d and %0d",
                        refused_read, accepted_read, refused, accepted));
    if (reasm.agg_own_turns == 0) tb_fail("our block never followed three neighbor blocks");
    for (int n = 0; n < AGG_INPUTS; n++)
      if (agg_result_events[n] < 50)
        tb_fail($sformatf("input %0d: only %0d neighbor events", n, agg_result_events[n]));
  endtask

  // NEIGHBOR LATENCY ON AN IDLE CHIP
  // A read-back block and a one-block stream on each input, placed at each
  // phase of lane 0's serializer, at one and four lanes
  localparam int AGG_LATENCY = 3;  // port to lane, from the specification

  task automatic agg_time_block(int n, bit readback, int offset, ref int latencies[$]);
    /*verilator no_inline_task*/
    longint start;
    int phase = tb_top.g_lane[0].u_serializer.phase;
    agg_stop(n);
    wait_cycles(8);
    if (readback) sby_nb_readback(n, ADDR_LANES, test_rng.below('h10000));
    else sby_nb_trigger(n);
    while ((cycle - longint'(phase) - longint'(offset)) % 4 != 0) @(negedge i_clk);
    agg_watch_armed[n] = 1;
    agg_start(n);
    start = cycle;
    while (agg_watch_armed[n] || agg_watch_active) begin
      @(negedge i_clk);
      if (cycle - start > 2000)
        tb_fail($sformatf("input %0d: %s block never reached a lane", n,
                          readback ? "read-back" : "data"));
    end
    latencies.push_back(int'(agg_watch_lane - agg_watch_port));
    $display("input %0d, %s block on the port in cycle %0d (serializer phase %0d): lane %0d presents it in cycle %0d, %0d cycles",
             n, readback ? "read-back" : "data", agg_watch_port, (agg_watch_port - phase) % 4,
             agg_watch_lane_number, agg_watch_lane, agg_watch_lane - agg_watch_port);
    wait_quiet(100);
  endtask

  task automatic test_agg_latency_idle();
    /*verilator no_inline_task*/
    int latencies[$];
    int codes[] = '{0, 2};
    for (int n = 0; n < AGG_INPUTS; n++) begin
      agg_neighbor(n, n + 1, 'h02);
      agg_workload(n, 0.0, 1, 0.0);
    end
    agg_our_chip(0, 0);
    // The first stream of a neighbor follows its marker, so one goes first
    for (int n = 0; n < AGG_INPUTS; n++) begin
      agg_start(n);
      agg_start_input(n);
      sby_nb_trigger(n);
    end
    foreach (codes[c]) begin
      if (c > 0) agg_our_chip(codes[c], 0);
      wait_quiet(200);
      for (int n = 0; n < AGG_INPUTS; n++)
        for (int kind = 0; kind < 2; kind++)
          for (int offset = 0; offset < 4; offset++)
            agg_time_block(n, kind == 0, offset, latencies);
    end
    agg_finish();
    latencies.sort();
    $display("neighbor block latency on an idle chip: %0d to %0d cycles from the port to a lane",
             latencies[0], latencies[latencies.size()-1]);
    if (AGG_LATENCY < 0) tb_fail("the specification gives no latency figure to check against");
    if (latencies[0] != AGG_LATENCY || latencies[latencies.size()-1] != AGG_LATENCY)
      tb_fail($sformatf("latency %0d to %0d cycles, the specification gives %0d",
                        latencies[0], latencies[latencies.size()-1], AGG_LATENCY));
  endtask

  // RESET IN MID-TRAFFIC
  // Full-rate neighbors started one cycle apart cover three of every four
  // cycles, and the reset is placed so that its last cycle and the cycle
  // after it both carry neighbor blocks. Held lanes fill the FIFOs and make
  // the inputs owe cuts first.
  task automatic agg_reset_with_traffic(int cycles);
    /*verilator no_inline_task*/
    int free_phase = 0;
    int data;
    longint last_reset;
    bit [63:0] block;
    longint at;
    bit covered[2];
    ser_hold = 1;
    wait_cycles(200);
    for (int n = 0; n < AGG_INPUTS; n++) begin
      void'(sby_nb_get_sent(n, sby_nb_num_sent(n) - 1, block, at));
      free_phase += int'(at % 4);
    end
    free_phase = 6 - free_phase;  // the residue no neighbor uses
    while ((cycle + longint'(cycles) - longint'(free_phase) - 2) % 4 != 0) @(negedge i_clk);
    cmd_reset(cycles);
    cmd_sync();
    wait_cmds();
    ser_hold = 0;
    last_reset = sb.epoch_start - 1;
    covered = '{0, 0};
    for (int n = 0; n < AGG_INPUTS; n++) begin
      if (sby_nb_sent_index(n, last_reset) != sby_nb_sent_index(n, last_reset + 1)) covered[0] = 1;
      if (sby_nb_sent_index(n, last_reset + 1) != sby_nb_sent_index(n, last_reset + 2))
        covered[1] = 1;
    end
    $display("reset of %0d cycles ending in cycle %0d: neighbor block in its last cycle %0d, in the cycle after %0d",
             cycles, last_reset, covered[0], covered[1]);
    if (!covered[0] || !covered[1])
      tb_fail("the reset was not placed between two neighbor blocks");
    reg_expect(ADDR_AGG_CTRL, 0, "after reset");
    for (int n = 0; n < AGG_INPUTS; n++) begin
      reg_expect(ADDR_AGG_FORWARDED + n, 0, "after reset");
      reg_expect(ADDR_AGG_DROPPED + n, 0, "after reset");
      reg_expect(ADDR_AGG_ERRORS + n, 0, "after reset");
    end
    agg_our_chip(2, 0);
    wait_cycles(100);
    for (int n = 0; n < AGG_INPUTS; n++) agg_start_input(n);
  endtask

  task automatic test_agg_reset_mid();
    /*verilator no_inline_task*/
    for (int n = 0; n < AGG_INPUTS; n++) begin
      agg_neighbor(n, n + 1, 'h02 | (n & 1));
      agg_workload(n, 1e-4, 4, 1.0);
    end
    agg_our_chip(2, 0);
    for (int n = 0; n < AGG_INPUTS; n++) begin
      agg_start(n);
      wait_cycles(1);
    end
    for (int n = 0; n < AGG_INPUTS; n++) agg_start_input(n);
    agg_our_traffic(1e-3, 100, 2000);
    agg_reset_with_traffic(1);
    agg_our_traffic(1e-3, 100, 2000);
    agg_reset_with_traffic(5);
    agg_our_traffic(1e-4, 300, 3000);
    agg_finish();
    for (int n = 0; n < AGG_INPUTS; n++)
      if (agg_result_streams[n] < 5)
        tb_fail($sformatf("input %0d: only %0d neighbor streams after the last reset", n,
                          agg_result_streams[n]));
  endtask

  // CLEAR IN MID-TRAFFIC
  // First within the capacity, where a clear must cost no neighbor block,
  // then with held lanes, full FIFOs and cuts owed at the clear.
  task automatic test_agg_clear_mid();
    /*verilator no_inline_task*/
    int codes[] = '{0, 2};
    int dropped;
    int dropped_before[AGG_INPUTS];
    real gap;
    for (int n = 0; n < AGG_INPUTS; n++) begin
      agg_neighbor(n, n + 1, 'h03 - (n & 1));
      agg_workload(n, 1e-4, 4, 0.01);
    end
    agg_our_chip(0, 0);
    for (int n = 0; n < AGG_INPUTS; n++) begin
      agg_start(n);
      agg_start_input(n);
    end
    foreach (codes[c]) begin
      gap = agg_gap_for(codes[c], AGG_INPUTS);
      for (int n = 0; n < AGG_INPUTS; n++) agg_traffic(n, gap, 0.002, 0.0, 0.0);
      if (c > 0) agg_our_chip(codes[c], 0);
      for (int n = 0; n < AGG_INPUTS; n++) reg_read(ADDR_AGG_DROPPED + n, dropped_before[n]);
      for (int k = 0; k < 3; k++) begin
        agg_our_traffic(1e-4, 200, 800);
        sb.gen.occupancy = 1e-3;
        send_triggers(6, 3, 6);
        cmd_clear();
        wait_cmds();
      end
      agg_our_traffic(1e-4, 200, 1000);
      for (int n = 0; n < AGG_INPUTS; n++) begin
        reg_read(ADDR_AGG_DROPPED + n, dropped);
        if (dropped != dropped_before[n])
          tb_fail($sformatf("input %0d: %0d blocks dropped within the capacity with clears", n,
                            dropped - dropped_before[n]));
      end

      // Held lanes, then a clear with the FIFOs full
      for (int n = 0; n < AGG_INPUTS; n++) agg_traffic(n, 0.0, 0.002, 0.0, 0.0);
      sb.gen.occupancy = 1e-3;
      send_triggers(10, 3, 6);
      ser_hold = 1;
      wait_cycles(300);
      cmd_clear();
      wait_cmds();
      wait_cycles(50);
      ser_hold = 0;
      agg_our_traffic(1e-4, 200, 1500);
    end
    agg_finish(0, 0);
    for (int n = 0; n < AGG_INPUTS; n++) begin
      if (agg_result_cuts[n] == 0)
        tb_fail($sformatf("input %0d: the held lanes cut no stream", n));
      if (agg_result_streams[n] < 5)
        tb_fail($sformatf("input %0d: only %0d neighbor streams reproduced", n,
                          agg_result_streams[n]));
    end
  endtask

  // AGG_CTRL AND NEIGHBOR BLOCKS RIGHT AFTER RESET
  // Blocks on every port in the first cycle after reset, then sync and an
  // AGG_CTRL write that enables every input. Input 0 has a read-back block on
  // the port in E, input 1 a stream start in E - 1 and input 2 a stream start
  // in E. Our reset format has chip ID off, so the read-back block meets the
  // start rule and is dropped and counted.
  task automatic test_agg_reset_first_cycle();
    /*verilator no_inline_task*/
    bit [63:0] readback = {8'(BLOCK_READBACK), 8'(ADDR_LANES), 16'h0001, 32'h0};
    longint applied;
    for (int n = 0; n < AGG_INPUTS; n++) begin
      agg_neighbor(n, n + 1, 'h02);
      agg_workload(n, 1e-4, 2, 0.0);
    end
    agg_force_after_reset(0, 1'b1, readback);
    agg_force_after_reset(1, 1'b0, {1'b1, 2'd2, 61'(test_rng.next())});
    agg_force_after_reset(2, 1'b1, {8'(BLOCK_FORMAT), 48'h0, 8'h16});
    agg_edge_blocks(0, 1'b0, '0, 1'b1, {1'b1, readback});
    agg_edge_blocks(1, 1'b1, {1'b0, 1'b1, 2'd2, 61'(test_rng.next())}, 1'b0, '0);
    agg_edge_blocks(2, 1'b0, '0, 1'b1, {1'b0, 1'b1, 2'd3, 61'(test_rng.next())});
    cmd_reset(3);
    cmd_sync();
    cmd_write(ADDR_AGG_CTRL, 'h7);
    wait_cmds();
    applied = sb.value_from[ADDR_AGG_CTRL][sb.value_from[ADDR_AGG_CTRL].size()-1];
    for (int n = 0; n < AGG_INPUTS; n++) begin
      if (agg_force_pending[n] || agg_edge_before_pending[n] || agg_edge_at_pending[n])
        tb_fail($sformatf("input %0d: a block meant for the reset or the enable never went", n));
      sby_rx_format(1 + n, agg_format_before(n, applied));
    end
    $display("first cycle after reset %0d, AGG_CTRL written with its last symbol in %0d, E = %0d",
             agg_force_cycle[0], applied - 2, applied);
    if (applied != agg_force_cycle[0] + 9)
      tb_fail("the AGG_CTRL write was not the first command after the sync");
    reg_expect(ADDR_AGG_CTRL, 'h7, "written right after reset");
    agg_extra_dropped[0] = 1;

    agg_our_chip(2, 0);
    for (int n = 0; n < AGG_INPUTS; n++) begin
      agg_workload(n, 1e-4, 2, 0.01);
      agg_start(n);
    end
    agg_our_traffic(1e-4, 200, 4000);
    agg_finish(1, 0);
    for (int n = 0; n < AGG_INPUTS; n++) begin
      if (agg_result_missing[n] != agg_extra_dropped[n] || agg_result_cuts[n] != 0)
        tb_fail($sformatf("input %0d: %0d dropped and %0d cuts, expected %0d and none", n,
                          agg_result_missing[n], agg_result_cuts[n], agg_extra_dropped[n]));
      if (agg_result_streams[n] < 3)
        tb_fail($sformatf("input %0d: only %0d neighbor streams reproduced", n,
                          agg_result_streams[n]));
    end
  endtask

  // CLOCK-ENABLED FLOPS WITH NEIGHBORS
  // Three windows of power_low_occ's size, each with the same triggers and
  // hits of ours at 1e-6 and the same serializer phase: no neighbor traffic,
  // three ports busy with every enable clear, and every input enabled.
  task automatic agg_power_window(string label, ref real percent, ref longint port_on[3],
                                  ref longint fifo_on[3], ref int port_blocks[3]);
    /*verilator no_inline_task*/
    real enabled = 0.0;
    int window = 24_000;
    int gap;
    longint first;
    test_rng.reseed(seed * 4099 + 17);
    sb.gen.rng.reseed(seed * 8191 + 3);
    sb.gen.occupancy = 1e-6;
    sb.gen.cluster_sizes = '{1, 2, 3, 5, 10};
    while (cycle % 4 != 0) @(negedge i_clk);
    power_cycles = 0;
    foreach (branch_on_cycles[b]) branch_on_cycles[b] = 0;
    power_from = cycle + 2000;
    power_to   = power_from + longint'(window);
    for (int n = 0; n < AGG_INPUTS; n++) port_blocks[n] = -sby_nb_sent_index(n, power_from);
    while (cycle + longint'(cmd_symbols.size()) < power_to + 200) begin
      gap = 3 + int'(-$ln(1.0 - test_rng.uniform()) * 77.0);
      send_trigger(test_rng.below(256));
      cmd_idle(gap - 3);
      while (cmd_symbols.size() > 400) @(negedge i_clk);
    end
    while (cycle < power_to + 2) @(negedge i_clk);
    if (power_cycles != longint'(window))
      tb_fail($sformatf("%0d cycles sampled in a window of %0d", power_cycles, window));
    foreach (SBY_BRANCH_FLOPS[b])
      enabled += real'(branch_on_cycles[b]) * real'(SBY_BRANCH_FLOPS[b]);
    enabled += real'(power_cycles) * real'(SBY_FREE_FLOPS);
    percent = 100.0 * enabled / (real'(power_cycles) * real'(SBY_TOTAL_FLOPS));
    for (int n = 0; n < AGG_INPUTS; n++) begin
      port_on[n] = branch_on_cycles[sby_pkg::BR_AGG_PORT+n];
      fifo_on[n] = branch_on_cycles[sby_pkg::BR_AGG_FIFO+n];
      port_blocks[n] += sby_nb_sent_index(n, power_to);
    end
    $display("clock-enabled flops at occupancy 1e-06, one lane, %s: %0.3f %% of %0d", label,
             percent, SBY_TOTAL_FLOPS);
    for (int n = 0; n < AGG_INPUTS; n++)
      $display("  input %0d: port branch on %0d and FIFO branch on %0d of %0d cycles, %0d blocks other than idle on the port",
               n, port_on[n], fifo_on[n], window, port_blocks[n]);
  endtask

  task automatic test_agg_power();
    /*verilator no_inline_task*/
    real quiet_percent;
    real busy_percent;
    real enabled_percent;
    longint port_on[3];
    longint fifo_on[3];
    int port_blocks[3];
    if ($size(SBY_BRANCH_FLOPS) != sby_pkg::NUM_BRANCHES)
      tb_fail($sformatf("flop table has %0d branches, the design %0d", $size(SBY_BRANCH_FLOPS),
                        sby_pkg::NUM_BRANCHES));
    for (int n = 0; n < AGG_INPUTS; n++) begin
      agg_neighbor(n, n + 1, 'h02);
      agg_workload(n, 1e-6, 1, 1.0 / 80.0);
    end
    agg_our_chip(0, 0);

    agg_power_window("no neighbor traffic", quiet_percent, port_on, fifo_on, port_blocks);
    for (int n = 0; n < AGG_INPUTS; n++)
      if (port_on[n] != 0 || fifo_on[n] != 0)
        tb_fail($sformatf("input %0d: branches on with its enable clear and no traffic", n));

    for (int n = 0; n < AGG_INPUTS; n++) agg_start(n);
    agg_power_window("every enable clear, three ports busy", busy_percent, port_on, fifo_on,
                     port_blocks);
    for (int n = 0; n < AGG_INPUTS; n++) begin
      if (port_on[n] != 0 || fifo_on[n] != 0)
        tb_fail($sformatf("input %0d: branches on with its enable clear", n));
      if (port_blocks[n] == 0) tb_fail($sformatf("neighbor %0d sent nothing in the window", n));
    end
    if (busy_percent > quiet_percent + 0.01)
      tb_fail($sformatf(
              "%0.3f %% of flops clock-enabled with busy ports and every enable clear, %0.3f %% without neighbor traffic",
              busy_percent, quiet_percent));

    for (int n = 0; n < AGG_INPUTS; n++) agg_start_input(n);
    agg_power_window("every input enabled, neighbors at 1e-06", enabled_percent, port_on, fifo_on,
                     port_blocks);
    for (int n = 0; n < AGG_INPUTS; n++) begin
      if (port_on[n] != 24_000)
        tb_fail($sformatf("input %0d: port branch on %0d of 24000 cycles with its enable set", n,
                          port_on[n]));
      if (fifo_on[n] > 8 * longint'(port_blocks[n]))
        tb_fail($sformatf("input %0d: FIFO branch on %0d cycles for %0d blocks other than idle", n,
                          fifo_on[n], port_blocks[n]));
    end
    $display("clock-enabled flops at 1e-06: %0.3f %% without neighbors, %0.3f %% with busy ports and every enable clear, %0.3f %% with three inputs enabled",
             quiet_percent, busy_percent, enabled_percent);
    if (quiet_percent > 15.0 || busy_percent > 15.0)
      tb_fail("clock-enabled fraction with every enable clear above the 15 % target");
    agg_finish();
  endtask

  task automatic run_agg_test(input string name, output bit found);
    found = 1'b1;
    case (name)
      "agg_one_neighbor": test_agg_one_neighbor();
      "agg_two_neighbors": test_agg_two_neighbors();
      "agg_three_neighbors": test_agg_three_neighbors();
      "agg_full_rate_1e3": test_agg_full_rate_1e3();
      "agg_latency_idle": test_agg_latency_idle();
      "agg_reset_mid": test_agg_reset_mid();
      "agg_clear_mid": test_agg_clear_mid();
      "agg_reset_first_cycle": test_agg_reset_first_cycle();
      "agg_power": test_agg_power();
      default: found = 1'b0;
    endcase
  endtask
