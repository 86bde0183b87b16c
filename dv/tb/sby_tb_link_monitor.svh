// Calls for tests, on the instance link of sby_tb_pkg:
//   link.reset_counts()            zero the per-lane tallies and records below
//   link.pattern_blocks[l]         pattern blocks on lane l checked against the C model
//   link.flips[l]                  of these, blocks with bit 63 inverted
//   link.starts[l], link.ends[l]   test-start blocks, and markers that closed a test
//   link.in_test(l)                lane l is between a test-start block and its marker
//   link.expect_test(lanes)        fails unless exactly the lanes of the mask ran a test
//   link.expect_flips(l, count)    fails unless lane l showed count flips, as INJECT predicts
//   link.start_from[l], link.marker_from[l], link.last_pattern_from[l], link.last_pattern_taken[l]
//                                  cycles of the first start block, the last closing marker and
//                                  the last pattern block on lane l (-1 when none)
// The serializers call observe and take, the scoreboard on_write, the reassembler check_done.
class sby_tb_link_monitor;
  localparam int DEALT_BLOCK = 0;  // results of take
  localparam int TEST_BLOCK = 1;
  localparam int TEST_END = 2;  // a marker that closes the lane's test
  localparam int CODE_FIXED = 6;
  localparam int PRBS_SYNC_ERRORS = 3;  // per flip, for a self-synchronizing checker

  typedef struct {
    int code;
    int word;
    int run;
  } setting_t;

  typedef struct {
    longint from;
    int run;
  } inject_t;

  // REGISTERS AS WRITTEN
  // Tests are numbered from 1 in the order in which they are written
  int test_code;
  int test_word;
  int runs;
  int stops;
  bit [LANE_PORTS-1:0] run_lanes;  // test lanes of the latest test
  bit [LANE_PORTS-1:0] lanes_of_run[int];
  setting_t settings[$];  // every setting of every test, in order

  // LANE STATE
  bit active[LANE_PORTS];
  int code[LANE_PORTS];
  int word[LANE_PORTS];
  longint index[LANE_PORTS];
  int setting_index[LANE_PORTS];
  int lane_run[LANE_PORTS];
  int closed_run[LANE_PORTS];
  int segment_flips[LANE_PORTS];
  int segment_sync_errors[LANE_PORTS];
  inject_t injects[LANE_PORTS][$];  // INJECT writes not yet on a block
  bit was_valid[LANE_PORTS];
  bit was_taken[LANE_PORTS];
  bit [64:0] was_block[LANE_PORTS];
  longint present_from[LANE_PORTS];  // first cycle of the block presented now

  // TALLIES
  int pattern_blocks[LANE_PORTS];
  int flips[LANE_PORTS];
  int bit_errors[LANE_PORTS];
  int sync_errors[LANE_PORTS];
  int predicted_flips[LANE_PORTS];
  int starts[LANE_PORTS];
  int ends[LANE_PORTS];
  longint start_from[LANE_PORTS];
  longint marker_from[LANE_PORTS];
  longint last_pattern_from[LANE_PORTS];
  longint last_pattern_taken[LANE_PORTS];
  bit took_test_block[LANE_PORTS];  // the block taken in this cycle was a test block

  // RECORDS FOR THE COVER, KEPT ACROSS EPOCHS
  int tested_code[$];  // per test segment with pattern blocks
  int tested_lanes[$];
  int inject_kind[$];  // 0 outside a test, else the INJECT writes on one flipped block

  function new();
    reset();
  endfunction

  function void reset();
    test_code = 0;
    test_word = 0;
    runs = 0;
    stops = 0;
    run_lanes = '0;
    lanes_of_run.delete();
    settings.delete();
    for (int l = 0; l < LANE_PORTS; l++) begin
      active[l] = 0;
      lane_run[l] = 0;
      closed_run[l] = 0;
      injects[l].delete();
      was_valid[l] = 0;
      was_taken[l] = 0;
      present_from[l] = -1;
      took_test_block[l] = 0;
    end
    reset_counts();
  endfunction

  function void reset_counts();
    for (int l = 0; l < LANE_PORTS; l++) begin
      pattern_blocks[l] = 0;
      flips[l] = 0;
      bit_errors[l] = 0;
      sync_errors[l] = 0;
      predicted_flips[l] = 0;
      starts[l] = 0;
      ends[l] = 0;
      start_from[l] = -1;
      marker_from[l] = -1;
      last_pattern_from[l] = -1;
      last_pattern_taken[l] = -1;
    end
  endfunction

  function bit in_test(int lane);
    return active[lane];
  endfunction

  function bit test_written();
    return runs > stops;
  endfunction

  static function bit is_prbs(int pattern);
    return pattern >= 1 && pattern <= 4;
  endfunction

  static function string setting_str(int pattern, int value);
    return $sformatf("code %0d word %04h", pattern, value);
  endfunction

  // REGISTER WRITES
  // Called with the first cycle in which the register holds the value and
  // the LANES value of that cycle.
  function void on_write(int addr, int data, longint from, int lane_code);
    int new_code;
    setting_t setting;
    inject_t inject;
    if (addr == ADDR_LINK_WORD) begin
      if (test_written() && test_code == CODE_FIXED && (data & 'hFFFF) != test_word) begin
        setting = '{CODE_FIXED, data & 'hFFFF, runs};
        settings.push_back(setting);
      end
      test_word = data & 'hFFFF;
      return;
    end
    if (addr != ADDR_LINK_TEST) return;
    new_code = data & 'h7;
    if (data[3] && new_code == test_code) begin
      if (test_written()) begin
        inject = '{from, runs};
        for (int l = 0; l < LANE_PORTS; l++) if (run_lanes[l]) injects[l].push_back(inject);
      end else begin
        inject_kind.push_back(0);
      end
    end
    if (new_code == test_code) return;
    if (new_code == 0) begin
      stops++;
    end else begin
      if (!test_written()) begin
        runs++;
        run_lanes = '0;
        for (int l = 0; l < lanes_of_code(2'(lane_code)); l++) run_lanes[l] = 1'b1;
        lanes_of_run[runs] = run_lanes;
      end
      setting = '{new_code, test_word, runs};
      settings.push_back(setting);
    end
    test_code = new_code;
  endfunction

  // EVERY CYCLE, BEFORE A TAKE
  function void observe(int lane, bit valid, bit ready, bit ctrl, bit [63:0] data, longint now);
    took_test_block[lane] = 0;
    // An idle block may be replaced before it is taken
    if (valid && (!was_valid[lane] || was_taken[lane] || {ctrl, data} != was_block[lane])) begin
      present_from[lane] = now;
      if (ctrl && data[63:56] == 8'(BLOCK_TEST_START) && start_from[lane] < 0)
        start_from[lane] = now;
      if (ctrl && data[63:56] == 8'(BLOCK_FORMAT) && active[lane]) marker_from[lane] = now;
    end
    was_valid[lane] = valid;
    was_taken[lane] = valid && ready;
    was_block[lane] = {ctrl, data};
    if (!active[lane]) return;
    if (!valid) tb_fail($sformatf("lane %0d presents no block during its link test", lane));
    if (ctrl && data[63:56] == 8'(BLOCK_IDLE))
      tb_fail($sformatf(
              "lane %0d presents an idle block between its test-start block and its marker in cycle %0d",
              lane,
              now
              ));
    if (ctrl && data[63:56] == 8'(BLOCK_READBACK))
      tb_fail($sformatf("lane %0d presents a read-back block during its link test", lane));
  endfunction

  // A block taken by a serializer. The reassembler must not see a test block.
  function int take(int lane, bit ctrl, bit [63:0] data, longint now);
    int kind = DEALT_BLOCK;
    if (ctrl) begin
      case (int'(data[63:56]))
        BLOCK_TEST_START: begin
          start_block(lane, data, now);
          kind = TEST_BLOCK;
        end
        BLOCK_FORMAT:
        if (active[lane]) begin
          close_test(lane);
          kind = TEST_END;
        end
        default: ;
      endcase
    end else if (active[lane]) begin
      pattern_block(lane, data, now);
      kind = TEST_BLOCK;
    end else begin
      early_pattern(lane, data);
    end
    took_test_block[lane] = kind == TEST_BLOCK;
    return kind;
  endfunction

  function void start_block(int lane, bit [63:0] data, longint now);
    int block_code;
    int block_word;
    int from;
    int found;
    if (sby_link_start_decode(data, block_code, block_word) != 0)
      tb_fail($sformatf("lane %0d test-start block %016h has stray bits", lane, data));
    if (runs == 0)
      tb_fail($sformatf("lane %0d sends test-start block %016h with no test written", lane, data));
    if (!active[lane] && closed_run[lane] == runs)
      tb_fail(
          $sformatf(
          "lane %0d sends test-start block %016h after the marker that closed its test", lane, data
          ));
    if (block_code == 0)
      tb_fail($sformatf("lane %0d test-start block %016h for code 0", lane, data));

    // The start blocks of a lane follow the settings in order, and a
    // marker separates two tests
    from  = active[lane] ? setting_index[lane] + 1 : 0;
    found = -1;
    for (int s = from; s < settings.size() && found < 0; s++) begin
      if (active[lane] && settings[s].run != lane_run[lane]) break;
      if (!active[lane] && settings[s].run <= closed_run[lane]) continue;
      if (settings[s].code == block_code && settings[s].word == block_word) found = s;
    end
    if (found < 0)
      tb_fail($sformatf(
              "lane %0d test-start block carries %s, which is not a later setting of its test (%s)",
              lane,
              setting_str(
                  block_code, block_word
              ),
              settings_str()
              ));
    if (active[lane]) end_segment(lane);
    active[lane] = 1;
    code[lane] = block_code;
    word[lane] = block_word;
    index[lane] = 0;
    setting_index[lane] = found;
    lane_run[lane] = settings[found].run;
    segment_flips[lane] = 0;
    segment_sync_errors[lane] = 0;
    sby_link_sync_reset(lane, block_code);
    starts[lane]++;
  endfunction

  function string settings_str();
    string text = "";
    foreach (settings[s])
    text = {
      text,
      (s > 0) ? ", " : "",
      $sformatf("test %0d ", settings[s].run),
      setting_str(settings[s].code, settings[s].word)
    };
    return text;
  endfunction

  // Every INJECT write from cycle A flips the first pattern block that
  // starts to be presented in A + 1 or later, so writes that meet on one
  // block make one flip.
  function void pattern_block(int lane, bit [63:0] data, longint now);
    bit [63:0] model;
    bit [63:0] sync_mask;
    bit [63:0] expected;
    int merged = 0;
    string flipped = "";
    sby_link_block(code[lane], word[lane], index[lane], model);
    while (injects[lane].size() > 0 && injects[lane][0].run == lane_run[lane] &&
           injects[lane][0].from + 1 <= present_from[lane]) begin
      void'(injects[lane].pop_front());
      merged++;
    end
    expected = model ^ {merged > 0, 63'b0};
    if (merged > 0) flipped = ", bit 63 flipped by INJECT";
    if (data != expected)
      tb_fail($sformatf(
              "lane %0d pattern block %0d of %s is %016h, expected %016h (model %016h%s, presented from cycle %0d)",
              lane,
              index[lane],
              setting_str(
                  code[lane], word[lane]
              ),
              data,
              expected,
              model,
              flipped,
              present_from[lane]
              ));
    bit_errors[lane] += $countones(data ^ model);
    if (merged > 0) begin
      flips[lane]++;
      predicted_flips[lane]++;
      segment_flips[lane]++;
      inject_kind.push_back(merged);
    end
    if (is_prbs(code[lane]))
      segment_sync_errors[lane] += sby_link_sync_block(lane, data, sync_mask);
    index[lane]++;
    pattern_blocks[lane]++;
    last_pattern_from[lane]  = present_from[lane];
    last_pattern_taken[lane] = now;
  endfunction

  // A data block outside a test that equals the first pattern blocks of the
  // latest setting is taken for a pattern block sent before its start block.
  function void early_pattern(int lane, bit [63:0] data);
    bit [63:0] model;
    if (!test_written() || !run_lanes[lane]) return;
    for (longint k = 0; k < 2; k++) begin
      sby_link_block(settings[$].code, settings[$].word, k, model);
      if (data == model)
        tb_fail($sformatf(
                "lane %0d sends pattern block %0d of %s (%016h) before its test-start block",
                lane,
                k,
                setting_str(
                    settings[$].code, settings[$].word
                ),
                data
                ));
    end
  endfunction

  function void end_segment(int lane);
    if (is_prbs(code[lane]) && segment_sync_errors[lane] != PRBS_SYNC_ERRORS * segment_flips[lane])
      tb_fail($sformatf(
              "lane %0d: the self-synchronizing checker counts %0d errors for %0d flips of %s",
              lane,
              segment_sync_errors[lane],
              segment_flips[lane],
              setting_str(
                  code[lane], word[lane]
              )
              ));
    sync_errors[lane] += segment_sync_errors[lane];
    if (index[lane] > 0) begin
      tested_code.push_back(code[lane]);
      tested_lanes.push_back($countones(lanes_of_run[lane_run[lane]]));
    end
  endfunction

  // A flag still set when the marker is queued makes no flip
  function void close_test(int lane);
    int last = -1;
    foreach (settings[s]) if (settings[s].run == lane_run[lane]) last = s;
    if (stops < lane_run[lane])
      tb_fail($sformatf("lane %0d sends a format marker while LINK_TEST still holds a code", lane));
    if (setting_index[lane] != last)
      tb_fail($sformatf(
              "lane %0d closes its test after %s, the latest setting was %s",
              lane,
              setting_str(
                  code[lane], word[lane]
              ),
              setting_str(
                  settings[last].code, settings[last].word
              )
              ));
    end_segment(lane);
    while (injects[lane].size() > 0 && injects[lane][0].run <= lane_run[lane])
    void'(injects[lane].pop_front());
    active[lane] = 0;
    closed_run[lane] = lane_run[lane];
    ends[lane]++;
  endfunction

  // CHECKS FOR TESTS
  function void expect_test(bit [LANE_PORTS-1:0] lanes);
    for (int l = 0; l < LANE_PORTS; l++) begin
      if ((starts[l] > 0) != lanes[l])
        tb_fail($sformatf(
                "lane %0d shows %0d test-start blocks, lanes %04b should run the test",
                l,
                starts[l],
                lanes
                ));
      if (lanes[l] && (active[l] || ends[l] == 0))
        tb_fail($sformatf("lane %0d shows no marker after its test", l));
    end
  endfunction

  function void expect_flips(int lane, int count);
    if (flips[lane] != count || bit_errors[lane] != count || predicted_flips[lane] != count)
      tb_fail($sformatf(
              "lane %0d shows %0d flipped blocks and %0d bit errors (%0d predicted from INJECT), the test expects %0d",
              lane,
              flips[lane],
              bit_errors[lane],
              predicted_flips[lane],
              count
              ));
  endfunction

  function void check_done();
    for (int l = 0; l < LANE_PORTS; l++)
    if (active[l])
      tb_fail($sformatf(
              "lane %0d shows a test-start block and no marker (LINK_TEST code %0d)", l, test_code
              ));
  endfunction
endclass
