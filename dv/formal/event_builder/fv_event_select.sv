// Formal harness of the event select: region and event order, streams, delivery and progress.
module fv_event_select
  import sby_pkg::*;
#(
    parameter int unsigned NUM_GROUPS = 2,
    parameter int unsigned WINDOW = 3,  // events allocated ahead of the output
    parameter int unsigned STALL_MAX = 2,  // view to select register
    localparam int unsigned GROUP_W_FV = $clog2(NUM_GROUPS)
) (
    input logic                             i_clk,
    input logic                             i_rst_n,
    input sby_cfg_t                         i_cfg,          // held constant
    input logic                             i_alloc,
    input logic       [NUM_GROUPS-1:0]      i_write,
    input sby_entry_t [NUM_GROUPS-1:0]      i_wr_ent,
    input logic       [NUM_GROUPS-1:0]      i_close_empty,  // end a segment without entries
    input logic       [NUM_GROUPS-1:0]      i_show,         // show every held entry
    input logic                             i_watch,        // follow the entry written now
    input logic       [GROUP_W_FV-1:0]      i_watch_group,
    input logic                             i_ready
);

  localparam int unsigned BUF_DEPTH = EOC_VIEW;
  localparam int unsigned BUF_CNT_W = $clog2(BUF_DEPTH + 1);
  localparam int unsigned SEEN_W = 2;
  localparam int unsigned STALL_W = 4;

  // END-OF-COLUMN BUFFER MODEL
  // The committed pointer is the writer's ITAG, so it passes a segment as
  // soon as the segment's last entry is stored. Stored entries reach the view
  // only with i_show, which stands in for the prefetch of a long segment.
  sby_entry_t [NUM_GROUPS-1:0][BUF_DEPTH-1:0] buf_r;
  logic [NUM_GROUPS-1:0][BUF_CNT_W-1:0] buf_count_r;
  itagl_t [NUM_GROUPS-1:0] wr_itag_r;  // segment being written
  logic [NUM_GROUPS-1:0] wr_open_r;  // segment has entries
  logic [NUM_GROUPS-1:0][GCOL_W-1:0] wr_gcol_r;
  logic [NUM_GROUPS-1:0][QROW_W-1:0] wr_qrow_r;
  logic [NUM_GROUPS-1:0][BUF_CNT_W-1:0] shown_r;  // held entries already in the view
  itagl_t alloc_r;
  itagl_t out_itag_r;  // event leaving or next to leave

  logic [NUM_GROUPS-1:0][EOC_VIEW-1:0] view_valid;
  logic [NUM_GROUPS-1:0][POP_W-1:0] view_pop;
  logic [NUM_GROUPS-1:0] buf_empty;

  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      buf_empty[g] = buf_count_r[g] == '0;
      for (int j = 0; j < EOC_VIEW; j++) begin
        view_valid[g][j] = BUF_CNT_W'(j) < shown_r[g];
      end
    end
  end

  // DUT
  // The entry queue is proved on its own, so the select reads the buffer
  // model directly, with the head flags the queue guarantees.
  logic [NUM_GROUPS-1:0][EOC_VIEW-1:0] view_at_head;
  logic [NUM_GROUPS-1:0][EOC_VIEW-1:0] view_at_next;
  logic [NUM_GROUPS-1:0][EOC_VIEW-1:0] sel_pop;
  itagl_t head;
  logic [1:0] head_step;
  logic sel_valid;
  sby_beat_t sel_beat;
  itagl_t [BEAT_SLOTS-1:0] sel_itag;
  logic [BEAT_SLOTS-1:0] sel_seg_last;
  logic [EPS_W-1:0] sel_eps;
  logic [HIT_LIMIT_W-1:0] sel_hit_limit;
  logic sel_clk_req;

  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      view_pop[g] = '0;
      for (int j = 0; j < EOC_VIEW; j++) begin
        view_at_head[g][j] = buf_r[g][j].itag == head;
        view_at_next[g][j] = buf_r[g][j].itag == (head + itagl_t'(1));
        view_pop[g] = view_pop[g] + POP_W'(sel_pop[g][j]);
      end
    end
  end

  sby_event_select #(
      .NUM_GROUPS(NUM_GROUPS)
  ) u_select (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_clear         (1'b0),
      .i_alloc_ptr     (alloc_r),
      .i_cfg           (i_cfg),
      .i_ent_valid     (view_valid),
      .i_ent           (buf_r),
      .i_at_head       (view_at_head),
      .i_at_next       (view_at_next),
      .o_pop           (sel_pop),
      .i_commit_ptr    (wr_itag_r),
      .i_eoc_empty     (buf_empty),
      .o_head          (head),
      .o_head_step     (head_step),
      .i_rw_head       ('0),
      .i_rw_started    (1'b0),
      .i_rw_stream_open(1'b0),
      .i_rw_count      ('0),
      .i_rw_fmt        ('0),
      .i_rw_eps        ('0),
      .i_rw_hit_limit  ('0),
      .o_valid         (sel_valid),
      .o_beat          (sel_beat),
      .o_itag          (sel_itag),
      .o_seg_last      (sel_seg_last),
      .o_eps           (sel_eps),
      .o_hit_limit     (sel_hit_limit),
      .i_ready         (i_ready),
      .o_clk_req       (sel_clk_req)
  );

  // BUFFER UPDATE
  logic [NUM_GROUPS-1:0][BUF_CNT_W-1:0] kept;
  logic [NUM_GROUPS-1:0] room;
  logic [NUM_GROUPS-1:0] can_write;
  logic [NUM_GROUPS-1:0] key_after;
  logic [NUM_GROUPS-1:0] close;
  sby_entry_t [NUM_GROUPS-1:0][BUF_DEPTH-1:0] buf_nxt;

  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      kept[g] = buf_count_r[g] - BUF_CNT_W'(view_pop[g]);
      room[g] = kept[g] < BUF_CNT_W'(BUF_DEPTH);
      can_write[g] = room[g] && (wr_itag_r[g] != alloc_r);
      key_after[g] = !wr_open_r[g] ||
          ({i_wr_ent[g].gcol, i_wr_ent[g].qrow} > {wr_gcol_r[g], wr_qrow_r[g]});
      close[g] = (i_write[g] && i_wr_ent[g].seg_end) || i_close_empty[g];
      for (int k = 0; k < BUF_DEPTH; k++) begin
        buf_nxt[g][k] = buf_r[g][k];
        if (k + int'(view_pop[g]) < BUF_DEPTH) begin
          buf_nxt[g][k] = buf_r[g][k+int'(view_pop[g])];
        end
        if (i_write[g] && (BUF_CNT_W'(k) == kept[g])) begin
          buf_nxt[g][k] = i_wr_ent[g];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      buf_count_r <= '0;
      wr_itag_r <= '0;
      wr_open_r <= '0;
      wr_gcol_r <= '0;
      wr_qrow_r <= '0;
      shown_r <= '0;
      alloc_r <= '0;
    end else begin
      for (int g = 0; g < NUM_GROUPS; g++) begin
        buf_count_r[g] <= kept[g] + BUF_CNT_W'(i_write[g]);
        if (close[g]) begin
          wr_itag_r[g] <= wr_itag_r[g] + itagl_t'(1);
          wr_open_r[g] <= 1'b0;
        end else if (i_write[g]) begin
          wr_open_r[g] <= 1'b1;
        end
        if (i_write[g]) begin
          wr_gcol_r[g] <= i_wr_ent[g].gcol;
          wr_qrow_r[g] <= i_wr_ent[g].qrow;
        end
        if (i_show[g]) begin
          shown_r[g] <= kept[g] + BUF_CNT_W'(i_write[g]);
        end else begin
          shown_r[g] <= shown_r[g] - BUF_CNT_W'(view_pop[g]);
        end
      end
      if (i_alloc && (IN_FLIGHT_W'(alloc_r - out_itag_r) < IN_FLIGHT_W'(WINDOW))) begin
        alloc_r <= alloc_r + itagl_t'(1);
      end
    end
    buf_r <= buf_nxt;
  end

  // OUTPUT TRACKING
  // The beat is checked slot by slot against the event, region key and
  // stream state left by the slots before it.
  logic in_event_r;
  logic have_region_r;
  logic [CCOL_W-1:0] last_ccol_r;
  logic [QROW_W-1:0] last_qrow_r;
  logic stream_open_r;
  logic [SEEN_W-1:0] seen_r;

  logic watch_r;
  itagl_t watch_itag_r;
  logic watch_flag_r;
  logic [CCOL_W-1:0] watch_ccol_r;
  logic [QROW_W-1:0] watch_qrow_r;

  logic leave;
  itagl_t out_itag;
  logic in_event;
  logic have_region;
  logic [CCOL_W-1:0] last_ccol;
  logic [QROW_W-1:0] last_qrow;
  logic stream_open;
  logic [SEEN_W-1:0] seen;
  logic stream_closed;
  logic once_ok;
  logic region_order_ok;
  logic event_order_ok;
  logic stream_ok;

  assign leave = sel_valid && i_ready;

  always_comb begin
    out_itag = out_itag_r;
    in_event = in_event_r;
    have_region = have_region_r;
    last_ccol = last_ccol_r;
    last_qrow = last_qrow_r;
    stream_open = stream_open_r;
    seen = seen_r;
    stream_closed = 1'b0;
    once_ok = 1'b1;
    region_order_ok = 1'b1;
    event_order_ok = 1'b1;
    stream_ok = 1'b1;

    for (int k = 0; k < BEAT_SLOTS; k++) begin
      if (leave && sel_beat.slot[k].valid) begin
        stream_ok = stream_ok && !stream_closed;

        // Event start
        if (sel_beat.slot[k].ev_start) begin
          event_order_ok = event_order_ok && !in_event;
          stream_ok = stream_ok && (sel_beat.slot[k].first_in_stream == !stream_open);
          in_event = 1'b1;
          have_region = 1'b0;
          stream_open = 1'b1;
        end
        event_order_ok = event_order_ok && in_event && (sel_itag[k] == out_itag);

        // Region
        if (sel_beat.slot[k].has_region) begin
          region_order_ok = region_order_ok && (!have_region ||
              ({sel_beat.slot[k].ccol, sel_beat.slot[k].qrow} > {last_ccol, last_qrow}));
          have_region = 1'b1;
          last_ccol = sel_beat.slot[k].ccol;
          last_qrow = sel_beat.slot[k].qrow;
          if (watch_r && !watch_flag_r && (sel_itag[k] == watch_itag_r) &&
              (sel_beat.slot[k].ccol == watch_ccol_r) && (sel_beat.slot[k].qrow == watch_qrow_r)) begin
            once_ok = once_ok && (seen == '0);
            seen = SEEN_W'(1);
          end
        end

        // Event end
        if (sel_beat.slot[k].ev_end) begin
          if (watch_r && (sel_itag[k] == watch_itag_r)) begin
            once_ok = once_ok && (watch_flag_r ? sel_beat.slot[k].ev_trunc : (seen != '0));
          end
          in_event = 1'b0;
          out_itag = out_itag + itagl_t'(1);
          if (sel_beat.slot[k].stream_end) begin
            stream_open = 1'b0;
            stream_closed = 1'b1;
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
      stream_open_r <= 1'b0;
      seen_r <= '0;
    end else begin
      out_itag_r <= out_itag;
      in_event_r <= in_event;
      have_region_r <= have_region;
      last_ccol_r <= last_ccol;
      last_qrow_r <= last_qrow;
      stream_open_r <= stream_open;
      seen_r <= seen;
    end
  end

  // WATCHED ENTRY
  logic watch_now;

  assign watch_now = i_watch && !watch_r && i_write[i_watch_group];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      watch_r <= 1'b0;
      watch_itag_r <= '0;
      watch_flag_r <= 1'b0;
      watch_ccol_r <= '0;
      watch_qrow_r <= '0;
    end else if (watch_now) begin
      watch_r <= 1'b1;
      watch_itag_r <= wr_itag_r[i_watch_group];
      watch_flag_r <= i_wr_ent[i_watch_group].flag_only;
      watch_ccol_r <= CCOL_W'(int'(i_watch_group) * CCOL_PER_GROUP + 1) +
          CCOL_W'(i_wr_ent[i_watch_group].gcol);
      watch_qrow_r <= i_wr_ent[i_watch_group].qrow;
    end
  end

  // PROGRESS
  // The event next to leave is complete once it is allocated, every group's
  // committed pointer has passed it and every stored entry is in view.
  logic [NUM_GROUPS-1:0] passed;
  logic complete;
  logic [STALL_W-1:0] stall_r;

  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      passed[g] = (wr_itag_r[g] != out_itag_r) &&
          (IN_FLIGHT_W'(wr_itag_r[g] - out_itag_r) <= IN_FLIGHT_W'(WINDOW));
    end
  end

  assign complete = (alloc_r != out_itag_r) && (&passed) && (shown_r == buf_count_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !complete || !i_ready || sel_valid) begin
      stall_r <= '0;
    end else if (stall_r != '1) begin
      stall_r <= stall_r + STALL_W'(1);
    end
  end

  // PROPERTIES
  logic first_r = 1'b1;
  sby_cfg_t cfg_r;

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
    cfg_r   <= i_cfg;
  end

  m_reset_first :
  assume property (@(posedge i_clk) i_rst_n == !first_r);
  m_cfg_constant :
  assume property (@(posedge i_clk) first_r || (i_cfg == cfg_r));
  m_eps_range :
  assume property (@(posedge i_clk) (i_cfg.events_per_stream != '0) &&
      (i_cfg.events_per_stream <= EPS_W'(MAX_EPS)));
  m_watch_group :
  assume property (@(posedge i_clk) int'(i_watch_group) < NUM_GROUPS);

  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_env
    m_write_room :
    assume property (@(posedge i_clk) !i_write[g] || can_write[g]);
    m_write_itag :
    assume property (@(posedge i_clk) !i_write[g] || (i_wr_ent[g].itag == wr_itag_r[g]));
    m_write_key :
    assume property (@(posedge i_clk) !i_write[g] || i_wr_ent[g].flag_only || key_after[g]);
    m_flag_ends :
    assume property (@(posedge i_clk) !i_write[g] || !i_wr_ent[g].flag_only ||
        i_wr_ent[g].seg_end);
    m_gcol_range :
    assume property (@(posedge i_clk) !i_write[g] ||
        (i_wr_ent[g].gcol < GCOL_W'(CCOL_PER_GROUP)));
    m_close_empty :
    assume property (@(posedge i_clk) !i_close_empty[g] ||
        (!i_write[g] && !wr_open_r[g] && (wr_itag_r[g] != alloc_r)));
  end

`ifdef FV_ONCE
  a_once :
  assert property (@(posedge i_clk) first_r || once_ok);
`endif
`ifdef FV_ORDER
  a_region_order :
  assert property (@(posedge i_clk) first_r || region_order_ok);
  a_event_order :
  assert property (@(posedge i_clk) first_r || event_order_ok);
  a_stream :
  assert property (@(posedge i_clk) first_r || stream_ok);
`endif
`ifdef FV_PROGRESS
  a_progress :
  assert property (@(posedge i_clk) first_r || (stall_r <= STALL_W'(STALL_MAX)));
`endif

  c_two_groups :
  cover property (@(posedge i_clk) !first_r && leave && sel_beat.slot[0].has_region &&
      sel_beat.slot[1].has_region && (sel_beat.slot[1].ccol > CCOL_W'(CCOL_PER_GROUP)) &&
      (sel_beat.slot[0].ccol <= CCOL_W'(CCOL_PER_GROUP)));
  c_two_events :
  cover property (@(posedge i_clk) !first_r && leave && sel_beat.slot[2].ev_start &&
      sel_beat.slot[2].has_region);
  c_watch_seen :
  cover property (@(posedge i_clk) !first_r && (seen_r != '0) &&
      (out_itag_r == watch_itag_r + itagl_t'(1)) && (watch_itag_r != '0));
  c_second_stream :
  cover property (@(posedge i_clk) !first_r && leave && sel_beat.slot[0].first_in_stream &&
      (out_itag_r != '0));

endmodule
