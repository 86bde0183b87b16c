  localparam int MIN_HIT_EVENTS = 40;  // per point of the 1e-6 size comparison

  // ENCODER INPUT PROBE
  // Regions are counted at the hit-map encoder's input handshake, sampled
  // just before the edge that takes them. The netlist keeps no unit ports.
  longint encoder_from = -1;  // first cycle of the window
  longint encoder_to = -1;  // first cycle past the window
  longint encoder_regions = 0;  // inside the window
  longint encoder_beats = 0;  // handshakes inside the window
  longint encoder_stalls = 0;  // cycles inside the window with valid and not ready
  longint encoder_regions_total = 0;

`ifndef SBY_NETLIST
  always @(posedge tb_top.smp) begin
    int count;
    if (tb_top.rst_n && tb_top.u_dut.u_hitmap_encoder.i_valid) begin
      if (tb_top.u_dut.u_hitmap_encoder.o_ready) begin
        count = 0;
        for (int k = 0; k < sby_pkg::BEAT_SLOTS; k++)
        if (tb_top.u_dut.u_hitmap_encoder.i_beat.slot[k].valid &&
            tb_top.u_dut.u_hitmap_encoder.i_beat.slot[k].has_region)
          count++;
        encoder_regions_total += longint'(count);
        if (cycle >= encoder_from && cycle < encoder_to) begin
          encoder_regions += longint'(count);
          encoder_beats++;
        end
      end else if (cycle >= encoder_from && cycle < encoder_to) begin
        encoder_stalls++;
      end
    end
  end
`endif

  // Clusters along phi (one row) or eta (one column) at random centres
  function automatic sby_tb_hit_set line_clusters(int clusters, int sizes[], bit along_eta);
    /*verilator no_inline_task*/
    sby_tb_hit_set hits = new();
    int size;
    int row;
    int column;
    for (int n = 0; n < clusters; n++) begin
      size = sizes[test_rng.below(sizes.size())];
      row = test_rng.below(MATRIX_ROWS);
      column = test_rng.below(MATRIX_COLS);
      for (int i = 0; i < size; i++) begin
        if (along_eta) hits.add_pixel(row + i - size / 2, column, test_rng.below(16));
        else hits.add_pixel(row, column + i - size / 2, test_rng.below(16));
      end
    end
    return hits;
  endfunction

  function automatic int region_count(sby_tb_hit_set hits);
    /*verilator no_inline_task*/
    sby_tb_region_t regions[$];
    hits.to_regions(regions);
    return regions.size();
  endfunction

  // ENCODER RATE WITH A WAITING BACKLOG
  // Triggers keep between 16 and 40 events outstanding, so the builder
  // always has complete events waiting while the window runs.
  task automatic encoder_window(sby_tb_format_t fmt, bit along_eta, ref string failures);
    /*verilator no_inline_task*/
    int sizes[] = '{2, 3, 5, 10};
    int clusters = 36;
    int window = 4000;
    int outstanding;
    int lowest_outstanding;
    int window_blocks = 0;
    longint bits = 0;
    longint regions = 0;
    real bits_per_region;
    real demand;
    real rate;
    string label;
    sby_tb_hit_set hits;

    label = $sformatf("%s clusters of 2 to 10", along_eta ? "eta" : "phi");

    // Lane demand of this traffic at two regions per cycle
    for (int i = 0; i < 50; i++) begin
      hits = line_clusters(clusters, sizes, along_eta);
      bits += longint'(model_bits(fmt, 0, hits));
      regions += longint'(region_count(hits));
    end
    bits_per_region = real'(bits) / real'(regions);
    demand = 2.0 * bits_per_region;
    $display(
        "encoder traffic, %s: %0.1f regions per event, %0.1f payload bits per region, %0.1f bits per cycle at two regions per cycle, four lanes carry 63",
        label, real'(regions) / 50.0, bits_per_region, demand);
    if (demand > 0.9 * 63.0)
      tb_fail($sformatf("%s need %0.1f bits per cycle, the lanes would limit", label, demand));

    // Backlog first, then the window
    encoder_from = -1;
    encoder_to = -1;
    encoder_regions = 0;
    encoder_beats = 0;
    encoder_stalls = 0;
    lowest_outstanding = TRIGGERS_IN_FLIGHT;
    while (encoder_to < 0 || cycle < encoder_to) begin
      outstanding = sb.accepted.size() - sby_dec_num_events();
      if (encoder_from < 0 && outstanding >= 16) begin
        encoder_from = cycle + 1;
        encoder_to   = encoder_from + longint'(window);
      end
      if (encoder_from >= 0 && cycle >= encoder_from && outstanding < lowest_outstanding)
        lowest_outstanding = outstanding;
      if (outstanding < 40 && cmd_symbols.size() == 0) begin
        sb.gen.push_directed(line_clusters(clusters, sizes, along_eta));
        send_trigger(test_rng.below(256));
        cmd_idle(test_rng.below(6));
      end
      @(negedge i_clk);
      if (encoder_from < 0 && cycle > 200_000) tb_fail("no backlog of 16 outstanding events");
    end
    wait_cmds();
    drain();
    foreach (sb.block_cycle[b])
      if (sb.block_cycle[b] >= encoder_from && sb.block_cycle[b] < encoder_to) window_blocks++;

    rate = real'(encoder_regions) / real'(window);
    $display(
        "encoder rate, four lanes, %s, %s: %0.3f regions per cycle (%0d regions in %0d cycles, %0d beats, %0d cycles with ready low, %0.2f data blocks per cycle, at least %0d events outstanding)",
        fmt_str(fmt), label, rate, encoder_regions, window, encoder_beats, encoder_stalls,
        real'(window_blocks) / real'(window), lowest_outstanding);
    if (lowest_outstanding < 8)
      tb_fail($sformatf("only %0d events outstanding at one point of the window", lowest_outstanding
              ));
    if (rate < 2.0)
      failures = {failures, $sformatf(" %0.3f regions per cycle with %s;", rate, label)};
  endtask

  task automatic test_encoder_rate();
    /*verilator no_inline_task*/
    longint decoded_regions = 0;
    string failures = "";
    sby_tb_format_t fmt;

`ifdef SBY_NETLIST
    tb_fail("the encoder rate needs the hit-map encoder ports, which the netlist does not keep");
`endif
    fmt = RESET_FORMAT;
    fmt.tree = 1;
    fmt.tot_en = 0;
    fmt.lane_code = 2;
    reg_write(ADDR_LANES, 2);
    reg_write(ADDR_FORMAT, 32'(fmt[4:0]));
    encoder_window(fmt, 1'b0, failures);
    encoder_window(fmt, 1'b1, failures);
    finish_checks();

    if (reasm.active_lanes != 4) tb_fail($sformatf("%0d lanes active", reasm.active_lanes));
    foreach (sb.trigger_outcome[i])
      if (sb.trigger_outcome[i] != 1) tb_fail("a trigger of the rate measurement was refused");
    foreach (sb.event_regions[e]) decoded_regions += longint'(sb.event_regions[e]);
    if (encoder_regions_total != decoded_regions)
      tb_fail($sformatf(
              "%0d regions counted at the encoder input, %0d decoded",
              encoder_regions_total,
              decoded_regions
              ));
    if (failures != "") tb_fail({"encoder below the target of 2.0 regions per cycle:", failures});
  endtask

  // CLOCK-ENABLED FLOPS WITH FOUR LANES
  task automatic test_power_low_occ_four_lanes();
    /*verilator no_inline_task*/
    power_measure(1e-6, 2, 1'b1);
    if (reasm.active_lanes != 4) tb_fail($sformatf("%0d lanes active", reasm.active_lanes));
  endtask

  // BINARY-TREE AGAINST PLAIN EVENT SIZE AT 1E-6
  // Most events are empty at this occupancy, so every point draws events
  // until it holds MIN_HIT_EVENTS with hits. Both modes get the same events.
  task automatic test_tree_vs_plain_low_occ();
    /*verilator no_inline_task*/
    real occupancy = 1e-6;
    int sizes[] = '{2, 3, 5, 10};
    int first[4][2];
    int counts[4];
    int hit_events[4];
    int hit_pixels[4];
    longint bits[4][2];
    longint hit_bits[4][2];
    bit has_hits[4][$];
    sby_tb_hit_gen point_gen = new();
    sby_tb_hit_set events[$];
    sby_tb_hit_set hits;
    bit worse = 0;

    reg_write(ADDR_LANES, 2);
    reg_write(ADDR_EVENTS_PER_STREAM, 1);
    foreach (sizes[s]) begin
      point_gen.rng.reseed(longint'(seed * 1013 + 64) + longint'(s));
      point_gen.cluster_sizes = '{sizes[s]};
      events.delete();
      hit_events[s] = 0;
      hit_pixels[s] = 0;
      while (hit_events[s] < MIN_HIT_EVENTS) begin
        hits = point_gen.random_hits(occupancy);
        events.push_back(hits);
        has_hits[s].push_back(hits.num_hits() > 0);
        if (hits.num_hits() > 0) hit_events[s]++;
        hit_pixels[s] += hits.num_hits();
        if (events.size() > 20_000) tb_fail("too few events with hits at occupancy 1e-6");
      end
      counts[s] = events.size();
      for (int mode = 0; mode < 2; mode++) begin
        reg_write(ADDR_FORMAT, 'h02 | mode);
        first[s][mode] = sb.accepted.size();
        foreach (events[i]) begin
          sb.gen.push_directed(events[i]);
          send_trigger(i);
          cmd_idle(test_rng.below(10));
          while (cmd_symbols.size() > 12) @(negedge i_clk);
        end
        drain();
        if (sb.accepted.size() != first[s][mode] + counts[s])
          tb_fail("a trigger of the size comparison was refused");
      end
    end
    finish_checks();

    // One event per stream, so stream and event numbers agree
    foreach (sb.stream_first[k])
      if (sb.stream_first[k] != k || sb.stream_events[k] != 1)
        tb_fail($sformatf("stream %0d holds events %0d on", k, sb.stream_first[k]));
    foreach (sb.event_truncated[e]) if (sb.event_truncated[e]) tb_fail("event truncated");
    foreach (first[s, mode]) begin
      bits[s][mode] = 0;
      hit_bits[s][mode] = 0;
      for (int i = 0; i < counts[s]; i++) begin
        bits[s][mode] += longint'(sb.stream_bits[first[s][mode]+i]);
        if (has_hits[s][i]) hit_bits[s][mode] += longint'(sb.stream_bits[first[s][mode]+i]);
      end
    end

    $display(
        "payload bits per event at occupancy 1e-6, plain / binary tree, ToT on, same events in both modes");
    foreach (sizes[s]) begin
      $display(
          "cluster %-2d: %5d events, %2d with hits, %3d hits | all events %6.2f / %6.2f | events with hits %6.1f / %6.1f",
          sizes[s], counts[s], hit_events[s], hit_pixels[s], real'(bits[s][0]) / real'(counts[s]),
          real'(bits[s][1]) / real'(counts[s]), real'(hit_bits[s][0]) / real'(hit_events[s]),
          real'(hit_bits[s][1]) / real'(hit_events[s]));
      if (bits[s][1] > bits[s][0]) worse = 1;
    end
    if (worse) tb_fail("binary-tree events larger than plain events at occupancy 1e-6");
  endtask

  // 64 TRIGGERS HELD IN FLIGHT
  // The first event of each round is far larger than the back end can hold,
  // so with every serializer held it cannot leave the builder and no ITAG
  // retires. The first round uses ITAGLs 0 to 63 on one lane, the second
  // 64 to 127 on four lanes.
  task automatic test_in_flight_held();
    /*verilator no_inline_task*/
    int lane_codes[] = '{0, 2};
    int first_outcome;
    int read_id;
    int refused_tags[] = '{'hF0, 'hF1, 'hF2, 'hF3};
    int tag;
    int truncated;
    int num_regions;
    int stream;
    int first_in_stream;
    int big_bits;
    sby_tb_hit_set big;

    foreach (lane_codes[r]) begin
      reg_write(ADDR_LANES, lane_codes[r]);
      big = sb.gen.random_hits(1e-2);
      big_bits = model_bits(RESET_FORMAT, 'h00, big);
      if (big_bits < 10_000) tb_fail($sformatf("first event holds only %0d bits", big_bits));
      ser_hold = 1;
      wait_cycles(8);
      sb.gen.push_directed(big);
      for (int i = 1; i < TRIGGERS_IN_FLIGHT; i++) sb.gen.push_directed(sb.gen.random_hits(1e-4));

      // 64 back to back, then the 65th
      first_outcome = sb.trigger_outcome.size();
      for (int i = 0; i < TRIGGERS_IN_FLIGHT; i++) send_trigger(r * 64 + i);
      send_trigger(refused_tags[2*r]);
      wait_cmds();
      read_id = sb.next_read_id;
      cmd_read(ADDR_IN_FLIGHT);
      wait_cmds();

      // Still full long after the burst
      wait_cycles(1000);
      send_trigger(refused_tags[2*r+1]);
      wait_cmds();
      if (sb.trigger_outcome.size() != first_outcome + TRIGGERS_IN_FLIGHT + 2)
        tb_fail("not every trigger was decoded");
      for (int i = 0; i < TRIGGERS_IN_FLIGHT; i++)
      if (sb.trigger_outcome[first_outcome+i] != 1)
        tb_fail($sformatf("trigger %0d of the burst was refused", i));
      if (sb.trigger_outcome[first_outcome+TRIGGERS_IN_FLIGHT] != 0)
        tb_fail("65th trigger accepted with 64 in flight");
      if (sb.trigger_outcome[first_outcome+TRIGGERS_IN_FLIGHT+1] != 0)
        tb_fail("trigger accepted 1000 cycles later with the lanes still held");

      // Release
      ser_hold = 0;
      drain();
      if (!sb.read_value.exists(read_id)) tb_fail("the IN_FLIGHT read got no read-back block");
      if (sb.read_value[read_id] != TRIGGERS_IN_FLIGHT)
        tb_fail($sformatf("IN_FLIGHT reads %0d with the lanes held", sb.read_value[read_id]));
      reg_expect(ADDR_TRIG_REFUSED, 2 * (r + 1), "TRIG_REFUSED");
      reg_expect(ADDR_TRIG_ACCEPTED, TRIGGERS_IN_FLIGHT * (r + 1), "TRIG_ACCEPTED");
      $display(
          "round %0d, %0d lane(s): 64 held in flight, first event %0d bits, 65th and 66th refused",
          r, lanes_of_code(2'(lane_codes[r])), big_bits);
    end
    sb.gen.occupancy = 1e-4;
    for (int i = 0; i < 8; i++) begin
      send_trigger('h80 + i);
      cmd_idle(3 + test_rng.below(20));
    end
    finish_checks();
    if (reasm.active_lanes != 4) tb_fail($sformatf("%0d lanes active", reasm.active_lanes));

    // Tags were sent as 0 to 135 in trigger order, and no refused tag is in the stream
    if (sby_dec_num_events() != 2 * TRIGGERS_IN_FLIGHT + 8)
      tb_fail($sformatf("%0d events decoded, 136 expected", sby_dec_num_events()));
    for (int e = 0; e < sby_dec_num_events(); e++) begin
      sby_dec_get_event(e, tag, truncated, num_regions, stream, first_in_stream);
      if (tag != e)
        tb_fail($sformatf("event %0d carries tag 0x%02h, out of trigger order", e, tag));
      if (tag inside {refused_tags}) tb_fail($sformatf("refused tag 0x%02h has an event", tag));
    end
  endtask

  task automatic run_target_test(string name, output bit found);
    /*verilator no_inline_task*/
    found = 1;
    case (name)
      "encoder_rate": test_encoder_rate();
      "power_low_occ_four_lanes": test_power_low_occ_four_lanes();
      "tree_vs_plain_low_occ": test_tree_vs_plain_low_occ();
      "in_flight_held": test_in_flight_held();
      default: found = 0;
    endcase
  endtask
