// Formal harness of the mark stage against its reference checker.
module fv_event_mark
  import sby_pkg::*;
  import fv_beat_rules_pkg::*;
(
    input logic                        i_clk,
    input logic                        i_rst_n,
    input logic                        i_valid,
    input sby_beat_t                   i_beat,
    input logic      [ BEAT_SLOTS-1:0] i_seg_last,
    input logic      [ BEAT_SLOTS-1:0] i_limit_trunc,
    input logic      [      EPS_W-1:0] i_eps,
    input logic      [HIT_LIMIT_W-1:0] i_hit_limit,
    input logic                        i_ready
);

  logic ready;
  logic valid;
  sby_beat_t beat;
  logic [2:0] retire_cnt;
  logic hit_limit_trunc;
  itagl_t rw_head;
  logic rw_started;
  logic rw_stream_open;
  logic [EPS_W-1:0] rw_count;
  sby_fmt_t rw_fmt;
  logic [EPS_W-1:0] rw_eps;
  logic [HIT_LIMIT_W-1:0] rw_hit_limit;
  logic clk_req;

  // DUT
  sby_event_mark u_mark (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_clear          (1'b0),
      .i_valid          (i_valid),
      .i_beat           (i_beat),
      .i_seg_last       (i_seg_last),
      .i_limit_trunc    (i_limit_trunc),
      .i_eps            (i_eps),
      .i_hit_limit      (i_hit_limit),
      .o_ready          (ready),
      .o_valid          (valid),
      .o_beat           (beat),
      .i_ready          (i_ready),
      .o_retire_cnt     (retire_cnt),
      .o_hit_limit_trunc(hit_limit_trunc),
      .o_rw_head        (rw_head),
      .o_rw_started     (rw_started),
      .o_rw_stream_open (rw_stream_open),
      .o_rw_count       (rw_count),
      .o_rw_fmt         (rw_fmt),
      .o_rw_eps         (rw_eps),
      .o_rw_hit_limit   (rw_hit_limit),
      .o_clk_req        (clk_req)
  );

  fv_mark_check u_check (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_clear          (1'b0),
      .i_valid          (i_valid),
      .i_beat           (i_beat),
      .i_seg_last       (i_seg_last),
      .i_limit_trunc    (i_limit_trunc),
      .o_ready          (ready),
      .o_valid          (valid),
      .o_beat           (beat),
      .i_ready          (i_ready),
      .o_retire_cnt     (retire_cnt),
      .o_hit_limit_trunc(hit_limit_trunc)
  );

  // ENVIRONMENT
  // The hit map only rides along with its region here, so no pixel is set.
  // The hit-limit strobes owed stay within the 64 triggers in flight.
  logic first_cycle;

  fv_stage_inputs #(
      .PIXELS(0)
  ) u_inputs (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_beat       (i_beat),
      .o_first_cycle(first_cycle)
  );

  m_pending_range :
  assume property (@(posedge i_clk) u_check.pending_r < 8'(MAX_IN_FLIGHT));

  // INDUCTION LEMMAS
  // The checker's sent order and delay line against the stage's own state.
  fv_order_t received;
  fv_order_t sent;
  fv_step_t  held_step;
  sby_slot_t held_first;

  assign received = u_check.u_input_order.order_r;
  assign sent = u_check.out_order_r;
  assign held_step = beat_step(sent, u_check.exp_beat_r, u_check.exp_seg_last_r, 1'b1, 1'b1);
  assign held_first = u_check.exp_beat_r.slot[0];

  l_known :
  assert property (@(posedge i_clk) first_cycle || (u_check.exp_known_r &&
      u_check.u_input_order.synced_r && !u_mark.force_last_r));
  l_held :
  assert property (@(posedge i_clk) first_cycle || ((u_mark.valid_r == u_check.exp_valid_r) &&
      (!u_mark.valid_r || ((u_mark.beat_r == u_check.exp_beat_r) &&
       (u_mark.seg_last_r == u_check.exp_seg_last_r) &&
       (u_mark.limit_trunc_r == u_check.exp_limit_trunc_r)))));
  l_held_order :
  assert property (@(posedge i_clk) first_cycle || (u_check.exp_valid_r ?
      (held_step.ok && (received == held_step.next)) : (received == sent)));
  l_sent :
  assert property (@(posedge i_clk) first_cycle || ((u_mark.in_event_r == sent.in_event) &&
      (u_mark.stream_open_r == sent.stream_open) && (u_mark.prev_valid_r == sent.have_region) &&
      (!sent.have_region || ((u_mark.prev_ccol_r == sent.ccol) &&
       (u_mark.prev_qrow_r == sent.qrow) && (u_mark.prev_islast_r == u_check.prev_islast_r)))));
  l_sent_order :
  assert property (@(posedge i_clk) first_cycle || ((!sent.in_event || sent.stream_open) &&
      (!sent.have_region || sent.in_event) && (!sent.ccol_closed || sent.have_region)));
  l_ccol_open :
  assert property (@(posedge i_clk) first_cycle || !sent.have_region || u_check.prev_islast_r ||
      (u_check.exp_valid_r && held_first.has_region && !held_first.ev_start &&
       (held_first.ccol == sent.ccol)));
  l_ccol_closed :
  assert property (@(posedge i_clk) first_cycle || !sent.have_region || !u_check.prev_islast_r ||
      sent.ccol_closed || (u_check.exp_valid_r &&
       (!held_first.has_region || (held_first.ccol != sent.ccol))));
  logic [BEAT_SLOTS-1:0] held_ends;

  always_comb begin
    for (int k = 0; k < BEAT_SLOTS; k++) begin
      held_ends[k] = u_check.exp_beat_r.slot[k].valid && u_check.exp_beat_r.slot[k].ev_end &&
          u_check.exp_beat_r.slot[k].ev_trunc;
    end
  end

  l_held_limit_trunc :
  assert property (@(posedge i_clk) first_cycle || !u_check.exp_valid_r ||
      ((u_check.exp_limit_trunc_r & ~held_ends) == '0));
  l_strobes :
  assert property (@(posedge i_clk) first_cycle ||
      (u_mark.strobes_r == IN_FLIGHT_W'(u_check.pending_r)));

endmodule
