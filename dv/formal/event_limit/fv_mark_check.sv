// Reference checker of the event builder's mark stage, for proofs and simulation.
module fv_mark_check
  import sby_pkg::*;
  import fv_beat_rules_pkg::*;
(
    input logic                       i_clk,
    input logic                       i_rst_n,
    input logic                       i_clear,
    input logic                       i_valid,
    input sby_beat_t                  i_beat,
    input logic      [BEAT_SLOTS-1:0] i_seg_last,
    input logic      [BEAT_SLOTS-1:0] i_limit_trunc,
    input logic                       o_ready,
    input logic                       o_valid,
    input sby_beat_t                  o_beat,
    input logic                       i_ready,
    input logic      [           2:0] o_retire_cnt,
    input logic                       o_hit_limit_trunc
);

  `include "fv_check_macros.svh"

  localparam int unsigned SLOT_CNT_W = $clog2(BEAT_SLOTS + 1);
  localparam int unsigned PENDING_W = 8;

  logic accept;
  logic fire;

  assign accept = i_valid && o_ready && !i_clear;
  assign fire   = o_valid && i_ready;

  // INPUT ORDER
  logic synced;
  logic order_ok;

  fv_input_order #(
      .IDLE_ZERO(1'b1)
  ) u_input_order (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_clear   (i_clear),
      .i_accept  (accept),
      .i_beat    (i_beat),
      .i_seg_last(i_seg_last),
      .o_order   (),
      .o_synced  (synced),
      .o_step_ok (order_ok)
  );

  // ONE-BEAT DELAY LINE
  // A clear may leave the stage holding a region of its own, so the held
  // beat is unknown until the stage is empty or loads again.
  logic exp_known_r;
  logic exp_valid_r;
  sby_beat_t exp_beat_r;
  logic [BEAT_SLOTS-1:0] exp_seg_last_r;
  logic [BEAT_SLOTS-1:0] exp_limit_trunc_r;

  // SENT ITEMS
  fv_order_t out_order_r;  // its last region is the previous region of the open event
  logic prev_islast_r;
  sby_beat_t out_plain;  // output beat without its marks
  fv_step_t out_step;

  always_comb begin
    out_plain = o_beat;
    for (int k = 0; k < BEAT_SLOTS; k++) begin
      out_plain.slot[k].islast = 1'b0;
      out_plain.slot[k].isneighbor = 1'b0;
      out_plain.slot[k].first_in_ccol = 1'b0;
    end
  end

  assign out_step = beat_step(
      out_order_r, out_plain, exp_known_r ? exp_seg_last_r : '0, 1'b0, 1'b1
  );

  // MARK REFERENCE
  logic islast_ok;
  logic neighbor_ok;
  logic first_ok;
  logic prev_islast;
  logic [SLOT_CNT_W-1:0] ends;
  logic [SLOT_CNT_W-1:0] limit_ends;

  always_comb begin
    sby_slot_t slot;
    logic prev_has;
    logic [CCOL_W-1:0] prev_ccol;
    logic [QROW_W-1:0] prev_qrow;

    islast_ok = 1'b1;
    neighbor_ok = 1'b1;
    first_ok = 1'b1;
    prev_has = out_order_r.have_region;
    prev_ccol = out_order_r.ccol;
    prev_qrow = out_order_r.qrow;
    prev_islast = prev_islast_r;
    ends = '0;
    limit_ends = '0;

    for (int k = 0; k < BEAT_SLOTS; k++) begin
      slot = o_beat.slot[k];
      if (slot.valid) begin
        if (slot.ev_start) begin
          prev_has = 1'b0;
        end
        if (slot.has_region) begin
          // The region before it closes its ccol exactly when this one opens another
          if (prev_has) begin
            islast_ok = islast_ok && (prev_islast == (slot.ccol != prev_ccol));
          end
          first_ok = first_ok && (slot.first_in_ccol == (!prev_has || (slot.ccol != prev_ccol)));
          neighbor_ok = neighbor_ok && (slot.isneighbor ==
              (prev_has && (slot.ccol == prev_ccol) && (slot.qrow == prev_qrow + QROW_W'(1))));
          prev_has = 1'b1;
          prev_ccol = slot.ccol;
          prev_qrow = slot.qrow;
          prev_islast = slot.islast;
        end else begin
          islast_ok = islast_ok && !slot.islast;
          neighbor_ok = neighbor_ok && !slot.isneighbor;
          first_ok = first_ok && !slot.first_in_ccol;
        end
        if (slot.ev_end) begin
          if (prev_has) begin
            islast_ok = islast_ok && prev_islast;
          end
          prev_has = 1'b0;
          ends = ends + SLOT_CNT_W'(1);
        end
      end
      limit_ends = limit_ends + SLOT_CNT_W'(exp_limit_trunc_r[k]);
    end
  end

  // LOOK-AHEAD WAIT
  // The stage may hold a beat back only while its last region can still
  // continue its ccol in a beat that has not arrived.
  logic exp_tail_open;

  always_comb begin
    exp_tail_open = 1'b0;
    for (int k = 0; k < BEAT_SLOTS; k++) begin
      if (exp_beat_r.slot[k].valid) begin
        exp_tail_open = exp_beat_r.slot[k].has_region && !exp_beat_r.slot[k].ev_end &&
            !exp_seg_last_r[k];
      end
    end
  end

  // ISLAST AS IT LEAVES
  // The same rule seen from the items that follow the region: the next slot,
  // or the first slot of the input beat that the stage looked ahead to.
  logic islast_ahead_ok;

  always_comb begin
    sby_slot_t slot;
    sby_slot_t next;
    logic known;

    islast_ahead_ok = 1'b1;
    for (int k = 0; k < BEAT_SLOTS; k++) begin
      slot  = o_beat.slot[k];
      next  = '0;
      known = 1'b1;
      if ((k + 1 < BEAT_SLOTS) && o_beat.slot[(k+1)%BEAT_SLOTS].valid) begin
        next = o_beat.slot[(k+1)%BEAT_SLOTS];
      end else if (exp_known_r && !exp_seg_last_r[k] && i_valid) begin
        next = i_beat.slot[0];
      end else begin
        known = exp_known_r && exp_seg_last_r[k];
      end
      if (slot.valid && slot.has_region && known) begin
        islast_ahead_ok = islast_ahead_ok && (slot.islast == (slot.ev_end ||
            !(next.has_region && !next.ev_start && (next.ccol == slot.ccol))));
      end
    end
  end

  // HIT-LIMIT STROBES
  logic [PENDING_W-1:0] pending_r;  // truncations sent but not yet counted
  logic [PENDING_W-1:0] pending_nxt;

  always_comb begin
    pending_nxt = pending_r - PENDING_W'(o_hit_limit_trunc);
    if (fire && exp_known_r) begin
      pending_nxt = pending_nxt + PENDING_W'(limit_ends);
    end
  end

  // STATE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      exp_known_r <= 1'b1;
      exp_valid_r <= 1'b0;
      out_order_r <= '0;
      prev_islast_r <= 1'b0;
      pending_r <= '0;
    end else begin
      pending_r <= pending_nxt;
      if (fire) begin
        out_order_r   <= out_step.next;
        prev_islast_r <= prev_islast;
      end

      if (i_clear) begin
        exp_known_r <= 1'b0;
      end else if (accept) begin
        exp_known_r <= 1'b1;
        exp_valid_r <= 1'b1;
      end else if (fire) begin
        exp_known_r <= 1'b1;
        exp_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      exp_beat_r <= i_beat;
      exp_seg_last_r <= i_seg_last;
      exp_limit_trunc_r <= i_limit_trunc;
    end
  end

  // INPUT RULES
  // Formal proofs assume these, simulation checks them on the limit stage output.
  `FV_RULE(r_in_order, synced && i_valid && !i_clear, order_ok)
  `FV_RULE(r_in_limit_trunc, i_valid, (i_limit_trunc & ~end_slots(i_beat)) == '0)

  // CHECKS
  `FV_ASSERT(a_valid_held, exp_known_r && o_valid, exp_valid_r)
  `FV_ASSERT(a_no_overwrite, exp_known_r && accept, !exp_valid_r || fire)
  `FV_ASSERT(a_ready_when_empty, exp_known_r && !exp_valid_r, o_ready)
  `FV_ASSERT(a_wait_ahead, exp_known_r && exp_valid_r && !o_valid, !i_valid && exp_tail_open)
  `FV_ASSERT(a_beat, exp_known_r && o_valid, out_plain == exp_beat_r)
  `FV_ASSERT(a_out_order, fire, out_step.ok)
  `FV_ASSERT(a_islast, fire, islast_ok)
  `FV_ASSERT(a_islast_ahead, fire, islast_ahead_ok)
  `FV_ASSERT(a_isneighbor, fire, neighbor_ok)
  `FV_ASSERT(a_first_in_ccol, fire, first_ok)
  `FV_ASSERT(a_retire, 1'b1, o_retire_cnt == (fire ? 3'(ends) : 3'd0))
  `FV_ASSERT(a_limit_strobe, 1'b1, o_hit_limit_trunc == (pending_r != '0))

  // COVERS
  `FV_COVER(c_neighbor_next_beat, fire && o_beat.slot[0].isneighbor && !o_beat.slot[0].ev_start)
  `FV_COVER(c_ccol_continues,
            fire && o_beat.slot[BEAT_SLOTS-1].has_region && !o_beat.slot[BEAT_SLOTS-1].islast)
  `FV_COVER(c_wait_ahead, exp_known_r && exp_valid_r && !o_valid)
  `FV_COVER(c_limit_strobe, o_hit_limit_trunc)

  function automatic logic [BEAT_SLOTS-1:0] end_slots(input sby_beat_t beat);
    for (int k = 0; k < BEAT_SLOTS; k++) begin
      end_slots[k] = beat.slot[k].valid && beat.slot[k].ev_end && beat.slot[k].ev_trunc;
    end
  endfunction

  `undef FV_ASSERT
  `undef FV_RULE
  `undef FV_COVER

endmodule
