// Unit testbench of the event builder against behavioural buffers and a reference.

module tb_event_builder;
  import sby_pkg::*;

  localparam int unsigned DEFAULT_SEED = 32'd20240611;
  localparam longint MAX_CYCLES = 400000;
  localparam int STALL_LIMIT = 5000;
  localparam int NUM_SETS = 8;
  localparam real MIN_REGION_RATE = 2.3;
  localparam longint MIN_OPEN_ROW_CYCLES = 10000;
  localparam longint MIN_OPEN_ALL_CYCLES = 500;

  // EVENT MODES
  localparam int MODE_NORMAL = 0;
  localparam int MODE_FINISH = 1;  // being sent at a clear
  localparam int MODE_EMPTY = 2;  // in flight at a clear, leaves empty

  // SEGMENT PROFILES
  localparam int PROFILE_MIXED = 0;
  localparam int PROFILE_DENSE = 1;
  localparam int PROFILE_SPARSE = 2;
  localparam int PROFILE_COLUMNS = 3;  // long runs in one ccol

  typedef struct {
    int ccol;
    int qrow;
    logic [HITMAP_W-1:0] hitmap;
    logic [TOTS_W-1:0] tot;
    bit first_in_ccol;
    bit islast;
    bit isneighbor;
  } ref_region_t;

  class event_c;
    int seq;
    logic [TAG_W-1:0] tag;
    logic [TS_W-1:0] ts;
    longint alloc_cycle;
    sby_entry_t ents[NUM_GROUPS][$];
    bit seg_trunc;
    int mode;
    bit follow_allowed;
    bit follow_used;
    ref_region_t expected[$];
    bit exp_trunc;
    bit limit_cut;
  endclass

  // CLOCK, RESET AND GATING
  logic clk;
  logic rst_n;
  logic gate_on;
  logic gate_latch;
  logic gclk;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // DUT PORTS
  logic clear;
  itagl_t alloc_ptr;
  itagl_t retire_ptr;
  sby_cfg_t cfg;
  logic [NUM_GROUPS-1:0][EOC_VIEW-1:0] ent_valid;
  sby_entry_t [NUM_GROUPS-1:0][EOC_VIEW-1:0] ent;
  logic [NUM_GROUPS-1:0][POP_W-1:0] pop;
  itagl_t [NUM_GROUPS-1:0] commit_ptr;
  logic [NUM_GROUPS-1:0] eoc_empty;
  logic [BEAT_SLOTS-1:0][ITAG_W-1:0] tag_rd_itag;
  logic [BEAT_SLOTS-1:0][TAG_W-1:0] tag_rd_tag;
  logic [BEAT_SLOTS-1:0][TS_W-1:0] tag_rd_ts;
  logic [2:0] retire_cnt;
  logic hit_limit_trunc;
  logic out_valid;
  sby_beat_t out_beat;
  logic out_ready;
  logic clk_req;

  // Behavioural clock gate, enable latched while the clock is low
  always_latch begin
    if (!clk) gate_latch = clk_req || !rst_n || !gate_on;
  end
  assign gclk = clk && gate_latch;

  sby_event_builder u_dut (
      .i_clk            (gclk),
      .i_rst_n          (rst_n),
      .i_clear          (clear),
      .i_alloc_ptr      (alloc_ptr),
      .i_retire_ptr     (retire_ptr),
      .i_cfg            (cfg),
      .i_ent_valid      (ent_valid),
      .i_ent            (ent),
      .o_pop            (pop),
      .i_commit_ptr     (commit_ptr),
      .i_eoc_empty      (eoc_empty),
      .o_tag_rd_itag    (tag_rd_itag),
      .i_tag_rd_tag     (tag_rd_tag),
      .i_tag_rd_ts      (tag_rd_ts),
      .o_retire_cnt     (retire_cnt),
      .o_hit_limit_trunc(hit_limit_trunc),
      .o_valid          (out_valid),
      .o_beat           (out_beat),
      .i_ready          (out_ready),
      .o_clk_req        (clk_req)
  );

  // TRIGGER MANAGER MODEL
  int alloc_seq;
  int retire_seq;
  logic [TAG_W-1:0] tag_table[MAX_IN_FLIGHT];
  logic [TS_W-1:0] ts_table[MAX_IN_FLIGHT];
  event_c events[$];

  always_comb begin
    for (int k = 0; k < BEAT_SLOTS; k++) begin
      tag_rd_tag[k] = tag_table[tag_rd_itag[k]];
      tag_rd_ts[k]  = ts_table[tag_rd_itag[k]];
    end
  end

  // END-OF-COLUMN MODELS
  sby_entry_t stored[NUM_GROUPS][$];
  int visible[NUM_GROUPS];
  int write_seq[NUM_GROUPS];
  int write_pos[NUM_GROUPS];
  bit wait_older[NUM_GROUPS];  // next write waits for the older events to leave

  // KNOBS
  int unsigned seed;  // from +SEED
  longint cycle_count;
  int trig_permille;
  int trig_budget;
  int ready_pct;
  bit ready_force_low;
  int view_step;  // entries added to a view per cycle, random 0 to 2 when negative
  int write_pct;
  int commit_pct;
  bit row_hold;  // open combining row kept out of the view
  int open_wait_pct;  // segments whose writer waits on its open row
  int profile;
  bit hold;
  itagl_t hold_ptr;
  bit clear_now;
  int cfg_set;

  // CONFIGURATION SETS, ONE FORMAT EACH
  int set_eps[NUM_SETS];
  int set_limit[NUM_SETS];
  longint hist_cycle[$];
  int hist_set[$];

  // CHECKER STATE
  int check_seq;
  bit open_event;
  int ref_pos;
  bit sent_region;
  bit last_islast;
  bit stream_open;
  int stream_count;
  int stream_set;
  int stream_first_seq;
  sby_fmt_t stream_fmt;
  int stream_hist;
  bit backlog_check;
  int backlog_first;
  int backlog_last;
  int backlog_streams;
  longint strobes_seen;
  longint strobes_expected;
  longint follow_seen;
  longint regions_out;
  longint beats_out;
  bit open_ccol_sent;
  longint last_progress;
  longint req_cycles;
  longint measured_cycles;
  int events_done;
  int max_stream_seen;
  int starts_ts_fmt;  // event starts in streams with FORMAT.TIMESTAMP
  longint open_row_cycles;  // a flag high over a younger open row
  longint open_all_cycles;  // every flag high, an open row among them
  longint open_wait_cycles;  // writer cycles spent waiting on an open row

  // REPORTING
  task automatic fail(input string reason);
    $display("TEST event_builder FAIL: %s (cycle %0d)", reason, cycle_count);
    $fatal(1);
  endtask

  function automatic sby_fmt_t set_fmt(input int set);
    sby_fmt_t fmt;
    fmt = '0;
    fmt.tot_en = 1'b1;
    fmt.chip_id = CHIPID_W'(set % 4);
    fmt.tree = (set / 4) % 2 == 1;
    fmt.ts_en = (set / 2) % 2 == 1;
    return fmt;
  endfunction

  function automatic int fmt_set(input sby_fmt_t fmt);
    for (int s = 0; s < NUM_SETS; s++) begin
      if (set_fmt(s) == fmt) return s;
    end
    return -1;
  endfunction

  task automatic write_cfg(input int set);
    cfg_set = set;
    hist_cycle.push_back(cycle_count + 1);
    hist_set.push_back(set);
  endtask

  // SEGMENT GENERATION
  function automatic logic [HITMAP_W-1:0] random_hitmap();
    logic [HITMAP_W-1:0] map;
    int pick;
    pick = $urandom_range(99);
    if (pick < 50) begin
      map = HITMAP_W'(1) << $urandom_range(HITMAP_W - 1);
    end else if (pick < 80) begin
      map = '0;
      for (int i = 0; i < 3; i++) map[$urandom_range(HITMAP_W-1)] = 1'b1;
    end else begin
      map = HITMAP_W'($urandom());
      if (map == '0) map = 16'hFFFF;
    end
    return map;
  endfunction

  task automatic make_segment(input event_c ev, input int group);
    int kind;
    int runs;
    int gcol;
    int start;
    int length;
    int step;
    int keys[$];
    bit seen[int];
    sby_entry_t entry;
    bit trunc;

    kind  = $urandom_range(99);
    runs  = 0;
    trunc = 1'b0;
    case (profile)
      PROFILE_DENSE: begin
        runs = $urandom_range(5, 2);
      end
      PROFILE_SPARSE: begin
        if (kind < 3) runs = 1;
      end
      PROFILE_COLUMNS: begin
        if (kind < 60) runs = 1;
      end
      default: begin
        if (kind < 40) runs = 0;
        else if (kind < 60) runs = 1;
        else if (kind < 85) runs = $urandom_range(4, 1);
        else begin
          runs  = $urandom_range(2);
          trunc = 1'b1;
        end
      end
    endcase

    for (int r = 0; r < runs; r++) begin
      gcol = $urandom_range(CCOL_PER_GROUP - 1);
      if (profile == PROFILE_COLUMNS) begin
        length = $urandom_range(14, 6);
        step   = 1;
      end else if (profile == PROFILE_DENSE) begin
        length = $urandom_range(8, 1);
        step   = $urandom_range(2, 1);
      end else if (kind < 60) begin
        length = 1;
        step   = 1;
      end else begin
        length = $urandom_range(6, 1);
        step   = $urandom_range(3, 1);
      end
      start = $urandom_range(NUM_QROW - 1 - length * step);
      for (int i = 0; i < length; i++) begin
        int key;
        key = gcol * 256 + start + i * step;
        if (!seen.exists(key)) begin
          seen[key] = 1'b1;
          keys.push_back(key);
        end
      end
    end
    keys.sort();

    foreach (keys[i]) begin
      entry = '0;
      entry.itag = itagl_t'(ev.seq);
      entry.gcol = GCOL_W'(keys[i] / 256);
      entry.qrow = QROW_W'(keys[i] % 256);
      entry.hitmap = random_hitmap();
      entry.tot = {$urandom(), $urandom()};
      entry.seg_end = !trunc && (i == keys.size() - 1);
      ev.ents[group].push_back(entry);
    end
    if (trunc) begin
      entry = '0;
      entry.itag = itagl_t'(ev.seq);
      entry.flag_only = 1'b1;
      entry.seg_end = 1'b1;
      ev.ents[group].push_back(entry);
      ev.seg_trunc = 1'b1;
    end
  endtask

  task automatic new_trigger();
    event_c ev;
    ev = new();
    ev.seq = alloc_seq;
    ev.tag = TAG_W'($urandom());
    ev.ts = TS_W'($urandom());
    ev.alloc_cycle = cycle_count + 1;
    ev.seg_trunc = 1'b0;
    ev.mode = MODE_NORMAL;
    ev.follow_allowed = 1'b0;
    ev.follow_used = 1'b0;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      make_segment(ev, g);
    end
    events.push_back(ev);
    tag_table[alloc_seq%MAX_IN_FLIGHT] = ev.tag;
    ts_table[alloc_seq%MAX_IN_FLIGHT] = ev.ts;
    alloc_seq++;
  endtask

  // REFERENCE
  // Regions in group order, cut by the hit limit, then the marks.
  task automatic build_reference(input event_c ev, input int limit);
    ref_region_t region;
    int hits;
    int total;
    bit cut;
    ev.expected.delete();
    total = 0;
    cut   = 1'b0;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      foreach (ev.ents[g][i]) begin
        if (ev.ents[g][i].flag_only || cut) continue;
        hits = $countones(ev.ents[g][i].hitmap);
        if ((limit > 0) && (total + hits > limit)) begin
          cut = 1'b1;
          continue;
        end
        total += hits;
        region.ccol = g * CCOL_PER_GROUP + int'(ev.ents[g][i].gcol) + 1;
        region.qrow = int'(ev.ents[g][i].qrow);
        region.hitmap = ev.ents[g][i].hitmap;
        region.tot = ev.ents[g][i].tot;
        region.first_in_ccol = 1'b0;
        region.islast = 1'b0;
        region.isneighbor = 1'b0;
        ev.expected.push_back(region);
      end
    end
    foreach (ev.expected[i]) begin
      ev.expected[i].first_in_ccol = (i == 0) || (ev.expected[i-1].ccol != ev.expected[i].ccol);
      ev.expected[i].isneighbor = !ev.expected[i].first_in_ccol &&
          (ev.expected[i].qrow == ev.expected[i-1].qrow + 1);
      ev.expected[i].islast = (i == ev.expected.size() - 1) ||
          (ev.expected[i+1].ccol != ev.expected[i].ccol);
    end
    ev.limit_cut = cut;
    ev.exp_trunc = ev.seg_trunc || cut;
  endtask

  // A stream must use a configuration that was in force at some time after
  // its first event was triggered, and never one older than the last stream.
  task automatic check_stream_config(input int set, input event_c ev);
    int found;
    found = -1;
    for (int h = stream_hist; h < hist_set.size(); h++) begin
      if ((hist_set[h] == set) &&
          ((h == hist_set.size() - 1) || (hist_cycle[h+1] > ev.alloc_cycle))) begin
        found = h;
        break;
      end
    end
    if (found < 0) begin
      fail($sformatf("stream of event %0d uses configuration %0d, not in force", ev.seq, set));
    end
    stream_hist = found;
  endtask

  task automatic compare_region(input sby_slot_t slot, input ref_region_t region,
                                input bit force_last, input int seq);
    bit exp_last;
    exp_last = force_last ? 1'b1 : region.islast;
    if ((int'(slot.ccol) != region.ccol) || (int'(slot.qrow) != region.qrow) ||
        (slot.hitmap != region.hitmap) || (slot.tot != region.tot) ||
        (slot.first_in_ccol != region.first_in_ccol) || (slot.islast != exp_last) ||
        (slot.isneighbor != region.isneighbor)) begin
      fail($sformatf(
           "event %0d region %0d: got ccol %0d qrow %0d map %h first %0b last %0b nb %0b, want ccol %0d qrow %0d map %h first %0b last %0b nb %0b",
           seq,
           ref_pos,
           slot.ccol,
           slot.qrow,
           slot.hitmap,
           slot.first_in_ccol,
           slot.islast,
           slot.isneighbor,
           region.ccol,
           region.qrow,
           region.hitmap,
           region.first_in_ccol,
           exp_last,
           region.isneighbor
           ));
    end
  endtask

  // CHECKER
  task automatic check_beat(input sby_beat_t beat);
    int last;
    int ends;
    event_c ev;
    sby_slot_t slot;

    last = -1;
    for (int k = 0; k < BEAT_SLOTS; k++) begin
      if (beat.slot[k].valid) begin
        if (last != k - 1) fail("valid slots are not a prefix");
        last = k;
      end
    end
    if (last < 0) fail("beat without a valid slot");

    ends = 0;
    for (int k = 0; k <= last; k++) begin
      slot = beat.slot[k];
      if ((slot.hmap_code != '0) || (slot.hmap_len != '0) || (slot.tot_field != '0) ||
          (slot.tot_len != '0)) begin
        fail("encoder fields not left at zero");
      end
      if (!slot.ev_start && !slot.has_region && !slot.ev_end) fail("empty valid slot");
      if (stream_open && (beat.fmt != stream_fmt)) fail("format changed inside a stream");

      if (slot.ev_start) begin
        if (open_event) fail("event start inside an open event");
        if (check_seq >= alloc_seq) fail("event start for an ITAG never allocated");
        ev = events[check_seq];
        if (slot.tag != ev.tag) begin
          fail($sformatf("event %0d tag %h, want %h", check_seq, slot.tag, ev.tag));
        end
        if (slot.ts != ev.ts) begin
          fail($sformatf("event %0d timestamp %h, want %h", check_seq, slot.ts, ev.ts));
        end
        starts_ts_fmt += beat.fmt.ts_en;
        if (slot.first_in_stream != !stream_open) begin
          fail($sformatf(
               "event %0d first_in_stream %0b with stream open %0b",
               check_seq,
               slot.first_in_stream,
               stream_open
               ));
        end
        if (slot.first_in_stream) begin
          if (k != 0) fail("stream starts inside a beat");
          stream_set = fmt_set(beat.fmt);
          if (stream_set < 0) fail("unknown format in a beat");
          check_stream_config(stream_set, ev);
          stream_fmt = beat.fmt;
          stream_open = 1'b1;
          stream_count = 0;
          stream_first_seq = check_seq;
        end
        stream_count++;
        if (stream_count > set_eps[stream_set]) fail("stream holds more than N events");
        if (ev.mode == MODE_NORMAL) build_reference(ev, set_limit[stream_set]);
        open_event = 1'b1;
        ref_pos = 0;
        sent_region = 1'b0;
        last_islast = 1'b1;
      end

      if (slot.has_region) begin
        if (!open_event) fail("region outside an event");
        ev = events[check_seq];
        if (ev.mode == MODE_EMPTY) fail($sformatf("region in cleared event %0d", check_seq));
        if (ev.mode == MODE_FINISH) begin
          if (!ev.follow_allowed || ev.follow_used) begin
            fail($sformatf("region of event %0d sent after the clear", check_seq));
          end
          compare_region(slot, ev.expected[ref_pos], 1'b1, check_seq);
          ev.follow_used = 1'b1;
          follow_seen++;
        end else begin
          if (ref_pos >= ev.expected.size()) begin
            fail($sformatf("event %0d has more regions than expected", check_seq));
          end
          compare_region(slot, ev.expected[ref_pos], 1'b0, check_seq);
        end
        ref_pos++;
        sent_region = 1'b1;
        last_islast = slot.islast;
        regions_out++;
      end

      if (slot.ev_end) begin
        if (!open_event) fail("event end outside an event");
        ev = events[check_seq];
        if (ev.mode == MODE_NORMAL) begin
          if (ref_pos != ev.expected.size()) begin
            fail($sformatf(
                 "event %0d ended after %0d of %0d regions", check_seq, ref_pos, ev.expected.size()
                 ));
          end
          if (slot.ev_trunc != ev.exp_trunc) begin
            fail($sformatf(
                 "event %0d truncation %0b, want %0b", check_seq, slot.ev_trunc, ev.exp_trunc));
          end
          if (ev.limit_cut) strobes_expected++;
        end else begin
          if (!slot.ev_trunc) fail($sformatf("cleared event %0d without marker", check_seq));
          if (ev.follow_allowed && !ev.follow_used) begin
            fail($sformatf("event %0d cut at a clear with its ccol still open", check_seq));
          end
        end
        if ((stream_count == set_eps[stream_set]) && !slot.stream_end) begin
          fail("stream not closed after N events");
        end
        if (slot.stream_end) begin
          if (k != last) fail("stream end is not the last slot of its beat");
          if (backlog_check && (stream_first_seq >= backlog_first) && (check_seq < backlog_last) &&
              (stream_count != set_eps[stream_set])) begin
            fail($sformatf(
                 "backlog stream from event %0d holds %0d events, want %0d",
                 stream_first_seq,
                 stream_count,
                 set_eps[stream_set]
                 ));
          end
          if (backlog_check && (stream_first_seq >= backlog_first)) backlog_streams++;
          if (stream_count > max_stream_seen) max_stream_seen = stream_count;
          stream_open = 1'b0;
        end
        open_event = 1'b0;
        check_seq++;
        events_done++;
        ends++;
      end
    end

    if (retire_cnt != 3'(ends)) begin
      fail($sformatf("retire count %0d for %0d event ends", retire_cnt, ends));
    end
    slot = beat.slot[last];
    open_ccol_sent = slot.has_region && !slot.islast && !slot.ev_end;
    beats_out++;
  endtask

  task automatic apply_clear();
    for (int s = check_seq; s < alloc_seq; s++) begin
      if (open_event && (s == check_seq)) begin
        events[s].follow_allowed = (events[s].mode == MODE_NORMAL || events[s].mode == MODE_FINISH)
            && sent_region && !last_islast;
        events[s].mode = MODE_FINISH;
      end else begin
        events[s].mode = MODE_EMPTY;
      end
    end
    for (int g = 0; g < NUM_GROUPS; g++) begin
      stored[g].delete();
      visible[g]    = 0;
      write_seq[g]  = alloc_seq;
      write_pos[g]  = 0;
      wait_older[g] = 1'b0;
    end
  endtask

  // Entries of the segment being written that sit in the open combining row.
  // Rows pair a segment's entries from its first, and a segment end closes
  // the row.
  function automatic int open_count(input int group);
    if ((write_seq[group] >= alloc_seq) || (write_pos[group] == 0)) return 0;
    if (events[write_seq[group]].ents[group][write_pos[group]-1].seg_end) return 0;
    return ((write_pos[group] - 1) % 2) + 1;
  endfunction

  // ONE CYCLE
  task automatic drive();
    clear = clear_now;
    out_ready = !ready_force_low && ($urandom_range(99) < ready_pct);
    cfg = '0;
    cfg.fmt = set_fmt(cfg_set);
    cfg.events_per_stream = EPS_W'(set_eps[cfg_set]);
    cfg.hit_limit = HIT_LIMIT_W'(set_limit[cfg_set]);
    cfg.col_timeout = 8'd32;
    cfg.gate_en = 1'b1;
    alloc_ptr = itagl_t'(alloc_seq);
    retire_ptr = itagl_t'(retire_seq);
    for (int g = 0; g < NUM_GROUPS; g++) begin
      for (int j = 0; j < EOC_VIEW; j++) begin
        ent_valid[g][j] = !hold && (j < visible[g]);
        ent[g][j] = ent_valid[g][j] ? stored[g][j] : '0;
      end
      commit_ptr[g] = hold ? hold_ptr : itagl_t'(write_seq[g]);
      eoc_empty[g]  = !hold && (stored[g].size() <= open_count(g)) && (visible[g] == 0);
    end
  endtask

  task automatic sample ();
    bit fire;
    bit open_row;
    bit all_empty;
    int count;
    int shown_max;

    if (clk_req) req_cycles++;
    measured_cycles++;

    // Flags high over the open row of a segment younger than the oldest
    // event still in the builder
    open_row  = 1'b0;
    all_empty = 1'b1;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      if (eoc_empty[g] && (stored[g].size() > 0) && (retire_seq < write_seq[g])) open_row = 1'b1;
      all_empty &= eoc_empty[g];
    end
    if (open_row) open_row_cycles++;
    if (open_row && all_empty) open_all_cycles++;

    fire = out_valid && out_ready;
    if (fire) begin
      check_beat(out_beat);
      last_progress = cycle_count;
    end else begin
      open_ccol_sent = 1'b0;
      if (retire_cnt != '0) fail("retire without a handshake");
    end
    retire_seq += int'(retire_cnt);
    if (hit_limit_trunc) strobes_seen++;

    for (int g = 0; g < NUM_GROUPS; g++) begin
      count = int'(pop[g]);
      if (hold && (count != 0)) fail("pop while nothing is shown");
      if (count > visible[g]) fail($sformatf("group %0d pops %0d of %0d", g, count, visible[g]));
      repeat (count) void'(stored[g].pop_front());
      visible[g] -= count;
    end

    if (clear_now) apply_clear();

    // Writers, one entry or one commit per cycle per group. A waiting writer
    // adds nothing to its open row until every older event has left, as a
    // column read can wait on the buffer's free space.
    for (int g = 0; g < NUM_GROUPS; g++) begin
      if ((write_seq[g] < alloc_seq) && ($urandom_range(99) < write_pct)) begin
        if (write_pos[g] < events[write_seq[g]].ents[g].size()) begin
          if (wait_older[g] && (open_count(g) > 0) && (retire_seq < write_seq[g])) begin
            open_wait_cycles++;
          end else begin
            stored[g].push_back(events[write_seq[g]].ents[g][write_pos[g]]);
            write_pos[g]++;
          end
        end else if ($urandom_range(99) < commit_pct) begin
          write_seq[g]++;
          write_pos[g]  = 0;
          wait_older[g] = (open_wait_pct > 0) && ($urandom_range(99) < open_wait_pct);
        end
      end

      // A shown entry stays shown
      shown_max = stored[g].size() - (row_hold ? open_count(g) : 0);
      if (shown_max < visible[g]) shown_max = visible[g];
      visible[g] += (view_step < 0) ? $urandom_range(2) : view_step;
      if (visible[g] > shown_max) visible[g] = shown_max;
      if (visible[g] > EOC_VIEW) visible[g] = EOC_VIEW;
    end

    if ((trig_budget > 0) && (alloc_seq - retire_seq < MAX_IN_FLIGHT) && ($urandom_range(
            999
        ) < trig_permille)) begin
      new_trigger();
      trig_budget--;
    end
  endtask

  task automatic cycle();
    drive();
    #7;
    sample ();
    @(posedge clk);
    #1;
    cycle_count++;
    clear_now = 1'b0;
    if (cycle_count > MAX_CYCLES) fail("cycle watchdog");
    if ((retire_seq != alloc_seq) && !hold && !ready_force_low && (ready_pct > 0) &&
        (cycle_count - last_progress > longint'(STALL_LIMIT))) begin
      fail("no progress with events in flight");
    end
    if (retire_seq == alloc_seq) last_progress = cycle_count;
  endtask

  task automatic run(input int cycles);
    repeat (cycles) cycle();
  endtask

  task automatic drain();
    longint start;
    start = cycle_count;
    trig_budget = 0;
    while ((retire_seq != alloc_seq) || clk_req) begin
      cycle();
      if (cycle_count - start > 50000) fail("drain did not finish");
    end
  endtask

  task automatic traffic(input int triggers, input int permille);
    trig_budget   = triggers;
    trig_permille = permille;
    while (trig_budget > 0) cycle();
    drain();
  endtask

  // Let triggers pile up behind a frozen buffer view, then release them all
  // complete so that every admission sees a complete next event.
  task automatic backlog(input int triggers, input int set);
    longint start;
    write_cfg(set);
    hold_ptr = itagl_t'(alloc_seq);
    hold = 1'b1;
    trig_budget = triggers;
    trig_permille = 1000;
    while (trig_budget > 0) cycle();
    start = cycle_count;
    while (1) begin
      bit all_written;
      all_written = 1'b1;
      for (int g = 0; g < NUM_GROUPS; g++) all_written &= (write_seq[g] == alloc_seq);
      if (all_written) break;
      cycle();
      if (cycle_count - start > 20000) fail("backlog writers did not finish");
    end
    backlog_check = 1'b1;
    backlog_first = retire_seq;
    backlog_last = alloc_seq - 1;
    backlog_streams = 0;
    hold = 1'b0;
    drain();
    if (backlog_streams != (triggers + set_eps[set] - 1) / set_eps[set]) begin
      fail($sformatf(
           "backlog of %0d events left in %0d streams with N=%0d",
           triggers,
           backlog_streams,
           set_eps[set]
           ));
    end
    backlog_check = 1'b0;
  endtask

  // Regions per cycle over a released backlog of 60 events
  task automatic rate_run(input int segment_profile, input int step, output real rate);
    longint start;
    longint regions_before;
    profile = segment_profile;
    hold_ptr = itagl_t'(alloc_seq);
    hold = 1'b1;
    view_step = step;
    write_pct = 100;
    commit_pct = 100;
    trig_budget = 60;
    trig_permille = 1000;
    while (trig_budget > 0) cycle();
    start = cycle_count;
    while (1) begin
      bit all_written;
      all_written = 1'b1;
      for (int g = 0; g < NUM_GROUPS; g++) all_written &= (write_seq[g] == alloc_seq);
      if (all_written) break;
      cycle();
      if (cycle_count - start > 20000) fail("rate writers did not finish");
    end
    ready_pct = 100;
    hold = 1'b0;
    regions_before = regions_out;
    start = cycle_count;
    while (retire_seq != alloc_seq) begin
      cycle();
      if (cycle_count - start > 20000) fail("rate run did not finish");
    end
    rate = real'(regions_out - regions_before) / real'(cycle_count - start);
    $display("rate run: %0d regions in %0d cycles", regions_out - regions_before,
             cycle_count - start);
    drain();
    view_step  = -1;
    write_pct  = 80;
    commit_pct = 70;
    ready_pct  = 70;
  endtask

  // MAIN
  initial begin
    real region_rate;
    real req_duty;
    longint follow_before;
    int clears_done;
    longint phase_start;

    set_eps = '{4, 3, 1, 16, 5, 2, 16, 7};
    set_limit = '{0, 24, 0, 10, 0, 40, 0, 6};

    cycle_count = 0;
    alloc_seq = 0;
    retire_seq = 0;
    trig_permille = 0;
    trig_budget = 0;
    ready_pct = 70;
    ready_force_low = 1'b0;
    view_step = -1;
    write_pct = 80;
    commit_pct = 70;
    row_hold = 1'b0;
    open_wait_pct = 0;
    profile = PROFILE_MIXED;
    hold = 1'b0;
    hold_ptr = '0;
    clear_now = 1'b0;
    cfg_set = 0;
    gate_on = 1'b1;
    check_seq = 0;
    open_event = 1'b0;
    stream_open = 1'b0;
    stream_hist = 0;
    stream_set = 0;
    backlog_check = 1'b0;
    strobes_seen = 0;
    strobes_expected = 0;
    follow_seen = 0;
    regions_out = 0;
    beats_out = 0;
    last_progress = 0;
    events_done = 0;
    max_stream_seen = 0;
    open_ccol_sent = 1'b0;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      visible[g]    = 0;
      write_seq[g]  = 0;
      write_pos[g]  = 0;
      wait_older[g] = 1'b0;
    end
    foreach (tag_table[i]) tag_table[i] = '0;
    foreach (ts_table[i]) ts_table[i] = '0;
    starts_ts_fmt = 0;
    open_row_cycles = 0;
    open_all_cycles = 0;
    open_wait_cycles = 0;
    hist_cycle.push_back(0);
    hist_set.push_back(0);

    // Stimulus seed. Every draw is made from this process. Verilator takes a
    // seed of 0 as a request for a time-based seed, so 0 is refused.
    if (!$value$plusargs("SEED=%d", seed)) seed = DEFAULT_SEED;
    if (seed == 0) fail("+SEED=0 is not a reproducible seed");
    $display("seed %0d", seed);
    void'($urandom(seed));

    // Reset with random register contents
    rst_n = 1'b0;
    drive();
    repeat (4) @(posedge clk);
    #1;
    rst_n = 1'b1;

    // Mixed traffic with random stalls
    traffic(300, 150);
    $display("phase mixed: %0d events, %0d regions", events_done, regions_out);

    // Hit limit
    write_cfg(1);
    traffic(300, 150);
    write_cfg(7);
    profile = PROFILE_DENSE;
    traffic(150, 100);
    profile = PROFILE_MIXED;
    $display("phase hit limit: %0d events, %0d strobes", events_done, strobes_seen);

    // One event per stream and configuration writes during traffic
    write_cfg(2);
    traffic(150, 200);
    trig_budget   = 400;
    trig_permille = 200;
    while (trig_budget > 0) begin
      run($urandom_range(300, 50));
      write_cfg($urandom_range(NUM_SETS - 1));
    end
    drain();
    $display("phase configuration: %0d events, %0d configuration writes", events_done,
             hist_set.size());

    // Backlogs of complete events
    backlog(47, 4);
    backlog(60, 3);
    backlog(33, 2);
    $display("phase backlog: %0d events, largest stream %0d", events_done, max_stream_seen);

    // Region rate with the downstream always ready
    write_cfg(6);
    rate_run(PROFILE_DENSE, EOC_VIEW, region_rate);
    $display("phase rate: dense segments, %.2f regions per cycle", region_rate);
    if (region_rate < MIN_REGION_RATE) fail($sformatf("dense region rate %.2f", region_rate));
    rate_run(PROFILE_MIXED, EOC_VIEW, region_rate);
    $display("phase rate: mixed segments, %.2f regions per cycle", region_rate);
    if (region_rate < MIN_REGION_RATE) fail($sformatf("mixed region rate %.2f", region_rate));
    // A buffer that refills one row of two entries per cycle, for information
    rate_run(PROFILE_MIXED, 2, region_rate);
    $display("phase rate: mixed segments, two entries per group per cycle, %.2f regions per cycle",
             region_rate);

    // Clear while a ccol is open at the output
    write_cfg(0);
    profile = PROFILE_COLUMNS;
    follow_before = follow_seen;
    clears_done = 0;
    trig_budget = 200;
    trig_permille = 60;
    while ((trig_budget > 0) || (clears_done < 8)) begin
      cycle();
      if (open_ccol_sent && (clears_done < 8)) begin
        clear_now = 1'b1;
        ready_force_low = (clears_done % 2) == 0;
        cycle();
        ready_force_low = 1'b0;
        clears_done++;
      end
      if (cycle_count > MAX_CYCLES - 1000) fail("no open ccol seen for the clear test");
    end
    drain();
    if (follow_seen == follow_before) fail("no ccol was closed by a clear");
    $display("phase clear in ccol: %0d clears, %0d ccols closed", clears_done,
             follow_seen - follow_before);

    // Clear with many events waiting behind a stalled output
    profile = PROFILE_MIXED;
    ready_force_low = 1'b1;
    trig_budget = 60;
    trig_permille = 500;
    while (trig_budget > 0) cycle();
    run(200);
    clear_now = 1'b1;
    cycle();
    ready_force_low = 1'b0;
    drain();
    $display("phase clear backlog: %0d events", events_done);

    // Random clears in traffic
    write_cfg(5);
    trig_budget   = 400;
    trig_permille = 150;
    while (trig_budget > 0) begin
      run($urandom_range(400, 100));
      clear_now = 1'b1;
      cycle();
    end
    drain();
    $display("phase random clears: %0d events", events_done);

    // Open rows held out of the view, with writers waiting on them. When
    // every writer waits, every group can hold just an open row, and the
    // builder's own progress check counts too.
    write_cfg(4);
    row_hold = 1'b1;
    open_wait_pct = 50;
    phase_start = cycle_count;
    traffic(300, 150);
    profile = PROFILE_DENSE;
    traffic(100, 100);
    profile = PROFILE_COLUMNS;
    open_wait_pct = 100;
    traffic(200, 100);
    profile = PROFILE_MIXED;
    row_hold = 1'b0;
    open_wait_pct = 0;
    $display("phase open rows: %0d events in %0d cycles, %0d writer cycles waiting on an open row",
             events_done, cycle_count - phase_start, open_wait_cycles);

    // Low occupancy: the clock request must fall between events
    write_cfg(0);
    profile = PROFILE_SPARSE;
    run(20);
    if (clk_req) fail("clock request high on an idle builder");
    req_cycles = 0;
    measured_cycles = 0;
    traffic(100, 12);
    req_duty = 100.0 * real'(req_cycles) / real'(measured_cycles);
    $display("phase low occupancy: clock requested in %.1f %% of %0d cycles", req_duty,
             measured_cycles);
    run(20);
    if (clk_req) fail("clock request high after the drain");

    // Final accounting
    if (check_seq != alloc_seq) fail("not every trigger produced an event");
    if (strobes_seen != strobes_expected) begin
      fail($sformatf("%0d hit-limit strobes, want %0d", strobes_seen, strobes_expected));
    end
    if (starts_ts_fmt == 0 || starts_ts_fmt == events_done)
      fail($sformatf("%0d of %0d events in streams with timestamps", starts_ts_fmt, events_done));
    if ((open_row_cycles < MIN_OPEN_ROW_CYCLES) || (open_all_cycles < MIN_OPEN_ALL_CYCLES)) begin
      fail($sformatf("%0d cycles with a flag high over an open row, %0d with every flag high",
                     open_row_cycles, open_all_cycles));
    end
    $display("open rows: %0d cycles with a flag high over a younger open row, %0d with every flag high",
             open_row_cycles, open_all_cycles);
    $display("summary: %0d events, %0d beats, %0d regions, %0d hit-limit truncations", events_done,
             beats_out, regions_out, strobes_seen);
    $display("timestamps: %0d event starts checked, %0d in streams with FORMAT.TIMESTAMP",
             events_done, starts_ts_fmt);
    $display("TEST event_builder PASS");
    $finish;
  end

endmodule
