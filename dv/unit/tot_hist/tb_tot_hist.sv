module tb_tot_hist;
  import sby_pkg::*;

  localparam int unsigned CLK_PERIOD = 10;
  localparam longint WATCHDOG_CYCLES = 4_000_000;
  localparam int ROWS = HIST_ROWS;
  localparam int BINS = HIST_BINS;
  localparam int WALK_CYCLES = HIST_ROWS;  // one row per cycle
  localparam int COUNT_MAX = int'(HIST_CNT_MAX);
  localparam int REGION_COUNT = NUM_CCOL * NUM_QROW;
  localparam int READ_SPACING = 3;  // register reads never come closer
  localparam int STALL_LIMIT = 40;  // cycles without a count while regions wait
  localparam int IDLE_SETTLE = 3;
  localparam int SETTLE_LIMIT = 20000;

  typedef logic [HIST_BINS-1:0][HIST_INC_W-1:0] adds_t;

  typedef struct {
    int row;
    adds_t adds;
    longint beat;
  } region_t;

  typedef struct {
    sby_beat_t beat;
    int gap;  // idle cycles before it is offered
    logic [REGION_W-1:0] first;
    int read_delay;  // cycles from the take to a read, -1 for none
    logic [HIST_SEL_W-1:0] read_sel;
    bit clear_on_take;
  } offer_t;

  typedef struct {
    longint cycle;
    logic [HIST_SEL_W-1:0] sel;
  } read_t;

  // CLOCK, RESET AND GATE
  logic clk;
  logic rst_n = 1'b0;
  logic gate_en;
  logic gclk;
  bit gate_off;  // every edge reaches the unit

  logic enable;
  logic [REGION_W-1:0] first;
  logic clear;
  logic valid;
  sby_beat_t beat;
  logic ready;
  logic rd;
  logic [HIST_SEL_W-1:0] rd_sel;
  logic [HIST_CNT_W-1:0] rd_data;
  logic count;
  logic saturated;
  logic walk_start;
  logic busy;
  logic clk_req;

  initial begin
    clk = 1'b0;
    forever #(CLK_PERIOD / 2) clk = ~clk;
  end

  // The top adds the offered beat to the branch's request, and every branch
  // runs during reset. The gate enable is latched while the clock is low, so
  // a missing request loses an edge and the reference sees it.
  always_latch begin
    if (!clk) gate_en = clk_req || (valid && enable) || !rst_n || gate_off;
  end
  assign gclk = clk & gate_en;

  // DUT
  sby_tot_hist u_dut (
      .i_clk       (gclk),
      .i_rst_n     (rst_n),
      .i_enable    (enable),
      .i_first     (first),
      .i_clear     (clear),
      .i_valid     (valid),
      .i_beat      (beat),
      .o_ready     (ready),
      .i_rd        (rd),
      .i_rd_sel    (rd_sel),
      .o_rd_data   (rd_data),
      .o_count     (count),
      .o_saturated (saturated),
      .o_walk_start(walk_start),
      .o_busy      (busy),
      .o_clk_req   (clk_req)
  );

  // RANDOM NUMBERS
  int unsigned seed;
  int unsigned rng_state = 32'h1;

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

  function automatic int rand_below(int limit);
    return int'(rand32() % limit);
  endfunction

  // REFERENCE
  int unsigned counter[ROWS][BINS];
  region_t pending[$];  // taken in-window regions in counting order
  bit walking;
  longint walk_last;
  bit clear_waiting;
  bit reset_seen;
  bit read_due;
  logic [HIST_CNT_W-1:0] read_expect;
  longint beats_taken;
  longint last_count;
  longint progress;

  // Inputs of the cycle just driven, applied at the next edge
  bit act_reset;
  bit act_take;
  bit act_clear;
  sby_beat_t act_beat;
  logic [REGION_W-1:0] act_first;
  logic act_enable;

  // CHECKS AND STATISTICS
  longint cycles;
  longint checks;
  longint errors;
  longint regions_counted;
  longint regions_dropped;
  longint saturated_strobes;
  longint walks;
  longint clears_ignored;
  longint reads_checked;
  longint probes_taken;
  longint requested_cycles;
  int most_outstanding;
  int idle_run;
  int longest_idle;
  longint last_take;
  longint reset_end;

  // DRIVER STATE
  offer_t offers[$];
  read_t reads_planned[$];
  logic [HIST_SEL_W-1:0] read_asks[$];
  longint clears_planned[$];
  int hot_rows[$];
  logic [REGION_W-1:0] plan_first;
  int reset_cycles;
  bit clear_request;
  int read_rate;  // random reads per thousand cycles
  bit enable_setting;  // applied by the driver
  bit enable_toggle;
  bit first_jitter;
  bit probe;
  longint last_read;

  // Burst measurement
  bit burst_on;
  longint burst_first_take;
  longint burst_counts[$];
  int burst_regions;
  int burst_reads;
  int rate_regions;
  longint rate_cycles;
  longint rate_latency;

  task automatic mismatch(input string what);
    errors++;
    $error("tot_hist cycle %0d: %s", cycles, what);
  endtask

  task automatic check_bit(input logic seen, input logic expected, input string what);
    checks++;
    if (seen !== expected) mismatch($sformatf("%s is %b, expected %b", what, seen, expected));
  endtask

  task automatic check_int(input longint seen, input longint expected, input string what);
    checks++;
    if (seen != expected) mismatch($sformatf("%s is %0d, expected %0d", what, seen, expected));
  endtask

  task automatic bench_fail(input string reason);
    $display("TEST tot_hist FAIL: bench: %s (cycle %0d)", reason, cycles);
    $fatal(1, "tot_hist bench: %s", reason);
  endtask

  // REFERENCE UPDATE
  function automatic int region_number(input logic [CCOL_W-1:0] ccol,
                                       input logic [QROW_W-1:0] qrow);
    return (int'(ccol) - 1) * NUM_QROW + int'(qrow);
  endfunction

  function automatic adds_t pixel_adds(input logic [HITMAP_W-1:0] hitmap,
                                       input logic [TOTS_W-1:0] tot);
    adds_t adds;
    adds = '0;
    for (int pixel = 0; pixel < HITMAP_W; pixel++) begin
      if (hitmap[pixel]) adds[tot[pixel*TOT_W+:TOT_W]] += HIST_INC_W'(1);
    end
    return adds;
  endfunction

  function automatic int outstanding_beats();
    int beats;
    longint previous;
    beats = 0;
    previous = -1;
    foreach (pending[i]) begin
      if (pending[i].beat != previous) beats++;
      previous = pending[i].beat;
    end
    return beats;
  endfunction

  function automatic bit count_region(input region_t region);
    bit at_max;
    int unsigned total;
    at_max = 1'b0;
    for (int bin = 0; bin < BINS; bin++) begin
      if (region.adds[bin] != '0) begin
        total = counter[region.row][bin] + int'(region.adds[bin]);
        if (total >= COUNT_MAX) begin
          total  = COUNT_MAX;
          at_max = 1'b1;
        end
        counter[region.row][bin] = total;
      end
    end
    return at_max;
  endfunction

  task automatic zero_counters();
    foreach (counter[row, bin]) counter[row][bin] = 0;
  endtask

  task automatic start_walk();
    walking   = 1'b1;
    walk_last = cycles + WALK_CYCLES - 1;
    zero_counters();
  endtask

  task automatic take_beat(input sby_beat_t taken, input logic [REGION_W-1:0] window,
                           input logic enabled);
    region_t region;
    int row;
    beats_taken++;
    last_take = cycles - 1;
    for (int s = 0; s < BEAT_SLOTS; s++) begin
      if (!(taken.slot[s].valid && taken.slot[s].has_region)) continue;
      row = region_number(taken.slot[s].ccol, taken.slot[s].qrow) - int'(window);
      if (!enabled || row < 0 || row >= ROWS) begin
        regions_dropped++;
        continue;
      end
      region.row  = row;
      region.adds = pixel_adds(taken.slot[s].hitmap, taken.slot[s].tot);
      region.beat = beats_taken;
      pending.push_back(region);
      if (burst_on) burst_regions++;
    end
  endtask

  // Applies the edge that ended the last cycle
  task automatic model_edge();
    if (act_reset) begin
      pending.delete();
      clear_waiting = 1'b0;
      read_due = 1'b0;
      reset_seen = 1'b1;
      reset_end = cycles;
      start_walk();
      return;
    end
    if (!reset_seen) return;
    if (act_take) begin
      if (!act_enable) probes_taken++;
      take_beat(act_beat, act_first, act_enable);
    end
    if (act_clear) begin
      if (!walking && !clear_waiting) clear_waiting = 1'b1;
      else clears_ignored++;
    end
  endtask

  // OUTPUT CHECKS
  task automatic observe();
    region_t region;
    bit expect_saturated;
    bit expect_walk;
    int outstanding;
    if (!reset_seen) return;
    if (walking && cycles > walk_last) walking = 1'b0;

    // Counting order
    expect_saturated = 1'b0;
    if (count === 1'b1) begin
      checks++;
      if (pending.size() == 0) begin
        mismatch("o_count with no taken region waiting");
      end else begin
        region = pending.pop_front();
        expect_saturated = count_region(region);
        regions_counted++;
      end
      checks++;
      if (cycles - last_count < 2) mismatch("o_count in two consecutive cycles");
      last_count = cycles;
      progress   = cycles;
      if (burst_on) burst_counts.push_back(cycles);
    end else begin
      check_bit(count, 1'b0, "o_count");
    end
    check_bit(saturated, expect_saturated, "o_saturated");
    if (expect_saturated) saturated_strobes++;

    // The walk starts after the cycle of the last count, never with a count
    expect_walk = clear_waiting && pending.size() == 0 && count !== 1'b1;
    check_bit(walk_start, expect_walk, "o_walk_start");
    if (expect_walk) begin
      clear_waiting = 1'b0;
      walks++;
      start_walk();
    end

    check_bit(busy, walking || clear_waiting || pending.size() > 0, "o_busy");

    outstanding = outstanding_beats();
    if (outstanding > most_outstanding) most_outstanding = outstanding;
    if (walking || clear_waiting) begin
      check_bit(ready, 1'b0, "o_ready during a walk or a waiting clear");
    end else if (outstanding < 2) begin
      check_bit(ready, 1'b1, "o_ready with fewer than two beats outstanding");
    end

    if (read_due) begin
      checks++;
      reads_checked++;
      if (rd_data !== read_expect) begin
        mismatch($sformatf("o_rd_data is %0d, expected %0d", rd_data, read_expect));
      end
      read_due = 1'b0;
    end

    if (pending.size() == 0 || walking) begin
      progress = cycles;
    end else if (cycles - progress > STALL_LIMIT) begin
      mismatch($sformatf("%0d taken regions not counted for %0d cycles", pending.size(), STALL_LIMIT
               ));
      progress = cycles;
    end
  endtask

  // STIMULUS HELPERS
  function automatic logic [REGION_W-1:0] random_first();
    return REGION_W'(rand_below(HIST_FIRST_MAX + 1));
  endfunction

  function automatic logic [HITMAP_W-1:0] random_hitmap();
    return HITMAP_W'(rand32()) | (HITMAP_W'(1) << rand_below(HITMAP_W));
  endfunction

  function automatic logic [TOTS_W-1:0] random_tot();
    return {rand32(), rand32()};
  endfunction

  function automatic sby_slot_t random_slot_bits();
    logic [255:0] bits;
    for (int k = 0; k < 8; k++) bits[k*32+:32] = rand32();
    return sby_slot_t'(bits[$bits(sby_slot_t)-1:0]);
  endfunction

  function automatic sby_beat_t random_beat_bits();
    sby_beat_t junk;
    logic [31:0] bits;
    bits = rand32();
    junk.fmt = bits[$bits(sby_fmt_t)-1:0];
    for (int s = 0; s < BEAT_SLOTS; s++) junk.slot[s] = random_slot_bits();
    return junk;
  endfunction

  function automatic sby_slot_t number_slot(input int number, input logic [HITMAP_W-1:0] hitmap,
                                            input logic [TOTS_W-1:0] tot);
    sby_slot_t slot;
    slot = random_slot_bits();
    slot.valid = 1'b1;
    slot.has_region = 1'b1;
    slot.ccol = CCOL_W'(number / NUM_QROW + 1);
    slot.qrow = QROW_W'(number % NUM_QROW);
    slot.hitmap = hitmap;
    slot.tot = tot;
    return slot;
  endfunction

  function automatic sby_slot_t row_slot(input int row);
    return number_slot(int'(plan_first) + row, random_hitmap(), random_tot());
  endfunction

  function automatic sby_slot_t outside_slot();
    int number;
    do
    number = rand_below(REGION_COUNT);
    while (number >= int'(plan_first) && number < int'(plan_first) + ROWS);
    return number_slot(number, random_hitmap(), random_tot());
  endfunction

  // A slot without a region, carrying a region number of the window
  function automatic sby_slot_t empty_slot();
    sby_slot_t slot;
    slot = row_slot(rand_below(ROWS));
    if (rand_below(2) == 0) begin
      slot.valid = 1'b0;
      slot.has_region = rand_below(2) == 1;
    end else begin
      slot.has_region = 1'b0;
    end
    return slot;
  endfunction

  function automatic sby_slot_t filler_slot();
    return (rand_below(2) == 0) ? outside_slot() : empty_slot();
  endfunction

  // Regions of the given rows in slot order, fillers in the other slots
  function automatic sby_beat_t rows_beat(input int rows[$]);
    sby_beat_t made;
    int next;
    made = random_beat_bits();
    next = 0;
    for (int s = 0; s < BEAT_SLOTS; s++) begin
      if (next < rows.size() && (rows.size() - next == BEAT_SLOTS - s || rand_below(2) == 0)) begin
        made.slot[s] = row_slot(rows[next]);
        next++;
      end else begin
        made.slot[s] = filler_slot();
      end
    end
    return made;
  endfunction

  function automatic sby_beat_t slots_beat(input sby_slot_t slots[$]);
    sby_beat_t made;
    made = random_beat_bits();
    for (int s = 0; s < BEAT_SLOTS; s++) begin
      made.slot[s] = (s < slots.size()) ? slots[s] : empty_slot();
    end
    return made;
  endfunction

  function automatic sby_beat_t empty_beat();
    sby_beat_t made;
    made = random_beat_bits();
    for (int s = 0; s < BEAT_SLOTS; s++) made.slot[s] = filler_slot();
    return made;
  endfunction

  function automatic sby_beat_t random_beat();
    int rows[$];
    int regions;
    regions = rand_below(5);
    for (int i = 0; i < regions; i++) begin
      if (hot_rows.size() > 0 && rand_below(2) == 0)
        rows.push_back(hot_rows[rand_below(hot_rows.size())]);
      else rows.push_back(rand_below(ROWS));
    end
    return rows_beat(rows);
  endfunction

  // Lowest hit pixel's ToT, so a read of that bin sees the region
  function automatic int first_bin(input sby_slot_t slot);
    for (int pixel = 0; pixel < HITMAP_W; pixel++) begin
      if (slot.hitmap[pixel]) return int'(slot.tot[pixel*TOT_W+:TOT_W]);
    end
    return 0;
  endfunction

  function automatic int first_region_slot(input sby_beat_t made);
    int row;
    for (int s = 0; s < BEAT_SLOTS; s++) begin
      row = region_number(made.slot[s].ccol, made.slot[s].qrow) - int'(plan_first);
      if (made.slot[s].valid && made.slot[s].has_region && row >= 0 && row < ROWS) return s;
    end
    return -1;
  endfunction

  function automatic logic [HIST_SEL_W-1:0] sel_of(input int row, input int bin);
    return {HIST_ROW_W'(row), HIST_BIN_W'(bin)};
  endfunction

  function automatic logic [HIST_SEL_W-1:0] pick_sel();
    int row;
    int choice;
    choice = rand_below(4);
    case (choice)
      0: row = rand_below(ROWS);
      1, 2: begin
        if (pending.size() > 0) row = pending[rand_below(pending.size())].row;
        else if (hot_rows.size() > 0) row = hot_rows[rand_below(hot_rows.size())];
        else row = rand_below(ROWS);
      end
      default:
      row = (hot_rows.size() > 0) ? hot_rows[rand_below(hot_rows.size())] : rand_below(ROWS);
    endcase
    return sel_of(row, rand_below(BINS));
  endfunction

  function automatic sby_beat_t probe_beat();
    sby_beat_t made;
    made = random_beat_bits();
    for (int s = 0; s < BEAT_SLOTS; s++) begin
      made.slot[s] = number_slot(int'(first) + rand_below(ROWS), random_hitmap(), random_tot());
    end
    return made;
  endfunction

  // DRIVER
  task automatic schedule_read(input longint when, input logic [HIST_SEL_W-1:0] sel);
    read_t item;
    int place;
    item.cycle = when;
    item.sel = sel;
    place = 0;
    while (place < reads_planned.size() && reads_planned[place].cycle <= when) place++;
    reads_planned.insert(place, item);
  endtask

  function automatic bit read_room();
    if (cycles - last_read < READ_SPACING) return 1'b0;
    if (reads_planned.size() > 0 && reads_planned[0].cycle - cycles < READ_SPACING) return 1'b0;
    return 1'b1;
  endfunction

  task automatic drive();
    bit issue;
    int row;
    int bin;
    int moved;
    offer_t head;
    logic [HIST_SEL_W-1:0] sel;
    valid = 1'b0;
    beat = random_beat_bits();
    clear = 1'b0;
    rd = 1'b0;
    rd_sel = HIST_SEL_W'(rand32());
    act_reset = 1'b0;
    act_take = 1'b0;
    act_clear = 1'b0;

    if (reset_cycles > 0) begin
      rst_n = 1'b0;
      reset_cycles--;
      act_reset = 1'b1;
      offers.delete();
      reads_planned.delete();
      read_asks.delete();
      clears_planned.delete();
      clear_request = 1'b0;
      return;
    end
    rst_n = 1'b1;

    if (enable_toggle && rand_below(16) == 0) enable_setting = !enable_setting;
    enable = enable_setting;
    if (first_jitter && rand_below(3) == 0) begin
      moved = int'(plan_first) + rand_below(7) - 3;
      if (moved < 0) moved = 0;
      if (moved > int'(HIST_FIRST_MAX)) moved = int'(HIST_FIRST_MAX);
      first = REGION_W'(moved);
    end

    // Beat
    if (enable) begin
      if (offers.size() > 0) begin
        head = offers[0];
        if (head.gap > 0) begin
          head.gap--;
          offers[0] = head;
        end else begin
          if (!first_jitter) first = head.first;
          valid = 1'b1;
          beat  = head.beat;
          if (ready === 1'b1) begin
            if (head.read_delay >= 0) schedule_read(cycles + head.read_delay, head.read_sel);
            if (head.clear_on_take) clear_request = 1'b1;
            if (burst_on && burst_first_take < 0) burst_first_take = cycles;
            void'(offers.pop_front());
          end
        end
      end
    end else if (probe) begin
      valid = 1'b1;
      beat  = probe_beat();
    end
    act_take   = valid && (ready === 1'b1);
    act_beat   = beat;
    act_first  = first;
    act_enable = enable;

    // Clear
    if (clears_planned.size() > 0 && clears_planned[0] < cycles)
      bench_fail("a planned clear was missed");
    if (clears_planned.size() > 0 && clears_planned[0] == cycles) begin
      clear_request = 1'b1;
      void'(clears_planned.pop_front());
    end
    if (clear_request) begin
      clear = 1'b1;
      clear_request = 1'b0;
    end
    act_clear = clear;

    // Read
    issue = 1'b0;
    sel = '0;
    if (reads_planned.size() > 0 && reads_planned[0].cycle < cycles)
      bench_fail("a planned read was missed");
    if (reads_planned.size() > 0 && reads_planned[0].cycle == cycles) begin
      issue = 1'b1;
      sel   = reads_planned[0].sel;
      void'(reads_planned.pop_front());
    end else if (read_asks.size() > 0 && read_room()) begin
      issue = 1'b1;
      sel   = read_asks.pop_front();
    end else if (read_rate > 0 && read_room() && rand_below(1000) < read_rate) begin
      issue = 1'b1;
      sel   = pick_sel();
    end
    if (issue) begin
      if (cycles - last_read < READ_SPACING) bench_fail("reads closer than three cycles");
      rd = 1'b1;
      rd_sel = sel;
      last_read = cycles;
      read_due = 1'b1;
      row = int'(sel[HIST_SEL_W-1:HIST_BIN_W]);
      bin = int'(sel[HIST_BIN_W-1:0]);
      read_expect = walking ? '0 : HIST_CNT_W'(counter[row][bin]);
      if (burst_on && burst_first_take >= 0) burst_reads++;
    end
  endtask

  // Clock request of the port table
  task automatic sample_after_drive();
    bit needed;
    if (!rst_n || !reset_seen) return;
    requested_cycles += longint'(clk_req === 1'b1);
    needed = pending.size() > 0 || walking || clear_waiting || (count === 1'b1) ||
        (saturated === 1'b1) || (walk_start === 1'b1) || rd || clear;
    if (needed) check_bit(clk_req, 1'b1, "o_clk_req while the unit has work");
    if (needed || valid) idle_run = 0;
    else idle_run++;
    if (idle_run > longest_idle) longest_idle = idle_run;
    if (idle_run > IDLE_SETTLE) check_bit(clk_req, 1'b0, "o_clk_req while idle");
  endtask

  // One cycle: apply the last edge, check this cycle's outputs, drive its inputs
  task automatic step();
    @(negedge clk);
    cycles++;
    model_edge();
    observe();
    drive();
    #1;
    sample_after_drive();
  endtask

  task automatic run(input int length);
    repeat (length) step();
  endtask

  function automatic bit settled();
    return offers.size() == 0 && read_asks.size() == 0 && reads_planned.size() == 0 &&
        clears_planned.size() == 0 && pending.size() == 0 && !walking && !clear_waiting &&
        reset_cycles == 0 && !clear_request;
  endfunction

  task automatic settle();
    int waited;
    waited = 0;
    while (!settled()) begin
      step();
      waited++;
      if (waited > SETTLE_LIMIT) begin
        mismatch("unit did not settle");
        offers.delete();
        pending.delete();
        clear_waiting = 1'b0;
        break;
      end
    end
    run(2);
  endtask

  task automatic apply_reset(input int length);
    reset_cycles = length;
    run(length);
  endtask

  function automatic offer_t make_offer(input sby_beat_t made, input int gap);
    offer_t item;
    item.beat = made;
    item.gap = gap;
    item.first = plan_first;
    item.read_delay = -1;
    item.read_sel = '0;
    item.clear_on_take = 1'b0;
    return item;
  endfunction

  task automatic offer(input sby_beat_t made, input int gap);
    offers.push_back(make_offer(made, gap));
  endtask

  task automatic offer_read(input sby_beat_t made, input int gap, input int delay,
                            input logic [HIST_SEL_W-1:0] sel);
    offer_t item;
    item = make_offer(made, gap);
    item.read_delay = delay;
    item.read_sel = sel;
    offers.push_back(item);
  endtask

  task automatic offer_clear(input sby_beat_t made);
    offer_t item;
    item = make_offer(made, 0);
    item.clear_on_take = 1'b1;
    offers.push_back(item);
  endtask

  task automatic read_rows(input int rows[$]);
    foreach (rows[i]) begin
      for (int bin = 0; bin < BINS; bin++) read_asks.push_back(sel_of(rows[i], bin));
    end
    settle();
  endtask

  task automatic burst_begin();
    settle();
    burst_on = 1'b1;
    burst_first_take = -1;
    burst_counts.delete();
    burst_regions = 0;
    burst_reads   = 0;
  endtask

  // Gaps between counts: exactly two, or at most one extra cycle per read
  task automatic burst_end(input bit strict, input string name);
    longint span;
    settle();
    burst_on = 1'b0;
    check_int(burst_counts.size(), burst_regions, {name, ": regions counted"});
    if (burst_counts.size() < 2) return;
    span = burst_counts[$] - burst_counts[0];
    if (strict) begin
      for (int i = 1; i < burst_counts.size(); i++) begin
        check_int(burst_counts[i] - burst_counts[i-1], 2, {name, ": cycles between counts"});
      end
    end else begin
      checks++;
      if (span > 2 * (burst_counts.size() - 1) + burst_reads) begin
        mismatch($sformatf(
                 "%s: %0d counts took %0d cycles with %0d reads",
                 name,
                 burst_counts.size(),
                 span,
                 burst_reads
                 ));
      end
    end
    $display("%s: %0d regions, first take %0d, counts %0d to %0d, %0d reads", name,
             burst_counts.size(), burst_first_take, burst_counts[0], burst_counts[$], burst_reads);
  endtask

  task automatic case_done(input string name, input longint checks_before);
    $display("case %s: %0d checks, %0d mismatches so far", name, checks - checks_before, errors);
  endtask

  // CASES
  task automatic test_reset_walk();
    longint start_checks;
    int rows[$];
    sby_beat_t made;
    start_checks = checks;
    plan_first   = random_first();
    rows.push_back(rand_below(ROWS));
    rows.push_back(rows[0]);
    made = rows_beat(rows);
    apply_reset(1 + rand_below(3));
    read_asks.push_back(sel_of(rows[0], first_bin(made.slot[first_region_slot(made)])));
    offer(made, 0);
    step();
    if (!rd || !valid) bench_fail("read and beat not offered in the first cycle after reset");
    read_rate = 40;
    settle();
    read_rate = 0;
    check_int(last_take - reset_end, WALK_CYCLES, "cycles from reset to the first take");
    read_rows(rows);
    case_done("reset_walk", start_checks);
  endtask

  // The request must fall within IDLE_SETTLE cycles of the last work
  task automatic test_idle_clock();
    longint start_checks;
    int rows[$];
    start_checks = checks;
    plan_first   = random_first();
    rows.push_back(rand_below(ROWS));
    for (int gap = 0; gap < 12; gap++) begin
      offer(rows_beat(rows), 0);
      offer(empty_beat(), gap);
      settle();
      longest_idle = 0;
      run(IDLE_SETTLE + 4 + gap);
      if (longest_idle <= IDLE_SETTLE) bench_fail("idle case was not idle");
    end
    case_done("idle_clock", start_checks);
  endtask

  // Regions of one row at distance d, rows cycling with period d
  task automatic test_same_row_distance();
    longint start_checks;
    int rows[$];
    int sub[$];
    int index;
    int regions;
    start_checks = checks;
    for (int distance = 1; distance <= 6; distance++) begin
      plan_first = random_first();
      rows.delete();
      while (rows.size() < distance) begin
        int row;
        bit seen;
        row  = rand_below(ROWS);
        seen = 1'b0;
        foreach (rows[i]) if (rows[i] == row) seen = 1'b1;
        if (!seen) rows.push_back(row);
      end
      hot_rows = rows;
      for (int gap = 0; gap <= 6; gap++) begin
        read_rate = (gap % 2 == 1) ? 200 : 0;
        index = 0;
        while (index < 16) begin
          regions = 1 + rand_below(BEAT_SLOTS);
          sub.delete();
          for (int j = 0; j < regions; j++) sub.push_back(rows[(index+j)%distance]);
          index += regions;
          offer(rows_beat(sub), gap);
        end
        settle();
      end
      read_rate = 0;
      read_rows(rows);
    end
    case_done("same_row_distance", start_checks);
  endtask

  // A read k cycles after a take, alone and inside a stream on the row
  task automatic test_read_phase();
    longint start_checks;
    int rows[$];
    int other[$];
    int row;
    int row_other;
    sby_beat_t made;
    start_checks = checks;
    for (int delay = 0; delay <= 8; delay++) begin
      plan_first = random_first();
      row = rand_below(ROWS);
      row_other = (row + 1 + rand_below(ROWS - 1)) % ROWS;
      hot_rows.delete();
      hot_rows.push_back(row);
      hot_rows.push_back(row_other);

      rows.delete();
      for (int i = 0; i <= delay % BEAT_SLOTS; i++) rows.push_back(row);
      made = rows_beat(rows);
      offer_read(made, 0, delay, sel_of(row, first_bin(made.slot[first_region_slot(made)])));
      settle();

      for (int i = 0; i < 8; i++) begin
        rows.delete();
        other.delete();
        rows.push_back(row);
        other.push_back(row_other);
        if (i % 2 == 0) made = rows_beat(rows);
        else made = rows_beat(other);
        if (i == 3)
          offer_read(made, 0, delay, sel_of(row, first_bin(made.slot[first_region_slot(made)])));
        else offer(made, 0);
      end
      settle();

      for (int i = 0; i < 6; i++) begin
        int regions;
        rows.delete();
        regions = 1 + rand_below(BEAT_SLOTS);
        for (int j = 0; j < regions; j++) rows.push_back(row);
        made = rows_beat(rows);
        if (i == 2) offer_read(made, 0, delay, sel_of(row_other, rand_below(BINS)));
        else offer(made, 0);
      end
      settle();
    end

    // Reads every three cycles through a stream on one row, both phases
    for (int start = 0; start < 2; start++) begin
      rows.delete();
      rows.push_back(row);
      for (int i = 0; i < 24; i++) offer(rows_beat(rows), 0);
      run(start);
      for (int i = 0; i < 24; i++) read_asks.push_back(sel_of(row, rand_below(BINS)));
      settle();
    end
    read_rows(hot_rows);
    case_done("read_phase", start_checks);
  endtask

  task automatic test_full_rate();
    longint start_checks;
    int rows[$];
    int regions;
    int empties;
    start_checks = checks;
    plan_first   = random_first();
    hot_rows.delete();

    // Every beat with regions in the window
    burst_begin();
    for (int i = 0; i < 64; i++) begin
      rows.delete();
      regions = 1 + rand_below(BEAT_SLOTS);
      for (int j = 0; j < regions; j++) rows.push_back(rand_below(ROWS));
      offer(rows_beat(rows), 0);
    end
    burst_end(1'b1, "full rate");
    rate_regions = burst_counts.size();
    rate_cycles  = burst_counts[$] - burst_first_take + 1;
    rate_latency = burst_counts[0] - burst_first_take;

    // One region per beat
    burst_begin();
    for (int i = 0; i < 48; i++) begin
      rows.delete();
      rows.push_back(rand_below(ROWS));
      offer(rows_beat(rows), 0);
    end
    burst_end(1'b1, "full rate, one region a beat");

    // Empty beats between, fewer than the regions of the beat before them
    burst_begin();
    for (int i = 0; i < 40; i++) begin
      rows.delete();
      regions = 2 + rand_below(BEAT_SLOTS - 1);
      for (int j = 0; j < regions; j++) rows.push_back(rand_below(ROWS));
      offer(rows_beat(rows), 0);
      empties = rand_below(regions);
      for (int j = 0; j < empties; j++) offer(empty_beat(), 0);
    end
    burst_end(1'b1, "full rate with empty beats");

    // Empty beats alone, one taken every cycle
    burst_begin();
    for (int i = 0; i < 32; i++) offer(empty_beat(), 0);
    settle();
    burst_on = 1'b0;
    check_int(last_take - burst_first_take + 1, 32, "cycles to take 32 empty beats");

    // Reads during a burst, one extra cycle each at most
    burst_begin();
    for (int i = 0; i < 48; i++) begin
      rows.delete();
      regions = 1 + rand_below(BEAT_SLOTS);
      for (int j = 0; j < regions; j++) rows.push_back(rand_below(ROWS));
      offer(rows_beat(rows), 0);
    end
    read_rate = 400;
    burst_end(1'b0, "full rate with reads");
    read_rate = 0;
    case_done("full_rate", start_checks);
  endtask

  task automatic test_saturation();
    longint start_checks;
    longint strobes_before;
    int row;
    int value;
    int other;
    int rows[$];
    sby_slot_t slots[$];
    logic [TOTS_W-1:0] tot_value;
    logic [TOTS_W-1:0] tot_mixed;
    logic [TOTS_W-1:0] tot_other;
    start_checks = checks;
    strobes_before = saturated_strobes;
    plan_first = random_first();
    row = rand_below(ROWS);
    value = rand_below(BINS);
    other = (value + 1 + rand_below(BINS - 1)) % BINS;
    tot_value = {HITMAP_W{TOT_W'(value)}};
    tot_mixed = tot_value;
    tot_mixed[TOT_W-1:0] = TOT_W'(other);
    tot_other = {HITMAP_W{TOT_W'(other)}};
    rows.push_back(row);
    hot_rows = rows;
    clear_request = 1'b1;
    settle();
    read_asks.push_back(sel_of(row, value));

    // 255 whole regions leave 4080, one of 15 pixels leaves exactly 4095
    for (int i = 0; i < 255; i++) begin
      slots.push_back(number_slot(int'(plan_first) + row, '1, tot_value));
      if (slots.size() == BEAT_SLOTS) begin
        offer(slots_beat(slots), rand_below(2));
        slots.delete();
      end
    end
    slots.push_back(number_slot(int'(plan_first) + row, '1, tot_mixed));
    slots.push_back(number_slot(int'(plan_first) + row, HITMAP_W'(1), tot_other));
    offer(slots_beat(slots), 0);
    slots.delete();
    for (int i = 0; i < 4; i++) slots.push_back(number_slot(int'(plan_first) + row, '1, tot_value));
    offer(slots_beat(slots), 0);
    read_rate = 100;
    settle();
    read_rate = 0;
    if (counter[row][value] != COUNT_MAX || saturated_strobes - strobes_before != 5) begin
      bench_fail("saturation case did not reach the maximum as planned");
    end
    read_rows(rows);
    case_done("saturation", start_checks);
  endtask

  task automatic fill_rows(input int beats);
    int rows[$];
    for (int i = 0; i < beats; i++) begin
      rows.delete();
      for (int j = 0; j < BEAT_SLOTS; j++) rows.push_back(hot_rows[rand_below(hot_rows.size())]);
      offer(rows_beat(rows), 0);
    end
  endtask

  task automatic test_clear();
    longint start_checks;
    longint when;
    longint walks_before;
    longint ignored_before;
    sby_beat_t made;
    int rows[$];
    start_checks = checks;
    plan_first   = random_first();
    hot_rows.delete();
    for (int i = 0; i < 4; i++) hot_rows.push_back(rand_below(ROWS));

    // Idle clears, reads at the walk's edges
    for (int variant = 0; variant < 2; variant++) begin
      fill_rows(6);
      settle();
      when = cycles + 1;
      clears_planned.push_back(when);
      for (int i = 0; i < 4; i++) begin
        int offset;
        offset = variant + ((i < 2) ? 3 * i : WALK_CYCLES + 3 * (i - 2));
        schedule_read(when + offset, sel_of(hot_rows[i], rand_below(BINS)));
      end
      settle();
    end

    // Clear with regions queued and in the pipeline, beats waiting behind it
    for (int variant = 0; variant < 6; variant++) begin
      fill_rows(10);
      run(1 + rand_below(12));
      clear_request = 1'b1;
      fill_rows(4);
      read_rate = 250;
      settle();
      read_rate = 0;
    end

    // Clears during a walk and while one waits
    fill_rows(3);
    settle();
    walks_before = walks;
    ignored_before = clears_ignored;
    when = cycles + 1;
    clears_planned.push_back(when);
    clears_planned.push_back(when + 1);
    clears_planned.push_back(when + 2);
    clears_planned.push_back(when + 101);
    clears_planned.push_back(when + 256);
    clears_planned.push_back(when + 257);
    settle();
    if (walks - walks_before != 2 || clears_ignored - ignored_before != 4) begin
      bench_fail("clears during a walk not placed as planned");
    end
    fill_rows(8);
    run(3);
    clear_request = 1'b1;
    run(1);
    clear_request = 1'b1;
    run(2);
    clear_request = 1'b1;
    settle();

    // Clear in the same cycle as a take, at an idle unit and behind other beats
    for (int variant = 0; variant < 4; variant++) begin
      if (variant >= 2) fill_rows(variant);
      rows.delete();
      rows.push_back(hot_rows[0]);
      rows.push_back(hot_rows[1]);
      made = rows_beat(rows);
      offer_clear(made);
      fill_rows(2);
      read_rate = 150;
      settle();
      read_rate = 0;
    end
    read_rows(hot_rows);
    case_done("clear", start_checks);
  endtask

  task automatic reset_then_use();
    int rows[$];
    sby_beat_t made;
    rows.push_back(hot_rows[0]);
    made = rows_beat(rows);
    read_asks.push_back(sel_of(hot_rows[0], rand_below(BINS)));
    offer(made, 0);
    step();
    if (!rd || !valid) bench_fail("read and beat not offered in the first cycle after reset");
    fill_rows(3);
    settle();
    read_rows(hot_rows);
  endtask

  task automatic test_reset_cases();
    longint start_checks;
    start_checks = checks;
    plan_first   = random_first();
    hot_rows.delete();
    for (int i = 0; i < 3; i++) hot_rows.push_back(rand_below(ROWS));

    // Regions in the queue and the pipeline
    for (int variant = 0; variant < 4; variant++) begin
      fill_rows(10);
      run(2 + rand_below(12));
      apply_reset(1 + rand_below(3));
      reset_then_use();
    end

    // In the middle of a clear's walk
    fill_rows(4);
    run(2);
    clear_request = 1'b1;
    run(80 + rand_below(150));
    if (!walking) bench_fail("reset case missed the clear's walk");
    apply_reset(2);
    reset_then_use();

    // In the middle of the walk after reset
    apply_reset(1);
    run(1 + rand_below(250));
    apply_reset(1 + rand_below(2));
    reset_then_use();
    case_done("reset", start_checks);
  endtask

  // Window edges and i_first changing between beats and under waiting beats
  task automatic test_window();
    longint start_checks;
    sby_slot_t slots[$];
    logic [REGION_W-1:0] firsts[$];
    int number;
    int offsets[4];
    start_checks = checks;
    firsts.push_back('0);
    firsts.push_back(REGION_W'(HIST_FIRST_MAX));
    for (int i = 0; i < 4; i++) firsts.push_back(random_first());
    offsets = '{-1, 0, ROWS - 1, ROWS};
    foreach (firsts[f]) begin
      plan_first = firsts[f];
      hot_rows.delete();
      hot_rows.push_back(0);
      hot_rows.push_back(ROWS - 1);
      for (int i = 0; i < 12; i++) begin
        slots.delete();
        for (int s = 0; s < BEAT_SLOTS; s++) begin
          number = int'(plan_first) + offsets[rand_below(4)];
          if (number < 0 || number >= REGION_COUNT) number = int'(plan_first);
          slots.push_back(number_slot(number, random_hitmap(), random_tot()));
        end
        offer(slots_beat(slots), rand_below(3));
      end
      settle();
      read_rows(hot_rows);
    end

    // A new window on every beat
    for (int i = 0; i < 60; i++) begin
      plan_first = (rand_below(2) == 0) ? firsts[rand_below(firsts.size())] : random_first();
      offer(random_beat(), rand_below(3));
    end
    read_rate = 150;
    settle();

    // Window moving while beats wait
    plan_first = random_first();
    hot_rows.delete();
    hot_rows.push_back(0);
    hot_rows.push_back(1);
    hot_rows.push_back(ROWS - 2);
    hot_rows.push_back(ROWS - 1);
    first_jitter = 1'b1;
    for (int i = 0; i < 60; i++) offer(random_beat(), 0);
    settle();
    first_jitter = 1'b0;
    read_rate = 0;
    read_rows(hot_rows);
    case_done("window", start_checks);
  endtask

  task automatic test_enable();
    longint start_checks;
    longint probes_before;
    start_checks = checks;
    plan_first   = random_first();
    hot_rows.delete();
    for (int i = 0; i < 3; i++) hot_rows.push_back(rand_below(ROWS));

    // i_valid toggling with the enable set
    for (int i = 0; i < 40; i++) offer(random_beat(), rand_below(4));
    read_rate = 150;
    settle();

    // Enable toggling, beats wait while it is clear
    enable_toggle = 1'b1;
    for (int i = 0; i < 80; i++) offer(random_beat(), rand_below(2));
    settle();
    enable_toggle = 1'b0;
    enable_setting = 1'b1;

    // Beats offered with the enable clear are never counted
    probes_before = probes_taken;
    gate_off = 1'b1;
    fill_rows(6);
    run(5);
    enable_setting = 1'b0;
    probe = 1'b1;
    run(60);
    probe = 1'b0;
    enable_setting = 1'b1;
    settle();
    enable_setting = 1'b0;
    probe = 1'b1;
    run(30);
    probe = 1'b0;
    enable_setting = 1'b1;
    gate_off = 1'b0;
    settle();
    read_rate = 0;
    read_rows(hot_rows);
    $display("beats taken with the enable clear: %0d", probes_taken - probes_before);
    case_done("enable", start_checks);
  endtask

  task automatic test_random(input int length, input bit ungated);
    longint start_checks;
    int left;
    start_checks = checks;
    gate_off = ungated;
    plan_first = random_first();
    hot_rows.delete();
    for (int i = 0; i < 4; i++) hot_rows.push_back(rand_below(ROWS));
    read_rate = 150;
    left = length;
    while (left > 0) begin
      if (offers.size() < 3) begin
        offer(random_beat(), (rand_below(3) == 0) ? rand_below(7) : 0);
        if (rand_below(10) == 0) offer(empty_beat(), 0);
      end
      if (rand_below(200) == 0) plan_first = random_first();
      if (rand_below(300) == 0) first_jitter = !first_jitter;
      if (rand_below(600) == 0) clear_request = 1'b1;
      if (rand_below(5000) == 0) reset_cycles = 1 + rand_below(3);
      step();
      left--;
    end
    first_jitter = 1'b0;
    read_rate = 0;
    settle();
    gate_off = 1'b0;
    case_done(ungated ? "random, every edge" : "random, gated", start_checks);
  endtask

  // Every counter once, as software reads the histogram
  task automatic test_scan();
    longint start_checks;
    start_checks = checks;
    for (int row = 0; row < ROWS; row++)
      for (int bin = 0; bin < BINS; bin++) read_asks.push_back(sel_of(row, bin));
    settle();
    case_done("scan", start_checks);
  endtask

  // WATCHDOG
  longint watchdog;
  always @(posedge clk) begin
    watchdog <= watchdog + 1;
    if (watchdog > WATCHDOG_CYCLES) begin
      $display("TEST tot_hist FAIL: watchdog expired");
      $fatal(1, "watchdog");
    end
  end

  // MAIN
  initial begin
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    $display("seed %0d", seed);
    rng_state = stream_seed(32'h1);

    watchdog = 0;
    cycles = 0;
    checks = 0;
    errors = 0;
    regions_counted = 0;
    regions_dropped = 0;
    saturated_strobes = 0;
    walks = 0;
    clears_ignored = 0;
    reads_checked = 0;
    probes_taken = 0;
    requested_cycles = 0;
    most_outstanding = 0;
    idle_run = 0;
    longest_idle = 0;
    last_take = 0;
    reset_end = 0;
    pending.delete();
    walking = 1'b0;
    walk_last = 0;
    clear_waiting = 1'b0;
    reset_seen = 1'b0;
    read_due = 1'b0;
    read_expect = '0;
    beats_taken = 0;
    last_count = -10;
    progress = 0;
    zero_counters();
    act_reset = 1'b0;
    act_take = 1'b0;
    act_clear = 1'b0;
    act_beat = '0;
    act_first = '0;
    act_enable = 1'b0;
    reset_cycles = 0;
    clear_request = 1'b0;
    read_rate = 0;
    enable_toggle = 1'b0;
    first_jitter = 1'b0;
    probe = 1'b0;
    gate_off = 1'b0;
    last_read = -10;
    burst_on = 1'b0;
    rate_regions = 0;
    rate_cycles = 0;
    rate_latency = 0;
    plan_first = '0;
    enable_setting = 1'b1;
    enable = 1'b1;
    first = '0;
    clear = 1'b0;
    valid = 1'b0;
    beat = '0;
    rd = 1'b0;
    rd_sel = '0;

    apply_reset(3);
    test_reset_walk();
    test_idle_clock();
    test_same_row_distance();
    test_read_phase();
    test_full_rate();
    test_saturation();
    test_clear();
    test_reset_cases();
    test_window();
    test_enable();
    test_random(20000, 1'b0);
    test_random(6000, 1'b1);
    test_scan();

    $display("%0d cycles, %0d regions counted, %0d dropped, %0d saturated, %0d reads, %0d walks",
             cycles, regions_counted, regions_dropped, saturated_strobes, reads_checked, walks);
    $display("%0d clears ignored, at most %0d beats outstanding, clock requested in %0d cycles",
             clears_ignored, most_outstanding, requested_cycles);
    if (rate_cycles > 0) begin
      $display(
          "rate: %0d regions in %0d cycles, %0.3f a cycle, first count %0d cycles after the take",
          rate_regions, rate_cycles, real'(rate_regions) / real'(rate_cycles), rate_latency);
    end
    if (errors > 0) begin
      $display("TEST tot_hist FAIL: %0d mismatches in %0d checks", errors, checks);
      $fatal(1, "tot_hist: %0d mismatches", errors);
    end
    if (checks == 0) begin
      $display("TEST tot_hist FAIL: no check ran");
      $fatal(1, "tot_hist: no check ran");
    end
    $display("TEST tot_hist PASS: %0d checks", checks);
    $finish;
  end

endmodule
