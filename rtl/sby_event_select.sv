// Event admission and selection of up to four regions per cycle.
module sby_event_select
  import sby_pkg::*;
#(
    // The group count shadows the package value so that a reduced build
    // keeps the package names.
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned NUM_GROUPS = sby_pkg::NUM_GROUPS,
    localparam int unsigned GROUP_W = $clog2(NUM_GROUPS)
    /* verilator lint_on VARHIDDEN */
) (
    input  logic                                       i_clk,
    input  logic                                       i_rst_n,
    input  logic                                       i_clear,
    input  itagl_t                                     i_alloc_ptr,
    // Only the stream fields of the configuration are read here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  sby_cfg_t                                   i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    // END-OF-COLUMN VIEW
    input  logic       [ NUM_GROUPS-1:0][EOC_VIEW-1:0] i_ent_valid,
    input  sby_entry_t [ NUM_GROUPS-1:0][EOC_VIEW-1:0] i_ent,
    output logic       [ NUM_GROUPS-1:0][EOC_VIEW-1:0] o_pop,
    input  itagl_t     [ NUM_GROUPS-1:0]               i_commit_ptr,
    input  logic       [ NUM_GROUPS-1:0]               i_eoc_empty,
    // REWIND POINT AFTER A CLEAR
    input  itagl_t                                     i_rw_head,
    input  logic                                       i_rw_started,
    input  logic                                       i_rw_stream_open,
    input  logic       [      EPS_W-1:0]               i_rw_count,
    input  sby_fmt_t                                   i_rw_fmt,
    input  logic       [      EPS_W-1:0]               i_rw_eps,
    input  logic       [HIT_LIMIT_W-1:0]               i_rw_hit_limit,
    // SELECTED BEAT
    output logic                                       o_valid,
    output sby_beat_t                                  o_beat,
    output itagl_t     [ BEAT_SLOTS-1:0]               o_itag,
    output logic       [ BEAT_SLOTS-1:0]               o_seg_last,
    output logic       [      EPS_W-1:0]               o_eps,
    output logic       [HIT_LIMIT_W-1:0]               o_hit_limit,
    input  logic                                       i_ready,
    output logic                                       o_clk_req
);

  localparam int unsigned WAYS = 2;  // head event and the event after it
  localparam int unsigned SLOT_CNT_W = 3;
  localparam int unsigned FILL_W = BEAT_SLOTS + 1;  // unary slot count
  localparam int unsigned COUNT_W = EPS_W + 1;

  // ADMISSION STATE
  itagl_t head_r;
  itagl_t head_nxt;
  logic [GROUP_W-1:0] group_r;
  logic [GROUP_W-1:0] group_nxt;
  logic started_r;  // head event has sent its start
  logic started_nxt;
  logic last_r;  // head event closes its stream
  logic last_nxt;
  logic trunc_r;
  logic trunc_nxt;
  logic stream_open_r;
  logic stream_open_nxt;
  logic [EPS_W-1:0] count_r;  // events admitted into the open stream
  logic [EPS_W-1:0] count_nxt;
  sby_fmt_t snap_fmt_r;
  sby_fmt_t snap_fmt_nxt;
  logic [EPS_W-1:0] snap_eps_r;
  logic [EPS_W-1:0] snap_eps_nxt;
  logic [HIT_LIMIT_W-1:0] snap_limit_r;
  logic [HIT_LIMIT_W-1:0] snap_limit_nxt;
  logic clear_pending_r;  // events older than the boundary leave empty
  logic clear_pending_nxt;
  itagl_t boundary_r;
  itagl_t boundary_nxt;
  // The allocation pointer is registered before any use on the path to the
  // pop, so the pop depends only on the view and the builder's own flops.
  itagl_t alloc_r;

  // OUTPUT REGISTER
  logic valid_r;
  logic valid_nxt;
  sby_beat_t beat_r;
  sby_beat_t beat_nxt;
  itagl_t [BEAT_SLOTS-1:0] itag_r;
  itagl_t [BEAT_SLOTS-1:0] itag_nxt;
  logic [BEAT_SLOTS-1:0] seg_last_r;
  logic [BEAT_SLOTS-1:0] seg_last_nxt;
  logic [EPS_W-1:0] eps_r;
  logic [EPS_W-1:0] eps_nxt;
  logic [HIT_LIMIT_W-1:0] limit_r;
  logic [HIT_LIMIT_W-1:0] limit_nxt;

  // EVENT POINTERS
  itagl_t [WAYS-1:0] way_itag;
  itagl_t third_itag;
  logic [WAYS-1:0] in_flight;
  logic third_in_flight;
  logic [WAYS-1:0] cleared;
  logic third_cleared;

  assign way_itag[0] = head_r;
  assign way_itag[1] = head_r + itagl_t'(1);
  assign third_itag = head_r + itagl_t'(2);

  // The allocation and committed pointers never trail the head and lead it
  // by at most 64, so "head + w is older" reduces to equality tests.
  assign in_flight[0] = alloc_r != way_itag[0];
  assign in_flight[1] = in_flight[0] && (alloc_r != way_itag[1]);
  assign third_in_flight = in_flight[1] && (alloc_r != third_itag);

  assign cleared[0] = clear_pending_r && (head_r != boundary_r);
  assign cleared[1] = cleared[0] && (way_itag[1] != boundary_r);
  assign third_cleared = cleared[1] && (third_itag != boundary_r);

  // VIEW DECODE
  // Only the first entry of each view is compared with the head, and the
  // compare sits on the path from the view to the pop. The entries before a
  // view's first segment end share that entry's ITAGL, and a walk takes no
  // entry past the end, so they all get the first entry's flags.
  logic [NUM_GROUPS-1:0] front_head;
  logic [NUM_GROUPS-1:0] front_next;
  logic [NUM_GROUPS-1:0][EOC_VIEW-1:0] at_head;
  logic [NUM_GROUPS-1:0][EOC_VIEW-1:0] at_next;
  logic [NUM_GROUPS-1:0][EOC_VIEW-1:0] ended_before;
  logic [NUM_GROUPS-1:0][EOC_VIEW-1:0] entry_seg_last;
  logic [NUM_GROUPS-1:0][CCOL_W-1:0] group_ccol;

  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      group_ccol[g] = CCOL_W'(g * CCOL_PER_GROUP + 1);
      front_head[g] = i_ent[g][0].itag == way_itag[0];
      front_next[g] = i_ent[g][0].itag == way_itag[1];
      for (int j = 0; j < EOC_VIEW; j++) begin
        at_head[g][j] = front_head[g];
        at_next[g][j] = front_next[g];
        ended_before[g][j] = 1'b0;
        for (int i = 0; i < j; i++) begin
          ended_before[g][j] = ended_before[g][j] | (i_ent_valid[g][i] && i_ent[g][i].seg_end);
        end
        entry_seg_last[g][j] = i_ent[g][j].seg_end;
        if (j + 1 < EOC_VIEW) begin
          // A region followed by the flag-only end of a segment is the last
          // region of that segment, because a segment that ended earlier
          // would have set seg_end on the region itself.
          entry_seg_last[g][j] = entry_seg_last[g][j] |
              (i_ent_valid[g][j+1] && i_ent[g][j+1].flag_only && i_ent[g][j+1].seg_end);
        end
      end
    end
  end

  // HEAD EVENT WALK
  logic [WAYS-1:0][NUM_GROUPS-1:0][EOC_VIEW-1:0] take;
  logic [NUM_GROUPS-1:0][EOC_VIEW-1:0] take_region;  // head walk
  logic [NUM_GROUPS-1:0][EOC_VIEW-1:0][1:0] position;  // head walk
  logic [WAYS-1:0][SLOT_CNT_W-1:0] regions;
  logic [FILL_W-1:0] head_total;
  logic [FILL_W-1:0] next_total;
  logic [WAYS-1:0] flags;
  logic [WAYS-1:0][GROUP_W-1:0] stop;
  logic [WAYS-1:0] complete;
  logic [WAYS-1:0] walk_en;
  logic [WAYS-1:0] done;
  logic [WAYS-1:0][SLOT_CNT_W-1:0] slots;
  logic [WAYS-1:0][NUM_GROUPS-1:0] passed;
  logic [NUM_GROUPS-1:0] head_front;

  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      passed[0][g] = i_commit_ptr[g] != way_itag[0];
      passed[1][g] = passed[0][g] && (i_commit_ptr[g] != way_itag[1]);
    end
  end

  assign walk_en[0] = in_flight[0] && !cleared[0];

  sby_event_walk #(
      .NUM_GROUPS(NUM_GROUPS),
      .FIRST_BASE(0),
      .BASES     (1)
  ) u_walk_head (
      .i_enable      (walk_en[0]),
      .i_first_group (group_r),
      .i_usable      ({NUM_GROUPS{1'b1}}),
      .i_ent_valid   (i_ent_valid),
      .i_owned       (at_head),
      .i_ent         (i_ent),
      .i_ended_before(ended_before),
      .i_passed      (passed[0]),
      .i_eoc_empty   (i_eoc_empty),
      .o_take        (take[0]),
      .o_position    (position),
      .o_regions     (regions[0]),
      .o_total       (head_total),
      .o_flags       (flags[0]),
      .o_stop        (stop[0]),
      .o_complete    (complete[0])
  );

  assign done[0]  = in_flight[0] && (cleared[0] || complete[0]);
  assign slots[0] = (done[0] && (regions[0] == '0)) ? SLOT_CNT_W'(1) : regions[0];

  // A group whose view starts with the head event gives all of it to the
  // head walk whenever that walk completes, so the next walk can mask it
  // without waiting for the head walk's picks.
  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      head_front[g] = i_ent_valid[g][0] && at_head[g][0] && (GROUP_W'(g) >= group_r);
    end
  end

  // STREAM RULE
  // Whether the head event closes its stream is fixed when it is admitted.
  logic [NUM_GROUPS-1:0] third_passed;
  logic first_e;
  logic [EPS_W-1:0] eps_e;
  logic [COUNT_W-1:0] count_e;
  logic [COUNT_W-1:0] count_f;
  logic complete_f;
  logic complete_third;
  logic last_e;
  logic last_f;
  logic walk_f;

  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      third_passed[g] = passed[1][g] && (i_commit_ptr[g] != third_itag);
    end
  end

  always_comb begin
    first_e = !stream_open_r;
    eps_e   = first_e ? i_cfg.events_per_stream : snap_eps_r;
    if (started_r) begin
      count_e = COUNT_W'(count_r);
    end else if (first_e) begin
      count_e = COUNT_W'(1);
    end else begin
      count_e = COUNT_W'(count_r) + COUNT_W'(1);
    end
    count_f = count_e + COUNT_W'(1);
    complete_f = in_flight[1] && (cleared[1] || (&passed[1]));
    complete_third = third_in_flight && (third_cleared || (&third_passed));
    last_e = started_r ? last_r : ((count_e >= COUNT_W'(eps_e)) || !complete_f);
    last_f = (count_f >= COUNT_W'(eps_e)) || !complete_third;
  end

  // NEXT EVENT WALK
  // The next walk only runs when the head walk is done, so its base is
  // taken from the head walk's total rather than from its picks. It picks
  // for every base that leaves room in the beat, and the head walk's total
  // chooses one of the finished picks, so the two walks run side by side.
  localparam int unsigned NEXT_BASES = BEAT_SLOTS - 1;

  logic [FILL_W-1:0] next_base;
  logic [NEXT_BASES-1:0] base_sel;
  logic [NEXT_BASES-1:0][NUM_GROUPS-1:0][EOC_VIEW-1:0] next_take;
  logic [NUM_GROUPS-1:0][EOC_VIEW-1:0][1:0] next_position;
  logic [NEXT_BASES-1:0][SLOT_CNT_W-1:0] next_regions;
  logic [NEXT_BASES-1:0] next_flags;
  logic [NEXT_BASES-1:0][GROUP_W-1:0] next_stop;
  logic [NEXT_BASES-1:0] next_complete;

  assign next_base = (cleared[0] || !head_total[0]) ? FILL_W'(1) : head_total;
  assign walk_f = done[0] && !last_e && in_flight[1] && !next_base[BEAT_SLOTS-1] &&
      (!cleared[0] || cleared[1]);
  assign walk_en[1] = walk_f && !cleared[1];

  // The base choice is written from the head walk's outputs directly, so
  // that no other term of walk_f sits between the head total and the pops.
  // A cleared head event never runs the next walk.
  logic next_early;

  assign next_early = in_flight[1] && !cleared[0] && !last_e;

  always_comb begin
    for (int b = 0; b < NEXT_BASES; b++) begin
      base_sel[b] = next_early && complete[0] && ((b == 0) || head_total[b]) && !head_total[b+1];
    end
  end

  sby_event_walk #(
      .NUM_GROUPS(NUM_GROUPS),
      .FIRST_BASE(1),
      .BASES     (NEXT_BASES)
  ) u_walk_next (
      .i_enable      (1'b1),
      .i_first_group ('0),
      .i_usable      (~head_front),
      .i_ent_valid   (i_ent_valid),
      .i_owned       (at_next),
      .i_ent         (i_ent),
      .i_ended_before(ended_before),
      .i_passed      (passed[1]),
      .i_eoc_empty   (i_eoc_empty),
      .o_take        (next_take),
      .o_position    (next_position),
      .o_regions     (next_regions),
      .o_total       (next_total),
      .o_flags       (next_flags),
      .o_stop        (next_stop),
      .o_complete    (next_complete)
  );

  // Late choice of the next walk's base
  always_comb begin
    take[1] = '0;
    regions[1] = '0;
    flags[1] = 1'b0;
    stop[1] = '0;
    complete[1] = 1'b0;
    for (int b = 0; b < NEXT_BASES; b++) begin
      take[1] = take[1] | ({NUM_GROUPS * EOC_VIEW{base_sel[b]}} & next_take[b]);
      regions[1] = regions[1] | ({SLOT_CNT_W{base_sel[b]}} & next_regions[b]);
      flags[1] = flags[1] | (base_sel[b] && next_flags[b]);
      stop[1] = stop[1] | ({GROUP_W{base_sel[b]}} & next_stop[b]);
      complete[1] = complete[1] | (base_sel[b] && next_complete[b]);
    end
  end

  assign done[1]  = walk_f && (cleared[1] || complete[1]);
  assign slots[1] = (done[1] && (regions[1] == '0)) ? SLOT_CNT_W'(1) : regions[1];

  // A taken entry is a region unless it is the flag-only end of a segment
  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      for (int j = 0; j < EOC_VIEW; j++) begin
        take_region[g][j] = take[0][g][j] && !i_ent[g][j].flag_only;
      end
    end
  end

  // BEAT ASSEMBLY
  logic fire;
  logic emit;
  sby_fmt_t beat_fmt;
  logic [EPS_W-1:0] beat_eps;
  logic [HIT_LIMIT_W-1:0] beat_limit;
  logic [SLOT_CNT_W-1:0] slots_total;

  assign fire = (!valid_r || i_ready) && !i_clear;
  assign slots_total = slots[0] + slots[1];
  assign emit = slots_total != '0;
  assign beat_fmt = first_e ? i_cfg.fmt : snap_fmt_r;
  assign beat_eps = first_e ? i_cfg.events_per_stream : snap_eps_r;
  assign beat_limit = first_e ? i_cfg.hit_limit : snap_limit_r;

  logic [NUM_GROUPS-1:0][EOC_VIEW-1:0][BEAT_SLOTS-1:0] next_slot_select;
  logic [NUM_GROUPS-1:0][EOC_VIEW-1:0][BEAT_SLOTS-1:0] slot_select;

  // The next event's slots are decoded for every base before the late base
  // choice, so that the choice drives the AND-OR directly. An add of the
  // chosen base after the choice missed setup in layout.
  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      for (int j = 0; j < EOC_VIEW; j++) begin
        for (int k = 0; k < BEAT_SLOTS; k++) begin
          next_slot_select[g][j][k] = 1'b0;
          for (int b = 0; b < NEXT_BASES; b++) begin
            next_slot_select[g][j][k] = next_slot_select[g][j][k] | (base_sel[b] &&
                next_take[b][g][j] && (next_position[g][j] == 2'(k - b - 1)));
          end
        end
      end
    end
  end

  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      for (int j = 0; j < EOC_VIEW; j++) begin
        for (int k = 0; k < BEAT_SLOTS; k++) begin
          slot_select[g][j][k] = (take_region[g][j] && (position[g][j] == 2'(k))) ||
              (next_slot_select[g][j][k] && !i_ent[g][j].flag_only);
        end
      end
    end
  end

  always_comb begin
    beat_nxt = '0;
    beat_nxt.fmt = beat_fmt;
    seg_last_nxt = '0;
    for (int k = 0; k < BEAT_SLOTS; k++) begin
      if (SLOT_CNT_W'(k) < slots[0]) begin
        itag_nxt[k] = way_itag[0];
        beat_nxt.slot[k].valid = 1'b1;
        beat_nxt.slot[k].ev_start = (k == 0) && !started_r;
        beat_nxt.slot[k].first_in_stream = (k == 0) && !started_r && first_e;
        beat_nxt.slot[k].ev_end = done[0] && (SLOT_CNT_W'(k + 1) == slots[0]);
        beat_nxt.slot[k].ev_trunc = beat_nxt.slot[k].ev_end && (trunc_r || flags[0] || cleared[0]);
        beat_nxt.slot[k].stream_end = beat_nxt.slot[k].ev_end && last_e;
      end else begin
        itag_nxt[k] = way_itag[1];
        beat_nxt.slot[k].valid = SLOT_CNT_W'(k) < slots_total;
        beat_nxt.slot[k].ev_start = SLOT_CNT_W'(k) == slots[0];
        beat_nxt.slot[k].ev_end = done[1] && (SLOT_CNT_W'(k + 1) == slots_total);
        beat_nxt.slot[k].ev_trunc = beat_nxt.slot[k].ev_end && (flags[1] || cleared[1]);
        beat_nxt.slot[k].stream_end = beat_nxt.slot[k].ev_end && last_f;
      end
    end

    // Region mux, an AND-OR over every view entry
    // Entry j of a view never lands below slot j, because only the flag-only
    // entry that ends a segment is skipped, so those routes are left out.
    for (int g = 0; g < NUM_GROUPS; g++) begin
      for (int j = 0; j < EOC_VIEW; j++) begin
        for (int k = j; k < BEAT_SLOTS; k++) begin
          if (slot_select[g][j][k]) begin
            beat_nxt.slot[k].has_region = 1'b1;
            beat_nxt.slot[k].ccol = beat_nxt.slot[k].ccol |
                (group_ccol[g] + CCOL_W'(i_ent[g][j].gcol));
            beat_nxt.slot[k].qrow = beat_nxt.slot[k].qrow | i_ent[g][j].qrow;
            beat_nxt.slot[k].hitmap = beat_nxt.slot[k].hitmap | i_ent[g][j].hitmap;
            beat_nxt.slot[k].tot = beat_nxt.slot[k].tot | i_ent[g][j].tot;
            seg_last_nxt[k] = seg_last_nxt[k] | entry_seg_last[g][j];
          end
        end
      end
    end
  end

  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      for (int j = 0; j < EOC_VIEW; j++) begin
        o_pop[g][j] = fire && (take[0][g][j] || take[1][g][j]);
      end
    end
  end

  assign eps_nxt   = beat_eps;
  assign limit_nxt = beat_limit;

  // NEXT STATE
  always_comb begin
    head_nxt = head_r;
    group_nxt = group_r;
    started_nxt = started_r;
    last_nxt = last_r;
    trunc_nxt = trunc_r;
    stream_open_nxt = stream_open_r;
    count_nxt = count_r;
    snap_fmt_nxt = snap_fmt_r;
    snap_eps_nxt = snap_eps_r;
    snap_limit_nxt = snap_limit_r;
    clear_pending_nxt = clear_pending_r;
    boundary_nxt = boundary_r;
    valid_nxt = valid_r;

    if (i_clear) begin
      // Restart from what has left the builder, the rest is dropped
      head_nxt = i_rw_head;
      group_nxt = '0;
      started_nxt = i_rw_started;
      last_nxt = i_rw_started &&
          ((i_rw_count >= i_rw_eps) || ((i_rw_head + itagl_t'(1)) == i_alloc_ptr));
      trunc_nxt = 1'b0;
      stream_open_nxt = i_rw_stream_open;
      count_nxt = i_rw_count;
      snap_fmt_nxt = i_rw_fmt;
      snap_eps_nxt = i_rw_eps;
      snap_limit_nxt = i_rw_hit_limit;
      clear_pending_nxt = i_rw_head != i_alloc_ptr;
      boundary_nxt = i_alloc_ptr;
      valid_nxt = 1'b0;
    end else if (fire) begin
      valid_nxt = emit;
      if (!started_r && emit && first_e) begin
        snap_fmt_nxt   = i_cfg.fmt;
        snap_eps_nxt   = i_cfg.events_per_stream;
        snap_limit_nxt = i_cfg.hit_limit;
      end

      if (!done[0]) begin
        if (walk_en[0]) begin
          group_nxt = stop[0];
        end
        trunc_nxt = trunc_r || flags[0];
        if (!started_r && emit) begin
          started_nxt = 1'b1;
          last_nxt = last_e;
          stream_open_nxt = 1'b1;
          count_nxt = EPS_W'(count_e);
        end
      end else if (walk_f && done[1]) begin
        head_nxt = third_itag;
        group_nxt = '0;
        started_nxt = 1'b0;
        last_nxt = 1'b0;
        trunc_nxt = 1'b0;
        stream_open_nxt = !last_f;
        count_nxt = EPS_W'(count_f);
      end else if (walk_f) begin
        head_nxt = way_itag[1];
        group_nxt = stop[1];
        started_nxt = slots[1] != '0;
        last_nxt = (slots[1] != '0) && last_f;
        trunc_nxt = flags[1];
        stream_open_nxt = 1'b1;
        count_nxt = (slots[1] != '0) ? EPS_W'(count_f) : EPS_W'(count_e);
      end else begin
        head_nxt = way_itag[1];
        group_nxt = '0;
        started_nxt = 1'b0;
        last_nxt = 1'b0;
        trunc_nxt = 1'b0;
        stream_open_nxt = !last_e;
        count_nxt = EPS_W'(count_e);
      end

      clear_pending_nxt = clear_pending_r && (head_nxt != boundary_r);
    end
  end

  // REGISTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r <= '0;
      group_r <= '0;
      started_r <= 1'b0;
      last_r <= 1'b0;
      trunc_r <= 1'b0;
      stream_open_r <= 1'b0;
      count_r <= '0;
      snap_fmt_r <= '0;
      snap_eps_r <= '0;
      snap_limit_r <= '0;
      clear_pending_r <= 1'b0;
      boundary_r <= '0;
      alloc_r <= '0;
      valid_r <= 1'b0;
    end else begin
      head_r <= head_nxt;
      group_r <= group_nxt;
      started_r <= started_nxt;
      last_r <= last_nxt;
      trunc_r <= trunc_nxt;
      stream_open_r <= stream_open_nxt;
      count_r <= count_nxt;
      snap_fmt_r <= snap_fmt_nxt;
      snap_eps_r <= snap_eps_nxt;
      snap_limit_r <= snap_limit_nxt;
      clear_pending_r <= clear_pending_nxt;
      boundary_r <= boundary_nxt;
      alloc_r <= i_alloc_ptr;
      valid_r <= valid_nxt;
    end
  end

  // Beat contents are loaded only with a valid beat, so they need no reset
  always_ff @(posedge i_clk) begin
    if (fire && emit) begin
      beat_r <= beat_nxt;
      itag_r <= itag_nxt;
      seg_last_r <= seg_last_nxt;
      eps_r <= eps_nxt;
      limit_r <= limit_nxt;
    end
  end

  assign o_valid = valid_r;
  assign o_beat = beat_r;
  assign o_itag = itag_r;
  assign o_seg_last = seg_last_r;
  assign o_eps = eps_r;
  assign o_hit_limit = limit_r;

  // CLOCK REQUEST
  // The walk can only move when the group it waits on shows an entry or
  // its committed pointer has passed the head event. A new allocation wakes
  // the branch for one cycle to load the pointer register.
  assign o_clk_req = i_clear || valid_r || (i_alloc_ptr != alloc_r) ||
      (in_flight[0] && (cleared[0] || i_ent_valid[group_r][0] || passed[0][group_r]));

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [SLOT_CNT_W-1:0] next_total_count;
  logic [SLOT_CNT_W-1:0] next_base_count;

  assign next_total_count = SLOT_CNT_W'($countones(next_total));
  assign next_base_count  = SLOT_CNT_W'($countones(next_base));

  // Flags of every entry from its own compare
  logic [NUM_GROUPS-1:0][EOC_VIEW-1:0] entry_head;
  logic [NUM_GROUPS-1:0][EOC_VIEW-1:0] entry_next;

  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      for (int j = 0; j < EOC_VIEW; j++) begin
        entry_head[g][j] = i_ent[g][j].itag == way_itag[0];
        entry_next[g][j] = i_ent[g][j].itag == way_itag[1];
      end
    end
  end

  // Events the head passes, one per event that ends in the beat
  logic [1:0] head_step;

  always_comb begin
    head_step = 2'd0;
    if (fire && done[0]) begin
      head_step = (walk_f && done[1]) ? 2'd2 : 2'd1;
    end
  end

  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_check
    for (genvar j = 1; j < EOC_VIEW; j++) begin : g_entry
      a_view_prefix :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          i_ent_valid[g][j] |-> i_ent_valid[g][j-1]);
      a_head_prefix :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          (i_ent_valid[g][j] && entry_head[g][j]) |-> entry_head[g][j-1]);
      a_next_prefix :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          (i_ent_valid[g][j] && entry_next[g][j] && !head_front[g]) |-> entry_next[g][j-1]);
      a_segment_itag :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          (i_ent_valid[g][j] && !ended_before[g][j]) |-> (i_ent[g][j].itag == i_ent[g][0].itag));
      a_pop_prefix :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pop[g][j] |-> o_pop[g][j-1]);
    end

    a_pop_valid :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_pop[g] & ~i_ent_valid[g]) == '0);

    a_head_not_stale :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (i_ent_valid[g][0] && in_flight[0]) |-> !itag_older(
        i_ent[g][0].itag, head_r
    ));

    for (genvar j = 0; j < EOC_VIEW; j++) begin : g_admitted
      a_region_admitted :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          (o_pop[g][j] && !i_ent[g][j].flag_only) |->
          ((i_ent[g][j].itag == head_r) && (started_r || emit)) ||
          ((i_ent[g][j].itag == way_itag[1]) && walk_f && (slots[1] != '0)));
    end
  end

  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_route
    for (genvar j = 0; j < EOC_VIEW; j++) begin : g_entry
      a_flag_ends_segment :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          (i_ent_valid[g][j] && i_ent[g][j].flag_only) |-> i_ent[g][j].seg_end);
      if (j > 0) begin : g_later
        a_route_kept :
        assert property (@(posedge i_clk) disable iff (!i_rst_n)
            slot_select[g][j][j-1:0] == '0);
      end
    end
  end

  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_mask
    a_next_mask :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        walk_en[1] |-> (head_front[g] == (|take[0][g])));
  end

  a_next_total :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      complete[1] |-> (next_total_count == regions[1]));

  a_next_base :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) walk_f |-> (next_base_count == slots[0]));

  a_unary_totals :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((head_total & (head_total + FILL_W'(1))) == '0) &&
      ((next_total & (next_total + FILL_W'(1))) == '0));

  a_head_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_clear |-> (head_nxt == (head_r + itagl_t'(head_step))));

  a_alloc_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_alloc_ptr - head_r) <= itagl_t'(MAX_IN_FLIGHT));

  a_alloc_reg_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (alloc_r - head_r) <= (i_alloc_ptr - head_r));

  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_window
    a_commit_window :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (i_commit_ptr[g] - head_r) <= (i_alloc_ptr - head_r));
  end

  a_no_pop_on_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_clear |-> (o_pop == '0));

  a_beat_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_valid && !i_ready && !i_clear) |=> (o_valid && $stable(
      o_beat
  )));

  a_slots_fit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) slots_total <= SLOT_CNT_W'(BEAT_SLOTS));

  a_no_cleared_pop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cleared[0] |-> (o_pop == '0));

  a_clock_rule :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !o_clk_req |-> ({head_nxt, group_nxt, started_nxt, last_nxt, trunc_nxt, stream_open_nxt,
                       count_nxt, snap_fmt_nxt, snap_eps_nxt, snap_limit_nxt, clear_pending_nxt,
                       boundary_nxt, i_alloc_ptr, valid_nxt, emit} ==
                      {head_r, group_r, started_r, last_r, trunc_r, stream_open_r, count_r,
                       snap_fmt_r, snap_eps_r, snap_limit_r, clear_pending_r, boundary_r,
                       alloc_r, valid_r, 1'b0}));
`endif

endmodule
