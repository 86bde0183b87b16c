  // LINK TEST PATTERNS
  localparam int LINK_BLOCKS = 300;  // pattern blocks per lane and pattern
  localparam int LINK_SEGMENT = 100;  // pattern blocks per lane between two changes
  localparam int LINK_STALL_PERCENT = 30;
  localparam int LINK_INJECT = 'h8;
  localparam int PATTERN_PRBS7 = 1;
  localparam int PATTERN_PRBS15 = 2;
  localparam int PATTERN_PRBS23 = 3;
  localparam int PATTERN_PRBS31 = 4;
  localparam int PATTERN_FIXED = 6;
  localparam int PATTERN_COUNTER = 7;

  function automatic bit [LANE_PORTS-1:0] lane_mask(int lane_code);
    /*verilator no_inline_task*/
    return (lane_code == 0) ? 4'b0001 : (lane_code == 1) ? 4'b0011 : 4'b1111;
  endfunction

  function automatic longint link_test_from();
    /*verilator no_inline_task*/
    return sb.value_from[ADDR_LINK_TEST][$];
  endfunction

  // One stream after the LANES write puts the lane count in effect
  task automatic link_lanes(int lane_code);
    /*verilator no_inline_task*/
    reg_write(ADDR_LANES, lane_code);
    sb.gen.push_directed(region_set(1 + test_rng.below(48), test_rng.below(180), 4));
    send_trigger(test_rng.below(256));
    drain();
    if (reasm.active_lanes != lanes_of_code(2'(lane_code)))
      tb_fail($sformatf("%0d lanes in the deal after LANES = %0d", reasm.active_lanes, lane_code));
  endtask

  task automatic link_wait_blocks(bit [LANE_PORTS-1:0] lanes, int count);
    /*verilator no_inline_task*/
    longint start = cycle;
    bit done = 0;
    while (!done) begin
      @(negedge i_clk);
      done = 1;
      for (int l = 0; l < LANE_PORTS; l++)
      if (lanes[l] && link.pattern_blocks[l] < count) done = 0;
      if (cycle - start > 40 * count + 2000)
        tb_fail($sformatf(
                "lanes %04b reach %0d %0d %0d %0d pattern blocks, %0d expected",
                lanes,
                link.pattern_blocks[0],
                link.pattern_blocks[1],
                link.pattern_blocks[2],
                link.pattern_blocks[3],
                count
                ));
    end
  endtask

  task automatic link_wait_starts(bit [LANE_PORTS-1:0] lanes, int count);
    /*verilator no_inline_task*/
    longint start = cycle;
    bit done = 0;
    while (!done) begin
      @(negedge i_clk);
      done = 1;
      for (int l = 0; l < LANE_PORTS; l++) if (lanes[l] && link.starts[l] < count) done = 0;
      if (cycle - start > 2000)
        tb_fail($sformatf("lanes %04b show fewer than %0d test-start blocks", lanes, count));
    end
  endtask

  // Every test lane presents its start block in S + 2 on an idle chip
  task automatic link_start(bit [LANE_PORTS-1:0] lanes, int code);
    /*verilator no_inline_task*/
    longint from;
    link.reset_counts();
    reg_write(ADDR_LINK_TEST, code);
    from = link_test_from();
    link_wait_starts(lanes, 1);
    for (int l = 0; l < LANE_PORTS; l++)
    if (lanes[l] && link.start_from[l] != from + 2)
      tb_fail($sformatf(
              "lane %0d presents its test-start block in cycle %0d, LINK_TEST holds code %0d from %0d",
              l,
              link.start_from[l],
              code,
              from
              ));
  endtask

  // On an idle chip each test lane presents its marker right after the
  // serializer takes the pattern block presented in T + 1
  task automatic link_stop(bit [LANE_PORTS-1:0] lanes);
    /*verilator no_inline_task*/
    longint stop;
    longint start;
    bit done;
    reg_write(ADDR_LINK_TEST, 0);
    stop  = link_test_from();
    start = cycle;
    done  = 0;
    while (!done) begin
      @(negedge i_clk);
      done = 1;
      for (int l = 0; l < LANE_PORTS; l++) if (link.in_test(l)) done = 0;
      if (cycle - start > 2000) tb_fail("the test lanes show no marker after the stop");
    end
    link.expect_test(lanes);
    for (int l = 0; l < LANE_PORTS; l++) begin
      if (!lanes[l]) continue;
      if (link.last_pattern_from[l] > stop + 1 || link.last_pattern_taken[l] < stop + 1 ||
          link.marker_from[l] != link.last_pattern_taken[l] + 1)
        tb_fail($sformatf(
                "lane %0d: last pattern block presented from %0d and taken in %0d, marker from %0d, LINK_TEST off from %0d",
                l,
                link.last_pattern_from[l],
                link.last_pattern_taken[l],
                link.marker_from[l],
                stop
                ));
    end
  endtask

  // A few events after the test, dealt again from lane 0
  task automatic link_traffic();
    /*verilator no_inline_task*/
    sb.gen.occupancy = 1e-4;
    send_triggers(6, 3, 40);
    drain();
  endtask

  function automatic void link_report(string label, bit [LANE_PORTS-1:0] lanes);
    /*verilator no_inline_task*/
    string text = "";
    for (int l = 0; l < LANE_PORTS; l++)
    if (lanes[l])
      text = {
        text,
        $sformatf(
            " lane %0d: %0d blocks, %0d starts, %0d flips;",
            l,
            link.pattern_blocks[l],
            link.starts[l],
            link.flips[l]
        )
      };
    $display("%s:%s", label, text);
  endfunction

  // EVERY PATTERN ON ONE LANE COUNT
  task automatic test_link_patterns(int lane_code);
    /*verilator no_inline_task*/
    bit [LANE_PORTS-1:0] lanes = lane_mask(lane_code);
    int word;
    int total[LANE_PORTS] = '{default: 0};
    if (lane_code != 0) link_lanes(lane_code);
    ser_stall_percent = LINK_STALL_PERCENT;
    for (int code = 1; code <= 7; code++) begin
      word = 1 + test_rng.below('hFFFF);
      reg_write(ADDR_LINK_WORD, word);
      link_start(lanes, code);
      link_wait_blocks(lanes, LINK_BLOCKS);
      link_stop(lanes);
      for (int l = 0; l < LANE_PORTS; l++) begin
        if (!lanes[l]) continue;
        if (link.starts[l] != 1 || link.ends[l] != 1)
          tb_fail($sformatf(
                  "lane %0d: %0d start blocks and %0d markers for one test of code %0d",
                  l,
                  link.starts[l],
                  link.ends[l],
                  code
                  ));
        link.expect_flips(l, 0);
        total[l] += link.pattern_blocks[l];
      end
      link_report($sformatf("code %0d word %04h", code, word), lanes);
    end
    link_traffic();
    finish_checks();
    for (int l = 0; l < LANE_PORTS; l++)
      if (lanes[l]) $display("lane %0d: %0d pattern blocks checked", l, total[l]);
  endtask

  // INJECT
  task automatic test_link_inject();
    /*verilator no_inline_task*/
    bit [LANE_PORTS-1:0] lanes = lane_mask(1);
    longint first;
    longint stop;
    int read_id;
    link_lanes(1);
    link_start(lanes, PATTERN_PRBS31);
    link_wait_blocks(lanes, 50);

    // One write, one flip
    reg_write(ADDR_LINK_TEST, PATTERN_PRBS31 | LINK_INJECT);
    link_wait_blocks(lanes, 80);
    link.expect_flips(0, 1);
    link.expect_flips(1, 1);

    // Two writes ten cycles apart meet on the held block of lane 1
    ser_hold_lane = 4'b0010;
    wait_cycles(8);
    cmd_write(ADDR_LINK_TEST, PATTERN_PRBS31 | LINK_INJECT);
    cmd_idle(3);
    cmd_write(ADDR_LINK_TEST, PATTERN_PRBS31 | LINK_INJECT);
    wait_cmds();
    first = sb.value_from[ADDR_LINK_TEST][$-1];
    if (link_test_from() - first != 10)
      tb_fail($sformatf("INJECT writes %0d cycles apart", link_test_from() - first));
    wait_cycles(10);
    ser_hold_lane = '0;
    link_wait_blocks(lanes, 120);
    link.expect_flips(0, 3);
    link.expect_flips(1, 2);

    // A read during the test is answered after it
    read_id = sb.next_read_id;
    cmd_read(ADDR_LINK_TEST);
    wait_cmds();
    link_wait_blocks(lanes, 140);
    link_stop(lanes);
    stop = link_test_from();
    link.expect_flips(0, 3);
    link.expect_flips(1, 2);
    link_report("inject", lanes);
    wait_quiet(200);
    if (!sb.read_value.exists(read_id)) tb_fail("no read-back block for the read during the test");
    if (sb.read_taken_cycle[read_id] <= stop)
      tb_fail($sformatf(
              "read-back block taken in cycle %0d, the test stopped in %0d",
              sb.read_taken_cycle[read_id],
              stop
              ));

    // Outside a test, nothing happens and no flag is left behind
    link.reset_counts();
    reg_write(ADDR_LINK_TEST, LINK_INJECT);
    wait_cycles(200);
    for (int l = 0; l < LANE_PORTS; l++)
      if (link.starts[l] != 0 || link.pattern_blocks[l] != 0)
        tb_fail($sformatf("lane %0d starts a test on INJECT outside a test", l));
    reg_expect(ADDR_LINK_TEST, 0, "after INJECT outside a test");
    link_start(lanes, PATTERN_PRBS7);
    link_wait_blocks(lanes, 100);
    link_stop(lanes);
    link.expect_flips(0, 0);
    link.expect_flips(1, 0);
    link_report("after INJECT outside a test", lanes);
    reg_expect(ADDR_LINK_TEST, 0, "after the stop");
    link_traffic();
    finish_checks();
  endtask

  // PATTERN CHANGES
  // A change made with INJECT set makes no flip. A LINK_WORD write during
  // another pattern shows only in the next start block.
  task automatic test_link_pattern_change();
    /*verilator no_inline_task*/
    bit [LANE_PORTS-1:0] lanes = lane_mask(2);
    int codes[] = '{PATTERN_PRBS23, PATTERN_PRBS15 | LINK_INJECT, PATTERN_COUNTER};
    link_lanes(2);
    ser_stall_percent = LINK_STALL_PERCENT;
    reg_write(ADDR_LINK_WORD, 'h5A3C);
    link_start(lanes, PATTERN_PRBS15);
    link_wait_blocks(lanes, LINK_SEGMENT);
    foreach (codes[i]) begin
      reg_write(ADDR_LINK_TEST, codes[i]);
      link_wait_starts(lanes, i + 2);
      link_wait_blocks(lanes, (i + 2) * LINK_SEGMENT);
    end
    reg_write(ADDR_LINK_WORD, 'hC3A5);
    link_wait_blocks(lanes, 5 * LINK_SEGMENT);
    reg_write(ADDR_LINK_TEST, PATTERN_FIXED);
    link_wait_starts(lanes, 5);
    link_wait_blocks(lanes, 6 * LINK_SEGMENT);
    link_stop(lanes);
    for (int l = 0; l < LANE_PORTS; l++) begin
      if (link.starts[l] != 5)
        tb_fail($sformatf("lane %0d shows %0d test-start blocks for five settings", l, link.starts[l]
                ));
      link.expect_flips(l, 0);
    end
    link_report("pattern change", lanes);
    link_traffic();
    finish_checks();
  endtask

  // LINK_WORD WRITES DURING A FIXED-WORD TEST
  task automatic test_link_word_change();
    /*verilator no_inline_task*/
    bit [LANE_PORTS-1:0] lanes = lane_mask(2);
    link_lanes(2);
    ser_stall_percent = LINK_STALL_PERCENT;
    reg_write(ADDR_LINK_WORD, 'h0F0F);
    link_start(lanes, PATTERN_FIXED);
    link_wait_blocks(lanes, LINK_SEGMENT);

    reg_write(ADDR_LINK_WORD, 'hF00D);
    link_wait_starts(lanes, 2);
    link_wait_blocks(lanes, 2 * LINK_SEGMENT);

    // The same word again is no change
    reg_write(ADDR_LINK_WORD, 'hF00D);
    link_wait_blocks(lanes, 3 * LINK_SEGMENT);
    for (int l = 0; l < LANE_PORTS; l++)
      if (link.starts[l] != 2) tb_fail($sformatf("lane %0d restarts on an unchanged word", l));

    // Two words while the serializers hold: the lane ends on the newer one,
    // and a start block not yet queued for the first is replaced
    ser_hold = 1;
    wait_cycles(8);
    reg_write(ADDR_LINK_WORD, 'h1234);
    reg_write(ADDR_LINK_WORD, 'h8001);
    wait_cycles(20);
    ser_hold = 0;
    link_wait_starts(lanes, 3);
    link_wait_blocks(lanes, 4 * LINK_SEGMENT);
    link_stop(lanes);
    for (int l = 0; l < LANE_PORTS; l++) begin
      if (link.starts[l] < 3 || link.starts[l] > 4)
        tb_fail($sformatf("lane %0d shows %0d test-start blocks for four words", l, link.starts[l]));
      link.expect_flips(l, 0);
    end
    link_report("word change", lanes);
    reg_expect(ADDR_LINK_WORD, 'h8001, "after the test");
    reg_expect(ADDR_LINK_TEST, 0, "after the test");
    link_traffic();
    finish_checks();
  endtask

  task automatic run_link_pattern_test(string name, output bit found);
    /*verilator no_inline_task*/
    found = 1;
    case (name)
      "link_patterns_one_lane": test_link_patterns(0);
      "link_patterns_two_lanes": test_link_patterns(1);
      "link_patterns_four_lanes": test_link_patterns(2);
      "link_inject": test_link_inject();
      "link_pattern_change": test_link_pattern_change();
      "link_word_change": test_link_word_change();
      default: found = 0;
    endcase
  endtask
