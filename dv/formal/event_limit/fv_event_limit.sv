// Formal harness of the hit-limit stage against its reference checker.
module fv_event_limit
  import sby_pkg::*;
  import fv_beat_rules_pkg::*;
#(
    parameter int unsigned LIMIT_BITS = 5,  // hit limits driven, 0 to 2**LIMIT_BITS-1
    parameter int unsigned PIXELS = 16  // hit map bits that may be set
) (
    input logic                                   i_clk,
    input logic                                   i_rst_n,
    input logic                                   i_valid,
    input sby_beat_t                              i_beat,
    input itagl_t    [ BEAT_SLOTS-1:0]            i_itag,
    input logic      [ BEAT_SLOTS-1:0]            i_seg_last,
    input logic      [      EPS_W-1:0]            i_eps,
    input logic      [HIT_LIMIT_W-1:0]            i_hit_limit,
    input logic      [ BEAT_SLOTS-1:0][TAG_W-1:0] i_tag_rd_tag,
    input logic      [ BEAT_SLOTS-1:0][ TS_W-1:0] i_tag_rd_ts,
    input logic                                   i_ready
);

  logic ready;
  logic [BEAT_SLOTS-1:0][ITAG_W-1:0] tag_rd_itag;
  logic valid;
  sby_beat_t beat;
  logic [BEAT_SLOTS-1:0] seg_last;
  logic [BEAT_SLOTS-1:0] limit_trunc;
  logic [EPS_W-1:0] eps;
  logic [HIT_LIMIT_W-1:0] hit_limit;
  logic clk_req;

  // DUT
  sby_event_limit u_limit (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_clear      (1'b0),
      .i_valid      (i_valid),
      .i_beat       (i_beat),
      .i_itag       (i_itag),
      .i_seg_last   (i_seg_last),
      .i_eps        (i_eps),
      .i_hit_limit  (i_hit_limit),
      .o_ready      (ready),
      .o_tag_rd_itag(tag_rd_itag),
      .i_tag_rd_tag (i_tag_rd_tag),
      .i_tag_rd_ts  (i_tag_rd_ts),
      .o_valid      (valid),
      .o_beat       (beat),
      .o_seg_last   (seg_last),
      .o_limit_trunc(limit_trunc),
      .o_eps        (eps),
      .o_hit_limit  (hit_limit),
      .i_ready      (i_ready),
      .o_clk_req    (clk_req)
  );

  fv_limit_check u_check (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_clear      (1'b0),
      .i_valid      (i_valid),
      .i_beat       (i_beat),
      .i_seg_last   (i_seg_last),
      .i_eps        (i_eps),
      .i_hit_limit  (i_hit_limit),
      .o_ready      (ready),
      .i_tag_rd_tag (i_tag_rd_tag),
      .i_tag_rd_ts  (i_tag_rd_ts),
      .o_valid      (valid),
      .o_beat       (beat),
      .o_seg_last   (seg_last),
      .o_limit_trunc(limit_trunc),
      .o_eps        (eps),
      .o_hit_limit  (hit_limit),
      .i_ready      (i_ready)
  );

  // ENVIRONMENT
  logic first_cycle;

  fv_stage_inputs #(
      .PIXELS(PIXELS)
  ) u_inputs (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_beat       (i_beat),
      .o_first_cycle(first_cycle)
  );

  m_limit_range :
  assume property (@(posedge i_clk) (i_hit_limit >> LIMIT_BITS) == '0);

  // INDUCTION LEMMAS
  // The stage keeps the open event's headroom, the checker its kept hits.
  fv_order_t received;
  logic in_event;
  logic limit_on;
  logic [HIT_LIMIT_W:0] headroom_left;

  assign received = u_check.u_input_order.order_r;
  assign in_event = received.in_event;
  assign limit_on = u_check.limit_r != '0;
  assign headroom_left = {1'b0, u_check.limit_r} - u_check.used_r;

  l_idle_state :
  assert property (@(posedge i_clk) first_cycle || in_event ||
      ((u_limit.headroom_r == '1) && !u_limit.exceeded_r));
  l_headroom :
  assert property (@(posedge i_clk) first_cycle || !in_event || !limit_on ||
      ((u_limit.exceeded_r == u_check.dropping_r) && (u_check.used_r <= {1'b0, u_check.limit_r}) &&
       (u_check.dropping_r || ({1'b0, u_limit.headroom_r} == headroom_left))));
  l_no_limit :
  assert property (@(posedge i_clk) first_cycle || limit_on || !u_check.dropping_r);
  l_synced :
  assert property (@(posedge i_clk) first_cycle ||
      (u_check.u_input_order.synced_r && !u_check.unlimited_r));
  l_order :
  assert property (@(posedge i_clk) first_cycle ||
      ((!received.in_event || received.stream_open) &&
       (!received.have_region || received.in_event) &&
       (!received.ccol_closed || received.have_region)));
  l_stage_valid :
  assert property (@(posedge i_clk) first_cycle || (u_limit.valid_r == u_check.exp_valid_r));

endmodule
