  // TOT HISTOGRAM REGISTERS AND MEETINGS
  localparam int ADDR_HISTOGRAM_CTRL = int'(sby_pkg::REG_HIST_CTRL);
  localparam int ADDR_HISTOGRAM_FIRST = int'(sby_pkg::REG_HIST_FIRST);
  localparam int ADDR_HISTOGRAM_ADDR = int'(sby_pkg::REG_HIST_ADDR);
  localparam int ADDR_HISTOGRAM_DATA = int'(sby_pkg::REG_HIST_DATA);
  localparam int ADDR_HISTOGRAM_STATUS = int'(sby_pkg::REG_HIST_STATUS);
  localparam int ADDR_HISTOGRAM_REGIONS = int'(sby_pkg::REG_HIST_REGIONS);
  localparam int HISTOGRAM_ENABLE = 1 << sby_pkg::HIST_CTRL_ENABLE_BIT;
  localparam int HISTOGRAM_CLEAR = 1 << sby_pkg::HIST_CTRL_CLEAR_BIT;
  localparam int HISTOGRAM_BUSY = 1 << sby_pkg::HIST_STATUS_BUSY_BIT;
  localparam int HISTOGRAM_SATURATED = 1 << sby_pkg::HIST_STATUS_SATURATED_BIT;
  localparam int HISTOGRAM_ROWS = 256;
  localparam int HISTOGRAM_BINS = 16;
  localparam int HISTOGRAM_COUNTERS = HISTOGRAM_ROWS * HISTOGRAM_BINS;
  localparam int HISTOGRAM_MAX = 4095;
  localparam int HISTOGRAM_FIRST_MAX = 8960;
  localparam longint HISTOGRAM_WALK = 256;  // cycles, one row per cycle
  localparam int HISTOGRAM_READ_SPACING = 4;  // never dropped on one lane with no data waiting

  typedef int histogram_counts_t[HISTOGRAM_COUNTERS];

  typedef struct {
    longint held;  // first cycle in which the register holds the value
    int value;
  } histogram_write_t;

  typedef struct {
    longint first;  // cycle in which the lane starts to present it
    int lane;
    bit [63:0] data;
  } histogram_block_t;

  typedef struct {
    int number;  // (ccol - 1) x 192 + qrow
    int hitmap;
    bit [63:0] tot;
  } histogram_region_t;

  // PORT RECORD
  // HIST_CTRL writes as written, HIST_FIRST writes as stored, both from the
  // first cycle in which the register holds them, since the last reset.
  histogram_write_t histogram_ctrl_writes[$];
  histogram_write_t histogram_first_writes[$];
  longint histogram_epoch_start = 0;  // first cycle after the last reset
  bit histogram_cmd_locked = 0;
  int histogram_cmd_needed = 0;
  byte histogram_cmd_header;
  int histogram_cmd_value;
  histogram_block_t histogram_readbacks[$];  // read-back blocks, once each
  bit histogram_presenting[LANE_PORTS];
  bit histogram_branch_watch = 0;
  bit histogram_branch_on[longint];  // the histogram's clock branch, per cycle while watched

  function automatic int histogram_clamp_first(int data);
    return ((data & 'hFFFF) > HISTOGRAM_FIRST_MAX) ? HISTOGRAM_FIRST_MAX : data & 'hFFFF;
  endfunction

  function automatic void histogram_command();
    logic [7:0] symbol = tb_top.cmd;
    histogram_write_t entry;
    int address;
    if (!tb_top.rst_n) begin
      histogram_cmd_locked = 0;
      histogram_cmd_needed = 0;
      histogram_ctrl_writes.delete();
      histogram_first_writes.delete();
      histogram_epoch_start = cycle + 1;
    end else if (!histogram_cmd_locked) begin
      histogram_cmd_locked = (symbol == SYMBOL_SYNC);
    end else if (histogram_cmd_needed == 0) begin
      histogram_cmd_header = symbol;
      histogram_cmd_value  = 0;
      case (symbol)
        SYMBOL_TRIGGER, SYMBOL_READ: histogram_cmd_needed = 2;
        SYMBOL_WRITE: histogram_cmd_needed = 6;
        SYMBOL_IDLE, SYMBOL_SYNC, SYMBOL_CLEAR: ;
        default: histogram_cmd_locked = 0;
      endcase
    end else if (symbol[7:4] == 4'h4) begin
      histogram_cmd_value = (histogram_cmd_value << 4) | int'(symbol[3:0]);
      histogram_cmd_needed--;
      if (histogram_cmd_needed == 0 && histogram_cmd_header == SYMBOL_WRITE) begin
        address = (histogram_cmd_value >> 16) & 'hFF;
        entry.held = cycle + 2;
        entry.value = histogram_cmd_value & 'hFFFF;
        if (address == ADDR_HISTOGRAM_CTRL) histogram_ctrl_writes.push_back(entry);
        if (address == ADDR_HISTOGRAM_FIRST) begin
          entry.value = histogram_clamp_first(entry.value);
          histogram_first_writes.push_back(entry);
        end
      end
    end else begin
      histogram_cmd_needed = 0;
      histogram_cmd_locked = (symbol == SYMBOL_SYNC);
    end
  endfunction

  always @(posedge tb_top.smp) begin
    histogram_block_t entry;
    histogram_command();
    for (int l = 0; l < LANE_PORTS; l++) begin
      if (tb_top.rst_n && tb_top.lane_valid[l] && tb_top.lane_ctrl[l] &&
          tb_top.lane_data[l][63:56] == 8'(BLOCK_READBACK)) begin
        if (!histogram_presenting[l]) begin
          entry.first = cycle;
          entry.lane  = l;
          entry.data  = tb_top.lane_data[l];
          histogram_readbacks.push_back(entry);
        end
        histogram_presenting[l] = !tb_top.lane_ready[l];
      end else begin
        histogram_presenting[l] = 1'b0;
      end
    end
`ifndef SBY_NETLIST
    if (histogram_branch_watch) histogram_branch_on[cycle] = branch_enabled(sby_pkg::BR_HIST);
`endif
  end

  // MODEL FROM THE SPECIFICATION
  // A region handed on by the builder in cycle k is counted when ENABLE is
  // held in k and its number lies in the window held in k. A clear strobe in
  // cycle c erases every region handed on up to and including c.
  function automatic bit histogram_enabled_at(longint at);
    /*verilator no_inline_task*/
    bit enabled = 0;
    foreach (histogram_ctrl_writes[i])
    if (histogram_ctrl_writes[i].held <= at)
      enabled = (histogram_ctrl_writes[i].value & HISTOGRAM_ENABLE) != 0;
    return enabled;
  endfunction

  function automatic int histogram_first_at(longint at);
    /*verilator no_inline_task*/
    int first = 0;
    foreach (histogram_first_writes[i])
    if (histogram_first_writes[i].held <= at) first = histogram_first_writes[i].value;
    return first;
  endfunction

  function automatic bit histogram_erased(longint at);
    /*verilator no_inline_task*/
    foreach (histogram_ctrl_writes[i])
    if ((histogram_ctrl_writes[i].value & HISTOGRAM_CLEAR) != 0 && histogram_ctrl_writes[i].held >= at)
      return 1;
    return 0;
  endfunction

  function automatic void histogram_zero(ref histogram_counts_t counts);
    /*verilator no_inline_task*/
    foreach (counts[i]) counts[i] = 0;
  endfunction

  // One region adds, to the counter of each bin, its hit pixels of that ToT
  function automatic void histogram_add(ref histogram_counts_t counts, input int row,
                                        input int hitmap, input bit [63:0] tot, ref bit saturated);
    /*verilator no_inline_task*/
    int added [HISTOGRAM_BINS];
    int index;
    foreach (added[b]) added[b] = 0;
    for (int p = 0; p < 16; p++) if (hitmap[p]) added[tot[4*p+:4]]++;
    for (int b = 0; b < HISTOGRAM_BINS; b++) begin
      if (added[b] == 0) continue;
      index = row * HISTOGRAM_BINS + b;
      counts[index] += added[b];
      if (counts[index] >= HISTOGRAM_MAX) begin
        counts[index] = HISTOGRAM_MAX;
        saturated = 1;
      end
    end
  endfunction

  function automatic int histogram_number(int ccol, int qrow);
    /*verilator no_inline_task*/
    return (ccol - 1) * MATRIX_QROWS + qrow;
  endfunction

  // The hit map and ToT that were injected for a region of an accepted trigger
  function automatic bit histogram_injected(int index, int ccol, int qrow,
                                            output sby_tb_region_t region);
    /*verilator no_inline_task*/
    if (index < 0 || index >= sb.accepted.size()) return 0;
    foreach (sb.accepted[index].regions[i])
    if (sb.accepted[index].regions[i].ccol == ccol && sb.accepted[index].regions[i].qrow == qrow)
      begin
      region = sb.accepted[index].regions[i];
      return 1;
    end
    return 0;
  endfunction

  // BUILDER OUTPUT
  // Which cycle the builder hands a region on in is not seen at the ports.
  // The tests read the builder's output handshake, as the clear test does,
  // and check that the regions handed on are the decoded ones, in order.
  task automatic histogram_watch_start();
    /*verilator no_inline_task*/
    watch_builder = 1;
    sent_slots.delete();
    watch_first_event = sb.accepted.size();
    watch_starts = 0;
  endtask

  function automatic void histogram_expected(ref histogram_counts_t counts, output int regions,
                                             output bit saturated);
    /*verilator no_inline_task*/
    sby_tb_region_t region;
    longint at;
    int row;
    histogram_zero(counts);
    regions   = 0;
    saturated = 0;
    foreach (sent_slots[i]) begin
      if (!sent_slots[i].has_region) continue;
      at = sent_slots[i].cycle;
      if (at < histogram_epoch_start || !histogram_enabled_at(at) || histogram_erased(at)) continue;
      row = histogram_number(sent_slots[i].ccol, sent_slots[i].qrow) - histogram_first_at(at);
      if (row < 0 || row >= HISTOGRAM_ROWS) continue;
      if (!histogram_injected(
              sent_slots[i].event_index, sent_slots[i].ccol, sent_slots[i].qrow, region
          ))
        tb_fail($sformatf(
                "the builder handed on ccol %0d qrow %0d of event %0d, which was not injected",
                sent_slots[i].ccol,
                sent_slots[i].qrow,
                sent_slots[i].event_index
                ));
      histogram_add(counts, row, region.hitmap, region.tot, saturated);
      regions++;
    end
  endfunction

  // With ENABLE held, no beat is handed on from c + 1 until the walk of a
  // clear has written its 256 rows, nor during the walk after reset. A
  // clear strobe within 256 cycles of one that started a walk adds nothing.
  function automatic void histogram_check_walk_holds();
    /*verilator no_inline_task*/
    longint at;
    longint strobe;
    longint walk_strobe = -1_000_000;
    bit starts_walk[$];
    foreach (histogram_ctrl_writes[w]) begin
      starts_walk.push_back(0);
      if ((histogram_ctrl_writes[w].value & HISTOGRAM_CLEAR) == 0) continue;
      if (histogram_ctrl_writes[w].held <= walk_strobe + HISTOGRAM_WALK) continue;
      walk_strobe = histogram_ctrl_writes[w].held;
      starts_walk[w] = 1;
    end
    foreach (sent_slots[i]) begin
      at = sent_slots[i].cycle;
      if (at < histogram_epoch_start || !histogram_enabled_at(at)) continue;
      if (at < histogram_epoch_start + HISTOGRAM_WALK)
        tb_fail($sformatf(
                "a beat was handed on in cycle %0d, during the walk after the reset that ended in cycle %0d",
                at,
                histogram_epoch_start - 1
                ));
      foreach (histogram_ctrl_writes[w]) begin
        if (!starts_walk[w]) continue;
        strobe = histogram_ctrl_writes[w].held;
        if (at > strobe && at <= strobe + HISTOGRAM_WALK)
          tb_fail($sformatf(
                  "a beat was handed on in cycle %0d with ENABLE set, %0d cycles after the clear strobe",
                  at,
                  at - strobe
                  ));
      end
    end
  endfunction

  // The regions handed on since the watch started are the decoded regions
  // of the same events, in stream order
  function automatic void histogram_check_watch();
    /*verilator no_inline_task*/
    sby_tb_region_t got[$];
    int tag;
    int truncated;
    int stream;
    int first;
    int slot = 0;
    for (int ev = watch_first_event; ev < sby_dec_num_events(); ev++) begin
      sb.get_decoded(ev, got, tag, truncated, stream, first);
      foreach (got[r]) begin
        while (slot < sent_slots.size() && !sent_slots[slot].has_region) slot++;
        if (slot >= sent_slots.size())
          tb_fail($sformatf(
                  "event %0d: decoded region %0d was never handed on by the builder", ev, r));
        if (sent_slots[slot].event_index != ev || sent_slots[slot].ccol != got[r].ccol ||
            sent_slots[slot].qrow != got[r].qrow)
          tb_fail($sformatf(
                  "the builder handed on ccol %0d qrow %0d of event %0d where the stream holds ccol %0d qrow %0d of event %0d",
                  sent_slots[slot].ccol,
                  sent_slots[slot].qrow,
                  sent_slots[slot].event_index,
                  got[r].ccol,
                  got[r].qrow,
                  ev
                  ));
        slot++;
      end
    end
    while (slot < sent_slots.size() && !sent_slots[slot].has_region) slot++;
    if (slot != sent_slots.size())
      tb_fail("the builder handed on regions that no decoded stream holds");
  endfunction

  // Decoded regions in stream order, from one event on, with injected ToT
  // (a stream in ToT-off mode does not carry it)
  function automatic void histogram_decoded(int first_event, ref histogram_region_t regions[$]);
    /*verilator no_inline_task*/
    sby_tb_region_t got[$];
    sby_tb_region_t injected;
    histogram_region_t entry;
    int tag;
    int truncated;
    int stream;
    int first;
    regions.delete();
    for (int ev = first_event; ev < sby_dec_num_events(); ev++) begin
      sb.get_decoded(ev, got, tag, truncated, stream, first);
      foreach (got[r]) begin
        if (!histogram_injected(ev, got[r].ccol, got[r].qrow, injected))
          tb_fail(
              $sformatf(
              "event %0d: decoded ccol %0d qrow %0d was not injected", ev, got[r].ccol, got[r].qrow
              ));
        entry.number = histogram_number(got[r].ccol, got[r].qrow);
        entry.hitmap = got[r].hitmap;
        entry.tot = injected.tot;
        regions.push_back(entry);
      end
    end
  endfunction

  function automatic void histogram_of(histogram_region_t regions[$], int first,
                                       ref histogram_counts_t counts, output int counted,
                                       output bit saturated);
    /*verilator no_inline_task*/
    histogram_zero(counts);
    counted   = 0;
    saturated = 0;
    foreach (regions[i]) begin
      if (regions[i].number < first || regions[i].number >= first + HISTOGRAM_ROWS) continue;
      histogram_add(counts, regions[i].number - first, regions[i].hitmap, regions[i].tot,
                    saturated);
      counted++;
    end
  endfunction

  function automatic void histogram_compare(ref histogram_counts_t got, ref histogram_counts_t want,
                                            input string what);
    /*verilator no_inline_task*/
    int wrong = 0;
    string listed = "";
    foreach (want[i])
    if (got[i] != want[i]) begin
      if (wrong < 6)
        listed = {
          listed,
          $sformatf(" row %0d bin %0d reads %0d, expected %0d;", i / 16, i % 16, got[i], want[i])
        };
      wrong++;
    end
    if (wrong != 0) tb_fail($sformatf("%s: %0d counters differ:%s", what, wrong, listed));
  endfunction

  function automatic longint histogram_total(ref histogram_counts_t counts);
    /*verilator no_inline_task*/
    longint total = 0;
    foreach (counts[i]) total += longint'(counts[i]);
    return total;
  endfunction

  // Waits outside the tasks with ref arguments, which Verilator cannot time
  task automatic histogram_align_phase(output longint start);
    /*verilator no_inline_task*/
    align_commands(start);
    while ((start + 1) % 4 != 0) begin
      @(negedge i_clk);
      #1;
      start = cycle;
    end
  endtask

  task automatic histogram_wait_symbols(int limit);
    /*verilator no_inline_task*/
    while (cmd_symbols.size() > limit) @(negedge i_clk);
  endtask

  task automatic histogram_wait_handing_on();
    /*verilator no_inline_task*/
    longint start = cycle;
    while (!histogram_handing_on(
        cycle - 2
    )) begin
      @(negedge i_clk);
      if (cycle - start > 20_000) tb_fail("the builder handed no region on");
    end
  endtask

  // REGISTER ACCESS
  task automatic histogram_wait_read(int id, string what);
    /*verilator no_inline_task*/
    longint start = cycle;
    while (!sb.read_value.exists(
        id
    )) begin
      @(negedge i_clk);
      if (cycle - start > 20_000) tb_fail($sformatf("no read-back block for %s", what));
    end
  endtask

  task automatic histogram_data_read(output int value, output int sel);
    /*verilator no_inline_task*/
    int id = sb.next_read_id;
    reg_read(ADDR_HISTOGRAM_DATA, value);
    sel = sb.read_sel[id];
  endtask

  task automatic histogram_data_expect(int value, int sel, string what);
    /*verilator no_inline_task*/
    int got;
    int got_sel;
    histogram_data_read(got, got_sel);
    if (got != value || got_sel != sel)
      tb_fail($sformatf(
              "HIST_DATA %s reads %0d for row %0d bin %0d, expected %0d for row %0d bin %0d",
              what,
              got,
              got_sel / 16,
              got_sel % 16,
              value,
              sel / 16,
              sel % 16
              ));
  endtask

  task automatic histogram_counter(int sel, output int value);
    /*verilator no_inline_task*/
    int got_sel;
    reg_write(ADDR_HISTOGRAM_ADDR, sel);
    histogram_data_read(value, got_sel);
    if (got_sel != sel)
      tb_fail($sformatf(
              "HIST_DATA block carries row and bin 0x%03h after HIST_ADDR 0x%03h", got_sel, sel));
  endtask

  task automatic histogram_read_all(output histogram_counts_t counts, input string what);
    /*verilator no_inline_task*/
    int dropped;
    hist_read_all(HISTOGRAM_READ_SPACING, counts, dropped);
    if (dropped != 0)
      tb_fail($sformatf(
              "%s: %0d HIST_DATA reads dropped at one read every %0d cycles",
              what,
              dropped,
              HISTOGRAM_READ_SPACING
              ));
  endtask

  // Reads the whole histogram once BUSY is low and compares it with the
  // model of the builder's hand-ons, HIST_REGIONS and SATURATED included
  task automatic histogram_check_exact(output histogram_counts_t counts, input string what,
                                       input bit regions_known = 1);
    /*verilator no_inline_task*/
    histogram_counts_t want;
    int regions;
    bit saturated;
    int status;
    hist_wait_idle();
    histogram_read_all(counts, what);
    histogram_expected(want, regions, saturated);
    histogram_compare(counts, want, what);
    if (regions_known) reg_expect(ADDR_HISTOGRAM_REGIONS, regions, {"HIST_REGIONS ", what});
    reg_read(ADDR_HISTOGRAM_STATUS, status);
    if (status != (saturated ? HISTOGRAM_SATURATED : 0))
      tb_fail($sformatf(
              "%s: HIST_STATUS reads 0x%04h, expected 0x%04h",
              what,
              status,
              saturated ? HISTOGRAM_SATURATED : 0
              ));
    histogram_check_walk_holds();
    $display("%s: %0d regions counted, %0d hits in the histogram", what, regions, histogram_total(
             counts));
  endtask

  // The histogram of a scan with ENABLE set throughout is that of the
  // decoded regions in the window
  function automatic void histogram_check_decoded(
      ref histogram_counts_t counts, input int first_event, input int first, input string what);
    /*verilator no_inline_task*/
    histogram_region_t regions[$];
    histogram_counts_t want;
    int counted;
    bit saturated;
    histogram_decoded(first_event, regions);
    histogram_of(regions, first, want, counted, saturated);
    histogram_compare(counts, want, {what, " against the decoded streams"});
  endfunction

  // STIMULUS
  // Regions in distinct qrows of one ccol, random maps and ToT
  function automatic sby_tb_hit_set histogram_hits(int ccol, int count, int first_qrow = 0,
                                                   int last_qrow = MATRIX_QROWS - 1);
    /*verilator no_inline_task*/
    sby_tb_hit_set hits = new();
    int qrows[$];
    int pick;
    for (int q = first_qrow; q <= last_qrow; q++) qrows.push_back(q);
    for (int i = 0; i < count && qrows.size() > 0; i++) begin
      pick = test_rng.below(qrows.size());
      hits.add_region(ccol, qrows[pick], 1 + test_rng.below('hFFFF), {
                      test_rng.next(), test_rng.next()});
      qrows.delete(pick);
    end
    return hits;
  endfunction

  // Many regions of every event in the window of ccol 10, so that the
  // histogram's rate of one region every two cycles holds the builder
  localparam int DENSE_FIRST = (10 - 1) * MATRIX_QROWS;

  function automatic sby_tb_hit_set histogram_dense_event();
    /*verilator no_inline_task*/
    sby_tb_hit_set hits = histogram_hits(10, 16 + test_rng.below(12));
    merge(hits, histogram_hits(11, test_rng.below(6), 0, 63));
    merge(hits, histogram_hits(1 + test_rng.below(48), 1 + test_rng.below(4)));
    return hits;
  endfunction

  task automatic histogram_dense_triggers(int count, int min_gap, int max_gap);
    /*verilator no_inline_task*/
    for (int i = 0; i < count; i++) begin
      sb.gen.push_directed(histogram_dense_event());
      send_trigger(test_rng.below(256));
      cmd_idle(min_gap + test_rng.below(max_gap - min_gap + 1));
      histogram_wait_symbols(30);
    end
  endtask

  // A hand-on with a region in one of the last cycles
  function automatic bit histogram_handing_on(longint since);
    /*verilator no_inline_task*/
    for (int i = sent_slots.size() - 1; i >= 0 && sent_slots[i].cycle >= since; i--)
    if (sent_slots[i].has_region) return 1;
    return 0;
  endfunction

  function automatic int histogram_handed_between(longint from, longint to);
    /*verilator no_inline_task*/
    int count = 0;
    foreach (sent_slots[i])
    if (sent_slots[i].has_region && sent_slots[i].cycle >= from && sent_slots[i].cycle <= to)
      count++;
    return count;
  endfunction

  function automatic longint histogram_first_hand_on(longint from);
    /*verilator no_inline_task*/
    foreach (sent_slots[i])
    if (sent_slots[i].has_region && sent_slots[i].cycle >= from) return sent_slots[i].cycle;
    return -1;
  endfunction

  // Starts a scan with the shared helpers: window, clear, model and ENABLE
  task automatic histogram_scan_begin(int first);
    /*verilator no_inline_task*/
    hist_set_window(first);
    hist_clear();
    hist_wait_idle();
    hist_model_on = 1;
    histogram_watch_start();
    hist_enable(1);
  endtask

  // Ends it once the chip is quiet, and checks the whole histogram against
  // the shared model and the builder's hand-ons
  task automatic histogram_scan_end(output histogram_counts_t counts, input string what);
    /*verilator no_inline_task*/
    drain();
    hist_enable(0);
    hist_model_on = 0;
    hist_wait_idle();
    histogram_check_exact(counts, what);
    hist_check_all(counts, what);
  endtask

  // After finish_checks, which decodes the last stream
  function automatic void histogram_after_finish(
      ref histogram_counts_t counts, input int first_event, input int first, input string what);
    /*verilator no_inline_task*/
    histogram_check_watch();
    histogram_check_decoded(counts, first_event, first, what);
  endfunction

  // REGISTERS, STEPS, READ-BACK TIMING AND ORDER
  // One lane, idle chip. The read-back block of a HIST_DATA read enters the
  // queue one edge later than that of any other read, so a HIST_DATA read
  // whose last symbol is in cycle t is presented in the cycle in which
  // another read's block is presented for a last symbol in t + 1. The
  // trials start on one phase of the serializers.
  task automatic histogram_presented(int addr, int idles, output longint presented);
    /*verilator no_inline_task*/
    longint start;
    int id;
    int mark;
    wait_quiet(40);
    histogram_align_phase(start);
    mark = histogram_readbacks.size();
    id   = sb.next_read_id;
    cmd_idle(idles);
    cmd_read(addr);
    wait_cmds();
    histogram_wait_read(id, $sformatf("the read of 0x%02h", addr));
    presented = -1;
    for (int i = mark; i < histogram_readbacks.size(); i++)
      if (histogram_readbacks[i].data[55:48] == 8'(addr)) begin
        presented = histogram_readbacks[i].first - start;
        break;
      end
    if (presented < 0)
      tb_fail($sformatf("the read-back block of 0x%02h was never presented", addr));
  endtask

  task automatic histogram_saturation_events(int count);
    /*verilator no_inline_task*/
    sby_tb_hit_set hits;
    for (int i = 0; i < count; i++) begin
      hits = new();
      hits.add_region(1, 5, 'hFFFF, {16{4'h7}});
      sb.gen.push_directed(hits);
      send_trigger(i);
      cmd_idle(9);
      histogram_wait_symbols(30);
    end
    wait_cmds();
    wait_quiet(100);
    hist_wait_idle();
  endtask

  task automatic test_hist_regs();
    /*verilator no_inline_task*/
    longint other_at;
    longint data_at;
    longint start;
    int first_id;
    int value;
    int dropped = 0;
    int delta;
    string pattern = "";

    // Reset values, the first reads inside the walk after reset
    reg_expect(ADDR_HISTOGRAM_STATUS, HISTOGRAM_BUSY, "HIST_STATUS during the walk after reset");
    reg_expect(ADDR_HISTOGRAM_CTRL, 0, "HIST_CTRL after reset");
    reg_expect(ADDR_HISTOGRAM_FIRST, 0, "HIST_FIRST after reset");
    reg_expect(ADDR_HISTOGRAM_ADDR, 0, "HIST_ADDR after reset");
    reg_expect(ADDR_HISTOGRAM_REGIONS, 0, "HIST_REGIONS after reset");
    histogram_data_expect(0, 0, "after reset");
    reg_expect(ADDR_HISTOGRAM_ADDR, 1, "HIST_ADDR after one HIST_DATA read");
    wait_cycles(300);
    reg_expect(ADDR_HISTOGRAM_STATUS, 0, "HIST_STATUS after the walk after reset");

    // Fields and clamps
    write_expect(ADDR_HISTOGRAM_FIRST, HISTOGRAM_FIRST_MAX + 1, HISTOGRAM_FIRST_MAX);
    write_expect(ADDR_HISTOGRAM_FIRST, 'hFFFF, HISTOGRAM_FIRST_MAX);
    write_expect(ADDR_HISTOGRAM_FIRST, 'h4000, HISTOGRAM_FIRST_MAX);
    write_expect(ADDR_HISTOGRAM_FIRST, 1234, 1234);
    write_expect(ADDR_HISTOGRAM_FIRST, HISTOGRAM_FIRST_MAX, HISTOGRAM_FIRST_MAX);
    write_expect(ADDR_HISTOGRAM_FIRST, 0, 0);
    write_expect(ADDR_HISTOGRAM_ADDR, HISTOGRAM_COUNTERS, HISTOGRAM_COUNTERS - 1);
    write_expect(ADDR_HISTOGRAM_ADDR, 'hFFFF, HISTOGRAM_COUNTERS - 1);
    write_expect(ADDR_HISTOGRAM_ADDR, 'h0ABC, 'h0ABC);
    write_expect(ADDR_HISTOGRAM_ADDR, 0, 0);
    write_expect(ADDR_HISTOGRAM_CTRL, 'hFFFD, HISTOGRAM_ENABLE);
    write_expect(ADDR_HISTOGRAM_CTRL, 0, 0);
    write_expect(ADDR_HISTOGRAM_CTRL, HISTOGRAM_CLEAR | HISTOGRAM_ENABLE, HISTOGRAM_ENABLE);
    reg_expect(ADDR_HISTOGRAM_STATUS, HISTOGRAM_BUSY, "HIST_STATUS during the walk of a clear");
    write_expect(ADDR_HISTOGRAM_CTRL, HISTOGRAM_CLEAR, 0);
    write_expect(ADDR_HISTOGRAM_CTRL, 'hFFFE, 0);
    hist_wait_idle();
    reg_expect(ADDR_HISTOGRAM_STATUS, 0, "HIST_STATUS after the walks");

    // Read-only registers and the counter
    reg_write(ADDR_HISTOGRAM_ADDR, 'h0100);
    reg_write(ADDR_HISTOGRAM_DATA, 'h0FFF);
    reg_expect(ADDR_HISTOGRAM_ADDR, 'h0100, "HIST_ADDR after a write to HIST_DATA");
    histogram_data_expect(0, 'h0100, "after a write to it");
    reg_expect(ADDR_HISTOGRAM_ADDR, 'h0101, "HIST_ADDR after the read");
    write_expect(ADDR_HISTOGRAM_STATUS, 'hFFFF, 0);
    write_expect(ADDR_HISTOGRAM_REGIONS, 'h1234, 0);

    // Steps and the wrap from 4095 to 0
    reg_write(ADDR_HISTOGRAM_ADDR, HISTOGRAM_COUNTERS - 2);
    histogram_data_expect(0, HISTOGRAM_COUNTERS - 2, "before the wrap");
    histogram_data_expect(0, HISTOGRAM_COUNTERS - 1, "at the wrap");
    histogram_data_expect(0, 0, "after the wrap");
    reg_expect(ADDR_HISTOGRAM_ADDR, 1, "HIST_ADDR after the wrap");

    // A write right after a step, and a read right after a write
    align_commands(start);
    first_id = sb.next_read_id;
    cmd_read(ADDR_HISTOGRAM_DATA);
    cmd_write(ADDR_HISTOGRAM_ADDR, 'h0200);
    cmd_read(ADDR_HISTOGRAM_DATA);
    cmd_read(ADDR_HISTOGRAM_ADDR);
    wait_cmds();
    histogram_wait_read(first_id + 2, "HIST_ADDR after the back-to-back commands");
    if (sb.read_sel[first_id] != 1 || sb.read_sel[first_id+1] != 'h0200 ||
        sb.read_value[first_id+2] != 'h0201)
      tb_fail($sformatf(
              "HIST_DATA read, HIST_ADDR write of 0x200, HIST_DATA read back to back: rows and bins 0x%03h and 0x%03h, then HIST_ADDR 0x%03h",
              sb.read_sel[first_id],
              sb.read_sel[first_id+1],
              sb.read_value[first_id+2]
              ));

    // HIST_DATA's read-back block one edge later than another read's
    for (int phase = 0; phase < 4; phase++) begin
      histogram_presented(ADDR_CHIP_ID_CODE, phase + 1, other_at);
      histogram_presented(ADDR_HISTOGRAM_DATA, phase, data_at);
      pattern = {pattern, $sformatf(" %0d:%0d/%0d", phase, data_at, other_at)};
      if (data_at != other_at)
        tb_fail($sformatf(
                "HIST_DATA read-back presented %0d cycles after the trial start, another read one symbol later %0d (phase %0d)",
                data_at,
                other_at,
                phase
                ));
    end
    $display("read-back presented, HIST_DATA against a read one cycle later, per phase:%s",
             pattern);

    // Command order, four lanes, reads three cycles apart. The lane count
    // changes with the next stream.
    reg_write(ADDR_LANES, 2);
    sb.gen.push_empty(1);
    send_trigger('h31);
    drain();
    if (reasm.active_lanes != 4) tb_fail("four lanes not active for the back-to-back reads");
    reg_write(ADDR_HISTOGRAM_ADDR, 'h0300);
    wait_quiet(60);
    first_id = sb.next_read_id;
    for (int i = 0; i < 6; i++) begin
      cmd_read(ADDR_HISTOGRAM_DATA);
      cmd_read(i % 2 ? ADDR_HISTOGRAM_STATUS : ADDR_CHIP_ID_CODE);
    end
    cmd_read(ADDR_HISTOGRAM_ADDR);
    wait_cmds();
    histogram_wait_read(first_id + 12, "HIST_ADDR after the back-to-back reads");
    for (int i = 0; i < 6; i++) begin
      if (!sb.read_value.exists(first_id + 2 * i) || !sb.read_value.exists(first_id + 2 * i + 1))
        tb_fail($sformatf(
                "back-to-back reads %0d and %0d on four lanes got no block", 2 * i, 2 * i + 1));
      if (sb.read_sel[first_id+2*i] != 'h0300 + i)
        tb_fail($sformatf(
                "back-to-back HIST_DATA read %0d carries row and bin 0x%03h",
                i,
                sb.read_sel[first_id+2*i]
                ));
    end
    if (sb.read_value[first_id+12] != 'h0306)
      tb_fail(
          $sformatf(
          "HIST_ADDR reads 0x%03h after six HIST_DATA reads from 0x300", sb.read_value[first_id+12]
          ));
    reg_write(ADDR_LANES, 0);
    sb.gen.push_empty(1);
    send_trigger('h32);
    drain();

    // A HIST_DATA read that finds the queue full does not step HIST_ADDR
    reg_write(ADDR_HISTOGRAM_ADDR, 'h0500);
    wait_quiet(60);
    reg_read(ADDR_READBACK_DROPPED, dropped);
    hold_lanes(1);
    wait_cycles(8);
    first_id = sb.next_read_id;
    cmd_read(ADDR_HISTOGRAM_DATA);
    for (int i = 0; i < FRAMER_BLOCKS + READBACK_QUEUE - 1; i++) cmd_read(ADDR_CHIP_ID_CODE);
    cmd_read(ADDR_HISTOGRAM_DATA);
    cmd_read(ADDR_HISTOGRAM_DATA);
    wait_cmds();
    wait_cycles(20);
    hold_lanes(0);
    wait_quiet(100);
    if (!sb.read_value.exists(first_id) || sb.read_sel[first_id] != 'h0500)
      tb_fail("the HIST_DATA read ahead of the full queue got no block or the wrong row and bin");
    for (int i = 6; i < 8; i++)
      if (sb.read_value.exists(first_id + i))
        tb_fail($sformatf("HIST_DATA read %0d got a block with the framer and queue full", i));
    counter_delta(ADDR_READBACK_DROPPED, dropped, delta);
    if (delta != 2)
      tb_fail($sformatf("READBACK_DROPPED +%0d for two dropped HIST_DATA reads", delta));
    sb.allowed_read_drops += 2;
    reg_expect(ADDR_HISTOGRAM_ADDR, 'h0501, "HIST_ADDR after one HIST_DATA read and two drops");

    // HIST_REGIONS and SATURATED: 16 hits of ToT 7 in region 5 per event,
    // so the counter holds 4080 after 255 events and reaches 4095 with one more
    reg_write(ADDR_HISTOGRAM_CTRL, HISTOGRAM_ENABLE);
    histogram_saturation_events(255);
    reg_expect(ADDR_HISTOGRAM_REGIONS, 255, "HIST_REGIONS after 255 regions");
    reg_expect(ADDR_HISTOGRAM_STATUS, 0, "HIST_STATUS at 4080");
    histogram_counter(5 * HISTOGRAM_BINS + 7, value);
    if (value != 4080)
      tb_fail($sformatf("row 5 bin 7 reads %0d after 255 regions, expected 4080", value));
    histogram_saturation_events(1);
    reg_expect(ADDR_HISTOGRAM_STATUS, HISTOGRAM_SATURATED, "HIST_STATUS at 4095");
    histogram_counter(5 * HISTOGRAM_BINS + 7, value);
    if (value != HISTOGRAM_MAX)
      tb_fail($sformatf("row 5 bin 7 reads %0d after 256 regions", value));
    histogram_counter(5 * HISTOGRAM_BINS + 6, value);
    if (value != 0) tb_fail($sformatf("row 5 bin 6 reads %0d", value));
    histogram_saturation_events(1);
    histogram_counter(5 * HISTOGRAM_BINS + 7, value);
    if (value != HISTOGRAM_MAX)
      tb_fail($sformatf("row 5 bin 7 reads %0d after 257 regions", value));
    reg_expect(ADDR_HISTOGRAM_REGIONS, 257, "HIST_REGIONS after 257 regions");
    reg_write(ADDR_HISTOGRAM_STATUS, 0);
    reg_expect(ADDR_HISTOGRAM_STATUS, HISTOGRAM_SATURATED, "HIST_STATUS after a write to it");
    write_expect(ADDR_HISTOGRAM_REGIONS, 1, 0);
    reg_expect(ADDR_HISTOGRAM_STATUS, HISTOGRAM_SATURATED,
               "HIST_STATUS after a HIST_REGIONS write");
    reg_write(ADDR_HISTOGRAM_CTRL, HISTOGRAM_CLEAR);
    hist_wait_idle();
    reg_expect(ADDR_HISTOGRAM_STATUS, 0, "HIST_STATUS after the walk of a clear");
    reg_expect(ADDR_HISTOGRAM_REGIONS, 0, "HIST_REGIONS after the walk of a clear");
    histogram_counter(5 * HISTOGRAM_BINS + 7, value);
    if (value != 0) tb_fail($sformatf("row 5 bin 7 reads %0d after the clear", value));
    reg_expect(ADDR_HISTOGRAM_CTRL, 0, "HIST_CTRL after the clear");
    finish_checks();
  endtask

  // CLEAR AND ENABLE ON AN IDLE BRANCH
  // Gating on. The histogram's branch is off before each write. The first
  // beat of an event is placed on the cycle in which ENABLE is first held,
  // and on the cycles around it, from the idle chip's trigger-to-hand-on
  // latency measured first. Every region handed on with ENABLE held must be
  // counted. Then CLEAR and ENABLE are written back to back with an event
  // waiting, which the builder hands on in the first cycle after the walk.
  localparam int WAKE_CCOL = 9;
  localparam int WAKE_FIRST = (WAKE_CCOL - 1) * MATRIX_QROWS;

  task automatic histogram_wait_branch_off(string what);
    /*verilator no_inline_task*/
    longint start = cycle;
`ifndef SBY_NETLIST
    while (branch_enabled(
        sby_pkg::BR_HIST
    )) begin
      @(negedge i_clk);
      if (cycle - start > 2000)
        tb_fail($sformatf("the histogram's branch never went off %s", what));
    end
`endif
  endtask

  function automatic bit histogram_branch_off_in(longint at);
    /*verilator no_inline_task*/
    return histogram_branch_on.exists(at) && !histogram_branch_on[at];
  endfunction

  task automatic histogram_wake_event(int tag);
    /*verilator no_inline_task*/
    sb.gen.push_directed(histogram_hits(WAKE_CCOL, 5));
    send_trigger(tag);
  endtask

  task automatic test_hist_gating_wake();
    /*verilator no_inline_task*/
    histogram_counts_t counts;
    longint start;
    longint trigger_at;
    longint enable_at;
    longint strobe;
    longint handed;
    int latency;
    int write_after;
    int value;
    bit exact_seen = 0;
    string pattern = "";

`ifdef SBY_NETLIST
    tb_fail(
        "the hand-on cycles need the builder's output handshake, which the netlist does not keep");
`endif
    reg_expect(ADDR_POWER, 1, "POWER, gating on");
    hist_wait_idle();
    histogram_branch_watch = 1;
    histogram_watch_start();

    // Counts to clear
    reg_write(ADDR_HISTOGRAM_FIRST, WAKE_FIRST);
    reg_write(ADDR_HISTOGRAM_CTRL, HISTOGRAM_ENABLE);
    for (int i = 0; i < 4; i++) histogram_wake_event('h10 + i);
    drain();
    reg_write(ADDR_HISTOGRAM_CTRL, 0);
    histogram_check_exact(counts, "before the clear");
    if (histogram_total(counts) == 0) tb_fail("nothing counted before the clear");

    // CLEAR on an idle branch
    wait_quiet(50);
    histogram_wait_branch_off("before the clear");
    align_commands(start);
    cmd_write(ADDR_HISTOGRAM_CTRL, HISTOGRAM_CLEAR);
    wait_cmds();
    strobe = start + 9;
    if (!histogram_branch_off_in(strobe - 1))
      tb_fail("the histogram's branch was on in the cycle before the clear strobe");
    reg_expect(ADDR_HISTOGRAM_STATUS, HISTOGRAM_BUSY,
               "HIST_STATUS after a clear on an idle branch");
    histogram_check_exact(counts, "after the clear");
    if (histogram_total(counts) != 0) tb_fail("counts left after a clear on an idle branch");

    // Trigger-to-hand-on latency, ENABLE clear
    wait_quiet(50);
    align_commands(start);
    histogram_wake_event('h20);
    wait_cmds();
    trigger_at = start + 3;
    drain();
    handed = histogram_first_hand_on(trigger_at);
    if (handed < 0) tb_fail("the latency trial handed nothing on");
    latency = int'(handed - trigger_at);
    $display("idle chip: first region handed on %0d cycles after the trigger's last symbol",
             latency);

    // ENABLE rising around the first beat
    for (int offset = -2; offset <= 2; offset++) begin
      write_after = latency - offset - 2;
      if (write_after < 7)
        tb_fail($sformatf("the hand-on latency of %0d cycles leaves no room for the write", latency
                ));
      wait_quiet(50);
      histogram_wait_branch_off("before an ENABLE write");
      align_commands(start);
      histogram_wake_event('h30 + offset);
      cmd_idle(write_after - 7);
      cmd_write(ADDR_HISTOGRAM_CTRL, HISTOGRAM_ENABLE);
      wait_cmds();
      trigger_at = start + 3;
      enable_at  = trigger_at + longint'(write_after) + 2;
      drain();
      handed  = histogram_first_hand_on(trigger_at);
      pattern = {pattern, $sformatf(" %0d", handed - enable_at)};
      if (handed == enable_at) begin
        exact_seen = 1;
        if (!histogram_branch_off_in(enable_at - 1))
          tb_fail("the histogram's branch was on in the cycle before ENABLE was held");
      end
      reg_write(ADDR_HISTOGRAM_CTRL, 0);
      histogram_check_exact(counts, $sformatf(
                            "first beat %0d cycles after ENABLE", handed - enable_at));
    end
    $display("first hand-on against the cycle ENABLE is held, per trial:%s", pattern);
    if (!exact_seen)
      tb_fail($sformatf("no trial handed a beat on in the cycle ENABLE was held (%s)", pattern));

    // CLEAR, then ENABLE, with an event waiting for the walk
    wait_quiet(50);
    histogram_wait_branch_off("before CLEAR and ENABLE");
    align_commands(start);
    cmd_write(ADDR_HISTOGRAM_CTRL, HISTOGRAM_CLEAR);
    cmd_write(ADDR_HISTOGRAM_CTRL, HISTOGRAM_ENABLE);
    histogram_wake_event('h40);
    wait_cmds();
    strobe = start + 9;
    drain();
    handed = histogram_first_hand_on(strobe);
    if (handed != strobe + HISTOGRAM_WALK + 1)
      tb_fail($sformatf(
              "the waiting event was handed on %0d cycles after the clear strobe, expected %0d (the first cycle after the walk)",
              handed - strobe,
              HISTOGRAM_WALK + 1
              ));
    reg_write(ADDR_HISTOGRAM_CTRL, 0);
    histogram_check_exact(counts, "after CLEAR and ENABLE on an idle branch");
    if (histogram_total(counts) == 0) tb_fail("the event after the walk was not counted");
    reg_read(ADDR_HISTOGRAM_REGIONS, value);
    if (value != 5)
      tb_fail($sformatf("HIST_REGIONS reads %0d after one event of five regions", value));
    histogram_branch_watch = 0;
    finish_checks();
    histogram_check_watch();
  endtask

  // HIST_REGIONS WRITE AND CLEAR WITH REGIONS IN FLIGHT
  // A dense scan keeps the histogram's two beats and its pipeline full, so
  // the builder waits on it. HIST_REGIONS is written and CLEAR follows at
  // once (the next command, seven cycles later), with a hand-on in the
  // cycles before the strobe. A second CLEAR lands inside the walk, and
  // ENABLE is cleared while the scan goes on. In the second round CLEAR
  // comes first and HIST_REGIONS is written while its walk waits or runs.
  task automatic histogram_in_flight_round(bit clear_first);
    /*verilator no_inline_task*/
    histogram_counts_t counts;
    longint strobe;
    longint second;
    longint written;
    longint handed;
    longint start;
    int handed_before;

    reg_write(ADDR_HISTOGRAM_CTRL, HISTOGRAM_ENABLE);
    histogram_dense_triggers(12, 3, 6);
    histogram_wait_handing_on();
    align_commands(start);
    if (clear_first) begin
      cmd_write(ADDR_HISTOGRAM_CTRL, HISTOGRAM_CLEAR | HISTOGRAM_ENABLE);
      cmd_write(ADDR_HISTOGRAM_REGIONS, 'h1234);
      strobe  = start + 9;
      written = start + 16;
    end else begin
      cmd_write(ADDR_HISTOGRAM_REGIONS, 'h1234);
      cmd_write(ADDR_HISTOGRAM_CTRL, HISTOGRAM_CLEAR | HISTOGRAM_ENABLE);
      written = start + 9;
      strobe  = start + 16;
    end
    histogram_dense_triggers(4, 3, 6);
    wait_cycles(int'(strobe + 100 - cycle));
    align_commands(start);
    cmd_write(ADDR_HISTOGRAM_CTRL, HISTOGRAM_CLEAR | HISTOGRAM_ENABLE);
    second = start + 9;
    histogram_dense_triggers(12, 3, 6);
    wait_cycles(int'(strobe + 2 * HISTOGRAM_WALK - cycle));
    histogram_wait_handing_on();
    histogram_dense_triggers(4, 3, 6);
    cmd_write(ADDR_HISTOGRAM_CTRL, 0);
    histogram_dense_triggers(6, 3, 6);
    drain();

    handed_before = histogram_handed_between(strobe - 8, strobe);
    if (handed_before == 0)
      tb_fail($sformatf(
              "no region was handed on in the 8 cycles before the clear strobe in cycle %0d", strobe
              ));
    if (histogram_handed_between(written, strobe) == 0 && !clear_first)
      tb_fail("no region was handed on between the HIST_REGIONS write and the clear");
    handed = histogram_first_hand_on(strobe + 1);
    if (handed > second + HISTOGRAM_WALK)
      tb_fail($sformatf(
              "the first hand-on after the walk came %0d cycles after the second CLEAR, which must add nothing",
              handed - second
              ));
    $display(
        "clear strobe in cycle %0d with %0d regions handed on in the 8 cycles before, second CLEAR %0d cycles later, first hand-on after the walk %0d cycles after the strobe",
        strobe, handed_before, second - strobe, handed - strobe);
    histogram_check_exact(
        counts,
        clear_first ? "CLEAR, then HIST_REGIONS written" : "HIST_REGIONS written, then CLEAR");
    if (histogram_total(counts) == 0) tb_fail("nothing was counted after the walk");
  endtask

  task automatic test_hist_regions_clear_in_flight();
    /*verilator no_inline_task*/
`ifdef SBY_NETLIST
    tb_fail(
        "the hand-on cycles need the builder's output handshake, which the netlist does not keep");
`endif
    hist_wait_idle();
    reg_write(ADDR_LANES, 2);
    reg_write(ADDR_HISTOGRAM_FIRST, DENSE_FIRST);
    histogram_watch_start();
    histogram_in_flight_round(0);
    histogram_in_flight_round(1);
    finish_checks();
    histogram_check_watch();
  endtask

  // HIST_FIRST WRITTEN IN MID-SCAN
  // Two scans on an idle chip, before and after a HIST_FIRST write, then a
  // write during a dense scan. At the ports alone, the counts the scan adds
  // must be those of a prefix of its decoded regions in the old window and
  // the rest in the new one, and a region outside both windows adds nothing.
  // The builder's hand-ons then fix the split exactly.
  function automatic void histogram_split(histogram_region_t regions[$], int old_first,
                                          int new_first, ref histogram_counts_t delta,
                                          output int low, output int high);
    /*verilator no_inline_task*/
    histogram_counts_t expected;
    int mismatch = 0;
    int row;
    int index;
    low  = -1;
    high = -1;
    histogram_zero(expected);
    foreach (regions[i]) begin
      row = regions[i].number - new_first;
      if (row < 0 || row >= HISTOGRAM_ROWS) continue;
      for (int p = 0; p < 16; p++)
      if (regions[i].hitmap[p]) expected[row*HISTOGRAM_BINS+int'(regions[i].tot[4*p+:4])]++;
    end
    foreach (expected[i]) if (expected[i] != delta[i]) mismatch++;
    for (int s = 0; s <= regions.size(); s++) begin
      if (mismatch == 0) begin
        if (low < 0) low = s;
        high = s;
      end
      if (s == regions.size()) break;
      for (int p = 0; p < 16; p++) begin
        if (!regions[s].hitmap[p]) continue;
        row = regions[s].number - new_first;
        if (row >= 0 && row < HISTOGRAM_ROWS) begin
          index = row * HISTOGRAM_BINS + int'(regions[s].tot[4*p+:4]);
          if (expected[index] != delta[index]) mismatch--;
          expected[index]--;
          if (expected[index] != delta[index]) mismatch++;
        end
        row = regions[s].number - old_first;
        if (row >= 0 && row < HISTOGRAM_ROWS) begin
          index = row * HISTOGRAM_BINS + int'(regions[s].tot[4*p+:4]);
          if (expected[index] != delta[index]) mismatch--;
          expected[index]++;
          if (expected[index] != delta[index]) mismatch++;
        end
      end
    end
  endfunction

  task automatic test_hist_first_mid_scan();
    /*verilator no_inline_task*/
    histogram_counts_t counts_before;
    histogram_counts_t counts_after;
    histogram_counts_t delta;
    histogram_region_t regions[$];
    int old_first = DENSE_FIRST + 100;
    int new_first = DENSE_FIRST - 120;
    int first_event;
    int first_slot;
    int exact_split = 0;
    int low;
    int high;
    longint start;
    longint held;

`ifdef SBY_NETLIST
    tb_fail(
        "the hand-on cycles need the builder's output handshake, which the netlist does not keep");
`endif
    hist_wait_idle();
    reg_write(ADDR_LANES, 1);
    histogram_watch_start();

    // Idle points before and after a HIST_FIRST write
    reg_write(ADDR_HISTOGRAM_FIRST, DENSE_FIRST);
    reg_write(ADDR_HISTOGRAM_CTRL, HISTOGRAM_ENABLE);
    histogram_dense_triggers(6, 20, 40);
    drain();
    reg_write(ADDR_HISTOGRAM_CTRL, 0);
    histogram_check_exact(counts_before, "window at ccol 10 qrow 0");
    reg_write(ADDR_HISTOGRAM_FIRST, old_first);
    reg_write(ADDR_HISTOGRAM_CTRL, HISTOGRAM_ENABLE);
    histogram_dense_triggers(6, 20, 40);
    drain();
    reg_write(ADDR_HISTOGRAM_CTRL, 0);
    histogram_check_exact(counts_before, "window moved on an idle chip");

    // The write in mid-scan
    first_event = sb.accepted.size();
    first_slot  = sent_slots.size();
    reg_write(ADDR_HISTOGRAM_CTRL, HISTOGRAM_ENABLE);
    histogram_dense_triggers(10, 3, 6);
    histogram_wait_handing_on();
    align_commands(start);
    cmd_write(ADDR_HISTOGRAM_FIRST, new_first);
    held = start + 9;
    histogram_dense_triggers(10, 3, 6);
    drain();
    reg_write(ADDR_HISTOGRAM_CTRL, 0);
    if (histogram_handed_between(
            held - 20, held - 1
        ) == 0 || histogram_handed_between(
            held, held + 20
        ) == 0)
      tb_fail("the HIST_FIRST write did not land between hand-ons");
    histogram_check_exact(counts_after, "window moved in mid-scan");
    for (int i = first_slot; i < sent_slots.size(); i++)
      if (sent_slots[i].has_region && sent_slots[i].cycle < held) exact_split++;
    finish_checks();
    histogram_check_watch();

    // At the ports: a prefix in the old window, the rest in the new one
    foreach (delta[i]) delta[i] = counts_after[i] - counts_before[i];
    histogram_decoded(first_event, regions);
    histogram_split(regions, old_first, new_first, delta, low, high);
    $display(
        "HIST_FIRST write in mid-scan: decoded regions 0 to %0d, counts fit a split at %0d to %0d, the hand-ons split at %0d",
        regions.size() - 1, low, high, exact_split);
    if (low < 0)
      tb_fail(
          "the counts added in mid-scan are not a prefix of the decoded regions in the old window and the rest in the new");
    if (exact_split < low || exact_split > high)
      tb_fail(
          $sformatf(
          "the hand-ons split the regions at %0d, the counts at %0d to %0d", exact_split, low, high
          ));
  endtask

  // CHIP CLEAR DURING A SCAN
  // The clear command does not touch the histogram: a counter read right
  // after it keeps its count, no walk runs, the registers keep their values.
  // The region that finishes the event being sent is counted like any other,
  // so the histogram equals that of the decoded streams.
  task automatic test_hist_chip_clear();
    /*verilator no_inline_task*/
    histogram_counts_t counts;
    histogram_counts_t want;
    int regions;
    bit saturated;
    int first_event;
    int sel = -1;
    int value;
    int after;
    int finished = 0;
    int id;
    longint clear_at;
    longint start;

`ifdef SBY_NETLIST
    tb_fail(
        "the hand-on cycles need the builder's output handshake, which the netlist does not keep");
`endif
    hist_wait_idle();
    reg_write(ADDR_LANES, 1);
    first_event = sb.accepted.size();
    histogram_scan_begin(DENSE_FIRST);

    // A counter with a count before the clears
    histogram_dense_triggers(4, 20, 40);
    drain();
    hist_wait_idle();
    histogram_expected(want, regions, saturated);
    foreach (want[i]) if (sel < 0 && want[i] > 0) sel = i;
    if (sel < 0) tb_fail("nothing counted before the clears");
    histogram_counter(sel, value);
    if (value != want[sel])
      tb_fail($sformatf("counter 0x%03h reads %0d, expected %0d", sel, value, want[sel]));

    for (int round = 0; round < 3; round++) begin
      histogram_dense_triggers(8, 3, 6);
      histogram_wait_handing_on();
      align_commands(start);
      cmd_write(ADDR_HISTOGRAM_ADDR, sel);
      cmd_clear();
      id = sb.next_read_id;
      cmd_read(ADDR_HISTOGRAM_DATA);
      cmd_read(ADDR_HISTOGRAM_STATUS);
      cmd_read(ADDR_HISTOGRAM_FIRST);
      cmd_read(ADDR_HISTOGRAM_CTRL);
      clear_at = start + 8;
      histogram_dense_triggers(4, 3, 6);
      wait_cmds();
      histogram_wait_read(id + 3, "the reads after the chip clear");
      if (sb.read_value[id] < value)
        tb_fail(
            $sformatf(
            "counter 0x%03h reads %0d after a chip clear, %0d before", sel, sb.read_value[id], value
            ));
      if ((sb.read_value[id+1] & HISTOGRAM_SATURATED) != 0 || sb.read_value[id+2] != DENSE_FIRST ||
          sb.read_value[id+3] != HISTOGRAM_ENABLE)
        tb_fail($sformatf(
                "after a chip clear HIST_STATUS 0x%04h, HIST_FIRST %0d, HIST_CTRL 0x%04h",
                sb.read_value[id+1],
                sb.read_value[id+2],
                sb.read_value[id+3]
                ));
      value = sb.read_value[id];
      foreach (sent_slots[i])
      if (sent_slots[i].has_region && sent_slots[i].cycle > clear_at &&
            sent_slots[i].event_index < sb.accepted.size() && sb.accepted[sent_slots[i].event_index].cause_clear &&
            sent_slots[i].cycle < clear_at + 40)
        finished++;
    end
    histogram_scan_end(counts, "chip clears in mid-scan");
    $display("chip clears: %0d regions of cleared events handed on after the clear", finished);
    if (finished == 0) tb_fail("no clear met an event whose ccol was finished after it");
    finish_checks();
    histogram_after_finish(counts, first_event, DENSE_FIRST, "chip clears in mid-scan");
  endtask

  // LINK TEST AND LANE-COUNT CHANGE DURING A SCAN
  // The stopped deal holds the builder, and the histogram waits with it.
  // Nothing is lost or counted twice, so the histogram is that of the
  // decoded streams.
  task automatic test_hist_link_test();
    /*verilator no_inline_task*/
    histogram_counts_t counts;
    int first_event;
    hist_wait_idle();
    reg_write(ADDR_LANES, 1);
    first_event = sb.accepted.size();
    histogram_scan_begin(DENSE_FIRST);
    histogram_dense_triggers(10, 3, 6);
    reg_write(ADDR_LINK_TEST, int'(sby_pkg::LINK_PRBS7));
    histogram_dense_triggers(10, 3, 6);
    wait_cycles(600);
    reg_write(ADDR_LINK_TEST, 0);
    histogram_dense_triggers(6, 3, 6);
    wait_cycles(100);
    reg_write(ADDR_LINK_TEST, int'(sby_pkg::LINK_PRBS15));
    wait_cycles(300);
    reg_write(ADDR_LINK_TEST, 0);
    histogram_scan_end(counts, "link tests during a scan");
    finish_checks();
    histogram_after_finish(counts, first_event, DENSE_FIRST, "link tests during a scan");
  endtask

  task automatic histogram_wait_markers(int count, string what);
    /*verilator no_inline_task*/
    longint start = cycle;
    while (reasm.markers_seen < count) begin
      @(negedge i_clk);
      if (cycle - start > 20_000)
        tb_fail($sformatf("%0d lane-count changes seen, %s never reached the lanes",
                          reasm.markers_seen, what));
    end
  endtask

  task automatic test_hist_lane_change();
    /*verilator no_inline_task*/
    histogram_counts_t counts;
    int first_event;
    hist_wait_idle();
    first_event = sb.accepted.size();
    histogram_scan_begin(DENSE_FIRST);
    histogram_dense_triggers(10, 3, 6);
    reg_write(ADDR_LANES, 2);
    histogram_dense_triggers(10, 3, 6);
    hold_lanes(1);
    histogram_dense_triggers(6, 3, 6);
    reg_write(ADDR_LANES, 0);
    histogram_dense_triggers(4, 3, 6);
    wait_cycles(200);
    hold_lanes(0);
    histogram_dense_triggers(10, 3, 6);

    // The held write takes effect only with a stream admitted while LANES
    // holds it. Wait for its markers, because a stream admitted a few cycles
    // later would skip it and the test would see two changes instead of three.
    histogram_wait_markers(2, "the write made with the serializers held");
    reg_write(ADDR_LANES, 1);
    histogram_dense_triggers(10, 3, 6);
    histogram_scan_end(counts, "lane-count changes during a scan");
    finish_checks();
    if (sb.streams_checked == 0 || reasm.markers_seen < 3)
      tb_fail($sformatf("%0d lane-count changes seen", reasm.markers_seen));
    histogram_after_finish(counts, first_event, DENSE_FIRST, "lane-count changes during a scan");
  endtask

  // RESET IN MID-WALK AND IN MID-SCAN
  // Sync comes in the first cycle after the reset and the reads follow at
  // once, one idle symbol apart so that one lane drops none. They sample
  // inside the walk after reset, which must read as 0 for rows that held
  // counts before the reset, with BUSY set. A scan after the walk must
  // match the model.
  localparam int FULL_FIRST = (4 - 1) * MATRIX_QROWS;  // ccol 4 and qrow 0 to 63 of ccol 5

  function automatic sby_tb_hit_set histogram_full_window();
    /*verilator no_inline_task*/
    sby_tb_hit_set hits = histogram_hits(4, MATRIX_QROWS);
    merge(hits, histogram_hits(5, 64, 0, 63));
    return hits;
  endfunction

  task automatic histogram_read_sampled(int addr, longint sampled, output int id);
    /*verilator no_inline_task*/
    longint now;
    align_commands(now);
    if (sampled - 4 < now)
      tb_fail($sformatf("a read cannot sample in cycle %0d any more", sampled));
    cmd_idle(int'(sampled - 4 - now));
    id = sb.next_read_id;
    cmd_read(addr);
    wait_cmds();
  endtask

  task automatic histogram_reset_access(int cycles, int rows[]);
    /*verilator no_inline_task*/
    longint start;
    longint first_cycle;
    longint sampled;
    int id;
    int busy_id;
    int idle_id;
    int names[] = '{
        ADDR_HISTOGRAM_STATUS,
        ADDR_HISTOGRAM_DATA,
        ADDR_HISTOGRAM_ADDR,
        ADDR_HISTOGRAM_CTRL,
        ADDR_HISTOGRAM_FIRST,
        ADDR_HISTOGRAM_REGIONS
    };
    int expected[] = '{HISTOGRAM_BUSY, 0, 1, 0, 0, 0};

    watch_builder = 0;
    align_commands(start);
    cmd_reset(cycles);
    cmd_sync();
    first_cycle = start + longint'(cycles) + 1;
    id = sb.next_read_id;
    foreach (names[i]) begin
      cmd_read(names[i]);
      cmd_idle(1);
    end
    foreach (rows[i]) begin
      cmd_write(ADDR_HISTOGRAM_ADDR, rows[i] * HISTOGRAM_BINS + i % HISTOGRAM_BINS);
      cmd_read(ADDR_HISTOGRAM_DATA);
      cmd_idle(1);
    end
    wait_cmds();
    histogram_wait_read(id + names.size() + rows.size() - 1, "the reads after the reset");
    foreach (names[i]) begin
      if (sb.read_value[id+i] != expected[i])
        tb_fail($sformatf(
                "register 0x%02h reads 0x%04h right after the reset, expected 0x%04h",
                names[i],
                sb.read_value[id+i],
                expected[i]
                ));
    end
    if (sb.read_sel[id+1] != 0)
      tb_fail("the first HIST_DATA read after reset is not of row 0 bin 0");
    foreach (rows[i]) begin
      sampled = sb.read_cmd_cycle[id+names.size()+i] + 1;
      if (sampled >= first_cycle + HISTOGRAM_WALK)
        tb_fail($sformatf(
                "the read of row %0d sampled %0d cycles after the reset, past the walk",
                rows[i],
                sampled - first_cycle
                ));
      if (sb.read_value[id+names.size()+i] != 0 ||
          sb.read_sel[id+names.size()+i] != rows[i] * HISTOGRAM_BINS + i % HISTOGRAM_BINS)
        tb_fail($sformatf(
                "HIST_DATA of row %0d sampled %0d cycles into the walk after reset reads %0d (row and bin 0x%03h)",
                rows[i],
                sampled - first_cycle,
                sb.read_value[id+names.size()+i],
                sb.read_sel[id+names.size()+i]
                ));
    end
    if (sb.read_cmd_cycle[id] + 1 - first_cycle != 4)
      tb_fail("the first read after the reset did not sample in the fourth cycle after it");

    // BUSY until the walk has written its last row
    histogram_read_sampled(ADDR_HISTOGRAM_STATUS, first_cycle + HISTOGRAM_WALK - 8, busy_id);
    histogram_read_sampled(ADDR_HISTOGRAM_STATUS, first_cycle + HISTOGRAM_WALK + 8, idle_id);
    histogram_wait_read(idle_id, "HIST_STATUS after the walk");
    if (sb.read_value[busy_id] != HISTOGRAM_BUSY || sb.read_value[idle_id] != 0)
      tb_fail($sformatf(
              "HIST_STATUS reads 0x%04h 8 cycles before the end of the walk after reset and 0x%04h 8 cycles after it",
              sb.read_value[busy_id],
              sb.read_value[idle_id]
              ));
  endtask

  // After a reset ENABLE is clear, so a scan counts nothing. Then a scan
  // with ENABLE must match the model and the decoded streams.
  task automatic histogram_after_reset(string what);
    /*verilator no_inline_task*/
    histogram_counts_t counts;
    int first_event;
    histogram_watch_start();
    reg_write(ADDR_HISTOGRAM_FIRST, FULL_FIRST);
    sb.gen.push_directed(histogram_full_window());
    send_trigger('h61);
    drain();
    reg_expect(ADDR_HISTOGRAM_REGIONS, 0,
               "HIST_REGIONS after a scan with ENABLE at its reset value");
    first_event = sb.accepted.size();
    histogram_scan_begin(FULL_FIRST);
    sb.gen.push_directed(histogram_full_window());
    send_trigger('h62);
    histogram_dense_triggers(6, 3, 6);
    histogram_scan_end(counts, what);
    finish_checks();
    histogram_after_finish(counts, first_event, FULL_FIRST, what);
  endtask

  task automatic test_hist_reset_mid_walk();
    /*verilator no_inline_task*/
    histogram_counts_t counts;
    int rows[] = '{255, 200, 128, 64, 1};
    hist_wait_idle();
    histogram_watch_start();
    reg_write(ADDR_HISTOGRAM_FIRST, FULL_FIRST);
    reg_write(ADDR_HISTOGRAM_CTRL, HISTOGRAM_ENABLE);
    sb.gen.push_directed(histogram_full_window());
    send_trigger('h51);
    drain();
    reg_write(ADDR_HISTOGRAM_CTRL, 0);
    histogram_check_exact(counts, "before the clear");
    reg_write(ADDR_HISTOGRAM_CTRL, HISTOGRAM_CLEAR);
    wait_cycles(60);
    reg_expect(ADDR_HISTOGRAM_STATUS, HISTOGRAM_BUSY, "HIST_STATUS during the walk of the clear");
    histogram_reset_access(3, rows);
    histogram_after_reset("scan after a reset in mid-walk");
  endtask

  task automatic test_hist_reset_mid_scan();
    /*verilator no_inline_task*/
    histogram_counts_t counts;
    int rows[] = '{255, 191, 100, 30, 2};
    hist_wait_idle();
    reg_write(ADDR_LANES, 2);
    histogram_watch_start();
    reg_write(ADDR_HISTOGRAM_FIRST, FULL_FIRST);
    reg_write(ADDR_HISTOGRAM_CTRL, HISTOGRAM_ENABLE);
    sb.gen.push_directed(histogram_full_window());
    send_trigger('h51);
    drain();
    sb.gen.push_directed(histogram_full_window());
    send_trigger('h52);
    for (int i = 0; i < 6; i++) begin
      sb.gen.push_directed(histogram_full_window());
      send_trigger('h53 + i);
      cmd_idle(3);
    end
    histogram_wait_handing_on();
    wait_cycles(40);
    if (!histogram_handing_on(cycle - 16))
      tb_fail("the builder was not handing on when the reset came");
    histogram_reset_access(1, rows);
    histogram_after_reset("scan after a reset in mid-scan");
  endtask

  // ENABLE CLEAR NEVER HOLDS THE BUILDER
  // The same dense stimulus runs three times from a reset, on the same
  // serializer phase and with the same hits. Runs A and B differ only in
  // the data of their histogram writes: in B the window covers most regions
  // and CLEAR is written during the traffic, with ENABLE clear in both. B's
  // data blocks must leave in exactly the cycles of A's. In run C ENABLE is
  // set, which must slow the stream, so the comparison is known to see a hold.
  typedef struct {
    longint at;  // cycles after the run's start
    bit [63:0] data;
  } histogram_taken_t;

  histogram_taken_t histogram_runs[3][$];
  int histogram_counted[3];

  task automatic histogram_same_run(int kind);
    /*verilator no_inline_task*/
    sby_tb_rng run_rng = new(seed * 977 + 5);
    longint start;
    int first_value = (kind == 0) ? 0 : DENSE_FIRST;
    int ctrl_value = (kind == 0) ? 0 : (kind == 1) ? HISTOGRAM_CLEAR : HISTOGRAM_ENABLE;

    cmd_reset(4);
    cmd_sync();
    wait_cmds();
    wait_cycles(300);
    reg_write(ADDR_LANES, 2);
    sb.gen.directed.delete();
    sb.gen.rng.reseed(seed * 7919 + 31);
    timing_rng.reseed(seed * 31 + 11);
    histogram_align_phase(start);
    cmd_write(ADDR_HISTOGRAM_FIRST, first_value);
    cmd_write(ADDR_HISTOGRAM_CTRL, ctrl_value);
    for (int i = 0; i < 240; i++) begin
      sb.gen.push_directed(sb.gen.random_hits(5e-4));
      merge(sb.gen.directed[$], histogram_hits_from(run_rng, 10, 24));
      cmd_trigger(i & 'hFF);
      cmd_idle(3 + run_rng.below(4));
      if (i % 60 == 30) begin
        cmd_write(ADDR_HISTOGRAM_CTRL, ctrl_value);
        cmd_read(ADDR_HISTOGRAM_DATA);
      end
      histogram_wait_symbols(30);
    end
    wait_cmds();
    drain();
    reg_read(ADDR_HISTOGRAM_REGIONS, histogram_counted[kind]);
    histogram_runs[kind].delete();
    foreach (sb.blocks[b])
      histogram_runs[kind].push_back('{sb.block_cycle[b] - start, sb.blocks[b]});
    $display("run %0d: %0d of %0d triggers accepted, %0d data blocks, HIST_REGIONS %0d", kind,
             sb.accepted.size(), sb.trigger_outcome.size(), sb.blocks.size(),
             histogram_counted[kind]);
  endtask

  function automatic sby_tb_hit_set histogram_hits_from(sby_tb_rng rng, int ccol, int count);
    /*verilator no_inline_task*/
    sby_tb_hit_set hits = new();
    for (int i = 0; i < count; i++)
    hits.add_region(ccol, rng.below(MATRIX_QROWS), 1 + rng.below('hFFFF), {rng.next(), rng.next()});
    return hits;
  endfunction

  task automatic test_hist_disabled_no_hold();
    /*verilator no_inline_task*/
    int differ = -1;
    for (int kind = 0; kind < 3; kind++) histogram_same_run(kind);
    finish_checks();
    $display(
        "same stimulus: %0d data blocks, last taken %0d cycles after the start with ENABLE clear, %0d with ENABLE set",
        histogram_runs[0].size(), histogram_runs[0][$].at, histogram_runs[2][$].at);
    if (histogram_runs[1].size() != histogram_runs[0].size())
      tb_fail($sformatf(
              "%0d data blocks with the window and CLEAR, %0d without",
              histogram_runs[1].size(),
              histogram_runs[0].size()
              ));
    foreach (histogram_runs[0][b])
      if (histogram_runs[1][b].at != histogram_runs[0][b].at || histogram_runs[1][b].data != histogram_runs[0][b].data) begin
        tb_fail($sformatf(
                "data block %0d taken %0d cycles after the start with ENABLE clear, the window and CLEAR, and %0d without",
                b,
                histogram_runs[1][b].at,
                histogram_runs[0][b].at
                ));
      end
    if (histogram_counted[0] != 0 || histogram_counted[1] != 0)
      tb_fail($sformatf(
              "HIST_REGIONS reads %0d and %0d with ENABLE clear",
              histogram_counted[0],
              histogram_counted[1]
              ));
    if (histogram_counted[2] == 0) tb_fail("nothing counted with ENABLE set");
    foreach (histogram_runs[0][b])
      if (differ < 0 && (b >= histogram_runs[2].size() || histogram_runs[2][b].at != histogram_runs[0][b].at))
        differ = b;
    if (differ < 0)
      tb_fail("the stream leaves in the same cycles with ENABLE set, so no hold was seen");
    $display("with ENABLE set the stream first differs at data block %0d", differ);
  endtask

  // HIST_DATA READS DURING A WALK
  // Every row of the window holds a count. Reads that sample while a
  // clear's walk runs return 0 for any row, and each still steps HIST_ADDR.
  task automatic test_hist_read_during_walk();
    /*verilator no_inline_task*/
    histogram_counts_t counts;
    longint start;
    longint strobe;
    longint sampled;
    int rows[] = '{255, 254, 128, 0};
    int first_id;
    int reads = 0;
    int count;
    int sel;
    hist_wait_idle();
    reg_write(ADDR_HISTOGRAM_FIRST, FULL_FIRST);
    reg_write(ADDR_HISTOGRAM_CTRL, HISTOGRAM_ENABLE);
    histogram_watch_start();
    sb.gen.push_directed(histogram_full_window());
    send_trigger('h71);
    drain();
    reg_write(ADDR_HISTOGRAM_CTRL, 0);
    histogram_check_exact(counts, "the full window");
    for (int r = 0; r < HISTOGRAM_ROWS; r++) begin
      count = 0;
      for (int b = 0; b < HISTOGRAM_BINS; b++) count += counts[r*HISTOGRAM_BINS+b];
      if (count == 0) tb_fail($sformatf("row %0d holds no count before the walk", r));
    end

    wait_quiet(40);
    align_commands(start);
    cmd_write(ADDR_HISTOGRAM_CTRL, HISTOGRAM_CLEAR);
    strobe   = start + 9;
    first_id = sb.next_read_id;
    foreach (rows[i]) begin
      cmd_write(ADDR_HISTOGRAM_ADDR, rows[i] * HISTOGRAM_BINS + 15 - i);
      cmd_read(ADDR_HISTOGRAM_DATA);
      cmd_idle(1);
      cmd_read(ADDR_HISTOGRAM_DATA);
      cmd_idle(1);
      reads += 2;
    end
    for (int i = 0; i < 30; i++) begin
      cmd_read(ADDR_HISTOGRAM_DATA);
      cmd_idle(1);
      reads++;
    end
    wait_cmds();
    histogram_wait_read(first_id + reads - 1, "the reads during the walk");
    for (int i = 0; i < reads; i++) begin
      sampled = sb.read_cmd_cycle[first_id+i] + 1;
      if (i < 2 * rows.size()) sel = rows[i/2] * HISTOGRAM_BINS + 15 - i / 2 + i % 2;
      else
        sel = (rows[rows.size()-1] * HISTOGRAM_BINS + 15 - (rows.size() - 1) + 2 + i - 2 * rows.size()) % HISTOGRAM_COUNTERS;
      if (sampled <= strobe || sampled > strobe + HISTOGRAM_WALK)
        tb_fail($sformatf(
                "read %0d sampled %0d cycles after the clear strobe, outside the walk",
                i,
                sampled - strobe
                ));
      if (sb.read_value[first_id+i] != 0 || sb.read_sel[first_id+i] != (sel % HISTOGRAM_COUNTERS))
        tb_fail($sformatf(
                "HIST_DATA read %0d sampled %0d cycles into a walk reads %0d for row %0d bin %0d, expected 0 for row %0d bin %0d",
                i,
                sampled - strobe,
                sb.read_value[first_id+i],
                sb.read_sel[first_id+i] / 16,
                sb.read_sel[first_id+i] % 16,
                (sel % HISTOGRAM_COUNTERS) / 16,
                sel % 16
                ));
    end
    reg_expect(ADDR_HISTOGRAM_ADDR, (sel + 1) % HISTOGRAM_COUNTERS,
               "HIST_ADDR after the reads during the walk");
    histogram_check_exact(counts, "after the walk");
    if (histogram_total(counts) != 0) tb_fail("counts left after the walk");
    finish_checks();
    histogram_check_watch();
  endtask

  // HIST_DATA READS OF A ROW BEING COUNTED
  // Region R (ccol 20, qrow 77) has 16 hit pixels with ToT 0 to 15, so each
  // counted R adds exactly 1 to every bin of its row and a counter reads the
  // number of R counted. A read includes exactly the regions that
  // HIST_REGIONS has counted by the end of its sampling cycle r, which a
  // HIST_REGIONS read sampling in r + 1 returns.
  //
  // Sweep: on an idle chip, an event of 10 other regions in the window and
  // three events of R, triggers three cycles apart, then one read sampling
  // o cycles after the first trigger's last symbol, for every o of the sweep
  // and for HIST_REGIONS and HIST_DATA in separate trials. The hand-on
  // cycles must repeat from trial to trial. For every o, HIST_DATA must
  // read the R regions among the first HIST_REGIONS(o + 1) counted.
  //
  // Calibration: a trigger with R every 12 cycles while HIST_REGIONS and
  // HIST_DATA are read in turn, three cycles apart. Each HIST_DATA value
  // must be the R count of a number of regions between the HIST_REGIONS
  // reads around it, and never fall.
  localparam int PIPE_CCOL = 20;
  localparam int PIPE_QROW = 77;
  localparam int PIPE_ROW = 100;
  localparam int PIPE_FIRST = (PIPE_CCOL - 1) * MATRIX_QROWS + PIPE_QROW - PIPE_ROW;
  localparam int PIPE_LEAD = 10;
  localparam int PIPE_REPEATS = 3;
  localparam int PIPE_FROM = 13;  // the earliest sampling cycle after the triggers
  localparam int PIPE_TO = 110;

  function automatic sby_tb_hit_set histogram_pipe_region();
    /*verilator no_inline_task*/
    sby_tb_hit_set hits = new();
    bit [63:0] tot;
    for (int p = 0; p < 16; p++) tot[4*p+:4] = 4'(p);
    hits.add_region(PIPE_CCOL, PIPE_QROW, 'hFFFF, tot);
    return hits;
  endfunction

  longint histogram_pattern[$];  // hand-on cycles of the first trial, from its start

  sby_tb_hit_set histogram_lead;  // the same other regions in every trial

  task automatic histogram_pipe_trial(int offset, bit data, int trial, output int value,
                                      output bit repeated);
    /*verilator no_inline_task*/
    longint start;
    longint seen[$];
    int id;
    wait_quiet(40);
    hist_wait_idle();
    if (data) reg_write(ADDR_HISTOGRAM_ADDR, PIPE_ROW * HISTOGRAM_BINS + trial % HISTOGRAM_BINS);
    wait_cycles(8);
    histogram_align_phase(start);
    if (histogram_lead == null) histogram_lead = histogram_hits(PIPE_CCOL, PIPE_LEAD, 0, 60);
    sb.gen.push_directed(histogram_lead);
    send_trigger('hA0);
    for (int i = 0; i < PIPE_REPEATS; i++) begin
      sb.gen.push_directed(histogram_pipe_region());
      send_trigger('hA1 + i);
    end
    cmd_idle(offset - PIPE_FROM);
    id = sb.next_read_id;
    cmd_read(data ? ADDR_HISTOGRAM_DATA : ADDR_HISTOGRAM_REGIONS);
    wait_cmds();
    if (sb.read_cmd_cycle[id] + 1 != start + 3 + longint'(offset))
      tb_fail($sformatf(
              "the read sampled in cycle %0d, the trial needs %0d",
              sb.read_cmd_cycle[id] + 1,
              start + 3 + longint'(offset)
              ));
    histogram_wait_read(id, "the read of the sweep");
    value = sb.read_value[id];
    if (data && sb.read_sel[id] != PIPE_ROW * HISTOGRAM_BINS + trial % HISTOGRAM_BINS)
      tb_fail("the HIST_DATA read of the sweep carries another row or bin");
    wait_quiet(40);
    foreach (sent_slots[i])
      if (sent_slots[i].has_region && sent_slots[i].cycle > start)
        seen.push_back(sent_slots[i].cycle - start);
    if (histogram_pattern.size() == 0) histogram_pattern = seen;
    if (seen.size() != histogram_pattern.size())
      tb_fail($sformatf(
              "trial %0d handed on %0d regions, the first trial %0d",
              trial,
              seen.size(),
              histogram_pattern.size()
              ));
    // A HIST_DATA read delays the counting after its sampling cycle, and
    // with it the later hand-ons
    repeated = 1;
    foreach (seen[i])
      if ((!data || histogram_pattern[i] <= 3 + offset) && seen[i] != histogram_pattern[i])
        repeated = 0;
  endtask

  task automatic test_hist_read_pipeline_exact();
    /*verilator no_inline_task*/
    histogram_counts_t counts;
    histogram_region_t regions[$];
    int regions_read[int];
    int data_read[int];
    int trial = 0;
    int first_id;
    int retries = 0;
    bit repeated;
    int value;
    int expected;
    int data_from = -1;
    int regions_from = -1;
    int data_ids[$];
    int regions_ids[$];
    int first_event;
    int base_regions;
    int base_count;
    int r_count[$];
    int low;
    int high;
    int pinned = 0;
    int last_value = -1;
    int found;
    int dropped;
    int delta;
    string pattern_text = "";

`ifdef SBY_NETLIST
    tb_fail(
        "the hand-on cycles need the builder's output handshake, which the netlist does not keep");
`endif
    hist_wait_idle();
    reg_write(ADDR_LANES, 2);
    sb.gen.push_empty(1);
    send_trigger('h9F);
    drain();
    reg_write(ADDR_HISTOGRAM_FIRST, PIPE_FIRST);
    reg_write(ADDR_HISTOGRAM_CTRL, HISTOGRAM_ENABLE);
    histogram_watch_start();

    // Sweep
    for (int offset = PIPE_FROM; offset <= PIPE_TO; offset++) begin
      for (int kind = 0; kind < 2; kind++) begin
        // A trial whose hand-ons moved is run again
        repeated = 0;
        for (int attempt = 0; attempt < 4 && !repeated; attempt++) begin
          histogram_pipe_trial(offset, kind == 1, trial, value, repeated);
          if (kind == 1) data_read[offset] = value - PIPE_REPEATS * trial;
          else regions_read[offset] = value - (PIPE_LEAD + PIPE_REPEATS) * trial;
          trial++;
          if (!repeated) retries++;
        end
        if (!repeated)
          tb_fail($sformatf(
                  "four trials at offset %0d handed their regions on in other cycles than the first",
                  offset
                  ));
      end
      if (data_from < 0 && data_read[offset] > 0) data_from = offset;
      if (regions_from < 0 && regions_read[offset] > 0) regions_from = offset;
    end
    foreach (data_read[o]) begin
      if (data_read[o] < 0 || data_read[o] > PIPE_REPEATS || regions_read[o] < 0 ||
          regions_read[o] > PIPE_LEAD + PIPE_REPEATS)
        tb_fail($sformatf(
                "at offset %0d HIST_DATA reads %0d more and HIST_REGIONS %0d more than before the trial",
                o,
                data_read[o],
                regions_read[o]
                ));
      if (o % 8 == 0)
        pattern_text = {pattern_text, $sformatf(" %0d:%0d/%0d", o, regions_read[o], data_read[o])};
      if (!regions_read.exists(o + 1)) continue;
      expected = regions_read[o+1] - PIPE_LEAD;
      if (expected < 0) expected = 0;
      if (data_read[o] != expected)
        tb_fail($sformatf(
                "HIST_DATA sampling %0d cycles after the first trigger holds %0d regions of the row, HIST_REGIONS one cycle later reads %0d, so %0d were counted",
                o,
                data_read[o],
                regions_read[o+1],
                expected
                ));
    end
    $display("sweep, offset:HIST_REGIONS/HIST_DATA added:%s (%0d trials run again)", pattern_text,
             retries);
    if (regions_from <= PIPE_FROM || data_read[PIPE_TO] != PIPE_REPEATS)
      tb_fail("the sweep does not span the counting of the trial's regions");
    $display(
        "first region counted by a read sampling %0d cycles after the trigger, first R in HIST_DATA at %0d",
        regions_from, data_from);

    // Calibration workload
    wait_quiet(40);
    hist_wait_idle();
    reg_write(ADDR_SERVICE_PERIOD, 1);
    reg_read(ADDR_READBACK_DROPPED, dropped);
    reg_read(ADDR_HISTOGRAM_REGIONS, base_regions);
    histogram_counter(PIPE_ROW * HISTOGRAM_BINS, base_count);
    first_event = sb.accepted.size();
    reg_write(ADDR_HISTOGRAM_ADDR, PIPE_ROW * HISTOGRAM_BINS);
    first_id = sb.next_read_id;
    for (int i = 0; i < 240; i++) begin
      if (i % 8 == 0 && i > 0) cmd_write(ADDR_HISTOGRAM_ADDR, PIPE_ROW * HISTOGRAM_BINS);
      sb.gen.push_directed(histogram_pipe_region());
      if (i % 5 == 0) merge(sb.gen.directed[$], histogram_hits(PIPE_CCOL, 1, 0, 60));
      send_trigger(i);
      regions_ids.push_back(first_id + 2 * i);
      cmd_read(ADDR_HISTOGRAM_REGIONS);
      data_ids.push_back(first_id + 2 * i + 1);
      cmd_read(ADDR_HISTOGRAM_DATA);
      histogram_wait_symbols(20);
    end
    wait_cmds();
    drain();
    hist_wait_idle();
    counter_delta(ADDR_READBACK_DROPPED, dropped, delta);
    sb.allowed_read_drops += delta;
    histogram_check_exact(counts, "after the calibration workload");
    finish_checks();
    histogram_check_watch();

    // Counted order is stream order: R counts of the first n regions
    histogram_decoded(first_event, regions);
    r_count.push_back(0);
    foreach (regions[i]) begin
      if (regions[i].number < PIPE_FIRST || regions[i].number >= PIPE_FIRST + HISTOGRAM_ROWS)
        continue;
      r_count.push_back(r_count[$] + (regions[i].number == PIPE_FIRST + PIPE_ROW));
    end
    foreach (data_ids[i]) begin
      if (!sb.read_value.exists(data_ids[i])) continue;
      value = sb.read_value[data_ids[i]] - base_count;
      low   = -1;
      high  = -1;
      if (sb.read_value.exists(regions_ids[i])) low = sb.read_value[regions_ids[i]] - base_regions;
      if (i + 1 < regions_ids.size() && sb.read_value.exists(regions_ids[i+1]))
        high = sb.read_value[regions_ids[i+1]] - base_regions;
      if (low < 0) low = 0;
      if (high < 0 || high >= r_count.size()) high = r_count.size() - 1;
      found = 0;
      for (int n = low; n <= high; n++) if (r_count[n] == value) found = 1;
      if (!found)
        tb_fail($sformatf(
                "HIST_DATA read %0d holds %0d regions of the row, but the %0d to %0d regions counted around it hold %0d to %0d",
                i,
                value,
                low,
                high,
                r_count[low],
                r_count[high]
                ));
      if (r_count[low] == r_count[high]) pinned++;
      if (value < last_value)
        tb_fail($sformatf("HIST_DATA read %0d of the row reads %0d after %0d", i, value, last_value
                ));
      last_value = value;
    end
    $display(
        "calibration: %0d HIST_DATA reads, %0d of them pinned to one count by the HIST_REGIONS reads around them",
        data_ids.size(), pinned);
  endtask

  task automatic run_hist_meet_test(string name, output bit found);
    /*verilator no_inline_task*/
    found = 1;
    case (name)
      "hist_regs": test_hist_regs();
      "hist_gating_wake": test_hist_gating_wake();
      "hist_regions_clear_in_flight": test_hist_regions_clear_in_flight();
      "hist_first_mid_scan": test_hist_first_mid_scan();
      "hist_chip_clear": test_hist_chip_clear();
      "hist_link_test": test_hist_link_test();
      "hist_lane_change": test_hist_lane_change();
      "hist_reset_mid_walk": test_hist_reset_mid_walk();
      "hist_reset_mid_scan": test_hist_reset_mid_scan();
      "hist_disabled_no_hold": test_hist_disabled_no_hold();
      "hist_read_during_walk": test_hist_read_during_walk();
      "hist_read_pipeline_exact": test_hist_read_pipeline_exact();
      default: found = 0;
    endcase
  endtask
