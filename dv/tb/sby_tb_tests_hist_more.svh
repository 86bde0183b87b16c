  // TOT HISTOGRAM WRITES SWEPT OVER THE COUNTING
  // Idle chip, four lanes, the window of the read pipeline test. Each trial
  // zeroes HIST_REGIONS with ENABLE set, triggers an event of ten regions
  // and three events of region R, and places one command so that it samples,
  // or is first held, in cycle s = start + 3 + offset. A HIST_REGIONS read
  // gives R(s), the regions counted at edges before s. After a HIST_REGIONS
  // write held in s the counter must read T - R(s), since an increment at
  // the write's edge is lost. ENABLE cleared in s leaves the regions handed
  // on before s, a HIST_FIRST write splits them at s between the two
  // windows, and a CLEAR strobe in s leaves those handed on after s. The C
  // model is given the regions that each rule counts. The rows that the
  // sweep reaches are compared with it before every CLEAR, and the whole
  // histogram at the end.
  typedef enum int {
    SWEEP_READ,
    SWEEP_CLEAR,
    SWEEP_REGIONS_WRITE,
    SWEEP_ENABLE_FALL,
    SWEEP_FIRST_WRITE
  } sweep_kind_e;

  localparam int SWEEP_KINDS = 5;
  localparam int SWEEP_FROM = 18;  // the earliest cycle in which a write can be held
  localparam int SWEEP_TO = 160;
  localparam int SWEEP_SETTLED = 4;  // offsets with every region counted that end the sweep
  localparam int SWEEP_ATTEMPTS = 4;
  localparam int SWEEP_LEAD = 10;
  localparam int SWEEP_REGIONS = SWEEP_LEAD + PIPE_REPEATS;
  localparam int SWEEP_NEW_FIRST = (PIPE_CCOL - 1) * MATRIX_QROWS + 15;  // drops lead qrows 2 to 14
  localparam int SWEEP_ROW_FROM = (PIPE_CCOL - 1) * MATRIX_QROWS + 20 - SWEEP_NEW_FIRST;
  localparam int SWEEP_ROW_TO = PIPE_ROW;  // rows that a region of the sweep can reach

  sby_tb_hit_set sweep_lead;
  longint sweep_reference[$];  // hand-on cycles of the first trial, from its start

  function automatic void sweep_hand_ons(int from_slot, longint start, ref longint seen[$]);
    /*verilator no_inline_task*/
    seen.delete();
    for (int i = from_slot; i < sent_slots.size(); i++)
    if (sent_slots[i].has_region) seen.push_back(sent_slots[i].cycle - start);
  endfunction

  // The hand-ons must repeat those of the first trial, all of them for a
  // read or a HIST_REGIONS write and those before s for the other commands
  function automatic bit sweep_repeats(ref longint seen[$], input longint limit, input bit whole);
    /*verilator no_inline_task*/
    longint mine  [$];
    longint theirs[$];
    foreach (seen[i]) if (whole || seen[i] < limit) mine.push_back(seen[i]);
    foreach (sweep_reference[i])
    if (whole || sweep_reference[i] < limit) theirs.push_back(sweep_reference[i]);
    if (mine.size() != theirs.size()) return 0;
    foreach (mine[i]) if (mine[i] != theirs[i]) return 0;
    return 1;
  endfunction

  function automatic int sweep_handed(int from_slot, longint from, longint to);
    /*verilator no_inline_task*/
    int count = 0;
    for (int i = from_slot; i < sent_slots.size(); i++)
    if (sent_slots[i].has_region && sent_slots[i].cycle >= from && sent_slots[i].cycle <= to)
      count++;
    return count;
  endfunction

  task automatic sweep_trial(sweep_kind_e kind, int offset, output int final_count,
                             output int read_count, output bit repeated, output int from_slot,
                             output longint start);
    /*verilator no_inline_task*/
    longint seen[$];
    longint held;
    int id = -1;

    // Idle state
    wait_quiet(40);
    hist_wait_idle();
    if (sb.shadow[ADDR_HIST_FIRST] != PIPE_FIRST) reg_write(ADDR_HIST_FIRST, PIPE_FIRST);
    if (sb.shadow[ADDR_HIST_CTRL] != HIST_ENABLE) reg_write(ADDR_HIST_CTRL, HIST_ENABLE);
    reg_write(ADDR_HIST_REGIONS, 0);
    wait_cycles(8);

    // Triggers and the command
    from_slot = sent_slots.size();
    histogram_align_phase(start);
    sb.gen.push_directed(sweep_lead);
    send_trigger('hB0);
    for (int i = 0; i < PIPE_REPEATS; i++) begin
      sb.gen.push_directed(histogram_pipe_region());
      send_trigger('hB1 + i);
    end
    held = start + 3 + longint'(offset);
    if (kind == SWEEP_READ) begin
      cmd_idle(offset - 13);
      id = sb.next_read_id;
      cmd_read(ADDR_HIST_REGIONS);
    end else begin
      cmd_idle(offset - 18);
      case (kind)
        SWEEP_REGIONS_WRITE: cmd_write(ADDR_HIST_REGIONS, 'h5A5A);
        SWEEP_ENABLE_FALL: cmd_write(ADDR_HIST_CTRL, 0);
        SWEEP_FIRST_WRITE: cmd_write(ADDR_HIST_FIRST, SWEEP_NEW_FIRST);
        default: cmd_write(ADDR_HIST_CTRL, HIST_CLEAR | HIST_ENABLE);
      endcase
    end
    wait_cmds();

    if (kind == SWEEP_READ && sb.read_cmd_cycle[id] + 1 != held)
      tb_fail($sformatf(
              "the sweep's read sampled in cycle %0d, the trial needs %0d",
              sb.read_cmd_cycle[id] + 1,
              held
              ));
    if ((kind == SWEEP_ENABLE_FALL || kind == SWEEP_CLEAR) && histogram_ctrl_writes[$].held != held)
      tb_fail($sformatf(
              "the sweep's HIST_CTRL write is held from cycle %0d, the trial needs %0d",
              histogram_ctrl_writes[$].held,
              held
              ));
    if (kind == SWEEP_FIRST_WRITE && histogram_first_writes[$].held != held)
      tb_fail($sformatf(
              "the sweep's HIST_FIRST write is held from cycle %0d, the trial needs %0d",
              histogram_first_writes[$].held,
              held
              ));

    // Everything counted. BUSY is low between the end of a walk and the
    // first beat after it, so the trial first waits for all its regions.
    while (sweep_handed(
        from_slot, start, cycle
    ) < SWEEP_REGIONS) begin
      @(negedge i_clk);
      if (cycle - start > 5000)
        tb_fail($sformatf(
                "offset %0d, %s: only %0d regions handed on",
                offset,
                kind.name(),
                sweep_handed(
                    from_slot, start, cycle
                )
                ));
    end
    wait_quiet(40);
    hist_wait_idle();
    reg_read(ADDR_HIST_REGIONS, final_count);
    read_count = -1;
    if (id >= 0) begin
      histogram_wait_read(id, "the HIST_REGIONS read of the sweep");
      read_count = sb.read_value[id];
    end

    sweep_hand_ons(from_slot, start, seen);
    if (sweep_reference.size() == 0) sweep_reference = seen;
    repeated = sweep_repeats(seen, 3 + longint'(offset),
                             kind == SWEEP_READ || kind == SWEEP_REGIONS_WRITE);
  endtask

  // Feeds the C model with the regions that the trial's rule counts and
  // returns their number
  function automatic int sweep_counted(sweep_kind_e kind, int from_slot, longint held);
    /*verilator no_inline_task*/
    sby_tb_region_t region;
    longint at;
    int first;
    int count = 0;
    bit counted;
    if (kind == SWEEP_CLEAR) sby_hist_clear();
    for (int i = from_slot; i < sent_slots.size(); i++) begin
      if (!sent_slots[i].has_region) continue;
      at = sent_slots[i].cycle;
      case (kind)
        SWEEP_ENABLE_FALL: counted = at < held;
        SWEEP_CLEAR: counted = at > held;
        default: counted = 1;
      endcase
      if (!counted) continue;
      first = (kind == SWEEP_FIRST_WRITE && at >= held) ? SWEEP_NEW_FIRST : PIPE_FIRST;
      if (!histogram_injected(
              sent_slots[i].event_index, sent_slots[i].ccol, sent_slots[i].qrow, region
          ))
        tb_fail($sformatf(
                "the builder handed on ccol %0d qrow %0d of event %0d, which was not injected",
                sent_slots[i].ccol,
                sent_slots[i].qrow,
                sent_slots[i].event_index
                ));
      void'(sby_hist_set_first(first));
      if (sby_hist_count(region.ccol, region.qrow, region.hitmap, region.tot) >= 0) count++;
    end
    void'(sby_hist_set_first(sb.shadow[ADDR_HIST_FIRST]));
    return count;
  endfunction

  // A disagreement is listed with the trial's hand-ons and the sweep goes
  // on, so that every offset and command it affects is seen
  int sweep_failures = 0;

  function automatic void sweep_mismatch(string text, int from_slot, longint held);
    /*verilator no_inline_task*/
    string cycles = "";
    for (int i = from_slot; i < sent_slots.size(); i++)
    if (sent_slots[i].has_region) cycles = {cycles, $sformatf(" %0d", sent_slots[i].cycle - held)};
    $display("sweep mismatch: %s (regions handed on at s +%s)", text, cycles);
    sweep_failures++;
  endfunction

  // First slot of any kind handed on after a cycle, -1 if none
  function automatic longint sweep_next_slot(int from_slot, longint after);
    /*verilator no_inline_task*/
    for (int i = from_slot; i < sent_slots.size(); i++)
    if (sent_slots[i].cycle > after) return sent_slots[i].cycle;
    return -1;
  endfunction

  // The rows that the sweep can reach against the C model
  task automatic sweep_check_rows(string what);
    /*verilator no_inline_task*/
    int counts[HIST_COUNTERS];
    int first = SWEEP_ROW_FROM * HIST_TOT_BINS;
    int count = (SWEEP_ROW_TO - SWEEP_ROW_FROM + 1) * HIST_TOT_BINS;
    int got;
    int wrong;
    string listed = "";
    hist_read_pass(first, count, 3, counts, got);
    if (got != count)
      tb_fail($sformatf("%s: %0d of %0d HIST_DATA reads on four lanes got a block", what, got, count
              ));
    wrong = hist_model_mismatches(counts, first, count, 6, listed);
    if (wrong != 0) begin
      $display("sweep mismatch: %s: %0d counters differ from the model:%s", what, wrong, listed);
      sweep_failures++;
    end
  endtask

  task automatic test_hist_write_sweep();
    /*verilator no_inline_task*/
    histogram_counts_t counts;
    int qrows[] = '{2, 5, 9, 14, 20, 27, 33, 41, 48, 56};
    int reads[int];
    int results[int][SWEEP_KINDS];
    int final_count;
    int read_count;
    int counted;
    int expected;
    int from_slot;
    int retries = 0;
    int settled = 0;
    int write_meets = 0;
    int enable_in_flight = 0;
    int clear_in_flight = 0;
    int first_splits = 0;
    int last_offset = SWEEP_FROM;
    bit repeated;
    longint start;
    longint held;
    longint next_slot;
    sweep_kind_e kind;
    string pattern = "";

`ifdef SBY_NETLIST
    tb_fail(
        "the hand-on cycles need the builder's output handshake, which the netlist does not keep");
`endif
    hist_wait_idle();
    reg_write(ADDR_LANES, 2);
    sb.gen.push_empty(1);
    send_trigger('hAF);
    drain();
    sweep_lead = new();
    foreach (qrows[i])
      sweep_lead.add_region(PIPE_CCOL, qrows[i], 1 + test_rng.below('hFFFF), {
                            test_rng.next(), test_rng.next()});
    reg_write(ADDR_HIST_FIRST, PIPE_FIRST);
    hist_clear();
    hist_wait_idle();
    histogram_watch_start();

    // SWEEP
    for (int offset = SWEEP_FROM; offset <= SWEEP_TO && settled < SWEEP_SETTLED; offset++) begin
      for (int k = 0; k < SWEEP_KINDS; k++) begin
        kind = sweep_kind_e'(k);
        if (kind == SWEEP_CLEAR)
          sweep_check_rows(
              $sformatf(
              "rows %0d to %0d before the CLEAR at offset %0d", SWEEP_ROW_FROM, SWEEP_ROW_TO, offset
              ));
        repeated = 0;
        for (int attempt = 0; attempt < SWEEP_ATTEMPTS && !repeated; attempt++) begin
          sweep_trial(kind, offset, final_count, read_count, repeated, from_slot, start);
          held = start + 3 + longint'(offset);
          counted = sweep_counted(kind, from_slot, held);
          if (!repeated) retries++;

          // Checks that need no other trial
          if ((kind == SWEEP_READ || kind == SWEEP_REGIONS_WRITE) && counted != SWEEP_REGIONS)
            tb_fail($sformatf(
                    "offset %0d: %0d regions of the window handed on, %0d sent",
                    offset,
                    counted,
                    SWEEP_REGIONS
                    ));
          if (kind == SWEEP_READ && final_count != SWEEP_REGIONS)
            tb_fail($sformatf(
                    "offset %0d: HIST_REGIONS reads %0d after a trial of %0d regions",
                    offset,
                    final_count,
                    SWEEP_REGIONS
                    ));
          if (kind == SWEEP_READ && (read_count < 0 || read_count > SWEEP_REGIONS))
            tb_fail($sformatf(
                    "offset %0d: HIST_REGIONS read in the trial gives %0d", offset, read_count));
          if ((kind == SWEEP_ENABLE_FALL || kind == SWEEP_FIRST_WRITE || kind == SWEEP_CLEAR) &&
              final_count != counted) begin
            sweep_mismatch($sformatf(
                           "offset %0d, %s: HIST_REGIONS reads %0d, the regions handed on give %0d",
                           offset,
                           kind.name(),
                           final_count,
                           counted
                           ), from_slot, held);
            if (kind == SWEEP_CLEAR) begin
              sweep_check_rows($sformatf(
                               "rows %0d to %0d after the CLEAR at offset %0d",
                               SWEEP_ROW_FROM,
                               SWEEP_ROW_TO,
                               offset
                               ));
            end
          end
          if (kind == SWEEP_CLEAR) begin
            next_slot = sweep_next_slot(from_slot, held);
            if (next_slot >= 0 && next_slot <= held + HISTOGRAM_WALK)
              sweep_mismatch($sformatf(
                             "offset %0d: a beat was handed on %0d cycles after the clear strobe",
                             offset,
                             next_slot - held
                             ), from_slot, held);
          end
        end
        if (!repeated)
          tb_fail($sformatf(
                  "%0d trials of %s at offset %0d handed their regions on in other cycles than the first",
                  SWEEP_ATTEMPTS,
                  kind.name(),
                  offset
                  ));
        results[offset][k] = final_count;

        // Checks against the read at the same offset
        case (kind)
          SWEEP_READ: reads[offset] = read_count;
          SWEEP_REGIONS_WRITE: begin
            expected = SWEEP_REGIONS - reads[offset];
            if (final_count != expected)
              sweep_mismatch($sformatf(
                             "offset %0d: HIST_REGIONS reads %0d after a write held in s, R(s) is %0d, so %0d expected",
                             offset,
                             final_count,
                             reads[offset],
                             expected
                             ), from_slot, held);
            if (reads.exists(offset - 1) && reads[offset] > reads[offset-1]) write_meets++;
          end
          SWEEP_ENABLE_FALL: if (final_count > reads[offset]) enable_in_flight++;
          SWEEP_FIRST_WRITE:
          if (sweep_handed(
                  from_slot, start, held - 1
              ) > 0 && sweep_handed(
                  from_slot, held, held + 1000
              ) > 0)
            first_splits++;
          default: if (sweep_handed(from_slot, start, held) > reads[offset]) clear_in_flight++;
        endcase
      end
      results[offset][SWEEP_READ] = reads[offset];
      if (reads[offset] == SWEEP_REGIONS) settled++;
      else settled = 0;
      last_offset = offset;
    end

    foreach (results[o])
      if ((o - SWEEP_FROM) % 6 == 0)
        pattern = {
          pattern,
          $sformatf(
              " %0d:%0d/%0d/%0d/%0d/%0d",
              o,
              results[o][0],
              results[o][1],
              results[o][2],
              results[o][3],
              results[o][4]
          )
        };
    $display(
        "sweep, offset:R/after CLEAR/after a HIST_REGIONS write/after ENABLE clear/after a HIST_FIRST write:%s",
        pattern);
    $display(
        "offsets %0d to %0d: %0d writes on an increment, %0d ENABLE falls and %0d CLEARs with regions in flight, %0d HIST_FIRST writes between hand-ons, %0d trials run again",
        SWEEP_FROM, last_offset, write_meets, enable_in_flight, clear_in_flight, first_splits,
        retries);
    if (reads[SWEEP_FROM] == SWEEP_REGIONS || settled < SWEEP_SETTLED)
      tb_fail($sformatf(
              "the sweep does not span the counting: R is %0d at offset %0d and %0d at offset %0d",
              reads[SWEEP_FROM],
              SWEEP_FROM,
              reads[last_offset],
              last_offset
              ));
    if (write_meets == 0) tb_fail("no HIST_REGIONS write was held right after an increment");
    if (enable_in_flight == 0) tb_fail("no ENABLE fall met regions taken and not yet counted");
    if (clear_in_flight == 0) tb_fail("no CLEAR met regions taken and not yet counted");
    if (first_splits == 0) tb_fail("no HIST_FIRST write landed between hand-ons");

    // Whole histogram against the C model
    drain();
    hist_enable(1'b0);
    hist_wait_idle();
    reg_write(ADDR_HIST_REGIONS, 0);
    histogram_read_all(counts, "after the sweep");
    hist_check_all(counts, "after the sweep");
    finish_checks();
    histogram_check_watch();
    if (sweep_failures != 0)
      tb_fail($sformatf(
              "%0d trials of the sweep disagree with the rules, listed above", sweep_failures));
  endtask

  // HIST_DATA READS DROPPED DURING A SCAN
  // One lane, a dense scan whose data blocks wait in the back end, and six
  // HIST_DATA reads after every trigger. The read-back blocks go one per
  // SERVICE_PERIOD data blocks, so most reads find the queue full. The reads
  // start once the builder hands on and end before it stops. Every block
  // must name the counter that follows the last one named, READBACK_DROPPED
  // must count the rest, and the counting must be left as the model gives it.
  localparam int DROP_TRIGGERS = 30;
  localparam int DROP_READS = 6;  // HIST_DATA reads after each trigger

  task automatic test_hist_read_drops_scan();
    /*verilator no_inline_task*/
    histogram_counts_t counts;
    int first_event;
    int first_sel = test_rng.below(HIST_COUNTERS);
    int mark;
    int first_id;
    int reads = DROP_TRIGGERS * DROP_READS;
    int got;
    int sel;
    int dropped;
    int delta;
    longint first_sampled;
    longint last_sampled;
    longint first_hand_on = -1;
    longint last_hand_on = -1;

`ifdef SBY_NETLIST
    tb_fail(
        "the hand-on cycles need the builder's output handshake, which the netlist does not keep");
`endif
    hist_wait_idle();
    reg_write(ADDR_LANES, 0);
    first_event = sb.accepted.size();
    histogram_scan_begin(DENSE_FIRST);
    reg_write(ADDR_HIST_ADDR, first_sel);
    reg_read(ADDR_READBACK_DROPPED, dropped);

    // Reads between triggers, the builder busy on both sides
    histogram_dense_triggers(8, 3, 6);
    histogram_wait_handing_on();
    mark = sb.hist_sel_seen.size();
    first_id = sb.next_read_id;
    for (int i = 0; i < DROP_TRIGGERS; i++) begin
      sb.gen.push_directed(histogram_dense_event());
      send_trigger(test_rng.below(256));
      for (int r = 0; r < DROP_READS; r++) cmd_read(ADDR_HIST_DATA);
      histogram_wait_symbols(30);
    end
    histogram_dense_triggers(8, 3, 6);
    drain();
    first_sampled = sb.read_cmd_cycle[first_id] + 1;
    last_sampled  = sb.read_cmd_cycle[first_id+reads-1] + 1;
    foreach (sent_slots[i])
      if (sent_slots[i].has_region) begin
        if (first_hand_on < 0) first_hand_on = sent_slots[i].cycle;
        last_hand_on = sent_slots[i].cycle;
      end
    if (first_hand_on < 0 || first_hand_on >= first_sampled || last_hand_on <= last_sampled)
      tb_fail($sformatf(
              "the reads sampled in cycles %0d to %0d, the builder handed on from %0d to %0d",
              first_sampled,
              last_sampled,
              first_hand_on,
              last_hand_on
              ));

    // Blocks, steps and drops
    got = sb.hist_sel_seen.size() - mark;
    if (got > reads) tb_fail($sformatf("%0d HIST_DATA blocks for %0d reads", got, reads));
    for (int k = 0; k < got; k++) begin
      sel = sb.hist_sel_seen[mark+k];
      if (sel != (first_sel + k) % HIST_COUNTERS)
        tb_fail($sformatf(
                "HIST_DATA block %0d during the scan names row %0d bin %0d, expected row %0d bin %0d",
                k,
                sel / HIST_TOT_BINS,
                sel % HIST_TOT_BINS,
                ((first_sel + k) % HIST_COUNTERS) / HIST_TOT_BINS,
                (first_sel + k) % HIST_TOT_BINS
                ));
    end
    counter_delta(ADDR_READBACK_DROPPED, dropped, delta);
    $display("HIST_DATA reads during a scan on one lane: %0d of %0d got a block, %0d dropped", got,
             reads, delta);
    if (delta != reads - got)
      tb_fail($sformatf(
              "READBACK_DROPPED +%0d, %0d HIST_DATA reads got no block", delta, reads - got));
    if (got == reads) tb_fail("no HIST_DATA read was dropped during the scan");
    if (got == 0) tb_fail("no HIST_DATA read got a block during the scan");
    sb.allowed_read_drops += reads - got;
    reg_expect(ADDR_HIST_ADDR, (first_sel + got) % HIST_COUNTERS,
               "after the reads during the scan");

    // Counting left whole
    histogram_scan_end(counts, "HIST_DATA reads dropped during a scan");
    for (int k = 0; k < got; k++) begin
      sel = sb.hist_sel_seen[mark+k];
      if (sb.hist_data_seen[mark+k] > counts[sel])
        tb_fail($sformatf(
                "HIST_DATA of row %0d bin %0d read %0d during the scan, %0d at its end",
                sel / HIST_TOT_BINS,
                sel % HIST_TOT_BINS,
                sb.hist_data_seen[mark+k],
                counts[sel]
                ));
    end
    finish_checks();
    histogram_after_finish(counts, first_event, DENSE_FIRST,
                           "HIST_DATA reads dropped during a scan");
  endtask

  // WRITES AS THE FIRST COMMANDS AFTER A RESET
  // Sync in the first cycle e after the reset, then the writes and reads at
  // once, with dense triggers right behind them. The walk after reset writes
  // rows in e to e + 255, and a CLEAR inside it adds nothing, so the first
  // beat goes to the histogram in exactly e + 256. The C model starts from
  // the reset, and the scan must match it and the decoded streams.
  task automatic hist_reset_round(int cycles, bit with_clear, string what);
    /*verilator no_inline_task*/
    histogram_counts_t counts;
    longint start;
    longint first_cycle;
    longint first_slot;
    int sel = test_rng.below(HIST_COUNTERS);
    int id;
    int expected[$];

    align_commands(start);
    cmd_reset(cycles);
    cmd_sync();
    first_cycle = start + longint'(cycles) + 1;
    if (with_clear) begin
      cmd_write(ADDR_HIST_CTRL, HIST_CLEAR | HIST_ENABLE);
      cmd_write(ADDR_HIST_FIRST, DENSE_FIRST);
      cmd_read(ADDR_HIST_STATUS);
      cmd_read(ADDR_HIST_CTRL);
      expected = '{HIST_BUSY, HIST_ENABLE};
    end else begin
      cmd_write(ADDR_HIST_ADDR, sel);
      cmd_read(ADDR_HIST_DATA);
      cmd_write(ADDR_HIST_FIRST, DENSE_FIRST);
      cmd_write(ADDR_HIST_CTRL, HIST_ENABLE);
      cmd_read(ADDR_HIST_ADDR);
      cmd_read(ADDR_HIST_STATUS);
      expected = '{0, (sel + 1) % HIST_COUNTERS, HIST_BUSY};
    end

    // The new epoch has started before the first read is decoded
    while (cycle < first_cycle + 1) @(negedge i_clk);
    id = sb.next_read_id;
    hist_model_on = 1;
    histogram_watch_start();
    histogram_dense_triggers(12, 3, 6);
    drain();

    histogram_wait_read(id + expected.size() - 1, "the reads after the reset");
    foreach (expected[i])
      if (sb.read_value[id+i] != expected[i])
        tb_fail($sformatf(
                "%s: read %0d after the reset gives 0x%04h, expected 0x%04h",
                what,
                i,
                sb.read_value[id+i],
                expected[i]
                ));
    if (!with_clear && sb.read_sel[id] != sel)
      tb_fail($sformatf(
              "%s: the HIST_DATA read in the walk carries row and bin 0x%03h, HIST_ADDR 0x%03h",
              what,
              sb.read_sel[id],
              sel
              ));
    if (sb.read_cmd_cycle[id] + 1 >= first_cycle + HISTOGRAM_WALK)
      tb_fail($sformatf("%s: the first read sampled after the walk", what));

    first_slot = sent_slots.size() > 0 ? sent_slots[0].cycle : -1;
    $display("%s: first beat handed on %0d cycles after the reset", what, first_slot - first_cycle);
    if (first_slot != first_cycle + HISTOGRAM_WALK)
      tb_fail($sformatf(
              "%s: the first beat was handed on %0d cycles after the reset, expected %0d (the cycle after the walk)",
              what,
              first_slot - first_cycle,
              HISTOGRAM_WALK
              ));

    hist_enable(1'b0);
    hist_model_on = 0;
    hist_wait_idle();
    histogram_read_all(counts, what);
    hist_check_all(counts, what);
    if (histogram_total(counts) == 0) tb_fail($sformatf("%s: nothing counted", what));
    finish_checks();
    histogram_after_finish(counts, 0, DENSE_FIRST, what);
  endtask

  task automatic test_hist_reset_first_write();
    /*verilator no_inline_task*/
`ifdef SBY_NETLIST
    tb_fail(
        "the hand-on cycles need the builder's output handshake, which the netlist does not keep");
`endif
    // Reset of one cycle while the builder hands on
    hist_wait_idle();
    histogram_scan_begin(DENSE_FIRST);
    histogram_dense_triggers(10, 3, 6);
    histogram_wait_handing_on();
    hist_reset_round(1, 1'b1, "CLEAR with ENABLE first after a reset in mid-scan");

    // Reset of three cycles in the walk of a clear
    hist_clear();
    wait_cycles(60);
    reg_expect(ADDR_HIST_STATUS, HIST_BUSY, "during the walk of the clear");
    hist_reset_round(3, 1'b0, "HIST_ADDR write first after a reset in mid-walk");
  endtask

  task automatic run_hist_more_test(string name, output bit found);
    /*verilator no_inline_task*/
    found = 1;
    case (name)
      "hist_write_sweep": test_hist_write_sweep();
      "hist_read_drops_scan": test_hist_read_drops_scan();
      "hist_reset_first_write": test_hist_reset_first_write();
      default: found = 0;
    endcase
  endtask
