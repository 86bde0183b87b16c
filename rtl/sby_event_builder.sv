// Event builder: admission from the EoC views, hit limit and marks in three pipeline stages.
module sby_event_builder
  import sby_pkg::*;
#(
    // The group count shadows the package value so that a reduced build
    // keeps the package names.
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned NUM_GROUPS = sby_pkg::NUM_GROUPS
    /* verilator lint_on VARHIDDEN */
) (
    input  logic                                      i_clk,
    input  logic                                      i_rst_n,
    input  logic                                      i_clear,
    input  itagl_t                                    i_alloc_ptr,
    input  itagl_t                                    i_retire_ptr,
    input  sby_cfg_t                                  i_cfg,
    // END-OF-COLUMN BUFFERS
    input  logic       [NUM_GROUPS-1:0][EOC_VIEW-1:0] i_ent_valid,
    input  sby_entry_t [NUM_GROUPS-1:0][EOC_VIEW-1:0] i_ent,
    output logic       [NUM_GROUPS-1:0][   POP_W-1:0] o_pop,
    input  itagl_t     [NUM_GROUPS-1:0]               i_commit_ptr,
    input  logic       [NUM_GROUPS-1:0]               i_eoc_empty,
    // TAG TABLE
    output logic       [BEAT_SLOTS-1:0][  ITAG_W-1:0] o_tag_rd_itag,
    input  logic       [BEAT_SLOTS-1:0][   TAG_W-1:0] i_tag_rd_tag,
    input  logic       [BEAT_SLOTS-1:0][    TS_W-1:0] i_tag_rd_ts,
    output logic       [           2:0]               o_retire_cnt,
    output logic                                      o_hit_limit_trunc,
    // BEATS
    output logic                                      o_valid,
    output sby_beat_t                                 o_beat,
    input  logic                                      i_ready,
    output logic                                      o_clk_req
);

  // SELECT TO BUFFERS
  logic [NUM_GROUPS-1:0][EOC_VIEW-1:0] sel_pop;

  // SELECT TO LIMIT
  logic sel_valid;
  logic sel_ready;
  sby_beat_t sel_beat;
  itagl_t [BEAT_SLOTS-1:0] sel_itag;
  logic [BEAT_SLOTS-1:0] sel_seg_last;
  logic [EPS_W-1:0] sel_eps;
  logic [HIT_LIMIT_W-1:0] sel_hit_limit;

  // LIMIT TO MARK
  logic lim_valid;
  logic lim_ready;
  sby_beat_t lim_beat;
  logic [BEAT_SLOTS-1:0] lim_seg_last;
  logic [BEAT_SLOTS-1:0] lim_limit_trunc;
  logic [EPS_W-1:0] lim_eps;
  logic [HIT_LIMIT_W-1:0] lim_hit_limit;

  // REWIND POINT
  itagl_t rw_head;
  logic rw_started;
  logic rw_stream_open;
  logic [EPS_W-1:0] rw_count;
  sby_fmt_t rw_fmt;
  logic [EPS_W-1:0] rw_eps;
  logic [HIT_LIMIT_W-1:0] rw_hit_limit;

  logic sel_clk_req;
  logic lim_clk_req;
  logic mark_clk_req;

  // POP COUNT
  // The select pops a prefix of each view, so the count is a few ORs
  logic [NUM_GROUPS-1:0][EOC_VIEW:1] pop_is;

  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      for (int p = 1; p < EOC_VIEW; p++) begin
        pop_is[g][p] = sel_pop[g][p-1] && !sel_pop[g][p];
      end
      pop_is[g][EOC_VIEW] = sel_pop[g][EOC_VIEW-1];

      o_pop[g] = '0;
      for (int p = 1; p <= EOC_VIEW; p++) begin
        if (pop_is[g][p]) begin
          o_pop[g] = o_pop[g] | POP_W'(p);
        end
      end
    end
  end

  sby_event_select #(
      .NUM_GROUPS(NUM_GROUPS)
  ) u_select (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_clear         (i_clear),
      .i_alloc_ptr     (i_alloc_ptr),
      .i_cfg           (i_cfg),
      .i_ent_valid     (i_ent_valid),
      .i_ent           (i_ent),
      .o_pop           (sel_pop),
      .i_commit_ptr    (i_commit_ptr),
      .i_eoc_empty     (i_eoc_empty),
      .i_rw_head       (rw_head),
      .i_rw_started    (rw_started),
      .i_rw_stream_open(rw_stream_open),
      .i_rw_count      (rw_count),
      .i_rw_fmt        (rw_fmt),
      .i_rw_eps        (rw_eps),
      .i_rw_hit_limit  (rw_hit_limit),
      .o_valid         (sel_valid),
      .o_beat          (sel_beat),
      .o_itag          (sel_itag),
      .o_seg_last      (sel_seg_last),
      .o_eps           (sel_eps),
      .o_hit_limit     (sel_hit_limit),
      .i_ready         (sel_ready),
      .o_clk_req       (sel_clk_req)
  );

  sby_event_limit u_limit (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_clear      (i_clear),
      .i_valid      (sel_valid),
      .i_beat       (sel_beat),
      .i_itag       (sel_itag),
      .i_seg_last   (sel_seg_last),
      .i_eps        (sel_eps),
      .i_hit_limit  (sel_hit_limit),
      .o_ready      (sel_ready),
      .o_tag_rd_itag(o_tag_rd_itag),
      .i_tag_rd_tag (i_tag_rd_tag),
      .i_tag_rd_ts  (i_tag_rd_ts),
      .o_valid      (lim_valid),
      .o_beat       (lim_beat),
      .o_seg_last   (lim_seg_last),
      .o_limit_trunc(lim_limit_trunc),
      .o_eps        (lim_eps),
      .o_hit_limit  (lim_hit_limit),
      .i_ready      (lim_ready),
      .o_clk_req    (lim_clk_req)
  );

  sby_event_mark u_mark (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_clear          (i_clear),
      .i_valid          (lim_valid),
      .i_beat           (lim_beat),
      .i_seg_last       (lim_seg_last),
      .i_limit_trunc    (lim_limit_trunc),
      .i_eps            (lim_eps),
      .i_hit_limit      (lim_hit_limit),
      .o_ready          (lim_ready),
      .o_valid          (o_valid),
      .o_beat           (o_beat),
      .i_ready          (i_ready),
      .o_retire_cnt     (o_retire_cnt),
      .o_hit_limit_trunc(o_hit_limit_trunc),
      .o_rw_head        (rw_head),
      .o_rw_started     (rw_started),
      .o_rw_stream_open (rw_stream_open),
      .o_rw_count       (rw_count),
      .o_rw_fmt         (rw_fmt),
      .o_rw_eps         (rw_eps),
      .o_rw_hit_limit   (rw_hit_limit),
      .o_clk_req        (mark_clk_req)
  );

  assign o_clk_req = sel_clk_req || lim_clk_req || mark_clk_req;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [IN_FLIGHT_W-1:0] unretired;

  assign unretired = IN_FLIGHT_W'(i_alloc_ptr - rw_head) + IN_FLIGHT_W'(o_retire_cnt);

  for (genvar k = 0; k < BEAT_SLOTS; k++) begin : g_slot
    if (k > 0) begin : g_later
      a_slot_prefix :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          (o_valid && o_beat.slot[k].valid) |-> o_beat.slot[k-1].valid);
      a_stream_first :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          (o_valid && o_beat.slot[k].valid) |-> !o_beat.slot[k].first_in_stream);
    end
    if (k + 1 < BEAT_SLOTS) begin : g_earlier
      a_one_stream :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          (o_valid && o_beat.slot[k].valid && o_beat.slot[k].stream_end) |->
          !o_beat.slot[(k+1)%BEAT_SLOTS].valid);
      a_event_order :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          (o_valid && o_beat.slot[(k+1)%BEAT_SLOTS].valid) |->
          (o_beat.slot[k].ev_end == o_beat.slot[(k+1)%BEAT_SLOTS].ev_start));
    end
    a_slot_content :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (o_valid && o_beat.slot[k].valid) |->
        (o_beat.slot[k].ev_start || o_beat.slot[k].has_region || o_beat.slot[k].ev_end));
    a_stream_start :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (o_valid && o_beat.slot[k].valid && o_beat.slot[k].first_in_stream) |->
        o_beat.slot[k].ev_start);
    a_islast_on_end :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (o_valid && o_beat.slot[k].has_region && o_beat.slot[k].ev_end) |->
        o_beat.slot[k].islast);
  end

  // SELECT ORDER
  // The followed entry is the first region popped from an EoC buffer into
  // the select's output register. Progress is counted only while every EoC
  // buffer's empty flag is high, so that the next event has no stored entry
  // left to wait for.
  localparam int unsigned PICK_GROUP_W = $clog2(NUM_GROUPS);

  logic pick;
  logic [PICK_GROUP_W-1:0] pick_group;

  always_comb begin
    pick = 1'b0;
    pick_group = '0;
    for (int g = NUM_GROUPS - 1; g >= 0; g--) begin
      if (sel_pop[g][0] && !i_ent[g][0].flag_only) begin
        pick = 1'b1;
        pick_group = PICK_GROUP_W'(g);
      end
    end
  end

  sby_event_order_check #(
      .NUM_GROUPS(NUM_GROUPS),
      .STALL_MAX(2)  // view to select register
  ) u_order_check (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_clear     (i_clear),
      .i_sent_valid(o_valid),
      .i_sent_beat (o_beat),
      .i_sent_ready(i_ready),
      .i_valid     (sel_valid),
      .i_beat      (sel_beat),
      .i_itag      (sel_itag),
      .i_ready     (sel_ready),
      .i_pick      (pick),
      .i_pick_group(pick_group),
      .i_pick_ent  (i_ent[pick_group][0]),
      .i_alloc_ptr (i_alloc_ptr),
      .i_commit_ptr(i_commit_ptr),
      .i_drained   (&i_eoc_empty)
  );

  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_pop
    a_pop_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pop[g] == POP_W'($countones(
        sel_pop[g]
    )));
  end

  a_beat_not_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> o_beat.slot[0].valid);

  a_beat_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_valid && !i_ready && !i_clear) |=> (o_valid && $stable(
      o_beat
  )));

  a_retire_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      unretired <= IN_FLIGHT_W'(MAX_IN_FLIGHT));

  a_retire_not_behind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !itag_older(rw_head, i_retire_ptr));

  a_retire_only_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_retire_cnt != '0) |-> (o_valid && i_ready));

  a_idle_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_valid || (o_pop != '0) || o_hit_limit_trunc) |-> o_clk_req);
`endif

endmodule
