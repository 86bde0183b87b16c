// Lane distributor: deals our own and neighbor blocks over the active lanes and runs link tests.
module sby_lane_distributor
  import sby_pkg::*;
(
    input  logic                                         i_clk,
    input  logic                                         i_rst_n,
    input  logic          [            7:0]              i_service_period,
    input  logic          [LANE_CODE_W-1:0]              i_lane_code,
    // LINK TEST
    input  sby_link_cfg_t                                i_link,
    input  logic                                         i_link_inject,
    // BLOCKS
    input  logic                                         i_valid,
    input  sby_block_t                                   i_block,
    output logic                                         o_ready,
    // READ-BACK
    input  logic                                         i_rb_valid,
    input  sby_readback_t                                i_rb,
    output logic                                         o_rb_full,
    // NEIGHBOR BLOCKS
    input  logic          [    NUM_AGG-1:0]              i_agg_valid,
    input  logic          [    NUM_AGG-1:0][BLOCK_W-1:0] i_agg_data,
    input  logic          [    NUM_AGG-1:0]              i_agg_ctrl,
    output logic          [    NUM_AGG-1:0]              o_agg_pop,
    input  logic          [    NUM_AGG-1:0]              i_agg_cut_owed,
    output logic                                         o_agg_take,
    output logic          [   CHIPID_W-1:0]              o_agg_chip_id,
    // FRAMERS
    output logic          [  NUM_LANES-1:0]              o_fr_valid,
    output logic          [  NUM_LANES-1:0][BLOCK_W-1:0] o_fr_data,
    output logic          [  NUM_LANES-1:0]              o_fr_ctrl,
    output logic          [  NUM_LANES-1:0]              o_fr_inject,
    input  logic          [  NUM_LANES-1:0]              i_fr_ready,
    input  logic          [  NUM_LANES-1:0]              i_fr_empty,
    output logic          [  NUM_LANES-1:0]              o_lane_pd,
    output logic                                         o_clk_req
);

  localparam int unsigned LANE_W = $clog2(NUM_LANES);
  localparam int unsigned COUNT_W = LANE_W + 1;
  localparam int unsigned FMT_W = $bits(sby_fmt_t);
  localparam int unsigned SERVICE_W = 8;
  localparam int unsigned CTRL_TYPE_W = 8;
  localparam int unsigned MARKER_PAD_W = BLOCK_W - CTRL_TYPE_W - FMT_W;
  localparam int unsigned RB_PAD_W = BLOCK_W - CTRL_TYPE_W - REG_ADDR_W - REG_DATA_W - HIST_SEL_W;
  localparam int unsigned START_PAD_W = BLOCK_W - CTRL_TYPE_W - LINK_CODE_W - START_CODE_LSB;
  localparam int unsigned RB_PTR_W = $clog2(READBACK_DEPTH);
  localparam int unsigned RB_COUNT_W = RB_PTR_W + 1;
  localparam int unsigned FORMAT_LOW_W = FMT_W - 1 - LANE_CODE_W;  // FORMAT bits below the lane code
  localparam sby_fmt_t RESET_FMT = sby_fmt_t'({
    RST_FORMAT[FORMAT_TIMESTAMP_BIT], RST_LANES[LANE_CODE_W-1:0], RST_FORMAT[FORMAT_LOW_W-1:0]
  });
  localparam logic [NUM_LANES-1:0] RESET_PD = ~NUM_LANES'(1);
  localparam int unsigned SHARE_W = 2;
  localparam logic [SHARE_W-1:0] SHARE_MAX = 2'd3;  // neighbor blocks in a row while ours wait

  function automatic logic [AGG_W-1:0] agg_after(input logic [AGG_W-1:0] index);
    agg_after = (index == AGG_W'(NUM_AGG - 1)) ? '0 : index + AGG_W'(1);
  endfunction

  function automatic logic [NUM_LANES-1:0] lane_mask(input logic [LANE_CODE_W-1:0] code);
    case (code)
      LANES_1: lane_mask = NUM_LANES'(4'b0001);
      LANES_2: lane_mask = NUM_LANES'(4'b0011);
      default: lane_mask = NUM_LANES'(4'b1111);
    endcase
  endfunction

  // STATE
  sby_fmt_t fmt_r;  // format of the blocks being dealt
  sby_fmt_t fmt_nxt;
  sby_fmt_t new_fmt_r;  // format announced by the pending markers
  sby_fmt_t new_fmt_nxt;
  logic change_r;  // markers pending, deal stopped
  logic change_nxt;
  logic [NUM_LANES-1:0] marker_r;  // markers owed, of a format change or a test stop
  logic [NUM_LANES-1:0] marker_nxt;
  sby_fmt_t [NUM_LANES-1:0] marker_fmt_r;
  sby_fmt_t [NUM_LANES-1:0] marker_fmt_nxt;
  logic [LANE_W-1:0] lane_r;
  logic [LANE_W-1:0] lane_nxt;
  logic [SERVICE_W-1:0] service_r;  // data blocks since the last read-back
  logic [SERVICE_W-1:0] service_nxt;
  logic [NUM_LANES-1:0] pd_r;
  logic [NUM_LANES-1:0] pd_nxt;

  logic [LINK_CODE_W-1:0] code_r;  // pattern of the running test, off when none runs
  logic [LINK_CODE_W-1:0] code_nxt;
  logic [LINK_WORD_W-1:0] word_r;
  logic [LINK_WORD_W-1:0] word_nxt;
  logic [NUM_LANES-1:0] test_lanes_r;
  logic [NUM_LANES-1:0] test_lanes_nxt;
  logic [NUM_LANES-1:0] start_r;  // test-start blocks owed
  logic [NUM_LANES-1:0] start_nxt;

  logic drain_r;  // chip ID turned off, neighbor blocks dealt before the markers
  logic drain_nxt;
  logic take_r;
  logic take_nxt;
  logic [AGG_W-1:0] agg_next_r;  // first input of the round robin
  logic [AGG_W-1:0] agg_next_nxt;
  logic [SHARE_W-1:0] share_r;  // neighbor blocks dealt since our last block
  logic [SHARE_W-1:0] share_nxt;

  sby_readback_t [READBACK_DEPTH-1:0] rb_mem_r;
  sby_readback_t [READBACK_DEPTH-1:0] rb_mem_nxt;
  logic [RB_PTR_W-1:0] rb_wr_r;
  logic [RB_PTR_W-1:0] rb_wr_nxt;
  logic [RB_PTR_W-1:0] rb_rd_r;
  logic [RB_PTR_W-1:0] rb_rd_nxt;
  logic [RB_COUNT_W-1:0] rb_count_r;
  logic [RB_COUNT_W-1:0] rb_count_nxt;

  // LINK TEST DECISION
  logic link_on;
  logic test_on;
  logic link_differs;
  logic [NUM_LANES-1:0] active;
  logic [NUM_LANES-1:0] new_lanes;
  logic [NUM_LANES-1:0] link_lanes;
  logic format_clear;
  logic commit;
  logic test_start;
  logic test_change;
  logic test_stop;

  assign active = lane_mask(fmt_r.lane_code);
  assign new_lanes = lane_mask(new_fmt_r.lane_code);
  assign link_lanes = lane_mask(i_lane_code);
  assign link_on = (i_link.code != LINK_OFF);
  assign test_on = (code_r != LINK_OFF);
  assign link_differs = (i_link.code != code_r)
      || ((code_r == LINK_FIXED) && (i_link.word != word_r));

  // A format change also waits for a marker still owed by a stopped test on
  // a lane that joins the deal, since the lane must send it before any data.
  assign commit = change_r && ((marker_r & (active | new_lanes)) == '0);
  assign format_clear = change_r ? commit : ((marker_r & active) == '0);
  assign test_start = link_on && !test_on && format_clear;
  assign test_change = link_on && test_on && link_differs;
  assign test_stop = !link_on && test_on;

  // DEAL DECISION
  logic [NUM_LANES-1:0] active_nxt;
  logic [COUNT_W-1:0] lane_count;
  logic [COUNT_W-1:0] lane_inc;
  logic dealing;
  logic lane_free;
  logic rb_waiting;
  logic rb_due;
  logic rb_pick;
  logic fmt_differs;
  logic chip_off;
  logic own_change;
  logic drain_start;
  logic agg_busy;
  logic own_rb;
  logic own_data;
  logic own_waiting;
  logic agg_open;
  logic agg_go;
  logic [AGG_W-1:0] agg_pick;
  logic send_agg;
  logic send_rb;
  logic send_data;
  logic deal;
  logic start_change;
  logic rb_push;

  assign lane_count   = COUNT_W'(lanes_active(fmt_r.lane_code));
  assign lane_inc     = COUNT_W'(lane_r) + COUNT_W'(1);
  assign lane_free    = i_fr_ready[lane_r];

  // No block is dealt while LINK_TEST holds a pattern, because a test then
  // starts or runs, or markers that stop the deal are still owed.
  assign dealing      = !change_r && !link_on && !test_on && ((marker_r & active) == '0);

  assign rb_waiting   = (rb_count_r != '0);
  assign rb_due       = rb_waiting && (service_r >= i_service_period);
  assign rb_pick      = rb_due || !i_valid;
  assign fmt_differs  = i_valid && i_block.first && (i_block.fmt != fmt_r);

  // Format change
  // When our next stream turns chip ID off, the change first drains the
  // neighbor FIFOs and owed cuts in the old format. The drain ends in the
  // first dealing cycle after its start in which no input shows a block or
  // owes a cut, and the markers follow as for any change.
  assign chip_off     = fmt_r.chipid_en && !i_block.fmt.chipid_en;
  assign own_change   = dealing && !drain_r && i_valid && !rb_due && fmt_differs;
  assign drain_start  = own_change && chip_off;
  assign agg_busy     = (i_agg_valid != '0) || (i_agg_cut_owed != '0);
  assign start_change = (own_change && !chip_off) || (dealing && drain_r && !agg_busy);

  // Own blocks
  assign own_rb       = !drain_r && rb_waiting && rb_pick;
  assign own_data     = !drain_r && i_valid && !rb_due && !fmt_differs;
  assign own_waiting  = own_rb || own_data;

  // Neighbor blocks
  // A neighbor block goes ahead of ours unless SHARE_MAX of them went since
  // our last block and one of ours waits. The choice does not look at the
  // lane, so a busy framer holds back every source alike.
  assign agg_open     = dealing && fmt_r.chipid_en && !start_change;
  assign agg_go       = agg_open && (i_agg_valid != '0) && !(own_waiting && (share_r == SHARE_MAX));

  // First input with a block from the pointer on
  always_comb begin
    logic [AGG_W-1:0] index;
    agg_pick = agg_next_r;
    index    = agg_next_r;
    for (int step = 0; step < NUM_AGG; step++) begin
      if (i_agg_valid[index] && !i_agg_valid[agg_pick]) begin
        agg_pick = index;
      end
      index = agg_after(index);
    end
  end

  assign send_agg  = agg_go && lane_free;
  assign send_rb   = dealing && own_rb && !agg_go && lane_free;
  assign send_data = dealing && own_data && !agg_go && lane_free;
  assign deal      = send_agg || send_rb || send_data;

  assign o_ready   = dealing && !drain_r && !rb_due && !fmt_differs && !agg_go && lane_free;
  assign o_agg_pop = send_agg ? (NUM_AGG'(1) << agg_pick) : '0;
  assign o_rb_full = (rb_count_r == RB_COUNT_W'(READBACK_DEPTH));
  assign rb_push   = i_rb_valid && !o_rb_full;

  // FRAMER PUSHES
  // A push is raised only toward a framer that shows ready in the same cycle,
  // so o_fr_valid always means a transfer and never has to be held. A lane
  // sends an owed marker before an owed test-start block.
  logic [NUM_LANES-1:0] marker_push;
  logic [NUM_LANES-1:0] start_push;
  logic [NUM_LANES-1:0] deal_lane;
  logic [BLOCK_W-1:0] out_data;
  logic out_ctrl;
  logic [BLOCK_W-1:0] start_block;
  sby_readback_t rb_head;

  assign rb_head     = rb_mem_r[rb_rd_r];
  assign marker_push = marker_r & i_fr_ready;
  assign start_push  = start_r & ~marker_r & i_fr_ready;
  assign deal_lane   = deal ? (NUM_LANES'(1) << lane_r) : '0;
  assign o_fr_valid  = marker_push | start_push | deal_lane;

  // Outside a test every lane shows the same block, the format-change marker
  // included. Only a lane that owes a marker of a test stop or a test-start
  // block shows its own.
  always_comb begin
    if (change_r) begin
      out_data = {CTRL_FORMAT, MARKER_PAD_W'(0), new_fmt_r};
      out_ctrl = 1'b1;
    end else if (agg_go) begin
      out_data = i_agg_data[agg_pick];
      out_ctrl = i_agg_ctrl[agg_pick];
    end else if (rb_waiting && rb_pick) begin
      out_data = {CTRL_READBACK, rb_head.addr, rb_head.data, RB_PAD_W'(0), rb_head.hist_sel};
      out_ctrl = 1'b1;
    end else begin
      out_data = i_block.data;
      out_ctrl = 1'b0;
    end
  end

  assign start_block = {CTRL_TEST_START, START_PAD_W'(0), code_r, word_r};

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane
    always_comb begin
      if (marker_r[l]) begin
        o_fr_data[l] = {CTRL_FORMAT, MARKER_PAD_W'(0), marker_fmt_r[l]};
        o_fr_ctrl[l] = 1'b1;
      end else if (start_r[l]) begin
        o_fr_data[l] = start_block;
        o_fr_ctrl[l] = 1'b1;
      end else begin
        o_fr_data[l] = out_data;
        o_fr_ctrl[l] = out_ctrl;
      end
    end
  end

  // Forwarded in the cycle of the strobe, so the framers set their flags at
  // its end as the registers see it. A test runs from its start cycle, when
  // the test lanes are not yet registered.
  logic [NUM_LANES-1:0] inject_lanes;

  assign inject_lanes = test_on ? test_lanes_r : (test_start ? link_lanes : '0);
  assign o_fr_inject  = {NUM_LANES{i_link_inject}} & inject_lanes;

  // NEXT STATE
  logic [NUM_LANES-1:0] marker_set;
  sby_fmt_t marker_set_fmt;

  assign marker_set     = start_change ? active : (test_stop ? (active | test_lanes_r) : '0);
  assign marker_set_fmt = start_change ? i_block.fmt : fmt_r;

  always_comb begin
    fmt_nxt        = fmt_r;
    new_fmt_nxt    = new_fmt_r;
    change_nxt     = change_r;
    marker_nxt     = (marker_r & ~marker_push) | marker_set;
    marker_fmt_nxt = marker_fmt_r;
    lane_nxt       = lane_r;
    service_nxt    = service_r;
    rb_mem_nxt     = rb_mem_r;
    rb_wr_nxt      = rb_wr_r;
    rb_rd_nxt      = rb_rd_r;
    rb_count_nxt   = rb_count_r + RB_COUNT_W'(rb_push) - RB_COUNT_W'(send_rb);
    code_nxt       = code_r;
    word_nxt       = word_r;
    test_lanes_nxt = test_lanes_r;
    start_nxt      = start_r & ~start_push;
    drain_nxt      = drain_r;
    agg_next_nxt   = agg_next_r;
    share_nxt      = share_r;

    // Markers
    // A lane that still owes a marker of an earlier test when another test
    // stops sends one marker, with the newer format.
    for (int l = 0; l < NUM_LANES; l++) begin
      if (marker_set[l]) begin
        marker_fmt_nxt[l] = marker_set_fmt;
      end
    end

    // Format change
    if (drain_start) begin
      drain_nxt = 1'b1;
    end
    if (start_change) begin
      new_fmt_nxt = i_block.fmt;
      change_nxt  = 1'b1;
      drain_nxt   = 1'b0;
    end
    if (commit) begin
      fmt_nxt    = new_fmt_r;
      change_nxt = 1'b0;
      lane_nxt   = '0;
    end

    // Link test
    if (test_start || test_change) begin
      code_nxt = i_link.code;
      word_nxt = i_link.word;
    end
    if (test_start) begin
      test_lanes_nxt = link_lanes;
      start_nxt      = link_lanes;
    end
    if (test_change) begin
      start_nxt = test_lanes_r;
    end
    if (test_stop) begin
      code_nxt  = LINK_OFF;
      start_nxt = '0;
      lane_nxt  = '0;
    end

    // Deal position
    if (deal) begin
      lane_nxt = (lane_inc == lane_count) ? '0 : lane_inc[LANE_W-1:0];
    end

    // Round robin and own share
    if (send_agg) begin
      agg_next_nxt = agg_after(agg_pick);
    end
    if (send_rb || send_data) begin
      share_nxt = '0;
    end else if (send_agg && (share_r != SHARE_MAX)) begin
      share_nxt = share_r + SHARE_W'(1);
    end

    // Service period
    if (send_rb) begin
      service_nxt = '0;
    end else if (send_data && (service_r != '1)) begin
      service_nxt = service_r + SERVICE_W'(1);
    end

    // Read-back queue
    if (rb_push) begin
      rb_mem_nxt[rb_wr_r] = i_rb;
      rb_wr_nxt = rb_wr_r + RB_PTR_W'(1);
    end
    if (send_rb) begin
      rb_rd_nxt = rb_rd_r + RB_PTR_W'(1);
    end
  end

  // POWER-DOWN
  // A lane leaving the deal goes down once its framer has sent everything,
  // the marker included. A lane joining it comes up at the commit, one cycle
  // before the first deal can reach it. A test lane comes up at the start and
  // stays up while the test runs and while it owes a block. Its framer does
  // not show empty in test mode, so it stays up until its marker is taken.
  logic [NUM_LANES-1:0] powered;

  assign active_nxt = commit ? new_lanes : active;
  assign powered = active_nxt | marker_r | start_r
      | (test_start ? link_lanes : '0) | (test_on ? test_lanes_r : '0);
  assign pd_nxt = ~powered & (pd_r | i_fr_empty);
  assign o_lane_pd = i_rst_n ? pd_r : RESET_PD;

  // NEIGHBOR TAKE
  // The inputs forward while the deal in effect has chip ID and no change
  // that turns it off is under way, from its drain to its commit.
  assign take_nxt = fmt_nxt.chipid_en && !drain_nxt && !(change_nxt && !new_fmt_nxt.chipid_en);
  assign o_agg_take = take_r;
  assign o_agg_chip_id = fmt_r.chip_id;

  // REGISTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fmt_r        <= RESET_FMT;
      new_fmt_r    <= RESET_FMT;
      change_r     <= 1'b0;
      marker_r     <= '0;
      lane_r       <= '0;
      service_r    <= '0;
      pd_r         <= RESET_PD;
      rb_wr_r      <= '0;
      rb_rd_r      <= '0;
      rb_count_r   <= '0;
      code_r       <= LINK_OFF;
      test_lanes_r <= '0;
      start_r      <= '0;
      drain_r      <= 1'b0;
      take_r       <= RESET_FMT.chipid_en;
      agg_next_r   <= '0;
      share_r      <= '0;
    end else begin
      fmt_r        <= fmt_nxt;
      new_fmt_r    <= new_fmt_nxt;
      change_r     <= change_nxt;
      marker_r     <= marker_nxt;
      lane_r       <= lane_nxt;
      service_r    <= service_nxt;
      pd_r         <= pd_nxt;
      rb_wr_r      <= rb_wr_nxt;
      rb_rd_r      <= rb_rd_nxt;
      rb_count_r   <= rb_count_nxt;
      code_r       <= code_nxt;
      test_lanes_r <= test_lanes_nxt;
      start_r      <= start_nxt;
      drain_r      <= drain_nxt;
      take_r       <= take_nxt;
      agg_next_r   <= agg_next_nxt;
      share_r      <= share_nxt;
    end
  end

  // Queue storage, marker formats and the word need no reset, since
  // rb_count_r, marker_r and code_r qualify them.
  always_ff @(posedge i_clk) begin
    rb_mem_r     <= rb_mem_nxt;
    marker_fmt_r <= marker_fmt_nxt;
    word_r       <= word_nxt;
  end

  // CLOCK REQUEST
  // Every push changes state, and every start, change or stop shows as a
  // difference between LINK_TEST and the registered copy.
  assign o_clk_req = i_valid || i_rb_valid || rb_waiting || change_r || (o_fr_valid != '0)
      || link_differs || (pd_nxt != pd_r) || agg_busy;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [LANE_W-1:0] lane_after;
  logic stall;
  logic [NUM_LANES-1:0] test_lanes_on;
  logic [NUM_LANES-1:0] stop_owed_r;  // markers owed since a test stop

  assign stall = i_valid && !o_ready;
  assign lane_after = (lane_r + LANE_W'(1)) & LANE_W'(lane_count - COUNT_W'(1));
  assign test_lanes_on = {NUM_LANES{test_on}} & test_lanes_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stop_owed_r <= '0;
    end else begin
      stop_owed_r <= (stop_owed_r & ~marker_push) | (test_stop ? marker_set : '0);
    end
  end

  a_input_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stall |=> i_valid && $stable(i_block));
  // The skid buffer in front does not reset its payload, so ready must come
  // from own state alone while i_valid is low.
  a_ready_without_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !i_valid |-> (o_ready == (dealing && !rb_due && !agg_go && lane_free)));
  a_push_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_fr_valid & ~i_fr_ready) == '0);
  a_deal_one_lane :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    deal |-> ((o_fr_valid & active) == (NUM_LANES'(1) << lane_r)) && active[lane_r]);
  a_deal_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) deal |=> (lane_r == $past(lane_after)));
  a_deal_restart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (commit || test_stop) |=> (lane_r == '0));
  a_new_format :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) commit |=> (fmt_r == $past(new_fmt_r)));
  a_markers_on_old_lanes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (marker_r & ~active & ~stop_owed_r) == '0);
  a_no_push_powered_down :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_fr_valid & pd_r) == '0);
  a_active_powered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (active & pd_r) == '0);
  a_pd_only_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (pd_r & ~i_fr_empty) == '0);
  a_rb_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rb_count_r <= RB_COUNT_W'(READBACK_DEPTH));
  a_rb_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) send_rb |-> rb_waiting);
  a_no_deal_in_test :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (test_on || test_start || ((marker_r & active) != '0)) |-> !deal && !start_change && !o_ready);
  a_test_start_lanes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    test_start |=> test_on && (test_lanes_r == $past(
      link_lanes
  )) && (start_r == test_lanes_r) && ((test_lanes_r & pd_r) == '0));
  a_test_lanes_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) test_on |=> !test_on || $stable(
      test_lanes_r
  ));
  a_test_lanes_powered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (test_lanes_on & pd_r) == '0);
  a_start_push_test_lanes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (start_push & ~test_lanes_on) == '0);
  a_stop_markers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    test_stop |=> !test_on && (start_r == '0) && (($past(
      active | test_lanes_r
  ) & ~marker_r) == '0));
  a_inject_test_lanes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_fr_inject & ~(test_lanes_on | (test_start ? link_lanes : '0))) == '0);
  // The registers raise the strobe only for a write that keeps the code, so
  // no code compare is needed on the forwarding path.
  a_inject_same_code :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_link_inject && test_on) |-> (i_link.code == code_r));
  a_clock_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !o_clk_req |-> (fmt_nxt == fmt_r) && (new_fmt_nxt == new_fmt_r) && (change_nxt == change_r)
      && (marker_nxt == marker_r) && (lane_nxt == lane_r) && (service_nxt == service_r)
      && (pd_nxt == pd_r) && (rb_wr_nxt == rb_wr_r) && (rb_rd_nxt == rb_rd_r)
      && (rb_count_nxt == rb_count_r) && (rb_mem_nxt === rb_mem_r)
      && (marker_fmt_nxt === marker_fmt_r) && (code_nxt == code_r) && (word_nxt === word_r)
      && (test_lanes_nxt == test_lanes_r) && (start_nxt == start_r) && (drain_nxt == drain_r)
      && (take_nxt == take_r) && (agg_next_nxt == agg_next_r) && (share_nxt == share_r));
  a_agg_pop_shown :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_agg_pop & ~i_agg_valid) == '0);
  a_agg_pop_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_agg_pop));
  a_agg_with_chip_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    send_agg |-> fmt_r.chipid_en && !change_r && !start_change);
  a_agg_share :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (own_waiting && (share_r == SHARE_MAX)) |-> !send_agg);
  a_own_after_agg :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (send_rb || send_data) |-> !agg_go);
  a_drain_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (drain_r && start_change) |-> !agg_busy && !o_agg_take);
  a_drain_own_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    drain_r |-> i_valid && !o_ready && !send_rb && !send_data && !o_agg_take);
  a_take_chip_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_agg_take |-> fmt_r.chipid_en);

  // A FIFO head stays until it is popped, so a refused head is dealt later.
  for (genvar n = 0; n < NUM_AGG; n++) begin : g_agg_check
    a_agg_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_agg_valid[n] && !o_agg_pop[n] |=> i_agg_valid[n] && $stable(
        {i_agg_data[n], i_agg_ctrl[n]}
    ));
  end

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane_check
    a_stop_marker_format :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      test_stop && (active[l] || test_lanes_r[l]) |=> (marker_fmt_r[l] == $past(
        fmt_r
    )));
  end
`endif

endmodule
