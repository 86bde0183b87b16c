  // TOT HISTOGRAM HELPERS
  localparam int HIST_STATUS_POLLS = 2000;  // HIST_STATUS reads before BUSY must be low
  localparam int HIST_READ_PASSES = 8;  // passes of hist_read_all before a counter must be in
  localparam int REG_COUNTER_MAX = 'hFFFF;

  int hist_reread_drops = 0;  // reads of the second and later passes that got no block
  int hist_read_passes = 0;  // passes the last hist_read_all needed

  // The model takes the window, CLEAR and HIST_REGIONS writes from the
  // scoreboard when the driver decodes them.
  task automatic hist_set_window(int first);
    /*verilator no_inline_task*/
    reg_write(ADDR_HIST_FIRST, first);
  endtask

  task automatic hist_enable(bit on);
    /*verilator no_inline_task*/
    reg_write(ADDR_HIST_CTRL, on ? HIST_ENABLE : 0);
  endtask

  // ENABLE is written back with the value it holds
  task automatic hist_clear();
    /*verilator no_inline_task*/
    reg_write(ADDR_HIST_CTRL, HIST_CLEAR | (sb.shadow[ADDR_HIST_CTRL] & HIST_ENABLE));
  endtask

  task automatic hist_wait_idle();
    /*verilator no_inline_task*/
    int status;
    for (int poll = 0; poll < HIST_STATUS_POLLS; poll++) begin
      reg_read(ADDR_HIST_STATUS, status);
      if ((status & HIST_BUSY) == 0) return;
    end
    tb_fail($sformatf("HIST_STATUS.BUSY still set after %0d reads", HIST_STATUS_POLLS));
  endtask

  // One read every 4 x (SERVICE_PERIOD + 1) / L cycles is never dropped
  function automatic int hist_drop_free_spacing();
    /*verilator no_inline_task*/
    int lanes = reasm.active_lanes;
    int spacing = (4 * (sb.shadow[ADDR_SERVICE_PERIOD] + 1) + lanes - 1) / lanes;
    return (spacing < 4) ? 4 : spacing;
  endfunction

  // Waits until no read-back block has come for longer than the read-back
  // queue takes to empty behind a data backlog
  task automatic hist_wait_blocks();
    /*verilator no_inline_task*/
    longint quiet = 32 * longint'(sb.shadow[ADDR_SERVICE_PERIOD] + 1) + 200;
    longint start = cycle;
    longint last_change = cycle;
    int seen = sb.hist_sel_seen.size();
    while (cycle - last_change < quiet) begin
      @(negedge i_clk);
      if (sb.hist_sel_seen.size() != seen) begin
        seen = sb.hist_sel_seen.size();
        last_change = cycle;
      end
      if (cycle - start > 2_000_000) tb_fail("HIST_DATA read-back blocks keep coming");
    end
  endtask

  // One write of HIST_ADDR and count reads of HIST_DATA. The reads that get
  // a block step HIST_ADDR, so the blocks must name the counters from first
  // on without a gap.
  task automatic hist_read_pass(int first, int count, int spacing, ref int counts[HIST_COUNTERS],
                                output int got);
    /*verilator no_inline_task*/
    int seen;
    int sel;
    reg_write(ADDR_HIST_ADDR, first);
    seen = sb.hist_sel_seen.size();
    for (int i = 0; i < count; i++) begin
      cmd_read(ADDR_HIST_DATA);
      cmd_idle(spacing - 3);
      while (cmd_symbols.size() > 64) @(negedge i_clk);
    end
    wait_cmds();
    hist_wait_blocks();
    got = sb.hist_sel_seen.size() - seen;
    if (got > count) tb_fail($sformatf("%0d HIST_DATA read-back blocks for %0d reads", got, count));
    for (int k = 0; k < got; k++) begin
      sel = sb.hist_sel_seen[seen+k];
      if (sel != (first + k) % HIST_COUNTERS)
        tb_fail($sformatf(
                "HIST_DATA block %0d of a pass from row %0d bin %0d names row %0d bin %0d, expected row %0d bin %0d",
                k,
                first / HIST_TOT_BINS,
                first % HIST_TOT_BINS,
                sel / HIST_TOT_BINS,
                sel % HIST_TOT_BINS,
                ((first + k) % HIST_COUNTERS) / HIST_TOT_BINS,
                (first + k) % HIST_TOT_BINS
                ));
      if (sb.hist_data_seen[seen+k] > HIST_COUNT_MAX)
        tb_fail($sformatf(
                "HIST_DATA of row %0d bin %0d reads 0x%04h",
                sel / HIST_TOT_BINS,
                sel % HIST_TOT_BINS,
                sb.hist_data_seen[seen+k]
                ));
      counts[sel] = sb.hist_data_seen[seen+k];
    end
  endtask

  // Reads the whole histogram at one read per spacing cycles. The counters
  // whose reads were dropped are read again from HIST_ADDR at the drop-free
  // rate, and READBACK_DROPPED must count every read that got no block.
  task automatic hist_read_all(int spacing, output int counts[HIST_COUNTERS], output int dropped);
    /*verilator no_inline_task*/
    int dropped_before;
    int dropped_after;
    int expected;
    int next;
    int got;
    int address;
    if (spacing < 3) tb_fail($sformatf("HIST_DATA reads %0d cycles apart", spacing));
    foreach (counts[i]) counts[i] = -1;
    reg_read(ADDR_READBACK_DROPPED, dropped_before);
    hist_read_pass(0, HIST_COUNTERS, spacing, counts, got);
    dropped = HIST_COUNTERS - got;
    next = got;
    reg_read(ADDR_HIST_ADDR, address);
    if (address != next % HIST_COUNTERS)
      tb_fail($sformatf(
              "HIST_ADDR reads %0d after %0d HIST_DATA reads of which %0d got a block",
              address,
              HIST_COUNTERS,
              got
              ));

    hist_reread_drops = 0;
    hist_read_passes  = 1;
    while (next < HIST_COUNTERS) begin
      if (hist_read_passes == HIST_READ_PASSES)
        tb_fail($sformatf(
                "%0d counters still unread after %0d passes", HIST_COUNTERS - next, hist_read_passes
                ));
      hist_read_pass(next, HIST_COUNTERS - next, hist_drop_free_spacing(), counts, got);
      hist_reread_drops += HIST_COUNTERS - next - got;
      dropped += HIST_COUNTERS - next - got;
      next += got;
      hist_read_passes++;
    end

    reg_read(ADDR_READBACK_DROPPED, dropped_after);
    expected = dropped_before + dropped;
    if (expected > REG_COUNTER_MAX) expected = REG_COUNTER_MAX;
    if (dropped_after != expected)
      tb_fail($sformatf(
              "READBACK_DROPPED went from %0d to %0d, %0d HIST_DATA reads got no block",
              dropped_before,
              dropped_after,
              dropped
              ));
    sb.allowed_read_drops += dropped;
  endtask

  // Counters first to first + count - 1 that differ from the C histogram,
  // the first limit of them listed
  function automatic int hist_model_mismatches(int counts[HIST_COUNTERS], int first, int count,
                                               int limit, ref string listed);
    /*verilator no_inline_task*/
    int wrong = 0;
    for (int sel = first; sel < first + count; sel++)
      if (counts[sel] != sby_hist_counter(sel)) begin
        if (wrong < limit)
          listed = {
            listed,
            $sformatf(
                " row %0d bin %0d reads %0d, model %0d;",
                sel / HIST_TOT_BINS,
                sel % HIST_TOT_BINS,
                counts[sel],
                sby_hist_counter(
                    sel
                )
            )
          };
        wrong++;
      end
    return wrong;
  endfunction

  // Every counter, HIST_REGIONS and SATURATED against the C histogram
  task automatic hist_check_all(int counts[HIST_COUNTERS], string what);
    /*verilator no_inline_task*/
    int regions;
    int status;
    int mismatches;
    longint total = 0;
    string listed = "";
    mismatches = hist_model_mismatches(counts, 0, HIST_COUNTERS, 16, listed);
    for (int sel = 0; sel < HIST_COUNTERS; sel++) total += longint'(sby_hist_counter(sel));
    reg_read(ADDR_HIST_REGIONS, regions);
    if (regions != sby_hist_regions()) begin
      mismatches++;
      listed = {
        listed, $sformatf(" HIST_REGIONS reads %0d, model %0d;", regions, sby_hist_regions())
      };
    end
    reg_read(ADDR_HIST_STATUS, status);
    if (((status & HIST_SATURATED) != 0) != (sby_hist_saturated() != 0)) begin
      mismatches++;
      listed = {
        listed,
        $sformatf(
            " SATURATED reads %0d, model %0d;", (status & HIST_SATURATED) != 0, sby_hist_saturated()
        )
      };
    end
    if (mismatches != 0)
      tb_fail($sformatf("%s: %0d mismatches with the model:%s", what, mismatches, listed));
    $display(
        "%s: 4096 counters, HIST_REGIONS %0d and SATURATED %0d agree with the model (%0d counts)",
        what, regions, sby_hist_saturated(), total);
  endtask

  // End of a scan: everything decoded, ENABLE cleared, BUSY low, all counters read
  task automatic hist_scan_end(int spacing, string what, output int counts[HIST_COUNTERS],
                               output int dropped);
    /*verilator no_inline_task*/
    drain();
    hist_enable(1'b0);
    hist_model_on = 0;
    hist_wait_idle();
    hist_read_all(spacing, counts, dropped);
    hist_check_all(counts, what);
  endtask
