module tb_eoc_buffer;
  import sby_pkg::*;

  localparam int unsigned CLK_PERIOD = 10;
  localparam int unsigned WATCHDOG_CYCLES = 300000;
  localparam int unsigned WAIT_LIMIT = 5000;
  localparam int unsigned STARVE_LIMIT = 12;
  localparam int unsigned WINDOW = 56;  // segments in flight, under the 64 ITAGs
  localparam int unsigned ITAGL_VALUES = 1 << ITAGL_W;
  localparam int unsigned HELD_REGIONS = 396;  // group capacity of the specification

  typedef enum int {
    POP_NONE,
    POP_ALL,
    POP_RANDOM
  } pop_mode_t;

  typedef struct {
    sby_eoc_wr_t wr;
    int gap_before;
  } plan_t;

  // CLOCK, RESET AND GATE
  logic clk;
  logic rst_n = 1'b0;
  logic clk_req;
  logic gate_en;
  logic gclk;
  bit gate_off;  // every edge reaches the buffer, so its own clock-request assertion sees idle cycles

  initial begin
    clk = 1'b0;
    forever #(CLK_PERIOD / 2) clk = ~clk;
  end

  // Same behaviour as the branch gate: the enable is latched while the clock
  // is low, so a wrong request loses an edge and the model sees it.
  always_latch begin
    if (!clk) gate_en = clk_req || !rst_n || gate_off;
  end
  assign gclk = clk & gate_en;

  // DUT
  logic clear;
  itagl_t alloc_ptr;
  logic wr_valid;
  sby_eoc_wr_t wr;
  logic [EOC_FREE_W-1:0] free_slots;
  logic [EOC_VIEW-1:0] ent_valid;
  sby_entry_t [EOC_VIEW-1:0] ent;
  logic [POP_W-1:0] pop;
  itagl_t commit_ptr;
  logic empty;
  logic overflow;

  sby_eoc_buffer u_dut (
      .i_clk       (gclk),
      .i_rst_n     (rst_n),
      .i_clear     (clear),
      .i_alloc_ptr (alloc_ptr),
      .i_wr_valid  (wr_valid),
      .i_wr        (wr),
      .o_free_slots(free_slots),
      .o_ent_valid (ent_valid),
      .o_ent       (ent),
      .i_pop       (pop),
      .o_commit_ptr(commit_ptr),
      .o_empty     (empty),
      .o_overflow  (overflow),
      .o_clk_req   (clk_req)
  );

  // MACRO PINS
  logic [EOC_MACROS-1:0] macro_men;
  logic [EOC_MACROS-1:0] macro_wen;
  logic [EOC_MACROS-1:0] macro_ren;

  for (genvar m = 0; m < EOC_MACROS; m++) begin : g_pins
    assign macro_men[m] = u_dut.u_sram.g_macro[m].u_macro.A_MEN;
    assign macro_wen[m] = u_dut.u_sram.g_macro[m].u_macro.A_WEN;
    assign macro_ren[m] = u_dut.u_sram.g_macro[m].u_macro.A_REN;
  end

  // RANDOM NUMBERS
  int unsigned seed;  // from +SEED
  int unsigned rng_state = 32'h1;

  // +SEED=1 leaves the base unchanged. A zero state is replaced, since xorshift
  // never leaves it.
  function automatic int unsigned stream_seed(input int unsigned base);
    int unsigned state;
    state = base ^ ((seed - 32'd1) * 32'h9E37_79B9);
    return (state == '0) ? 32'h1 : state;
  endfunction

  function automatic int unsigned rand32();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic int unsigned rand_below(int unsigned limit);
    return rand32() % limit;
  endfunction

  // REFERENCE MODEL
  sby_entry_t model_queue[$];
  longint appended;
  longint popped;
  itagl_t model_commit;
  bit seg_lost;
  bit seg_cut;  // segment has lost a region, so the rest of it is dropped
  int seg_arrivals;
  int seg_first_drop;
  bit seg_has_region;
  longint seg_last_seq;
  bit expect_overflow;
  bit seg_nonempty[ITAGL_VALUES];
  int open_entries;  // accepted regions of the segment still being written
  int open_row;  // regions of the open combining row, left out of o_empty
  int starved_cycles;
  itagl_t builder_itag;

  // STATISTICS
  longint cycles;
  longint gated_cycles;
  longint men_cycles;
  longint wen_cycles;
  longint ren_cycles;
  longint drops;
  longint overflow_strobes;
  longint popped_total;
  longint empty_open_row[3];  // cycles with o_empty high, by open row count

  // DRIVER STATE
  plan_t plan[$];
  pop_mode_t pop_mode;
  int reset_cycles;
  bit clear_request;
  bit seg_started;
  bit last_was_end;
  bit end_gap;  // no region in the cycle after a segment end
  int alloc_ahead;
  longint back_to_back;  // regions written in the cycle after a segment end

  // Actions of the cycle just driven, applied to the model at the next edge.
  bit act_reset;
  bit act_clear;
  itagl_t act_alloc;
  bit act_write;
  sby_eoc_wr_t act_wr;
  bit act_drop;
  int act_pop;
  bit act_rd;
  bit act_wr_sram;
  bit act_lost_cycle;
  bit reset_seen;
  longint sram_balance;  // rows written minus rows read since the last reset or clear

  task automatic fail(input string reason);
    $display("TEST eoc_buffer FAIL: %s (cycle %0d)", reason, cycles);
    $fatal(1, "eoc_buffer: %s", reason);
  endtask

  function automatic bit older(input itagl_t a, input itagl_t b);
    return itag_older(a, b);
  endfunction

  // MODEL UPDATE
  task automatic model_reset(input itagl_t start);
    model_queue.delete();
    popped = appended;
    open_entries = 0;
    open_row = 0;
    starved_cycles = 0;
    model_commit = start;
    seg_lost = 1'b0;
    seg_cut = 1'b0;
    seg_arrivals = 0;
    seg_first_drop = -1;
    seg_has_region = 1'b0;
    expect_overflow = 1'b0;
    builder_itag = start;
  endtask

  task automatic model_update();
    sby_entry_t entry;
    bit truncated;
    int position;
    expect_overflow = 1'b0;
    if (act_reset) begin
      model_reset('0);
      reset_seen   = 1'b1;
      sram_balance = 0;
      return;
    end
    sram_balance += longint'(act_wr_sram) - longint'(act_rd);
    if (act_clear) begin
      model_reset(act_alloc);
      sram_balance = 0;
      return;
    end

    // pops
    for (int i = 0; i < act_pop; i++) begin
      entry = model_queue.pop_front();
      if (entry.itag == model_commit) open_entries--;
      popped++;
      popped_total++;
      if (older(builder_itag, entry.itag)) begin
        builder_itag = entry.itag;
      end
      if (entry.seg_end) begin
        builder_itag = entry.itag + itagl_t'(1);
      end
    end

    // write
    if (act_write) begin
      if (act_wr.itag != model_commit) fail("testbench wrote out of ITAG order");
      if (act_wr.has_region) begin
        seg_arrivals++;
        if (act_drop) begin
          if (!seg_cut) seg_first_drop = seg_arrivals - 1;
          seg_lost = 1'b1;
          seg_cut = 1'b1;
          expect_overflow = 1'b1;
          drops++;
        end else begin
          entry = '0;
          entry.itag = act_wr.itag;
          entry.gcol = act_wr.gcol;
          entry.qrow = act_wr.qrow;
          entry.hitmap = act_wr.hitmap;
          entry.tot = act_wr.tot;
          model_queue.push_back(entry);
          seg_last_seq = appended;
          appended++;
          seg_has_region = 1'b1;
          open_entries++;
          open_row = (open_row == 2) ? 1 : open_row + 1;
          seg_nonempty[act_wr.itag] = 1'b1;
        end
      end
      if (act_wr.seg_trunc) seg_lost = 1'b1;
      if (act_wr.seg_end) begin
        truncated = seg_lost;
        if (seg_has_region && !truncated) begin
          if (seg_last_seq < popped) fail("last region of a segment was shown before its end");
          position = int'(seg_last_seq - popped);
          entry = model_queue[position];
          entry.seg_end = 1'b1;
          model_queue[position] = entry;
        end
        if (truncated) begin
          entry = '0;
          entry.itag = act_wr.itag;
          entry.flag_only = 1'b1;
          entry.seg_end = 1'b1;
          model_queue.push_back(entry);
          appended++;
          seg_nonempty[act_wr.itag] = 1'b1;
        end
        model_commit = model_commit + itagl_t'(1);
        seg_lost = 1'b0;
        seg_cut = 1'b0;
        seg_arrivals = 0;
        seg_has_region = 1'b0;
        open_entries = 0;
        open_row = 0;
      end
    end
  endtask

  // OUTPUT CHECKS
  task automatic check_outputs();
    int shown;
    bit rule_empty;
    if (!reset_seen) return;
    if (commit_ptr !== model_commit) begin
      fail($sformatf("commit pointer %0d, expected %0d", commit_ptr, model_commit));
    end
    // Regions are paired in the open row, and a full pair stays there until
    // the segment's next region or its end, so the row holds the newest one
    // or two regions of the open segment. They cannot be popped before their
    // row closes, and o_empty leaves them out.
    if (model_queue.size() < open_row) fail("a region of the open row was popped");
    if (empty !== (model_queue.size() == open_row)) begin
      fail($sformatf(
           "o_empty %0b with %0d entries held, %0d of them in the open row",
           empty,
           model_queue.size(),
           open_row
           ));
    end
    if (empty) empty_open_row[open_row]++;
    if (overflow !== expect_overflow) fail("o_overflow does not match the dropped region");
    if (overflow) overflow_strobes++;
    if (free_slots > EOC_FREE_W'(EOC_SLOTS)) fail("o_free_slots above 512");

    shown = 0;
    for (int k = 0; k < EOC_VIEW; k++) begin
      if (ent_valid[k]) begin
        if (k != shown) fail("o_ent_valid is not a prefix");
        shown++;
      end
    end
    if (shown > model_queue.size()) fail("more entries shown than held");

    // Entries of ended segments must reach the view within a few cycles in
    // which the builder takes nothing.
    if (shown < EOC_VIEW && shown < model_queue.size() - open_entries && act_pop == 0) begin
      starved_cycles++;
      if (starved_cycles > STARVE_LIMIT) fail("stored entries never reach the view");
    end else begin
      starved_cycles = 0;
    end
    for (int k = 0; k < shown; k++) begin
      if (ent[k] !== model_queue[k]) begin
        fail($sformatf(
             "entry %0d: itag %0d flag %0b qrow %0d map %h end %0b, expected itag %0d flag %0b qrow %0d map %h end %0b",
             k,
             ent[k].itag,
             ent[k].flag_only,
             ent[k].qrow,
             ent[k].hitmap,
             ent[k].seg_end,
             model_queue[k].itag,
             model_queue[k].flag_only,
             model_queue[k].qrow,
             model_queue[k].hitmap,
             model_queue[k].seg_end
             ));
      end
    end

    // The builder's rule for an empty segment must never skip entries.
    rule_empty = older(builder_itag, commit_ptr) &&
        (empty || (ent_valid[0] && older(builder_itag, ent[0].itag)));
    if (rule_empty) begin
      if (seg_nonempty[builder_itag]) fail("builder rule finds a segment with entries empty");
      builder_itag = builder_itag + itagl_t'(1);
    end
  endtask

  // DRIVER
  function automatic sby_eoc_wr_t random_region();
    sby_eoc_wr_t region;
    region = '0;
    region.has_region = 1'b1;
    region.gcol = GCOL_W'(rand_below(CCOL_PER_GROUP));
    region.qrow = QROW_W'(rand_below(NUM_QROW));
    region.hitmap = HITMAP_W'(rand_below(32'hFFFF) + 1);
    region.tot = {rand32(), rand32()};
    return region;
  endfunction

  function automatic bit window_full();
    itagl_t distance;
    if (model_queue.size() == 0) return 1'b0;
    distance = model_commit - model_queue[0].itag;
    return int'(distance) >= int'(WINDOW);
  endfunction

  task automatic drive();
    int shown;
    bit can_write;
    bit follows_end;
    clear = 1'b0;
    wr_valid = 1'b0;
    wr = '0;
    pop = '0;
    act_reset = 1'b0;
    act_clear = 1'b0;
    act_write = 1'b0;
    act_drop = 1'b0;
    act_pop = 0;
    if (alloc_ahead == 0 || rand_below(8) == 0) alloc_ahead = 1 + int'(rand_below(6));
    alloc_ptr = model_commit + itagl_t'(alloc_ahead);
    act_alloc = alloc_ptr;

    if (reset_cycles > 0) begin
      rst_n = 1'b0;
      reset_cycles--;
      act_reset = 1'b1;
      plan.delete();
      seg_started  = 1'b0;
      last_was_end = 1'b0;
      return;
    end
    rst_n = 1'b1;

    shown = 0;
    for (int k = 0; k < EOC_VIEW; k++) shown += int'(ent_valid[k]);
    case (pop_mode)
      POP_ALL: pop = POP_W'(shown);
      POP_RANDOM: pop = POP_W'(rand_below(shown + 1));
      default: pop = '0;
    endcase
    act_pop   = int'(pop);

    // With end_gap set, a region never follows a segment end in the next
    // cycle, which is the timing of the sequencer.
    can_write = plan.size() > 0;
    if (can_write && plan[0].gap_before > 0) begin
      plan[0].gap_before--;
      can_write = 1'b0;
    end
    if (can_write && end_gap && last_was_end && plan[0].wr.has_region) can_write = 1'b0;
    if (can_write && !seg_started && window_full()) can_write = 1'b0;
    follows_end  = last_was_end;
    last_was_end = 1'b0;
    if (can_write) begin
      if (follows_end && plan[0].wr.has_region) back_to_back++;
      wr = plan[0].wr;
      wr.itag = model_commit;
      wr_valid = 1'b1;
      void'(plan.pop_front());
      // ITAGs are reused, so a segment's first write clears its entry flag
      if (!seg_started) seg_nonempty[wr.itag] = 1'b0;
      seg_started = !wr.seg_end;
      last_was_end = wr.seg_end;
      act_write = 1'b1;
      act_wr = wr;
      act_drop = wr.has_region && ((free_slots == '0) || seg_cut);
    end

    if (clear_request) begin
      clear = 1'b1;
      clear_request = 1'b0;
      act_clear = 1'b1;
      act_write = 1'b0;
      plan.delete();
      seg_started  = 1'b0;
      last_was_end = 1'b0;
    end
  endtask

  task automatic sample_after_drive();
    logic men;
    logic wen;
    logic ren;
    men = macro_men[0];
    wen = macro_wen[0];
    ren = macro_ren[0];
    if (macro_men != {EOC_MACROS{men}} || macro_wen != {EOC_MACROS{wen}} ||
        macro_ren != {EOC_MACROS{ren}}) begin
      fail("macros disagree on chip select");
    end
    if (men && !(wen ^ ren)) fail("chip select without exactly one access");
    if (!men && (wen || ren)) fail("access without chip select");
    if (rst_n) begin
      men_cycles += longint'(men);
      wen_cycles += longint'(wen);
      ren_cycles += longint'(ren);
      gated_cycles += longint'(clk_req);
    end
    act_rd = ren;
    act_wr_sram = wen;
    act_lost_cycle = rst_n && (u_dut.sram_count_r != '0) && !men;
  endtask

  // One clock cycle: apply the last edge to the model, check, drive, sample.
  task automatic step();
    @(negedge clk);
    cycles++;
    model_update();
    check_outputs();
    drive();
    #1;
    sample_after_drive();
  endtask

  task automatic run(input int count);
    repeat (count) step();
  endtask

  // PLANNING
  task automatic plan_push(input sby_eoc_wr_t write, input int gap);
    plan_t item;
    item.wr = write;
    item.gap_before = gap;
    plan.push_back(item);
  endtask

  // Regions of one segment. The end rides on the last region unless
  // separate_end asks for a region-less closing write.
  task automatic plan_segment(input int regions, input bit truncated, input bit separate_end,
                              input int gap);
    sby_eoc_wr_t write;
    for (int i = 0; i < regions; i++) begin
      write = random_region();
      write.seg_end = (i == regions - 1) && !separate_end;
      write.seg_trunc = write.seg_end && truncated;
      plan_push(write, (i == 0) ? gap : 0);
    end
    if (regions == 0 || separate_end) begin
      write = '0;
      write.seg_end = 1'b1;
      write.seg_trunc = truncated;
      plan_push(write, (regions == 0) ? gap : 0);
    end
  endtask

  task automatic wait_plan_done();
    int waited;
    waited = 0;
    while (plan.size() > 0) begin
      // A builder that takes nothing would hold the window shut for good.
      if (pop_mode == POP_NONE && !seg_started && window_full()) pop_mode = POP_ALL;
      step();
      waited++;
      if (waited > int'(WAIT_LIMIT) * 10) fail("write plan never completed");
    end
  endtask

  task automatic drain();
    int waited;
    wait_plan_done();
    pop_mode = POP_ALL;
    waited   = 0;
    while (model_queue.size() > 0 || !empty) begin
      step();
      waited++;
      if (waited > int'(WAIT_LIMIT)) fail("buffer did not drain");
    end
    run(4);
    if (builder_itag != model_commit) fail("builder did not reach the commit pointer");
    if (sram_balance != 0) fail("SRAM rows written and read differ after a drain");
  endtask

  task automatic apply_reset(input int count);
    reset_cycles = count;
    run(count);
  endtask

  // TESTS
  task automatic test_write_after_reset();
    plan_segment(1, 1'b0, 1'b0, 0);
    plan_segment(2, 1'b0, 1'b0, 0);
    step();
    if (!act_write) fail("no write in the first cycle after reset");
    drain();
    $display("first write after reset: ok");
  endtask

  task automatic test_empty_segments();
    longint gated_before;
    longint men_before;
    itagl_t start;
    pop_mode = POP_ALL;
    run(4);
    start = model_commit;
    gated_before = gated_cycles;
    men_before = men_cycles;
    for (int i = 0; i < 20; i++) plan_segment(0, 1'b0, 1'b0, i % 3);
    wait_plan_done();
    run(20);
    if (model_commit != start + itagl_t'(20)) fail("commit pointer missed empty segments");
    if (!empty) fail("empty segments left something behind");
    if (men_cycles != men_before) fail("empty segments touched the SRAM");
    if (gated_cycles - gated_before != 20) begin
      fail($sformatf("%0d enabled cycles for 20 empty segments", gated_cycles - gated_before));
    end
    $display("empty segments: 20 passed, 20 enabled cycles, no SRAM access");
  endtask

  task automatic test_flag_only();
    pop_mode = POP_NONE;
    plan_segment(0, 1'b1, 1'b0, 0);
    plan_segment(0, 1'b0, 1'b0, 0);
    plan_segment(3, 1'b1, 1'b0, 0);
    plan_segment(2, 1'b1, 1'b1, 2);
    plan_segment(4, 1'b0, 1'b1, 1);
    plan_segment(0, 1'b1, 1'b0, 0);
    wait_plan_done();
    run(8);
    if (!ent_valid[0] || !ent[0].flag_only || !ent[0].seg_end) begin
      fail("empty truncated segment did not show a flag-only entry");
    end
    drain();
    $display("flag-only rows: ok");
  endtask

  // The open row holds the only regions left, first a lone region of the
  // segment after an ended one, then one or two as the segment grows while
  // the builder takes every pair shown. o_empty must be high in those cycles.
  task automatic test_open_row_flag();
    longint seen_before[3];
    sby_eoc_wr_t write;
    drain();
    seen_before = empty_open_row;

    pop_mode = POP_NONE;
    plan_segment(3, 1'b0, 1'b0, 0);
    write = random_region();
    plan_push(write, 2);
    wait_plan_done();
    run(10);
    if (empty) fail("o_empty high while an ended segment is held");
    pop_mode = POP_ALL;
    run(10);
    if (!empty || open_row != 1) fail("o_empty low with a lone region of the open segment left");

    for (int i = 0; i < 4; i++) begin
      write = random_region();
      plan_push(write, 8);
    end
    write = '0;
    write.seg_end = 1'b1;
    plan_push(write, 8);
    wait_plan_done();
    drain();
    for (int k = 1; k <= 2; k++) begin
      if (empty_open_row[k] - seen_before[k] < 8) begin
        fail($sformatf(
             "o_empty high in only %0d cycles with %0d regions in the open row",
             empty_open_row[k] - seen_before[k],
             k
             ));
      end
    end
    $display("open row: o_empty high in %0d cycles with one region and %0d with two left there",
             empty_open_row[1] - seen_before[1], empty_open_row[2] - seen_before[2]);
  endtask

  // Rows are stored first, then the builder pops everything shown.
  task automatic measure_drain(input string name, input int lengths[], input int segments,
                               input int write_gap, output real rows_per_cycle,
                               output real entries_per_cycle, output real port_per_cycle);
    longint busy;
    longint reads;
    longint writes;
    longint lost;
    longint entries;
    int waited;
    pop_mode = POP_NONE;
    for (int s = 0; s < segments; s++) plan_segment(lengths[s%lengths.size()], 1'b0, 1'b0, 0);
    wait_plan_done();
    run(10);
    pop_mode = POP_ALL;
    if (write_gap > 0) begin
      for (int s = 0; s < 40; s++) plan_segment(3, 1'b0, 1'b0, write_gap);
    end
    busy = 0;
    reads = 0;
    writes = 0;
    lost = 0;
    entries = 0;
    waited = 0;
    // skip the first cycles, while the full store empties
    run(4);
    while (u_dut.sram_count_r > 16) begin
      step();
      busy++;
      reads += longint'(act_rd);
      writes += longint'(act_wr_sram);
      lost += longint'(act_lost_cycle);
      entries += longint'(act_pop);
      waited++;
      if (waited > int'(WAIT_LIMIT)) fail("drain measurement never ended");
    end
    if (lost != 0) fail($sformatf("%s: %0d lost port cycles", name, lost));
    rows_per_cycle = real'(reads) / real'(busy);
    entries_per_cycle = real'(entries) / real'(busy);
    port_per_cycle = real'(reads + writes) / real'(busy);
    $display("%s: %0d cycles, %.3f rows read, %.3f entries, %.3f port accesses per cycle", name,
             busy, rows_per_cycle, entries_per_cycle, port_per_cycle);
    drain();
  endtask

  task automatic test_throughput();
    real rows;
    real entries;
    real port;
    measure_drain("odd segments", '{3, 5, 7, 1, 9}, 40, 0, rows, entries, port);
    if (rows < 0.999) fail("odd segments not read at one row per cycle");
    measure_drain("even segments", '{2, 4, 6, 8}, 40, 0, rows, entries, port);
    if (entries < 1.999) fail("even segments not popped at two entries per cycle");
    measure_drain("odd segments with writes", '{3, 5, 7, 1, 9}, 40, 2, rows, entries, port);
    if (port < 0.999) fail("port idle while rows wait with concurrent writes");
  endtask

  task automatic test_commit_timing();
    longint end_cycle;
    itagl_t target;
    int waited;
    pop_mode = POP_NONE;
    target   = model_commit + itagl_t'(1);
    plan_segment(61, 1'b0, 1'b0, 0);
    waited = 0;
    while (!(act_write && act_wr.seg_end)) begin
      step();
      if (commit_ptr == target) fail("commit pointer passed a segment before its end");
      waited++;
      if (waited > int'(WAIT_LIMIT)) fail("long segment never ended");
    end
    end_cycle = cycles;
    step();
    if (commit_ptr != target) fail("commit pointer did not pass one cycle after seg_end");
    if (u_dut.sram_count_r == '0) fail("long segment did not reach the SRAM");
    for (int k = 0; k < EOC_VIEW; k++) begin
      if (ent_valid[k] && ent[k].seg_end) fail("long segment end shown too early");
    end
    $display("commit timing: passed %0d cycle after seg_end with %0d rows still in the SRAM",
             cycles - end_cycle, u_dut.sram_count_r);

    // held region closed by a region-less end
    plan_segment(4, 1'b0, 1'b1, 1);
    plan_segment(1, 1'b0, 1'b1, 0);
    drain();
  endtask

  task automatic test_overflow();
    longint drops_before;
    longint strobes_before;
    int flags;
    sby_eoc_wr_t write;
    pop_mode = POP_NONE;
    drops_before = drops;
    strobes_before = overflow_strobes;
    plan_segment(450, 1'b0, 1'b0, 0);
    for (int s = 0; s < 30; s++) plan_segment(0, 1'b1, 1'b0, 0);
    for (int s = 0; s < 5; s++) plan_segment(3, 1'b0, 1'b0, 0);
    for (int s = 0; s < 5; s++) plan_segment(2, 1'b1, 1'b1, 0);

    // a lone dropped region, so only the strobe keeps the clock up
    write = random_region();
    plan_push(write, 2);
    write = '0;
    write.seg_end = 1'b1;
    plan_push(write, 4);
    wait_plan_done();
    run(10);
    if (drops == drops_before) fail("overflow test never filled the buffer");
    if (free_slots != '0) fail("full buffer reports free slots");
    flags = 0;
    foreach (model_queue[i]) flags += int'(model_queue[i].flag_only);
    if (flags != 42) fail($sformatf("%0d flag-only entries held, expected 42", flags));
    drain();
    if (overflow_strobes - strobes_before != drops - drops_before) fail("overflow strobe count");
    $display("overflow: %0d regions dropped, %0d flag-only entries kept", drops - drops_before,
             flags);
  endtask

  // One segment larger than the buffer from an empty buffer. With no pops it
  // keeps exactly its first HELD_REGIONS regions. Pops after the first drop
  // free rows, but the rest of the segment must still be dropped.
  task automatic test_capacity();
    longint drops_before;
    int kept;
    int lengths[2] = '{HELD_REGIONS + 10, HELD_REGIONS + 40};
    string pops;
    foreach (lengths[round]) begin
      drain();
      pop_mode = POP_NONE;
      drops_before = drops;
      seg_first_drop = -1;
      pops = (round == 1) ? "after the first drop" : "none";
      plan_segment(lengths[round], 1'b0, 1'b0, 0);
      while (plan.size() > 0 && !(round == 1 && seg_first_drop >= 0)) step();
      if (seg_first_drop != int'(HELD_REGIONS)) begin
        fail($sformatf("first region dropped is %0d, expected %0d", seg_first_drop, HELD_REGIONS));
      end
      if (round == 1) pop_mode = POP_ALL;
      wait_plan_done();
      run(10);
      kept = lengths[round] - int'(drops - drops_before);
      if (kept != int'(HELD_REGIONS)) begin
        fail($sformatf(
             "%0d of %0d regions kept, expected %0d (pops %s)",
             kept,
             lengths[round],
             HELD_REGIONS,
             pops
             ));
      end
      if (round == 0 && free_slots != '0) fail("full buffer reports free slots");
      drain();
      $display("capacity: %0d of %0d regions kept, %0d dropped (pops %s)", kept, lengths[round],
               drops - drops_before, pops);
    end
  endtask

  task automatic random_traffic(input int count);
    int regions;
    int choice;
    repeat (count) begin
      if (plan.size() < 8) begin
        choice = int'(rand_below(100));
        if (choice < 30) regions = 0;
        else if (choice < 80) regions = 1 + int'(rand_below(6));
        else if (choice < 95) regions = 7 + int'(rand_below(14));
        else regions = 40 + int'(rand_below(40));
        plan_segment(regions, rand_below(10) == 0, rand_below(5) == 0, (rand_below(10
                     ) == 0) ? int'(rand_below(20)) : int'(rand_below(3)));
      end
      if (rand_below(200) == 0) begin
        pop_mode = pop_mode_t'(rand_below(3));
      end
      step();
    end
  endtask

  task automatic test_clear();
    itagl_t expected;
    for (int round = 0; round < 4; round++) begin
      pop_mode = POP_RANDOM;
      random_traffic(150 + 97 * round);
      if (plan.size() == 0) plan_segment(2, 1'b0, 1'b0, 0);
      plan[0].gap_before = 0;
      last_was_end = 1'b0;
      clear_request = 1'b1;
      step();
      if (!clear) fail("clear not driven");
      expected = act_alloc;
      plan_segment(1 + round, 1'b0, 1'b0, 0);
      step();
      if (commit_ptr != expected) fail("commit pointer not set to the allocation pointer");
      if (!act_write) fail("no write in the first cycle after clear");
    end
    drain();
    $display("clear: 4 clears in traffic, first write after each taken");
  endtask

  task automatic test_reset_in_traffic();
    for (int round = 0; round < 3; round++) begin
      pop_mode = POP_RANDOM;
      random_traffic(200 + 61 * round);
      apply_reset(1 + round);
      plan_segment(2, 1'b0, 1'b0, 0);
      step();
      if (!act_write) fail("no write in the first cycle after reset");
      if (commit_ptr != '0) fail("commit pointer not zero after reset");
    end
    drain();
    $display("reset: 3 resets in traffic, first write after each taken");
  endtask

  task automatic test_random(input int unsigned base_seed);
    longint drops_before;
    rng_state = stream_seed(base_seed);
    drops_before = drops;
    gate_off = base_seed[0];
    pop_mode = POP_RANDOM;
    random_traffic(6000);
    drain();
    gate_off = 1'b0;
    $display(
        "random seed %0d (gating %s, end gap %s): %0d cycles, %0d entries popped so far, %0d dropped",
        base_seed, base_seed[0] ? "off" : "on", end_gap ? "on" : "off", cycles, popped_total,
        drops - drops_before);
  endtask

  // Regions in the cycle after segment ends, most of them truncated, while
  // the builder takes nothing and then while it drains rows from the SRAM.
  // Every region fits, so none may be dropped.
  task automatic test_back_to_back_ends();
    longint drops_before;
    longint back_to_back_before;
    drops_before = drops;
    back_to_back_before = back_to_back;
    end_gap = 1'b0;
    for (int round = 0; round < 2; round++) begin
      pop_mode = POP_NONE;
      if (round == 1) begin
        for (int s = 0; s < 20; s++) plan_segment(8, 1'b0, 1'b0, 0);
        wait_plan_done();
        run(10);
        pop_mode = POP_ALL;
      end
      for (int s = 0; s < 10; s++) begin
        plan_segment(1, 1'b1, 1'b0, 0);
        plan_segment(3, 1'b1, 1'b0, 0);
        plan_segment(0, 1'b1, 1'b0, 0);
        plan_segment(2, 1'b1, 1'b1, 0);
        plan_segment(1, 1'b1, 1'b0, 0);
        plan_segment(4, 1'b0, 1'b0, 0);
      end
      wait_plan_done();
      if (drops != drops_before) fail("a region that fits was dropped after a segment end");
      drain();
    end
    end_gap = 1'b1;
    if (back_to_back - back_to_back_before < 90) begin
      fail($sformatf("only %0d regions followed a segment end", back_to_back - back_to_back_before
           ));
    end
    $display("back-to-back ends: %0d regions in the cycle after a segment end, none dropped",
             back_to_back - back_to_back_before);
  endtask

  task automatic test_idle_clock();
    longint gated_before;
    pop_mode = POP_NONE;
    plan_segment(5, 1'b0, 1'b0, 0);
    wait_plan_done();
    run(10);

    // A shown entry may be popped in any cycle, so it keeps the clock on
    gated_before = gated_cycles;
    run(100);
    if (gated_cycles - gated_before != 100) begin
      fail($sformatf("%0d enabled cycles in 100 with entries shown", gated_cycles - gated_before));
    end

    // rows in the SRAM arrive while the builder takes nothing
    plan_segment(9, 1'b0, 1'b0, 0);
    wait_plan_done();
    run(10);
    pop_mode = POP_ALL;
    step();
    pop_mode = POP_NONE;
    run(20);
    drain();

    run(10);
    gated_before = gated_cycles;
    run(100);
    if (gated_cycles != gated_before) fail("clock requested while idle and empty");
    $display("idle clock: every cycle enabled while entries are shown, none once empty");
  endtask

  // CLEAR AND DRAIN OF THE ENTRY STORE
  localparam int unsigned CLEAR_OFFSETS = 5;  // clears 0 to 4 cycles after the first pop
  localparam int unsigned DRAIN_EMPTY_VIEWS = 1;  // per drain from a full store, four pops a cycle

  function automatic int shown_entries();
    int shown;
    shown = 0;
    for (int k = 0; k < EOC_VIEW; k++) shown += int'(ent_valid[k]);
    return shown;
  endfunction

  // Segments written after a clear, held first so that rows pass through the
  // SRAM, then drained. Only their regions may be popped, whole and in order.
  task automatic refill_after_clear(input itagl_t expected_commit);
    int lengths[4] = '{3, 0, 30, 7};
    int regions;
    longint popped_before;
    longint drops_before;
    pop_mode = POP_NONE;
    step();
    if (commit_ptr != expected_commit) begin
      fail($sformatf(
           "commit pointer %0d after a clear, expected the allocation pointer %0d",
           commit_ptr,
           expected_commit
           ));
    end
    if (ent_valid != '0 || !empty) fail("entries or rows held in the cycle after a clear");

    popped_before = popped_total;
    drops_before = drops;
    regions = 0;
    foreach (lengths[i]) begin
      plan_segment(lengths[i], 1'b0, 1'b0, 0);
      regions += lengths[i];
    end
    wait_plan_done();
    run(10);
    if (u_dut.sram_count_r == '0) fail("segments after a clear did not reach the SRAM");
    drain();
    if (drops != drops_before) fail("a region written after a clear was dropped");
    if (popped_total - popped_before != longint'(regions)) begin
      fail($sformatf(
           "%0d entries popped after a clear, %0d regions written",
           popped_total - popped_before,
           regions
           ));
    end
  endtask

  // The view is full and rows wait in the SRAM. The builder then takes four
  // entries a cycle, and a clear comes 0 to 4 cycles after its first pop, so
  // that it meets reads on their way from the SRAM to the view.
  task automatic test_clear_read_in_flight();
    bit read_issued[$];
    bit met_pending;
    bit met_landing;
    itagl_t expected;
    met_pending = 1'b0;
    met_landing = 1'b0;
    for (int offset = 0; offset < int'(CLEAR_OFFSETS); offset++) begin
      drain();
      pop_mode = POP_NONE;
      plan_segment(16, 1'b0, 1'b0, 0);
      plan_segment(24, 1'b0, 1'b0, 0);
      plan_segment(9, 1'b0, 1'b0, 0);
      wait_plan_done();
      run(10);
      if (shown_entries() != EOC_VIEW) fail("view not full before the first pop");
      if (u_dut.sram_count_r == '0) fail("no row waits in the SRAM before the first pop");

      read_issued.delete();
      pop_mode = POP_ALL;
      for (int c = 0; c <= offset; c++) begin
        clear_request = (c == offset);
        step();
        if (c == 0 && act_pop != int'(EOC_VIEW)) fail("first pop did not take four entries");
        read_issued.push_back(act_rd);
      end
      if (!clear) fail("clear not driven");
      expected = act_alloc;
      if (offset >= 1 && read_issued[offset-1]) met_pending = 1'b1;
      if (offset >= 2 && read_issued[offset-2]) met_landing = 1'b1;
      $display(
          "clear %0d cycles after the first pop: read issued %0b one and %0b two cycles before",
          offset, (offset >= 1) && read_issued[offset-1], (offset >= 2) && read_issued[offset-2]);
      refill_after_clear(expected);
    end
    if (!met_pending || !met_landing) begin
      fail("no clear came one and two cycles after a read was issued");
    end
    $display("clear with reads in flight: %0d clears, later segments whole", CLEAR_OFFSETS);
  endtask

  // One entry of an older segment is left in the store after a pop of four,
  // then a row of two regions is written. Returns after the cycle that writes
  // the first region, so the closing write comes next.
  task automatic prepare_append();
    int waited;
    drain();
    pop_mode = POP_NONE;
    plan_segment(5, 1'b0, 1'b0, 0);
    wait_plan_done();
    run(10);
    if (shown_entries() != EOC_VIEW) fail("five entries do not fill the view");
    pop_mode = POP_ALL;
    step();
    pop_mode = POP_NONE;
    run(4);
    if (shown_entries() != 1) fail("one entry not shown after a pop of four");

    // the next segment's regions come while the clear is driven
    plan_segment(2, 1'b0, 1'b0, 0);
    plan_segment(8, 1'b0, 1'b0, 0);
    waited = 0;
    do begin
      step();
      waited++;
      if (waited > int'(WAIT_LIMIT)) fail("first region of the row never written");
    end while (!act_write);
  endtask

  // A clear meets the row at every cycle from its closing write to the cycle
  // in which it enters the store, found first by a run without a clear. The
  // next segment follows the closing write at once, so that a write is driven
  // in every clear cycle.
  task automatic test_clear_meets_append();
    int append_offset;
    itagl_t expected;
    end_gap = 1'b0;
    prepare_append();
    append_offset = -1;
    for (int c = 0; c < 20 && append_offset < 0; c++) begin
      step();
      if (c == 0 && !(act_write && act_wr.seg_end)) fail("row not closed in the expected cycle");
      if (shown_entries() > 1) append_offset = c - 1;
    end
    if (append_offset < 0) fail("row never reached the view");
    drain();

    for (int offset = 0; offset <= append_offset; offset++) begin
      prepare_append();
      for (int c = 0; c <= offset; c++) begin
        clear_request = (c == offset);
        step();
      end
      if (!clear || !wr_valid) fail("clear not driven with a write");
      expected = act_alloc;
      refill_after_clear(expected);
    end
    end_gap = 1'b1;
    $display("clear meets a row: %0d clears from its closing write to its append, %0d cycles later",
             append_offset + 1, append_offset);
  endtask

  // One long segment is held in the store and the SRAM, then the builder
  // takes every entry shown until the buffer is empty. A cycle with no entry
  // shown while o_empty is low is a bubble of the read path.
  task automatic test_drain_full_store();
    int lengths[3] = '{120, 255, 380};
    int drain_cycles;
    int empty_views;
    int most_empty_views;
    int reads;
    int shown;
    longint drops_before;
    string trace;
    most_empty_views = 0;
    foreach (lengths[i]) begin
      drain();
      pop_mode = POP_NONE;
      drops_before = drops;
      plan_segment(lengths[i], 1'b0, 1'b0, 0);
      wait_plan_done();
      run(10);
      if (drops != drops_before) fail("drain test segment overflowed");
      if (shown_entries() != EOC_VIEW) fail("view not full before the drain");
      if (u_dut.sram_count_r < 16) fail("fewer than 16 rows in the SRAM before the drain");

      pop_mode = POP_ALL;
      drain_cycles = 0;
      empty_views = 0;
      reads = 0;
      trace = "";
      do begin
        step();
        shown = shown_entries();
        if (shown == 0 && !empty) empty_views++;
        reads += int'(act_rd);
        if (drain_cycles < 12) trace = {trace, $sformatf(" %0d/%0d", shown, act_rd)};
        drain_cycles++;
        if (drain_cycles > int'(WAIT_LIMIT)) fail("drain from a full store never ended");
      end while (!empty);
      if (empty_views > most_empty_views) most_empty_views = empty_views;
      $display(
          "drain from a full store, %0d regions: %0d cycles, %0d empty-view cycles, %.3f rows read per cycle",
          lengths[i], drain_cycles, empty_views, real'(reads) / real'(drain_cycles));
      $display("  first cycles, entries shown/rows read:%s", trace);
      drain();
    end
    if (most_empty_views > int'(DRAIN_EMPTY_VIEWS)) begin
      fail($sformatf(
           "%0d empty-view cycles in a drain from a full store, at most %0d allowed",
           most_empty_views,
           DRAIN_EMPTY_VIEWS
           ));
    end
  endtask

  // WATCHDOG
  int unsigned watchdog;
  always @(posedge clk) begin
    watchdog <= watchdog + 1;
    if (watchdog > WATCHDOG_CYCLES) begin
      $display("TEST eoc_buffer FAIL: watchdog expired");
      $fatal(1, "watchdog");
    end
  end

  // MAIN
  int unsigned seeds[] = '{32'd1, 32'd7, 32'd42, 32'd1234, 32'd99991};

  initial begin
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    $display("seed %0d", seed);
    rng_state = stream_seed(32'h1);

    watchdog = 0;
    gate_off = 1'b0;
    reset_seen = 1'b0;
    sram_balance = 0;
    act_rd = 1'b0;
    act_wr_sram = 1'b0;
    pop_mode = POP_NONE;
    clear_request = 1'b0;
    alloc_ahead = 0;
    seg_started = 1'b0;
    last_was_end = 1'b0;
    end_gap = 1'b1;
    back_to_back = 0;
    appended = 0;
    popped = 0;
    cycles = 0;
    gated_cycles = 0;
    men_cycles = 0;
    wen_cycles = 0;
    ren_cycles = 0;
    drops = 0;
    overflow_strobes = 0;
    popped_total = 0;
    foreach (empty_open_row[i]) empty_open_row[i] = 0;
    foreach (seg_nonempty[i]) seg_nonempty[i] = 1'b0;
    clear = 1'b0;
    wr_valid = 1'b0;
    wr = '0;
    pop = '0;
    alloc_ptr = '0;
    model_reset('0);

    apply_reset(5);
    test_write_after_reset();
    test_empty_segments();
    test_flag_only();
    test_open_row_flag();
    test_idle_clock();
    test_throughput();
    test_commit_timing();
    test_overflow();
    test_capacity();
    test_clear();
    test_reset_in_traffic();
    foreach (seeds[i]) test_random(seeds[i]);
    test_back_to_back_ends();
    end_gap = 1'b0;
    foreach (seeds[i]) test_random(seeds[i] + 32'd1000);
    end_gap = 1'b1;
    test_clear_read_in_flight();
    test_clear_meets_append();
    test_drain_full_store();

    if (men_cycles != wen_cycles + ren_cycles) fail("chip select cycles differ from accesses");
    $display("chip select: %0d cycles for %0d writes and %0d reads", men_cycles, wen_cycles,
             ren_cycles);
    $display("o_empty high: %0d cycles with the open row empty, %0d with one region, %0d with two",
             empty_open_row[0], empty_open_row[1], empty_open_row[2]);
    $display("TEST eoc_buffer PASS");
    $finish;
  end

endmodule
