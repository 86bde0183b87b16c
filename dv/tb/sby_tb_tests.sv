// Top-level tests, selected by +TEST=<name>.

// Tasks and functions are kept out of line with no_inline_task, so that the
// model compiles in many files at once, and Verilator's IMPURE warning on their
// use of package state is waived. Verilator does not see the writes of an
// out-of-line task when it orders logic, so a task that forces a signal, and
// every task that calls it, stays inlined, as does a function called from an
// always block.
// verilator lint_off IMPURE
module sby_tb_tests (
    input logic i_clk
);
  import sby_tb_pkg::*;

  int seed;
  sby_tb_rng test_rng;

  // HELPERS
  task automatic wait_cycles(int count);
    /*verilator no_inline_task*/
    repeat (count) @(negedge i_clk);
  endtask

  task automatic wait_cmds();
    /*verilator no_inline_task*/
    while (cmd_symbols.size() > 0) @(negedge i_clk);
    wait_cycles(2);
  endtask

  task automatic reg_write(int addr, int data);
    /*verilator no_inline_task*/
    cmd_write(addr, data);
    wait_cmds();
  endtask

  task automatic reg_read(int addr, output int data);
    /*verilator no_inline_task*/
    int id;
    longint start;
    id = sb.next_read_id;
    cmd_read(addr);
    wait_cmds();
    if (sb.next_read_id != id + 1)
      tb_fail($sformatf("read of 0x%02h was not decoded (decoder locked %0d)", addr, cmd_locked));
    start = cycle;
    while (!sb.read_value.exists(
        id
    )) begin
      @(negedge i_clk);
      if (cycle - start > 50_000)
        tb_fail($sformatf("no read-back block for the read of 0x%02h", addr));
    end
    data = sb.read_value[id];
  endtask

  task automatic reg_expect(int addr, int expected, string what = "");
    /*verilator no_inline_task*/
    int data;
    reg_read(addr, data);
    if (data != expected)
      tb_fail($sformatf(
              "register 0x%02h %s reads 0x%04h, expected 0x%04h", addr, what, data, expected));
  endtask

  task automatic wait_quiet(int quiet_cycles);
    /*verilator no_inline_task*/
    longint start = cycle;
    while (cycle - last_activity < quiet_cycles || cmd_symbols.size() > 0) begin
      @(negedge i_clk);
      if (cycle - start > 2_000_000) tb_fail("drain: the block never went quiet");
    end
  endtask

  // Everything accepted has left once the chip is quiet and nothing is in flight
  task automatic drain();
    /*verilator no_inline_task*/
    int in_flight;
    wait_quiet(400);
    reg_read(ADDR_IN_FLIGHT, in_flight);
    if (in_flight != 0)
      tb_fail($sformatf("hang: IN_FLIGHT reads %0d after the block went quiet", in_flight));
    wait_quiet(100);
  endtask

  task automatic send_trigger(int tag);
    /*verilator no_inline_task*/
    cmd_trigger(tag & 'hFF);
  endtask

  task automatic send_triggers(int count, int min_gap, int max_gap);
    /*verilator no_inline_task*/
    for (int i = 0; i < count; i++) begin
      send_trigger(test_rng.below(256));
      cmd_idle(min_gap + test_rng.below(max_gap - min_gap + 1));
      wait_cmds();
    end
  endtask

  // The next trigger's column stalls as the matrix model's stall knobs say
  task automatic send_stalled_trigger(sby_tb_stall_e kind, int ccol, int cycles,
                                      sby_tb_hit_set hits, int tag, output int index);
    /*verilator no_inline_task*/
    index = sb.accepted.size();
    stall_kind = kind;
    stall_use = index;
    stall_ccol = ccol;
    stall_cycles = cycles;
    sb.gen.push_directed(hits);
    send_trigger(tag);
  endtask

  function automatic sby_tb_hit_set region_set(int ccol, int first_qrow, int count, int step = 1);
    /*verilator no_inline_task*/
    sby_tb_hit_set hits = new();
    for (int q = 0; q < count; q++)
    hits.add_region(ccol, first_qrow + q * step, 1 + test_rng.below('hFFFF), {
                    test_rng.next(), test_rng.next()});
    return hits;
  endfunction

  function automatic void merge(sby_tb_hit_set into, sby_tb_hit_set from);
    /*verilator no_inline_task*/
    foreach (from.tot_of_pixel[p]) into.tot_of_pixel[p] = from.tot_of_pixel[p];
  endfunction

  task automatic counters_clean();
    /*verilator no_inline_task*/
    reg_expect(ADDR_COL_TIMEOUTS, 0, "COL_TIMEOUTS");
    reg_expect(ADDR_COL_ERRORS, 0, "COL_ERRORS");
    reg_expect(ADDR_EOC_OVERFLOW, 0, "EOC_OVERFLOW");
  endtask

  // Final drain and the checks that every test shares
  task automatic finish_checks(bit clean = 1);
    /*verilator no_inline_task*/
    drain();
    if (clean) counters_clean();
    drain();
    reasm.check_empty();
    sb.check_epoch(1'b1);
    for (int l = 0; l < LANE_PORTS; l++)
      if (lane_pd_now[l] != (l >= reasm.active_lanes))
        tb_fail($sformatf(
                "lane %0d power-down is %0d with %0d lanes active",
                l,
                lane_pd_now[l],
                reasm.active_lanes
                ));
    $display("checked %0d events (%0d truncated), %0d streams, %0d data blocks, %0d hits",
             sb.events_checked, sb.truncated_events, sb.streams_checked, sb.blocks_checked,
             sb.hits_checked);
  endtask

  // EMPTY EVENT AND ITS LATENCY
  task automatic measure_empty_latency(string label);
    /*verilator no_inline_task*/
    int first_block;
    longint latency;
    wait_cycles(100);
    first_block = sb.blocks.size();
    sb.gen.push_empty(1);
    send_trigger('hA5);
    wait_cmds();
    while (sb.blocks.size() == first_block) begin
      @(negedge i_clk);
      if (cycle - sb.accepted[$].cmd_cycle > 1000) tb_fail("empty event never left");
    end
    latency = sb.block_cycle[first_block] - sb.accepted[$].cmd_cycle;
    $display("empty-event latency at %s: %0d cycles", label, latency);
    if (latency > 64) tb_fail($sformatf("empty-event latency %0d cycles at %s", latency, label));
    drain();
  endtask

  task automatic test_empty_event();
    /*verilator no_inline_task*/
    measure_empty_latency("one lane");
    reg_write(ADDR_LANES, 2);
    sb.gen.push_empty(1);
    send_trigger('h01);
    drain();
    measure_empty_latency("four lanes");
    finish_checks();
    foreach (sb.stream_events[s])
      if (sb.event_regions[sb.stream_first[s]] != 0) tb_fail("empty event decoded with regions");
  endtask

  // PAYLOAD ENDING ON A BLOCK BOUNDARY
  function automatic int model_bits(sby_tb_format_t fmt, int tag, sby_tb_hit_set hits);
    /*verilator no_inline_task*/
    sby_tb_region_t regions[$];
    hits.to_regions(regions);
    sby_enc_stream_begin(int'(fmt.tree), int'(fmt.tot_en), int'(fmt.chipid_en), int'(fmt.chip_id),
                         0);
    sby_enc_event_begin(tag);
    foreach (regions[i])
    sby_enc_region(regions[i].ccol, regions[i].qrow, regions[i].hitmap, regions[i].tot);
    void'(sby_enc_event_end(0));
    void'(sby_enc_stream_end());
    return sby_enc_stream_bits();
  endfunction

  task automatic send_boundary_event(sby_tb_format_t fmt, int min_blocks, ref int streams[$]);
    /*verilator no_inline_task*/
    int payload = fmt.chipid_en ? 61 : 63;
    int bits;
    int tag;
    sby_tb_hit_set hits;
    for (int attempt = 0; attempt < 100_000; attempt++) begin
      hits = new();
      tag  = test_rng.below(256);
      for (int r = 0; r < 1 + test_rng.below(4 * min_blocks); r++)
      merge(hits, region_set(1 + test_rng.below(48), test_rng.below(192), 1));
      bits = model_bits(fmt, tag, hits);
      if (bits % payload == 0 && bits >= min_blocks * payload) break;
    end
    if (bits % payload != 0) tb_fail("no hit set found for a payload boundary");
    $display("boundary event: %0d payload bits, %0d blocks (%s)", bits, bits / payload, fmt_str(fmt
             ));
    streams.push_back(sb.accepted.size());
    sb.gen.push_directed(hits);
    send_trigger(tag);
    drain();
  endtask

  task automatic test_boundary_63();
    /*verilator no_inline_task*/
    int boundary_events[$];
    sby_tb_format_t fmt;
    fmt = RESET_FORMAT;
    send_boundary_event(fmt, 2, boundary_events);
    sb.gen.push_directed(region_set(7, 3, 2));
    send_trigger('h11);
    drain();
    send_boundary_event(fmt, 3, boundary_events);
    fmt.tree = 1;
    reg_write(ADDR_FORMAT, 32'(fmt[4:0]));
    send_boundary_event(fmt, 2, boundary_events);
    fmt.chipid_en = 1;
    fmt.chip_id   = 2;
    reg_write(ADDR_FORMAT, 32'(fmt[4:0]));
    send_boundary_event(fmt, 2, boundary_events);
    finish_checks();
    foreach (boundary_events[i]) begin
      int s = -1;
      foreach (sb.stream_first[k]) if (sb.stream_first[k] == boundary_events[i]) s = k;
      if (s < 0 || sb.stream_events[s] != 1) tb_fail("boundary event not alone in its stream");
      if (sb.stream_bits[s] % (i == 3 ? 61 : 63) != 0 ||
          sb.stream_blocks[s] != sb.stream_bits[s] / (i == 3 ? 61 : 63))
        tb_fail(
            $sformatf(
            "boundary stream %0d: %0d bits in %0d blocks", s, sb.stream_bits[s], sb.stream_blocks[s]
            ));
    end
  endtask

  // FULL QUARTER ROW
  task automatic test_full_region();
    /*verilator no_inline_task*/
    sby_tb_hit_set hits;
    for (int mode = 0; mode < 2; mode++) begin
      reg_write(ADDR_FORMAT, mode == 0 ? 'h02 : 'h03);
      hits = new();
      hits.add_region(17, 100, 'hFFFF, {test_rng.next(), test_rng.next()});
      sb.gen.push_directed(hits);
      send_trigger('h30 + mode);
      drain();
      hits = new();
      hits.add_region(1, 0, 'hFFFF, {test_rng.next(), test_rng.next()});
      hits.add_region(1, 1, 'hFFFF, {test_rng.next(), test_rng.next()});
      hits.add_region(48, 191, 'hFFFF, {test_rng.next(), test_rng.next()});
      hits.add_region(24, 50, 'hFFFF, 64'hFFFF_FFFF_FFFF_FFFF);
      hits.add_region(25, 50, 'hFFFF, 64'h0);
      sb.gen.push_directed(hits);
      send_trigger('h40 + mode);
      drain();
    end
    reg_write(ADDR_FORMAT, 'h01);
    sb.gen.push_directed(hits);
    send_trigger('h50);
    drain();
    finish_checks();
  endtask

  // CHIP ID WITH A MULTI-BLOCK EVENT
  task automatic test_chipid_multiblock();
    /*verilator no_inline_task*/
    int formats[3] = '{'h16, 'h1F, 'h0E};
    int multi = 0;
    foreach (formats[f]) begin
      reg_write(ADDR_FORMAT, formats[f]);
      for (int i = 0; i < 3; i++) begin
        sb.gen.push_directed(sb.gen.random_hits(2e-4 * (i + 1)));
        send_trigger(test_rng.below(256));
        drain();
      end
    end
    finish_checks();
    foreach (sb.stream_blocks[s]) if (sb.stream_blocks[s] >= 3) multi++;
    if (multi < 6) tb_fail($sformatf("only %0d multi-block streams", multi));
  endtask

  // 64 TRIGGERS IN FLIGHT
  task automatic test_burst_64();
    /*verilator no_inline_task*/
    int first;
    ser_hold = 1;
    sb.gen.push_directed(sb.gen.random_hits(1e-2));
    for (int i = 1; i < 65; i++) sb.gen.push_directed(sb.gen.random_hits(1e-4));
    first = sb.trigger_outcome.size();
    for (int i = 0; i < 65; i++) send_trigger(i);
    wait_cmds();
    if (sb.trigger_outcome.size() != first + 65) tb_fail("not every trigger was decoded");
    for (int i = 0; i < 64; i++)
      if (sb.trigger_outcome[first+i] != 1)
        tb_fail($sformatf("trigger %0d of the burst was refused", i));
    if (sb.trigger_outcome[first+64] != 0) tb_fail("65th trigger accepted with 64 in flight");
    sb.gen.directed.delete();
    wait_cycles(200);
    ser_hold = 0;
    reg_expect(ADDR_TRIG_REFUSED, 1, "TRIG_REFUSED");
    drain();
    reg_expect(ADDR_TRIG_ACCEPTED, 64, "TRIG_ACCEPTED");
    finish_checks();
  endtask

  // REGISTERS
  task automatic write_expect(int addr, int data, int expected);
    /*verilator no_inline_task*/
    reg_write(addr, data);
    reg_expect(addr, expected, $sformatf("after writing 0x%04h", data));
  endtask

  task automatic test_regs();
    /*verilator no_inline_task*/
    int reset_values[int];
    int unmapped[] = '{'h0A, 'h0F, 'h1B, 'h1E, 'h25, 'h2B, 'h2F, 'h33, 'h7F, 'h80, 'hFF};
    int data;
    int burst[] = '{'h00, 'h01, 'h02, 'h03, 'h04, 'h05, 'h06, 'h07, 'h1F, 'h1A};

    // Reset values, HIST_STATUS first while the walk after reset runs
    reg_expect(int'(sby_pkg::REG_HIST_STATUS), 1, "HIST_STATUS during the walk after reset");
    reset_values = '{
        'h00: 'h0002,
        'h01: 0,
        'h02: 16,
        'h03: 0,
        'h04: 32,
        'h05: 192,
        'h06: 8,
        'h07: 1,
        'h08: 0,
        'h09: 0,
        'h0B: 0,
        'h0C: 0,
        'h0D: 0,
        'h0E: 0,
        'h10: 0,
        'h11: 0,
        'h12: 0,
        'h13: 0,
        'h14: 0,
        'h15: 0,
        'h16: 0,
        'h17: 0,
        'h18: 0,
        'h19: 0,
        'h1A: 1,
        'h1D: 0,
        'h1F: 'h5B01,
        'h20: 'hFF00,
        'h21: 128,
        'h22: 16,
        'h24: 0,
        'h28: 0,
        'h29: 0,
        'h2A: 0,
        'h2C: 0,
        'h2D: 0,
        'h2E: 0,
        'h30: 0,
        'h31: 0,
        'h32: 0
    };
    foreach (reset_values[a]) reg_expect(a, reset_values[a], "after reset");
    foreach (unmapped[i]) reg_expect(unmapped[i], 0, "unmapped");
    reg_expect(int'(sby_pkg::REG_HIST_ADDR), 1, "HIST_ADDR after one HIST_DATA read");

    // Configuration fields and clamping
    write_expect(ADDR_FORMAT, 'h1F, 'h1F);
    write_expect(ADDR_FORMAT, 'h0A, 'h0A);
    write_expect(ADDR_FORMAT, 'h02, 'h02);
    write_expect(ADDR_LANES, 1, 1);
    write_expect(ADDR_LANES, 3, 2);
    write_expect(ADDR_LANES, 2, 2);
    write_expect(ADDR_LANES, 0, 0);
    write_expect(ADDR_EVENTS_PER_STREAM, 0, 1);
    write_expect(ADDR_EVENTS_PER_STREAM, 7, 7);
    write_expect(ADDR_EVENTS_PER_STREAM, 17, 16);
    write_expect(ADDR_EVENTS_PER_STREAM, 31, 16);
    write_expect(ADDR_EVENTS_PER_STREAM, 16, 16);
    write_expect(ADDR_HIT_LIMIT, 'hFFFF, 'hFFFF);
    write_expect(ADDR_HIT_LIMIT, 'h1234, 'h1234);
    write_expect(ADDR_HIT_LIMIT, 0, 0);
    write_expect(ADDR_COL_TIMEOUT, 0, 4);
    write_expect(ADDR_COL_TIMEOUT, 3, 4);
    write_expect(ADDR_COL_TIMEOUT, 255, 255);
    write_expect(ADDR_COL_TIMEOUT, 32, 32);
    write_expect(ADDR_EOC_WATERMARK, 0, 0);
    write_expect(ADDR_EOC_WATERMARK, 513, 512);
    write_expect(ADDR_EOC_WATERMARK, 1023, 512);
    write_expect(ADDR_EOC_WATERMARK, 192, 192);
    write_expect(ADDR_SERVICE_PERIOD, 0, 1);
    write_expect(ADDR_SERVICE_PERIOD, 255, 255);
    write_expect(ADDR_SERVICE_PERIOD, 8, 8);
    write_expect(ADDR_POWER, 0, 0);
    write_expect(ADDR_POWER, 1, 1);
    write_expect('h09, 'hBEEF, 'hBEEF);
    write_expect('h09, 0, 0);
    write_expect(int'(sby_pkg::REG_HIST_FIRST), 8961, 8960);
    write_expect(int'(sby_pkg::REG_HIST_FIRST), 'hFFFF, 8960);
    write_expect(int'(sby_pkg::REG_HIST_FIRST), 8960, 8960);
    write_expect(int'(sby_pkg::REG_HIST_FIRST), 0, 0);
    write_expect(int'(sby_pkg::REG_HIST_ADDR), 4096, 4095);
    write_expect(int'(sby_pkg::REG_HIST_ADDR), 'hFFFF, 4095);
    write_expect(int'(sby_pkg::REG_HIST_ADDR), 0, 0);
    write_expect(int'(sby_pkg::REG_HIST_CTRL), 'h0003, 1);
    write_expect(int'(sby_pkg::REG_HIST_CTRL), 'h0002, 0);
    write_expect(int'(sby_pkg::REG_HIST_CTRL), 'hFFFC, 0);

    // Read-only and unmapped writes are ignored
    write_expect(ADDR_CHIP_ID_CODE, 'h1234, 'h5B01);
    write_expect(ADDR_IN_FLIGHT, 'h0005, 0);
    write_expect(ADDR_CHIP_STATUS, 'h0000, 1);
    write_expect('h0A, 'hFFFF, 0);
    write_expect(int'(sby_pkg::REG_HIST_DATA), 'h0FFF, 0);
    reg_expect(int'(sby_pkg::REG_HIST_ADDR), 1, "HIST_ADDR after a write and a read of HIST_DATA");
    wait_cycles(300);
    write_expect(int'(sby_pkg::REG_HIST_STATUS), 'hFFFF, 0);
    write_expect(int'(sby_pkg::REG_HIST_REGIONS), 'h0055, 0);

    // Trigger counter
    sb.gen.occupancy = 1e-4;
    send_triggers(5, 3, 20);
    drain();
    reg_expect(ADDR_TRIG_ACCEPTED, 5, "TRIG_ACCEPTED");
    write_expect(ADDR_TRIG_ACCEPTED, 'h0033, 0);

    // Hit limit
    reg_write(ADDR_HIT_LIMIT, 3);
    sb.gen.push_directed(region_set(5, 10, 6));
    send_trigger('hC3);
    drain();
    reg_expect(ADDR_HIT_LIMIT_TRUNC, 1, "HIT_LIMIT_TRUNC");
    reg_write(ADDR_HIT_LIMIT, 0);

    // Read-back queue overflow
    ser_hold = 1;
    wait_cycles(8);
    foreach (burst[i]) cmd_read(burst[i]);
    wait_cmds();
    wait_cycles(50);
    ser_hold = 0;
    wait_quiet(200);
    reg_read(ADDR_READBACK_DROPPED, data);
    $display("read-back burst: %0d of %0d reads dropped", sb.dropped_reads, burst.size());
    if (sb.dropped_reads == 0) tb_fail("ten reads against held lanes were all answered");
    if (data != sb.dropped_reads)
      tb_fail($sformatf("READBACK_DROPPED reads %0d, %0d reads got no block", data, sb.dropped_reads
              ));
    sb.allowed_read_drops = sb.dropped_reads;
    write_expect(ADDR_READBACK_DROPPED, 1, 0);

    // Command error counter saturates
    for (int i = 0; i < 65540; i++) begin
      cmd_raw(8'h00);
      cmd_sync();
    end
    wait_cmds();
    reg_expect(ADDR_CMD_ERRORS, 'hFFFF, "CMD_ERRORS saturated");
    write_expect(ADDR_CMD_ERRORS, 'h1234, 0);

    // Status stays clean
    reg_expect(ADDR_SEU_CORRECTED, 0, "SEU_CORRECTED");
    reg_expect(ADDR_IN_FLIGHT, 0, "IN_FLIGHT");
    sb.gen.occupancy = 1e-4;
    send_triggers(3, 3, 10);
    finish_checks();
  endtask

  // COMMAND ERRORS
  task automatic test_cmd_errors();
    /*verilator no_inline_task*/
    int outcomes;
    // Before sync every symbol is ignored
    cmd_reset(4);
    cmd_trigger('h12);
    cmd_read(ADDR_CHIP_ID_CODE);
    cmd_raw(8'h00);
    cmd_raw(8'h45);
    cmd_idle(4);
    wait_cmds();
    wait_cycles(20);
    if (cmd_errors != 0) tb_fail("driver model counted errors while unlocked");
    cmd_sync();
    reg_expect(ADDR_CMD_ERRORS, 0, "CMD_ERRORS before any error");
    reg_expect(ADDR_CHIP_STATUS, 1, "CHIP_STATUS locked");
    reg_expect(ADDR_TRIG_ACCEPTED, 0, "TRIG_ACCEPTED");

    // Invalid symbol, then a trigger that must be ignored
    cmd_raw(8'h00);
    cmd_trigger('h21);
    cmd_sync();
    reg_expect(ADDR_CMD_ERRORS, 1, "CMD_ERRORS after an invalid symbol");

    // Header where a data symbol is expected
    cmd_trigger('h22);
    void'(cmd_symbols.pop_back());
    cmd_raw(SYMBOL_READ);
    cmd_nibbles('h16, 2);
    cmd_sync();
    reg_expect(ADDR_CMD_ERRORS, 2, "CMD_ERRORS after a cut trigger");

    // Idle inside a command
    cmd_raw(SYMBOL_WRITE);
    cmd_nibbles(ADDR_HIT_LIMIT, 2);
    cmd_raw(SYMBOL_IDLE);
    cmd_nibbles('h0005, 4);
    cmd_sync();
    reg_expect(ADDR_CMD_ERRORS, 3, "CMD_ERRORS after idle inside a write");
    reg_expect(ADDR_HIT_LIMIT, 0, "HIT_LIMIT after the cut write");

    // Data symbol where a header is expected
    cmd_raw(8'h45);
    cmd_sync();
    reg_expect(ADDR_CMD_ERRORS, 4, "CMD_ERRORS after a stray data symbol");

    // A command cut by sync locks again at once
    outcomes = sb.trigger_outcome.size();
    cmd_raw(SYMBOL_WRITE);
    cmd_nibbles(ADDR_HIT_LIMIT, 2);
    cmd_nibbles('h7, 2);
    cmd_sync();
    cmd_trigger('h23);
    wait_cmds();
    if (sb.trigger_outcome.size() != outcomes + 1 || sb.trigger_outcome[outcomes] != 1)
      tb_fail("trigger after a command cut by sync was not accepted");
    reg_expect(ADDR_CMD_ERRORS, 5, "CMD_ERRORS after a write cut by sync");
    reg_expect(ADDR_HIT_LIMIT, 0, "HIT_LIMIT after the write cut by sync");

    // Invalid symbol inside a write
    cmd_raw(SYMBOL_WRITE);
    cmd_nibbles(ADDR_SERVICE_PERIOD, 2);
    cmd_nibbles('h0, 3);
    cmd_raw(8'hFF);
    cmd_read(ADDR_SERVICE_PERIOD);
    cmd_sync();
    reg_expect(ADDR_SERVICE_PERIOD, 8, "SERVICE_PERIOD after a write with an invalid symbol");
    reg_expect(ADDR_CMD_ERRORS, cmd_errors, "CMD_ERRORS against the decoder model");
    if (cmd_errors != 6) tb_fail($sformatf("decoder model counts %0d errors", cmd_errors));

    // Clearing the counter
    reg_write(ADDR_CMD_ERRORS, 0);
    reg_expect(ADDR_CMD_ERRORS, 0, "CMD_ERRORS after clearing");
    send_trigger('h24);
    finish_checks();
    if (sb.stream_events.size() == 0) tb_fail("no stream");
  endtask

  // RESET IN MID-TRAFFIC
  task automatic test_reset_mid_traffic();
    /*verilator no_inline_task*/
    int outcomes;
    // Four lanes, tree mode, traffic in flight
    reg_write(ADDR_LANES, 2);
    reg_write(ADDR_FORMAT, 'h03);
    sb.gen.occupancy = 1e-3;
    send_triggers(12, 3, 30);
    wait_cycles(40);

    // Reset with a trigger straddling its end
    cmd_reset(3);
    cmd_reset(1, SYMBOL_TRIGGER);
    cmd_nibbles('h77, 2);
    cmd_idle(10);
    wait_cmds();
    if (sb.trigger_outcome.size() != 0) tb_fail("straddling trigger was decoded");
    cmd_sync();
    send_trigger('h78);
    wait_cmds();
    if (sb.accepted.size() != 1 || sb.accepted[0].itagl != 0)
      tb_fail("first trigger after reset did not get ITAGL 0");
    send_triggers(10, 3, 30);
    wait_cycles(30);

    // Reset with sync in the first cycle after it, then a read and a trigger
    cmd_reset(5);
    cmd_sync();
    cmd_read(ADDR_IN_FLIGHT);
    send_trigger('h79);
    wait_cmds();
    reg_expect(ADDR_FORMAT, 'h0002, "FORMAT after reset");
    reg_expect(ADDR_LANES, 0, "LANES after reset");
    outcomes = sb.trigger_outcome.size();
    if (outcomes != 1 || sb.trigger_outcome[0] != 1) tb_fail("trigger right after reset refused");
    if (sb.read_value[sb.next_read_id-3] != 0)
      tb_fail($sformatf("IN_FLIGHT right after reset reads %0d", sb.read_value[sb.next_read_id-3]));

    // ITAG reuse, past one full lap of ITAGLs
    reg_write(ADDR_LANES, 2);
    send_triggers(140, 20, 90);
    finish_checks();
    if (sb.events_checked < 129) tb_fail("too few triggers accepted to reuse every ITAGL");
  endtask

  // LAST COLUMN OF EVERY GROUP
  task automatic test_last_column_hit();
    /*verilator no_inline_task*/
    sby_tb_hit_set hits;
    for (int g = 0; g < COLUMN_GROUPS; g++) begin
      hits = new();
      hits.add_hit(6 * g + 6, test_rng.below(192), test_rng.below(16), test_rng.below(16));
      sb.gen.push_directed(hits);
      send_trigger(g);
      wait_cycles(150);
      sb.gen.push_directed(region_set(1 + test_rng.below(48), test_rng.below(192), 1));
      send_trigger('h80 + g);
      drain();
    end
    finish_checks();
  endtask

  // STALLED COLUMN
  task automatic test_col_stall();
    /*verilator no_inline_task*/
    sby_tb_hit_set hits;
    int event_a;
    int event_b;
    int event_c;
    sby_tb_region_t regions_a[$];
    sby_tb_region_t regions_b[$];

    reg_write(ADDR_LANES, 2);

    // Beats stop after the first one, for longer than the timeout
    hits = region_set(10, 10, 6);
    merge(hits, region_set(11, 40, 3));
    merge(hits, region_set(12, 0, 2, 5));
    merge(hits, region_set(30, 100, 2));
    hits.to_regions(regions_a);
    send_stalled_trigger(STALL_BEAT, 10, 100, hits, 'hA0, event_a);
    wait_cycles(400);
    drain();
    reg_expect(ADDR_COL_TIMEOUTS, 1, "COL_TIMEOUTS after a beat stall");

    // More than one lap of ITAGLs
    sb.gen.occupancy = 1e-3;
    send_triggers(140, 20, 90);
    drain();
    if (sb.accepted.size() < event_a + 130) tb_fail("too few triggers accepted after the stall");

    // Status answer held past the timeout
    hits = region_set(30, 20, 4);
    merge(hits, region_set(31, 7, 2));
    hits.to_regions(regions_b);
    send_stalled_trigger(STALL_STATUS, 30, 80, hits, 'hB0, event_b);
    wait_cycles(300);
    drain();
    reg_expect(ADDR_COL_TIMEOUTS, 2, "COL_TIMEOUTS after a status stall");

    // Late status answer within the timeout
    send_stalled_trigger(STALL_STATUS, 20, 20, region_set(20, 60, 3), 'hC0, event_c);
    wait_cycles(200);
    stall_kind = STALL_NONE;
    send_triggers(20, 3, 40);
    drain();
    reg_expect(ADDR_COL_TIMEOUTS, 2, "COL_TIMEOUTS after a late answer within the timeout");
    reg_expect(ADDR_COL_ERRORS, 0, "COL_ERRORS");
    finish_checks(0);

    if (!sb.event_truncated[event_a]) tb_fail("event with the beat stall is not truncated");
    if (!sb.event_truncated[event_b]) tb_fail("event with the status stall is not truncated");
    if (sb.event_truncated[event_c]) tb_fail("event with a late answer within timeout truncated");
    // Columns that did not stall are still read
    foreach (regions_a[i]) begin
      bit found = 0;
      if (regions_a[i].ccol == 10) continue;
      for (int r = 0; r < sb.event_regions[event_a]; r++) begin
        sby_tb_region_t region;
        sby_dec_get_region(event_a, r, region.ccol, region.qrow, region.hitmap, region.tot);
        if (region.ccol == regions_a[i].ccol && region.qrow == regions_a[i].qrow) found = 1;
      end
      if (!found)
        tb_fail($sformatf(
                "region ccol %0d qrow %0d missing after the stall of ccol 10",
                regions_a[i].ccol,
                regions_a[i].qrow
                ));
    end
    foreach (regions_b[i]) begin
      bit found = 0;
      if (regions_b[i].ccol == 30) continue;
      for (int r = 0; r < sb.event_regions[event_b]; r++) begin
        sby_tb_region_t region;
        sby_dec_get_region(event_b, r, region.ccol, region.qrow, region.hitmap, region.tot);
        if (region.ccol == regions_b[i].ccol && region.qrow == regions_b[i].qrow) found = 1;
      end
      if (!found)
        tb_fail($sformatf(
                "region ccol %0d qrow %0d missing after the stall of ccol 30",
                regions_b[i].ccol,
                regions_b[i].qrow
                ));
    end
  endtask

  // STATUS ANSWERS MEETING BEATS
  task automatic test_probe_overlap();
    /*verilator no_inline_task*/
    sby_tb_hit_set hits;
    for (int pass = 0; pass < 2; pass++) begin
      col_extra_latency = pass;
      col_gap_percent   = pass * 10;
      for (int i = 0; i < 12; i++) begin
        hits = region_set(1, test_rng.below(180), 3, 2);
        merge(hits, region_set(2, test_rng.below(180), 3));
        merge(hits, region_set(4, test_rng.below(180), 4, 3));
        merge(hits, region_set(13, test_rng.below(180), 2));
        merge(hits, region_set(15, test_rng.below(180), 2, 4));
        merge(hits, region_set(44, test_rng.below(180), 3));
        sb.gen.push_directed(hits);
        send_trigger(i + 16 * pass);
      end
      drain();
    end
    col_extra_latency = 0;
    col_gap_percent   = 0;
    $display("cycles with status answers and beats in one group: %0d", overlap_cycles);
    if (overlap_cycles == 0) tb_fail("status answers never met region beats");
    finish_checks();
    foreach (sb.event_truncated[e]) if (sb.event_truncated[e]) tb_fail("event truncated");
  endtask

  // CLEAR IN MID-TRAFFIC
  task automatic test_clear_mid();
    /*verilator no_inline_task*/
    int first_after;
    int delays[] = '{0, 1, 2, 3, 4, 5, 6, 8, 11, 16, 24, 40, 80, 150, 300, 500};
    sby_tb_hit_set hits;
    int with_regions = 0;

    // 40 triggers in flight behind held lanes
    ser_hold = 1;
    sb.gen.push_directed(sb.gen.random_hits(1e-2));
    sb.gen.occupancy = 1e-3;
    send_triggers(40, 3, 6);
    wait_cycles(300);
    cmd_clear();
    wait_cmds();
    wait_cycles(20);
    ser_hold = 0;
    first_after = sb.accepted.size();
    if (first_after != 40) tb_fail($sformatf("%0d of 40 triggers accepted", first_after));
    send_triggers(10, 3, 30);
    drain();

    // Clear inside a long ccol, at several delays after the trigger
    foreach (delays[i]) begin
      hits = region_set(7, 0, 192);
      merge(hits, region_set(8, 3, 20, 3));
      sb.gen.push_directed(hits);
      send_trigger('hD0 + i);
      cmd_idle(delays[i]);
      cmd_clear();
      wait_cmds();
      sb.gen.occupancy = 1e-4;
      send_triggers(2, 3, 10);
      drain();
    end
    finish_checks(0);

    for (int e = 0; e < 40; e++) begin
      if (!sb.event_truncated[e]) tb_fail($sformatf("event %0d in flight at the clear kept", e));
      if (sb.event_regions[e] != 0) with_regions++;
    end
    if (with_regions > 1)
      tb_fail($sformatf("%0d events in flight at the clear kept regions", with_regions));
    for (int e = 40; e < 50; e++)
      if (sb.event_truncated[e]) tb_fail($sformatf("event %0d after the clear truncated", e));
  endtask

  // BACKLOG OF COMPLETE EVENTS
  task automatic test_backlog_n();
    /*verilator no_inline_task*/
    int sizes[] = '{4, 16};
    int first[2];
    int count = 40;
    foreach (sizes[n]) begin
      reg_write(ADDR_EVENTS_PER_STREAM, sizes[n]);
      ser_hold = 1;
      first[n] = sb.accepted.size();
      sb.gen.push_directed(region_set(3, 0, 192));
      for (int i = 0; i < count; i++)
      sb.gen.push_directed(region_set(1 + test_rng.below(48), test_rng.below(190), 2));
      for (int i = 0; i <= count; i++) send_trigger(i);
      wait_cmds();
      wait_cycles(2000);
      ser_hold = 0;
      drain();
    end
    finish_checks();
    foreach (sizes[n]) begin
      int last = first[n] + count;
      foreach (sb.stream_first[s]) begin
        int from = sb.stream_first[s];
        int to = from + sb.stream_events[s] - 1;
        if (to < first[n] || from > last || (from <= first[n] && to >= first[n])) continue;
        if (to == last) begin
          if (sb.stream_events[s] > sizes[n]) tb_fail("last backlog stream too long");
        end else if (sb.stream_events[s] != sizes[n]) begin
          tb_fail(
              $sformatf(
              "backlog stream %0d holds %0d events with N = %0d", s, sb.stream_events[s], sizes[n]
              ));
        end
      end
    end
  endtask

  // RANDOM OCCUPANCIES AND FORMATS
  task automatic test_random_occ();
    /*verilator no_inline_task*/
    real occupancies[] = '{1e-6, 1e-5, 1e-4, 1e-3, 1e-2};
    int triggers[] = '{30, 30, 20, 8, 3};
    int single_sizes[] = '{1, 2, 3, 5, 10};
    foreach (occupancies[o]) begin
      for (int mode = 0; mode < 4; mode++) begin
        sb.gen.occupancy = occupancies[o];
        if (test_rng.below(3) == 0) sb.gen.cluster_sizes = '{single_sizes[test_rng.below(5)]};
        else sb.gen.cluster_sizes = '{1, 2, 3, 5, 10};
        reg_write(ADDR_FORMAT, (mode & 1) | ((mode >> 1) == 0 ? 2 : 0) | (test_rng.below(4
                  ) == 0 ? 'h04 : 0) | (test_rng.below(4) << 3));
        reg_write(ADDR_LANES, test_rng.below(3));
        reg_write(ADDR_EVENTS_PER_STREAM, 1 + test_rng.below(16));
        ser_stall_percent = test_rng.below(2) * 20;
        col_extra_latency = test_rng.below(3);
        col_gap_percent   = test_rng.below(2) * 10;
        send_triggers(triggers[o], 3, o < 3 ? 120 : 400);
      end
    end
    drain();
    finish_checks();
  endtask

  // LONG FIXED-SEED REGRESSION
  task automatic test_regression();
    /*verilator no_inline_task*/
    reg_write(ADDR_LANES, 2);
    sb.gen.occupancy = 1e-3;
    for (int block = 0; block < 8; block++) begin
      reg_write(ADDR_FORMAT, 'h02 | (block & 1));
      send_triggers(50, 3, 110);
    end
    finish_checks();
    $display("regression: %0d hits reproduced by the C decoder", sb.hits_checked);
    if (sb.hits_checked < 20_000) tb_fail($sformatf("only %0d hits", sb.hits_checked));
  endtask

  // FORMAT WRITES WHILE A BACKLOG WAITS
  task automatic test_format_backlog();
    /*verilator no_inline_task*/
    int formats[] = '{'h03, 'h17, 'h0E, 'h02};
    reg_write(ADDR_EVENTS_PER_STREAM, 1);
    sb.gen.occupancy = 1e-3;
    send_triggers(32, 3, 8);
    foreach (formats[i]) begin
      wait_cycles(400);
      reg_write(ADDR_FORMAT, formats[i]);
      reg_write(ADDR_HIT_LIMIT, (i % 2 == 0) ? 40 : 0);
    end
    send_triggers(8, 3, 8);
    drain();
    finish_checks();
    foreach (sb.stream_events[s])
      if (sb.stream_events[s] != 1)
        tb_fail($sformatf("stream %0d holds %0d events with N = 1", s, sb.stream_events[s]));
    if (reasm.markers_seen < formats.size())
      tb_fail($sformatf(
              "%0d format markers for %0d format writes", reasm.markers_seen, formats.size()));
  endtask

  // LANE-COUNT CHANGES WHILE A BACKLOG WAITS
  task automatic test_lane_change();
    /*verilator no_inline_task*/
    int codes[] = '{2, 0, 2, 1, 0, 1, 2};
    reg_write(ADDR_LANES, 2);
    sb.gen.occupancy = 1e-4;
    send_triggers(4, 3, 30);
    ser_stall_percent = 30;
    foreach (codes[i]) begin
      ser_hold = 1;
      sb.gen.push_directed(region_set(2 + i, 0, 120));
      send_triggers(30, 3, 4);
      reg_write(ADDR_LANES, codes[i]);
      send_triggers(30, 3, 4);
      wait_cycles(300);
      ser_hold = 0;
      wait_quiet(200);
    end
    drain();
    finish_checks();
    if (reasm.markers_seen < codes.size() - 1) tb_fail("lane-count changes sent too few markers");
  endtask

  // COLUMN BUS ERRORS
  task automatic test_col_errors();
    /*verilator no_inline_task*/
    sby_tb_hit_set hits;
    int error_events[$];
    int sizes[$];
    int counts[$];
    int count;
    int previous = 0;
    string summary = "";
    sby_tb_beat_error_e kinds[] = '{
        BEAT_ERROR_SECOND_COLUMN,
        BEAT_ERROR_REPEAT_QROW,
        BEAT_ERROR_WRONG_ITAG
    };
    sby_tb_region_t regions[$];
    foreach (kinds[k]) begin
      hits = region_set(8 + k * 6, 10, 5, 3);
      merge(hits, region_set(25, 0, 2));
      hits.to_regions(regions);
      sizes.push_back(regions.size());
      beat_error_kind = kinds[k];
      beat_error_use  = sb.accepted.size();
      error_events.push_back(beat_error_use);
      sb.gen.push_directed(hits);
      send_trigger('hE0 + k);
      drain();
      reg_read(ADDR_COL_ERRORS, count);
      counts.push_back(count - previous);
      previous = count;
    end
    beat_error_use   = -1;
    sb.gen.occupancy = 1e-4;
    send_triggers(10, 3, 30);
    drain();
    reg_expect(ADDR_COL_TIMEOUTS, 0, "COL_TIMEOUTS");
    finish_checks(0);
    foreach (error_events[i]) begin
      summary = {
        summary,
        $sformatf(
            " [%s: COL_ERRORS +%0d, truncated %0d, %0d of %0d regions]",
            kinds[i].name(),
            counts[i],
            sb.event_truncated[error_events[i]],
            sb.event_regions[error_events[i]],
            sizes[i]
        )
      };
    end
    $display("bus errors:%s", summary);
    foreach (error_events[i])
      if (counts[i] != 1 || !sb.event_truncated[error_events[i]] ||
          sb.event_regions[error_events[i]] != sizes[i])
        tb_fail($sformatf(
                "one bus error each, expected COL_ERRORS +1, truncated, every region:%s", summary));
  endtask

  // END-OF-COLUMN BUFFER OVERFLOW
  task automatic test_eoc_overflow();
    /*verilator no_inline_task*/
    sby_tb_hit_set hits;
    int overflows;
    reg_write(ADDR_EOC_WATERMARK, 0);
    ser_hold = 1;
    for (int i = 0; i < 3; i++) begin
      hits = region_set(1, 0, 192);
      merge(hits, region_set(2, 0, 192));
      merge(hits, region_set(3 + i, 0, 192));
      merge(hits, region_set(30, 0, 20));
      sb.gen.push_directed(hits);
      send_trigger('hF0 + i);
    end
    wait_cmds();
    wait_cycles(3000);
    ser_hold = 0;
    drain();
    reg_read(ADDR_EOC_OVERFLOW, overflows);
    $display("EOC_OVERFLOW reads %0d", overflows);
    if (overflows == 0) tb_fail("576 regions in one group did not overflow its buffer");
    reg_write(ADDR_EOC_WATERMARK, 192);
    sb.gen.occupancy = 1e-3;
    send_triggers(10, 3, 30);
    finish_checks(0);
    if (!sb.event_truncated[0]) tb_fail("event with 576 regions in one group not truncated");
  endtask

  // OVERFLOW OF THE OLDEST TRIGGER'S SEGMENT
  // At the reset watermark a segment of 384 regions fits. A segment of 576
  // regions in one group, behind held lanes, can overflow because the oldest
  // trigger never waits. It starts in an empty group, so it keeps at least
  // the group capacity, every dropped region is counted, and the other groups
  // are whole. How much more the back end takes is not specified.
  task automatic test_eoc_overflow_oldest();
    /*verilator no_inline_task*/
    sby_tb_hit_set hits;
    sby_tb_region_t region;
    int full_index;
    int over_index;
    int overflows;
    int kept = 0;
    reg_write(ADDR_LANES, 2);

    hits = region_set(1, 0, 192);
    merge(hits, region_set(2, 0, 192));
    merge(hits, region_set(30, 40, 5));
    full_index = sb.accepted.size();
    sb.gen.push_directed(hits);
    send_trigger('h71);
    drain();
    reg_expect(ADDR_EOC_OVERFLOW, 0, "EOC_OVERFLOW after 384 regions in one group");

    hits = region_set(1, 0, 192);
    merge(hits, region_set(2, 0, 192));
    merge(hits, region_set(3, 0, 192));
    merge(hits, region_set(30, 40, 5));
    over_index = sb.accepted.size();
    ser_hold = 1;
    sb.gen.push_directed(hits);
    send_trigger('h72);
    wait_cycles(1500);
    ser_hold = 0;
    drain();
    reg_read(ADDR_EOC_OVERFLOW, overflows);

    sb.gen.occupancy = 1e-3;
    send_triggers(10, 3, 30);
    finish_checks(0);
    if (sb.event_truncated[full_index]) tb_fail("segment of 384 regions truncated");
    for (int r = 0; r < sb.event_regions[over_index]; r++) begin
      sby_dec_get_region(over_index, r, region.ccol, region.qrow, region.hitmap, region.tot);
      if (region.ccol <= GROUP_CCOLS) kept++;
    end
    $display("576 regions in group 0 behind held lanes: %0d kept, EOC_OVERFLOW %0d, truncated %0d",
             kept, overflows, sb.event_truncated[over_index]);
    if (kept < EOC_GROUP_CAPACITY)
      tb_fail($sformatf(
              "only %0d of 576 regions kept, a group starting empty keeps at least %0d",
              kept,
              EOC_GROUP_CAPACITY
              ));
    if (overflows > 576 - EOC_GROUP_CAPACITY)
      tb_fail($sformatf(
              "EOC_OVERFLOW reads %0d, at most %0d of 576 regions can be dropped",
              overflows,
              576 - EOC_GROUP_CAPACITY
              ));
    if (overflows != 576 - kept)
      tb_fail($sformatf("EOC_OVERFLOW reads %0d, %0d regions were dropped", overflows, 576 - kept));
    if (sb.event_truncated[over_index] != (kept < 576))
      tb_fail("truncation marker does not match the dropped regions");
    for (int e = over_index + 1; e < sb.accepted.size(); e++)
      if (sb.event_truncated[e]) tb_fail($sformatf("event %0d after the overflow truncated", e));
  endtask

  // OVERFLOW BEHIND A HELD BUILDER
  // The serializers hold the builder in an event of groups 1 and 2 that the
  // back end cannot take whole, while the next event brings 576 regions to
  // the empty group 0. This is the exact case of the specified capacity.
  task automatic test_eoc_overflow_held();
    /*verilator no_inline_task*/
    sby_tb_hit_set hits;
    sby_tb_region_t region;
    int kept = 0;
    int held_index;
    int over_index;
    int dropped;
    int overflows = 0;
    int counted;

    // Watermark 0, or the reads of the younger trigger wait for the builder
    reg_write(ADDR_EOC_WATERMARK, 0);
    counter_delta(ADDR_EOC_OVERFLOW, overflows, counted);
    ser_hold = 1;
    hits = region_set(7, 0, 192);
    merge(hits, region_set(13, 0, 192));
    held_index = sb.accepted.size();
    sb.gen.push_directed(hits);
    send_trigger('h61);
    hits = region_set(1, 0, 192);
    merge(hits, region_set(2, 0, 192));
    merge(hits, region_set(3, 0, 192));
    merge(hits, region_set(30, 40, 5));
    over_index = held_index + 1;
    sb.gen.push_directed(hits);
    send_trigger('h62);
    wait_cmds();
    if (sb.accepted.size() != over_index + 1) tb_fail("the two triggers were not both accepted");
    dropped = sb.expect_exact_overflow(over_index, 0);
    wait_cycles(2500);
    ser_hold = 0;
    drain();
    counter_delta(ADDR_EOC_OVERFLOW, overflows, counted);
    reg_write(ADDR_EOC_WATERMARK, 192);

    sb.gen.occupancy = 1e-3;
    send_triggers(10, 3, 30);
    finish_checks(0);
    for (int r = 0; r < sb.event_regions[over_index]; r++) begin
      sby_dec_get_region(over_index, r, region.ccol, region.qrow, region.hitmap, region.tot);
      if (region.ccol <= GROUP_CCOLS) kept++;
    end
    $display("576 regions in group 0 behind a held builder: %0d kept, EOC_OVERFLOW +%0d, %0d predicted",
             kept, counted, dropped);
    if (counted != dropped)
      tb_fail($sformatf("EOC_OVERFLOW counts %0d, the capacity drops %0d regions", counted, dropped));
    if (!sb.event_truncated[over_index]) tb_fail("event with the overflowed segment has no marker");
    if (sb.event_truncated[held_index]) tb_fail("event holding the builder is truncated");
    for (int e = over_index + 1; e < sb.accepted.size(); e++)
      if (sb.event_truncated[e]) tb_fail($sformatf("event %0d after the overflow truncated", e));
  endtask

  // PAYLOAD UTILIZATION AT SATURATION
  task automatic test_utilization();
    /*verilator no_inline_task*/
    longint window_start[2];
    longint window_end[2];
    longint taken[2];
    longint payload[2];
    int block;
    int payload_width;
    int last_bits;
    real ratio;
    string mode_name;
    reg_write(ADDR_LANES, 2);
    sb.gen.occupancy = 1e-3;
    for (int mode = 0; mode < 2; mode++) begin
      reg_write(ADDR_FORMAT, 'h02 | mode);
      for (int i = 0; i < 3000; i++) begin
        send_trigger(test_rng.below(256));
        while (cmd_symbols.size() > 3) @(negedge i_clk);
        if (i == 300) begin
          window_start[mode] = cycle;
          taken[mode] = blocks_taken;
        end
      end
      wait_cmds();
      window_end[mode] = cycle;
      taken[mode] = blocks_taken - taken[mode];
      drain();
    end
    finish_checks();

    // Payload bits of the data blocks taken inside each window
    payload = '{0, 0};
    block   = 0;
    foreach (sb.stream_blocks[s]) begin
      payload_width = sb.block_format[block].chipid_en ? 61 : 63;
      last_bits = sb.stream_bits[s] - (sb.stream_blocks[s] - 1) * payload_width;
      for (int b = 0; b < sb.stream_blocks[s]; b++) begin
        for (int mode = 0; mode < 2; mode++)
        if (sb.block_cycle[block+b] >= window_start[mode] &&
              sb.block_cycle[block+b] < window_end[mode])
          payload[mode] += longint'((b == sb.stream_blocks[s] - 1) ? last_bits : payload_width);
      end
      block += sb.stream_blocks[s];
    end
    for (int mode = 0; mode < 2; mode++) begin
      ratio = real'(payload[mode]) / (64.0 * real'(taken[mode]));
      mode_name = (mode == 1) ? "binary tree" : "plain";
      $display("payload utilization, four lanes, 1e-3, %s: %0.1f %% (%0d bits in %0d blocks)",
               mode_name, 100.0 * ratio, payload[mode], taken[mode]);
      if (ratio < 0.90)
        tb_fail($sformatf(
                "payload utilization %0.1f %% in %s mode, at least 90 %% required",
                100.0 * ratio,
                mode ? "tree" : "plain"
                ));
    end
  endtask

  // CLOCK-ENABLED FLOPS AT THE NOMINAL TRIGGER RATE
  task automatic next_cycle();
    /*verilator no_inline_task*/
    @(posedge i_clk);
    #1;
  endtask

  // Triggers with exponential spacing, one per 80 cycles on average, and
  // the enables sampled over the window that follows the warm-up.
  task automatic power_measure(real occupancy, int lane_code, bit has_target);
    /*verilator no_inline_task*/
    string group_names[] = '{
        "SEQ",
        "EOC",
        "BUILDER",
        "ENCODE",
        "ASSEMBLER",
        "SPLITTER",
        "DISTRIB",
        "FRAMER",
        "TRIG_TABLE",
        "REGS",
        "HIST"
    };
    int group_first[] = '{0, 8, 16, 17, 18, 19, 20, 21, 25, 26, sby_pkg::BR_HIST};
    int group_size[] = '{8, 8, 1, 1, 1, 1, 1, 4, 1, 1, 1};
    longint table_total = longint'(SBY_FREE_FLOPS);
    real enabled = 0.0;
    real group_enabled;
    real group_flops;
    real percent;
    real spacing;
    int window = 24_000;
    int in_window = 0;
    int gap;
    string label;

    foreach (SBY_BRANCH_FLOPS[b]) table_total += longint'(SBY_BRANCH_FLOPS[b]);
    if (table_total != longint'(SBY_TOTAL_FLOPS))
      tb_fail($sformatf("flop table sums to %0d, its total is %0d", table_total, SBY_TOTAL_FLOPS));

    reg_write(ADDR_LANES, lane_code);
    sb.gen.occupancy = occupancy;
    sb.gen.cluster_sizes = '{1, 2, 3, 5, 10};
    power_cycles = 0;
    foreach (branch_on_cycles[b]) branch_on_cycles[b] = 0;
    power_from = cycle + 2000;
    power_to   = power_from + longint'(window);
    while (cycle + longint'(cmd_symbols.size()) < power_to + 200) begin
      gap = 3 + int'(-$ln(1.0 - test_rng.uniform()) * 77.0);
      send_trigger(test_rng.below(256));
      cmd_idle(gap - 3);
      while (cmd_symbols.size() > 400) @(negedge i_clk);
    end
    while (cycle < power_to + 2) @(negedge i_clk);
    if (power_cycles != longint'(window))
      tb_fail($sformatf("%0d cycles sampled in a window of %0d", power_cycles, window));
    foreach (sb.accepted[i])
      if (sb.accepted[i].accept_cycle >= power_from && sb.accepted[i].accept_cycle < power_to)
        in_window++;
    if (in_window == 0) tb_fail("no trigger in the measurement window");
    spacing = real'(window) / real'(in_window);
    finish_checks();

    foreach (SBY_BRANCH_FLOPS[b])
      enabled += real'(branch_on_cycles[b]) * real'(SBY_BRANCH_FLOPS[b]);
    enabled += real'(power_cycles) * real'(SBY_FREE_FLOPS);
    percent = 100.0 * enabled / (real'(power_cycles) * real'(SBY_TOTAL_FLOPS));
    label = $sformatf(
        "occupancy %0.0e, %0d lane(s), a trigger every %0.1f cycles, %0d cycles",
        occupancy,
        lanes_of_code(
            2'(lane_code)
        ),
        spacing,
        window
    );
    $display("clock-enabled flops at %s: %0.2f %% of %0d", label, percent, SBY_TOTAL_FLOPS);
    foreach (group_names[g]) begin
      group_enabled = 0.0;
      group_flops   = 0.0;
      for (int b = group_first[g]; b < group_first[g] + group_size[g]; b++) begin
        group_enabled += real'(branch_on_cycles[b]) * real'(SBY_BRANCH_FLOPS[b]);
        group_flops += real'(SBY_BRANCH_FLOPS[b]);
      end
      $display("  %-10s %6.2f %% of all flops (%5d flops, enabled %5.1f %% of the time)",
               group_names[g],
               100.0 * group_enabled / (real'(power_cycles) * real'(SBY_TOTAL_FLOPS)),
               int'(group_flops), 100.0 * group_enabled / (real'(power_cycles) * group_flops));
    end
    $display("  %-10s %6.2f %% of all flops (%5d flops, always enabled)", "free",
             100.0 * real'(SBY_FREE_FLOPS) / real'(SBY_TOTAL_FLOPS), SBY_FREE_FLOPS);
    if (has_target && percent > 15.0)
      tb_fail($sformatf(
              "%0.2f %% of flops clock-enabled at %s, target at most 15 %%", percent, label));
  endtask

  task automatic test_power_low_occ();
    /*verilator no_inline_task*/
    power_measure(1e-6, 0, 1'b1);
  endtask

  task automatic test_power_high_occ();
    /*verilator no_inline_task*/
    power_measure(1e-3, 2, 1'b0);
  endtask

  // READ-BACK AGAINST A DATA BACKLOG
  task automatic test_service_period();
    /*verilator no_inline_task*/
    int addrs[] = '{
        ADDR_SERVICE_PERIOD,
        ADDR_FORMAT,
        ADDR_CHIP_ID_CODE,
        ADDR_EVENTS_PER_STREAM,
        ADDR_COL_TIMEOUT,
        ADDR_EOC_WATERMARK
    };
    int expected[] = '{3, 'h0002, 'h5B01, 16, 32, 192};
    int first_id;
    int first_readback;
    int dropped;
    int counted;
    int data_after;
    longint latency;
    string gaps = "";

    // Read-backs queued behind a backlog on one lane. Only the framer's
    // block has been dealt since reset, so none of them may go yet.
    reg_write(ADDR_SERVICE_PERIOD, 3);
    ser_hold = 1;
    sb.gen.occupancy = 1e-3;
    send_triggers(10, 3, 10);
    wait_cycles(1500);
    first_id = sb.next_read_id;
    first_readback = reasm.readback_gap.size();
    foreach (addrs[i]) cmd_read(addrs[i]);
    wait_cmds();
    if (sb.next_read_id != first_id + addrs.size()) tb_fail("not every read was decoded");
    wait_cycles(20);
    ser_hold = 0;
    drain();

    // Four reads fit the queue, the last two are dropped
    for (int i = 0; i < 4; i++) begin
      if (!sb.read_value.exists(first_id + i))
        tb_fail($sformatf("read %0d of 0x%02h got no read-back block", i, addrs[i]));
      if (sb.read_value[first_id+i] != expected[i])
        tb_fail($sformatf(
                "read of 0x%02h returned 0x%04h, expected 0x%04h",
                addrs[i],
                sb.read_value[first_id+i],
                expected[i]
                ));
    end
    for (int i = 4; i < addrs.size(); i++)
      if (sb.read_value.exists(first_id + i))
        tb_fail($sformatf("read %0d found room in a read-back queue of four", i));
    dropped = sb.dropped_reads;
    reg_read(ADDR_READBACK_DROPPED, counted);
    $display("read-back burst behind a backlog: %0d of %0d reads dropped, READBACK_DROPPED %0d",
             dropped, addrs.size(), counted);
    if (dropped != 2 || counted != 2)
      tb_fail($sformatf(
              "%0d reads dropped and READBACK_DROPPED %0d, expected 2 and 2", dropped, counted));
    sb.allowed_read_drops = dropped;

    // At most one read-back per three data blocks while data waits
    for (int i = first_readback; i < first_readback + 4; i++) begin
      data_after = reasm.data_seen - reasm.readback_data_index[i];
      gaps = {gaps, $sformatf(" %0d", reasm.readback_gap[i])};
      if (reasm.readback_gap[i] < 3)
        tb_fail($sformatf(
                "read-back block after %0d data blocks with a backlog, SERVICE_PERIOD 3",
                reasm.readback_gap[i]
                ));
      if (data_after < 3)
        tb_fail(
            $sformatf(
            "read-back block held until the backlog was gone (%0d data blocks after it)", data_after
            ));
    end
    $display("data blocks before each read-back block with the backlog:%s", gaps);

    // With no data waiting, read-backs go at once and back to back
    first_id = sb.next_read_id;
    first_readback = reasm.readback_gap.size();
    for (int i = 0; i < 4; i++) cmd_read(addrs[i]);
    wait_cmds();
    wait_quiet(100);
    gaps = "";
    for (int i = 0; i < 4; i++) begin
      if (!sb.read_value.exists(first_id + i))
        tb_fail($sformatf("read %0d on an idle chip got no read-back block", i));
      latency = sb.read_taken_cycle[first_id+i] - sb.read_cmd_cycle[first_id+i];
      gaps = {gaps, $sformatf(" %0d", latency)};
      if (reasm.readback_gap[first_readback+i] != 0)
        tb_fail("data blocks between read-backs on an idle chip");
      // A lane takes one block per four cycles, so the k-th read-back of the
      // burst waits up to one more cycle than the one before.
      if (latency > longint'(24 + i))
        tb_fail($sformatf("read-back on an idle chip taken %0d cycles after its read", latency));
    end
    $display("read-back latency on an idle chip, read to serializer:%s cycles", gaps);
    finish_checks();
  endtask

  // COUNTER WRITE MEETING AN INCREMENT
  // A stray beat on ccol 8 while ccol 7 is read adds one to COL_ERRORS. The
  // specification does not say at which edge, so the latency is measured with
  // reads (a read samples in the cycle after its last symbol). The counter
  // write is then placed on the increment's edge (a write lands at the second
  // edge after its last symbol).
  task automatic stray_beat_trial(int idles, int beat_at, bit write_counter, output int sampled);
    /*verilator no_inline_task*/
    longint start;
    longint wait_start;
    int id;
    sb.gen.push_directed(region_set(7, 0, 120));
    send_trigger(test_rng.below(256));
    wait_cmds();
    wait_start = cycle;
    do begin
      next_cycle();
      if (cycle - wait_start > 500) tb_fail("ccol 7 was never read");
    end while (beat_cycle[6] != cycle - 1);

    start = cycle;
    stray_beat_ccol = 8;
    stray_beat_cycle = start + longint'(beat_at);
    stray_beat_sent = -1;
    cmd_idle(idles);
    id = sb.next_read_id;
    if (write_counter) cmd_write(ADDR_COL_ERRORS, 'h00A5);
    else cmd_read(ADDR_COL_ERRORS);
    wait_cmds();
    while (cycle <= stray_beat_cycle) @(negedge i_clk);
    if (stray_beat_sent != stray_beat_cycle)
      tb_fail($sformatf("no beat on ccol 7 in cycle %0d for the stray copy", stray_beat_cycle));
    drain();
    sampled = -1;
    if (!write_counter) sampled = sb.read_value[id];
  endtask

  task automatic test_counter_race();
    /*verilator no_inline_task*/
    int base;
    int sampled;
    int after;
    int latency = 0;
    bit found = 0;
    int idles;
    int deltas[] = '{-1, 0, 1};
    string pattern = "";
    reg_write(ADDR_LANES, 2);

    // Increment latency, from the beat to the first read that sees it. The
    // reads start before the beat, so a read that samples late shows up.
    reg_read(ADDR_COL_ERRORS, base);
    for (int distance = -4; distance < 8; distance++) begin
      stray_beat_trial(distance + 6, 8, 1'b0, sampled);
      reg_read(ADDR_COL_ERRORS, after);
      if (after != base + 1)
        tb_fail($sformatf("COL_ERRORS went from %0d to %0d for one stray beat", base, after));
      if (sampled != base && sampled != base + 1)
        tb_fail($sformatf("COL_ERRORS read %0d between %0d and %0d", sampled, base, after));
      pattern = {pattern, (sampled == after) ? "1" : "0"};
      if (sampled == after && !found) begin
        found   = 1;
        latency = distance;
      end
      if (sampled != after && found)
        tb_fail($sformatf("COL_ERRORS increment seen and then lost again (%s)", pattern));
      base = after;
    end
    $display("COL_ERRORS seen by reads -4 to 7 cycles after the beat: %s", pattern);
    if (!found) tb_fail("COL_ERRORS increment not visible within 7 cycles of the beat");
    if (latency < 0)
      tb_fail($sformatf("a read before the stray beat already sees its increment (%s)", pattern));
    if (latency > 3)
      tb_fail($sformatf("COL_ERRORS counts a beat %0d cycles after it, at most 3 allowed", latency));
    $display("COL_ERRORS counts a beat at the edge that ends cycle beat + %0d", latency);

    // Write landing one edge before, on and one edge after the increment
    idles   = (latency > 6) ? latency - 6 : 0;
    pattern = "";
    foreach (deltas[i]) begin
      stray_beat_trial(idles, idles + 7 - latency + deltas[i], 1'b1, sampled);
      reg_read(ADDR_COL_ERRORS, after);
      pattern = {
        pattern, $sformatf(" increment %0d edge(s) after the write: %0d;", deltas[i], after)
      };
      if (after != (deltas[i] > 0 ? 1 : 0))
        tb_fail($sformatf(
                "COL_ERRORS reads %0d with the increment %0d edge(s) after the write, expected %0d",
                after,
                deltas[i],
                deltas[i] > 0 ? 1 : 0
                ));
    end
    $display("counter write against the increment:%s", pattern);
    reg_expect(ADDR_COL_TIMEOUTS, 0, "COL_TIMEOUTS");
    reg_expect(ADDR_EOC_OVERFLOW, 0, "EOC_OVERFLOW");
    finish_checks(0);
  endtask

  // 65TH TRIGGER MEETING A RETIREMENT
  // The retirement cycle is not seen at the ports. The oldest event is held
  // by its status answer on ccol 20, and the time from that answer to the
  // retirement is measured with IN_FLIGHT reads. The 65th trigger, whose last
  // symbol is in cycle t, is decided in cycle t + 1 (its strobe follows one
  // cycle later), so it is refused when the retirement is at the edge that
  // ends cycle t + 1 or later.
  task automatic refuse_trial(int answer_at, int read_early, int read_late, bit extra_trigger,
                              output int outcome, output int early_value, output int late_value);
    /*verilator no_inline_task*/
    int first_index;
    int first_outcome;
    int early_id;
    int late_id;
    int symbols;
    first_index   = sb.accepted.size();
    first_outcome = sb.trigger_outcome.size();
    sb.gen.directed.delete();
    sb.gen.push_empty(65);
    next_cycle();
    hold_status_use   = first_index;
    hold_status_ccol  = 20;
    hold_status_until = cycle + longint'(answer_at);
    for (int i = 0; i < 64; i++) send_trigger(i);
    symbols = 192;
    if (extra_trigger) begin
      send_trigger('h40);
      symbols += 3;
    end
    early_id = -1;
    late_id  = -1;
    if (read_early >= 0) begin
      cmd_idle(read_early - symbols - 2);
      early_id = sb.next_read_id;
      cmd_read(ADDR_IN_FLIGHT);
      symbols = read_early + 1;
    end
    if (read_late >= 0) begin
      cmd_idle(read_late - symbols - 2);
      late_id = sb.next_read_id + (early_id >= 0 ? 1 : 0);
      cmd_read(ADDR_IN_FLIGHT);
    end
    wait_cmds();
    hold_status_use = -1;
    if (sb.trigger_outcome.size() != first_outcome + 64 + int'(extra_trigger))
      tb_fail("not every trigger was decoded");
    for (int i = 0; i < 64; i++)
      if (sb.trigger_outcome[first_outcome+i] != 1)
        tb_fail($sformatf("trigger %0d of 64 refused", i));
    outcome = extra_trigger ? sb.trigger_outcome[first_outcome+64] : -1;
    drain();
    sb.gen.directed.delete();
    early_value = (early_id >= 0) ? sb.read_value[early_id] : -1;
    late_value  = (late_id >= 0) ? sb.read_value[late_id] : -1;
  endtask

  task automatic test_refuse_retire();
    /*verilator no_inline_task*/
    int latency = -1;
    int outcome;
    int early_value;
    int late_value;
    int refused = 0;
    string verdict;
    string pattern = "";
    reg_write(ADDR_LANES, 2);
    reg_write(ADDR_COL_TIMEOUT, 255);

    // Retirement time after the held answer (seen in cycle start + 200)
    for (int distance = 0; distance <= 40 && latency < 0; distance++) begin
      refuse_trial(200, 194, 200 + distance, 1'b0, outcome, early_value, late_value);
      if (early_value != 64)
        tb_fail($sformatf("IN_FLIGHT reads %0d with 64 triggers held", early_value));
      if (late_value < 64) latency = distance;
    end
    if (latency < 0) tb_fail("no retirement within 40 cycles of the held status answer");
    $display("first retirement at the edge that ends cycle answer + %0d", latency);

    // The 65th trigger's last symbol is in cycle start + 194
    for (int delta = -2; delta <= 2; delta++) begin
      refuse_trial(195 + delta - latency, -1, -1, 1'b1, outcome, early_value, late_value);
      verdict = "accepted";
      if (outcome == 0) begin
        verdict = "refused";
        refused++;
      end
      pattern = {pattern, $sformatf(" %0d %s;", delta, verdict)};
      if (outcome != (delta < 0 ? 1 : 0))
        tb_fail($sformatf(
                "65th trigger %s with the retirement %0d edge(s) after its decision cycle",
                verdict,
                delta
                ));
    end
    $display("65th trigger against the retirement edge (edges after the decision):%s", pattern);
    reg_expect(ADDR_TRIG_REFUSED, refused, "TRIG_REFUSED");
    finish_checks();
  endtask

  // UPSETS
  // One copy of a protected register is flipped from the testbench for one
  // edge. The vote must hide it, the copy must be rewritten from the vote, and
  // SEU_CORRECTED must count it. Events keep flowing and are checked as usual.
`ifdef SBY_NETLIST
  `include "sby_gls_upsets.svh"
`else
  `define SBY_FORMAT_COPY1 tb_top.u_dut.u_regs.u_format.u_copy1.value_r
  `define SBY_ALLOC_COPY0 tb_top.u_dut.u_trigger_mgr.u_alloc_ptr.u_copy0.value_r
  `define SBY_ALLOC_COPY2 tb_top.u_dut.u_trigger_mgr.u_alloc_ptr.u_copy2.value_r
  // A force takes a static value only
  logic [4:0] upset_format_value;
  logic [6:0] upset_alloc_value;

  task automatic upset_format_copy(logic [4:0] wrong);
    // the flop flips just after an edge and holds the wrong value until the
    // next edge, as a real upset does
    @(posedge i_clk);
    #1;
    upset_format_value = wrong;
    force `SBY_FORMAT_COPY1 = upset_format_value;
    #1;
    release `SBY_FORMAT_COPY1;
  endtask

  task automatic upset_alloc_copy(logic [6:0] wrong);
    // the flop flips just after an edge and holds the wrong value until the
    // next edge, as a real upset does
    @(posedge i_clk);
    #1;
    upset_alloc_value = wrong;
    force `SBY_ALLOC_COPY2 = upset_alloc_value;
    #1;
    release `SBY_ALLOC_COPY2;
  endtask
`endif

  task automatic test_upsets();
    int seu;
    reg_write('h00, 'h0003);
    reg_expect('h00, 'h0003, "FORMAT before the upset");
    upset_format_copy(5'h1c);
    wait_cycles(4);
    reg_expect('h00, 'h0003, "FORMAT after an upset of one copy");
    if (`SBY_FORMAT_COPY1 !== 5'h03)
      tb_fail("the upset FORMAT copy was not rewritten from the vote");
    reg_expect(ADDR_SEU_CORRECTED, 1, "SEU_CORRECTED after one configuration upset");

    sb.gen.occupancy = 1e-4;
    send_triggers(4, 3, 10);
    wait_quiet(400);
    upset_alloc_copy(7'h55);
    wait_cycles(4);
    if (`SBY_ALLOC_COPY2 !== `SBY_ALLOC_COPY0)
      tb_fail("the upset allocation-pointer copy was not rewritten from the vote");
    reg_read(ADDR_SEU_CORRECTED, seu);
    if (seu != 2) tb_fail($sformatf("SEU_CORRECTED reads %0d after two upsets, expected 2", seu));
    upsets_timestamp(seu);
    send_triggers(8, 3, 10);
    finish_checks();
    check_timestamps("upsets");
    st_report_latency();
  endtask

  // BINARY-TREE AGAINST PLAIN EVENT SIZE
  task automatic test_tree_vs_plain();
    /*verilator no_inline_task*/
    real occupancies[] = '{1e-5, 1e-4, 1e-3, 1e-2};
    int counts[] = '{60, 30, 12, 4};
    int max_gaps[] = '{30, 40, 100, 300};
    int sizes[] = '{2, 3, 5, 10};
    int first[4][4][2];
    longint bits[4][4][2];
    sby_tb_hit_gen point_gen = new();
    sby_tb_hit_set events[$];
    string line;
    bit worse = 0;

    reg_write(ADDR_LANES, 2);
    reg_write(ADDR_EVENTS_PER_STREAM, 1);
    foreach (occupancies[o]) begin
      foreach (sizes[s]) begin
        point_gen.rng.reseed(longint'(seed * 1009 + o * 16 + s));
        point_gen.cluster_sizes = '{sizes[s]};
        events.delete();
        for (int i = 0; i < counts[o]; i++) events.push_back(point_gen.random_hits(occupancies[o]));
        for (int mode = 0; mode < 2; mode++) begin
          reg_write(ADDR_FORMAT, 'h02 | mode);
          first[o][s][mode] = sb.accepted.size();
          foreach (events[i]) begin
            sb.gen.push_directed(events[i]);
            send_trigger(i);
            cmd_idle(test_rng.below(max_gaps[o]));
            wait_cmds();
          end
          drain();
          if (sb.accepted.size() != first[o][s][mode] + counts[o])
            tb_fail("a trigger of the size comparison was refused");
        end
      end
    end
    finish_checks();

    // One event per stream, so stream and event numbers agree
    foreach (sb.stream_first[k])
      if (sb.stream_first[k] != k || sb.stream_events[k] != 1)
        tb_fail($sformatf("stream %0d holds events %0d on", k, sb.stream_first[k]));
    foreach (sb.event_truncated[e]) if (sb.event_truncated[e]) tb_fail("event truncated");
    foreach (first[o, s, mode]) begin
      bits[o][s][mode] = 0;
      for (int e = first[o][s][mode]; e < first[o][s][mode] + counts[o]; e++)
      bits[o][s][mode] += longint'(sb.stream_bits[e]);
    end

    $display("payload bits per event, plain / binary tree, ToT on, same events in both modes");
    line = "occupancy";
    foreach (sizes[s]) line = {line, $sformatf(" | cluster %-2d          ", sizes[s])};
    $display("%s", line);
    foreach (occupancies[o]) begin
      line = $sformatf("%-9.0e", occupancies[o]);
      foreach (sizes[s]) begin
        line = {
          line,
          $sformatf(
              " | %8.1f / %8.1f",
              real'(bits[o][s][0]) / real'(counts[o]),
              real'(bits[o][s][1]) / real'(counts[o])
          )
        };
        if (bits[o][s][1] > bits[o][s][0]) worse = 1;
      end
      $display("%s", line);
    end
    if (worse) tb_fail("binary-tree events larger than plain events at some point of the table");
  endtask

  // BUS ERROR BURST IN ONE GROUP
  // While ccol 7 drains, one cycle carries a status answer with an ITAGL that
  // is not in flight on every column of its group, and optionally a copy of
  // the beat on the five columns not being read. Each is dropped and counted.
  task automatic burst_trial(bit with_beats, output int expected, output int seen,
                             output int index);
    /*verilator no_inline_task*/
    int previous_count;
    int after;
    longint wait_start;
    reg_read(ADDR_COL_ERRORS, previous_count);
    index = sb.accepted.size();
    sb.gen.push_directed(region_set(7, 0, 120));
    send_trigger(test_rng.below(256));
    wait_cmds();
    wait_start = cycle;
    do begin
      next_cycle();
      if (cycle - wait_start > 500) tb_fail("ccol 7 was never read");
    end while (beat_cycle[6] != cycle - 1);
    burst_group = 1;
    burst_beats = with_beats;
    burst_status_itagl = (sb.accepted[index].itagl + 9) % NUM_ITAGL;
    burst_errors = 0;
    burst_cycle = cycle + 2;
    while (cycle <= burst_cycle + 1) @(negedge i_clk);
    burst_cycle = -1;
    drain();
    reg_read(ADDR_COL_ERRORS, after);
    expected = burst_errors;
    seen = after - previous_count;
  endtask

  task automatic test_col_errors_burst();
    /*verilator no_inline_task*/
    int expected[2];
    int seen[2];
    int index[2];
    string summary = "";
    string stimulus[2] = '{
        "6 wrong-ITAGL status answers",
        "6 wrong-ITAGL status answers and 5 stray beats"
    };
    reg_write(ADDR_LANES, 2);
    for (int trial = 0; trial < 2; trial++)
    burst_trial(trial == 1, expected[trial], seen[trial], index[trial]);
    sb.gen.occupancy = 1e-4;
    send_triggers(6, 3, 30);
    reg_expect(ADDR_COL_TIMEOUTS, 0, "COL_TIMEOUTS");
    finish_checks(0);
    for (int trial = 0; trial < 2; trial++)
    summary = {
      summary,
      $sformatf(
          " [%s in one cycle in group 1: COL_ERRORS expected +%0d, seen +%0d, truncated %0d, %0d of 120 regions]",
          stimulus[trial],
          expected[trial],
          seen[trial],
          sb.event_truncated[index[trial]],
          sb.event_regions[index[trial]]
      )
    };
    $display("bus error bursts:%s", summary);
    if (expected[0] != 6 || expected[1] != 11)
      tb_fail($sformatf("the matrix model did not put the whole burst on the bus:%s", summary));
    for (int trial = 0; trial < 2; trial++)
    if (seen[trial] != expected[trial] || !sb.event_truncated[index[trial]] ||
          sb.event_regions[index[trial]] != 120)
      tb_fail($sformatf("one count per dropped answer or beat, truncated, every region:%s", summary
              ));
  endtask

  // COLUMN TIMEOUT AT ITS LARGEST VALUE
  // An answer or beat exactly COL_TIMEOUT cycles after the request or the
  // previous beat is within the bound and must be taken. A column that stays
  // silent is aborted, seen on the port no earlier than that last cycle and
  // at most three cycles after it.
  task automatic timeout_trial(sby_tb_stall_e kind, int gap, output int index,
                               output longint reference, output longint aborted);
    /*verilator no_inline_task*/
    sby_tb_hit_set hits;
    longint previous_abort;
    int cycles;
    hits = region_set(10, 20, 6);
    merge(hits, region_set(11, 5, 3));
    merge(hits, region_set(30, 100, 2));
    previous_abort = abort_cycle[9];
    case (kind)
      STALL_STATUS, STALL_FIRST_BEAT: cycles = gap - 2;
      default: cycles = gap - 1;
    endcase
    send_stalled_trigger(kind, 10, cycles, hits, 'h60 + sb.accepted.size(), index);
    wait_cycles(2 * gap + 50);
    drain();
    stall_kind = STALL_NONE;
    case (kind)
      STALL_STATUS: reference = probe_cycle[9];
      STALL_FIRST_BEAT: reference = read_cycle[9];
      default: reference = beat_cycle[9];
    endcase
    aborted = (abort_cycle[9] != previous_abort) ? abort_cycle[9] : -1;
  endtask

  task automatic test_col_timeout_max();
    /*verilator no_inline_task*/
    sby_tb_stall_e kinds[] = '{STALL_STATUS, STALL_FIRST_BEAT, STALL_BEAT};
    string names[] = '{"status answer", "first beat", "next beat"};
    int timeout = 255;
    int index;
    int counted;
    int at_bound[$];
    int stalled[$];
    int later_first;
    longint reference;
    longint aborted;
    string references[] = '{"probe", "read", "last beat"};
    string summary = "";
    reg_write(ADDR_LANES, 2);
    reg_write(ADDR_COL_TIMEOUT, timeout);
    foreach (kinds[k]) begin
      // Answer exactly at the bound
      timeout_trial(kinds[k], timeout, index, reference, aborted);
      at_bound.push_back(index);
      reg_read(ADDR_COL_TIMEOUTS, counted);
      summary = {
        summary, $sformatf(" [%s after %0d cycles: abort %0d", names[k], timeout, aborted >= 0)
      };
      if (aborted >= 0 || counted != k)
        tb_fail($sformatf(
                "%s %0d cycles after its request is within COL_TIMEOUT %0d, yet aborted %0d, COL_TIMEOUTS %0d",
                names[k],
                timeout,
                timeout,
                aborted >= 0,
                counted
                ));

      // Silent column
      timeout_trial(kinds[k], 2 * timeout, index, reference, aborted);
      stalled.push_back(index);
      reg_read(ADDR_COL_TIMEOUTS, counted);
      summary = {
        summary, $sformatf(
            "; silent: aborted %0d cycles after the %s]",
            aborted - reference,
            references[k]
        )
      };
      if (aborted < 0) tb_fail($sformatf("silent column not aborted (%s)", names[k]));
      if (aborted - reference < longint'(timeout) || aborted - reference > longint'(timeout + 3))
        tb_fail($sformatf(
                "abort %0d cycles after the last request or beat, COL_TIMEOUT %0d allows %0d to %0d",
                aborted - reference,
                timeout,
                timeout,
                timeout + 3
                ));
      if (counted != k + 1)
        tb_fail($sformatf("COL_TIMEOUTS reads %0d after %0d silent columns", counted, k + 1));
    end
    $display("column timeout at %0d:%s", timeout, summary);

    // Later events are read out in full
    later_first = sb.accepted.size();
    sb.gen.occupancy = 1e-3;
    send_triggers(20, 3, 40);
    drain();
    reg_expect(ADDR_COL_TIMEOUTS, kinds.size(), "COL_TIMEOUTS");
    reg_expect(ADDR_COL_ERRORS, 0, "COL_ERRORS");
    finish_checks(0);
    foreach (at_bound[i])
      if (sb.event_truncated[at_bound[i]])
        tb_fail($sformatf("%s at the bound truncated its event", names[i]));
    foreach (stalled[i]) begin
      if (!sb.event_truncated[stalled[i]])
        tb_fail($sformatf("event with a silent column (%s) not truncated", names[i]));
      // ccol 10 loses at most its own regions, ccol 11 and 30 keep theirs
      if (sb.event_regions[stalled[i]] < 5)
        tb_fail($sformatf(
                "event with a silent column (%s) kept %0d regions", names[i],
                sb.event_regions[stalled[i]]));
    end
    for (int e = later_first; e < sb.accepted.size(); e++)
      if (sb.event_truncated[e]) tb_fail($sformatf("event %0d after the timeouts truncated", e));
  endtask

  // FIRST CYCLE AFTER A RESET
  // Lane 0 is ready in the first cycle after each reset and must give an
  // idle block then. The decoder takes sync in that cycle, and a lane-count
  // write, reads and a trigger follow at once. The first block dealt after
  // reset goes to lane 0.
  task automatic reset_with_first_access(int cycles, bit four_lanes);
    /*verilator no_inline_task*/
    int first_read;
    ser_hold = 1;
    wait_cycles(4);
    ser_ready_after_reset = 1;
    ser_ready_taken = -1;
    cmd_reset(cycles);
    cmd_sync();
    if (four_lanes) cmd_write(ADDR_LANES, 2);
    first_read = sb.next_read_id;
    cmd_read(ADDR_LANES);
    cmd_read(ADDR_CHIP_STATUS);
    sb.gen.push_directed(region_set(40, 7, 3));
    send_trigger('h5A);
    wait_cmds();
    ser_ready_after_reset = 0;
    ser_hold = 0;
    if (ser_ready_taken < 0)
      tb_fail("lane 0 presented nothing on a ready in the first cycle after reset");
    if (sb.next_read_id != first_read + 2 || sb.trigger_outcome.size() != 1 ||
        sb.trigger_outcome[0] != 1)
      tb_fail("commands right after reset were not decoded");
    wait_quiet(200);
    if (sb.read_value[first_read+1] != 1)
      tb_fail($sformatf("CHIP_STATUS right after sync reads %0d", sb.read_value[first_read+1]));
    if (first_block_lane != 0)
      tb_fail($sformatf("first block after reset on lane %0d", first_block_lane));
  endtask

  task automatic test_reset_first_cycle();
    /*verilator no_inline_task*/
    // One-cycle reset with four lanes busy
    reg_write(ADDR_LANES, 2);
    sb.gen.occupancy = 1e-3;
    ser_stall_percent = 30;
    send_triggers(12, 3, 6);
    wait_cycles(80);
    if (reasm.active_lanes != 4) tb_fail("four lanes not active before the reset");
    reset_with_first_access(1, 1);
    send_triggers(12, 3, 6);
    wait_cycles(80);

    // Longer reset with a backlog behind held lanes, one lane after it
    ser_hold = 1;
    send_triggers(12, 3, 6);
    wait_cycles(100);
    reset_with_first_access(6, 0);
    send_triggers(12, 3, 30);
    ser_stall_percent = 0;
    finish_checks();
  endtask

  // SHORT RESET, THEN GATING OFF
  // The whole sequence is queued at once, so the reset lands exactly
  // reset_at cycles after the first trigger symbol. Triggers that would not
  // end two cycles before it are left out, so every trigger is decided
  // outside the reset.
  task automatic short_reset_gate_off(int reset_cycles, int reset_at, int phase, int idle,
                                      bit first_read);
    /*verilator no_inline_task*/
    int ready_phase = tb_top.g_lane[0].u_serializer.phase;
    int queued = 0;
    int sent = 0;
    int gap;
    int read_id;
    int outstanding;

    // Traffic with gating on
    reg_write(ADDR_POWER, 1);
    reg_write(ADDR_FORMAT, 'h01);
    sb.gen.occupancy = 2e-4;

    // Lane 0 takes a block once every four cycles, so the last reset cycle is
    // placed at the given phase of those takes.
    while ((cycle + reset_at + reset_cycles + 4 - ready_phase) % 4 != phase) @(negedge i_clk);
    while (sent < 20) begin
      gap = test_rng.below(5);
      if (queued + 5 + gap > reset_at) break;
      send_trigger(test_rng.below(256));
      cmd_idle(gap);
      queued += 3 + gap;
      sent++;
    end
    cmd_idle(reset_at - queued);

    // Reset, sync, an optional read, idle, then GATE_EN cleared
    cmd_reset(reset_cycles);
    cmd_sync();
    read_id = sb.next_read_id;
    if (first_read) cmd_read(ADDR_POWER);
    cmd_idle(idle);
    cmd_write(ADDR_POWER, 0);
    while (cmd_rst_n.size() > 0 && cmd_rst_n[0]) @(negedge i_clk);
    outstanding = sb.accepted.size() - sby_dec_num_events();
    $display("reset of %0d cycles at phase %0d, %0d cycles after the first trigger, %0d triggers before it, %0d outstanding, %0d idle cycles before the POWER write%s",
             reset_cycles, phase, reset_at, sent, outstanding, idle,
             first_read ? ", POWER read right after sync" : "");
    if (outstanding == 0) tb_fail("no event was outstanding when the reset began");
    wait_cmds();

    if (first_read && sb.next_read_id != read_id + 1)
      tb_fail("the read right after sync was not decoded");
    reg_expect(ADDR_POWER, 0, "with gating off");
    if (first_read && sb.read_value[read_id] != 1)
      tb_fail($sformatf("POWER right after the reset reads %0d", sb.read_value[read_id]));
    reg_expect(ADDR_IN_FLIGHT, 0, "before the triggers with gating off");

    // Triggers and reads with gating off
    send_triggers(20, 3, 30);
    drain();
    if (sb.trigger_outcome.size() != 20) tb_fail("not every trigger was decoded");
    foreach (sb.trigger_outcome[i])
      if (sb.trigger_outcome[i] != 1) tb_fail($sformatf("trigger %0d with gating off refused", i));
    reg_expect(ADDR_TRIG_ACCEPTED, 20, "with gating off");
    reg_expect(ADDR_CMD_ERRORS, 0, "with gating off");
    reg_expect(ADDR_POWER, 0, "after the triggers with gating off");
    finish_checks();
  endtask

  // A one-cycle reset leaves the block as traffic left it at the edge that
  // ends the reset, so each round runs it at all four phases.
  task automatic test_reset_short_gate_off();
    /*verilator no_inline_task*/
    int runs = 0;
    int reset_at;
    int idle;
    for (int round = 0; round < 5; round++) begin
      for (int c = 0; c < 7; c++) begin
        reset_at = 50 + test_rng.below(101);
        idle = 10 + test_rng.below(301);
        if (runs == 0) begin
          reset_at = 50;
          idle = 10;
        end
        if (runs == 34) begin
          reset_at = 150;
          idle = 310;
        end
        if (c < 4) short_reset_gate_off(1, reset_at, c, idle, runs % 2 == 1);
        else short_reset_gate_off(c - 2, reset_at, (round + c) % 4, idle, runs % 2 == 1);
        runs++;
      end
    end
  endtask

  // HELPERS FOR THE FAULT TESTS
  function automatic int ccol_regions(int index, int ccol);
    /*verilator no_inline_task*/
    sby_tb_region_t region;
    int count = 0;
    for (int r = 0; r < sb.event_regions[index]; r++) begin
      sby_dec_get_region(index, r, region.ccol, region.qrow, region.hitmap, region.tot);
      if (region.ccol == ccol) count++;
    end
    return count;
  endfunction

  function automatic bit has_region(int index, int ccol, int qrow);
    /*verilator no_inline_task*/
    sby_tb_region_t region;
    for (int r = 0; r < sb.event_regions[index]; r++) begin
      sby_dec_get_region(index, r, region.ccol, region.qrow, region.hitmap, region.tot);
      if (region.ccol == ccol && region.qrow == qrow) return 1;
    end
    return 0;
  endfunction

  // Every injected region outside the given ccol is in the event
  task automatic expect_other_columns(int index, sby_tb_region_t injected[$], int skip_ccol,
                                      string what);
    /*verilator no_inline_task*/
    foreach (injected[i])
      if (injected[i].ccol != skip_ccol && !has_region(index, injected[i].ccol, injected[i].qrow))
        tb_fail($sformatf(
                "%s: region ccol %0d qrow %0d missing", what, injected[i].ccol, injected[i].qrow));
  endtask

  task automatic counter_delta(int addr, ref int previous, output int delta);
    /*verilator no_inline_task*/
    int data;
    reg_read(addr, data);
    delta = data - previous;
    previous = data;
  endtask

  task automatic set_wrong_status(int use_index, int ccol);
    /*verilator no_inline_task*/
    tb_top.u_matrix.wrong_status_use  = use_index;
    tb_top.u_matrix.wrong_status_ccol = ccol;
  endtask

  // STATUS ANSWERS AND BEATS OUTSIDE THE PROTOCOL
  task automatic test_col_answer_errors();
    /*verilator no_inline_task*/
    sby_tb_hit_set hits;
    sby_tb_region_t injected[3][$];
    int index[3];
    int errors[3];
    int timeouts[3];
    int error_count = 0;
    int timeout_count = 0;
    string names[] = '{
        "wrong-ITAGL status answer on ccol 8",
        "status answer on ccol 20 after its timeout abort",
        "beats of ccol 14 after its timeout abort"
    };
    reg_write(ADDR_LANES, 1);

    // Extra status answer with another ITAGL, the real one a cycle later
    hits = region_set(8, 30, 3, 2);
    merge(hits, region_set(10, 100, 2));
    merge(hits, region_set(30, 7, 2));
    hits.to_regions(injected[0]);
    index[0] = sb.accepted.size();
    set_wrong_status(index[0], 8);
    sb.gen.push_directed(hits);
    send_trigger('h91);
    drain();
    set_wrong_status(-1, 0);
    counter_delta(ADDR_COL_ERRORS, error_count, errors[0]);
    counter_delta(ADDR_COL_TIMEOUTS, timeout_count, timeouts[0]);

    // Status answer held past the timeout and sent after the abort
    tb_top.u_matrix.keep_after_abort = 1;
    hits = region_set(20, 50, 4);
    merge(hits, region_set(21, 12, 2));
    merge(hits, region_set(40, 150, 2));
    hits.to_regions(injected[1]);
    send_stalled_trigger(STALL_STATUS, 20, 90, hits, 'h92, index[1]);
    wait_cycles(300);
    drain();
    counter_delta(ADDR_COL_ERRORS, error_count, errors[1]);
    counter_delta(ADDR_COL_TIMEOUTS, timeout_count, timeouts[1]);

    // Drain stalled after its first beat, the rest sent after the abort
    hits = region_set(13, 2, 3);
    merge(hits, region_set(14, 60, 5, 3));
    merge(hits, region_set(40, 10, 2));
    hits.to_regions(injected[2]);
    send_stalled_trigger(STALL_BEAT, 14, 100, hits, 'h93, index[2]);
    wait_cycles(400);
    drain();
    stall_kind = STALL_NONE;
    tb_top.u_matrix.keep_after_abort = 0;
    counter_delta(ADDR_COL_ERRORS, error_count, errors[2]);
    counter_delta(ADDR_COL_TIMEOUTS, timeout_count, timeouts[2]);

    sb.gen.occupancy = 1e-4;
    send_triggers(8, 3, 30);
    finish_checks(0);
    foreach (index[i])
      $display(
          "%s: COL_ERRORS +%0d, COL_TIMEOUTS +%0d, truncated %0d, %0d of %0d regions",
          names[i],
          errors[i],
          timeouts[i],
          sb.event_truncated[index[i]],
          sb.event_regions[index[i]],
          injected[i].size()
      );

    // Wrong ITAGL: one count, the marker, every column still read
    if (errors[0] != 1 || timeouts[0] != 0)
      tb_fail($sformatf(
              "%s: COL_ERRORS +%0d and COL_TIMEOUTS +%0d, expected +1 and +0",
              names[0],
              errors[0],
              timeouts[0]
              ));
    if (!sb.event_truncated[index[0]]) tb_fail($sformatf("%s: event not truncated", names[0]));
    expect_other_columns(index[0], injected[0], 0, names[0]);

    // Late answer and late beats: a timeout each, no error count, nothing added
    for (int i = 1; i < 3; i++) begin
      if (errors[i] != 0 || timeouts[i] != 1)
        tb_fail($sformatf(
                "%s: COL_ERRORS +%0d and COL_TIMEOUTS +%0d, expected +0 and +1",
                names[i],
                errors[i],
                timeouts[i]
                ));
      if (!sb.event_truncated[index[i]]) tb_fail($sformatf("%s: event not truncated", names[i]));
    end
    expect_other_columns(index[1], injected[1], 20, names[1]);
    if (ccol_regions(index[1], 20) != 0)
      tb_fail($sformatf("%s: %0d regions of ccol 20 read", names[1], ccol_regions(index[1], 20)));
    expect_other_columns(index[2], injected[2], 14, names[2]);
    if (ccol_regions(index[2], 14) > 1)
      tb_fail($sformatf(
              "%s: %0d regions of ccol 14 kept, only its first beat was in time",
              names[2],
              ccol_regions(
                  index[2], 14
              )
              ));
  endtask

  // SYNC WHILE LOCKED AND A READ CUT SHORT
  task automatic test_cmd_cut_read();
    /*verilator no_inline_task*/
    int reads;
    int errors;
    reg_expect(ADDR_CMD_ERRORS, 0, "CMD_ERRORS after reset");

    // Sync is a no-op of a locked decoder
    cmd_sync();
    cmd_sync();
    wait_cmds();
    reg_expect(ADDR_CHIP_STATUS, 1, "CHIP_STATUS after sync while locked");
    reg_expect(ADDR_CMD_ERRORS, 0, "CMD_ERRORS after sync while locked");

    // Read header, one nibble, then a header
    reads  = sb.next_read_id;
    errors = cmd_errors;
    cmd_raw(SYMBOL_READ);
    cmd_nibbles(ADDR_CHIP_ID_CODE >> 4, 1);
    cmd_raw(SYMBOL_IDLE);
    cmd_nibbles(ADDR_CHIP_ID_CODE & 'hF, 1);
    cmd_idle(4);
    wait_cmds();
    if (cmd_locked) tb_fail("decoder model still locked after a cut read");
    wait_cycles(200);
    if (sb.next_read_id != reads) tb_fail("the cut read was decoded");
    cmd_sync();
    reg_expect(ADDR_CMD_ERRORS, 1, "CMD_ERRORS after a cut read");
    if (cmd_errors != errors + 1) tb_fail($sformatf("decoder model counts %0d errors", cmd_errors));

    // The same, cut by a read that is then decoded after sync
    cmd_raw(SYMBOL_READ);
    cmd_nibbles(ADDR_TRIG_ACCEPTED >> 4, 1);
    cmd_read(ADDR_CHIP_ID_CODE);
    cmd_sync();
    wait_cmds();
    reg_expect(ADDR_CMD_ERRORS, 2, "CMD_ERRORS after a read cut by a read header");
    reg_expect(ADDR_CHIP_STATUS, 1, "CHIP_STATUS after sync");
    sb.gen.occupancy = 1e-4;
    send_triggers(4, 3, 20);
    finish_checks();
  endtask

  // BACKLOGS AT EVERY STREAM LENGTH
  task automatic test_backlog_n_sweep();
    /*verilator no_inline_task*/
    int first[17];
    int count[17];
    for (int n = 1; n <= 16; n++) begin
      reg_write(ADDR_EVENTS_PER_STREAM, n);
      ser_hold = 1;
      first[n] = sb.accepted.size();
      count[n] = 2 * n + 1 + test_rng.below(n);
      sb.gen.push_directed(region_set(3, 0, 192));
      for (int i = 0; i < count[n]; i++)
      sb.gen.push_directed(region_set(1 + test_rng.below(48), test_rng.below(190), 2));
      for (int i = 0; i <= count[n]; i++) send_trigger(i);
      wait_cmds();
      wait_cycles(1500);
      ser_hold = 0;
      drain();
    end
    finish_checks();
    for (int n = 1; n <= 16; n++) begin
      int last = first[n] + count[n];
      int full = 0;
      foreach (sb.stream_first[s]) begin
        int from = sb.stream_first[s];
        int to = from + sb.stream_events[s] - 1;
        if (to < first[n] || from > last || (from <= first[n] && to >= first[n])) continue;
        if (to == last) begin
          if (sb.stream_events[s] > n)
            tb_fail($sformatf(
                    "last backlog stream holds %0d events with N = %0d", sb.stream_events[s], n));
        end else if (sb.stream_events[s] != n) begin
          tb_fail($sformatf(
                  "backlog stream %0d holds %0d events with N = %0d", s, sb.stream_events[s], n));
        end else begin
          full++;
        end
      end
      if (full == 0) tb_fail($sformatf("no complete backlog stream with N = %0d", n));
    end
  endtask

  // EVENTS CUT TO THEIR TAG
  task automatic test_cut_to_tag();
    /*verilator no_inline_task*/
    sby_tb_hit_set hits;
    int index[3];
    int errors = 0;
    int timeouts = 0;
    int delta_errors;
    int delta_timeouts;
    int overflows;
    int kept = 0;
    int injected = 0;
    sby_tb_region_t region;
    reg_write(ADDR_LANES, 2);

    // The only column with hits holds its status answer past the timeout
    send_stalled_trigger(STALL_STATUS, 17, 80, region_set(17, 33, 3), 'hA1, index[0]);
    wait_cycles(300);
    drain();
    stall_kind = STALL_NONE;
    counter_delta(ADDR_COL_TIMEOUTS, timeouts, delta_timeouts);
    counter_delta(ADDR_COL_ERRORS, errors, delta_errors);
    if (delta_timeouts != 1 || delta_errors != 0)
      tb_fail($sformatf(
              "status held on the only column: COL_TIMEOUTS +%0d, COL_ERRORS +%0d",
              delta_timeouts,
              delta_errors
              ));

    // The only column sends its single beat with another ITAGL, then nothing
    index[1] = sb.accepted.size();
    tb_top.u_matrix.first_beat_error_use = index[1];
    tb_top.u_matrix.first_beat_error_ccol = 26;
    sb.gen.push_directed(region_set(26, 140, 1));
    send_trigger('hA2);
    wait_cycles(300);
    drain();
    tb_top.u_matrix.first_beat_error_use = -1;
    counter_delta(ADDR_COL_TIMEOUTS, timeouts, delta_timeouts);
    counter_delta(ADDR_COL_ERRORS, errors, delta_errors);
    if (delta_timeouts != 1 || delta_errors != 1)
      tb_fail($sformatf(
              "bad single beat on the only column: COL_TIMEOUTS +%0d, COL_ERRORS +%0d, expected +1 each",
              delta_timeouts,
              delta_errors
              ));

    // Every region of an event reaches a buffer that is already full
    reg_write(ADDR_EOC_WATERMARK, 0);
    hits = region_set(1, 0, 192);
    merge(hits, region_set(2, 0, 192));
    merge(hits, region_set(3, 0, 192));
    ser_hold = 1;
    index[2] = sb.accepted.size() + 1;
    sb.gen.push_directed(hits);
    send_trigger('hA3);
    sb.gen.push_directed(region_set(4, 20, 6));
    send_trigger('hA4);
    wait_cmds();
    wait_cycles(2500);
    ser_hold = 0;
    drain();
    reg_read(ADDR_EOC_OVERFLOW, overflows);
    reg_write(ADDR_EOC_WATERMARK, 192);

    // Counters clear on a write
    write_expect(ADDR_EOC_OVERFLOW, 'h5A5A, 0);
    write_expect(ADDR_COL_TIMEOUTS, 'h0001, 0);
    write_expect(ADDR_COL_ERRORS, 'h0000, 0);

    sb.gen.occupancy = 1e-4;
    send_triggers(6, 3, 30);
    finish_checks(0);
    for (int e = index[2] - 1; e <= index[2]; e++)
      for (int r = 0; r < sb.event_regions[e]; r++) begin
        sby_dec_get_region(e, r, region.ccol, region.qrow, region.hitmap, region.tot);
        if (region.ccol <= GROUP_CCOLS) kept++;
      end
    injected = 3 * MATRIX_QROWS + 6;
    $display("cut to tag: regions %0d, %0d, %0d; overflow pair kept %0d of %0d, EOC_OVERFLOW %0d",
             sb.event_regions[index[0]], sb.event_regions[index[1]], sb.event_regions[index[2]],
             kept, injected, overflows);
    foreach (index[i])
      if (!sb.event_truncated[index[i]] || sb.event_regions[index[i]] != 0)
        tb_fail($sformatf(
                "event %0d of the test is not its tag and the marker (%0d regions)",
                i,
                sb.event_regions[index[i]]
                ));
    if (overflows != injected - kept)
      tb_fail($sformatf(
              "EOC_OVERFLOW reads %0d, %0d regions were dropped", overflows, injected - kept));
  endtask

  // HIT LIMIT INSIDE ONE CCOL
  task automatic test_hit_limit_ccol();
    /*verilator no_inline_task*/
    sby_tb_hit_set hits;
    sby_tb_region_t regions[$];
    sby_tb_region_t region;
    int index[2];
    int qrows[2] = '{21, 90};
    int limit;
    int truncs;
    reg_write(ADDR_FORMAT, 'h03);
    foreach (index[i]) begin
      hits = region_set(9, 20, 1);
      merge(hits, region_set(9, qrows[i], 1));
      hits.to_regions(regions);
      limit = popcount16(regions[0].hitmap);
      reg_write(ADDR_HIT_LIMIT, limit);
      index[i] = sb.accepted.size();
      sb.gen.push_directed(hits);
      send_trigger('hB1 + i);
      drain();
    end
    reg_write(ADDR_HIT_LIMIT, 0);
    reg_expect(ADDR_HIT_LIMIT_TRUNC, 2, "HIT_LIMIT_TRUNC after two cut events");
    write_expect(ADDR_HIT_LIMIT_TRUNC, 'hFFFF, 0);
    sb.gen.occupancy = 1e-4;
    send_triggers(4, 3, 20);
    finish_checks();
    foreach (index[i]) begin
      if (!sb.event_truncated[index[i]] || sb.event_regions[index[i]] != 1)
        tb_fail($sformatf(
                "hit limit in ccol 9: %0d regions, truncated %0d, expected 1 and 1",
                sb.event_regions[index[i]],
                sb.event_truncated[index[i]]
                ));
      sby_dec_get_region(index[i], 0, region.ccol, region.qrow, region.hitmap, region.tot);
      if (region.ccol != 9 || region.qrow != 20)
        tb_fail($sformatf("hit limit kept ccol %0d qrow %0d", region.ccol, region.qrow));
    end
  endtask

  // COUNTERS CLEARED BY A WRITE
  task automatic test_counter_clear();
    sby_tb_hit_set hits;
    int data;
    int index;

    // TRIG_REFUSED
    ser_hold = 1;
    sb.gen.push_directed(sb.gen.random_hits(1e-2));
    for (int i = 1; i < 64; i++) sb.gen.push_directed(sb.gen.random_hits(1e-4));
    for (int i = 0; i < 65; i++) send_trigger(i);
    wait_cmds();
    wait_cycles(100);
    ser_hold = 0;
    drain();
    reg_expect(ADDR_TRIG_REFUSED, 1, "TRIG_REFUSED with 65 triggers");
    write_expect(ADDR_TRIG_REFUSED, 'h0007, 0);

    // COL_TIMEOUTS
    send_stalled_trigger(STALL_STATUS, 33, 60, region_set(33, 3, 2), 'hC1, index);
    wait_cycles(200);
    drain();
    stall_kind = STALL_NONE;
    reg_expect(ADDR_COL_TIMEOUTS, 1, "COL_TIMEOUTS after a held answer");
    write_expect(ADDR_COL_TIMEOUTS, 'h8000, 0);

    // HIT_LIMIT_TRUNC
    reg_write(ADDR_HIT_LIMIT, 3);
    sb.gen.push_directed(region_set(5, 10, 6));
    send_trigger('hC2);
    drain();
    reg_write(ADDR_HIT_LIMIT, 0);
    reg_expect(ADDR_HIT_LIMIT_TRUNC, 1, "HIT_LIMIT_TRUNC");
    write_expect(ADDR_HIT_LIMIT_TRUNC, 'h0001, 0);

    // EOC_OVERFLOW
    reg_write(ADDR_EOC_WATERMARK, 0);
    hits = region_set(1, 0, 192);
    merge(hits, region_set(2, 0, 192));
    merge(hits, region_set(3, 0, 192));
    ser_hold = 1;
    sb.gen.push_directed(hits);
    send_trigger('hC3);
    wait_cycles(1500);
    ser_hold = 0;
    drain();
    reg_write(ADDR_EOC_WATERMARK, 192);
    reg_read(ADDR_EOC_OVERFLOW, data);
    if (data == 0) tb_fail("576 regions in one group did not overflow its buffer");
    write_expect(ADDR_EOC_OVERFLOW, 'hFFFF, 0);

    // SEU_CORRECTED
    upset_format_copy(5'h15);
    wait_cycles(4);
    reg_expect(ADDR_SEU_CORRECTED, 1, "SEU_CORRECTED after one upset");
    write_expect(ADDR_SEU_CORRECTED, 'h0100, 0);

    sb.gen.occupancy = 1e-4;
    send_triggers(4, 3, 20);
    finish_checks(0);
  endtask

  // BITS ABOVE THE FIELDS
  task automatic test_register_fields();
    /*verilator no_inline_task*/
    write_expect(ADDR_FORMAT, 'hFFE3, 'h0023);
    write_expect(ADDR_LANES, 'h0101, 2);
    write_expect(ADDR_LANES, 'h0100, 2);
    write_expect(ADDR_EVENTS_PER_STREAM, 'h0101, 16);
    write_expect(ADDR_EVENTS_PER_STREAM, 'h0103, 16);
    write_expect(ADDR_EVENTS_PER_STREAM, 'h0020, 16);
    write_expect(ADDR_EVENTS_PER_STREAM, 3, 3);
    write_expect(ADDR_COL_TIMEOUT, 'h0101, 255);
    write_expect(ADDR_COL_TIMEOUT, 'h0100, 255);
    write_expect(ADDR_COL_TIMEOUT, 'hFF02, 255);
    write_expect(ADDR_EOC_WATERMARK, 'h0401, 512);
    write_expect(ADDR_EOC_WATERMARK, 'h8000, 512);
    write_expect(ADDR_EOC_WATERMARK, 'h0200, 512);
    write_expect(ADDR_SERVICE_PERIOD, 'h0100, 255);
    write_expect(ADDR_SERVICE_PERIOD, 'h0101, 255);
    write_expect(ADDR_POWER, 'hFFFE, 0);
    write_expect(ADDR_POWER, 'hFFFF, 1);
    write_expect(ADDR_POWER, 'h0002, 0);
    write_expect(ADDR_SELF_TRIG, 'hFFFE, 'hFF00);
    write_expect(ADDR_SELF_TRIG_DELAY, 0, 4);
    write_expect(ADDR_SELF_TRIG_DELAY, 'hFFFF, 1023);
    write_expect(ADDR_SELF_TRIG_DELAY, 'h0400, 1023);
    write_expect(ADDR_SELF_TRIG_DEAD, 1, 2);
    write_expect(ADDR_SELF_TRIG_DEAD, 'h0100, 255);

    // Traffic in the format taken from 0xFFE3 (timestamps on) and four lanes
    sb.gen.occupancy = 1e-3;
    send_triggers(12, 3, 40);
    drain();

    // Back to the reset values, with bits above the fields again
    write_expect(ADDR_FORMAT, 'hFF02, 'h0002);
    write_expect(ADDR_LANES, 0, 0);
    write_expect(ADDR_EVENTS_PER_STREAM, 16, 16);
    write_expect(ADDR_COL_TIMEOUT, 32, 32);
    write_expect(ADDR_EOC_WATERMARK, 192, 192);
    write_expect(ADDR_SERVICE_PERIOD, 8, 8);
    write_expect(ADDR_POWER, 'h7FF1, 1);
    write_expect(ADDR_SELF_TRIG_DELAY, 128, 128);
    write_expect(ADDR_SELF_TRIG_DEAD, 16, 16);
    send_triggers(6, 3, 40);
    finish_checks();
  endtask

  `include "sby_tb_tests_targets.svh"
  `include "sby_tb_tests_collide.svh"
  `include "sby_tb_tests_meet.svh"
  `include "sby_tb_tests_meet_exact.svh"
  `include "sby_tb_tests_watermark.svh"
  `include "sby_tb_tests_review.svh"
  `include "sby_tb_tests_probe.svh"
  `include "sby_tb_tests_itagl.svh"
  `include "sby_tb_tests_link_patterns.svh"
  `include "sby_tb_tests_link.svh"
  `include "sby_tb_hist.svh"
  `include "sby_tb_tests_hist.svh"
  `include "sby_tb_tests_hist_meet.svh"
  `include "sby_tb_tests_hist_more.svh"
  `include "sby_tb_self_trig.svh"
  `include "sby_tb_tests_st.svh"
  `include "sby_tb_tests_st_more.svh"
  `include "sby_tb_tests_st_audit.svh"
  `include "sby_tb_agg.svh"
  `include "sby_tb_tests_agg.svh"
  `include "sby_tb_tests_agg_review.svh"

  // MAIN
  initial begin
    longint limit;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "empty_event";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if ($value$plusargs("MAX_CYCLES=%d", limit)) max_cycles = limit;
    test_rng = new(seed);
    timing_rng.reseed(seed * 31 + 7);
    sb.gen.rng.reseed(seed * 7919 + 13);

    cmd_reset(8);
    cmd_sync();
    wait_cmds();
    case (test_name)
      "empty_event": test_empty_event();
      "boundary_63": test_boundary_63();
      "full_region": test_full_region();
      "chipid_multiblock": test_chipid_multiblock();
      "burst_64": test_burst_64();
      "regs": test_regs();
      "cmd_errors": test_cmd_errors();
      "reset_mid_traffic": test_reset_mid_traffic();
      "last_column_hit": test_last_column_hit();
      "col_stall": test_col_stall();
      "probe_overlap": test_probe_overlap();
      "clear_mid": test_clear_mid();
      "backlog_n": test_backlog_n();
      "random_occ": test_random_occ();
      "regression": test_regression();
      "format_backlog": test_format_backlog();
      "lane_change": test_lane_change();
      "col_errors": test_col_errors();
      "eoc_overflow": test_eoc_overflow();
      "utilization": test_utilization();
      "power_low_occ": test_power_low_occ();
      "power_high_occ": test_power_high_occ();
      "service_period": test_service_period();
      "counter_race": test_counter_race();
      "refuse_retire": test_refuse_retire();
      "tree_vs_plain": test_tree_vs_plain();
      "upsets": test_upsets();
      "col_errors_burst": test_col_errors_burst();
      "col_timeout_max": test_col_timeout_max();
      "eoc_overflow_oldest": test_eoc_overflow_oldest();
      "eoc_overflow_held": test_eoc_overflow_held();
      "reset_first_cycle": test_reset_first_cycle();
      "reset_short_gate_off": test_reset_short_gate_off();
      "col_answer_errors": test_col_answer_errors();
      "cmd_cut_read": test_cmd_cut_read();
      "backlog_n_sweep": test_backlog_n_sweep();
      "cut_to_tag": test_cut_to_tag();
      "hit_limit_ccol": test_hit_limit_ccol();
      "counter_clear": test_counter_clear();
      "register_fields": test_register_fields();
      default: begin
        bit found;
        run_target_test(test_name, found);
        if (!found) run_collide_test(test_name, found);
        if (!found) run_meet_test(test_name, found);
        if (!found) run_review_test(test_name, found);
        if (!found) run_watermark_test(test_name, found);
        if (!found) run_probe_test(test_name, found);
        if (!found) run_itagl_test(test_name, found);
        if (!found) run_link_pattern_test(test_name, found);
        if (!found) run_link_test(test_name, found);
        if (!found) run_hist_test(test_name, found);
        if (!found) run_hist_meet_test(test_name, found);
        if (!found) run_hist_more_test(test_name, found);
        if (!found) run_st_test(test_name, found);
        if (!found) run_st_more_test(test_name, found);
        if (!found) run_st_audit_test(test_name, found);
        if (!found) run_agg_test(test_name, found);
        if (!found) run_agg_review_test(test_name, found);
        if (!found) tb_fail("unknown test");
      end
    endcase
    $display("TEST %s PASS", test_name);
    $finish;
  end
endmodule
