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
    output logic               o_clk_req
);

  localparam int unsigned DEPTH = 2;
  localparam int unsigned COUNT_W = 2;
  localparam int unsigned CTRL_TYPE_W = 8;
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

  logic push;
  logic pop;
  logic holding;

  // HANDSHAKES
  assign holding      = (count_r != '0);
  assign o_ready      = (count_r != COUNT_W'(DEPTH));
  assign o_empty      = !holding;
  assign o_lane_valid = i_rst_n & !i_pd;
  assign push         = i_valid & o_ready;
  assign pop          = o_lane_valid & i_lane_ready & holding;

  // LANE OUTPUT
  // Built from registered state alone, so an idle lane stays correct while
  // the branch clock is stopped.
  assign o_lane_data  = holding ? entry_r[0].data : IDLE_BLOCK;
  assign o_lane_ctrl  = holding ? entry_r[0].ctrl : 1'b1;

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

  // CLOCK REQUEST
  assign o_clk_req = i_valid | holding;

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
  a_head_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) head_wait |=> $stable(entry_r[0]));
  a_idle_when_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !holding |-> o_lane_ctrl && (o_lane_data == IDLE_BLOCK));
  a_clock_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !o_clk_req |-> (count_nxt === count_r) && (entry_nxt === entry_r));
`endif

endmodule
