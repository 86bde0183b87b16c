// Lane framer: a two-block buffer in front of one serializer.
module sby_lane_framer
  import sby_pkg::*;
(
    input  logic               i_clk,
    input  logic               i_rst_n,
    // DISTRIBUTOR SIDE
    input  logic               i_valid,
    input  logic [BLOCK_W-1:0] i_data,
    input  logic               i_ctrl,
    output logic               o_ready,
    input  logic               i_pd,
    output logic               o_empty,
    // LANE SIDE
    output logic               o_lane_valid,
    output logic [BLOCK_W-1:0] o_lane_data,
    output logic               o_lane_ctrl,
    input  logic               i_lane_ready,
    // LINK TEST
    input  logic               i_inject,
    output logic               o_clk_req
);

  localparam int unsigned DEPTH = 2;
  localparam int unsigned COUNT_W = 2;
  localparam int unsigned CTRL_TYPE_W = 8;
  localparam int unsigned CTRL_TYPE_LSB = BLOCK_W - CTRL_TYPE_W;
  localparam logic [BLOCK_W-1:0] IDLE_BLOCK = {CTRL_IDLE, (BLOCK_W - CTRL_TYPE_W)'(0)};

  typedef struct packed {
    logic [BLOCK_W-1:0] data;
    logic ctrl;
  } entry_t;

  // STATE
  entry_t [DEPTH-1:0] entry_r;  // entry 0 is the head
  entry_t [DEPTH-1:0] entry_nxt;
  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] count_nxt;
  logic test_r;  // between a taken test-start block and a taken marker
  logic test_nxt;
  logic shown_r;  // a pattern block is on the lane
  logic shown_nxt;

  logic push;
  logic pop;
  logic holding;
  logic [BLOCK_W-1:0] pattern;
  logic pattern_taken;
  logic pattern_held;

  // HANDSHAKES
  assign holding      = (count_r != '0);
  assign o_ready      = (count_r != COUNT_W'(DEPTH));
  assign o_empty      = !holding && !test_r;
  assign o_lane_valid = i_rst_n & !i_pd;
  assign push         = i_valid & o_ready;
  assign pop          = o_lane_valid & i_lane_ready & holding & !shown_r;

  // LANE OUTPUT
  // Built from registered state alone, so an idle lane stays correct while
  // the branch clock is stopped.
  always_comb begin
    if (shown_r) begin
      o_lane_data = pattern;
      o_lane_ctrl = 1'b0;
    end else if (holding) begin
      o_lane_data = entry_r[0].data;
      o_lane_ctrl = entry_r[0].ctrl;
    end else begin
      o_lane_data = IDLE_BLOCK;
      o_lane_ctrl = 1'b1;
    end
  end

  // BUFFER
  always_comb begin
    entry_nxt = entry_r;
    count_nxt = count_r;

    if (pop) begin
      entry_nxt[0] = entry_r[1];
    end

    if (push) begin
      entry_nxt[count_r-COUNT_W'(pop)] = {i_data, i_ctrl};
    end

    count_nxt = count_r + COUNT_W'(push) - COUNT_W'(pop);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else begin
      count_r <= count_nxt;
    end
  end

  // Block storage needs no reset, since count_r qualifies every entry.
  always_ff @(posedge i_clk) begin
    entry_r <= entry_nxt;
  end

  // TEST MODE
  logic [CTRL_TYPE_W-1:0] head_type;
  logic start_taken;
  logic marker_taken;
  logic marker_pushed;
  logic queue_empty_nxt;
  logic load;

  assign head_type       = entry_r[0].data[CTRL_TYPE_LSB+:CTRL_TYPE_W];
  assign start_taken     = pop && entry_r[0].ctrl && (head_type == CTRL_TEST_START);
  assign marker_taken    = pop && entry_r[0].ctrl && (head_type == CTRL_FORMAT);
  assign marker_pushed   = push && i_ctrl && (i_data[CTRL_TYPE_LSB+:CTRL_TYPE_W] == CTRL_FORMAT);

  // A shown pattern block stays until taken, even over a block pushed behind
  // it. A new one goes on the lane whenever the queue runs empty in test mode,
  // so the generator loads only blocks that will be shown.
  assign pattern_taken   = o_lane_valid & i_lane_ready & shown_r;
  assign pattern_held    = shown_r & !pattern_taken;
  assign test_nxt        = start_taken || (test_r && !marker_taken);
  assign shown_nxt       = test_nxt && (pattern_held || queue_empty_nxt);
  assign load            = test_nxt && !pattern_held && queue_empty_nxt;

  // The same as count_nxt == 0, written so that the late i_valid comes last
  // on the way to the generator's 64 block enables. With one block or none
  // left the queue has room, so a valid is a push.
  assign queue_empty_nxt = (count_r == COUNT_W'(pop)) && !i_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      test_r  <= 1'b0;
      shown_r <= 1'b0;
    end else begin
      test_r  <= test_nxt;
      shown_r <= shown_nxt;
    end
  end

  // PATTERN GENERATOR
  // A marker drops a pending flip, because no pattern block is loaded once
  // the marker is queued.
  sby_link_pattern u_link_pattern (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_load  (load),
      .i_seed  (start_taken),
      .i_code  (entry_r[0].data[START_CODE_LSB+:LINK_CODE_W]),
      .i_word  (entry_r[0].data[LINK_WORD_W-1:0]),
      .i_inject(i_inject),
      .i_clear (marker_pushed || marker_taken),
      .o_block (pattern)
  );

  // CLOCK REQUEST
  assign o_clk_req = i_valid | holding | test_r | i_inject;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic head_wait;

  assign head_wait = holding && !pop;

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= COUNT_W'(DEPTH));
  a_push_when_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> o_ready);
  a_no_push_powered_down :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> !i_pd);
  a_pd_only_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pd |-> !holding);
  a_pd_not_in_test :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pd |-> !test_r);
  a_head_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) head_wait |=> $stable(entry_r[0]));
  a_idle_when_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !holding && !shown_r |-> o_lane_ctrl && (o_lane_data == IDLE_BLOCK));
  a_pattern_in_test :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) shown_r |-> test_r && !o_lane_ctrl);
  a_pattern_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pattern_held |=> shown_r);
  a_pattern_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pattern_held |=> $stable(o_lane_data));
  a_pattern_without_gap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    test_r && !holding && !i_valid |=> shown_r);
  a_queue_empty_next :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) queue_empty_nxt == (count_nxt == '0));
  a_clock_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !o_clk_req |-> (count_nxt === count_r) && (entry_nxt === entry_r) && (test_nxt == test_r)
      && (shown_nxt == shown_r) && !load);
`endif

endmodule
