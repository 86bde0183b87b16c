// Per-event hit limit, beat compaction and tag table lookup.
module sby_event_limit
  import sby_pkg::*;
(
    input  logic                                    i_clk,
    input  logic                                    i_rst_n,
    input  logic                                    i_clear,
    // SELECTED BEAT
    input  logic                                    i_valid,
    input  sby_beat_t                               i_beat,
    input  itagl_t    [ BEAT_SLOTS-1:0]             i_itag,
    input  logic      [ BEAT_SLOTS-1:0]             i_seg_last,
    input  logic      [      EPS_W-1:0]             i_eps,
    input  logic      [HIT_LIMIT_W-1:0]             i_hit_limit,
    output logic                                    o_ready,
    // TAG LOOKUP
    output logic      [ BEAT_SLOTS-1:0][ITAG_W-1:0] o_tag_rd_itag,
    input  logic      [ BEAT_SLOTS-1:0][ TAG_W-1:0] i_tag_rd_tag,
    input  logic      [ BEAT_SLOTS-1:0][  TS_W-1:0] i_tag_rd_ts,
    // LIMITED BEAT
    output logic                                    o_valid,
    output sby_beat_t                               o_beat,
    output logic      [ BEAT_SLOTS-1:0]             o_seg_last,
    output logic      [ BEAT_SLOTS-1:0]             o_limit_trunc,
    output logic      [      EPS_W-1:0]             o_eps,
    output logic      [HIT_LIMIT_W-1:0]             o_hit_limit,
    input  logic                                    i_ready,
    output logic                                    o_clk_req
);

  localparam int unsigned COUNT_W = HIT_LIMIT_W + 1;
  localparam int unsigned HITS_W = $clog2(HITMAP_W + 1);
  localparam int unsigned REL_W = $clog2(BEAT_SLOTS * HITMAP_W + 1);
  localparam int unsigned POS_W = $clog2(BEAT_SLOTS + 1);

  logic [HIT_LIMIT_W-1:0] headroom_r;  // hits the open event may still add
  logic [HIT_LIMIT_W-1:0] headroom_nxt;
  logic exceeded_r;  // the open event has passed its limit
  logic exceeded_nxt;
  logic valid_r;
  logic valid_nxt;
  sby_beat_t beat_r;
  sby_beat_t beat_nxt;
  logic [BEAT_SLOTS-1:0] seg_last_r;
  logic [BEAT_SLOTS-1:0] seg_last_nxt;
  logic [BEAT_SLOTS-1:0] limit_trunc_r;
  logic [BEAT_SLOTS-1:0] limit_trunc_nxt;
  logic [EPS_W-1:0] eps_r;
  logic [HIT_LIMIT_W-1:0] limit_r;

  logic accept;

  assign o_ready = !valid_r || i_ready;
  assign accept  = i_valid && o_ready;

  always_comb begin
    for (int k = 0; k < BEAT_SLOTS; k++) begin
      o_tag_rd_itag[k] = i_itag[k][ITAG_W-1:0];
    end
  end

  // HIT COUNT
  // The open event's headroom under the limit is kept instead of its count,
  // so each slot compares a short in-beat sum and no wide adder sits on the
  // path to the compaction.
  logic limit_on;
  logic [BEAT_SLOTS-1:0][HITS_W-1:0] hits;
  logic [BEAT_SLOTS-1:0][REL_W-1:0] rel;  // hits since the beat or event start
  logic [BEAT_SLOTS-1:0] started;  // an event starts in this beat at or before the slot
  logic [BEAT_SLOTS-1:0] over;

  assign limit_on = i_hit_limit != '0;

  always_comb begin
    for (int k = 0; k < BEAT_SLOTS; k++) begin
      hits[k] = i_beat.slot[k].has_region ? HITS_W'($countones(i_beat.slot[k].hitmap)) : '0;
    end
    for (int k = 0; k < BEAT_SLOTS; k++) begin
      logic open;
      rel[k] = '0;
      started[k] = 1'b0;
      open = 1'b1;
      for (int j = k; j >= 0; j--) begin
        if (open) begin
          rel[k] = rel[k] + REL_W'(hits[j]);
        end
        if (i_beat.slot[j].ev_start) begin
          started[k] = 1'b1;
          open = 1'b0;
        end
      end
      if (started[k]) begin
        over[k] = limit_on && (COUNT_W'(rel[k]) > COUNT_W'(i_hit_limit));
      end else begin
        over[k] = limit_on && (exceeded_r || (COUNT_W'(rel[k]) > COUNT_W'(headroom_r)));
      end
    end
  end

  // DROP AND COMPACT
  sby_slot_t [BEAT_SLOTS-1:0] limited;
  logic [BEAT_SLOTS-1:0] keep;
  logic [BEAT_SLOTS-1:0] anchor;
  logic [BEAT_SLOTS-1:0][POS_W-1:0] position;
  logic [POS_W-1:0] kept;

  always_comb begin
    for (int k = 0; k < BEAT_SLOTS; k++) begin
      limited[k] = i_beat.slot[k];
      if (i_beat.slot[k].ev_start) begin
        limited[k].tag = i_tag_rd_tag[k];
        limited[k].ts  = i_tag_rd_ts[k];
      end
      if (over[k] && i_beat.slot[k].has_region) begin
        limited[k].has_region = 1'b0;
        limited[k].ccol = '0;
        limited[k].qrow = '0;
        limited[k].hitmap = '0;
        limited[k].tot = '0;
      end
      limited[k].ev_trunc = i_beat.slot[k].ev_trunc || (i_beat.slot[k].ev_end && over[k]);
    end

    // A slot left with only the event end moves into the slot before it
    kept = '0;
    for (int k = 0; k < BEAT_SLOTS; k++) begin
      anchor[k] = kept != '0;
      position[k] = kept;
      keep[k] = limited[k].valid &&
          (limited[k].has_region || limited[k].ev_start || (limited[k].ev_end && !anchor[k]));
      kept = kept + POS_W'(keep[k]);
    end

    beat_nxt = '0;
    beat_nxt.fmt = i_beat.fmt;
    seg_last_nxt = '0;
    limit_trunc_nxt = '0;
    // A slot only moves down, so routes from below p are left out
    for (int p = 0; p < BEAT_SLOTS; p++) begin
      for (int k = p; k < BEAT_SLOTS; k++) begin
        if (keep[k] && (position[k] == POS_W'(p))) begin
          beat_nxt.slot[p] = limited[k];
          seg_last_nxt[p] = i_seg_last[k];
          limit_trunc_nxt[p] = limited[k].ev_end && over[k];
        end
      end
      for (int k = p + 1; k < BEAT_SLOTS; k++) begin
        if (!keep[k] && limited[k].valid && limited[k].ev_end && anchor[k] &&
            (position[k] == POS_W'(p + 1))) begin
          beat_nxt.slot[p].ev_end = 1'b1;
          beat_nxt.slot[p].ev_trunc = beat_nxt.slot[p].ev_trunc | limited[k].ev_trunc;
          beat_nxt.slot[p].stream_end = beat_nxt.slot[p].stream_end | limited[k].stream_end;
          limit_trunc_nxt[p] = limit_trunc_nxt[p] | over[k];
        end
      end
    end
  end

  // NEXT STATE
  logic [BEAT_SLOTS-1:0] tail;  // last valid slot of the beat
  logic [COUNT_W-1:0] rel_left;

  always_comb begin
    for (int k = 0; k < BEAT_SLOTS; k++) begin
      tail[k] = i_beat.slot[k].valid &&
          ((k + 1 == BEAT_SLOTS) || !i_beat.slot[(k+1)%BEAT_SLOTS].valid);
    end

    rel_left = '0;
    headroom_nxt = headroom_r;
    exceeded_nxt = exceeded_r;
    valid_nxt = valid_r;
    if (i_clear) begin
      headroom_nxt = '1;
      exceeded_nxt = 1'b0;
      valid_nxt = 1'b0;
    end else if (o_ready) begin
      valid_nxt = accept && (|keep);
      if (accept) begin
        for (int k = 0; k < BEAT_SLOTS; k++) begin
          if (tail[k]) begin
            if (i_beat.slot[k].ev_end) begin
              headroom_nxt = '1;
              exceeded_nxt = 1'b0;
            end else if (started[k]) begin
              rel_left = COUNT_W'(i_hit_limit) - COUNT_W'(rel[k]);
              headroom_nxt = rel_left[HIT_LIMIT_W-1:0];
              exceeded_nxt = rel_left[HIT_LIMIT_W];
            end else begin
              rel_left = COUNT_W'(headroom_r) - COUNT_W'(rel[k]);
              headroom_nxt = rel_left[HIT_LIMIT_W-1:0];
              exceeded_nxt = exceeded_r || rel_left[HIT_LIMIT_W];
            end
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      headroom_r <= '1;
      exceeded_r <= 1'b0;
      valid_r <= 1'b0;
    end else begin
      headroom_r <= headroom_nxt;
      exceeded_r <= exceeded_nxt;
      valid_r <= valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      beat_r <= beat_nxt;
      seg_last_r <= seg_last_nxt;
      limit_trunc_r <= limit_trunc_nxt;
      eps_r <= i_eps;
      limit_r <= i_hit_limit;
    end
  end

  assign o_valid = valid_r;
  assign o_beat = beat_r;
  assign o_seg_last = seg_last_r;
  assign o_limit_trunc = limit_trunc_r;
  assign o_eps = eps_r;
  assign o_hit_limit = limit_r;

  // CLOCK REQUEST
  assign o_clk_req = i_clear || valid_r || i_valid;

  // ASSERTIONS
`ifndef SYNTHESIS
  for (genvar k = 1; k < BEAT_SLOTS; k++) begin : g_check
    a_out_prefix :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_valid && o_beat.slot[k].valid |-> o_beat.slot[k-1].valid);
  end

  a_out_not_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> o_beat.slot[0].valid);

  a_beat_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_valid && !i_ready && !i_clear) |=> (o_valid && $stable(
      o_beat
  )));

  a_clock_rule :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !o_clk_req |->
      ({headroom_nxt, exceeded_nxt, valid_nxt, accept} == {headroom_r, exceeded_r, valid_r, 1'b0}));
`endif

endmodule
