  // NEIGHBOR CHIPS
  // Neighbor model n is a C-model chip on aggregation input n. Tasks for the
  // aggregation tests, also called by the design-review tests:
  //   agg_neighbor(n, chip_id, format)      set up neighbor n (marker byte), stopped
  //   agg_workload(n, occupancy, events_per_stream, trigger_rate)
  //   agg_traffic(n, gap_rate, readback_rate, format_rate, test_rate)
  //   agg_start(n), agg_stop(n)             its lane on the port, or no block at all
  //   agg_enable(mask)                      AGG_CTRL write, bit n for input n
  //   agg_start_input(n)                    bit n set, then a read every running neighbor answers
  //   agg_read_all(addr, data)              our read, answered by every running neighbor too
  //   agg_quiet(n)                          no new trigger, read-back, format or test, then wait
  //                                         for its first idle block
  //   agg_drain()                           every neighbor quiet, then our chip drained
  //   agg_counters(n)                       AGG_FORWARDED, AGG_DROPPED and AGG_ERRORS of input n
  //                                         into agg_forwarded_read[n], agg_dropped_read[n],
  //                                         agg_errors_read[n]
  //   agg_check(n, whole)                   after finish_checks: forwarded sequence against the
  //                                         C model, the counters read and the neighbor's events;
  //                                         whole asks for no drop and no cut
  //   agg_finish(clean, whole)              agg_drain, agg_counters of every neighbor set up,
  //                                         finish_checks(clean), agg_check of each
  //   agg_inject(n, ctrl, block)            a block of the testbench on port n between the
  //                                         neighbor's; one of unknown type counts in AGG_ERRORS,
  //                                         a data block in AGG_DROPPED, a stream start with our
  //                                         chip ID in both
  //   agg_inject_our_id_stream(n, blocks)   between two neighbor streams, a stream with our chip ID
  //   agg_force_after_reset(n, ctrl, block) the port of n shows this block in the first cycle
  //                                         after the next reset
  //   agg_edge_blocks(n, has_before, early, has_at, at)
  //                                         blocks on port n in E - 1 and E of the next AGG_CTRL
  //                                         write (65 bits, sideband on top)
  //   agg_watch_armed[n]                    set: the next block other than idle on port n is timed
  //                                         from the port (agg_watch_port) to the first cycle a
  //                                         lane presents it (agg_watch_lane)
  // sby_nb_readback, sby_nb_link_test, sby_nb_set_format and sby_nb_trigger act
  // on a neighbor directly. The results of the last agg_check are in
  // agg_result_forwarded[n], agg_result_missing[n], agg_result_errors[n],
  // agg_result_cuts[n], agg_result_streams[n] and agg_result_events[n].
  localparam int AGG_QUIET_LIMIT = 200_000;

  logic [AGG_INPUTS-1:0] agg_valid = '0;
  logic [AGG_INPUTS-1:0][63:0] agg_data = '0;
  logic [AGG_INPUTS-1:0] agg_ctrl = '0;

  bit agg_running[AGG_INPUTS];
  bit agg_idle_sent[AGG_INPUTS];  // an idle block went since agg_quiet cleared it
  int agg_chip_id[AGG_INPUTS];
  real agg_occupancy[AGG_INPUTS];
  int agg_events_per_stream[AGG_INPUTS];
  real agg_trigger_rate[AGG_INPUTS];
  real agg_gap_rate[AGG_INPUTS];
  real agg_readback_rate[AGG_INPUTS];
  real agg_format_rate[AGG_INPUTS];
  real agg_test_rate[AGG_INPUTS];
  int agg_marker_format[AGG_INPUTS][$];  // every format the port carried, in order
  longint agg_marker_cycle[AGG_INPUTS][$];
  longint agg_last_port_cycle[AGG_INPUTS];  // last block of any kind on the port
  bit agg_force_pending[AGG_INPUTS];
  bit [64:0] agg_force_block[AGG_INPUTS];
  longint agg_force_cycle[AGG_INPUTS];  // cycle the forced block was on the port
  bit agg_previous_rst_n = 1'b0;
  bit agg_inject_pending[AGG_INPUTS];
  bit [64:0] agg_inject_block[AGG_INPUTS];
  longint agg_injected_cycle[AGG_INPUTS][$];  // injected blocks that count in AGG_ERRORS
  longint agg_injected_data_cycle[AGG_INPUTS][$];  // injected data blocks, all dropped
  bit agg_edge_before_pending[AGG_INPUTS];
  bit agg_edge_at_pending[AGG_INPUTS];
  bit [64:0] agg_edge_before[AGG_INPUTS];  // on the port in E - 1 of the next AGG_CTRL write
  bit [64:0] agg_edge_at[AGG_INPUTS];  // and in E
  bit agg_watch_armed[AGG_INPUTS];  // the next block other than idle on the port is timed
  bit agg_watch_active;
  bit [64:0] agg_watch_block;  // as forwarded
  longint agg_watch_port;
  longint agg_watch_lane;
  int agg_watch_lane_number;
  int agg_extra_dropped[AGG_INPUTS];  // dropped blocks that the testbench put on the port

  bit agg_counters_read[AGG_INPUTS];
  int agg_forwarded_read[AGG_INPUTS];
  int agg_dropped_read[AGG_INPUTS];
  int agg_errors_read[AGG_INPUTS];
  int agg_result_forwarded[AGG_INPUTS];
  int agg_result_missing[AGG_INPUTS];
  int agg_result_errors[AGG_INPUTS];
  int agg_result_cuts[AGG_INPUTS];
  int agg_result_streams[AGG_INPUTS];
  int agg_result_events[AGG_INPUTS];

  // PORT DRIVER
  // Blocks the testbench puts on a port go in place of the neighbor's, which
  // is stopped for them.
  always @(negedge i_clk) begin
    int valid;
    int ctrl;
    bit [63:0] data;
    longint applied;
    for (int n = 0; n < AGG_INPUTS; n++) begin
      valid = 0;
      ctrl  = 0;
      data  = '0;
      applied = sb.value_from[ADDR_AGG_CTRL][sb.value_from[ADDR_AGG_CTRL].size()-1];
      if (agg_edge_before_pending[n] && applied == cycle + 1) begin
        valid = 1;
        {ctrl, data} = {31'h0, agg_edge_before[n]};
        agg_edge_before_pending[n] = 0;
      end else if (agg_edge_at_pending[n] && applied == cycle) begin
        valid = 1;
        {ctrl, data} = {31'h0, agg_edge_at[n]};
        agg_edge_at_pending[n] = 0;
      end else if (agg_inject_pending[n]) begin
        valid = 1;
        {ctrl, data} = {31'h0, agg_inject_block[n]};
        agg_inject_pending[n] = 0;
        if (ctrl != 0 && !(data[63:56] inside {8'(BLOCK_IDLE), 8'(BLOCK_READBACK),
                                              8'(BLOCK_FORMAT), 8'(BLOCK_TEST_START)}))
          agg_injected_cycle[n].push_back(cycle);
        if (ctrl == 0) agg_injected_data_cycle[n].push_back(cycle);
        if (ctrl == 0 && data[63] && data[62:61] == reasm.fmt.chip_id)
          agg_injected_cycle[n].push_back(cycle);
      end else if (agg_running[n]) begin
        sby_nb_cycle(n, cycle, valid, data, ctrl);
      end
      if (valid != 0) agg_last_port_cycle[n] = cycle;
      if (valid != 0 && agg_watch_armed[n] && !(ctrl != 0 && data[63:56] == 8'(BLOCK_IDLE))) begin
        bit [63:0] forwarded;
        void'(sby_agg_filter(n, ctrl, data, forwarded));
        agg_watch_block = {ctrl != 0, forwarded};
        agg_watch_port = cycle;
        agg_watch_lane = -1;
        agg_watch_active = 1;
        agg_watch_armed[n] = 0;
      end
      agg_valid[n] = valid != 0;
      agg_data[n] = data;
      agg_ctrl[n] = ctrl != 0;
      if (valid != 0 && ctrl != 0 && data[63:56] == 8'(BLOCK_IDLE)) agg_idle_sent[n] = 1;
      if (valid != 0 && ctrl != 0 && data[63:56] == 8'(BLOCK_FORMAT)) begin
        agg_marker_format[n].push_back(int'(data[7:0]));
        agg_marker_cycle[n].push_back(cycle);
      end
    end
  end

  // A forced block goes on the port once the reset input of this cycle is
  // known and before the edge that samples it, as the serializer's forced ready.
  always @(posedge tb_top.smp) begin
    for (int n = 0; n < AGG_INPUTS; n++)
    if (agg_force_pending[n] && tb_top.rst_n && !agg_previous_rst_n) begin
      agg_valid[n] = 1'b1;
      agg_ctrl[n] = agg_force_block[n][64];
      agg_data[n] = agg_force_block[n][63:0];
      agg_force_pending[n] = 0;
      agg_force_cycle[n] = cycle;
      agg_last_port_cycle[n] = cycle;
    end
    agg_previous_rst_n = tb_top.rst_n;
  end

  // LANE WATCH
  always @(posedge tb_top.smp) begin
    if (agg_watch_active)
      for (int l = 0; l < LANE_PORTS; l++)
      if (agg_watch_active && tb_top.lane_valid[l] &&
          {tb_top.lane_ctrl[l], tb_top.lane_data[l]} == agg_watch_block) begin
        agg_watch_lane = cycle;
        agg_watch_lane_number = l;
        agg_watch_active = 0;
      end
  end

  // SET-UP
  // The receiver must see every dealt block of the epoch, so neighbors are
  // set up before our first data block.
  task automatic agg_neighbor(int n, int chip_id, int format);
    /*verilator no_inline_task*/
    if (!sb.agg_receiver) begin
      if (sb.blocks.size() != 0)
        tb_fail("neighbors are set up after our first data block of the epoch");
      sb.agg_receiver = 1;
      sby_rx_reset();
      sb.set_format(sb.dec_format);
    end
    sby_nb_init(n, seed * 977 + 31 * n + 5, chip_id, format);
    sb.agg_used[n] = 1;
    agg_running[n] = 0;
    agg_chip_id[n] = chip_id;
    agg_occupancy[n] = 0.0;
    agg_events_per_stream[n] = 16;
    agg_gap_rate[n] = 0.0;
    agg_marker_format[n] = '{(format & 'h83) | 'h04 | ((chip_id & 3) << 3)};
    agg_marker_cycle[n] = '{-1};
    agg_counters_read[n] = 0;
    agg_injected_cycle[n].delete();
    agg_injected_data_cycle[n].delete();
    agg_extra_dropped[n] = 0;
    agg_last_port_cycle[n] = -8;
  endtask

  task automatic agg_workload(int n, real occupancy, int events_per_stream, real trigger_rate);
    /*verilator no_inline_task*/
    agg_occupancy[n] = occupancy;
    agg_events_per_stream[n] = events_per_stream;
    agg_trigger_rate[n] = trigger_rate;
    sby_nb_workload(n, occupancy, events_per_stream, 0, trigger_rate);
  endtask

  task automatic agg_traffic(int n, real gap_rate, real readback_rate, real format_rate,
                             real test_rate);
    /*verilator no_inline_task*/
    agg_gap_rate[n] = gap_rate;
    agg_readback_rate[n] = readback_rate;
    agg_format_rate[n] = format_rate;
    agg_test_rate[n] = test_rate;
    sby_nb_traffic(n, gap_rate, readback_rate, format_rate, test_rate);
  endtask

  task automatic agg_start(int n);
    /*verilator no_inline_task*/
    if (!sb.agg_used[n]) tb_fail($sformatf("neighbor %0d started before agg_neighbor", n));
    agg_running[n] = 1;
  endtask

  task automatic agg_stop(int n);
    /*verilator no_inline_task*/
    agg_running[n] = 0;
  endtask

  task automatic agg_edge_blocks(int n, bit has_before, bit [64:0] early, bit has_at,
                                 bit [64:0] at);
    /*verilator no_inline_task*/
    agg_edge_before[n] = early;
    agg_edge_at[n] = at;
    agg_edge_before_pending[n] = has_before;
    agg_edge_at_pending[n] = has_at;
  endtask

  task automatic agg_force_after_reset(int n, bit ctrl, bit [63:0] block);
    /*verilator no_inline_task*/
    agg_force_block[n] = {ctrl, block};
    agg_force_pending[n] = 1;
    agg_force_cycle[n] = -1;
  endtask

  // A block of the testbench on port n, four cycles clear of the neighbor's
  // blocks on either side. The neighbor pauses meanwhile.
  task automatic agg_inject(int n, bit ctrl, bit [63:0] block);
    /*verilator no_inline_task*/
    bit was_running = agg_running[n];
    agg_running[n] = 0;
    @(negedge i_clk);
    while (cycle < agg_last_port_cycle[n] + 4) @(negedge i_clk);
    agg_inject_block[n] = {ctrl, block};
    agg_inject_pending[n] = 1;
    while (agg_inject_pending[n]) @(negedge i_clk);
    wait_cycles(4);
    agg_running[n] = was_running;
  endtask

  // A stream of the given number of data blocks with our chip ID, between
  // two streams of the neighbor, which is dropped whole and counted. The
  // neighbor goes on with its workload after it.
  task automatic agg_inject_our_id_stream(int n, int blocks);
    /*verilator no_inline_task*/
    real trigger_rate = agg_trigger_rate[n];
    real readback_rate = agg_readback_rate[n];
    real format_rate = agg_format_rate[n];
    real test_rate = agg_test_rate[n];
    agg_quiet(n);
    for (int b = 0; b < blocks; b++)
      agg_inject(n, 1'b0, {b == 0, 2'(reasm.fmt.chip_id), 61'({test_rng.next(), test_rng.next()})});
    agg_workload(n, agg_occupancy[n], agg_events_per_stream[n], trigger_rate);
    agg_traffic(n, agg_gap_rate[n], readback_rate, format_rate, test_rate);
  endtask

  // Format the port of n carried before the given cycle
  function automatic int agg_format_before(int n, longint when);
    /*verilator no_inline_task*/
    int format = agg_marker_format[n][0];
    foreach (agg_marker_cycle[n][i])
      if (agg_marker_cycle[n][i] < when) format = agg_marker_format[n][i];
    return format;
  endfunction

  // ENABLES AND READS
  // The receiver takes a neighbor's format from the last marker on its port
  // before the input became active, and from its forwarded markers after that.
  task automatic agg_enable(int mask);
    /*verilator no_inline_task*/
    int previous = sb.shadow[ADDR_AGG_CTRL];
    longint applied;
    reg_write(ADDR_AGG_CTRL, mask);
    applied = sb.value_from[ADDR_AGG_CTRL][sb.value_from[ADDR_AGG_CTRL].size()-1];
    for (int n = 0; n < AGG_INPUTS; n++)
      if (mask[n] && !previous[n] && sb.agg_used[n])
        sby_rx_format(1 + n, agg_format_before(n, applied));
  endtask

  task automatic agg_read_all(int addr, output int data);
    /*verilator no_inline_task*/
    int id = sb.next_read_id;
    longint start;
    cmd_read(addr);
    wait_cmds();
    if (sb.next_read_id != id + 1) tb_fail($sformatf("read of 0x%02h was not decoded", addr));
    for (int n = 0; n < AGG_INPUTS; n++)
      if (agg_running[n]) sby_nb_readback(n, addr, (addr == ADDR_CHIP_ID_CODE) ? 'h5B01 : 0);
    start = cycle;
    while (!sb.read_value.exists(id)) begin
      @(negedge i_clk);
      if (cycle - start > 50_000)
        tb_fail($sformatf("no read-back block for the read of 0x%02h", addr));
    end
    data = sb.read_value[id];
  endtask

  task automatic agg_start_input(int n);
    /*verilator no_inline_task*/
    int data;
    agg_enable(sb.shadow[ADDR_AGG_CTRL] | (1 << n));
    agg_read_all(ADDR_CHIP_ID_CODE, data);
  endtask

  // DRAIN
  task automatic agg_quiet(int n);
    /*verilator no_inline_task*/
    longint start = cycle;
    if (!agg_running[n]) return;
    sby_nb_workload(n, agg_occupancy[n], agg_events_per_stream[n], 0, 0.0);
    sby_nb_traffic(n, agg_gap_rate[n], 0.0, 0.0, 0.0);
    agg_idle_sent[n] = 0;
    while (!agg_idle_sent[n]) begin
      @(negedge i_clk);
      if (cycle - start > AGG_QUIET_LIMIT)
        tb_fail($sformatf("neighbor %0d sent no idle block in %0d cycles", n, AGG_QUIET_LIMIT));
    end
  endtask

  task automatic agg_drain();
    /*verilator no_inline_task*/
    for (int n = 0; n < AGG_INPUTS; n++) agg_quiet(n);
    drain();
  endtask

  // CHECKS
  task automatic agg_counters(int n);
    /*verilator no_inline_task*/
    reg_read(ADDR_AGG_FORWARDED + n, agg_forwarded_read[n]);
    reg_read(ADDR_AGG_DROPPED + n, agg_dropped_read[n]);
    reg_read(ADDR_AGG_ERRORS + n, agg_errors_read[n]);
    agg_counters_read[n] = 1;
  endtask

  function automatic int agg_saturated(int count);
    /*verilator no_inline_task*/
    return (count > AGG_COUNTER_MAX) ? AGG_COUNTER_MAX : count;
  endfunction

  task automatic agg_expect_counter(int n, string name, int read, int expected);
    /*verilator no_inline_task*/
    if (read != agg_saturated(expected))
      tb_fail($sformatf("input %0d: %s reads %0d, the C model's walk of neighbor %0d gives %0d", n,
                        name, read, n, expected));
  endtask

  // Blocks the C model's neighbor does not send: control blocks injected by
  // the testbench while the bit is set, and stream starts with our chip ID,
  // which the model leaves out of its error count. Pattern blocks of a
  // neighbor test are passed over, since half of them look like stream starts.
  function automatic int agg_extra_errors(int n);
    /*verilator no_inline_task*/
    longint set_cycle[$];
    longint clear_cycle[$];
    bit [63:0] block;
    longint at;
    int ctrl;
    int count = 0;
    bit in_test = 0;
    sb.agg_periods(n, set_cycle, clear_cycle);
    foreach (agg_injected_cycle[n][i])
      if (agg_in_period(agg_injected_cycle[n][i], set_cycle, clear_cycle)) count++;
    for (int i = 0; i < sby_nb_num_sent(n); i++) begin
      ctrl = sby_nb_get_sent(n, i, block, at);
      if (ctrl == 1 && block[63:56] == 8'(BLOCK_TEST_START)) in_test = 1;
      if (ctrl == 1 && block[63:56] == 8'(BLOCK_FORMAT)) in_test = 0;
      if (ctrl == 0 && !in_test && block[63] && int'(block[62:61]) == int'(reasm.fmt.chip_id) &&
          agg_in_period(at, set_cycle, clear_cycle))
        count++;
    end
    return count;
  endfunction

  function automatic bit agg_in_period(longint at, longint set_cycle[$], longint clear_cycle[$]);
    /*verilator no_inline_task*/
    foreach (set_cycle[k])
      if (at >= set_cycle[k] && (clear_cycle[k] < 0 || at < clear_cycle[k] - 1)) return 1;
    return 0;
  endfunction

  // Reasons for the cover. The sent blocks of each enable period are walked
  // through the filter and the data states, and matched in order against the
  // blocks of the input found on the lanes.
  function automatic void agg_classify_drops(int n);
    /*verilator no_inline_task*/
    longint set_cycle[$];
    longint clear_cycle[$];
    bit [63:0] block;
    bit [63:0] forwarded;
    bit [63:0] seen;
    longint at;
    longint end_cycle;
    int ctrl;
    int kind;
    int next_seen = 0;
    int seen_count = sby_rx_num_seen(n);
    bit rule_met;
    bit in_test;
    bit matched;
    int state;  // 0 waiting for a stream start, 1 forwarding, 2 dropping
    sb.agg_periods(n, set_cycle, clear_cycle);
    foreach (set_cycle[k]) begin
      rule_met = 0;
      in_test = 0;
      state = 0;
      end_cycle = (clear_cycle[k] < 0) ? cycle : clear_cycle[k] - 1;
      for (
          int i = sby_nb_sent_index(n, set_cycle[k]); i < sby_nb_sent_index(n, end_cycle); i++
      ) begin
        ctrl = sby_nb_get_sent(n, i, block, at);
        kind = sby_agg_filter(n, ctrl, block, forwarded);
        if (kind == 3) in_test = 1;
        if (kind == 2 && block[63:56] == 8'(BLOCK_FORMAT)) in_test = 0;
        if (kind == 2) rule_met = 1;
        if (kind == 1 && (!rule_met || in_test || (state == 0 && !block[63]))) continue;
        if (kind != 1 && kind != 2) continue;
        while (next_seen < seen_count && sby_rx_get_seen(n, next_seen, seen) == 1 &&
               seen[63:56] == 8'(BLOCK_CUT))
          next_seen++;
        matched = next_seen < seen_count &&
            sby_rx_get_seen(n, next_seen, seen) == int'(kind == 2) && seen == forwarded;
        if (matched) next_seen++;
        if (kind == 1) begin
          if (matched) state = 1;
          else if (block[63] && int'(block[62:61]) == int'(reasm.fmt.chip_id))
            sb.agg_drop_log.push_back(AGG_DROP_OUR_CHIP_ID);
          else if (!block[63] && state == 2) sb.agg_drop_log.push_back(AGG_DROP_TO_STREAM_START);
          else if ((sb.value_at(ADDR_FORMAT, at) & 'h04) == 0)
            sb.agg_drop_log.push_back(AGG_DROP_CHIPID_OFF);
          else sb.agg_drop_log.push_back(AGG_DROP_FULL);
          if (!matched) state = 2;
        end else if (!matched) begin
          if ((sb.value_at(ADDR_FORMAT, at) & 'h04) == 0)
            sb.agg_drop_log.push_back(AGG_DROP_CHIPID_OFF);
          else sb.agg_drop_log.push_back(AGG_DROP_FULL);
        end
      end
    end
  endfunction

  task automatic agg_check(int n, bit whole);
    /*verilator no_inline_task*/
    longint set_cycle[$];
    longint clear_cycle[$];
    int uncertain;
    int extra_errors;
    int mismatches;
    if (!agg_counters_read[n])
      tb_fail($sformatf("input %0d checked without its counters read after the drain", n));
    agg_counters_read[n] = 0;
    sb.agg_periods(n, set_cycle, clear_cycle);
    agg_result_streams[n] = 0;
    agg_result_events[n]  = 0;
    foreach (set_cycle[k]) sby_agg_period_add(set_cycle[k], clear_cycle[k]);
    mismatches = sby_agg_check(n, n, -1, -1, agg_result_forwarded[n], agg_result_missing[n],
                               uncertain, agg_result_errors[n], agg_result_cuts[n]);
    if (mismatches != 0)
      tb_fail($sformatf("input %0d: %0d blocks against the C model's forwarding rules, first: %s", n,
                        mismatches, sby_agg_message()));
    mismatches = sby_agg_compare_events(n, n, agg_result_streams[n], agg_result_events[n]);
    if (mismatches != 0)
      tb_fail($sformatf("input %0d: %0d decoded events differ from neighbor %0d's, first: %s", n,
                        mismatches, n, sby_agg_message()));
    agg_classify_drops(n);
    extra_errors = agg_extra_errors(n);
    agg_result_errors[n] += extra_errors;
    agg_result_missing[n] += agg_extra_dropped[n];
    foreach (agg_injected_data_cycle[n][i])
      if (agg_in_period(agg_injected_data_cycle[n][i], set_cycle, clear_cycle))
        agg_result_missing[n]++;
    agg_expect_counter(n, "AGG_FORWARDED", agg_forwarded_read[n], agg_result_forwarded[n]);
    if (uncertain == 0 || agg_dropped_read[n] < agg_saturated(agg_result_missing[n]) ||
        agg_dropped_read[n] > agg_saturated(agg_result_missing[n] + uncertain))
      agg_expect_counter(n, "AGG_DROPPED", agg_dropped_read[n], agg_result_missing[n]);
    agg_expect_counter(n, "AGG_ERRORS", agg_errors_read[n], agg_result_errors[n]);
    if (agg_result_cuts[n] != sby_rx_num_cuts(n))
      tb_fail($sformatf("input %0d: the check counts %0d cuts, the receiver %0d", n,
                        agg_result_cuts[n], sby_rx_num_cuts(n)));
    if (sby_rx_dec_errors(1 + n) != 0)
      tb_fail($sformatf("input %0d: the receiver's decoder of chip %0d reports %0d errors", n,
                        agg_chip_id[n], sby_rx_dec_errors(1 + n)));
    $display(
        "input %0d (chip ID %0d): %0d blocks sent, %0d forwarded, %0d dropped (%0d uncertain), %0d errors, %0d cuts, %0d streams and %0d events reproduced",
        n, agg_chip_id[n], sby_nb_num_sent(n), agg_result_forwarded[n], agg_result_missing[n],
        uncertain, agg_result_errors[n], agg_result_cuts[n], agg_result_streams[n],
        agg_result_events[n]);
    if (whole && (agg_result_missing[n] != 0 || agg_result_cuts[n] != 0 || uncertain != 0))
      tb_fail($sformatf("input %0d: %0d blocks dropped and %0d cuts where none may be", n,
                        agg_result_missing[n], agg_result_cuts[n]));
  endtask

  task automatic agg_finish(bit clean = 1, bit whole = 1);
    /*verilator no_inline_task*/
    agg_drain();
    for (int n = 0; n < AGG_INPUTS; n++) if (sb.agg_used[n]) agg_counters(n);
    finish_checks(clean);
    if (sby_rx_errors() != 0 || sby_rx_unfiled() != 0)
      tb_fail($sformatf("C receiver: %0d errors, %0d data blocks of no known chip, %s",
                        sby_rx_errors(), sby_rx_unfiled(), sby_rx_message()));
    for (int n = 0; n < AGG_INPUTS; n++) if (sb.agg_used[n]) agg_check(n, whole);
  endtask
