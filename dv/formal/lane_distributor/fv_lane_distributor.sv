// Formal harness of the lane distributor and its four framers: deal, order and power-down.
module fv_lane_distributor
  import sby_pkg::*;
#(
    parameter int unsigned SEQ_W = 4
) (
    input logic                                   i_clk,
    input logic                                   i_rst_n,
    input logic          [           7:0]         i_service_period,
    input logic                                   i_valid,
    input sby_block_t                             i_block,  // data replaced by the sequence
    input logic                                   i_rb_valid,
    input logic          [ NUM_LANES-1:0]         i_lane_ready,
    input logic          [     SEQ_W-1:0]         i_index_a,  // held constant, below i_index_b
    input logic          [     SEQ_W-1:0]         i_index_b   // held constant
);

  localparam int unsigned LANE_W = $clog2(NUM_LANES);
  localparam int unsigned COUNT_W = LANE_W + 1;
  localparam int unsigned FMT_W = $bits(sby_fmt_t);
  localparam int unsigned CTRL_TYPE_W = 8;
  localparam int unsigned OCC_W = 3;
  localparam int unsigned SERVICE_W = 8;
  localparam logic [SEQ_W-1:0] SEQ_MAX = '1;
  localparam sby_fmt_t RESET_FMT = '{
      lane_code: LANES_1,
      chip_id: '0,
      chipid_en: 1'b0,
      tot_en: 1'b1,
      tree: 1'b0
  };
  localparam logic [BLOCK_W-1:0] IDLE_BLOCK = {CTRL_IDLE, (BLOCK_W - CTRL_TYPE_W)'(0)};

  sby_block_t block;
  sby_readback_t rb;
  logic ready;
  logic rb_full;
  logic [NUM_LANES-1:0] fr_valid;
  logic [NUM_LANES-1:0][BLOCK_W-1:0] fr_data;
  logic [NUM_LANES-1:0] fr_ctrl;
  logic [NUM_LANES-1:0] fr_ready;
  logic [NUM_LANES-1:0] fr_empty;
  logic [NUM_LANES-1:0] lane_pd;
  logic distrib_clk_req;
  logic [NUM_LANES-1:0] lane_valid;
  logic [NUM_LANES-1:0][BLOCK_W-1:0] lane_data;
  logic [NUM_LANES-1:0] lane_ctrl;
  logic [NUM_LANES-1:0] framer_clk_req;

  // DUT
  sby_lane_distributor u_distributor (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_service_period(i_service_period),
      .i_valid         (i_valid),
      .i_block         (block),
      .o_ready         (ready),
      .i_rb_valid      (i_rb_valid),
      .i_rb            (rb),
      .o_rb_full       (rb_full),
      .o_fr_valid      (fr_valid),
      .o_fr_data       (fr_data),
      .o_fr_ctrl       (fr_ctrl),
      .i_fr_ready      (fr_ready),
      .i_fr_empty      (fr_empty),
      .o_lane_pd       (lane_pd),
      .o_clk_req       (distrib_clk_req)
  );

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane
    sby_lane_framer u_framer (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_valid     (fr_valid[l]),
        .i_data      (fr_data[l]),
        .i_ctrl      (fr_ctrl[l]),
        .o_ready     (fr_ready[l]),
        .i_pd        (lane_pd[l]),
        .o_empty     (fr_empty[l]),
        .o_lane_valid(lane_valid[l]),
        .o_lane_data (lane_data[l]),
        .o_lane_ctrl (lane_ctrl[l]),
        .i_lane_ready(i_lane_ready[l]),
        .o_clk_req   (framer_clk_req[l])
    );
  end

  function automatic logic [COUNT_W-1:0] lane_count(input logic [LANE_CODE_W-1:0] code);
    case (code)
      LANES_1: lane_count = COUNT_W'(1);
      LANES_2: lane_count = COUNT_W'(2);
      default: lane_count = COUNT_W'(4);
    endcase
  endfunction

  // SOURCES
  // Data blocks carry their input sequence number, saturating so that the
  // tracked indices are never reused. Read-back blocks carry their own,
  // wrapping, since at most four wait.
  logic [SEQ_W-1:0] in_seq_r;
  logic [SEQ_W-1:0] rb_in_seq_r;
  logic accept;
  logic rb_push;

  always_comb begin
    block      = i_block;
    block.data = BLOCK_W'(in_seq_r);
    rb.addr    = '0;
    rb.data    = REG_DATA_W'(rb_in_seq_r);
  end

  assign accept  = i_valid && ready;
  assign rb_push = i_rb_valid && !rb_full;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_seq_r    <= '0;
      rb_in_seq_r <= '0;
    end else begin
      if (accept && in_seq_r != SEQ_MAX) begin
        in_seq_r <= in_seq_r + SEQ_W'(1);
      end
      if (rb_push) begin
        rb_in_seq_r <= rb_in_seq_r + SEQ_W'(1);
      end
    end
  end

  // INTERFACE EVENTS
  logic [NUM_LANES-1:0] push;
  logic [NUM_LANES-1:0] pop;
  logic [NUM_LANES-1:0] xfer;
  logic [NUM_LANES-1:0] lane_idle_block;
  logic [CTRL_TYPE_W-1:0] push_type;
  logic marker_push;
  logic rb_deal;
  logic data_deal;
  logic deal;
  logic [LANE_W-1:0] deal_lane;
  sby_fmt_t marker_fmt;

  assign push = fr_valid & fr_ready;
  assign push_type = fr_data[0][BLOCK_W-1-:CTRL_TYPE_W];
  assign marker_push = (push != '0) && fr_ctrl[0] && (push_type == CTRL_FORMAT);
  assign rb_deal = (push != '0) && fr_ctrl[0] && (push_type == CTRL_READBACK);
  assign data_deal = (push != '0) && !fr_ctrl[0];
  assign deal = rb_deal || data_deal;
  assign marker_fmt = sby_fmt_t'(fr_data[0][FMT_W-1:0]);

  always_comb begin
    deal_lane = '0;
    for (int l = 0; l < NUM_LANES; l++) begin
      if (push[l]) begin
        deal_lane = LANE_W'(l);
      end
    end
  end

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_xfer
    assign xfer[l] = lane_valid[l] && i_lane_ready[l];
    assign lane_idle_block[l] = lane_ctrl[l] && (lane_data[l] == IDLE_BLOCK);
    assign pop[l] = xfer[l] && !lane_idle_block[l];
  end

  // LANE OCCUPANCY
  logic [NUM_LANES-1:0][OCC_W-1:0] occ_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      occ_r <= '0;
    end else begin
      for (int l = 0; l < NUM_LANES; l++) begin
        occ_r[l] <= occ_r[l] + OCC_W'(push[l]) - OCC_W'(pop[l]);
      end
    end
  end

  // DEAL MODEL
  // A marker opens a format change. The first dealt block after the markers
  // restarts the deal at lane 0 with the marker's lane count.
  sby_fmt_t fmt_r;
  sby_fmt_t new_fmt_r;
  logic change_r;
  logic [NUM_LANES-1:0] marker_seen_r;
  logic [LANE_W-1:0] next_lane_r;
  logic [COUNT_W-1:0] count;
  logic [NUM_LANES-1:0] old_mask;
  logic [LANE_W-1:0] expect_lane;
  logic [COUNT_W-1:0] expect_count;
  sby_fmt_t expect_fmt;
  logic [COUNT_W-1:0] lane_after;
  logic [SEQ_W-1:0] rb_out_seq_r;
  logic [SEQ_W-1:0] rb_pending_r;
  logic [SERVICE_W-1:0] service_r;
  sby_fmt_t stream_fmt_r;

  assign count = lane_count(fmt_r.lane_code);
  assign old_mask = NUM_LANES'((1 << count) - 1);
  assign expect_lane = change_r ? '0 : next_lane_r;
  assign expect_fmt = change_r ? new_fmt_r : fmt_r;
  assign expect_count = lane_count(expect_fmt.lane_code);
  assign lane_after = COUNT_W'(expect_lane) + COUNT_W'(1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fmt_r         <= RESET_FMT;
      new_fmt_r     <= RESET_FMT;
      change_r      <= 1'b0;
      marker_seen_r <= '0;
      next_lane_r   <= '0;
      rb_out_seq_r  <= '0;
      rb_pending_r  <= '0;
      service_r     <= '0;
      stream_fmt_r  <= RESET_FMT;
    end else begin
      if (marker_push) begin
        change_r      <= 1'b1;
        new_fmt_r     <= marker_fmt;
        marker_seen_r <= marker_seen_r | push;
      end
      if (deal) begin
        fmt_r         <= expect_fmt;
        change_r      <= 1'b0;
        marker_seen_r <= '0;
        next_lane_r   <= (lane_after == expect_count) ? '0 : lane_after[LANE_W-1:0];
      end
      if (rb_deal) begin
        rb_out_seq_r <= rb_out_seq_r + SEQ_W'(1);
      end
      rb_pending_r <= rb_pending_r + SEQ_W'(rb_push) - SEQ_W'(rb_deal);
      if (rb_deal) begin
        service_r <= '0;
      end else if (data_deal && service_r != '1) begin
        service_r <= service_r + SERVICE_W'(1);
      end
      if (accept) begin
        stream_fmt_r <= i_block.fmt;
      end
    end
  end

  // TRACKED BLOCKS
  // Ahead counts the blocks in front of the tracked block in its lane.
  logic [1:0][SEQ_W-1:0] index;
  logic [1:0] enter;
  logic [1:0][NUM_LANES-1:0] seen_out;
  logic [1:0] entered_r;
  logic [1:0] left_r;
  logic [1:0][LANE_W-1:0] lane_r;
  logic [1:0][OCC_W-1:0] ahead_r;
  logic [1:0] track_ok;

  assign index = {i_index_b, i_index_a};

  for (genvar t = 0; t < 2; t++) begin : g_track
    assign enter[t] = accept && (in_seq_r == index[t]);

    for (genvar l = 0; l < NUM_LANES; l++) begin : g_out
      assign seen_out[t][l] = xfer[l] && !lane_ctrl[l] &&
          (lane_data[l] == BLOCK_W'(index[t]));
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        entered_r[t] <= 1'b0;
        left_r[t]    <= 1'b0;
        lane_r[t]    <= '0;
        ahead_r[t]   <= '0;
      end else begin
        if (enter[t]) begin
          entered_r[t] <= 1'b1;
          lane_r[t]    <= deal_lane;
          ahead_r[t]   <= occ_r[deal_lane] - OCC_W'(pop[deal_lane]);
        end else if (entered_r[t] && !left_r[t] && pop[lane_r[t]]) begin
          if (seen_out[t][lane_r[t]]) begin
            left_r[t] <= 1'b1;
          end else begin
            ahead_r[t] <= ahead_r[t] - OCC_W'(1);
          end
        end
      end
    end

    // Leaves once, from its own lane, only after entering and only when
    // nothing is ahead of it; a block popped from its lane while nothing is
    // ahead must be it.
    always_comb begin
      track_ok[t] = 1'b1;
      if (enter[t] && !(data_deal && fr_data[0] == BLOCK_W'(index[t]))) begin
        track_ok[t] = 1'b0;
      end
      for (int l = 0; l < NUM_LANES; l++) begin
        if (seen_out[t][l] && (!entered_r[t] || left_r[t] || lane_r[t] != LANE_W'(l) ||
            ahead_r[t] != '0)) begin
          track_ok[t] = 1'b0;
        end
      end
      if (entered_r[t] && !left_r[t] && ahead_r[t] == '0 && pop[lane_r[t]] &&
          !seen_out[t][lane_r[t]]) begin
        track_ok[t] = 1'b0;
      end
    end
  end

  // TRACKING LEMMAS
  // These tie the tracked positions to the framer storage, so that the
  // induction only starts from states that reset can reach.
  logic [NUM_LANES-1:0][1:0] framer_count;
  logic [NUM_LANES-1:0][1:0][BLOCK_W:0] framer_entry;  // data and ctrl, entry 0 is the head
  logic lemma_ok;

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_peek
    assign framer_count[l] = g_lane[l].u_framer.count_r;
    for (genvar e = 0; e < 2; e++) begin : g_entry
      assign framer_entry[l][e] = g_lane[l].u_framer.entry_r[e];
    end
  end

  always_comb begin
    lemma_ok = 1'b1;
    for (int l = 0; l < NUM_LANES; l++) begin
      if (OCC_W'(framer_count[l]) != occ_r[l] || occ_r[l] > OCC_W'(2)) begin
        lemma_ok = 1'b0;
      end
    end
    for (int t = 0; t < 2; t++) begin
      if (entered_r[t] != (in_seq_r > index[t]) || (left_r[t] && !entered_r[t])) begin
        lemma_ok = 1'b0;
      end
      if (entered_r[t] && !left_r[t] && (ahead_r[t] >= occ_r[lane_r[t]] ||
          framer_entry[lane_r[t]][ahead_r[t][0]] != {BLOCK_W'(index[t]), 1'b0})) begin
        lemma_ok = 1'b0;
      end
      for (int l = 0; l < NUM_LANES; l++) begin
        for (int e = 0; e < 2; e++) begin
          if (OCC_W'(e) < occ_r[l] && framer_entry[l][e] == {BLOCK_W'(index[t]), 1'b0} &&
              !(entered_r[t] && !left_r[t] && lane_r[t] == LANE_W'(l) && ahead_r[t] == OCC_W'(e)))
              begin
            lemma_ok = 1'b0;
          end
        end
      end
    end
    if (entered_r == 2'b11 && left_r == 2'b00 && lane_r[0] == lane_r[1] &&
        ahead_r[0] >= ahead_r[1]) begin
      lemma_ok = 1'b0;
    end
  end

  // CHECKS
  logic accept_pushes;
  logic deal_ok;
  logic marker_ok;
  logic occupancy_ok;
  logic power_ok;
  logic readback_ok;
  logic progress_ok;
  logic pair_ok;
  logic idle_ready_ok;

  assign accept_pushes = !accept || (data_deal && fr_data[0] == block.data);

  assign deal_ok = !deal || ((push & (push - NUM_LANES'(1))) == '0 && deal_lane == expect_lane &&
      (!change_r || marker_seen_r == old_mask) && (!data_deal || i_block.fmt == expect_fmt) &&
      (!data_deal || accept));

  assign marker_ok = !marker_push || (((push & ~old_mask) == '0) && ((push & marker_seen_r) == '0)
      && (!change_r || marker_fmt == new_fmt_r) && (marker_fmt != fmt_r) && !deal &&
      (fr_data[0][BLOCK_W-CTRL_TYPE_W-1:FMT_W] == '0));

  always_comb begin
    occupancy_ok = (fr_valid & ~fr_ready) == '0;
    for (int l = 0; l < NUM_LANES; l++) begin
      if (occ_r[l] > OCC_W'(2) || fr_empty[l] != (occ_r[l] == '0)) begin
        occupancy_ok = 1'b0;
      end
      if (lane_valid[l] && (lane_idle_block[l] != (occ_r[l] == '0))) begin
        occupancy_ok = 1'b0;
      end
      if (push[l] && (lane_pd[l] || fr_data[l] != fr_data[0] || fr_ctrl[l] != fr_ctrl[0])) begin
        occupancy_ok = 1'b0;
      end
    end
  end

  assign power_ok = ((lane_valid & lane_pd) == '0) && ((lane_valid | lane_pd) == '1) &&
      ((lane_pd & ~fr_empty) == '0);

  assign readback_ok = (rb_pending_r <= SEQ_W'(READBACK_DEPTH)) &&
      (rb_full == (rb_pending_r == SEQ_W'(READBACK_DEPTH))) && (!rb_deal || (rb_pending_r != '0
      && fr_data[0][BLOCK_W-CTRL_TYPE_W-1-:REG_ADDR_W+REG_DATA_W] == {
      REG_ADDR_W'(0), REG_DATA_W'(rb_out_seq_r)} && (!i_valid || service_r >= i_service_period)));

  // A waiting read-back block goes out at once when no data waits, and when
  // its service period has passed. Data goes out whenever no read-back block
  // is due. Both wait for a format change that the next block needs.
  logic fmt_pending;
  logic rb_due;
  logic expect_lane_free;

  assign fmt_pending = change_r || (i_valid && i_block.first && i_block.fmt != fmt_r);
  assign rb_due = (rb_pending_r != '0) && (!i_valid || service_r >= i_service_period);
  assign expect_lane_free = fr_ready[expect_lane];
  assign progress_ok = fmt_pending || !expect_lane_free || (rb_due ? rb_deal : (!i_valid || accept));

  assign pair_ok = (!entered_r[1] || entered_r[0]) &&
      (!left_r[1] || left_r[0] || lane_r[1] != lane_r[0]);

  // Ready while i_valid is low follows the distributor's own state, never the block.
  assign idle_ready_ok = i_valid || (ready == (!u_distributor.change_r && !u_distributor.rb_due &&
      u_distributor.lane_free));

  // PROPERTIES
`ifdef FORMAL
  logic first_r = 1'b1;
  logic live_r = 1'b0;
  logic hold_r;
  sby_block_t block_r;
  logic [1:0][SEQ_W-1:0] index_r;

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
    if (!i_rst_n) begin
      live_r <= 1'b1;
    end
    hold_r  <= i_rst_n && i_valid && !ready;
    block_r <= block;
    index_r <= index;
  end

  m_reset_first :
  assume property (@(posedge i_clk) !first_r || !i_rst_n);
  m_index_constant :
  assume property (@(posedge i_clk) first_r || index == index_r);
  m_index_order :
  assume property (@(posedge i_clk) i_index_a < i_index_b && i_index_b != SEQ_MAX);
  m_block_held :
  assume property (@(posedge i_clk) !hold_r || !i_rst_n || (i_valid && block == block_r));
  m_stream_format :
  assume property (@(posedge i_clk) !i_valid || i_block.first || i_block.fmt == stream_fmt_r);
  m_lane_code :
  assume property (@(posedge i_clk) i_block.fmt.lane_code != 2'd3);
  m_service_period :
  assume property (@(posedge i_clk) i_service_period != '0);

`ifdef FV_TRACK
  // Proved by the prove and readback tasks, so the induction takes them as given.
  m_accept_pushes :
  assume property (@(posedge i_clk) !live_r || !i_rst_n || accept_pushes);
  m_deal_order :
  assume property (@(posedge i_clk) !live_r || !i_rst_n || deal_ok);
  m_markers :
  assume property (@(posedge i_clk) !live_r || !i_rst_n || marker_ok);
  m_occupancy :
  assume property (@(posedge i_clk) !live_r || !i_rst_n || occupancy_ok);
  m_power_down :
  assume property (@(posedge i_clk) !live_r || !i_rst_n || power_ok);
  m_reset_lanes :
  assume property (@(posedge i_clk) !live_r || i_rst_n || lane_valid == '0);
  m_readback :
  assume property (@(posedge i_clk) !live_r || !i_rst_n || readback_ok);
  m_progress :
  assume property (@(posedge i_clk) !live_r || !i_rst_n || progress_ok);

  a_tracked :
  assert property (@(posedge i_clk) !live_r || !i_rst_n || (&track_ok));
  a_tracked_pair :
  assert property (@(posedge i_clk) !live_r || pair_ok);
  a_tracking_lemmas :
  assert property (@(posedge i_clk) !live_r || lemma_ok);
`elsif FV_READBACK
  a_readback :
  assert property (@(posedge i_clk) !live_r || !i_rst_n || readback_ok);
  a_progress :
  assert property (@(posedge i_clk) !live_r || !i_rst_n || progress_ok);
`else
  a_accept_pushes :
  assert property (@(posedge i_clk) !live_r || !i_rst_n || accept_pushes);
  a_deal_order :
  assert property (@(posedge i_clk) !live_r || !i_rst_n || deal_ok);
  a_markers :
  assert property (@(posedge i_clk) !live_r || !i_rst_n || marker_ok);
  a_occupancy :
  assert property (@(posedge i_clk) !live_r || !i_rst_n || occupancy_ok);
  a_power_down :
  assert property (@(posedge i_clk) !live_r || !i_rst_n || power_ok);
  a_reset_lanes :
  assert property (@(posedge i_clk) !live_r || i_rst_n || lane_valid == '0);
  a_ready_without_block :
  assert property (@(posedge i_clk) !live_r || !i_rst_n || idle_ready_ok);
`endif

  c_pair_two_lanes :
  cover property (@(posedge i_clk) live_r && left_r == 2'b11 && lane_r[0] != lane_r[1]);
  c_change_with_backlog :
  cover property (@(posedge i_clk) live_r && i_rst_n && change_r && deal && fmt_r.lane_code ==
      LANES_4 && expect_fmt.lane_code == LANES_1 && occ_r[3] != '0);
  c_readback_after_period :
  cover property (@(posedge i_clk) live_r && i_rst_n && rb_deal && i_valid);
`else
  a_accept_pushes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept_pushes);
  a_deal_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) deal_ok);
  a_markers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) marker_ok);
  a_occupancy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) occupancy_ok);
  a_power_down :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) power_ok);
  a_reset_lanes :
  assert property (@(posedge i_clk) !i_rst_n |-> lane_valid == '0);
  a_ready_without_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) idle_ready_ok);
  a_readback :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) readback_ok);
  a_progress :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) progress_ok);
  a_tracked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &track_ok);
  a_tracked_pair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pair_ok);
`endif

endmodule
