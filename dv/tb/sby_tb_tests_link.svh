  // LINK TEST STARTS, STOPS AND MEETINGS
  localparam int LINK_INJECT_FLAG = 1 << sby_pkg::LINK_INJECT_BIT;
  localparam int LINK_PRBS7 = int'(sby_pkg::LINK_PRBS7);
  localparam int LINK_PRBS15 = int'(sby_pkg::LINK_PRBS15);
  localparam int LINK_PRBS23 = int'(sby_pkg::LINK_PRBS23);
  localparam int LINK_PRBS31 = int'(sby_pkg::LINK_PRBS31);
  localparam int LINK_CLOCK = int'(sby_pkg::LINK_CLOCK);
  localparam int LINK_FIXED = int'(sby_pkg::LINK_FIXED);
  localparam int LINK_COUNTER = int'(sby_pkg::LINK_COUNTER);
  localparam longint LINK_QUIET = 40;  // cycles without activity that make the chip idle
  localparam int LINK_FRAMER_BLOCKS = 2;
  localparam int LINK_READBACK_QUEUE = 4;
  localparam longint LINK_EMPTY_LATENCY = 64;

  typedef struct {
    longint first;  // cycle in which the lane starts to present it
    longint taken;  // -1 while held, -2 when a reset dropped it
    bit ctrl;
    bit [63:0] data;
  } link_block_t;

  typedef struct {
    int addr;
    int data;
    longint last;  // cycle of the last symbol
  } link_write_t;

  typedef struct {
    int code;
    int word;
    longint count;
    bit [30:0] history;  // history[i] is b(k - 1 - i)
  } link_gen_t;

  // PORT RECORD
  bit link_watch = 0;
  link_block_t link_seen[LANE_PORTS][$];  // blocks other than idle, per lane
  longint link_pd_cycle[LANE_PORTS][$];  // cycles in which o_lane_pd changed
  bit link_pd_value[LANE_PORTS][$];
  bit link_pd_before[LANE_PORTS];
  longint link_distrib_cycle[$];  // cycles in which the distributor enable changed
  bit link_distrib_value[$];
  bit link_distrib_before = 1'b0;
  bit link_distrib_initial = 1'b0;
  longint link_reset_seen = -1;  // last cycle with reset low
  longint link_busy = -1000;  // last trigger strobe, column request or beat
  longint link_clears[$];
  link_write_t link_writes[$];
  int link_reads_seen = 0;
  int link_read_ids[$];  // reads of LINK_TEST and LINK_WORD, checked by the tests
  bit link_cmd_locked = 0;
  int link_cmd_needed = 0;
  byte link_cmd_header;
  int link_cmd_value;

  function automatic void link_command();
    logic [7:0] symbol = tb_top.cmd;
    link_write_t entry;
    if (!tb_top.rst_n) begin
      link_cmd_locked = 0;
      link_cmd_needed = 0;
    end else if (!link_cmd_locked) begin
      link_cmd_locked = (symbol == SYMBOL_SYNC);
    end else if (link_cmd_needed == 0) begin
      link_cmd_header = symbol;
      link_cmd_value  = 0;
      case (symbol)
        SYMBOL_TRIGGER, SYMBOL_READ: link_cmd_needed = 2;
        SYMBOL_WRITE: link_cmd_needed = 6;
        SYMBOL_IDLE, SYMBOL_SYNC, SYMBOL_CLEAR: ;
        default: link_cmd_locked = 0;
      endcase
    end else if (symbol[7:4] == 4'h4) begin
      link_cmd_value = (link_cmd_value << 4) | int'(symbol[3:0]);
      link_cmd_needed--;
      if (link_cmd_needed == 0 && link_cmd_header == SYMBOL_WRITE) begin
        entry.addr = (link_cmd_value >> 16) & 'hFF;
        entry.data = link_cmd_value & 'hFFFF;
        entry.last = cycle;
        link_writes.push_back(entry);
      end
    end else begin
      link_cmd_needed = 0;
      link_cmd_locked = (symbol == SYMBOL_SYNC);
    end
  endfunction

  function automatic void link_reads();
    while (link_reads_seen < sb.next_read_id) begin
      foreach (sb.pending_reads[i])
        if (sb.pending_reads[i].id == link_reads_seen &&
            sb.pending_reads[i].addr inside {ADDR_LINK_TEST, ADDR_LINK_WORD})
          link_read_ids.push_back(link_reads_seen);
      link_reads_seen++;
    end
  endfunction

  function automatic bit link_distrib_enable();
`ifdef SBY_NETLIST
    return tb_top.u_gls_probe.branch_en[sby_pkg::BR_DISTRIB];
`else
    return tb_top.u_dut.u_power_ctrl.o_en[sby_pkg::BR_DISTRIB];
`endif
  endfunction

  function automatic void link_sample();
    link_block_t entry;
    int last;
    link_command();
    link_reads();
    if (link_distrib_enable() != link_distrib_before) begin
      link_distrib_before = link_distrib_enable();
      link_distrib_cycle.push_back(cycle);
      link_distrib_value.push_back(link_distrib_before);
    end
    if (tb_top.mat_trig || tb_top.col_probe != 0 || tb_top.col_read != 0 ||
        tb_top.col_beat_valid != 0)
      link_busy = cycle;
    if (tb_top.rst_n && tb_top.mat_clear) link_clears.push_back(cycle);
    for (int l = 0; l < LANE_PORTS; l++) begin
      if (tb_top.lane_pd[l] != link_pd_before[l]) begin
        link_pd_before[l] = tb_top.lane_pd[l];
        link_pd_cycle[l].push_back(cycle);
        link_pd_value[l].push_back(link_pd_before[l]);
      end
      last = link_seen[l].size() - 1;
      if (!tb_top.rst_n) begin
        link_reset_seen = cycle;
        if (last >= 0 && link_seen[l][last].taken == -1) link_seen[l][last].taken = -2;
        continue;
      end
      if (!tb_top.lane_valid[l]) continue;
      if (tb_top.lane_ctrl[l] && tb_top.lane_data[l][63:56] == 8'(BLOCK_IDLE)) continue;
      if (last < 0 || link_seen[l][last].taken != -1) begin
        entry.first = cycle;
        entry.taken = -1;
        entry.ctrl  = tb_top.lane_ctrl[l];
        entry.data  = tb_top.lane_data[l];
        link_seen[l].push_back(entry);
        last++;
      end
      if (tb_top.lane_ready[l]) link_seen[l][last].taken = cycle;
    end
  endfunction

  always @(posedge tb_top.smp) if (link_watch) link_sample();

  task automatic link_begin();
    /*verilator no_inline_task*/
    foreach (link_pd_before[l]) link_pd_before[l] = tb_top.lane_pd[l];
    link_distrib_before = link_distrib_enable();
    link_distrib_initial = link_distrib_before;
    link_reads_seen = sb.next_read_id;
    link_cmd_locked = cmd_locked;
    link_cmd_needed = 0;
    link_watch = 1;
    link_self_check();
  endtask

  // PATTERNS, FROM THE SPECIFICATION'S DEFINITIONS
  function automatic void link_gen_start(ref link_gen_t gen, input int code, input int word);
    /*verilator no_inline_task*/
    gen.code = code;
    gen.word = word & 'hFFFF;
    gen.count = 0;
    gen.history = '1;
  endfunction

  function automatic bit [63:0] link_gen_next(ref link_gen_t gen);
    /*verilator no_inline_task*/
    bit [63:0] block = '0;
    int n = 0;
    int m = 0;
    bit b;
    case (gen.code)
      LINK_PRBS7: begin
        n = 7;
        m = 6;
      end
      LINK_PRBS15: begin
        n = 15;
        m = 14;
      end
      LINK_PRBS23: begin
        n = 23;
        m = 18;
      end
      LINK_PRBS31: begin
        n = 31;
        m = 28;
      end
      LINK_CLOCK: block = {32{2'b10}};
      LINK_FIXED: block = {4{16'(gen.word)}};
      LINK_COUNTER: block = 64'(gen.count);
      default: tb_fail($sformatf("no pattern for code %0d", gen.code));
    endcase
    if (n > 0)
      for (int i = 63; i >= 0; i--) begin
        b = gen.history[n-1] ^ gen.history[m-1];
        block[i] = b;
        gen.history = {gen.history[29:0], b};
      end
    gen.count++;
    return block;
  endfunction

  // The blocks the specification gives
  function automatic void link_self_check();
    /*verilator no_inline_task*/
    link_gen_t gen;
    bit [63:0] block;
    link_gen_start(gen, LINK_PRBS7, 0);
    block = link_gen_next(gen);
    if (block != 64'h020C_28F2_2CEA_7D0E) tb_fail($sformatf("PRBS7 generator gives %016h", block));
    block = link_gen_next(gen);
    if (block != 64'h24DA_DEC6_9773_2AFE) tb_fail($sformatf("PRBS7 generator gives %016h", block));
    link_gen_start(gen, LINK_PRBS31, 0);
    block = link_gen_next(gen);
    if (block != 64'h0000_000E_0000_00FC) tb_fail($sformatf("PRBS31 generator gives %016h", block));
  endfunction

  function automatic bit [63:0] link_start_block(int code, int word);
    /*verilator no_inline_task*/
    return {8'(BLOCK_TEST_START), 37'h0, 3'(code), 16'(word)};
  endfunction

  function automatic bit [63:0] link_marker(int format_reg, int lane_code);
    /*verilator no_inline_task*/
    return {8'(BLOCK_FORMAT), 49'h0, 2'(lane_code), 5'(format_reg)};
  endfunction

  // HELPERS
  function automatic bit link_is(link_block_t block, int kind);
    /*verilator no_inline_task*/
    return block.ctrl && block.data[63:56] == 8'(kind);
  endfunction

  // Index of the first block of the kind from index from, or -1
  function automatic int link_find(int lane, int from, int kind);
    /*verilator no_inline_task*/
    for (int i = from; i < link_seen[lane].size(); i++)
      if (link_is(link_seen[lane][i], kind)) return i;
    return -1;
  endfunction

  function automatic string link_str(int lane, int index);
    /*verilator no_inline_task*/
    link_block_t block = link_seen[lane][index];
    return $sformatf("%0d:%016h presented from cycle %0d, taken %0d", block.ctrl, block.data,
                     block.first, block.taken);
  endfunction

  // Walks a lane from a test-start block to its marker. Each pattern block is
  // compared with the pattern of the latest test-start block, and one that
  // differs in bit 63 alone is returned as a flip.
  function automatic int link_walk(int lane, int first, ref int starts[$], ref int flips[$]);
    /*verilator no_inline_task*/
    link_gen_t gen;
    link_block_t block;
    bit [63:0] expected;
    starts.delete();
    flips.delete();
    if (first < 0 || first >= link_seen[lane].size() ||
        !link_is(link_seen[lane][first], BLOCK_TEST_START))
      tb_fail($sformatf("lane %0d: no test-start block where its test begins", lane));
    for (int i = first; i < link_seen[lane].size(); i++) begin
      block = link_seen[lane][i];
      if (link_is(block, BLOCK_TEST_START)) begin
        if (block.data[55:19] != '0)
          tb_fail($sformatf("lane %0d: test-start block %s has stray bits", lane, link_str(lane, i)));
        link_gen_start(gen, int'(block.data[18:16]), int'(block.data[15:0]));
        starts.push_back(i);
      end else if (link_is(block, BLOCK_FORMAT)) begin
        return i;
      end else if (block.ctrl) begin
        tb_fail($sformatf("lane %0d: control block %s inside a test", lane, link_str(lane, i)));
      end else begin
        expected = link_gen_next(gen);
        if (block.data == (expected ^ 64'h8000_0000_0000_0000)) flips.push_back(i);
        else if (block.data != expected)
          tb_fail($sformatf(
                  "lane %0d: pattern block %0d after the test-start block is %s, the pattern gives %016h",
                  lane,
                  gen.count - 1,
                  link_str(
                      lane, i
                  ),
                  expected
                  ));
      end
    end
    return -1;
  endfunction

  task automatic link_write(int addr, int data, output longint held_from);
    /*verilator no_inline_task*/
    int count = link_writes.size();
    cmd_write(addr, data);
    wait_cmds();
    if (link_writes.size() != count + 1 || link_writes[count].addr != addr)
      tb_fail($sformatf("write of 0x%04h to 0x%02h not seen at the command port", data, addr));
    held_from = link_writes[count].last + 2;
  endtask

  // A read whose block goes out after the test, checked by the caller
  task automatic link_read_later(int addr, output int id);
    /*verilator no_inline_task*/
    id = sb.next_read_id;
    cmd_read(addr);
    wait_cmds();
    if (sb.next_read_id != id + 1) tb_fail($sformatf("read of 0x%02h was not decoded", addr));
  endtask

  function automatic void link_read_check(int id, int expected, string what);
    /*verilator no_inline_task*/
    if (!sb.read_value.exists(id)) tb_fail($sformatf("%s got no read-back block", what));
    if (sb.read_value[id] != expected)
      tb_fail($sformatf("%s reads 0x%04h, expected 0x%04h", what, sb.read_value[id], expected));
  endfunction

  function automatic bit link_distrib_on_between(longint from, longint to);
    /*verilator no_inline_task*/
    bit state = link_distrib_initial;
    foreach (link_distrib_cycle[i]) begin
      if (link_distrib_cycle[i] > to) break;
      if (link_distrib_cycle[i] <= from) state = link_distrib_value[i];
      else if (link_distrib_value[i]) return 1;
    end
    return state;
  endfunction

  function automatic longint link_distrib_first_on(longint from);
    /*verilator no_inline_task*/
    if (link_distrib_on_between(from, from)) return from;
    foreach (link_distrib_cycle[i])
      if (link_distrib_cycle[i] > from && link_distrib_value[i]) return link_distrib_cycle[i];
    return -1;
  endfunction

  // First cycle after from in which o_lane_pd changed to value, or -1
  function automatic longint link_pd_edge(int lane, longint from, bit value);
    /*verilator no_inline_task*/
    foreach (link_pd_cycle[lane][i])
      if (link_pd_cycle[lane][i] > from && link_pd_value[lane][i] == value)
        return link_pd_cycle[lane][i];
    return -1;
  endfunction

  // Serializer of one lane holds its ready low
  task automatic link_hold(int lane, bit hold);
    /*verilator no_inline_task*/
    ser_hold_lane[lane] = hold;
  endtask

  function automatic int link_event_block(int event_index);
    /*verilator no_inline_task*/
    int block = 0;
    foreach (sb.stream_first[s]) begin
      if (sb.stream_first[s] + sb.stream_events[s] > event_index) return block;
      block += sb.stream_blocks[s];
    end
    tb_fail($sformatf("event %0d is in no checked stream", event_index));
    return -1;
  endfunction

  task automatic link_four_lanes();
    /*verilator no_inline_task*/
    reg_write(ADDR_LANES, 2);
    sb.gen.push_empty(1);
    send_trigger('hF4);
    drain();
    if (reasm.active_lanes != 4) tb_fail("four lanes not in effect");
  endtask

  // Checks a test lane from the test-start block at index start to its
  // marker, with no change and no flip, and returns the marker's index
  function automatic int link_plain_test(int lane, int start, int code, int word,
                                         bit [63:0] marker_block, longint stop_at);
    /*verilator no_inline_task*/
    int starts[$];
    int flips[$];
    int marker;
    int last;
    if (link_seen[lane][start].data != link_start_block(code, word))
      tb_fail($sformatf("lane %0d test-start block %s, expected %016h", lane, link_str(lane, start),
                        link_start_block(code, word)));
    marker = link_walk(lane, start, starts, flips);
    if (marker < 0) tb_fail($sformatf("lane %0d sent no marker after the stop", lane));
    if (starts.size() != 1 || flips.size() != 0)
      tb_fail($sformatf("lane %0d: %0d test-start blocks and %0d flips in a plain test", lane,
                        starts.size(), flips.size()));
    if (link_seen[lane][marker].data != marker_block)
      tb_fail($sformatf("lane %0d marker %s, expected %016h", lane, link_str(lane, marker),
                        marker_block));
    last = marker - 1;
    if (last == start) return marker;
    if (link_seen[lane][last].first > stop_at + 1 ||
        (link_seen[lane][last].taken >= 0 && link_seen[lane][last].taken < stop_at + 1))
      tb_fail($sformatf(
              "lane %0d: last pattern block %s is not the one presented in T + 1 (T = %0d)",
              lane,
              link_str(
                  lane, last
              ),
              stop_at
              ));
    if (link_seen[lane][marker].first != link_seen[lane][last].taken + 1)
      tb_fail($sformatf(
              "lane %0d: marker presented in cycle %0d, its last pattern block was taken in %0d",
              lane,
              link_seen[lane][marker].first,
              link_seen[lane][last].taken
              ));
    return marker;
  endfunction

  // START AND STOP ON AN IDLE CHIP
  // test_lanes are the lanes that LANES selects, format_lanes those of the
  // format in effect.
  task automatic link_idle_round(int code, int test_lanes, int format_lanes, int word,
                                 ref string summary);
    /*verilator no_inline_task*/
    int first[LANE_PORTS];
    bit was_down[LANE_PORTS];
    longint start_at;
    longint stop_at;
    longint written;
    longint woke;
    longint down_at;
    int marker;
    int format_code = (format_lanes == 1) ? 0 : (format_lanes == 2) ? 1 : 2;
    bit [63:0] marker_block = link_marker(sb.shadow[ADDR_FORMAT], format_code);
    string lanes_text = "";

    wait_cycles(LINK_QUIET + 20);
    foreach (first[l]) begin
      first[l] = link_seen[l].size();
      was_down[l] = tb_top.lane_pd[l];
    end
    link_write(ADDR_LINK_TEST, code, start_at);
    written = start_at - 2;
    if (link_busy >= written - LINK_QUIET)
      tb_fail($sformatf("column bus or trigger busy in cycle %0d, before the idle start", link_busy));
    for (int l = 0; l < LANE_PORTS; l++)
      if (first[l] > 0 && (link_seen[l][first[l]-1].taken < 0 ||
                           link_seen[l][first[l]-1].taken >= written - LINK_QUIET))
        tb_fail($sformatf("lane %0d busy before the idle start: %s", l, link_str(l, first[l] - 1)));
    if (link_distrib_on_between(written - LINK_QUIET, written - 1))
      tb_fail("distributor clock enabled before the write of LINK_TEST on an idle chip");
    wait_cycles(20);
    woke = link_distrib_first_on(written);

    // Test-start blocks in S + 2
    for (int l = 0; l < LANE_PORTS; l++) begin
      if (l >= test_lanes) begin
        if (link_seen[l].size() != first[l])
          tb_fail($sformatf("lane %0d is no test lane and presents %s", l, link_str(l, first[l])));
        continue;
      end
      if (link_seen[l].size() == first[l])
        tb_fail($sformatf("test lane %0d presents no test-start block", l));
      if (link_seen[l][first[l]].data != link_start_block(code, word) || !link_seen[l][first[l]].ctrl)
        tb_fail($sformatf("test lane %0d presents %s, expected the test-start block %016h", l,
                          link_str(l, first[l]), link_start_block(code, word)));
      if (link_seen[l][first[l]].first != start_at + 2)
        tb_fail($sformatf(
                "lane %0d presents its test-start block in cycle S + %0d, the specification gives S + 2",
                l,
                link_seen[l][first[l]].first - start_at
                ));
      if (was_down[l]) begin
        down_at = link_pd_edge(l, start_at - 8, 1'b0);
        if (down_at != start_at + 1)
          tb_fail($sformatf(
                  "powered-down test lane %0d has o_lane_pd low from cycle S + %0d, expected S + 1",
                  l,
                  down_at - start_at
                  ));
      end
    end
    wait_cycles(120);

    // Markers after the stop
    link_write(ADDR_LINK_TEST, 0, stop_at);
    wait_cycles(60);
    for (int l = 0; l < LANE_PORTS; l++) begin
      if (l >= test_lanes && l >= format_lanes) continue;
      if (l < test_lanes) begin
        marker = link_plain_test(l, first[l], code, word, marker_block, stop_at);
        if (marker - first[l] < 3) tb_fail($sformatf("lane %0d sent too few pattern blocks", l));
        if (code == LINK_PRBS7 && (link_seen[l][first[l]+1].data != 64'h020C_28F2_2CEA_7D0E ||
                                   link_seen[l][first[l]+2].data != 64'h24DA_DEC6_9773_2AFE))
          tb_fail($sformatf("lane %0d: first PRBS7 blocks are not those of the specification", l));
        lanes_text = {
          lanes_text,
          $sformatf(
              " lane %0d: T + 1 block taken in T + %0d, marker in T + %0d;",
              l,
              link_seen[l][marker-1].taken - stop_at,
              link_seen[l][marker].first - stop_at
          )
        };
      end else begin
        marker = first[l];
        if (marker >= link_seen[l].size() || link_seen[l][marker].data != marker_block ||
            !link_seen[l][marker].ctrl)
          tb_fail($sformatf("lane %0d of the format sent no marker %016h", l, marker_block));
        if (link_seen[l][marker].first != stop_at + 2)
          tb_fail($sformatf(
                  "lane %0d without a pattern presents its marker in cycle T + %0d, the specification gives T + 2",
                  l,
                  link_seen[l][marker].first - stop_at
                  ));
        lanes_text = {lanes_text, $sformatf(" lane %0d: marker in T + 2;", l)};
      end
      if (marker + 1 != link_seen[l].size())
        tb_fail($sformatf("lane %0d presents %s after its marker", l, link_str(l, marker + 1)));

      // A test lane outside the format powers down once its marker is taken
      if (l >= format_lanes) begin
        down_at = link_pd_edge(l, start_at + 1, 1'b1);
        if (down_at < 0) tb_fail($sformatf("lane %0d outside the format stays powered up", l));
        if (down_at <= link_seen[l][marker].taken)
          tb_fail($sformatf("lane %0d powered down in cycle %0d, its marker was taken in %0d", l,
                            down_at, link_seen[l][marker].taken));
        lanes_text = {
          lanes_text,
          $sformatf(" powered down %0d cycles after the marker;", down_at - link_seen[l][marker].taken)
        };
      end
    end
    summary = {
      summary,
      $sformatf(
          "\n  code %0d, %0d test lane(s), %0d lane(s) in effect: test-start blocks in S + 2,%s distributor enabled from S %s %0d",
          code,
          test_lanes,
          format_lanes,
          lanes_text,
          (woke >= start_at) ? "+" : "-",
          (woke >= start_at) ? woke - start_at : start_at - woke
      )
    };
  endtask

  task automatic test_link_start_stop_idle();
    /*verilator no_inline_task*/
    string summary = "";
    link_begin();
    reg_write(ADDR_LINK_WORD, 'h5A3C);
    link_idle_round(LINK_PRBS7, 1, 1, 'h5A3C, summary);
    reg_write(ADDR_LANES, 2);
    link_idle_round(LINK_PRBS31, 4, 1, 'h5A3C, summary);
    sb.gen.push_empty(1);
    send_trigger('h11);
    drain();
    link_idle_round(LINK_PRBS15, 4, 4, 'h5A3C, summary);
    reg_write(ADDR_LANES, 0);
    link_idle_round(LINK_COUNTER, 1, 4, 'h5A3C, summary);
    sb.gen.occupancy = 1e-4;
    send_triggers(4, 3, 30);
    finish_checks();
    $display("idle starts and stops:%s", summary);
  endtask

  // CLOCK-ENABLED FLOPS DURING A PRBS31 TEST
  // The test stops once the window closes, so the measurement's final
  // drain sees the events that waited behind it.
  task automatic test_link_power_prbs31();
    /*verilator no_inline_task*/
    longint start_at;
    real enabled = 0.0;
    int refused = 0;
    int start;
    int marker;
    link_begin();
    link_four_lanes();
    start = link_seen[0].size();
    link_write(ADDR_LINK_TEST, LINK_PRBS31, start_at);
    power_to = -1;
    fork
      begin
        while (power_to < 0 || cycle < power_to) @(negedge i_clk);
        cmd_write(ADDR_LINK_TEST, 0);
      end
    join_none
    power_measure(1e-6, 2, 1'b0);
    foreach (SBY_BRANCH_FLOPS[b])
      enabled += real'(branch_on_cycles[b]) * real'(SBY_BRANCH_FLOPS[b]);
    enabled += real'(power_cycles) * real'(SBY_FREE_FLOPS);
    foreach (sb.trigger_outcome[i]) if (sb.trigger_outcome[i] == 0) refused++;
    $display(
        "clock-enabled flops during a four-lane PRBS31 test, occupancy 1e-6, 1 MHz triggers: %0.2f %% of %0d (%0d triggers accepted, %0d refused)",
        100.0 * enabled / (real'(power_cycles) * real'(SBY_TOTAL_FLOPS)), SBY_TOTAL_FLOPS,
        sb.accepted.size(), refused);
    marker = link_find(0, start, BLOCK_FORMAT);
    if (link_find(0, start, BLOCK_TEST_START) != start || marker < 0 ||
        link_seen[0][marker].first < power_to)
      tb_fail("the test did not run through the measurement window");
  endtask

  // START AND STOP INSIDE A STREAM
  // The serializers hold the stream's blocks while LINK_TEST is written,
  // 64 triggers wait and four reads queue behind the test.
  task automatic test_link_in_stream();
    /*verilator no_inline_task*/
    longint start_at;
    longint stop_at;
    longint test_begin = -1;
    longint test_end = 0;
    int first[LANE_PORTS];
    int start[LANE_PORTS];
    int marker[LANE_PORTS];
    int held;
    int ids[4];
    int refused = 0;
    int counted;
    int block = 0;
    int spanning = 0;
    int addrs[4] = '{ADDR_FORMAT, ADDR_IN_FLIGHT, ADDR_LINK_TEST, ADDR_CHIP_ID_CODE};
    bit [63:0] marker_block = link_marker(sb.shadow[ADDR_FORMAT], 2);

    link_begin();
    link_four_lanes();
    foreach (first[l]) first[l] = link_seen[l].size();
    ser_hold = 1;
    sb.gen.occupancy = 1e-3;
    send_triggers(20, 3, 6);
    wait_cycles(300);
    link_write(ADDR_LINK_TEST, LINK_PRBS15, start_at);
    send_triggers(60, 3, 4);
    foreach (addrs[i]) link_read_later(addrs[i], ids[i]);
    wait_cycles(100);
    ser_hold = 0;
    wait_cycles(400);
    link_write(ADDR_LINK_TEST, 0, stop_at);
    drain();
    foreach (sb.trigger_outcome[i]) if (sb.trigger_outcome[i] == 0) refused++;
    reg_read(ADDR_TRIG_REFUSED, counted);
    if (refused == 0) tb_fail("no trigger was refused, so 64 never waited");
    if (counted != refused)
      tb_fail($sformatf("TRIG_REFUSED reads %0d, %0d triggers were refused", counted, refused));
    finish_checks();

    // Test lanes: held blocks, test-start block, pattern, marker
    for (int l = 0; l < LANE_PORTS; l++) begin
      start[l] = link_find(l, first[l], BLOCK_TEST_START);
      if (start[l] < 0) tb_fail($sformatf("lane %0d sent no test-start block", l));
      held = 0;
      for (int i = first[l]; i < start[l]; i++) begin
        if (link_seen[l][i].ctrl)
          tb_fail($sformatf("lane %0d: control block %s before its test-start block", l,
                            link_str(l, i)));
        if (link_seen[l][i].taken >= start_at) held++;
      end
      if (held > LINK_FRAMER_BLOCKS)
        tb_fail($sformatf("lane %0d sent %0d data blocks after S before its test-start block", l,
                          held));
      marker[l] = link_plain_test(l, start[l], LINK_PRBS15, 0, marker_block,
                                  stop_at);
      if (test_begin < 0 || link_seen[l][start[l]].first < test_begin)
        test_begin = link_seen[l][start[l]].first;
      if (link_seen[l][marker[l]].taken > test_end) test_end = link_seen[l][marker[l]].taken;
    end

    // Read-backs after the test and in order
    link_read_check(ids[0], sb.shadow[ADDR_FORMAT], "FORMAT read during the test");
    link_read_check(ids[2], LINK_PRBS15, "LINK_TEST read during the test");
    link_read_check(ids[3], 'h5B01, "CHIP_ID_CODE read during the test");
    for (int i = 0; i < 4; i++) begin
      if (sb.read_taken_cycle[ids[i]] <= test_end)
        tb_fail($sformatf("read-back of 0x%02h taken in cycle %0d, the test ended in %0d", addrs[i],
                          sb.read_taken_cycle[ids[i]], test_end));
      if (i > 0 && sb.read_taken_cycle[ids[i]] <= sb.read_taken_cycle[ids[i-1]])
        tb_fail("read-back blocks out of order");
    end

    // A stream with blocks on both sides of the test
    foreach (sb.stream_blocks[s]) begin
      if (sb.block_cycle[block] < test_begin &&
          sb.block_cycle[block+sb.stream_blocks[s]-1] > test_end)
        spanning++;
      block += sb.stream_blocks[s];
    end
    if (spanning == 0) tb_fail("no stream has blocks on both sides of the test");
    $display(
        "test inside a stream: %0d triggers refused and counted, IN_FLIGHT read 0x%04h, read-backs after the test in order, %0d stream(s) across it",
        refused, sb.read_value[ids[1]], spanning);
  endtask

  // HELD BLOCK AT THE STOP
  // Four lanes are in effect and lane 2's serializer holds a block of the
  // stream when LANES = 1 is written and the test starts on lane 0 alone.
  task automatic test_link_held_block();
    /*verilator no_inline_task*/
    longint start_at;
    longint stop_at;
    int first[LANE_PORTS];
    int held_index;
    int held;
    int start;
    int marker[LANE_PORTS];
    bit [63:0] marker_block = link_marker(sb.shadow[ADDR_FORMAT], 2);

    link_begin();
    link_four_lanes();
    foreach (first[l]) first[l] = link_seen[l].size();
    link_hold(2, 1);
    sb.gen.occupancy = 1e-3;
    send_triggers(6, 3, 10);
    wait_cycles(300);
    held_index = link_seen[2].size() - 1;
    if (held_index < first[2] || link_seen[2][held_index].taken != -1 ||
        link_seen[2][held_index].ctrl)
      tb_fail("lane 2 holds no data block");
    reg_write(ADDR_LANES, 0);
    link_write(ADDR_LINK_TEST, LINK_PRBS23, start_at);
    wait_cycles(300);
    link_write(ADDR_LINK_TEST, 0, stop_at);
    wait_cycles(300);
    if (link_seen[2][held_index].taken != -1) tb_fail("lane 2 let its held block go");
    link_hold(2, 0);
    send_triggers(4, 3, 20);
    finish_checks();

    // Lane 0 carries the test, the others their blocks and then the marker
    start = link_find(0, first[0], BLOCK_TEST_START);
    marker[0] = link_plain_test(0, start, LINK_PRBS23, 0, marker_block,
                                stop_at);
    for (int l = 1; l < LANE_PORTS; l++) begin
      if (link_find(l, first[l], BLOCK_TEST_START) >= 0)
        tb_fail($sformatf("lane %0d is no test lane and sent a test-start block", l));
      marker[l] = link_find(l, first[l], BLOCK_FORMAT);
      if (marker[l] < 0 || link_seen[l][marker[l]].data != marker_block)
        tb_fail($sformatf("lane %0d sent no marker %016h after the test", l, marker_block));
      held = 0;
      for (int i = first[l]; i < marker[l]; i++) begin
        if (link_seen[l][i].ctrl)
          tb_fail($sformatf("lane %0d sent %s before its marker", l, link_str(l, i)));
        if (link_seen[l][i].taken >= start_at) held++;
      end
      if (held > LINK_FRAMER_BLOCKS)
        tb_fail($sformatf("lane %0d sent %0d data blocks after S", l, held));
    end
    if (marker[2] <= held_index)
      tb_fail("lane 2's marker came before its held block");
    $display(
        "held block at the stop: lane 2 held %016h from cycle %0d, taken in %0d, marker taken in %0d; test on lane 0 from %0d to %0d",
        link_seen[2][held_index].data, link_seen[2][held_index].first,
        link_seen[2][held_index].taken, link_seen[2][marker[2]].taken, link_seen[0][start].first,
        link_seen[0][marker[0]].taken);
  endtask

  // RESTART WHILE A MARKER OF THE STOP WAITS
  // As above, but a second test is written right after the stop, while
  // lane 2's full framer cannot take its marker. It starts only once that
  // marker is queued, which needs a take on lane 2.
  task automatic test_link_restart_held();
    /*verilator no_inline_task*/
    longint start_at;
    longint stop_at;
    longint restart_at;
    longint second_stop;
    int first[LANE_PORTS];
    int marker[LANE_PORTS];
    int start;
    int held_index;
    int count;
    int starts[$];
    int flips[$];
    bit [63:0] marker_block = link_marker(sb.shadow[ADDR_FORMAT], 2);

    link_begin();
    link_four_lanes();
    foreach (first[l]) first[l] = link_seen[l].size();
    link_hold(2, 1);
    sb.gen.occupancy = 1e-3;
    send_triggers(6, 3, 10);
    wait_cycles(300);
    held_index = link_seen[2].size() - 1;
    if (held_index < first[2] || link_seen[2][held_index].taken != -1)
      tb_fail("lane 2 holds no data block");
    reg_write(ADDR_LANES, 0);
    link_write(ADDR_LINK_TEST, LINK_PRBS23, start_at);
    wait_cycles(200);
    link_write(ADDR_LINK_TEST, 0, stop_at);
    link_write(ADDR_LINK_TEST, LINK_PRBS7, restart_at);
    wait_cycles(200);
    start = link_find(0, first[0], BLOCK_FORMAT);
    if (start < 0) tb_fail("lane 0 sent no marker after the first stop");
    if (link_find(0, start, BLOCK_TEST_START) >= 0)
      tb_fail("lane 0 restarted its test while lane 2's marker could not be queued");
    link_hold(2, 0);
    wait_cycles(200);
    link_write(ADDR_LINK_TEST, 0, second_stop);
    wait_cycles(40);
    reg_write(ADDR_LANES, 2);
    send_triggers(4, 3, 20);
    finish_checks();

    // Lane 0: two tests, the second after lane 2 took its first held block
    start = link_find(0, first[0], BLOCK_TEST_START);
    marker[0] = link_plain_test(0, start, LINK_PRBS23, 0, marker_block, stop_at);
    start = marker[0] + 1;
    if (start >= link_seen[0].size() || !link_is(link_seen[0][start], BLOCK_TEST_START))
      tb_fail("lane 0 did not follow its marker with the second test-start block");
    marker[0] = link_plain_test(0, start, LINK_PRBS7, 0, marker_block, second_stop);
    if (link_seen[0][start].first <= link_seen[2][held_index].taken)
      tb_fail($sformatf(
              "second test-start block in cycle %0d, lane 2 made room for its marker only in %0d",
              link_seen[0][start].first,
              link_seen[2][held_index].taken
              ));

    // Lanes 1 to 3: held blocks, then one marker per test
    for (int l = 1; l < LANE_PORTS; l++) begin
      count = 0;
      marker[l] = -1;
      for (int i = first[l]; i < link_seen[l].size() && count < 2; i++) begin
        if (link_is(link_seen[l][i], BLOCK_TEST_START))
          tb_fail($sformatf("lane %0d is no test lane and sent a test-start block", l));
        if (link_is(link_seen[l][i], BLOCK_FORMAT)) begin
          if (link_seen[l][i].data != marker_block)
            tb_fail($sformatf("lane %0d marker %s", l, link_str(l, i)));
          if (count == 1 && i != marker[l] + 1)
            tb_fail($sformatf("lane %0d sent %s between its two markers", l, link_str(l, i - 1)));
          marker[l] = i;
          count++;
        end
      end
      if (count != 2) tb_fail($sformatf("lane %0d sent %0d markers for two tests", l, count));
    end
    for (int l = 1; l < LANE_PORTS; l++)
      if (link_seen[l][marker[l]].first != second_stop + 2)
        tb_fail($sformatf("lane %0d without a pattern presents its second marker in cycle T + %0d",
                          l, link_seen[l][marker[l]].first - second_stop));
    $display(
        "restart while lane 2's marker waits: lane 2 took its held block in cycle %0d, the second test-start block came in %0d (LINK_TEST written to hold the code from %0d)",
        link_seen[2][held_index].taken, link_seen[0][start].first, restart_at);
  endtask

  // TEST LANE OUTSIDE THE FORMAT WITH A STALLED SERIALIZER
  // Two lanes are in effect and the test runs on four. Lane 3 is held
  // across the stop, and the data lanes must not wait for it.
  task automatic test_link_outside_format();
    /*verilator no_inline_task*/
    longint start_at;
    longint stop_at;
    longint latency;
    longint down_at;
    longint released;
    int first[LANE_PORTS];
    int start;
    int marker[LANE_PORTS];
    int first_block;
    int in_flight;
    bit [63:0] marker_block;

    link_begin();
    reg_write(ADDR_LANES, 1);
    sb.gen.push_empty(1);
    send_trigger('h21);
    drain();
    if (reasm.active_lanes != 2) tb_fail("two lanes not in effect");
    marker_block = link_marker(sb.shadow[ADDR_FORMAT], 1);
    reg_write(ADDR_LANES, 2);
    foreach (first[l]) first[l] = link_seen[l].size();
    link_write(ADDR_LINK_TEST, LINK_PRBS31, start_at);
    reg_write(ADDR_LANES, 1);
    wait_cycles(200);
    link_hold(3, 1);
    wait_cycles(20);
    link_write(ADDR_LINK_TEST, 0, stop_at);

    // Empty event right after the stop
    first_block = sb.blocks.size();
    sb.gen.push_empty(1);
    send_trigger('h22);
    wait_cmds();
    while (sb.blocks.size() == first_block) begin
      @(negedge i_clk);
      if (cycle - sb.accepted[$].cmd_cycle > 1000) tb_fail("empty event never left");
    end
    latency = sb.block_cycle[first_block] - sb.accepted[$].cmd_cycle;
    if (latency > LINK_EMPTY_LATENCY)
      tb_fail($sformatf("empty event left %0d cycles after its trigger, with lane 3 held", latency));

    // More data while lane 3 holds its last pattern block
    sb.gen.occupancy = 1e-4;
    send_triggers(10, 3, 40);
    wait_cycles(600);
    reg_read(ADDR_IN_FLIGHT, in_flight);
    if (in_flight != 0) tb_fail($sformatf("IN_FLIGHT reads %0d while lane 3 is held", in_flight));
    wait_cycles(2500);
    marker[3] = link_find(3, first[3], BLOCK_FORMAT);
    if (marker[3] >= 0) tb_fail("lane 3 sent its marker while its serializer was held");
    if (tb_top.lane_pd[3]) tb_fail("lane 3 powered down while it held a block");
    released = cycle;
    link_hold(3, 0);
    wait_cycles(100);
    sb.gen.occupancy = 1e-4;
    send_triggers(4, 3, 30);
    finish_checks();

    // Every test lane: test-start block, pattern, marker of the two-lane format
    for (int l = 0; l < LANE_PORTS; l++) begin
      start = link_find(l, first[l], BLOCK_TEST_START);
      if (start != first[l]) tb_fail($sformatf("lane %0d did not begin with its test-start block", l));
      if (link_seen[l][start].first != start_at + 2)
        tb_fail($sformatf("lane %0d presents its test-start block in cycle S + %0d", l,
                          link_seen[l][start].first - start_at));
      marker[l] = link_plain_test(l, start, LINK_PRBS31, 0, marker_block,
                                  stop_at);
      if (l >= 2) begin
        down_at = link_pd_edge(l, start_at - 8, 1'b0);
        if (down_at != start_at + 1)
          tb_fail($sformatf("lane %0d has o_lane_pd low from cycle S + %0d, expected S + 1", l,
                            down_at - start_at));
        down_at = link_pd_edge(l, start_at + 1, 1'b1);
        if (down_at <= link_seen[l][marker[l]].taken)
          tb_fail($sformatf("lane %0d powered down in cycle %0d, its marker was taken in %0d", l,
                            down_at, link_seen[l][marker[l]].taken));
        if (marker[l] + 1 != link_seen[l].size())
          tb_fail($sformatf("lane %0d outside the format sent %s", l, link_str(l, marker[l] + 1)));
      end
    end
    if (link_seen[3][marker[3]-1].taken < released)
      tb_fail("lane 3's last pattern block was taken while its serializer was held");
    $display(
        "test lane outside the format: empty event %0d cycles after its trigger, lane 3 held for %0d cycles, its marker taken %0d cycles after release and powered down %0d cycles after that",
        latency, released - stop_at, link_seen[3][marker[3]].taken - released,
        link_pd_edge(3, start_at + 1, 1'b1) - link_seen[3][marker[3]].taken);
  endtask

  // BIT-ERROR INJECTION
  // The flip goes on the first pattern block that a lane starts to present
  // after the cycle A in which the register holds the write, once per set
  // flag. Predicted here from the cycles seen on the lanes.
  function automatic bit link_flip_expected(int lane, int index, longint injects[$]);
    /*verilator no_inline_task*/
    longint previous = link_seen[lane][index-1].first;
    foreach (injects[i])
      if (injects[i] >= previous && injects[i] < link_seen[lane][index].first) return 1;
    return 0;
  endfunction

  task automatic test_link_inject_held();
    /*verilator no_inline_task*/
    longint start_at;
    longint stop_at;
    longint change_at;
    longint held_from;
    longint injects[$];
    longint stalled_injects[$];
    longint late_inject;
    int first[LANE_PORTS];
    int starts[$];
    int flips[$];
    int marker;
    int id;
    int count;
    int expected_flips;
    int on_take = 0;
    string summary = "";

    link_begin();
    link_four_lanes();

    // Outside a test
    foreach (first[l]) first[l] = link_seen[l].size();
    link_write(ADDR_LINK_TEST, LINK_INJECT_FLAG, held_from);
    wait_cycles(100);
    foreach (first[l])
      if (link_seen[l].size() != first[l])
        tb_fail($sformatf("lane %0d presents %s after INJECT outside a test", l,
                          link_str(l, first[l])));
    reg_expect(ADDR_LINK_TEST, 0, "LINK_TEST after INJECT outside a test");

    // Four single flips, one per phase of the serializer slots
    foreach (first[l]) first[l] = link_seen[l].size();
    link_write(ADDR_LINK_TEST, LINK_PRBS7, start_at);
    wait_cycles(60);
    for (int i = 0; i < 4; i++) begin
      link_write(ADDR_LINK_TEST, LINK_PRBS7 | LINK_INJECT_FLAG, held_from);
      injects.push_back(held_from);
      wait_cycles(30 + i);
    end
    link_read_later(ADDR_LINK_TEST, id);

    // Two writes ten cycles apart while lane 2 is held
    link_hold(2, 1);
    wait_cycles(12);
    count = link_writes.size();
    cmd_write(ADDR_LINK_TEST, LINK_PRBS7 | LINK_INJECT_FLAG);
    cmd_idle(3);
    cmd_write(ADDR_LINK_TEST, LINK_PRBS7 | LINK_INJECT_FLAG);
    wait_cmds();
    for (int i = count; i < link_writes.size(); i++) begin
      injects.push_back(link_writes[i].last + 2);
      stalled_injects.push_back(link_writes[i].last + 2);
    end
    if (stalled_injects.size() != 2 || stalled_injects[1] - stalled_injects[0] != 10)
      tb_fail("the two INJECT writes are not ten cycles apart");
    wait_cycles(40);
    link_hold(2, 0);
    wait_cycles(60);

    // Flag still set when lane 1's marker is queued
    link_hold(1, 1);
    wait_cycles(12);
    link_write(ADDR_LINK_TEST, LINK_PRBS7 | LINK_INJECT_FLAG, late_inject);
    injects.push_back(late_inject);
    wait_cycles(6);
    link_write(ADDR_LINK_TEST, 0, stop_at);
    wait_cycles(40);
    link_hold(1, 0);
    wait_cycles(60);

    // INJECT with a change of pattern
    link_write(ADDR_LINK_TEST, LINK_PRBS7, start_at);
    wait_cycles(60);
    link_write(ADDR_LINK_TEST, LINK_CLOCK | LINK_INJECT_FLAG, change_at);
    wait_cycles(80);
    link_write(ADDR_LINK_TEST, 0, held_from);
    wait_cycles(40);
    link_write(ADDR_LINK_TEST, LINK_INJECT_FLAG, held_from);
    wait_cycles(40);
    finish_checks();
    link_read_check(id, LINK_PRBS7, "LINK_TEST after INJECT");

    // First test: flips where the rule puts them
    for (int l = 0; l < LANE_PORTS; l++) begin
      marker = link_walk(l, first[l], starts, flips);
      if (marker < 0 || starts.size() != 1) tb_fail($sformatf("lane %0d: first test not closed", l));
      expected_flips = 0;
      for (int i = starts[0] + 1; i < marker; i++) begin
        bit expected = link_flip_expected(l, i, injects);
        bit seen = (i inside {flips});
        if (expected != seen)
          tb_fail($sformatf(
                  "lane %0d: block %s %s bit 63 flipped, INJECT applied in cycles %p",
                  l,
                  link_str(
                      l, i
                  ),
                  seen ? "has" : "does not have",
                  injects
                  ));
        expected_flips += int'(expected);
        foreach (injects[k])
          if (link_seen[l][i-1].taken == injects[k] && expected && i - 1 > starts[0]) on_take++;
      end
      summary = {summary, $sformatf(" lane %0d %0d flips;", l, flips.size())};
      if (l == 2) begin
        count = 0;
        foreach (flips[k])
          if (link_seen[2][flips[k]].first > stalled_injects[0] &&
              link_seen[2][flips[k]].first <= late_inject)
            count++;
        if (count != 1)
          tb_fail($sformatf("held lane 2 shows %0d flips for the two writes ten cycles apart", count));
        count = 0;
        for (int i = starts[0] + 1; i < marker; i++)
          if (link_seen[2][i].first < stalled_injects[0] && link_seen[2][i].taken > stalled_injects[1])
            count++;
        if (count != 1) tb_fail("lane 2 did not hold one block across both INJECT writes");
      end
      if (l == 1 && (marker - 1) inside {flips})
        tb_fail("lane 1's last pattern block was flipped by a flag set after it was presented");
      if (l == 1 && link_seen[1][marker-1].first > late_inject)
        tb_fail("lane 1 started a pattern block after the late INJECT, so the case was missed");
      first[l] = marker + 1;
    end
    if (on_take == 0) tb_fail("no INJECT landed in the cycle of a serializer take");

    // Second test: the change ignores INJECT
    for (int l = 0; l < LANE_PORTS; l++) begin
      first[l] = link_find(l, first[l], BLOCK_TEST_START);
      marker = link_walk(l, first[l], starts, flips);
      if (marker < 0 || starts.size() != 2 || flips.size() != 0)
        tb_fail($sformatf("lane %0d: %0d test-start blocks and %0d flips around a change with INJECT",
                          l, starts.size(), flips.size()));
      if (link_seen[l][starts[1]].data != link_start_block(LINK_CLOCK, 0))
        tb_fail($sformatf("lane %0d: test-start block %s after the change", l,
                          link_str(l, starts[1])));
      if (marker + 1 != link_seen[l].size() &&
          link_find(l, marker + 1, BLOCK_TEST_START) >= 0)
        tb_fail($sformatf("lane %0d: test-start block after INJECT outside a test", l));
    end
    $display("INJECT: applied in cycles %p,%s %0d flip(s) on a block after a take in A", injects,
             summary, on_take);
  endtask

  // LINK_WORD AND PATTERN CHANGES
  task automatic test_link_change_stalls();
    /*verilator no_inline_task*/
    longint start_at;
    longint changes[$];
    longint at;
    int codes[$];
    int words[$];
    int first[LANE_PORTS];
    int starts[$];
    int flips[$];
    int marker;
    int prior;
    string summary = "";

    link_begin();
    link_four_lanes();
    ser_stall_percent = 30;
    reg_write(ADDR_LINK_WORD, 'h1234);
    foreach (first[l]) first[l] = link_seen[l].size();
    link_write(ADDR_LINK_TEST, LINK_FIXED, start_at);
    changes.push_back(start_at);
    codes.push_back(LINK_FIXED);
    words.push_back('h1234);
    wait_cycles(150);
    link_write(ADDR_LINK_WORD, 'hBEEF, at);
    changes.push_back(at);
    codes.push_back(LINK_FIXED);
    words.push_back('hBEEF);
    wait_cycles(150);

    // Same word again, then a change of pattern
    link_write(ADDR_LINK_WORD, 'hBEEF, at);
    wait_cycles(100);
    link_write(ADDR_LINK_TEST, LINK_PRBS7, at);
    changes.push_back(at);
    codes.push_back(LINK_PRBS7);
    words.push_back('hBEEF);
    wait_cycles(100);

    // LINK_WORD under another pattern waits for the next test-start block
    link_write(ADDR_LINK_WORD, 'h0F0F, at);
    wait_cycles(100);
    link_write(ADDR_LINK_TEST, LINK_COUNTER, at);
    changes.push_back(at);
    codes.push_back(LINK_COUNTER);
    words.push_back('h0F0F);
    wait_cycles(150);
    link_write(ADDR_LINK_TEST, 0, at);
    ser_stall_percent = 0;
    finish_checks();

    for (int l = 0; l < LANE_PORTS; l++) begin
      marker = link_walk(l, link_find(l, first[l], BLOCK_TEST_START), starts, flips);
      if (marker < 0 || flips.size() != 0)
        tb_fail($sformatf("lane %0d: test not closed, or %0d flips", l, flips.size()));
      if (starts.size() != changes.size())
        tb_fail($sformatf("lane %0d sent %0d test-start blocks for %0d settings", l, starts.size(),
                          changes.size()));
      foreach (starts[i]) begin
        if (link_seen[l][starts[i]].data != link_start_block(codes[i], words[i]))
          tb_fail($sformatf("lane %0d: test-start block %0d is %s, expected %016h", l, i,
                            link_str(l, starts[i]), link_start_block(codes[i], words[i])));
        if (i == 0) continue;
        if (starts[i] < 2 || starts[i] - 1 == starts[i-1])
          tb_fail($sformatf("lane %0d: no pattern block before the change in cycle %0d", l,
                            changes[i]));

        // The last block of the old setting is the one presented in C, or
        // in C + 1 when the block of C was taken in C
        prior = starts[i] - 1;
        if (link_seen[l][prior].taken < changes[i] || link_seen[l][prior].first > changes[i] + 1)
          tb_fail($sformatf(
                  "lane %0d: last block before the test-start block of the change in cycle C = %0d is %s",
                  l,
                  changes[i],
                  link_str(
                      l, prior
                  )
                  ));
        summary = {
          summary,
          $sformatf(
              " lane %0d change %0d: last old block presented from C %s %0d, taken C + %0d;",
              l,
              i,
              (link_seen[l][prior].first >= changes[i]) ? "+" : "-",
              (link_seen[l][prior].first >= changes[i]) ? link_seen[l][prior].first - changes[i] :
                                                          changes[i] - link_seen[l][prior].first,
              link_seen[l][prior].taken - changes[i]
          )
        };
      end
    end
    $display("test changes:%s", summary);
  endtask

  // LANES WRITTEN DURING A TEST
  task automatic test_link_lanes_write();
    /*verilator no_inline_task*/
    longint start_at;
    longint stop_at;
    longint written;
    int first[LANE_PORTS];
    int marker;
    int next;
    int count;
    int starts[$];
    int flips[$];

    // One test lane, four lanes written during the test
    link_begin();
    foreach (first[l]) first[l] = link_seen[l].size();
    link_write(ADDR_LINK_TEST, LINK_PRBS15, start_at);
    wait_cycles(50);
    link_write(ADDR_LANES, 2, written);
    sb.gen.occupancy = 1e-4;
    send_triggers(5, 3, 20);
    wait_cycles(200);
    for (int l = 1; l < LANE_PORTS; l++)
      if (link_seen[l].size() != first[l] || !tb_top.lane_pd[l] || link_pd_edge(l, start_at - 8, 0) >= 0)
        tb_fail($sformatf("lane %0d left power-down during a one-lane test", l));
    link_write(ADDR_LINK_TEST, 0, stop_at);
    drain();
    marker = link_plain_test(0, first[0], LINK_PRBS15, 0,
                             link_marker(sb.shadow[ADDR_FORMAT], 0), stop_at);
    next = link_find(0, marker + 1, BLOCK_FORMAT);
    if (next != marker + 1 || link_seen[0][next].data != link_marker(sb.shadow[ADDR_FORMAT], 2))
      tb_fail("the first stream after the test does not bring the four-lane marker first on lane 0");
    if (reasm.active_lanes != 4) tb_fail("four lanes not in effect after the test");

    // Four test lanes, one lane written during the test
    foreach (first[l]) first[l] = link_seen[l].size();
    link_write(ADDR_LINK_TEST, LINK_CLOCK, start_at);
    wait_cycles(50);
    link_write(ADDR_LANES, 0, written);
    send_triggers(3, 3, 20);
    wait_cycles(200);
    link_write(ADDR_LINK_TEST, 0, stop_at);
    drain();
    for (int l = 0; l < LANE_PORTS; l++) begin
      marker = link_plain_test(l, first[l], LINK_CLOCK, 0,
                               link_marker(sb.shadow[ADDR_FORMAT], 2), stop_at);
      count = 0;
      for (int i = first[l]; i < marker; i++) if (link_seen[l][i].first > written) count++;
      if (count < 10)
        tb_fail($sformatf("lane %0d sent %0d pattern blocks after the LANES write", l, count));
    end
    if (reasm.active_lanes != 1) tb_fail("one lane not in effect after the test");
    finish_checks();
    $display("LANES written during a test: the test lanes stayed, the new count came with the next stream");
  endtask

  // CLEAR DURING A TEST
  task automatic test_link_clear();
    /*verilator no_inline_task*/
    longint start_at;
    longint stop_at;
    longint test_end = 0;
    int first[LANE_PORTS];
    int marker;
    int first_event;
    int first_block;
    int id;
    int state = 0;
    int whole = 0;
    int empty = 0;
    bit [63:0] marker_block = link_marker(sb.shadow[ADDR_FORMAT], 2);

    link_begin();
    link_four_lanes();
    foreach (first[l]) first[l] = link_seen[l].size();
    first_event = sb.accepted.size();
    first_block = sb.blocks.size();
    link_write(ADDR_LINK_TEST, LINK_PRBS23, start_at);
    sb.gen.occupancy = 1e-3;
    send_triggers(20, 3, 8);
    link_read_later(ADDR_CHIP_ID_CODE, id);
    wait_cycles(200);
    cmd_clear();
    wait_cmds();
    sb.gen.occupancy = 1e-4;
    send_triggers(5, 3, 20);
    wait_cycles(300);
    link_write(ADDR_LINK_TEST, 0, stop_at);
    finish_checks();

    for (int l = 0; l < LANE_PORTS; l++) begin
      marker = link_plain_test(l, first[l], LINK_PRBS23, 0, marker_block,
                               stop_at);
      if (link_seen[l][marker].taken > test_end) test_end = link_seen[l][marker].taken;
    end
    if (link_clears.size() == 0 || link_clears[$] < start_at || link_clears[$] > stop_at)
      tb_fail("o_mat_clear not seen during the test");
    for (int b = first_block; b < sb.blocks.size(); b++)
      if (sb.block_cycle[b] <= test_end)
        tb_fail($sformatf("data block %0d taken in cycle %0d, before the test ended in %0d", b,
                          sb.block_cycle[b], test_end));
    link_read_check(id, 'h5B01, "CHIP_ID_CODE read before the clear");
    if (sb.read_taken_cycle[id] <= test_end) tb_fail("read-back block inside the test");

    // Whole events, at most one cut, then tags with the marker
    for (int e = first_event; e < first_event + 20; e++) begin
      if (!sb.event_truncated[e]) begin
        if (state != 0) tb_fail($sformatf("event %0d is whole after a truncated one", e));
        whole++;
      end else if (sb.event_regions[e] != 0) begin
        if (state != 0) tb_fail($sformatf("event %0d keeps regions after a cut event", e));
        state = 1;
      end else begin
        state = 2;
        empty++;
      end
    end
    if (empty < 15)
      tb_fail($sformatf("only %0d of 20 events in flight at the clear left empty and truncated",
                        empty));
    for (int e = first_event + 20; e < sb.accepted.size(); e++)
      if (sb.event_truncated[e]) tb_fail($sformatf("event %0d after the clear is truncated", e));
    $display("clear during the test in cycle %0d: %0d whole, %0d empty truncated, all after cycle %0d",
             link_clears[$], whole, empty, test_end);
  endtask

  // RESET DURING A TEST
  // The access follows the reset the way the other reset tests place it:
  // sync in the first cycle, then the commands.
  task automatic link_reset_round(int cycles, int code, ref string summary);
    /*verilator no_inline_task*/
    int first[LANE_PORTS];
    int ids[2];
    int start;
    int marker;
    longint start_at;
    longint stop_at;
    int count;

    link_hold(1, 1);
    wait_cycles(12);
    foreach (first[l]) first[l] = link_seen[l].size();
    count = link_writes.size();
    cmd_reset(cycles);
    cmd_sync();
    cmd_read(ADDR_LINK_TEST);
    cmd_write(ADDR_LINK_WORD, 'h3C3C);
    cmd_read(ADDR_LINK_WORD);
    cmd_write(ADDR_LINK_TEST, code);
    wait_cmds();
    link_hold(1, 0);
    if (link_writes.size() != count + 2) tb_fail("writes after the reset not decoded");
    start_at = link_writes[count+1].last + 2;
    wait_cycles(100);
    link_write(ADDR_LINK_TEST, 0, stop_at);
    wait_quiet(200);
    ids[0] = link_read_ids[link_read_ids.size()-2];
    ids[1] = link_read_ids[link_read_ids.size()-1];
    link_read_check(ids[0], 0, "LINK_TEST read right after reset");
    link_read_check(ids[1], 'h3C3C, "LINK_WORD read right after reset");

    // No marker for the reset, lanes 1 to 3 down, read-backs before the new test
    for (int l = 1; l < LANE_PORTS; l++)
      for (int i = first[l]; i < link_seen[l].size(); i++)
        if (link_seen[l][i].first > link_reset_seen)
          tb_fail($sformatf("lane %0d presents %s after the reset", l, link_str(l, i)));
    start = first[0];
    while (start < link_seen[0].size() && link_seen[0][start].first <= link_reset_seen) start++;
    while (start < link_seen[0].size() && link_is(link_seen[0][start], BLOCK_READBACK)) start++;
    if (start >= link_seen[0].size() || !link_is(link_seen[0][start], BLOCK_TEST_START))
      tb_fail($sformatf("lane 0 after the reset presents %s, expected read-backs and the test-start block",
                        (start < link_seen[0].size()) ? link_str(0, start) : "nothing"));
    marker = link_plain_test(0, start, code, 'h3C3C, link_marker('h02, 0), stop_at);
    summary = {
      summary,
      $sformatf(
          " %0d-cycle reset: LINK_TEST read 0, test-start block in S + %0d;",
          cycles,
          link_seen[0][start].first - start_at
      )
    };
  endtask

  task automatic test_link_reset();
    /*verilator no_inline_task*/
    longint start_at;
    string summary = "";
    link_begin();
    link_four_lanes();
    link_write(ADDR_LINK_TEST, LINK_PRBS31, start_at);
    wait_cycles(100);
    link_reset_round(1, LINK_FIXED, summary);
    sb.gen.occupancy = 1e-4;
    send_triggers(4, 3, 20);
    drain();
    link_four_lanes();
    link_write(ADDR_LINK_TEST, LINK_COUNTER, start_at);
    wait_cycles(100);
    link_reset_round(6, LINK_PRBS7, summary);
    for (int l = 1; l < LANE_PORTS; l++)
      if (!tb_top.lane_pd[l]) tb_fail($sformatf("lane %0d powered up after the reset", l));
    send_triggers(6, 3, 20);
    finish_checks();
    $display("reset during a test:%s", summary);
  endtask

  // READ-BACK QUEUE FULL DURING A TEST
  task automatic test_link_readback_full();
    /*verilator no_inline_task*/
    longint start_at;
    longint stop_at;
    int addrs[] = '{
        ADDR_FORMAT,
        ADDR_LANES,
        ADDR_EVENTS_PER_STREAM,
        ADDR_CHIP_ID_CODE,
        ADDR_COL_TIMEOUT,
        ADDR_SERVICE_PERIOD
    };
    int ids[6];
    int dropped;
    link_begin();
    link_four_lanes();
    link_write(ADDR_LINK_TEST, LINK_PRBS7, start_at);
    wait_cycles(40);
    foreach (addrs[i]) begin
      ids[i] = sb.next_read_id + i;
      cmd_read(addrs[i]);
    end
    wait_cmds();
    if (sb.next_read_id != ids[5] + 1) tb_fail("not every read was decoded");
    wait_cycles(40);
    link_write(ADDR_LINK_TEST, 0, stop_at);
    wait_quiet(200);
    for (int i = 0; i < addrs.size(); i++)
      if (sb.read_value.exists(ids[i]) != (i < LINK_READBACK_QUEUE))
        tb_fail($sformatf("read %0d of six during the test %s", i,
                          (i < LINK_READBACK_QUEUE) ? "got no read-back block" : "found room"));
    reg_read(ADDR_READBACK_DROPPED, dropped);
    if (dropped != addrs.size() - LINK_READBACK_QUEUE)
      tb_fail($sformatf("READBACK_DROPPED reads %0d, two reads found the queue full", dropped));
    sb.allowed_read_drops = sb.dropped_reads;
    if (sb.dropped_reads != 2) tb_fail($sformatf("%0d reads got no block", sb.dropped_reads));
    finish_checks();
    $display("six reads during the test: four answered after it, READBACK_DROPPED %0d", dropped);
  endtask

  // STOP BEFORE THE TEST-START BLOCK IS TAKEN
  task automatic test_link_stop_before_start();
    /*verilator no_inline_task*/
    longint start_at;
    longint stop_at;
    int first[LANE_PORTS];
    int marker;
    int data;
    bit [63:0] marker_block = link_marker(sb.shadow[ADDR_FORMAT], 2);

    // Test-start blocks presented and held
    link_begin();
    link_four_lanes();
    ser_hold = 1;
    wait_cycles(8);
    foreach (first[l]) first[l] = link_seen[l].size();
    link_write(ADDR_LINK_TEST, LINK_PRBS15, start_at);
    wait_cycles(20);
    link_write(ADDR_LINK_TEST, 0, stop_at);
    wait_cycles(20);
    ser_hold = 0;
    wait_cycles(60);
    for (int l = 0; l < LANE_PORTS; l++) begin
      if (link_seen[l].size() != first[l] + 2 ||
          link_seen[l][first[l]].data != link_start_block(LINK_PRBS15, 0) ||
          link_seen[l][first[l]].first != start_at + 2 ||
          link_seen[l][first[l]+1].data != marker_block)
        tb_fail($sformatf("lane %0d: expected the held test-start block then the marker, got %0d blocks from %s",
                          l, link_seen[l].size() - first[l], link_str(l, first[l])));
    end

    // Framers full of data, so no test-start block is queued
    ser_hold = 1;
    sb.gen.occupancy = 1e-3;
    send_triggers(4, 3, 10);
    wait_cycles(400);
    foreach (first[l]) begin
      first[l] = link_seen[l].size();
      if (first[l] > 0 && link_seen[l][first[l]-1].taken == -1) first[l]--;
    end
    link_write(ADDR_LINK_TEST, LINK_PRBS15, start_at);
    wait_cycles(30);
    link_write(ADDR_LINK_TEST, 0, stop_at);
    wait_cycles(30);
    ser_hold = 0;
    drain();
    finish_checks();
    for (int l = 0; l < LANE_PORTS; l++) begin
      marker = link_find(l, first[l], BLOCK_FORMAT);
      if (marker < 0 || link_seen[l][marker].data != marker_block)
        tb_fail($sformatf("lane %0d sent no marker after the test", l));
      data = 0;
      for (int i = first[l]; i < marker; i++) begin
        if (link_seen[l][i].ctrl)
          tb_fail($sformatf("lane %0d sent %s between its held blocks and its marker", l,
                            link_str(l, i)));
        data++;
      end
      if (data != LINK_FRAMER_BLOCKS)
        tb_fail($sformatf("lane %0d held %0d data blocks, the test needs full framers", l, data));
    end
    $display("stop before the test-start block is taken: held test-start blocks then markers, and with full framers the markers alone");
  endtask

  // START WHILE FORMAT-CHANGE MARKERS WAIT
  // Eight one-block streams fill the framers of four lanes, LANES = 1 is
  // written and one more stream brings the change, all behind held
  // serializers. LINK_TEST is written while the markers cannot be queued.
  task automatic test_link_start_meets_markers();
    /*verilator no_inline_task*/
    longint start_at;
    longint stop_at;
    int first[LANE_PORTS];
    int start;
    int marker;
    int change_event;
    bit [63:0] change_marker;

    link_begin();
    link_four_lanes();
    reg_write(ADDR_EVENTS_PER_STREAM, 1);
    ser_hold = 1;
    wait_cycles(8);
    foreach (first[l]) first[l] = link_seen[l].size();
    sb.gen.push_empty(8);
    for (int i = 0; i < 8; i++) send_trigger('h30 + i);
    wait_cmds();
    wait_cycles(200);
    reg_write(ADDR_LANES, 0);
    change_event = sb.accepted.size();
    sb.gen.push_empty(1);
    send_trigger('h38);
    wait_cmds();
    wait_cycles(200);
    link_write(ADDR_LINK_TEST, LINK_PRBS7, start_at);
    wait_cycles(50);
    ser_hold = 0;
    wait_cycles(200);
    link_write(ADDR_LINK_TEST, 0, stop_at);
    drain();
    reg_write(ADDR_EVENTS_PER_STREAM, 16);
    finish_checks();

    // Old blocks, then the marker of the change on every lane
    change_marker = link_marker(sb.shadow[ADDR_FORMAT], 0);
    for (int l = 0; l < LANE_PORTS; l++) begin
      marker = link_find(l, first[l], BLOCK_FORMAT);
      if (marker != first[l] + 2 || link_seen[l][marker].data != change_marker)
        tb_fail($sformatf("lane %0d: expected two data blocks and the one-lane marker, got %s", l,
                          (marker < 0) ? "no marker" : link_str(l, marker)));
      start = link_find(l, first[l], BLOCK_TEST_START);
      if (l > 0 && start >= 0) tb_fail($sformatf("lane %0d is no test lane and sent a test-start block", l));
      if (l == 0) begin
        if (start != marker + 1) tb_fail("lane 0's test-start block does not follow its marker");
        marker = link_plain_test(0, start, LINK_PRBS7, 0, change_marker,
                                 stop_at);
        if (sb.block_cycle[link_event_block(change_event)] <= link_seen[0][marker].taken)
          tb_fail("the stream of the new format left before the test ended");
      end else if (link_pd_edge(l, link_seen[l][marker].taken, 1'b1) < 0) begin
        tb_fail($sformatf("lane %0d did not power down after its marker", l));
      end
    end
    $display("start meets the markers of a lane change: markers, then the test on lane 0 from cycle %0d (S after cycle %0d)",
             link_seen[0][link_find(0, first[0], BLOCK_TEST_START)].first, start_at);
  endtask

  task automatic run_link_test(string name, output bit found);
    /*verilator no_inline_task*/
    found = 1;
    case (name)
      "link_start_stop_idle": test_link_start_stop_idle();
      "link_power_prbs31": test_link_power_prbs31();
      "link_in_stream": test_link_in_stream();
      "link_held_block": test_link_held_block();
      "link_restart_held": test_link_restart_held();
      "link_outside_format": test_link_outside_format();
      "link_inject_held": test_link_inject_held();
      "link_change_stalls": test_link_change_stalls();
      "link_lanes_write": test_link_lanes_write();
      "link_clear": test_link_clear();
      "link_reset": test_link_reset();
      "link_readback_full": test_link_readback_full();
      "link_stop_before_start": test_link_stop_before_start();
      "link_start_meets_markers": test_link_start_meets_markers();
      default: found = 0;
    endcase
  endtask
