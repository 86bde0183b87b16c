// Reference checker of the event builder's hit-limit stage, for proofs and simulation.
module fv_limit_check
  import sby_pkg::*;
  import fv_beat_rules_pkg::*;
(
    input logic                                   i_clk,
    input logic                                   i_rst_n,
    input logic                                   i_clear,
    input logic                                   i_valid,
    input sby_beat_t                              i_beat,
    input logic      [ BEAT_SLOTS-1:0]            i_seg_last,
    input logic      [      EPS_W-1:0]            i_eps,
    input logic      [HIT_LIMIT_W-1:0]            i_hit_limit,
    input logic                                   o_ready,
    input logic      [ BEAT_SLOTS-1:0][TAG_W-1:0] i_tag_rd_tag,
    input logic      [ BEAT_SLOTS-1:0][ TS_W-1:0] i_tag_rd_ts,
    input logic                                   o_valid,
    input sby_beat_t                              o_beat,
    input logic      [ BEAT_SLOTS-1:0]            o_seg_last,
    input logic      [ BEAT_SLOTS-1:0]            o_limit_trunc,
    input logic      [      EPS_W-1:0]            o_eps,
    input logic      [HIT_LIMIT_W-1:0]            o_hit_limit,
    input logic                                   i_ready
);

  `include "fv_check_macros.svh"

  localparam int unsigned COUNT_W = HIT_LIMIT_W + 1;
  localparam int unsigned FILL_W = $clog2(BEAT_SLOTS + 1);

  logic accept;
  logic fire;

  assign accept = i_valid && o_ready && !i_clear;
  assign fire   = o_valid && i_ready;

  // INPUT ORDER
  fv_order_t order;
  logic synced;
  logic order_ok;
  logic [BEAT_SLOTS-1:0] region_slots;

  fv_input_order #(
      .IDLE_ZERO(1'b0)
  ) u_input_order (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_clear   (i_clear),
      .i_accept  (accept),
      .i_beat    (i_beat),
      .i_seg_last(i_seg_last),
      .o_order   (order),
      .o_synced  (synced),
      .o_step_ok (order_ok)
  );

  always_comb begin
    for (int k = 0; k < BEAT_SLOTS; k++) begin
      region_slots[k] = i_beat.slot[k].valid && i_beat.slot[k].has_region;
    end
  end

  // REFERENCE
  logic [HIT_LIMIT_W-1:0] limit_r;  // limit of the open event
  logic [COUNT_W-1:0] used_r;  // hits the open event has kept
  logic dropping_r;  // the open event has dropped a region
  logic unlimited_r;  // event cut by a clear, nothing is dropped
  logic [HIT_LIMIT_W-1:0] limit;
  logic [COUNT_W-1:0] used;
  logic dropping;
  logic unlimited;

  sby_beat_t expect_beat;
  logic [BEAT_SLOTS-1:0] expect_seg_last;
  logic [BEAT_SLOTS-1:0] expect_limit_trunc;
  logic [FILL_W-1:0] filled;
  logic region_before_start;

  always_comb begin
    sby_slot_t slot;
    sby_slot_t item;
    logic kept;
    logic seen_start;

    slot = '0;
    item = '0;
    kept = 1'b0;
    limit = limit_r;
    used = used_r;
    dropping = dropping_r;
    unlimited = unlimited_r;
    expect_beat = '0;
    expect_beat.fmt = i_beat.fmt;
    expect_seg_last = '0;
    expect_limit_trunc = '0;
    filled = '0;
    seen_start = 1'b0;
    region_before_start = 1'b0;

    for (int k = 0; k < BEAT_SLOTS; k++) begin
      slot = i_beat.slot[k];
      if (slot.valid) begin
        if (slot.ev_start) begin
          limit = i_hit_limit;
          used = '0;
          dropping = 1'b0;
          unlimited = 1'b0;
          seen_start = 1'b1;
        end
        region_before_start = region_before_start || (slot.has_region && !seen_start);

        kept = slot.has_region && !dropping &&
            (unlimited || (limit == '0) ||
             ((used + COUNT_W'(hit_count(slot))) <= COUNT_W'(limit)));
        dropping = dropping || (slot.has_region && !kept);
        if (kept) begin
          used = used + COUNT_W'(hit_count(slot));
        end

        item = slot;
        if (slot.ev_start) begin
          item.tag = i_tag_rd_tag[k];
          item.ts  = i_tag_rd_ts[k];
        end
        if (!kept) begin
          item.has_region = 1'b0;
          item.ccol = '0;
          item.qrow = '0;
          item.hitmap = '0;
          item.tot = '0;
        end
        item.ev_trunc = slot.ev_trunc || (slot.ev_end && dropping);

        // An end left alone joins the slot before it
        if (slot.ev_start || kept || (slot.ev_end && (filled == '0))) begin
          for (int p = 0; p < BEAT_SLOTS; p++) begin
            if (filled == FILL_W'(p)) begin
              expect_beat.slot[p] = item;
              expect_seg_last[p] = i_seg_last[k];
              expect_limit_trunc[p] = slot.ev_end && dropping;
            end
          end
          filled = filled + FILL_W'(1);
        end else if (slot.ev_end) begin
          for (int p = 0; p < BEAT_SLOTS; p++) begin
            if (filled == FILL_W'(p + 1)) begin
              expect_beat.slot[p].ev_end = 1'b1;
              expect_beat.slot[p].ev_trunc = expect_beat.slot[p].ev_trunc || item.ev_trunc;
              expect_beat.slot[p].stream_end = expect_beat.slot[p].stream_end || slot.stream_end;
              expect_limit_trunc[p] = expect_limit_trunc[p] || dropping;
            end
          end
        end
      end
    end
  end

  // ONE-BEAT DELAY LINE
  logic exp_valid_r;
  sby_beat_t exp_beat_r;
  logic [BEAT_SLOTS-1:0] exp_seg_last_r;
  logic [BEAT_SLOTS-1:0] exp_limit_trunc_r;
  logic [EPS_W-1:0] exp_eps_r;
  logic [HIT_LIMIT_W-1:0] exp_limit_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      limit_r <= '0;
      used_r <= '0;
      dropping_r <= 1'b0;
      unlimited_r <= 1'b0;
      exp_valid_r <= 1'b0;
    end else if (i_clear) begin
      dropping_r  <= 1'b0;
      unlimited_r <= 1'b1;
      exp_valid_r <= 1'b0;
    end else if (accept) begin
      limit_r <= limit;
      used_r <= used;
      dropping_r <= dropping;
      unlimited_r <= unlimited;
      exp_valid_r <= filled != '0;
    end else if (fire) begin
      exp_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      exp_beat_r <= expect_beat;
      exp_seg_last_r <= expect_seg_last;
      exp_limit_trunc_r <= expect_limit_trunc;
      exp_eps_r <= i_eps;
      exp_limit_r <= i_hit_limit;
    end
  end

  // OUTPUT BEAT SHAPE
  logic out_shape_ok;

  always_comb begin
    out_shape_ok = o_beat.slot[0].valid;
    for (int k = 0; k < BEAT_SLOTS; k++) begin
      if (k > 0) begin
        out_shape_ok = out_shape_ok && !o_beat.slot[k].first_in_stream &&
            (!o_beat.slot[k].valid || o_beat.slot[k-1].valid) &&
            (!o_beat.slot[k].valid || !o_beat.slot[k-1].stream_end);
      end
      out_shape_ok = out_shape_ok && (!o_beat.slot[k].valid ||
          o_beat.slot[k].ev_start || o_beat.slot[k].has_region || o_beat.slot[k].ev_end);
      out_shape_ok = out_shape_ok &&
          (!o_limit_trunc[k] || (o_beat.slot[k].ev_end && o_beat.slot[k].ev_trunc));
    end
  end

  // INPUT RULES
  // Formal proofs assume these, simulation checks them on the select output.
  `FV_RULE(r_in_order, synced && i_valid && !i_clear, order_ok)
  `FV_RULE(r_in_seg_last, i_valid, (i_seg_last & ~region_slots) == '0)
  `FV_RULE(r_in_limit_held, synced && i_valid && order.in_event, i_hit_limit == limit_r)
  `FV_RULE(r_in_cleared_event, unlimited_r && i_valid && !i_clear, !region_before_start)

  // CHECKS
  `FV_ASSERT(a_valid, 1'b1, o_valid == exp_valid_r)
  `FV_ASSERT(a_no_overwrite, accept, !exp_valid_r || fire)
  `FV_ASSERT(a_ready_when_empty, !exp_valid_r, o_ready)
  `FV_ASSERT(a_beat, o_valid, (o_beat == exp_beat_r) && (o_seg_last == exp_seg_last_r))
  `FV_ASSERT(a_limit_trunc, o_valid, o_limit_trunc == exp_limit_trunc_r)
  `FV_ASSERT(a_snapshot, o_valid, (o_eps == exp_eps_r) && (o_hit_limit == exp_limit_r))
  `FV_ASSERT(a_shape, o_valid, out_shape_ok)

  // COVERS
  `FV_COVER(c_limit_trunc, fire && (o_limit_trunc != '0))
  `FV_COVER(c_limit_trunc_later_beat, fire && o_limit_trunc[0] && !o_beat.slot[0].ev_start)
  `FV_COVER(c_limit_two_events, fire && (o_limit_trunc != '0) && o_beat.slot[1].ev_start)
  `FV_COVER(c_held, o_valid && !i_ready && i_valid)

  `undef FV_ASSERT
  `undef FV_RULE
  `undef FV_COVER

endmodule
