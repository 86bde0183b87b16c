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
    // LINK TEST REGISTERS
    input logic          [LANE_CODE_W-1:0]               i_lane_code,
    input sby_link_cfg_t                                 i_link,
    input logic                                          i_link_inject,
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
    input logic          [NUM_LANES-1:0]                 i_fr_inject,
    // FRAMERS
    input logic          [NUM_LANES-1:0]                 i_lane_valid,
    input logic          [NUM_LANES-1:0][BLOCK_W-1:0]    i_lane_data,
    input logic          [NUM_LANES-1:0]                 i_lane_ctrl,
    input logic          [NUM_LANES-1:0]                 i_lane_ready,
    input logic          [NUM_LANES-1:0][1:0]            i_framer_count,
    input logic          [NUM_LANES-1:0][1:0][BLOCK_W:0] i_framer_entry,  // data and ctrl, entry 0 is the head
    input logic          [NUM_LANES-1:0]                 i_framer_test,
    input logic          [NUM_LANES-1:0]                 i_framer_shown,
    // NEIGHBOR SOURCES
    input logic          [  NUM_AGG-1:0]                 i_agg_valid,
    input logic          [  NUM_AGG-1:0][  BLOCK_W-1:0]  i_agg_data,
    input logic          [  NUM_AGG-1:0]                 i_agg_ctrl,
    input logic          [  NUM_AGG-1:0]                 i_agg_pop,
    input logic          [  NUM_AGG-1:0]                 i_agg_cut_owed,
    input logic                                          i_agg_take,
    input logic          [ CHIPID_W-1:0]                 i_agg_chip_id,
    // TRACKED BLOCKS
    input logic              [SEQ_W-1:0]                 i_index_a,  // formal only, below i_index_b
    input logic              [SEQ_W-1:0]                 i_index_b,  // formal only
    input logic                                          i_agg_watch  // formal only
);

  localparam int unsigned LANE_W = $clog2(NUM_LANES);
  localparam int unsigned COUNT_W = LANE_W + 1;
  localparam int unsigned FMT_W = $bits(sby_fmt_t);
  localparam int unsigned LINK_W = $bits(sby_link_cfg_t);
  localparam int unsigned CTRL_TYPE_W = 8;
  localparam int unsigned OCC_W = 3;
  localparam int unsigned SERVICE_W = 8;
  localparam int unsigned RB_W = REG_ADDR_W + REG_DATA_W;
  localparam int unsigned CHANGE_BOUND = 5;  // ready cycles from a new format to the new deal
  localparam int unsigned STOP_BOUND = 1;  // ready cycles from a test stop to the restart
  localparam int unsigned START_BOUND = 1;  // ready cycles from a start or change to its start blocks
  localparam int unsigned WAIT_W = 3;
  localparam int unsigned SHARE_W = 2;
  localparam logic [SHARE_W-1:0] SHARE_MAX = 2'd3;  // neighbor blocks in a row while ours wait
  localparam sby_fmt_t RESET_FMT = '{
      ts_en: 1'b0,
      lane_code: LANES_1,
      chip_id: '0,
      chipid_en: 1'b0,
      tot_en: 1'b1,
      tree: 1'b0
  };
  localparam logic [BLOCK_W-1:0] IDLE_BLOCK = {CTRL_IDLE, (BLOCK_W - CTRL_TYPE_W)'(0)};

  // Kinds of the blocks that a framer holds
  localparam int unsigned KIND_W = 3;
  localparam logic [KIND_W-1:0] KIND_DATA = 3'd0;
  localparam logic [KIND_W-1:0] KIND_READBACK = 3'd1;
  localparam logic [KIND_W-1:0] KIND_MARKER = 3'd2;
  localparam logic [KIND_W-1:0] KIND_START = 3'd3;
  localparam logic [KIND_W-1:0] KIND_AGG_DATA = 3'd4;  // neighbor data block
  localparam logic [KIND_W-1:0] KIND_AGG_CTRL = 3'd5;  // forwarded control block or cut

  function automatic logic [COUNT_W-1:0] lane_count(input logic [LANE_CODE_W-1:0] code);
    case (code)
      LANES_1: lane_count = COUNT_W'(1);
      LANES_2: lane_count = COUNT_W'(2);
      default: lane_count = COUNT_W'(4);
    endcase
  endfunction

  function automatic logic [NUM_LANES-1:0] lane_mask(input logic [LANE_CODE_W-1:0] code);
    lane_mask = NUM_LANES'((1 << lane_count(code)) - 1);
  endfunction

  function automatic logic [BLOCK_W-1:0] marker_block(input sby_fmt_t fmt);
    marker_block = {CTRL_FORMAT, (BLOCK_W - CTRL_TYPE_W - FMT_W)'(0), fmt};
  endfunction

  function automatic logic [BLOCK_W-1:0] start_block(input sby_link_cfg_t link);
    start_block = {CTRL_TEST_START, (BLOCK_W - CTRL_TYPE_W - LINK_W)'(0), link};
  endfunction

  // Types that only our own control blocks carry
  function automatic logic own_type(input logic [CTRL_TYPE_W-1:0] block_type);
    own_type = (block_type == CTRL_IDLE) || (block_type == CTRL_READBACK) ||
        (block_type == CTRL_FORMAT) || (block_type == CTRL_TEST_START);
  endfunction

  function automatic logic agg_kind(input logic [KIND_W-1:0] kind);
    agg_kind = (kind == KIND_AGG_DATA) || (kind == KIND_AGG_CTRL);
  endfunction

  function automatic logic entry_kind_ok(input logic [BLOCK_W:0] entry,
                                         input logic [KIND_W-1:0] kind);
    case (kind)
      KIND_DATA, KIND_AGG_DATA: entry_kind_ok = !entry[0];
      KIND_READBACK: entry_kind_ok = entry[0] && (entry[BLOCK_W-:CTRL_TYPE_W] == CTRL_READBACK);
      KIND_MARKER: entry_kind_ok = entry[0] && (entry[BLOCK_W-:CTRL_TYPE_W] == CTRL_FORMAT);
      KIND_START: entry_kind_ok = entry[0] && (entry[BLOCK_W-:CTRL_TYPE_W] == CTRL_TEST_START);
      default: entry_kind_ok = entry[0] && !own_type(entry[BLOCK_W-:CTRL_TYPE_W]);
    endcase
  endfunction

  // A neighbor control block is a forwarded read-back block or marker of its
  // own input, or that input's cut.
  function automatic logic agg_block_ok(input logic [BLOCK_W-1:0] data, input logic ctrl,
                                        input logic [AGG_W-1:0] index);
    logic [CTRL_TYPE_W-1:0] base;
    base = CTRL_AGG_BASE + CTRL_TYPE_W'(16) * (CTRL_TYPE_W'(index) + CTRL_TYPE_W'(1));
    agg_block_ok = !ctrl || (data[BLOCK_W-1-:CTRL_TYPE_W] == base + CTRL_READBACK) ||
        (data[BLOCK_W-1-:CTRL_TYPE_W] == base + CTRL_FORMAT) ||
        (data == {CTRL_CUT, (BLOCK_W - CTRL_TYPE_W - AGG_W)'(0), index});
  endfunction

  // INTERFACE EVENTS
  logic accept;
  logic rb_push;
  logic [NUM_LANES-1:0] push;
  logic [NUM_LANES-1:0][CTRL_TYPE_W-1:0] push_type;
  logic [NUM_LANES-1:0] push_data;
  logic [NUM_LANES-1:0] push_rb;
  logic [NUM_LANES-1:0] push_marker;
  logic [NUM_LANES-1:0] push_start;
  logic [NUM_LANES-1:0] push_agg_ctrl;
  logic [NUM_LANES-1:0][KIND_W-1:0] push_kind;
  logic [NUM_LANES-1:0] deal_mask;
  logic rb_deal;
  logic data_deal;
  logic deal;
  logic [LANE_W-1:0] deal_lane;
  logic [BLOCK_W-1:0] deal_data;
  logic deal_ctrl;
  logic [NUM_AGG-1:0] agg_pop;
  logic agg_deal;
  logic [AGG_W-1:0] agg_input;  // input popped

  assign accept = i_valid && i_ready;
  assign rb_push = i_rb_valid && !i_rb_full;
  assign push = i_fr_valid & i_fr_ready;
  assign agg_pop = i_agg_pop & i_agg_valid;
  assign agg_deal = (agg_pop != '0);

  always_comb begin
    agg_input = '0;
    for (int n = 0; n < NUM_AGG; n++) begin
      if (agg_pop[n]) begin
        agg_input = AGG_W'(n);
      end
    end
  end

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_push
    assign push_type[l] = i_fr_data[l][BLOCK_W-1-:CTRL_TYPE_W];
    assign push_data[l] = push[l] && !i_fr_ctrl[l];
    assign push_rb[l] = push[l] && i_fr_ctrl[l] && (push_type[l] == CTRL_READBACK);
    assign push_marker[l] = push[l] && i_fr_ctrl[l] && (push_type[l] == CTRL_FORMAT);
    assign push_start[l] = push[l] && i_fr_ctrl[l] && (push_type[l] == CTRL_TEST_START);
    assign push_agg_ctrl[l] = push[l] && i_fr_ctrl[l] && !own_type(push_type[l]);
    assign push_kind[l] = !i_fr_ctrl[l] ? (agg_deal ? KIND_AGG_DATA : KIND_DATA) :
        (push_type[l] == CTRL_READBACK) ? KIND_READBACK : (push_type[l] == CTRL_FORMAT) ?
        KIND_MARKER : (push_type[l] == CTRL_TEST_START) ? KIND_START : KIND_AGG_CTRL;
  end

  // One block is dealt per cycle, so a data block pushed in the cycle of a
  // neighbor pop is the neighbor's.
  assign deal_mask = push_data | push_rb | push_agg_ctrl;
  assign rb_deal = (push_rb != '0);
  assign data_deal = (push_data != '0) && !agg_deal;
  assign deal = (deal_mask != '0);
  assign deal_data = i_fr_data[deal_lane];
  assign deal_ctrl = i_fr_ctrl[deal_lane];

  always_comb begin
    deal_lane = '0;
    for (int l = 0; l < NUM_LANES; l++) begin
      if (deal_mask[l]) begin
        deal_lane = LANE_W'(l);
      end
    end
  end

  // LANE QUEUES
  // Each framer is followed as a queue of block kinds. A lane in test mode,
  // from taking a test-start block to taking a marker, shows a pattern block
  // while its queue is empty and holds a shown pattern block until it is
  // taken. Otherwise it shows its head, or an idle block when it holds none.
  // Only a taken head is a pop, never a pattern block.
  logic [NUM_LANES-1:0][OCC_W-1:0] occ_r;
  logic [NUM_LANES-1:0][1:0][KIND_W-1:0] kind_r;  // entry 0 is the head
  logic [NUM_LANES-1:0][1:0][KIND_W-1:0] kind_nxt;
  logic [NUM_LANES-1:0] mode_r;
  logic [NUM_LANES-1:0] held_r;
  logic [NUM_LANES-1:0][BLOCK_W-1:0] held_data_r;
  logic [NUM_LANES-1:0] xfer;
  logic [NUM_LANES-1:0] pop;
  logic [NUM_LANES-1:0] pattern_out;
  logic [NUM_LANES-1:0] shows_pattern;
  logic [NUM_LANES-1:0] shows_head;
  logic [NUM_LANES-1:0] head_ok;
  logic [NUM_LANES-1:0] idle_ok;
  logic [NUM_LANES-1:0] pattern_held_ok;

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane
    logic [CTRL_TYPE_W-1:0] lane_type;

    assign lane_type = i_lane_data[l][BLOCK_W-1-:CTRL_TYPE_W];
    assign xfer[l] = i_lane_valid[l] && i_lane_ready[l];
    assign shows_pattern[l] = mode_r[l] && (held_r[l] || occ_r[l] == '0);
    assign shows_head[l] = (occ_r[l] != '0) && !shows_pattern[l];
    assign pop[l] = xfer[l] && shows_head[l];
    assign pattern_out[l] = xfer[l] && shows_pattern[l];
    assign idle_ok[l] = i_lane_ctrl[l] && (i_lane_data[l] == IDLE_BLOCK);
    assign pattern_held_ok[l] = !i_lane_ctrl[l] && (!held_r[l] || i_lane_data[l] == held_data_r[l]);

    always_comb begin
      case (kind_r[l][0])
        KIND_DATA, KIND_AGG_DATA: head_ok[l] = !i_lane_ctrl[l];
        KIND_READBACK: head_ok[l] = i_lane_ctrl[l] && (lane_type == CTRL_READBACK);
        KIND_MARKER: head_ok[l] = i_lane_ctrl[l] && (lane_type == CTRL_FORMAT);
        KIND_START: head_ok[l] = i_lane_ctrl[l] && (lane_type == CTRL_TEST_START);
        default: head_ok[l] = i_lane_ctrl[l] && !own_type(lane_type);
      endcase
    end
  end

  always_comb begin
    logic [OCC_W-1:0] slot;
    kind_nxt = kind_r;
    for (int l = 0; l < NUM_LANES; l++) begin
      if (pop[l]) begin
        kind_nxt[l][0] = kind_r[l][1];
      end
      slot = occ_r[l] - OCC_W'(pop[l]);
      if (push[l] && slot < OCC_W'(2)) begin
        kind_nxt[l][slot[0]] = push_kind[l];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      occ_r  <= '0;
      mode_r <= '0;
      held_r <= '0;
    end else begin
      for (int l = 0; l < NUM_LANES; l++) begin
        occ_r[l]  <= occ_r[l] + OCC_W'(push[l]) - OCC_W'(pop[l]);
        held_r[l] <= i_lane_valid[l] && shows_pattern[l] && !i_lane_ready[l];
        if (pop[l] && kind_r[l][0] == KIND_START) begin
          mode_r[l] <= 1'b1;
        end else if (pop[l] && kind_r[l][0] == KIND_MARKER) begin
          mode_r[l] <= 1'b0;
        end
      end
    end
  end

  // Kinds and held data need no reset, since occ_r and held_r qualify them.
  always_ff @(posedge i_clk) begin
    kind_r      <= kind_nxt;
    held_data_r <= i_lane_data;
  end

  // DEAL MODEL
  // A format change begins when the first block of a stream of another
  // format is next to go, and its markers follow, after the chip-ID-off
  // drain when the change turns chip ID off. The first dealt block after
  // the markers restarts the deal at lane 0 with the new lane count, and so
  // does the first dealt block after a link test.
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
  logic rb_owed;
  logic change_begin;
  logic change_open;

  // CHIP-ID-OFF DRAIN
  // A change that turns chip ID off first deals the neighbor blocks in the
  // old format. The drain ends in its first cycle in which the deal is not
  // held by a test, no input shows a block and none owes a cut, and the
  // change markers may go from the next cycle.
  logic off_change;
  logic drain_r;
  logic agg_quiet;
  logic drain_end;

  // NEIGHBOR TURN
  logic own_deal;
  logic own_waits;
  logic agg_may;
  logic agg_turn;
  logic [AGG_W-1:0] agg_pick;
  logic [AGG_W-1:0] agg_next_r;
  logic [SHARE_W-1:0] share_r;
  logic [SHARE_W-1:0] own_run_r;  // neighbor blocks dealt while ours waits

  // LINK TEST MODEL
  // A test runs from its start S to its stop T. Each test lane owes a
  // test-start block from S + 1 and whenever the setting changes, and every
  // lane of the format in effect and every test lane owe a marker from
  // T + 1. A lane that still owes a marker of an earlier test sends it
  // before anything else. The deal stays stopped from S until the lanes of
  // the format in effect have their markers.
  logic testing_r;
  logic [NUM_LANES-1:0] test_lanes_r;
  sby_link_cfg_t setting_r;  // code and word of the newest test-start block
  logic [NUM_LANES-1:0] start_owed_r;
  logic [NUM_LANES-1:0] start_owed_nxt;
  logic [NUM_LANES-1:0] stop_owed_r;
  logic [NUM_LANES-1:0] stop_owed_nxt;
  sby_fmt_t [NUM_LANES-1:0] stop_fmt_r;
  logic [NUM_LANES-1:0] halt_lanes_r;  // lanes of the format in effect at the stop
  logic restart_r;  // deal stopped by a test, next block to lane 0
  logic code_on;
  logic [NUM_LANES-1:0] select_mask;
  logic new_stream_waits;
  logic markers_owed;
  logic start_now;
  logic change_now;
  logic stop_now;
  logic halted;
  logic [NUM_LANES-1:0] start_new;
  logic [NUM_LANES-1:0] change_lanes;
  logic change_marker;
  sby_link_cfg_t link_r;
  logic inject_write;

  assign count = lane_count(fmt_r.lane_code);
  assign old_mask = lane_mask(fmt_r.lane_code);
  assign expect_lane = (change_r || restart_r) ? '0 : next_lane_r;
  assign expect_fmt = change_r ? new_fmt_r : fmt_r;
  assign expect_count = lane_count(expect_fmt.lane_code);
  assign lane_after = COUNT_W'(expect_lane) + COUNT_W'(1);

  assign code_on = (i_link.code != LINK_OFF);
  assign select_mask = lane_mask(i_lane_code);
  assign new_stream_waits = i_valid && i_block.first && (i_block.fmt != expect_fmt);
  assign markers_owed = (change_r && marker_seen_r != old_mask) ||
      ((stop_owed_r & lane_mask(expect_fmt.lane_code)) != '0);
  assign start_now = !testing_r && code_on && !markers_owed;
  assign change_now = testing_r && code_on && ((i_link.code != setting_r.code) ||
      (setting_r.code == LINK_FIXED && i_link.word != setting_r.word));
  assign stop_now = testing_r && !code_on;
  assign halted = start_now || testing_r || ((stop_owed_r & halt_lanes_r) != '0);
  assign rb_owed = (rb_pending_r != '0) && (service_r >= i_service_period);
  assign change_begin = !change_r && !drain_r && new_stream_waits && !rb_owed && !halted;
  assign off_change = fmt_r.chipid_en && !i_block.fmt.chipid_en;
  assign agg_quiet = (i_agg_valid == '0) && (i_agg_cut_owed == '0);
  assign drain_end = drain_r && !halted && agg_quiet;
  assign change_open = (change_begin && !off_change) || drain_end;

  // The strobe comes with a LINK_TEST write that keeps a code other than off,
  // and the write changes no other register.
  assign inject_write = !i_link_inject || (code_on && i_link == link_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      link_r <= '{code: LINK_CODE_W'(RST_LINK_TEST), word: LINK_WORD_W'(RST_LINK_WORD)};
    end else begin
      link_r <= i_link;
    end
  end

  // A marker to a lane that owes one for a test is that test's marker, any
  // other belongs to a format change.
  assign change_lanes = push_marker & ~stop_owed_r;
  assign change_marker = (change_lanes != '0);

  // A start block pushed in the cycle of a change may carry either setting,
  // and the lane owes one for the new setting unless it carried that.
  for (genvar l = 0; l < NUM_LANES; l++) begin : g_start
    assign start_new[l] = push_start[l] && change_now && (i_fr_data[l] == start_block(i_link));
  end

  always_comb begin
    start_owed_nxt = start_owed_r & ~push_start;
    stop_owed_nxt  = stop_owed_r & ~push_marker;
    if (change_now) begin
      start_owed_nxt = test_lanes_r & ~start_new;
    end
    if (stop_now) begin
      start_owed_nxt = '0;
      stop_owed_nxt  = stop_owed_nxt | old_mask | test_lanes_r;
    end
    if (start_now) begin
      start_owed_nxt = select_mask;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      testing_r    <= 1'b0;
      test_lanes_r <= '0;
      setting_r    <= '0;
      start_owed_r <= '0;
      stop_owed_r  <= '0;
      halt_lanes_r <= '0;
      restart_r    <= 1'b0;
    end else begin
      start_owed_r <= start_owed_nxt;
      stop_owed_r  <= stop_owed_nxt;
      if (start_now) begin
        testing_r    <= 1'b1;
        test_lanes_r <= select_mask;
        setting_r    <= i_link;
        restart_r    <= 1'b1;
      end
      if (change_now) begin
        setting_r <= i_link;
      end
      if (stop_now) begin
        testing_r    <= 1'b0;
        halt_lanes_r <= old_mask;
      end
      if (deal) begin
        restart_r <= 1'b0;
      end
    end
  end

  // A lane that still owes the marker of an earlier test when another test
  // stops sends one marker, which carries the newer format if the lane is
  // one of the newer test's lanes or of its format.
  always_ff @(posedge i_clk) begin
    for (int l = 0; l < NUM_LANES; l++) begin
      if (stop_now && (old_mask[l] || test_lanes_r[l])) begin
        stop_fmt_r[l] <= fmt_r;
      end
    end
  end

  // DEAL UPDATE
  // A test that starts after the markers of a change puts the new format in
  // effect, so its markers carry it and the deal after it uses it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fmt_r         <= RESET_FMT;
      new_fmt_r     <= RESET_FMT;
      change_r      <= 1'b0;
      drain_r       <= 1'b0;
      marker_seen_r <= '0;
      next_lane_r   <= '0;
      rb_in_seq_r   <= '0;
      rb_out_seq_r  <= '0;
      rb_pending_r  <= '0;
      service_r     <= '0;
      stream_fmt_r  <= RESET_FMT;
    end else begin
      if (change_begin && off_change) begin
        drain_r <= 1'b1;
      end
      if (change_open) begin
        change_r      <= 1'b1;
        drain_r       <= 1'b0;
        new_fmt_r     <= i_block.fmt;
        marker_seen_r <= '0;
      end
      if (change_marker) begin
        marker_seen_r <= marker_seen_r | change_lanes;
      end
      if (start_now && change_r) begin
        fmt_r         <= new_fmt_r;
        change_r      <= 1'b0;
        marker_seen_r <= '0;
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
  logic [HIST_SEL_W-1:0] rb_sel_expect;

`ifdef FORMAL
  assign rb_expect = {REG_ADDR_W'(0), REG_DATA_W'(rb_out_seq_r)};
  assign rb_sel_expect = HIST_SEL_W'(rb_out_seq_r);
`else
  sby_readback_t [2**SEQ_W-1:0] rb_model_r;

  always_ff @(posedge i_clk) begin
    if (rb_push) begin
      rb_model_r[rb_in_seq_r] <= i_rb;
    end
  end

  assign rb_expect = {rb_model_r[rb_out_seq_r].addr, rb_model_r[rb_out_seq_r].data};
  assign rb_sel_expect = rb_model_r[rb_out_seq_r].hist_sel;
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
      assign seen_out[t][l] = pop[l] && !i_lane_ctrl[l] && (i_lane_data[l] == tag[t]) &&
          (kind_r[l][0] == KIND_DATA);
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
      if (enter[t] && !(data_deal && deal_data == i_block.data)) begin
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

  // LANE LEMMAS
  // The lane queue model matches the framer's count, test mode, shown
  // pattern and block kinds.
  logic lane_lemma_ok;

  always_comb begin
    lane_lemma_ok = 1'b1;
    for (int l = 0; l < NUM_LANES; l++) begin
      if (OCC_W'(i_framer_count[l]) != occ_r[l] || occ_r[l] > OCC_W'(2)) begin
        lane_lemma_ok = 1'b0;
      end
      if (i_framer_test[l] != mode_r[l] || i_framer_shown[l] != shows_pattern[l]) begin
        lane_lemma_ok = 1'b0;
      end
      for (int e = 0; e < 2; e++) begin
        if (OCC_W'(e) < occ_r[l] && !entry_kind_ok(i_framer_entry[l][e], kind_r[l][e])) begin
          lane_lemma_ok = 1'b0;
        end
      end
    end
  end

  // TRACKING LEMMAS
  // These tie the tracked positions to the framer storage, so that the
  // induction only starts from states that reset can reach. The parts that
  // rest on unique data are formal only.
  logic lemma_ok;

  always_comb begin
    lemma_ok = lane_lemma_ok;
    for (int t = 0; t < 2; t++) begin
      if (left_r[t] && !entered_r[t]) begin
        lemma_ok = 1'b0;
      end
      if (entered_r[t] && !left_r[t] && (ahead_r[t] >= occ_r[lane_r[t]] ||
          i_framer_entry[lane_r[t]][ahead_r[t][0]] != {tag[t], 1'b0} ||
          kind_r[lane_r[t]][ahead_r[t][0]] != KIND_DATA)) begin
        lemma_ok = 1'b0;
      end
`ifdef FORMAL
      if (entered_r[t] != (in_seq > index[t])) begin
        lemma_ok = 1'b0;
      end
      for (int l = 0; l < NUM_LANES; l++) begin
        for (int e = 0; e < 2; e++) begin
          if (OCC_W'(e) < occ_r[l] && i_framer_entry[l][e] == {tag[t], 1'b0} &&
              kind_r[l][e] == KIND_DATA && !(entered_r[t] && !left_r[t] &&
              lane_r[t] == LANE_W'(l) && ahead_r[t] == OCC_W'(e))) begin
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
  logic test_start_ok;
  logic test_patterns_ok;
  logic test_halt_ok;
  logic test_restart_ok;
  logic inject_ok;
  logic inject_every_ok;
  logic stop_progress_ok;
  logic start_progress_ok;

  assign accept_pushes = !accept || (data_deal && deal_data == i_block.data);

  assign deal_ok = !deal || ((deal_mask & (deal_mask - NUM_LANES'(1))) == '0 &&
      deal_lane == expect_lane && (!change_r || marker_seen_r == old_mask) &&
      (!data_deal || i_block.fmt == expect_fmt) && (!data_deal || accept));

  // A change marker goes once to every old lane, with the new format.
  always_comb begin
    marker_ok = !(change_marker && deal);
    for (int l = 0; l < NUM_LANES; l++) begin
      if (push_marker[l] && stop_owed_r[l] && i_fr_data[l] != marker_block(stop_fmt_r[l])) begin
        marker_ok = 1'b0;
      end
      if (change_lanes[l] && (!change_r || !old_mask[l] || marker_seen_r[l] ||
          i_fr_data[l] != marker_block(new_fmt_r))) begin
        marker_ok = 1'b0;
      end
    end
  end

  always_comb begin
    occupancy_ok = ((i_fr_valid & ~i_fr_ready) == '0) &&
        ((push & ~(push_data | push_rb | push_marker | push_start | push_agg_ctrl)) == '0);
    for (int l = 0; l < NUM_LANES; l++) begin
      if (occ_r[l] > OCC_W'(2) || i_fr_empty[l] != (occ_r[l] == '0 && !mode_r[l])) begin
        occupancy_ok = 1'b0;
      end
      if (i_lane_valid[l] && shows_head[l] && !head_ok[l]) begin
        occupancy_ok = 1'b0;
      end
      if (push[l] && i_lane_pd[l]) begin
        occupancy_ok = 1'b0;
      end
    end
  end

  // Test lanes stay powered from S + 1, and every lane until it has sent
  // the marker that it owes.
  assign power_ok = ((i_lane_valid & i_lane_pd) == '0) && ((i_lane_valid | i_lane_pd) == '1) &&
      ((i_lane_pd & ~i_fr_empty) == '0) &&
      ((i_lane_pd & ((testing_r ? test_lanes_r : '0) | stop_owed_r | mode_r)) == '0);

  assign readback_ok = (rb_pending_r <= SEQ_W'(READBACK_DEPTH)) &&
      (i_rb_full == (rb_pending_r == SEQ_W'(READBACK_DEPTH))) && (!rb_deal || (rb_pending_r != '0
      && deal_data[BLOCK_W-CTRL_TYPE_W-1-:RB_W] == rb_expect &&
      deal_data[BLOCK_W-CTRL_TYPE_W-RB_W-1:0] == {(BLOCK_W - CTRL_TYPE_W - RB_W - HIST_SEL_W)'(0), rb_sel_expect} &&
      (!i_valid || service_r >= i_service_period)));

  // LINK TEST CHECKS
  // A start block goes only to a test lane that owes one and no marker, with
  // the newest setting. A lane that is not in test mode and holds nothing
  // shows an idle block, so no pattern block comes before the start block
  // or after the marker.
  always_comb begin
    test_start_ok = 1'b1;
    for (int l = 0; l < NUM_LANES; l++) begin
      if (push_start[l] && !(testing_r && start_owed_r[l] && !stop_owed_r[l] &&
          (i_fr_data[l] == start_block(setting_r) || start_new[l]))) begin
        test_start_ok = 1'b0;
      end
    end
  end

  always_comb begin
    test_patterns_ok = 1'b1;
    for (int l = 0; l < NUM_LANES; l++) begin
      if (i_lane_valid[l] && !shows_head[l] &&
          !(shows_pattern[l] ? pattern_held_ok[l] : idle_ok[l])) begin
        test_patterns_ok = 1'b0;
      end
    end
  end

  assign test_halt_ok = !deal || (!start_now && !testing_r);

  assign test_restart_ok = !deal || (((stop_owed_r & halt_lanes_r) == '0) &&
      !stop_owed_r[deal_lane] && (!restart_r || deal_lane == '0));

  // The strobe sets the flag of every test lane when a test runs in its
  // cycle, S included, and of no other lane.
  logic [NUM_LANES-1:0] inject_lanes;

  assign inject_lanes = testing_r ? test_lanes_r : (start_now ? select_mask : '0);
  assign inject_ok = (i_fr_inject & ~(i_link_inject ? inject_lanes : '0)) == '0;
  assign inject_every_ok = !i_link_inject || (i_fr_inject == inject_lanes);

  // A waiting read-back block goes out at once when no data waits, and when
  // its service period has passed. Data goes out whenever no read-back block
  // is due. Both wait for a format change that the next block needs, for a
  // test, for the marker that the next lane still owes and for a neighbor
  // block that takes its turn.
  logic fmt_pending;
  logic rb_due;
  logic expect_lane_free;

  assign fmt_pending = change_r || (i_valid && i_block.first && i_block.fmt != fmt_r);
  assign rb_due = (rb_pending_r != '0) && (!i_valid || service_r >= i_service_period);
  assign expect_lane_free = i_fr_ready[expect_lane] && !stop_owed_r[expect_lane];
  assign progress_ok = fmt_pending || halted || !expect_lane_free || agg_turn ||
      (rb_due ? rb_deal : (!i_valid || accept));

  assign pair_ok = (!entered_r[1] || entered_r[0]) &&
      (!left_r[1] || left_r[0] || lane_r[1] != lane_r[0]);

  // Ready while i_valid is low follows what the checker knows is owed, never
  // the block: no format change owed, no test holding the deal, no read-back
  // block past its service period, no neighbor block taking its turn, and a
  // next lane with room and no marker owed.
  assign idle_ready_ok = i_valid || (i_ready == (!change_r && !drain_r && !halted && !rb_owed &&
      expect_lane_free && !agg_turn));

  // LINK TEST PROGRESS
  // After a stop, only the cycles in which every lane of the format in
  // effect that still owes its marker shows ready are counted, and the deal
  // must be free again by the STOP_BOUND-th of them. Start blocks are
  // counted the same way, over the test lanes that owe one and no marker.
  logic [NUM_LANES-1:0] stop_needs;
  logic stop_waiting;
  logic stop_ready;
  logic stop_done;
  logic [WAIT_W-1:0] stop_wait_r;

  assign stop_needs = stop_owed_r & halt_lanes_r;
  assign stop_waiting = !testing_r && (stop_needs != '0);
  assign stop_ready = (i_fr_ready & stop_needs) == stop_needs;
  assign stop_done = (stop_needs & ~push_marker) == '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stop_wait_r <= '0;
    end else if (!stop_waiting || stop_done) begin
      stop_wait_r <= '0;
    end else if (stop_ready && stop_wait_r != '1) begin
      stop_wait_r <= stop_wait_r + WAIT_W'(1);
    end
  end

  assign stop_progress_ok = !stop_waiting || stop_done ||
      ((WAIT_W + 1)'(stop_wait_r) + (WAIT_W + 1)'(stop_ready) < (WAIT_W + 1)'(STOP_BOUND));

  logic [NUM_LANES-1:0] start_needs;
  logic start_waiting;
  logic start_ready;
  logic start_done;
  logic [WAIT_W-1:0] start_wait_r;

  assign start_needs = start_owed_r & ~stop_owed_r;
  assign start_waiting = testing_r && !change_now && !stop_now && (start_needs != '0);
  assign start_ready = (i_fr_ready & start_needs) == start_needs;
  assign start_done = (start_needs & ~push_start) == '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      start_wait_r <= '0;
    end else if (!start_waiting || start_done) begin
      start_wait_r <= '0;
    end else if (start_ready && start_wait_r != '1) begin
      start_wait_r <= start_wait_r + WAIT_W'(1);
    end
  end

  assign start_progress_ok = !start_waiting || start_done ||
      ((WAIT_W + 1)'(start_wait_r) + (WAIT_W + 1)'(start_ready) < (WAIT_W + 1)'(START_BOUND));

  // FORMAT CHANGE PROGRESS
  // A pending change needs the framers of the old lanes until each has taken
  // its marker, and those of new lanes that still owe the marker of a test,
  // and then the framer of lane 0 for the first block of the new deal. Only the cycles in which all of those framers show ready and no
  // test holds the deal are counted, and the change must be done by the
  // CHANGE_BOUND-th of them. A cycle that deals a neighbor block is not
  // counted, since the own share bounds those, and the count starts again
  // at the end of a chip-ID-off drain.
  logic [NUM_LANES-1:0] change_needs;
  logic [NUM_LANES-1:0] joining;
  logic change_ready;
  logic change_done;
  logic [WAIT_W-1:0] change_wait_r;

  always_comb begin
    if (!change_r) begin
      change_needs = old_mask;
    end else if (marker_seen_r != old_mask || (stop_owed_r & joining) != '0) begin
      change_needs = (old_mask & ~marker_seen_r) | (stop_owed_r & joining);
    end else begin
      change_needs = NUM_LANES'(1) << expect_lane;
    end
  end

  assign joining = lane_mask(new_fmt_r.lane_code) & ~old_mask;
  assign change_ready = (i_fr_ready & change_needs) == change_needs;
  assign change_done = change_r && deal;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      change_wait_r <= '0;
    end else if (!fmt_pending || change_done || halted || (change_begin && off_change) ||
        (drain_r && !drain_end)) begin
      change_wait_r <= '0;
    end else if (change_ready && !agg_deal && change_wait_r != '1) begin
      change_wait_r <= change_wait_r + WAIT_W'(1);
    end
  end

  assign change_progress_ok = !fmt_pending || halted || change_done || (drain_r && !drain_end) ||
      agg_deal ||
      ((WAIT_W + 1)'(change_wait_r) + (WAIT_W + 1)'(change_ready) < (WAIT_W + 1)'(CHANGE_BOUND));

  // NEIGHBOR MODEL
  // A neighbor block may be dealt when the deal is free and its format has
  // chip ID, except in the cycle in which a change that keeps chip ID begins,
  // and not while a block of ours waits and SHARE_MAX neighbor blocks went
  // since our last one. Outside a change it must then be dealt, but after the
  // markers of a change the checker sees the new deal only from its first
  // dealt block.
  assign own_deal = data_deal || rb_deal;
  assign own_waits = !drain_r && (rb_due || (i_valid && !new_stream_waits));
  assign agg_may = !halted && expect_fmt.chipid_en && (!change_r || marker_seen_r == old_mask) &&
      !(change_begin && !off_change) && !(own_waits && share_r == SHARE_MAX);
  assign agg_turn = agg_may && !change_r && (i_agg_valid != '0);

  // The nearest input with a block, searched from the farthest back.
  always_comb begin
    logic [AGG_W:0] index;
    agg_pick = '0;
    for (int step = NUM_AGG - 1; step >= 0; step--) begin
      index = (AGG_W + 1)'(agg_next_r) + (AGG_W + 1)'(step);
      if (index >= (AGG_W + 1)'(NUM_AGG)) begin
        index = index - (AGG_W + 1)'(NUM_AGG);
      end
      if (i_agg_valid[index[AGG_W-1:0]]) begin
        agg_pick = index[AGG_W-1:0];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      agg_next_r <= '0;
      share_r    <= '0;
      own_run_r  <= '0;
    end else begin
      if (agg_deal) begin
        agg_next_r <= (agg_input == AGG_W'(NUM_AGG - 1)) ? '0 : agg_input + AGG_W'(1);
      end
      if (own_deal) begin
        share_r <= '0;
      end else if (agg_deal && share_r != SHARE_MAX) begin
        share_r <= share_r + SHARE_W'(1);
      end
      if (own_deal || !own_waits) begin
        own_run_r <= '0;
      end else if (agg_deal && own_run_r != '1) begin
        own_run_r <= own_run_r + SHARE_W'(1);
      end
    end
  end

  // NEIGHBOR CHECKS
  // A pop is the deal of the head that the input shows, with its sideband,
  // and no neighbor control block is pushed without one. Pops go round robin
  // from the input after the last one dealt, ahead of our blocks but never a
  // fourth in a row while one of ours waits, and never in a deal without chip
  // ID. The take and chip ID follow the deal in effect, and the take is low
  // from the cycle after a chip-ID-off change begins until a deal with chip
  // ID.
  logic agg_deal_ok;
  logic agg_order_ok;
  logic agg_chip_ok;
  logic share_ok;
  logic drain_ok;
  logic take_ok;
  logic agg_progress_ok;

  assign agg_deal_ok = ((i_agg_pop & ~i_agg_valid) == '0) &&
      ((i_agg_pop & (i_agg_pop - NUM_AGG'(1))) == '0) &&
      (!agg_deal || (deal && deal_data == i_agg_data[agg_input] &&
      deal_ctrl == i_agg_ctrl[agg_input])) && (agg_deal || push_agg_ctrl == '0);
  assign agg_order_ok = (!agg_deal || (agg_may && agg_input == agg_pick)) &&
      (!own_deal || !(agg_may && i_agg_valid != '0));
  assign agg_chip_ok = !agg_deal || expect_fmt.chipid_en;
  assign share_ok = !(agg_deal && own_waits && own_run_r == SHARE_MAX);
  assign drain_ok = !drain_r || (change_lanes == '0 && !own_deal && !i_ready);

  always_comb begin
    if (drain_r) begin
      take_ok = !i_agg_take;
    end else if (change_r && !new_fmt_r.chipid_en) begin
      take_ok = !i_agg_take;
    end else if (change_r && fmt_r.chipid_en) begin
      take_ok = i_agg_take;
    end else if (change_r) begin
      take_ok = !i_agg_take || marker_seen_r == old_mask;
    end else begin
      take_ok = (i_agg_take == fmt_r.chipid_en);
    end
    if (change_r) begin
      take_ok = take_ok && (i_agg_chip_id == fmt_r.chip_id ||
          (marker_seen_r == old_mask && i_agg_chip_id == new_fmt_r.chip_id));
    end else begin
      take_ok = take_ok && (i_agg_chip_id == fmt_r.chip_id);
    end
  end

  assign agg_progress_ok = !agg_turn || !expect_lane_free || agg_deal;

  // NEIGHBOR BLOCKS FOLLOWED
  // Two blocks of one input are followed from their pop to their lane, the
  // second popped after the first. Neighbor data need not be unique, so each
  // is kept with its sideband, and it leaves when its lane pops with nothing
  // ahead of it, showing the kept block. Formal picks them with the free
  // i_agg_watch, simulation starts a pair every TRACK_EVERY neighbor pops.
  logic [BLOCK_W:0] agg_head;
  logic [1:0] agg_enter;
  logic [1:0] agg_restart;
  logic [1:0] agg_entered_r;
  logic [1:0] agg_left_r;
  logic [1:0][LANE_W-1:0] agg_lane_r;
  logic [1:0][OCC_W-1:0] agg_ahead_r;
  logic [1:0][BLOCK_W:0] agg_tag_r;
  logic [AGG_W-1:0] agg_from_r;  // input of the pair
  logic [1:0] agg_track_ok;
  logic agg_pair_ok;
  logic agg_lemma_ok;

  assign agg_head = {i_agg_data[agg_input], i_agg_ctrl[agg_input]};

`ifdef FORMAL
  assign agg_enter[0] = agg_deal && i_agg_watch && !agg_entered_r[0];
  assign agg_enter[1] = agg_deal && i_agg_watch && agg_entered_r[0] && !agg_entered_r[1] &&
      !agg_enter[0] && agg_input == agg_from_r;
  assign agg_restart = '0;
`else
  localparam int unsigned AGG_PICK_W = 32;
  logic [AGG_PICK_W-1:0] agg_popped_r;
  logic [AGG_PICK_W-1:0] agg_start_r;
  logic agg_pair_free;

  assign agg_pair_free = (!agg_entered_r[0] || agg_left_r[0]) &&
      (!agg_entered_r[1] || agg_left_r[1]);
  assign agg_enter[0] = agg_deal && agg_pair_free && (agg_popped_r >= agg_start_r);
  assign agg_enter[1] = agg_deal && !agg_enter[0] && agg_entered_r[0] && !agg_entered_r[1] &&
      agg_input == agg_from_r;
  assign agg_restart = {agg_enter[0], 1'b0};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      agg_popped_r <= '0;
      agg_start_r  <= '0;
    end else begin
      if (agg_deal) begin
        agg_popped_r <= agg_popped_r + AGG_PICK_W'(1);
      end
      if (agg_enter[0]) begin
        agg_start_r <= agg_popped_r + AGG_PICK_W'(TRACK_EVERY);
      end
    end
  end
`endif

  always_ff @(posedge i_clk) begin
    if (agg_enter[0]) begin
      agg_from_r <= agg_input;
    end
  end

  for (genvar t = 0; t < 2; t++) begin : g_agg_track
    logic [LANE_W-1:0] lane;
    logic shows_tag;

    assign lane = agg_lane_r[t];
    assign shows_tag = {i_lane_data[lane], i_lane_ctrl[lane]} == agg_tag_r[t] &&
        agg_kind(kind_r[lane][0]);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        agg_entered_r[t] <= 1'b0;
        agg_left_r[t]    <= 1'b0;
        agg_lane_r[t]    <= '0;
        agg_ahead_r[t]   <= '0;
      end else begin
        if (agg_enter[t]) begin
          agg_entered_r[t] <= 1'b1;
          agg_left_r[t]    <= 1'b0;
          agg_lane_r[t]    <= deal_lane;
          agg_ahead_r[t]   <= occ_r[deal_lane] - OCC_W'(pop[deal_lane]);
        end else if (agg_restart[t]) begin
          agg_entered_r[t] <= 1'b0;
          agg_left_r[t]    <= 1'b0;
        end else if (agg_entered_r[t] && !agg_left_r[t] && pop[lane]) begin
          if (agg_ahead_r[t] == '0) begin
            agg_left_r[t] <= 1'b1;
          end else begin
            agg_ahead_r[t] <= agg_ahead_r[t] - OCC_W'(1);
          end
        end
      end
    end

    // Kept data needs no reset, since agg_entered_r qualifies it.
    always_ff @(posedge i_clk) begin
      if (agg_enter[t]) begin
        agg_tag_r[t] <= agg_head;
      end
    end

    assign agg_track_ok[t] = !(agg_enter[t] && !(deal && {deal_data, deal_ctrl} == agg_head)) &&
        !(agg_entered_r[t] && !agg_left_r[t] && agg_ahead_r[t] == '0 && pop[lane] && !shows_tag);
  end

  assign agg_pair_ok = (!agg_entered_r[1] || agg_entered_r[0]) &&
      (!agg_left_r[1] || agg_left_r[0] || agg_lane_r[1] != agg_lane_r[0]);

  // These tie the followed blocks to the framer storage for the induction.
  always_comb begin
    agg_lemma_ok = 1'b1;
    for (int t = 0; t < 2; t++) begin
      if (agg_left_r[t] && !agg_entered_r[t]) begin
        agg_lemma_ok = 1'b0;
      end
      if (agg_entered_r[t] && !agg_left_r[t] && (agg_ahead_r[t] >= occ_r[agg_lane_r[t]] ||
          i_framer_entry[agg_lane_r[t]][agg_ahead_r[t][0]] != agg_tag_r[t] ||
          !agg_kind(kind_r[agg_lane_r[t]][agg_ahead_r[t][0]]))) begin
        agg_lemma_ok = 1'b0;
      end
    end
    if (agg_entered_r == 2'b11 && agg_left_r == 2'b00 && agg_lane_r[0] == agg_lane_r[1] &&
        agg_ahead_r[0] >= agg_ahead_r[1]) begin
      agg_lemma_ok = 1'b0;
    end
  end

  // NEIGHBOR SOURCES
  // A control block shown is one that an input forwards.
  logic agg_blocks_ok;

  always_comb begin
    agg_blocks_ok = 1'b1;
    for (int n = 0; n < NUM_AGG; n++) begin
      if (i_agg_valid[n] && !agg_block_ok(i_agg_data[n], i_agg_ctrl[n], AGG_W'(n))) begin
        agg_blocks_ok = 1'b0;
      end
    end
  end

  // PROPERTIES
`ifdef FORMAL
  // A head that is not popped stays.
  logic [NUM_AGG-1:0] agg_hold_r;
  logic [NUM_AGG-1:0][BLOCK_W:0] agg_head_r;
  logic agg_held_ok;

  always_ff @(posedge i_clk) begin
    agg_hold_r <= {NUM_AGG{i_rst_n}} & i_agg_valid & ~i_agg_pop;
    for (int n = 0; n < NUM_AGG; n++) begin
      agg_head_r[n] <= {i_agg_data[n], i_agg_ctrl[n]};
    end
  end

  always_comb begin
    agg_held_ok = 1'b1;
    for (int n = 0; n < NUM_AGG; n++) begin
      if (agg_hold_r[n] && !(i_agg_valid[n] && {i_agg_data[n], i_agg_ctrl[n]} == agg_head_r[n]))
          begin
        agg_held_ok = 1'b0;
      end
    end
  end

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
  m_lane_select :
  assume property (@(posedge i_clk) i_lane_code != 2'd3);
  m_inject_write :
  assume property (@(posedge i_clk) !i_rst_n || inject_write);
  m_agg_held :
  assume property (@(posedge i_clk) !i_rst_n || agg_held_ok);
  m_agg_blocks :
  assume property (@(posedge i_clk) !i_rst_n || agg_blocks_ok);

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
  m_test_start :
  assume property (@(posedge i_clk) !live_r || !i_rst_n || test_start_ok);
  m_test_patterns :
  assume property (@(posedge i_clk) !live_r || !i_rst_n || test_patterns_ok);
  m_test_halt :
  assume property (@(posedge i_clk) !live_r || !i_rst_n || test_halt_ok);
  m_test_restart :
  assume property (@(posedge i_clk) !live_r || !i_rst_n || test_restart_ok);
  m_agg_deal :
  assume property (@(posedge i_clk) !live_r || !i_rst_n || agg_deal_ok);
  m_agg_order :
  assume property (@(posedge i_clk) !live_r || !i_rst_n || agg_order_ok);
  m_agg_chip_id :
  assume property (@(posedge i_clk) !live_r || !i_rst_n || agg_chip_ok);
  m_drain :
  assume property (@(posedge i_clk) !live_r || !i_rst_n || drain_ok);

  a_tracked :
  assert property (@(posedge i_clk) !live_r || !i_rst_n || (&track_ok));
  a_tracked_pair :
  assert property (@(posedge i_clk) !live_r || pair_ok);
  a_tracking_lemmas :
  assert property (@(posedge i_clk) !live_r || lemma_ok);
  a_agg_tracked :
  assert property (@(posedge i_clk) !live_r || !i_rst_n || (&agg_track_ok));
  a_agg_tracked_pair :
  assert property (@(posedge i_clk) !live_r || agg_pair_ok);
  a_agg_tracking_lemmas :
  assert property (@(posedge i_clk) !live_r || agg_lemma_ok);
`elsif FV_READBACK
  a_readback :
  assert property (@(posedge i_clk) !live_r || !i_rst_n || readback_ok);
  a_progress :
  assert property (@(posedge i_clk) !live_r || !i_rst_n || progress_ok);
  a_change_progress :
  assert property (@(posedge i_clk) !live_r || !i_rst_n || change_progress_ok);
  a_stop_progress :
  assert property (@(posedge i_clk) !live_r || !i_rst_n || stop_progress_ok);
  a_start_progress :
  assert property (@(posedge i_clk) !live_r || !i_rst_n || start_progress_ok);
  a_agg_progress :
  assert property (@(posedge i_clk) !live_r || !i_rst_n || agg_progress_ok);
  a_agg_share :
  assert property (@(posedge i_clk) !live_r || !i_rst_n || share_ok);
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
  a_test_start :
  assert property (@(posedge i_clk) !live_r || !i_rst_n || test_start_ok);
  a_test_patterns :
  assert property (@(posedge i_clk) !live_r || !i_rst_n || test_patterns_ok);
  a_test_halt :
  assert property (@(posedge i_clk) !live_r || !i_rst_n || test_halt_ok);
  a_test_restart :
  assert property (@(posedge i_clk) !live_r || !i_rst_n || test_restart_ok);
  a_inject_lanes :
  assert property (@(posedge i_clk) !live_r || !i_rst_n || inject_ok);
  a_inject_every_lane :
  assert property (@(posedge i_clk) !live_r || !i_rst_n || inject_every_ok);
  a_agg_deal :
  assert property (@(posedge i_clk) !live_r || !i_rst_n || agg_deal_ok);
  a_agg_order :
  assert property (@(posedge i_clk) !live_r || !i_rst_n || agg_order_ok);
  a_agg_chip_id :
  assert property (@(posedge i_clk) !live_r || !i_rst_n || agg_chip_ok);
  a_drain :
  assert property (@(posedge i_clk) !live_r || !i_rst_n || drain_ok);
  a_agg_take :
  assert property (@(posedge i_clk) !live_r || !i_rst_n || take_ok);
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
  c_pattern_held :
  cover property (@(posedge i_clk) live_r && i_rst_n && held_r[3] && pattern_out[3] &&
      occ_r[3] != '0);
  c_test_change :
  cover property (@(posedge i_clk) live_r && i_rst_n && mode_r[1] && pop[1] &&
      kind_r[1][0] == KIND_START);
  c_restart_lane_owes :
  cover property (@(posedge i_clk) live_r && i_rst_n && restart_r && data_deal &&
      stop_owed_r[3] && occ_r[0] != '0);
  c_own_at_share :
  cover property (@(posedge i_clk) live_r && i_rst_n && own_deal && share_r == SHARE_MAX &&
      i_agg_valid != '0);
  c_drain_deal :
  cover property (@(posedge i_clk) live_r && i_rst_n && drain_r && agg_deal);
  c_drain_markers :
  cover property (@(posedge i_clk) live_r && i_rst_n && change_marker && !new_fmt_r.chipid_en &&
      fmt_r.chipid_en);
  c_agg_pair_one_lane :
  cover property (@(posedge i_clk) live_r && i_rst_n && agg_left_r == 2'b11 &&
      agg_lane_r[0] == agg_lane_r[1]);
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
  m_lane_select :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_lane_code != 2'd3);
  m_inject_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) inject_write);
  m_agg_blocks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) agg_blocks_ok);

  // The input units must also write their FIFOs only while the deal takes
  // blocks or a cut is owed, and an owed cut must show in the FIFO once it is
  // no longer owed. The proofs do not need these.
  for (genvar n = 0; n < NUM_AGG; n++) begin : g_agg_source
    m_agg_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_agg_valid[n] && !i_agg_pop[n] |=> i_agg_valid[n] && $stable(
        {i_agg_data[n], i_agg_ctrl[n]}
    ));
    m_agg_written :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_agg_valid[n] && !i_agg_cut_owed[n] && !i_agg_take |=> !i_agg_valid[n]);
    m_agg_cut_written :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_agg_cut_owed[n] |=> i_agg_cut_owed[n] || i_agg_valid[n]);
  end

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
  a_test_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) test_start_ok);
  a_test_patterns :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) test_patterns_ok);
  a_test_halt :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) test_halt_ok);
  a_test_restart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) test_restart_ok);
  a_inject_lanes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) inject_ok);
  a_inject_every_lane :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) inject_every_ok);
  a_stop_progress :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stop_progress_ok);
  a_start_progress :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start_progress_ok);
  a_tracked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &track_ok);
  a_tracked_pair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pair_ok);
  a_tracking_lemmas :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lemma_ok);
  a_agg_deal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) agg_deal_ok);
  a_agg_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) agg_order_ok);
  a_agg_chip_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) agg_chip_ok);
  a_agg_share :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) share_ok);
  a_drain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) drain_ok);
  a_agg_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take_ok);
  a_agg_take_falls :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    change_begin && off_change |=> !i_agg_take);
  a_drain_before_markers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    drain_r && !drain_end |=> change_lanes == '0);
  a_agg_progress :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) agg_progress_ok);
  a_agg_tracked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &agg_track_ok);
  a_agg_tracked_pair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) agg_pair_ok);
  a_agg_tracking_lemmas :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) agg_lemma_ok);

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
  c_pattern_held :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    held_r[3] && pattern_out[3] && occ_r[3] != '0);
  c_test_change :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    mode_r[1] && pop[1] && kind_r[1][0] == KIND_START);
  c_restart_lane_owes :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    restart_r && data_deal && stop_owed_r[3] && occ_r[0] != '0);
  c_own_at_share :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    own_deal && share_r == SHARE_MAX && i_agg_valid != '0);
  c_drain_deal :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) drain_r && agg_deal);
  c_drain_markers :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    change_marker && !new_fmt_r.chipid_en && fmt_r.chipid_en);
  c_agg_pair_one_lane :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    agg_left_r == 2'b11 && agg_lane_r[0] == agg_lane_r[1]);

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
  longint tests_started = 0;
  longint test_changes = 0;
  longint start_blocks = 0;
  longint pattern_blocks = 0;
  longint test_markers = 0;
  longint restarts = 0;
  longint restarts_owing = 0;  // with a test lane outside the format still owing its marker
  longint injections = 0;
  longint agg_deals = 0;
  longint drain_deals = 0;  // dealt in a chip-ID-off drain
  longint drains = 0;
  longint own_at_share = 0;  // ours dealt at the share with a neighbor block waiting
  longint agg_tracked_out = 0;

  always @(posedge i_clk) begin
    if (i_rst_n) begin
      data_deals += longint'(data_deal);
      rb_deals += longint'(rb_deal);
      rb_deals_waiting += longint'(rb_deal && i_valid);
      markers += longint'(change_marker);
      changes_with_backlog += longint'(change_r && deal && occ_r != '0);
      four_to_one_with_backlog += longint'(change_r && deal && fmt_r.lane_code == LANES_4 &&
                                           expect_fmt.lane_code == LANES_1 && occ_r[3] != '0);
      changes_done += longint'(change_done);
      changes_at_bound += longint'(change_done && change_ready &&
                                   change_wait_r == WAIT_W'(CHANGE_BOUND - 1));
      tests_started += longint'(start_now);
      test_changes += longint'(change_now);
      start_blocks += longint'($countones(push_start));
      pattern_blocks += longint'($countones(pattern_out));
      test_markers += longint'($countones(push_marker & stop_owed_r));
      restarts += longint'(restart_r && deal);
      restarts_owing += longint'(restart_r && deal && stop_owed_r != '0);
      injections += longint'(i_fr_inject != '0);
      agg_deals += longint'(agg_deal);
      drain_deals += longint'(drain_r && agg_deal);
      drains += longint'(drain_end);
      own_at_share += longint'(own_deal && share_r == SHARE_MAX && i_agg_valid != '0);
      for (int t = 0; t < 2; t++) begin
        agg_tracked_out += longint'(agg_entered_r[t] && !agg_left_r[t] && agg_ahead_r[t] == '0 &&
                                    pop[agg_lane_r[t]]);
      end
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
    $write(", %0d format changes done (%0d at the bound of %0d ready cycles)", changes_done,
           changes_at_bound, CHANGE_BOUND);
    $write(", %0d link tests started, %0d changed, %0d test-start blocks, %0d pattern blocks",
           tests_started, test_changes, start_blocks, pattern_blocks);
    $write(", %0d test markers, %0d restarts (%0d with a marker still owed), %0d injections",
           test_markers, restarts, restarts_owing, injections);
    $write(", %0d neighbor blocks (%0d in %0d chip-ID-off drains)", agg_deals, drain_deals,
           drains);
    $display(", %0d of ours at the share, %0d followed neighbor blocks out", own_at_share,
             agg_tracked_out);
  end
`endif

endmodule
