// islast, isneighbor and first-in-ccol marks, retirement and clear finish.
module sby_event_mark
  import sby_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_clear,
    // LIMITED BEAT
    input  logic                        i_valid,
    input  sby_beat_t                   i_beat,
    input  logic      [ BEAT_SLOTS-1:0] i_seg_last,
    input  logic      [ BEAT_SLOTS-1:0] i_limit_trunc,
    input  logic      [      EPS_W-1:0] i_eps,
    input  logic      [HIT_LIMIT_W-1:0] i_hit_limit,
    output logic                        o_ready,
    // OUTPUT BEAT
    output logic                        o_valid,
    output sby_beat_t                   o_beat,
    input  logic                        i_ready,
    output logic      [            2:0] o_retire_cnt,
    output logic                        o_hit_limit_trunc,
    // REWIND POINT AFTER A CLEAR
    output itagl_t                      o_rw_head,
    output logic                        o_rw_started,
    output logic                        o_rw_stream_open,
    output logic      [      EPS_W-1:0] o_rw_count,
    output sby_fmt_t                    o_rw_fmt,
    output logic      [      EPS_W-1:0] o_rw_eps,
    output logic      [HIT_LIMIT_W-1:0] o_rw_hit_limit,
    output logic                        o_clk_req
);

  localparam int unsigned SLOT_IDX_W = $clog2(BEAT_SLOTS);
  localparam int unsigned SLOT_CNT_W = $clog2(BEAT_SLOTS + 1);

  // HELD BEAT
  logic valid_r;
  logic valid_nxt;
  sby_beat_t beat_r;
  sby_beat_t beat_nxt;
  logic [BEAT_SLOTS-1:0] seg_last_r;
  logic [BEAT_SLOTS-1:0] seg_last_nxt;
  logic [BEAT_SLOTS-1:0] limit_trunc_r;
  logic [BEAT_SLOTS-1:0] limit_trunc_nxt;
  logic force_last_r;  // slot 0 holds the region that closes a ccol on a clear
  logic force_last_nxt;
  logic [EPS_W-1:0] eps_r;
  logic [EPS_W-1:0] eps_nxt;
  logic [HIT_LIMIT_W-1:0] limit_r;
  logic [HIT_LIMIT_W-1:0] limit_nxt;
  logic load;

  // SENT STREAM STATE
  itagl_t sent_head_r;  // oldest event whose end has not left
  itagl_t sent_head_nxt;
  logic in_event_r;
  logic in_event_nxt;
  logic prev_valid_r;  // the open event has sent a region
  logic prev_valid_nxt;
  logic [CCOL_W-1:0] prev_ccol_r;
  logic [CCOL_W-1:0] prev_ccol_nxt;
  logic [QROW_W-1:0] prev_qrow_r;
  logic [QROW_W-1:0] prev_qrow_nxt;
  logic prev_islast_r;
  logic prev_islast_nxt;
  logic stream_open_r;
  logic stream_open_nxt;
  logic [EPS_W-1:0] count_r;
  logic [EPS_W-1:0] count_nxt;
  sby_fmt_t fmt_r;
  sby_fmt_t fmt_nxt;
  logic [EPS_W-1:0] stream_eps_r;
  logic [EPS_W-1:0] stream_eps_nxt;
  logic [HIT_LIMIT_W-1:0] stream_limit_r;
  logic [HIT_LIMIT_W-1:0] stream_limit_nxt;
  logic [IN_FLIGHT_W-1:0] strobes_r;  // hit-limit strobes still to give
  logic [IN_FLIGHT_W-1:0] strobes_nxt;

  // LAST VALID SLOT
  logic [SLOT_IDX_W-1:0] last_slot;
  logic tail_region;
  logic tail_end;
  logic tail_stream_end;

  always_comb begin
    last_slot = '0;
    for (int k = 1; k < BEAT_SLOTS; k++) begin
      if (beat_r.slot[k].valid) begin
        last_slot = SLOT_IDX_W'(k);
      end
    end
  end

  assign tail_region = beat_r.slot[last_slot].has_region;
  assign tail_end = beat_r.slot[last_slot].ev_end;
  assign tail_stream_end = beat_r.slot[last_slot].stream_end;

  // MARKS
  // The last region of a beat that may continue its ccol waits for the
  // first slot of the next beat.
  logic ahead_same_event;
  logic [CCOL_W-1:0] ahead_ccol;
  logic needs_ahead;
  logic [BEAT_SLOTS-1:0] same_next;
  logic [BEAT_SLOTS-1:0] islast;
  logic [BEAT_SLOTS-1:0] prev_has;
  logic [BEAT_SLOTS-1:0][CCOL_W-1:0] prev_ccol;
  logic [BEAT_SLOTS-1:0][QROW_W-1:0] prev_qrow;
  sby_beat_t marked;

  assign ahead_same_event = i_valid && i_beat.slot[0].has_region && !i_beat.slot[0].ev_start;
  assign ahead_ccol = i_beat.slot[0].ccol;
  assign needs_ahead = tail_region && !tail_end && !seg_last_r[last_slot] &&
      !((last_slot == '0) && force_last_r);

  always_comb begin
    marked = beat_r;
    for (int k = 0; k < BEAT_SLOTS; k++) begin
      if ((k + 1 < BEAT_SLOTS) && beat_r.slot[(k+1)%BEAT_SLOTS].valid) begin
        same_next[k] = beat_r.slot[(k+1)%BEAT_SLOTS].has_region &&
            !beat_r.slot[(k+1)%BEAT_SLOTS].ev_start &&
            (beat_r.slot[(k+1)%BEAT_SLOTS].ccol == beat_r.slot[k].ccol);
      end else begin
        same_next[k] = ahead_same_event && (ahead_ccol == beat_r.slot[k].ccol);
      end
      islast[k] = beat_r.slot[k].has_region &&
          (beat_r.slot[k].ev_end || seg_last_r[k] || ((k == 0) && force_last_r) || !same_next[k]);

      if (beat_r.slot[k].ev_start) begin
        prev_has[k]  = 1'b0;
        prev_ccol[k] = '0;
        prev_qrow[k] = '0;
      end else if (k == 0) begin
        prev_has[k]  = in_event_r && prev_valid_r;
        prev_ccol[k] = prev_ccol_r;
        prev_qrow[k] = prev_qrow_r;
      end else begin
        prev_has[k]  = beat_r.slot[k-1].has_region;
        prev_ccol[k] = beat_r.slot[k-1].ccol;
        prev_qrow[k] = beat_r.slot[k-1].qrow;
      end

      marked.slot[k].islast = islast[k];
      marked.slot[k].first_in_ccol = beat_r.slot[k].has_region &&
          (!prev_has[k] || (prev_ccol[k] != beat_r.slot[k].ccol));
      marked.slot[k].isneighbor = beat_r.slot[k].has_region && prev_has[k] &&
          (prev_ccol[k] == beat_r.slot[k].ccol) &&
          (beat_r.slot[k].qrow == (prev_qrow[k] + QROW_W'(1)));
    end
  end

  // HANDSHAKE
  logic fire;
  logic [SLOT_CNT_W-1:0] ends;
  logic [SLOT_CNT_W-1:0] starts;
  logic [SLOT_CNT_W-1:0] limit_ends;
  logic opens_stream;

  assign o_valid = valid_r && (!needs_ahead || i_valid);
  assign o_beat = marked;
  assign fire = o_valid && i_ready;
  assign o_ready = !valid_r || fire;
  assign load = i_clear || (o_ready && i_valid);

  always_comb begin
    ends = '0;
    starts = '0;
    limit_ends = '0;
    opens_stream = 1'b0;
    for (int k = 0; k < BEAT_SLOTS; k++) begin
      ends = ends + SLOT_CNT_W'(beat_r.slot[k].valid && beat_r.slot[k].ev_end);
      starts = starts + SLOT_CNT_W'(beat_r.slot[k].valid && beat_r.slot[k].ev_start);
      limit_ends = limit_ends +
          SLOT_CNT_W'(beat_r.slot[k].valid && beat_r.slot[k].ev_end && limit_trunc_r[k]);
      opens_stream = opens_stream | (beat_r.slot[k].valid && beat_r.slot[k].first_in_stream);
    end
  end

  assign o_retire_cnt = fire ? 3'(ends) : 3'd0;
  assign o_hit_limit_trunc = strobes_r != '0;

  // SENT STATE NEXT
  always_comb begin
    sent_head_nxt = sent_head_r + itagl_t'(o_retire_cnt);
    in_event_nxt = in_event_r;
    prev_valid_nxt = prev_valid_r;
    prev_ccol_nxt = prev_ccol_r;
    prev_qrow_nxt = prev_qrow_r;
    prev_islast_nxt = prev_islast_r;
    stream_open_nxt = stream_open_r;
    count_nxt = count_r;
    fmt_nxt = fmt_r;
    stream_eps_nxt = stream_eps_r;
    stream_limit_nxt = stream_limit_r;
    strobes_nxt = strobes_r - IN_FLIGHT_W'(strobes_r != '0);
    if (fire) begin
      in_event_nxt = !tail_end;
      if (tail_region && !tail_end) begin
        prev_valid_nxt  = 1'b1;
        prev_ccol_nxt   = beat_r.slot[last_slot].ccol;
        prev_qrow_nxt   = beat_r.slot[last_slot].qrow;
        prev_islast_nxt = islast[last_slot];
      end else begin
        prev_valid_nxt = 1'b0;
      end
      stream_open_nxt = !tail_stream_end;
      count_nxt = (opens_stream ? '0 : count_r) + EPS_W'(starts);
      if (opens_stream) begin
        fmt_nxt = beat_r.fmt;
        stream_eps_nxt = eps_r;
        stream_limit_nxt = limit_r;
      end
      strobes_nxt = strobes_nxt + IN_FLIGHT_W'(limit_ends);
    end
  end

  assign o_rw_head = sent_head_nxt;
  assign o_rw_started = in_event_nxt;
  assign o_rw_stream_open = stream_open_nxt;
  assign o_rw_count = count_nxt;
  assign o_rw_fmt = fmt_nxt;
  assign o_rw_eps = stream_eps_nxt;
  assign o_rw_hit_limit = stream_limit_nxt;

  // HELD BEAT NEXT
  sby_slot_t closing;

  always_comb begin
    valid_nxt = valid_r;
    beat_nxt = beat_r;
    seg_last_nxt = seg_last_r;
    limit_trunc_nxt = limit_trunc_r;
    force_last_nxt = force_last_r;
    eps_nxt = eps_r;
    limit_nxt = limit_r;

    // The region that follows a sent islast=0 region is slot 0 of the
    // beat loaded behind it.
    closing = fire ? i_beat.slot[0] : beat_r.slot[0];
    closing.ev_start = 1'b0;
    closing.first_in_stream = 1'b0;
    closing.tag = '0;
    closing.ts = '0;
    closing.ev_end = 1'b0;
    closing.ev_trunc = 1'b0;
    closing.stream_end = 1'b0;

    if (i_clear) begin
      valid_nxt = in_event_nxt && prev_valid_nxt && !prev_islast_nxt;
      beat_nxt = '0;
      beat_nxt.fmt = fmt_nxt;
      beat_nxt.slot[0] = closing;
      seg_last_nxt = '0;
      limit_trunc_nxt = '0;
      force_last_nxt = 1'b1;
      eps_nxt = stream_eps_nxt;
      limit_nxt = stream_limit_nxt;
    end else if (o_ready) begin
      valid_nxt = i_valid;
      if (i_valid) begin
        beat_nxt = i_beat;
        seg_last_nxt = i_seg_last;
        limit_trunc_nxt = i_limit_trunc;
        force_last_nxt = 1'b0;
        eps_nxt = i_eps;
        limit_nxt = i_hit_limit;
      end
    end
  end

  // REGISTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
      force_last_r <= 1'b0;
      sent_head_r <= '0;
      in_event_r <= 1'b0;
      prev_valid_r <= 1'b0;
      prev_ccol_r <= '0;
      prev_qrow_r <= '0;
      prev_islast_r <= 1'b0;
      stream_open_r <= 1'b0;
      count_r <= '0;
      fmt_r <= '0;
      stream_eps_r <= '0;
      stream_limit_r <= '0;
      strobes_r <= '0;
    end else begin
      valid_r <= valid_nxt;
      force_last_r <= force_last_nxt;
      sent_head_r <= sent_head_nxt;
      in_event_r <= in_event_nxt;
      prev_valid_r <= prev_valid_nxt;
      prev_ccol_r <= prev_ccol_nxt;
      prev_qrow_r <= prev_qrow_nxt;
      prev_islast_r <= prev_islast_nxt;
      stream_open_r <= stream_open_nxt;
      count_r <= count_nxt;
      fmt_r <= fmt_nxt;
      stream_eps_r <= stream_eps_nxt;
      stream_limit_r <= stream_limit_nxt;
      strobes_r <= strobes_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      beat_r <= beat_nxt;
      seg_last_r <= seg_last_nxt;
      limit_trunc_r <= limit_trunc_nxt;
      eps_r <= eps_nxt;
      limit_r <= limit_nxt;
    end
  end

  // CLOCK REQUEST
  assign o_clk_req = i_clear || valid_r || i_valid || (strobes_r != '0);

  // ASSERTIONS
`ifndef SYNTHESIS
  a_beat_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_valid && !i_ready && !i_clear) |=> (o_valid && $stable(
      o_beat
  )));

  a_closing_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_clear && in_event_nxt && prev_valid_nxt && !prev_islast_nxt) |->
      (fire ? (i_valid && i_beat.slot[0].has_region && !i_beat.slot[0].ev_start &&
               (i_beat.slot[0].ccol == prev_ccol_nxt))
            : (valid_r && beat_r.slot[0].has_region && (beat_r.slot[0].ccol == prev_ccol_nxt))));

  a_strobes_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) strobes_r < IN_FLIGHT_W'(MAX_IN_FLIGHT));

  a_clock_rule :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !o_clk_req |-> ({valid_nxt, force_last_nxt, sent_head_nxt, in_event_nxt, prev_valid_nxt,
                       prev_ccol_nxt, prev_qrow_nxt, prev_islast_nxt, stream_open_nxt, count_nxt,
                       fmt_nxt, stream_eps_nxt, stream_limit_nxt, strobes_nxt, load} ==
                      {valid_r, force_last_r, sent_head_r, in_event_r, prev_valid_r, prev_ccol_r,
                       prev_qrow_r, prev_islast_r, stream_open_r, count_r, fmt_r, stream_eps_r,
                       stream_limit_r, strobes_r, 1'b0}));
`endif

endmodule
