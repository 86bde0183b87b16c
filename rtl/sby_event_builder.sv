// Event builder: entry queues, then admission, hit limit and marks in three pipeline stages.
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
    output logic       [           2:0]               o_retire_cnt,
    output logic                                      o_hit_limit_trunc,
    // BEATS
    output logic                                      o_valid,
    output sby_beat_t                                 o_beat,
    input  logic                                      i_ready,
    output logic                                      o_clk_req
);

  // QUEUE TO SELECT
  logic [NUM_GROUPS-1:0][EOC_VIEW-1:0] queue_valid;
  sby_entry_t [NUM_GROUPS-1:0][EOC_VIEW-1:0] queue_ent;
  logic [NUM_GROUPS-1:0][EOC_VIEW-1:0] queue_at_head;
  logic [NUM_GROUPS-1:0][EOC_VIEW-1:0] queue_at_next;
  logic [NUM_GROUPS-1:0][EOC_VIEW-1:0] queue_pop;
  logic [NUM_GROUPS-1:0] queue_empty;
  logic [NUM_GROUPS-1:0] queue_clk_req;
  itagl_t head;
  logic [1:0] head_step;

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

  // ENTRY QUEUES
  // With six entries a group refills while the select drains it, so one
  // long segment still gives about three regions per cycle.
  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_queue
    sby_event_queue u_queue (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_clear     (i_clear),
        .i_head      (head),
        .i_head_step (head_step),
        .i_view_valid(i_ent_valid[g]),
        .i_view      (i_ent[g]),
        .o_view_pop  (o_pop[g]),
        .i_eoc_empty (i_eoc_empty[g]),
        .o_valid     (queue_valid[g]),
        .o_ent       (queue_ent[g]),
        .o_at_head   (queue_at_head[g]),
        .o_at_next   (queue_at_next[g]),
        .i_pop       (queue_pop[g]),
        .o_empty     (queue_empty[g]),
        .o_clk_req   (queue_clk_req[g])
    );
  end

  sby_event_select #(
      .NUM_GROUPS(NUM_GROUPS)
  ) u_select (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_clear         (i_clear),
      .i_alloc_ptr     (i_alloc_ptr),
      .i_cfg           (i_cfg),
      .i_ent_valid     (queue_valid),
      .i_ent           (queue_ent),
      .i_at_head       (queue_at_head),
      .i_at_next       (queue_at_next),
      .o_pop           (queue_pop),
      .i_commit_ptr    (i_commit_ptr),
      .i_eoc_empty     (queue_empty),
      .o_head          (head),
      .o_head_step     (head_step),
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

  assign o_clk_req = (|queue_clk_req) || sel_clk_req || lim_clk_req || mark_clk_req;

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
  // The select output is followed slot by slot. A clear restarts the tracking
  // from the rewind point, and the first region after it is not compared,
  // because the regions sent before the clear are unknown here.
  localparam int unsigned SEEN_W = 2;
  localparam int unsigned STALL_W = 3;
  localparam int unsigned STALL_MAX = 3;  // view to queue to select register

  logic sel_leave;
  itagl_t out_itag_r;
  itagl_t out_itag;
  logic in_event_r;
  logic in_event;
  logic have_region_r;
  logic have_region;
  logic [CCOL_W-1:0] last_ccol_r;
  logic [CCOL_W-1:0] last_ccol;
  logic [QROW_W-1:0] last_qrow_r;
  logic [QROW_W-1:0] last_qrow;
  logic out_stream_open_r;
  logic out_stream_open;
  logic [SEEN_W-1:0] seen_r;
  logic [SEEN_W-1:0] seen;
  logic watch_done;
  logic stream_closed;
  logic once_ok;
  logic region_order_ok;
  logic event_order_ok;
  logic stream_ok;

  logic watch_r;
  itagl_t watch_itag_r;
  logic [CCOL_W-1:0] watch_ccol_r;
  logic [QROW_W-1:0] watch_qrow_r;

  assign sel_leave = sel_valid && sel_ready;

  always_comb begin
    out_itag = out_itag_r;
    in_event = in_event_r;
    have_region = have_region_r;
    last_ccol = last_ccol_r;
    last_qrow = last_qrow_r;
    out_stream_open = out_stream_open_r;
    seen = seen_r;
    watch_done = 1'b0;
    stream_closed = 1'b0;
    once_ok = 1'b1;
    region_order_ok = 1'b1;
    event_order_ok = 1'b1;
    stream_ok = 1'b1;

    for (int k = 0; k < BEAT_SLOTS; k++) begin
      if (sel_leave && sel_beat.slot[k].valid) begin
        stream_ok = stream_ok && !stream_closed;

        // Event start
        if (sel_beat.slot[k].ev_start) begin
          event_order_ok = event_order_ok && !in_event;
          stream_ok = stream_ok && (sel_beat.slot[k].first_in_stream == !out_stream_open);
          in_event = 1'b1;
          have_region = 1'b0;
          out_stream_open = 1'b1;
        end
        event_order_ok = event_order_ok && in_event && (sel_itag[k] == out_itag);

        // Region
        if (sel_beat.slot[k].has_region) begin
          region_order_ok = region_order_ok && (!have_region ||
              ({sel_beat.slot[k].ccol, sel_beat.slot[k].qrow} > {last_ccol, last_qrow}));
          have_region = 1'b1;
          last_ccol = sel_beat.slot[k].ccol;
          last_qrow = sel_beat.slot[k].qrow;
          if (watch_r && (sel_itag[k] == watch_itag_r) && (sel_beat.slot[k].ccol == watch_ccol_r) &&
              (sel_beat.slot[k].qrow == watch_qrow_r)) begin
            once_ok = once_ok && (seen == '0);
            seen = SEEN_W'(1);
          end
        end

        // Event end
        if (sel_beat.slot[k].ev_end) begin
          if (watch_r && (sel_itag[k] == watch_itag_r)) begin
            once_ok = once_ok && (seen != '0);
            watch_done = 1'b1;
          end
          in_event = 1'b0;
          out_itag = out_itag + itagl_t'(1);
          if (sel_beat.slot[k].stream_end) begin
            out_stream_open = 1'b0;
            stream_closed   = 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_itag_r <= '0;
      in_event_r <= 1'b0;
      have_region_r <= 1'b0;
      last_ccol_r <= '0;
      last_qrow_r <= '0;
      out_stream_open_r <= 1'b0;
    end else if (i_clear) begin
      out_itag_r <= rw_head;
      in_event_r <= rw_started;
      have_region_r <= 1'b0;
      out_stream_open_r <= rw_stream_open;
    end else begin
      out_itag_r <= out_itag;
      in_event_r <= in_event;
      have_region_r <= have_region;
      last_ccol_r <= last_ccol;
      last_qrow_r <= last_qrow;
      out_stream_open_r <= out_stream_open;
    end
  end

  // WATCHED ENTRY
  // One region at a time is followed from its pop out of the EoC buffer to
  // the select output, where it must appear once before its event ends.
  int   pick_group;
  logic pick;

  always_comb begin
    pick = 1'b0;
    pick_group = 0;
    for (int g = NUM_GROUPS - 1; g >= 0; g--) begin
      if ((o_pop[g] != '0) && !i_ent[g][0].flag_only) begin
        pick = 1'b1;
        pick_group = g;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      watch_r <= 1'b0;
      seen_r  <= '0;
    end else if (!watch_r || watch_done) begin
      watch_r <= pick;
      watch_itag_r <= i_ent[pick_group][0].itag;
      watch_ccol_r <= CCOL_W'(pick_group * CCOL_PER_GROUP + 1) + CCOL_W'(i_ent[pick_group][0].gcol);
      watch_qrow_r <= i_ent[pick_group][0].qrow;
      seen_r <= '0;
    end else begin
      seen_r <= seen;
    end
  end

  // PROGRESS
  // Counted only while every EoC buffer is empty, so that the head event's
  // entries are all in the queues.
  logic [NUM_GROUPS-1:0] out_passed;
  logic out_complete;
  logic [STALL_W-1:0] stall_r;

  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      out_passed[g] = itag_older(out_itag_r, i_commit_ptr[g]);
    end
  end

  assign out_complete = itag_older(out_itag_r, i_alloc_ptr) && (&out_passed) && (&i_eoc_empty);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear || !out_complete || !sel_ready || sel_valid) begin
      stall_r <= '0;
    end else if (stall_r != '1) begin
      stall_r <= stall_r + STALL_W'(1);
    end
  end

  a_entry_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sel_leave |-> once_ok);

  a_region_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sel_leave |-> region_order_ok);

  a_event_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sel_leave |-> event_order_ok);

  a_stream_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sel_leave |-> stream_ok);

  a_progress :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stall_r <= STALL_W'(STALL_MAX));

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
