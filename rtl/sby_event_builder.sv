// Event builder: entry queues, then admission, hit limit and marks in three pipeline stages.
module sby_event_builder
  import sby_pkg::*;
(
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

  localparam int unsigned QUEUE_DEPTH = 6;  // entries held per group
  localparam int unsigned QUEUE_CNT_W = $clog2(QUEUE_DEPTH + 1);

  // QUEUE TO SELECT
  logic [NUM_GROUPS-1:0][EOC_VIEW-1:0] queue_valid;
  sby_entry_t [NUM_GROUPS-1:0][EOC_VIEW-1:0] queue_ent;
  logic [NUM_GROUPS-1:0][POP_W-1:0] queue_pop;
  logic [NUM_GROUPS-1:0] queue_empty;
  logic [NUM_GROUPS-1:0] queue_clk_req;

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
  // Each group's entries pass through a short queue, so the buffer pop only
  // depends on the queue's own count and the view's valid prefix, and the
  // select works on registered entries. With six entries a group refills
  // while the select drains it, so one long segment still gives about three
  // regions per cycle.
  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_queue
    logic [QUEUE_CNT_W-1:0] count_r;
    logic [QUEUE_CNT_W-1:0] count_nxt;
    sby_entry_t [QUEUE_DEPTH-1:0] ent_r;
    sby_entry_t [QUEUE_DEPTH-1:0] ent_nxt;
    logic [QUEUE_CNT_W-1:0] room;
    logic [QUEUE_CNT_W-1:0] kept;
    logic [POP_W-1:0] shown;

    assign room = QUEUE_CNT_W'(QUEUE_DEPTH) - count_r;
    assign kept = count_r - QUEUE_CNT_W'(queue_pop[g]);

    always_comb begin
      shown = '0;
      for (int j = 0; j < EOC_VIEW; j++) begin
        shown = shown + POP_W'(i_ent_valid[g][j]);
      end
      if (i_clear) begin
        o_pop[g] = '0;
      end else if (QUEUE_CNT_W'(shown) > room) begin
        o_pop[g] = POP_W'(room);
      end else begin
        o_pop[g] = shown;
      end
    end

    // The next queue is formed for every pop count first, so the select's
    // pop, which arrives last, only drives the final mux.
    sby_entry_t [EOC_VIEW:0][QUEUE_DEPTH-1:0] shifted;

    always_comb begin
      for (int p = 0; p <= EOC_VIEW; p++) begin
        for (int k = 0; k < QUEUE_DEPTH; k++) begin
          shifted[p][k] = ent_r[k];
          if (k + p < int'(count_r)) begin
            shifted[p][k] = ent_r[(k+p)%QUEUE_DEPTH];
          end else begin
            for (int j = 0; j < EOC_VIEW; j++) begin
              if ((k + p == int'(count_r) + j) && (j < int'(o_pop[g]))) begin
                shifted[p][k] = i_ent[g][j];
              end
            end
          end
        end
      end

      ent_nxt = shifted[0];
      for (int p = 1; p <= EOC_VIEW; p++) begin
        if (queue_pop[g] == POP_W'(p)) begin
          ent_nxt = shifted[p];
        end
      end
      count_nxt = i_clear ? '0 : kept + QUEUE_CNT_W'(o_pop[g]);
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        count_r <= '0;
      end else begin
        count_r <= count_nxt;
      end
    end

    // Entries are qualified by the count, so they need no reset
    always_ff @(posedge i_clk) begin
      ent_r <= ent_nxt;
    end

    always_comb begin
      for (int j = 0; j < EOC_VIEW; j++) begin
        queue_valid[g][j] = QUEUE_CNT_W'(j) < count_r;
        queue_ent[g][j]   = ent_r[j];
      end
    end

    assign queue_empty[g]   = (count_r == '0) && i_eoc_empty[g];
    assign queue_clk_req[g] = i_clear || (o_pop[g] != '0) || (queue_pop[g] != '0);
  end

  sby_event_select u_select (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_clear         (i_clear),
      .i_alloc_ptr     (i_alloc_ptr),
      .i_cfg           (i_cfg),
      .i_ent_valid     (queue_valid),
      .i_ent           (queue_ent),
      .o_pop           (queue_pop),
      .i_commit_ptr    (i_commit_ptr),
      .i_eoc_empty     (queue_empty),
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

  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_queue_check
    a_queue_pop_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        QUEUE_CNT_W'(queue_pop[g]) <= g_queue[g].count_r);

    a_queue_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        g_queue[g].count_r <= QUEUE_CNT_W'(QUEUE_DEPTH));

    a_queue_pop_shown :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pop[g] <= g_queue[g].shown);

    a_queue_clock_rule :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !queue_clk_req[g] |->
        ((g_queue[g].count_nxt == g_queue[g].count_r) && (g_queue[g].ent_nxt == g_queue[g].ent_r)));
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
