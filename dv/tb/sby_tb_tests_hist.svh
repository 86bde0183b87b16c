  // TOT HISTOGRAM SCANS
  localparam int HIST_MIN_REGIONS = 100;  // counted regions a random scan must reach

  // Spacing of HIST_DATA reads that no lane count drops on an idle chip
  function automatic int hist_idle_spacing();
    /*verilator no_inline_task*/
    return (reasm.active_lanes == 1) ? 4 : 3;
  endfunction

  function automatic int region_number(int ccol, int qrow);
    /*verilator no_inline_task*/
    return (ccol - 1) * MATRIX_QROWS + qrow;
  endfunction

  // Regions and hit pixels of the accepted triggers from..to-1 that lie in
  // the window, from the injected hits alone
  function automatic void hist_injected(int from, int to, int first, output int regions,
                                        output longint pixels);
    /*verilator no_inline_task*/
    int number;
    regions = 0;
    pixels  = 0;
    for (int t = from; t < to; t++)
    foreach (sb.accepted[t].regions[i]) begin
      number = region_number(sb.accepted[t].regions[i].ccol, sb.accepted[t].regions[i].qrow);
      if (number < first || number >= first + HIST_WINDOW) continue;
      regions++;
      pixels += longint'(popcount16(sb.accepted[t].regions[i].hitmap));
    end
  endfunction

  function automatic longint hist_row_sum(int counts[HIST_COUNTERS], int row);
    /*verilator no_inline_task*/
    longint sum = 0;
    for (int bin = 0; bin < HIST_TOT_BINS; bin++) sum += longint'(counts[row*HIST_TOT_BINS+bin]);
    return sum;
  endfunction

  function automatic longint hist_total(int counts[HIST_COUNTERS]);
    /*verilator no_inline_task*/
    longint sum = 0;
    foreach (counts[i]) sum += longint'(counts[i]);
    return sum;
  endfunction

  // A scan that saturates nothing counts every injected region of the window
  // once, with all its pixels
  task automatic hist_expect_injected(int counts[HIST_COUNTERS], int from, int first, string what);
    /*verilator no_inline_task*/
    int regions;
    longint pixels;
    hist_injected(from, sb.accepted.size(), first, regions, pixels);
    if (sby_hist_regions() != regions || hist_total(counts) != pixels)
      tb_fail($sformatf(
              "%s: %0d regions and %0d counts, the injected hits give %0d regions and %0d pixels in the window",
              what,
              sby_hist_regions(),
              hist_total(
                  counts
              ),
              regions,
              pixels
              ));
  endtask

  task automatic hist_start_scan(int first);
    /*verilator no_inline_task*/
    hist_set_window(first);
    hist_enable(1'b1);
    hist_model_on = 1;
  endtask

  task automatic calibration_setup(int first, int regions, int pixels, int tot_low, int tot_high);
    /*verilator no_inline_task*/
    tb_top.u_matrix.calib_rng.reseed(longint'(seed) * 613 + 29);
    tb_top.u_matrix.calib_first = first;
    tb_top.u_matrix.calib_regions = regions;
    tb_top.u_matrix.calib_pixels = pixels;
    tb_top.u_matrix.calib_tot_low = tot_low;
    tb_top.u_matrix.calib_tot_high = tot_high;
    tb_top.u_matrix.calib_with_clusters = 0;
    tb_top.u_matrix.calib_on = 1;
  endtask

  // Triggers with the given spacing, all of which must be accepted
  task automatic send_accepted(int count, int min_gap, int max_gap);
    /*verilator no_inline_task*/
    int first = sb.trigger_outcome.size();
    send_triggers(count, min_gap, max_gap);
    wait_cycles(4);
    for (int i = first; i < sb.trigger_outcome.size(); i++)
      if (sb.trigger_outcome[i] != 1) tb_fail("a trigger of the scan was refused");
  endtask

  // RANDOM CLUSTERS
  task automatic hist_random_scan(int first, int triggers, string what);
    /*verilator no_inline_task*/
    int counts  [HIST_COUNTERS];
    int dropped;
    int from;
    hist_start_scan(first);
    from = sb.accepted.size();
    sb.gen.occupancy = 1e-3;
    send_accepted(triggers, 150, 600);
    hist_scan_end(hist_idle_spacing(), what, counts, dropped);
    if (dropped != 0)
      tb_fail($sformatf(
              "%s: %0d HIST_DATA reads dropped on an idle chip, %0d cycles apart with %0d lane(s)",
              what,
              dropped,
              hist_idle_spacing(),
              reasm.active_lanes
              ));
    if (sby_hist_regions() < HIST_MIN_REGIONS)
      tb_fail($sformatf("%s: only %0d regions counted", what, sby_hist_regions()));
    hist_expect_injected(counts, from, sb.shadow[ADDR_HIST_FIRST], what);
  endtask

  task automatic test_hist_random_first0();
    /*verilator no_inline_task*/
    hist_random_scan(0, 120, "window at region 0, one lane, plain");
    finish_checks();
  endtask

  // Two scans with a clear between them, the second in a window that overlaps
  task automatic test_hist_random_middle();
    /*verilator no_inline_task*/
    int counts[HIST_COUNTERS];
    int dropped;
    int first = 4400 + test_rng.below(160);
    reg_write(ADDR_LANES, 1);
    reg_write(ADDR_FORMAT, 'h03);
    hist_random_scan(first, 120, "window in the middle, two lanes, binary tree");
    hist_clear();
    hist_wait_idle();
    hist_read_all(3, counts, dropped);
    hist_check_all(counts, "after CLEAR");
    if (hist_total(counts) != 0) tb_fail("counts left after CLEAR");
    reg_write(ADDR_FORMAT, 'h0E);
    hist_random_scan(first + 100, 120, "second window, two lanes, chip ID");
    finish_checks();
  endtask

  task automatic test_hist_random_last();
    /*verilator no_inline_task*/
    reg_write(ADDR_LANES, 2);
    reg_write(ADDR_FORMAT, 'h17);
    hist_set_window('hFFFF);
    reg_expect(ADDR_HIST_FIRST, HIST_FIRST_LIMIT, "after writing 0xFFFF");
    hist_set_window(9000);
    reg_expect(ADDR_HIST_FIRST, HIST_FIRST_LIMIT, "after writing 9000");
    hist_random_scan(9000, 120, "window at region 8960, four lanes, tree and chip ID");
    finish_checks();
  endtask

  // CALIBRATION
  // Every event brings the 256 regions of the window, all 16 pixels hit, so
  // every row gains 16 counts per event.
  task automatic hist_calibration_scan(int lane_code, int first, int events, int max_gap,
                                       string what);
    /*verilator no_inline_task*/
    int counts[HIST_COUNTERS];
    int dropped;
    int from;
    longint start;
    reg_write(ADDR_LANES, lane_code);
    sb.gen.occupancy = 0.0;
    calibration_setup(first, HIST_WINDOW, 16, 0, 15);
    hist_start_scan(first);
    from  = sb.accepted.size();
    start = cycle;
    send_accepted(events, 3, max_gap);
    drain();
    $display("%s: %0d events of 256 regions in %0d cycles, window from region %0d", what, events,
             sb.block_cycle[$] - start, first);
    hist_scan_end(hist_idle_spacing(), what, counts, dropped);
    tb_top.u_matrix.calib_on = 0;
    if (sby_hist_regions() != events * HIST_WINDOW)
      tb_fail($sformatf(
              "%s: %0d regions counted, %0d sent", what, sby_hist_regions(), events * HIST_WINDOW));
    for (int row = 0; row < HIST_WINDOW; row++)
      if (hist_row_sum(counts, row) != longint'(16 * events))
        tb_fail($sformatf(
                "%s: row %0d holds %0d counts after %0d full regions",
                what,
                row,
                hist_row_sum(
                    counts, row
                ),
                events
                ));
    hist_expect_injected(counts, from, first, what);
  endtask

  task automatic test_hist_calibration_one_lane();
    /*verilator no_inline_task*/
    hist_calibration_scan(0, test_rng.below(HIST_FIRST_LIMIT + 1), 24, 200,
                          "calibration, one lane");
    finish_checks();
  endtask

  task automatic test_hist_calibration_four_lanes();
    /*verilator no_inline_task*/
    hist_calibration_scan(2, MATRIX_QROWS * (1 + test_rng.below(45)), 40, 200,
                          "calibration, four lanes, window from a ccol's first region");
    finish_checks();
  endtask

  // TOT OFF
  // The stream carries no ToT, and the histogram counts the injected ToT
  task automatic test_hist_tot_off();
    /*verilator no_inline_task*/
    int counts[HIST_COUNTERS];
    int dropped;
    int from;
    int first = test_rng.below(HIST_FIRST_LIMIT + 1);
    reg_write(ADDR_LANES, 1);
    calibration_setup(first, HIST_WINDOW, 7, 0, 15);
    tb_top.u_matrix.calib_with_clusters = 1;
    sb.gen.occupancy = 1e-3;
    hist_start_scan(first);
    from = sb.accepted.size();
    reg_write(ADDR_FORMAT, 'h00);
    send_accepted(15, 100, 400);
    drain();
    reg_write(ADDR_FORMAT, 'h01);
    send_accepted(15, 100, 400);
    hist_scan_end(3, "ToT off, plain and tree, two lanes", counts, dropped);
    tb_top.u_matrix.calib_on = 0;
    hist_expect_injected(counts, from, first, "ToT off");
    for (int bin = 0; bin < HIST_TOT_BINS; bin++) begin
      longint in_bin = 0;
      for (int row = 0; row < HIST_WINDOW; row++) in_bin += longint'(counts[row*HIST_TOT_BINS+bin]);
      if (in_bin == 0) tb_fail($sformatf("ToT off: bin %0d is empty after 30 events", bin));
    end
    finish_checks();
  endtask

  // HIT LIMIT
  // The regions that the limit drops never reach the histogram. The
  // expectation walks the injected regions in stream order.
  task automatic test_hist_hit_limit();
    /*verilator no_inline_task*/
    int counts[HIST_COUNTERS];
    int dropped;
    int from;
    int limit = 150;
    int first = test_rng.below(HIST_FIRST_LIMIT + 1);
    int kept = 0;
    int cut = 0;
    int hits;
    int number;
    int truncations;
    reg_write(ADDR_LANES, 2);
    reg_write(ADDR_HIT_LIMIT, limit);
    calibration_setup(first, HIST_WINDOW, 16, 0, 15);
    tb_top.u_matrix.calib_with_clusters = 1;
    sb.gen.occupancy = 1e-4;
    hist_start_scan(first);
    from = sb.accepted.size();
    send_accepted(20, 100, 300);
    hist_scan_end(3, "hit limit 150", counts, dropped);
    tb_top.u_matrix.calib_on = 0;
    reg_read(ADDR_HIT_LIMIT_TRUNC, truncations);
    reg_write(ADDR_HIT_LIMIT, 0);

    for (int t = from; t < sb.accepted.size(); t++) begin
      hits = 0;
      foreach (sb.accepted[t].regions[i]) begin
        hits += popcount16(sb.accepted[t].regions[i].hitmap);
        number = region_number(sb.accepted[t].regions[i].ccol, sb.accepted[t].regions[i].qrow);
        if (number < first || number >= first + HIST_WINDOW) continue;
        if (hits > limit) cut++;
        else kept++;
      end
    end
    $display("hit limit %0d: %0d regions of the window kept, %0d cut, HIT_LIMIT_TRUNC %0d", limit,
             kept, cut, truncations);
    if (cut == 0) tb_fail("the hit limit cut no region of the window");
    if (truncations != sb.accepted.size() - from)
      tb_fail($sformatf(
              "HIT_LIMIT_TRUNC reads %0d after %0d events over the limit",
              truncations,
              sb.accepted.size() - from
              ));
    if (sby_hist_regions() != kept)
      tb_fail($sformatf(
              "HIST_REGIONS reads %0d, the limit keeps %0d regions of the window",
              sby_hist_regions(),
              kept
              ));
    finish_checks();
  endtask

  // SATURATION
  // Eight rows gain 16 counts of ToT 5 per event: 4080 after 255 events,
  // then 4095 with 15 more pixels, then more events that must change nothing.
  task automatic hist_expect_bin(int counts[HIST_COUNTERS], int rows, int bin, int value,
                                 string what);
    /*verilator no_inline_task*/
    for (int row = 0; row < rows; row++)
      if (counts[row*HIST_TOT_BINS+bin] != value)
        tb_fail($sformatf(
                "%s: row %0d bin %0d reads %0d, expected %0d",
                what,
                row,
                bin,
                counts[row*HIST_TOT_BINS+bin],
                value
                ));
  endtask

  task automatic test_hist_saturate();
    /*verilator no_inline_task*/
    int counts[HIST_COUNTERS];
    int dropped;
    int status;
    int first = 1000 + test_rng.below(5000);
    sby_tb_hit_set hits;
    reg_write(ADDR_LANES, 2);
    sb.gen.occupancy = 0.0;
    calibration_setup(first, 8, 16, 5, 5);
    hist_start_scan(first);
    send_accepted(255, 20, 60);
    hist_scan_end(3, "255 full regions of ToT 5", counts, dropped);
    hist_expect_bin(counts, 8, 5, 16 * 255, "before saturation");
    reg_read(ADDR_HIST_STATUS, status);
    if ((status & HIST_SATURATED) != 0) tb_fail("SATURATED set with every counter below 4095");

    // Exactly to the top
    hits = new();
    hits.add_region(first / MATRIX_QROWS + 1, first % MATRIX_QROWS, 'h7FFF,
                    64'h5555_5555_5555_5555);
    sb.gen.push_directed(hits);
    hist_start_scan(first);
    send_accepted(1, 3, 3);
    hist_scan_end(3, "15 more pixels of ToT 5 in row 0", counts, dropped);
    if (counts[5] != HIST_COUNT_MAX) tb_fail($sformatf("row 0 bin 5 reads %0d", counts[5]));
    reg_read(ADDR_HIST_STATUS, status);
    if ((status & HIST_SATURATED) == 0)
      tb_fail("SATURATED clear after a region left row 0 bin 5 at 4095 with 15 added");

    // Past the top
    hist_start_scan(first);
    send_accepted(20, 20, 60);
    hist_scan_end(3, "20 more full regions", counts, dropped);
    tb_top.u_matrix.calib_on = 0;
    hist_expect_bin(counts, 8, 5, HIST_COUNT_MAX, "after saturation");
    if (hist_total(counts) != 8 * HIST_COUNT_MAX)
      tb_fail($sformatf("%0d counts in all after saturation", hist_total(counts)));
    if (sby_hist_regions() != 255 * 8 + 1 + 20 * 8)
      tb_fail($sformatf("model counted %0d regions", sby_hist_regions()));
    finish_checks();
  endtask

  // WINDOW EDGES
  // Regions HIST_FIRST - 1, HIST_FIRST, + 255 and + 256 in every event, of
  // which rows 0 and 255 alone may count
  task automatic test_hist_window_edges();
    /*verilator no_inline_task*/
    int firsts[] = '{0, 1, 191, 1000, 4607, 8959, 8960};
    int offsets[] = '{-1, 0, 255, 256};
    int counts[HIST_COUNTERS];
    int dropped;
    int number;
    int events = 3;
    longint pixels[2];
    sby_tb_hit_set hits;
    reg_write(ADDR_LANES, 2);
    foreach (firsts[f]) begin
      hist_clear();
      hist_wait_idle();
      hist_start_scan(firsts[f]);
      pixels = '{0, 0};
      for (int e = 0; e < events; e++) begin
        hits = new();
        foreach (offsets[k]) begin
          number = firsts[f] + offsets[k];
          if (number < 0 || number >= MATRIX_CCOLS * MATRIX_QROWS) continue;
          hits.add_region(number / MATRIX_QROWS + 1, number % MATRIX_QROWS, 1 + test_rng.below(
                          'hFFFF), {test_rng.next(), test_rng.next()});
        end
        foreach (hits.tot_of_pixel[p]) begin
          number = region_number(p % MATRIX_COLS / 8 + 1, p / MATRIX_COLS / 2);
          if (number == firsts[f]) pixels[0]++;
          if (number == firsts[f] + 255) pixels[1]++;
        end
        sb.gen.push_directed(hits);
      end
      send_accepted(events, 20, 60);
      hist_scan_end(3, $sformatf("window from region %0d", firsts[f]), counts, dropped);
      if (sby_hist_regions() != 2 * events)
        tb_fail($sformatf(
                "window from %0d: %0d regions counted, %0d in the window",
                firsts[f],
                sby_hist_regions(),
                2 * events
                ));
      if (hist_row_sum(
              counts, 0
          ) != pixels[0] || hist_row_sum(
              counts, 255
          ) != pixels[1] || hist_total(
              counts
          ) != pixels[0] + pixels[1])
        tb_fail($sformatf(
                "window from %0d: rows 0 and 255 hold %0d and %0d of %0d counts, %0d and %0d pixels sent",
                firsts[f],
                hist_row_sum(
                    counts, 0
                ),
                hist_row_sum(
                    counts, 255
                ),
                hist_total(
                    counts
                ),
                pixels[0],
                pixels[1]
                ));
    end
    finish_checks();
  endtask

  // READS AGAINST A FULL READ-BACK QUEUE
  task automatic calibration_counts(int lane_code, int events);
    /*verilator no_inline_task*/
    int first = test_rng.below(HIST_FIRST_LIMIT + 1);
    reg_write(ADDR_LANES, lane_code);
    sb.gen.occupancy = 0.0;
    calibration_setup(first, HIST_WINDOW, 16, 0, 15);
    hist_start_scan(first);
    send_accepted(events, 3, 200);
    drain();
    hist_enable(1'b0);
    hist_model_on = 0;
    tb_top.u_matrix.calib_on = 0;
    hist_wait_idle();
  endtask

  // One read every three cycles on one lane fills the queue, so about one
  // read in four is dropped. A dropped read must not step HIST_ADDR.
  task automatic test_hist_read_back_to_back();
    /*verilator no_inline_task*/
    int counts  [HIST_COUNTERS];
    int dropped;
    calibration_counts(0, 12);
    hist_read_all(3, counts, dropped);
    $display("back-to-back HIST_DATA reads on one lane: %0d of %0d dropped, %0d passes",
             dropped - hist_reread_drops, HIST_COUNTERS, hist_read_passes);
    if (dropped == 0)
      tb_fail("no HIST_DATA read dropped at one read every three cycles on one lane");
    if (hist_reread_drops != 0)
      tb_fail($sformatf("%0d reads dropped at the drop-free rate", hist_reread_drops));
    hist_check_all(counts, "read back to back");
    finish_checks();
  endtask

  // The same while data blocks wait, so one read-back block goes per
  // SERVICE_PERIOD data blocks
  task automatic test_hist_read_backlog();
    /*verilator no_inline_task*/
    int counts[HIST_COUNTERS];
    int dropped;
    int data_before;
    int readbacks_before;
    int backlog_readbacks = 0;
    calibration_counts(0, 10);
    sb.gen.occupancy = 1e-3;
    send_triggers(56, 3, 10);
    wait_cycles(500);
    data_before = reasm.data_seen;
    readbacks_before = reasm.readback_gap.size();
    hist_read_all(3, counts, dropped);
    for (int i = readbacks_before; i < reasm.readback_gap.size(); i++)
      if (reasm.readback_gap[i] >= sb.shadow[ADDR_SERVICE_PERIOD]) backlog_readbacks++;
    $display(
        "HIST_DATA reads behind a data backlog: %0d of %0d dropped, %0d passes, %0d data blocks dealt, %0d read-back blocks after a full service period",
        dropped - hist_reread_drops, HIST_COUNTERS, hist_read_passes,
        reasm.data_seen - data_before, backlog_readbacks);
    if (backlog_readbacks < 50)
      tb_fail($sformatf("only %0d read-back blocks waited behind data", backlog_readbacks));
    if (dropped == 0) tb_fail("no HIST_DATA read dropped behind a backlog");
    if (hist_reread_drops != 0)
      tb_fail($sformatf("%0d reads dropped at the drop-free rate", hist_reread_drops));
    hist_check_all(counts, "read behind a backlog");
    finish_checks();
  endtask

  // MEASUREMENTS WITH ENABLE SET
  // Payload bits of the data blocks taken in [from, to), over 64 bits of
  // every block the serializers took
  function automatic real payload_share(longint from, longint to, longint taken);
    /*verilator no_inline_task*/
    longint payload = 0;
    int block = 0;
    int payload_width;
    int last_bits;
    foreach (sb.stream_blocks[s]) begin
      payload_width = sb.block_format[block].chipid_en ? 61 : 63;
      last_bits = sb.stream_bits[s] - (sb.stream_blocks[s] - 1) * payload_width;
      for (int b = 0; b < sb.stream_blocks[s]; b++)
      if (sb.block_cycle[block+b] >= from && sb.block_cycle[block+b] < to)
        payload += longint'((b == sb.stream_blocks[s] - 1) ? last_bits : payload_width);
      block += sb.stream_blocks[s];
    end
    return real'(payload) / (64.0 * real'(taken));
  endfunction

  task automatic test_hist_utilization_enabled();
    /*verilator no_inline_task*/
    longint window_start[3];
    longint window_end[3];
    longint taken[3];
    longint counted[3];
    string labels[3] = '{"1e-3, plain", "1e-3, binary tree", "calibration, 256 regions, plain"};
    int counts[HIST_COUNTERS];
    int dropped;
    int first = 4480;
    reg_write(ADDR_LANES, 2);
    hist_start_scan(first);
    sb.gen.occupancy = 1e-3;
    for (int mode = 0; mode < 3; mode++) begin
      reg_write(ADDR_FORMAT, (mode == 1) ? 'h03 : 'h02);
      if (mode == 2) begin
        sb.gen.occupancy = 0.0;
        calibration_setup(first, HIST_WINDOW, 16, 0, 15);
      end

      // Triggers back to back, for 3000 triggers or 40,000 cycles of calibration
      window_start[mode] = -1;
      window_end[mode]   = cycle + 40_000;
      for (int i = 0; (mode == 2) ? cycle < window_end[mode] : i < 3000; i++) begin
        send_trigger(test_rng.below(256));
        while (cmd_symbols.size() > 3) @(negedge i_clk);
        if ((mode == 2) ? (window_start[mode] < 0 && cycle >= window_end[mode] - 36_000) : i == 300)
        begin
          window_start[mode] = cycle;
          taken[mode] = blocks_taken;
          counted[mode] = longint'(sby_hist_regions());
        end
      end
      wait_cmds();
      window_end[mode] = cycle;
      taken[mode] = blocks_taken - taken[mode];
      counted[mode] = longint'(sby_hist_regions()) - counted[mode];
      drain();
    end
    tb_top.u_matrix.calib_on = 0;
    hist_scan_end(3, "utilization scans", counts, dropped);
    finish_checks();
    for (int mode = 0; mode < 3; mode++)
      $display(
          "payload utilization, four lanes, ENABLE set, %s: %0.1f %% (%0d blocks in %0d cycles, about %0.3f regions of the window per cycle)",
          labels[mode],
          100.0 * payload_share(
              window_start[mode], window_end[mode], taken[mode]
          ),
          taken[mode],
          window_end[mode] - window_start[mode],
          real'(counted[mode]) / real'(window_end[mode] - window_start[mode])
      );
  endtask

  task automatic test_hist_power_enabled();
    /*verilator no_inline_task*/
    int counts  [HIST_COUNTERS];
    int dropped;
    hist_start_scan(4480);
    power_measure(1e-6, 0, 1'b0);
    hist_scan_end(4, "power scan", counts, dropped);

    // power_measure has closed the event checks, so only the reads are left
    drain();
    reasm.check_empty();
    sb.check_epoch(1'b1);
  endtask

  task automatic run_hist_test(string name, output bit found);
    /*verilator no_inline_task*/
    found = 1;
    case (name)
      "hist_random_first0": test_hist_random_first0();
      "hist_random_middle": test_hist_random_middle();
      "hist_random_last": test_hist_random_last();
      "hist_calibration_one_lane": test_hist_calibration_one_lane();
      "hist_calibration_four_lanes": test_hist_calibration_four_lanes();
      "hist_tot_off": test_hist_tot_off();
      "hist_hit_limit": test_hist_hit_limit();
      "hist_saturate": test_hist_saturate();
      "hist_window_edges": test_hist_window_edges();
      "hist_read_back_to_back": test_hist_read_back_to_back();
      "hist_read_backlog": test_hist_read_backlog();
      "hist_utilization_enabled": test_hist_utilization_enabled();
      "hist_power_enabled": test_hist_power_enabled();
      default: found = 0;
    endcase
  endtask
