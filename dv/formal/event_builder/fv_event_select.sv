// Formal harness of the event select: an EoC buffer model and the writer's assumptions.
module fv_event_select
  import sby_pkg::*;
#(
    parameter int unsigned NUM_GROUPS = 2,
    parameter int unsigned WINDOW = 3,  // events allocated ahead of the output
    parameter int unsigned STALL_MAX = 2,  // view to select register
    parameter bit CLEAR = 1'b0,  // drive clears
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
    input logic       [NUM_GROUPS-1:0]      i_open_row,     // empty flag leaves out the open row
    input logic                             i_watch,        // follow the entry written now
    input logic       [GROUP_W_FV-1:0]      i_watch_group,
    input logic                             i_ready,
    input logic                             i_clear
);

  localparam int unsigned BUF_DEPTH = EOC_VIEW;
  localparam int unsigned BUF_CNT_W = $clog2(BUF_DEPTH + 1);
  localparam int unsigned ENDS_W = $clog2(BEAT_SLOTS + 1);

  // END-OF-COLUMN BUFFER MODEL
  // The committed pointer is the writer's ITAG, so it passes a segment as
  // soon as the segment's last entry is stored. Stored entries reach the view
  // only with i_show, which stands in for the prefetch of a long segment.
  // With i_open_row the empty flag is also high when the only stored entries
  // are one or two unshown entries of the segment being written, as the
  // buffer's flag is over a lone open combining row. The choice is left free
  // so that the stricter flag stays covered.
  sby_entry_t [NUM_GROUPS-1:0][BUF_DEPTH-1:0] buf_r;
  logic [NUM_GROUPS-1:0][BUF_CNT_W-1:0] buf_count_r;
  itagl_t [NUM_GROUPS-1:0] wr_itag_r;  // segment being written
  logic [NUM_GROUPS-1:0] wr_open_r;  // segment has entries
  logic [NUM_GROUPS-1:0][GCOL_W-1:0] wr_gcol_r;
  logic [NUM_GROUPS-1:0][QROW_W-1:0] wr_qrow_r;
  logic [NUM_GROUPS-1:0][BUF_CNT_W-1:0] shown_r;  // held entries already in the view
  itagl_t alloc_r;
  itagl_t out_itag_r;  // next event to leave the select

  logic [NUM_GROUPS-1:0][EOC_VIEW-1:0] view_valid;
  logic [NUM_GROUPS-1:0][POP_W-1:0] view_pop;
  logic [NUM_GROUPS-1:0] open_only;
  logic [NUM_GROUPS-1:0] buf_empty;
  logic [NUM_GROUPS-1:0] drained;
  logic clear;

  assign clear = CLEAR && i_clear;

  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      open_only[g] = (buf_count_r[g] <= BUF_CNT_W'(2)) && (shown_r[g] == '0);
      for (int k = 0; k < BUF_DEPTH; k++) begin
        if ((BUF_CNT_W'(k) < buf_count_r[g]) && (buf_r[g][k].itag != wr_itag_r[g])) begin
          open_only[g] = 1'b0;
        end
      end
      buf_empty[g] = (buf_count_r[g] == '0) || (i_open_row[g] && open_only[g]);
      drained[g] = (shown_r[g] == buf_count_r[g]) || buf_empty[g];
      for (int j = 0; j < EOC_VIEW; j++) begin
        view_valid[g][j] = BUF_CNT_W'(j) < shown_r[g];
      end
    end
  end

  // DUT
  // The select reads the buffer model's view as it reads the EoC buffers,
  // and forms the head flags itself.
  logic [NUM_GROUPS-1:0][EOC_VIEW-1:0] sel_pop;
  logic sel_valid;
  sby_beat_t sel_beat;
  itagl_t [BEAT_SLOTS-1:0] sel_itag;
  logic [BEAT_SLOTS-1:0] sel_seg_last;
  logic [EPS_W-1:0] sel_eps;
  logic [HIT_LIMIT_W-1:0] sel_hit_limit;
  logic sel_clk_req;
  itagl_t rw_head;
  logic rw_started;
  logic rw_stream_open;
  logic [EPS_W-1:0] rw_count;

  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      view_pop[g] = '0;
      for (int j = 0; j < EOC_VIEW; j++) begin
        view_pop[g] = view_pop[g] + POP_W'(sel_pop[g][j]);
      end
    end
  end

  sby_event_select #(
      .NUM_GROUPS(NUM_GROUPS)
  ) u_select (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_clear         (clear),
      .i_alloc_ptr     (alloc_r),
      .i_cfg           (i_cfg),
      .i_ent_valid     (view_valid),
      .i_ent           (buf_r),
      .o_pop           (sel_pop),
      .i_commit_ptr    (wr_itag_r),
      .i_eoc_empty     (buf_empty),
      .i_rw_head       (rw_head),
      .i_rw_started    (rw_started),
      .i_rw_stream_open(rw_stream_open),
      .i_rw_count      (rw_count),
      .i_rw_fmt        (i_cfg.fmt),
      .i_rw_eps        (i_cfg.events_per_stream),
      .i_rw_hit_limit  (i_cfg.hit_limit),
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
    end else if (clear) begin
      // The buffers drop every region and the writers restart at the
      // allocation pointer. No trigger is allocated in the clear's cycle.
      buf_count_r <= '0;
      wr_itag_r <= {NUM_GROUPS{alloc_r}};
      wr_open_r <= '0;
      shown_r <= '0;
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

  // EVENTS OUT
  // The stages behind the select are left out, so whatever leaves the
  // select has left the builder, and the rewind point is taken from it.
  logic leave;
  logic [ENDS_W-1:0] ends;
  logic in_event_r;
  logic in_event_nxt;
  logic stream_open_r;
  logic stream_open_nxt;
  logic [EPS_W-1:0] count_r;
  logic [EPS_W-1:0] count_nxt;

  assign leave = sel_valid && i_ready;

  always_comb begin
    ends = '0;
    in_event_nxt = in_event_r;
    stream_open_nxt = stream_open_r;
    count_nxt = count_r;
    for (int k = 0; k < BEAT_SLOTS; k++) begin
      if (leave && sel_beat.slot[k].valid) begin
        if (sel_beat.slot[k].first_in_stream) begin
          count_nxt = '0;
        end
        if (sel_beat.slot[k].ev_start) begin
          in_event_nxt = 1'b1;
          stream_open_nxt = 1'b1;
          count_nxt = count_nxt + EPS_W'(1);
        end
        if (sel_beat.slot[k].ev_end) begin
          ends = ends + ENDS_W'(1);
          in_event_nxt = 1'b0;
          stream_open_nxt = stream_open_nxt && !sel_beat.slot[k].stream_end;
        end
      end
    end
  end

  assign rw_head = out_itag_r + itagl_t'(ends);
  assign rw_started = in_event_nxt;
  assign rw_stream_open = stream_open_nxt;
  assign rw_count = count_nxt;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_itag_r <= '0;
      in_event_r <= 1'b0;
      stream_open_r <= 1'b0;
      count_r <= '0;
    end else begin
      out_itag_r <= rw_head;
      in_event_r <= in_event_nxt;
      stream_open_r <= stream_open_nxt;
      count_r <= count_nxt;
    end
  end

  // CHECKER
  sby_event_order_check #(
      .NUM_GROUPS(NUM_GROUPS),
      .STALL_MAX (STALL_MAX)
  ) u_check (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_clear         (clear),
      .i_sent_valid    (sel_valid),
      .i_sent_beat     (sel_beat),
      .i_sent_ready    (i_ready),
      .i_valid         (sel_valid),
      .i_beat          (sel_beat),
      .i_itag          (sel_itag),
      .i_ready         (i_ready),
      .i_pick          (i_watch && i_write[i_watch_group]),
      .i_pick_group    (i_watch_group),
      .i_pick_ent      (i_wr_ent[i_watch_group]),
      .i_alloc_ptr     (alloc_r),
      .i_commit_ptr    (wr_itag_r),
      .i_drained       (&drained)
  );

  // ASSUMPTIONS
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

  // COVER
  // An event that starts and ends in one beat is loaded while group 0 holds
  // only an unshown open row, so the walk decided it on the flag.
  logic open_load_r;
  logic beat_end;

  always_ff @(posedge i_clk) begin
    open_load_r <= i_rst_n && !clear && buf_empty[0] && (buf_count_r[0] != '0) &&
        (!sel_valid || i_ready);
  end

  always_comb begin
    beat_end = 1'b0;
    for (int k = 0; k < BEAT_SLOTS; k++) beat_end = beat_end || sel_beat.slot[k].ev_end;
  end

  c_open_row :
  cover property (@(posedge i_clk) i_rst_n && open_load_r && sel_valid &&
      sel_beat.slot[0].ev_start && beat_end);

endmodule
