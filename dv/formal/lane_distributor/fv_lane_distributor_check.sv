// Lane distributor checker, proved by sby and bound into the top-level testbench.
module fv_lane_distributor_check
  import sby_pkg::*;
#(
    parameter int unsigned SEQ_W = 4,
    parameter int unsigned TRACK_EVERY = 7  // accepted blocks from one tracked pair to the next
) (
    input logic                                          i_clk,
    input logic                                          i_rst_n,
    input logic                    [7:0]                 i_service_period,
    // DISTRIBUTOR PORTS
    input logic                                          i_valid,
    input sby_block_t                                    i_block,
    input logic                                          i_ready,
    input logic                                          i_rb_valid,
    input sby_readback_t                                 i_rb,
    input logic                                          i_rb_full,
    input logic          [NUM_LANES-1:0]                 i_fr_valid,
    input logic          [NUM_LANES-1:0][BLOCK_W-1:0]    i_fr_data,
    input logic          [NUM_LANES-1:0]                 i_fr_ctrl,
    input logic          [NUM_LANES-1:0]                 i_fr_ready,
    input logic          [NUM_LANES-1:0]                 i_fr_empty,
    input logic          [NUM_LANES-1:0]                 i_lane_pd,
    // FRAMERS
    input logic          [NUM_LANES-1:0]                 i_lane_valid,
    input logic          [NUM_LANES-1:0][BLOCK_W-1:0]    i_lane_data,
    input logic          [NUM_LANES-1:0]                 i_lane_ctrl,
    input logic          [NUM_LANES-1:0]                 i_lane_ready,
    input logic          [NUM_LANES-1:0][1:0]            i_framer_count,
    input logic          [NUM_LANES-1:0][1:0][BLOCK_W:0] i_framer_entry,  // data and ctrl, entry 0 is the head
    // TRACKED BLOCKS
    input logic              [SEQ_W-1:0]                 i_index_a,  // formal only, below i_index_b
    input logic              [SEQ_W-1:0]                 i_index_b  // formal only
);

  localparam int unsigned LANE_W = $clog2(NUM_LANES);
  localparam int unsigned COUNT_W = LANE_W + 1;
  localparam int unsigned FMT_W = $bits(sby_fmt_t);
  localparam int unsigned CTRL_TYPE_W = 8;
  localparam int unsigned OCC_W = 3;
  localparam int unsigned SERVICE_W = 8;
  localparam int unsigned RB_W = REG_ADDR_W + REG_DATA_W;
  localparam int unsigned CHANGE_BOUND = 5;  // ready cycles from a new format to the new deal
  localparam int unsigned WAIT_W = 3;
  localparam sby_fmt_t RESET_FMT = '{
      lane_code: LANES_1,
      chip_id: '0,
      chipid_en: 1'b0,
      tot_en: 1'b1,
      tree: 1'b0
  };
  localparam logic [BLOCK_W-1:0] IDLE_BLOCK = {CTRL_IDLE, (BLOCK_W - CTRL_TYPE_W)'(0)};

  function automatic logic [COUNT_W-1:0] lane_count(input logic [LANE_CODE_W-1:0] code);
    case (code)
      LANES_1: lane_count = COUNT_W'(1);
      LANES_2: lane_count = COUNT_W'(2);
      default: lane_count = COUNT_W'(4);
    endcase
  endfunction

  // INTERFACE EVENTS
  logic accept;
  logic rb_push;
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

  assign accept = i_valid && i_ready;
  assign rb_push = i_rb_valid && !i_rb_full;
  assign push = i_fr_valid & i_fr_ready;
  assign push_type = i_fr_data[0][BLOCK_W-1-:CTRL_TYPE_W];
  assign marker_push = (push != '0) && i_fr_ctrl[0] && (push_type == CTRL_FORMAT);
  assign rb_deal = (push != '0) && i_fr_ctrl[0] && (push_type == CTRL_READBACK);
  assign data_deal = (push != '0) && !i_fr_ctrl[0];
  assign deal = rb_deal || data_deal;
  assign marker_fmt = sby_fmt_t'(i_fr_data[0][FMT_W-1:0]);

  always_comb begin
    deal_lane = '0;
    for (int l = 0; l < NUM_LANES; l++) begin
      if (push[l]) begin
        deal_lane = LANE_W'(l);
      end
    end
  end

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_xfer
    assign xfer[l] = i_lane_valid[l] && i_lane_ready[l];
    assign lane_idle_block[l] = i_lane_ctrl[l] && (i_lane_data[l] == IDLE_BLOCK);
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
  logic [SEQ_W-1:0] rb_in_seq_r;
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
      rb_in_seq_r   <= '0;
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
      if (rb_push) begin
        rb_in_seq_r <= rb_in_seq_r + SEQ_W'(1);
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

  // READ-BACK MODEL
  // The formal harness numbers the read-back blocks itself, so the expected
  // block is its number. In simulation the pushed entries are kept by number.
  logic [RB_W-1:0] rb_expect;

`ifdef FORMAL
  assign rb_expect = {REG_ADDR_W'(0), REG_DATA_W'(rb_out_seq_r)};
`else
  sby_readback_t [2**SEQ_W-1:0] rb_model_r;

  always_ff @(posedge i_clk) begin
    if (rb_push) begin
      rb_model_r[rb_in_seq_r] <= i_rb;
    end
  end

  assign rb_expect = rb_model_r[rb_out_seq_r];
`endif

  // TRACKED BLOCKS
  // Ahead counts the blocks in front of the tracked block in its lane. The
  // formal harness numbers the data blocks and tracks the two free indices.
  // Simulation data is not unique, so there a pair is followed every
  // TRACK_EVERY accepted blocks, the second block 1 to 4 blocks after the
  // first. A block leaves when its lane pops with nothing ahead, and that
  // pop must carry its data. Only the formal form can check that its data
  // shows nowhere else.
  logic [1:0] enter;
  logic [1:0] restart;
  logic [1:0] leave;
  logic [1:0][BLOCK_W-1:0] tag;
  logic [1:0][NUM_LANES-1:0] seen_out;
  logic [1:0] entered_r;
  logic [1:0] left_r;
  logic [1:0][LANE_W-1:0] lane_r;
  logic [1:0][OCC_W-1:0] ahead_r;
  logic [1:0] track_ok;

`ifdef FORMAL
  logic [SEQ_W-1:0] in_seq;
  logic [1:0][SEQ_W-1:0] index;

  assign in_seq = i_block.data[SEQ_W-1:0];
  assign index = {i_index_b, i_index_a};

  for (genvar t = 0; t < 2; t++) begin : g_pick
    assign enter[t] = accept && (in_seq == index[t]);
    assign tag[t] = BLOCK_W'(index[t]);
    assign leave[t] = seen_out[t][lane_r[t]];
  end

  assign restart = '0;
`else
  localparam int unsigned PICK_W = 32;
  logic [PICK_W-1:0] accepted_r;
  logic [PICK_W-1:0] start_r;
  logic [PICK_W-1:0] second_r;
  logic [1:0] gap_r;
  logic [1:0][BLOCK_W-1:0] tag_r;
  logic pair_free;

  assign pair_free = (!entered_r[0] || left_r[0]) && (!entered_r[1] || left_r[1]);
  assign enter[0] = accept && pair_free && (accepted_r >= start_r);
  assign enter[1] = accept && !enter[0] && (accepted_r == second_r);
  assign restart = {enter[0], 1'b0};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      accepted_r <= '0;
      start_r    <= '0;
      second_r   <= '0;
      gap_r      <= '0;
    end else begin
      if (accept) begin
        accepted_r <= accepted_r + PICK_W'(1);
      end
      if (enter[0]) begin
        start_r  <= accepted_r + PICK_W'(TRACK_EVERY);
        second_r <= accepted_r + PICK_W'(gap_r) + PICK_W'(1);
        gap_r    <= gap_r + 2'd1;
      end
    end
  end

  for (genvar t = 0; t < 2; t++) begin : g_pick
    always_ff @(posedge i_clk) begin
      if (enter[t]) begin
        tag_r[t] <= i_block.data;
      end
    end

    assign tag[t] = tag_r[t];
    assign leave[t] = (ahead_r[t] == '0);
  end
`endif

  for (genvar t = 0; t < 2; t++) begin : g_track
    for (genvar l = 0; l < NUM_LANES; l++) begin : g_out
      assign seen_out[t][l] = xfer[l] && !i_lane_ctrl[l] && (i_lane_data[l] == tag[t]);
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
          left_r[t]    <= 1'b0;
          lane_r[t]    <= deal_lane;
          ahead_r[t]   <= occ_r[deal_lane] - OCC_W'(pop[deal_lane]);
        end else if (restart[t]) begin
          entered_r[t] <= 1'b0;
          left_r[t]    <= 1'b0;
        end else if (entered_r[t] && !left_r[t] && pop[lane_r[t]]) begin
          if (leave[t]) begin
            left_r[t] <= 1'b1;
          end else begin
            ahead_r[t] <= ahead_r[t] - OCC_W'(1);
          end
        end
      end
    end

    // Enters as the accepted block, leaves once, from its own lane, only
    // when nothing is ahead of it. A block popped from its lane while
    // nothing is ahead must be it.
    always_comb begin
      track_ok[t] = 1'b1;
      if (enter[t] && !(data_deal && i_fr_data[0] == i_block.data)) begin
        track_ok[t] = 1'b0;
      end
`ifdef FORMAL
      for (int l = 0; l < NUM_LANES; l++) begin
        if (seen_out[t][l] && (!entered_r[t] || left_r[t] || lane_r[t] != LANE_W'(l) ||
            ahead_r[t] != '0)) begin
          track_ok[t] = 1'b0;
        end
      end
`endif
      if (entered_r[t] && !left_r[t] && ahead_r[t] == '0 && pop[lane_r[t]] &&
          !seen_out[t][lane_r[t]]) begin
        track_ok[t] = 1'b0;
      end
    end
  end

  // TRACKING LEMMAS
  // These tie the tracked positions to the framer storage, so that the
  // induction only starts from states that reset can reach. The parts that
  // rest on unique data are formal only.
  logic lemma_ok;

  always_comb begin
    lemma_ok = 1'b1;
    for (int l = 0; l < NUM_LANES; l++) begin
      if (OCC_W'(i_framer_count[l]) != occ_r[l] || occ_r[l] > OCC_W'(2)) begin
        lemma_ok = 1'b0;
      end
    end
    for (int t = 0; t < 2; t++) begin
      if (left_r[t] && !entered_r[t]) begin
        lemma_ok = 1'b0;
      end
      if (entered_r[t] && !left_r[t] && (ahead_r[t] >= occ_r[lane_r[t]] ||
          i_framer_entry[lane_r[t]][ahead_r[t][0]] != {tag[t], 1'b0})) begin
        lemma_ok = 1'b0;
      end
`ifdef FORMAL
      if (entered_r[t] != (in_seq > index[t])) begin
        lemma_ok = 1'b0;
      end
      for (int l = 0; l < NUM_LANES; l++) begin
        for (int e = 0; e < 2; e++) begin
          if (OCC_W'(e) < occ_r[l] && i_framer_entry[l][e] == {tag[t], 1'b0} &&
              !(entered_r[t] && !left_r[t] && lane_r[t] == LANE_W'(l) && ahead_r[t] == OCC_W'(e)))
              begin
            lemma_ok = 1'b0;
          end
        end
      end
`endif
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
  logic change_progress_ok;

  assign accept_pushes = !accept || (data_deal && i_fr_data[0] == i_block.data);

  assign deal_ok = !deal || ((push & (push - NUM_LANES'(1))) == '0 && deal_lane == expect_lane &&
      (!change_r || marker_seen_r == old_mask) && (!data_deal || i_block.fmt == expect_fmt) &&
      (!data_deal || accept));

  assign marker_ok = !marker_push || (((push & ~old_mask) == '0) && ((push & marker_seen_r) == '0)
      && (!change_r || marker_fmt == new_fmt_r) && (marker_fmt != fmt_r) && !deal &&
      (i_fr_data[0][BLOCK_W-CTRL_TYPE_W-1:FMT_W] == '0));

  always_comb begin
    occupancy_ok = (i_fr_valid & ~i_fr_ready) == '0;
    for (int l = 0; l < NUM_LANES; l++) begin
      if (occ_r[l] > OCC_W'(2) || i_fr_empty[l] != (occ_r[l] == '0)) begin
        occupancy_ok = 1'b0;
      end
      if (i_lane_valid[l] && (lane_idle_block[l] != (occ_r[l] == '0))) begin
        occupancy_ok = 1'b0;
      end
      if (push[l] && (i_lane_pd[l] || i_fr_data[l] != i_fr_data[0] ||
          i_fr_ctrl[l] != i_fr_ctrl[0])) begin
        occupancy_ok = 1'b0;
      end
    end
  end

  assign power_ok = ((i_lane_valid & i_lane_pd) == '0) && ((i_lane_valid | i_lane_pd) == '1) &&
      ((i_lane_pd & ~i_fr_empty) == '0);

  assign readback_ok = (rb_pending_r <= SEQ_W'(READBACK_DEPTH)) &&
      (i_rb_full == (rb_pending_r == SEQ_W'(READBACK_DEPTH))) && (!rb_deal || (rb_pending_r != '0
      && i_fr_data[0][BLOCK_W-CTRL_TYPE_W-1-:RB_W] == rb_expect &&
      (!i_valid || service_r >= i_service_period)));

  // A waiting read-back block goes out at once when no data waits, and when
  // its service period has passed. Data goes out whenever no read-back block
  // is due. Both wait for a format change that the next block needs.
  logic fmt_pending;
  logic rb_due;
  logic expect_lane_free;

  assign fmt_pending = change_r || (i_valid && i_block.first && i_block.fmt != fmt_r);
  assign rb_due = (rb_pending_r != '0) && (!i_valid || service_r >= i_service_period);
  assign expect_lane_free = i_fr_ready[expect_lane];
  assign progress_ok = fmt_pending || !expect_lane_free ||
      (rb_due ? rb_deal : (!i_valid || accept));

  assign pair_ok = (!entered_r[1] || entered_r[0]) &&
      (!left_r[1] || left_r[0] || lane_r[1] != lane_r[0]);

  // Ready while i_valid is low follows what the checker knows is owed, never
  // the block: no format change owed, no read-back block past its service
  // period, and room in the framer of the next lane.
  logic rb_owed;

  assign rb_owed = (rb_pending_r != '0) && (service_r >= i_service_period);
  assign idle_ready_ok = i_valid || (i_ready == (!change_r && !rb_owed &&
      i_fr_ready[expect_lane]));

  // FORMAT CHANGE PROGRESS
  // A pending change needs the framers of the old lanes until each has taken
  // its marker, and then the framer of lane 0 for the first block of the new
  // deal. Only the cycles in which all of those framers show ready are
  // counted, and the change must be done by the CHANGE_BOUND-th of them.
  logic [NUM_LANES-1:0] change_needs;
  logic change_ready;
  logic change_done;
  logic [WAIT_W-1:0] change_wait_r;

  always_comb begin
    if (!change_r) begin
      change_needs = old_mask;
    end else if (marker_seen_r != old_mask) begin
      change_needs = old_mask & ~marker_seen_r;
    end else begin
      change_needs = NUM_LANES'(1) << expect_lane;
    end
  end

  assign change_ready = (i_fr_ready & change_needs) == change_needs;
  assign change_done = change_r && deal;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      change_wait_r <= '0;
    end else if (!fmt_pending || change_done) begin
      change_wait_r <= '0;
    end else if (change_ready && change_wait_r != '1) begin
      change_wait_r <= change_wait_r + WAIT_W'(1);
    end
  end

  assign change_progress_ok = !fmt_pending || change_done ||
      ((WAIT_W + 1)'(change_wait_r) + (WAIT_W + 1)'(change_ready) < (WAIT_W + 1)'(CHANGE_BOUND));

  // PROPERTIES
`ifdef FORMAL
  logic live_r = 1'b0;
  logic hold_r;
  sby_block_t block_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r <= 1'b1;
    end
    hold_r  <= i_rst_n && i_valid && !i_ready;
    block_r <= i_block;
  end

  m_block_held :
  assume property (@(posedge i_clk) !hold_r || !i_rst_n || (i_valid && i_block == block_r));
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
  assume property (@(posedge i_clk) !live_r || i_rst_n || i_lane_valid == '0);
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
  a_change_progress :
  assert property (@(posedge i_clk) !live_r || !i_rst_n || change_progress_ok);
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
  assert property (@(posedge i_clk) !live_r || i_rst_n || i_lane_valid == '0);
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
  c_change_at_bound :
  cover property (@(posedge i_clk) live_r && i_rst_n && change_done && change_ready &&
      change_wait_r == WAIT_W'(CHANGE_BOUND - 1));
`else
  // Outside reset the environment must keep the assumptions of the proofs.
  // The lane code is checked only with a block shown, because the skid
  // buffer in front keeps its payload while empty.
  m_block_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid && !i_ready |=> i_valid && $stable(i_block));
  m_stream_format :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid && !i_block.first |-> i_block.fmt == stream_fmt_r);
  m_lane_code :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid |-> i_block.fmt.lane_code != 2'd3);
  m_service_period :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_service_period != '0);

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
  assert property (@(posedge i_clk) !i_rst_n |-> i_lane_valid == '0);
  a_ready_without_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) idle_ready_ok);
  a_readback :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) readback_ok);
  a_progress :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) progress_ok);
  a_change_progress :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) change_progress_ok);
  a_tracked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &track_ok);
  a_tracked_pair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pair_ok);
  a_tracking_lemmas :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lemma_ok);

  c_pair_two_lanes :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    left_r == 2'b11 && lane_r[0] != lane_r[1]);
  c_change_with_backlog :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    change_r && deal && fmt_r.lane_code == LANES_4 && expect_fmt.lane_code == LANES_1 &&
      occ_r[3] != '0);
  c_readback_after_period :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) rb_deal && i_valid);
  c_change_at_bound :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    change_done && change_ready && change_wait_r == WAIT_W'(CHANGE_BOUND - 1));

  // EVENT COUNTS
  // Printed at the end of every test, so that a log shows what the
  // assertions above were exercised with.
  longint data_deals = 0;
  longint rb_deals = 0;
  longint rb_deals_waiting = 0;  // with a data block waiting
  longint markers = 0;
  longint changes_with_backlog = 0;
  longint four_to_one_with_backlog = 0;
  longint tracked_out = 0;
  longint pairs_one_lane = 0;
  longint pairs_two_lanes = 0;
  longint changes_done = 0;
  longint changes_at_bound = 0;  // done in the last ready cycle allowed

  always @(posedge i_clk) begin
    if (i_rst_n) begin
      data_deals += longint'(data_deal);
      rb_deals += longint'(rb_deal);
      rb_deals_waiting += longint'(rb_deal && i_valid);
      markers += longint'(marker_push);
      changes_with_backlog += longint'(change_r && deal && occ_r != '0);
      four_to_one_with_backlog += longint'(change_r && deal && fmt_r.lane_code == LANES_4 &&
                                           expect_fmt.lane_code == LANES_1 && occ_r[3] != '0);
      changes_done += longint'(change_done);
      changes_at_bound += longint'(change_done && change_ready &&
                                   change_wait_r == WAIT_W'(CHANGE_BOUND - 1));
      for (int t = 0; t < 2; t++) begin
        if (entered_r[t] && !left_r[t] && pop[lane_r[t]] && leave[t]) begin
          tracked_out++;
          if (t == 1 && lane_r[0] == lane_r[1]) begin
            pairs_one_lane++;
          end else if (t == 1) begin
            pairs_two_lanes++;
          end
        end
      end
    end
  end

  final begin
    $write("lane distributor checker: %0d data blocks, %0d read-back blocks", data_deals,
           rb_deals);
    $write(" (%0d with data waiting), %0d format markers", rb_deals_waiting, markers);
    $write(", %0d format changes with a backlog (%0d from four lanes to one)",
           changes_with_backlog, four_to_one_with_backlog);
    $write(", %0d tracked blocks out, %0d pairs out in one lane and %0d in two", tracked_out,
           pairs_one_lane, pairs_two_lanes);
    $display(", %0d format changes done (%0d at the bound of %0d ready cycles)", changes_done,
             changes_at_bound, CHANGE_BOUND);
  end
`endif

endmodule
