// Aggregation input: filters one neighbor lane into a FIFO for the lane distributor.
module sby_agg_input
  import sby_pkg::*;
#(
    parameter int unsigned INPUT = 0,
    parameter int unsigned DEPTH = AGG_FIFO_DEPTH
) (
    input  logic                i_port_clk,
    input  logic                i_fifo_clk,
    input  logic                i_rst_n,
    input  logic                i_enable,
    input  logic                i_take,
    input  logic [CHIPID_W-1:0] i_chip_id,
    // NEIGHBOR PORT
    input  logic                i_agg_valid,
    input  logic [ BLOCK_W-1:0] i_agg_data,
    input  logic                i_agg_ctrl,
    // FIFO HEAD
    output logic                o_valid,
    output logic [ BLOCK_W-1:0] o_data,
    output logic                o_ctrl,
    input  logic                i_pop,
    output logic                o_cut_owed,
    // STATUS AND POWER
    output logic                o_forwarded,
    output logic                o_dropped,
    output logic                o_error,
    output logic                o_port_clk_req,
    output logic                o_fifo_clk_req
);

  localparam int unsigned CTRL_TYPE_W = 8;
  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned CHIPID_LSB = NS_BIT - CHIPID_W;
  localparam int unsigned CUT_PAD_W = BLOCK_W - CTRL_TYPE_W - AGG_W;
  localparam logic [CTRL_TYPE_W-1:0] TYPE_OFFSET = CTRL_AGG_BASE + CTRL_TYPE_W'(16 * (INPUT + 1));
  localparam logic [BLOCK_W-1:0] CUT_BLOCK = {CTRL_CUT, CUT_PAD_W'(0), AGG_W'(INPUT)};
  localparam logic [COUNT_W-1:0] FULL = COUNT_W'(DEPTH);
  localparam logic [COUNT_W-1:0] ONE_FREE = COUNT_W'(DEPTH - 1);
  localparam logic [PTR_W-1:0] LAST = PTR_W'(DEPTH - 1);

  if (DEPTH < 2 || INPUT >= NUM_AGG) begin : g_param_check
    $error("DEPTH must be at least 2 and INPUT below NUM_AGG");
  end

  typedef enum logic [1:0] {
    ST_WAIT_MARKER,
    ST_WAIT_START,
    ST_FORWARD,
    ST_DROP
  } state_e;

  typedef struct packed {
    logic [BLOCK_W-1:0] data;
    logic ctrl;
  } entry_t;

  function automatic logic [PTR_W-1:0] ptr_step(input logic [PTR_W-1:0] ptr);
    ptr_step = (ptr == LAST) ? '0 : ptr + PTR_W'(1);
  endfunction

  // PORT STATE
  logic port_valid_r;  // a taken block waits for its decision
  logic port_busy_r;  // and it is not an idle block
  logic [BLOCK_W-1:0] port_data_r;
  logic port_ctrl_r;
  state_e state_r, state_dec, state_nxt;
  logic test_r, test_nxt;  // neighbor link test, from its start block to its marker
  logic owed_r, owed_nxt;
  logic active_r;
  logic active;  // the port is taken in this cycle

  // FIFO STATE
  entry_t [DEPTH-1:0] entry_r;
  entry_t [DEPTH-1:0] entry_nxt;
  logic [PTR_W-1:0] wr_ptr_r, wr_ptr_nxt;
  logic [PTR_W-1:0] rd_ptr_r, rd_ptr_nxt;
  logic [COUNT_W-1:0] count_r, count_nxt;

  // PORT REGISTER
  // A cleared enable waits while a stream is being forwarded, so that its
  // tail is not lost, and while a cut is owed. The block taken in the last
  // active cycle is still decided in the next one.
  logic port_load;
  logic port_idle;

  assign active = i_enable || (active_r && ((state_r == ST_FORWARD) || owed_r));
  assign port_load = active && i_agg_valid;
  assign port_idle = i_agg_ctrl && (i_agg_data[CTRL_TYPE_LSB+:CTRL_TYPE_W] == CTRL_IDLE);

  always_ff @(posedge i_port_clk) begin
    if (!i_rst_n) begin
      port_valid_r <= 1'b0;
      port_busy_r  <= 1'b0;
    end else begin
      port_valid_r <= port_load;
      port_busy_r  <= port_load && !port_idle;
    end
  end

  // The block itself is qualified by port_valid_r and needs no reset.
  always_ff @(posedge i_port_clk) begin
    if (port_load) begin
      port_data_r <= i_agg_data;
      port_ctrl_r <= i_agg_ctrl;
    end
  end

  // BLOCK CLASS
  logic [CTRL_TYPE_W-1:0] port_type;
  logic is_info;  // read-back or format marker
  logic is_marker;
  logic is_test_start;
  logic is_unknown;
  logic is_data;  // neighbor data, outside a link test
  logic is_start;
  logic is_cont;
  logic own_id;

  assign port_type = port_data_r[CTRL_TYPE_LSB+:CTRL_TYPE_W];
  assign is_info = port_valid_r && port_ctrl_r &&
      ((port_type == CTRL_READBACK) || (port_type == CTRL_FORMAT));
  assign is_marker = port_valid_r && port_ctrl_r && (port_type == CTRL_FORMAT);
  assign is_test_start = port_valid_r && port_ctrl_r && (port_type == CTRL_TEST_START);
  assign is_unknown = port_valid_r && port_ctrl_r && !is_info && !is_test_start &&
      (port_type != CTRL_IDLE);
  assign is_data = port_valid_r && !port_ctrl_r && !test_r;
  assign is_start = is_data && port_data_r[NS_BIT];
  assign is_cont = is_data && !port_data_r[NS_BIT];
  assign own_id = (port_data_r[CHIPID_LSB+:CHIPID_W] == i_chip_id);

  // ROOM
  // Room is counted at the start of the cycle, and a cut goes in first.
  logic cut_write;
  logic room;

  assign cut_write = owed_r && (count_r != FULL);
  assign room = cut_write ? (count_r < ONE_FREE) : (count_r != FULL);

  // DECISION
  logic stop;  // a stream start decided with the enable clear
  logic forward;
  logic drop;
  logic error;
  logic owe;

  assign stop = !i_enable && is_start && (state_r != ST_WAIT_MARKER);

  always_comb begin
    state_dec = state_r;
    test_nxt  = test_r;
    forward   = 1'b0;
    drop      = 1'b0;
    error     = 1'b0;
    owe       = 1'b0;

    if (is_info) begin
      forward = i_take && room;
      drop    = !forward;
      if (state_r == ST_WAIT_MARKER) begin
        state_dec = ST_WAIT_START;
      end
      if (is_marker) begin
        test_nxt = 1'b0;
      end
    end

    if (is_test_start) begin
      test_nxt = 1'b1;
    end

    if (is_unknown) begin
      error = 1'b1;
    end

    if (stop) begin
      state_dec = ST_WAIT_START;
    end

    if (is_start && !stop && (state_r != ST_WAIT_MARKER)) begin
      forward   = i_take && !own_id && room;
      drop      = !forward;
      error     = own_id;
      state_dec = forward ? ST_FORWARD : ST_DROP;
    end

    if (is_cont && (state_r == ST_FORWARD)) begin
      forward = i_take && room;
      drop    = !forward;
      owe     = !forward;
      if (!forward) begin
        state_dec = ST_DROP;
      end
    end

    if (is_cont && (state_r == ST_DROP)) begin
      drop = 1'b1;
    end
  end

  // DATA STATE
  assign owed_nxt  = (owed_r && !cut_write) || owe;
  assign state_nxt = active ? state_dec : ST_WAIT_MARKER;

  always_ff @(posedge i_port_clk) begin
    if (!i_rst_n) begin
      state_r  <= ST_WAIT_MARKER;
      test_r   <= 1'b0;
      owed_r   <= 1'b0;
      active_r <= 1'b0;
    end else begin
      state_r  <= state_nxt;
      test_r   <= active && test_nxt;
      owed_r   <= owed_nxt;
      active_r <= active;
    end
  end

  // FIFO
  // Up to two writes per cycle, an owed cut first, then the decided block.
  logic pop;
  logic [PTR_W-1:0] block_ptr;
  logic [BLOCK_W-1:0] forward_data;

  assign pop = i_pop && o_valid;
  assign block_ptr = cut_write ? ptr_step(wr_ptr_r) : wr_ptr_r;
  assign forward_data = port_ctrl_r ?
      {TYPE_OFFSET + port_type, port_data_r[CTRL_TYPE_LSB-1:0]} : port_data_r;

  always_comb begin
    entry_nxt = entry_r;
    if (cut_write) begin
      entry_nxt[wr_ptr_r] = {CUT_BLOCK, 1'b1};
    end
    if (forward) begin
      entry_nxt[block_ptr] = {forward_data, port_ctrl_r};
    end
  end

  assign wr_ptr_nxt = forward ? ptr_step(block_ptr) : block_ptr;
  assign rd_ptr_nxt = pop ? ptr_step(rd_ptr_r) : rd_ptr_r;
  assign count_nxt  = count_r + COUNT_W'(cut_write) + COUNT_W'(forward) - COUNT_W'(pop);

  always_ff @(posedge i_fifo_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      wr_ptr_r <= wr_ptr_nxt;
      rd_ptr_r <= rd_ptr_nxt;
      count_r  <= count_nxt;
    end
  end

  // Entries are qualified by count_r and need no reset.
  always_ff @(posedge i_fifo_clk) begin
    entry_r <= entry_nxt;
  end

  // OUTPUTS
  assign o_valid        = (count_r != '0);
  assign o_data         = entry_r[rd_ptr_r].data;
  assign o_ctrl         = entry_r[rd_ptr_r].ctrl;
  assign o_cut_owed     = owed_r;
  assign o_forwarded    = forward;
  assign o_dropped      = drop;
  assign o_error        = error;
  assign o_port_clk_req = i_enable | active_r | owed_r;
  assign o_fifo_clk_req = o_valid | port_busy_r | owed_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  // STREAM MODEL
  // Follows the written sequence against the decided blocks, apart from the
  // state machine: whether the stream of the last written data block may go
  // on, whether a block of it was dropped with no cut written since, and
  // whether the start rule has been met since the input was last inactive.
  localparam int unsigned SEQ_W = COUNT_W;

  logic sva_test_r;
  logic sva_open_r;
  logic sva_due_r;
  logic sva_rule_r;
  logic sva_started_r;
  logic sva_data;
  logic sva_written_start;
  logic sva_written_cont;
  logic sva_fwd_ok;

  assign sva_data = port_valid_r && !port_ctrl_r && !sva_test_r;
  assign sva_written_start = forward && sva_data && port_data_r[NS_BIT];
  assign sva_written_cont = forward && sva_data && !port_data_r[NS_BIT];
  assign sva_fwd_ok = port_ctrl_r ? is_info : (sva_started_r || (sva_written_start && sva_rule_r));

  always_ff @(posedge i_port_clk) begin
    if (!i_rst_n || !active) begin
      sva_test_r    <= 1'b0;
      sva_open_r    <= 1'b0;
      sva_due_r     <= 1'b0;
      sva_rule_r    <= 1'b0;
      sva_started_r <= 1'b0;
    end else begin
      if (port_valid_r && port_ctrl_r && (port_type == CTRL_TEST_START)) begin
        sva_test_r <= 1'b1;
      end else if (port_valid_r && port_ctrl_r && (port_type == CTRL_FORMAT)) begin
        sva_test_r <= 1'b0;
      end
      if (sva_data) begin
        sva_open_r <= forward && (port_data_r[NS_BIT] || sva_open_r);
      end
      sva_due_r <= (sva_due_r && !cut_write) ||
          (sva_data && !port_data_r[NS_BIT] && sva_open_r && !forward);
      if (is_info) begin
        sva_rule_r <= 1'b1;
      end
      if (sva_data && port_data_r[NS_BIT] && sva_rule_r) begin
        sva_started_r <= 1'b1;
      end
    end
  end

  // FIFO MODEL
  // Every write is numbered, and the head must carry the number of the next read.
  logic [DEPTH-1:0][SEQ_W-1:0] sva_tag_r;
  logic [SEQ_W-1:0] sva_wr_tag_r;
  logic [SEQ_W-1:0] sva_rd_tag_r;

  always_ff @(posedge i_fifo_clk) begin
    if (cut_write) begin
      sva_tag_r[wr_ptr_r] <= sva_wr_tag_r;
    end
    if (forward) begin
      sva_tag_r[block_ptr] <= sva_wr_tag_r + SEQ_W'(cut_write);
    end
    if (!i_rst_n) begin
      sva_wr_tag_r <= '0;
      sva_rd_tag_r <= '0;
    end else begin
      sva_wr_tag_r <= sva_wr_tag_r + SEQ_W'(cut_write) + SEQ_W'(forward);
      sva_rd_tag_r <= sva_rd_tag_r + SEQ_W'(pop);
    end
  end

`ifdef FORMAL
  // FORMAL CHECK PROPERTIES
  // The proof starts in reset, and no register holds a value before it.
  logic live_r = 1'b0;
  logic sva_enable_r;
  logic sva_active_r;

  always_ff @(posedge i_port_clk) begin
    if (!i_rst_n) begin
      live_r <= 1'b1;
      sva_enable_r <= 1'b0;
      sva_active_r <= 1'b0;
    end else begin
      sva_enable_r <= i_enable;
      sva_active_r <= active_r;
    end
  end

  a_no_overflow :
  assert property (@(posedge i_fifo_clk) !live_r || count_r <= FULL);
  a_write_room :
  assert property (@(posedge i_fifo_clk) !live_r ||
      (32'(count_r) + 32'(cut_write) + 32'(forward) <= DEPTH));
  a_fifo_order :
  assert property (@(posedge i_fifo_clk) !live_r || !pop || sva_tag_r[rd_ptr_r] == sva_rd_tag_r);
  a_cut_due :
  assert property (@(posedge i_port_clk) !live_r || !cut_write || sva_due_r);
  a_cut_before_start :
  assert property (@(posedge i_port_clk) !live_r || !sva_written_start || !sva_due_r || cut_write);
  a_prefix :
  assert property (@(posedge i_port_clk) !live_r || !sva_written_cont || sva_open_r);
  a_start_rule :
  assert property (@(posedge i_port_clk) !live_r || !forward || sva_fwd_ok);
  a_no_pattern :
  assert property (@(posedge i_port_clk) !live_r || !forward || port_ctrl_r || !sva_test_r);
  a_forward_take :
  assert property (@(posedge i_port_clk) !live_r || !forward || i_take);
  a_start_foreign :
  assert property (@(posedge i_port_clk) !live_r || !sva_written_start || !own_id);
  a_one_strobe :
  assert property (@(posedge i_port_clk) !live_r || !(forward && drop));
  a_enable_active :
  assert property (@(posedge i_port_clk) !live_r || !sva_enable_r || active_r);
  a_active_rise :
  assert property (@(posedge i_port_clk) !live_r || sva_active_r || !active_r || sva_enable_r);
  a_owed_active :
  assert property (@(posedge i_port_clk) !live_r || !owed_r ||
      (active_r && (state_r == ST_DROP || state_r == ST_WAIT_START)));
  a_port_active :
  assert property (@(posedge i_port_clk) !live_r || !port_valid_r || active_r);
  a_port_clk_req :
  assert property (@(posedge i_port_clk) !live_r || o_port_clk_req ||
      (!port_load && state_nxt == state_r && test_nxt == test_r && !owed_nxt && !active));
  a_fifo_clk_req :
  assert property (@(posedge i_fifo_clk) !live_r || o_fifo_clk_req || (!cut_write && !forward && !pop));
  a_pop_valid :
  assert property (@(posedge i_fifo_clk) !live_r || !i_pop || o_valid);
`else
  // ENVIRONMENT
  a_pop_valid :
  assert property (@(posedge i_fifo_clk) disable iff (!i_rst_n) i_pop |-> o_valid);

  // FIFO
  a_no_overflow :
  assert property (@(posedge i_fifo_clk) disable iff (!i_rst_n) count_r <= FULL);
  a_write_room :
  assert property (@(posedge i_fifo_clk) disable iff (!i_rst_n)
    cut_write || forward |-> 32'(count_r) + 32'(cut_write) + 32'(forward) <= DEPTH);
  a_fifo_order :
  assert property (@(posedge i_fifo_clk) disable iff (!i_rst_n)
    pop |-> sva_tag_r[rd_ptr_r] == sva_rd_tag_r);

  // STREAMS
  a_cut_due :
  assert property (@(posedge i_port_clk) disable iff (!i_rst_n) cut_write |-> sva_due_r);
  a_cut_before_start :
  assert property (@(posedge i_port_clk) disable iff (!i_rst_n)
    sva_written_start && sva_due_r |-> cut_write);
  a_prefix :
  assert property (@(posedge i_port_clk) disable iff (!i_rst_n) sva_written_cont |-> sva_open_r);
  a_start_rule :
  assert property (@(posedge i_port_clk) disable iff (!i_rst_n) forward |-> sva_fwd_ok);
  a_no_pattern :
  assert property (@(posedge i_port_clk) disable iff (!i_rst_n)
    forward && !port_ctrl_r |-> !sva_test_r);
  a_forward_take :
  assert property (@(posedge i_port_clk) disable iff (!i_rst_n) forward |-> i_take);
  a_start_foreign :
  assert property (@(posedge i_port_clk) disable iff (!i_rst_n) sva_written_start |-> !own_id);
  a_one_strobe :
  assert property (@(posedge i_port_clk) disable iff (!i_rst_n) !(forward && drop));

  // ENABLE
  a_enable_active :
  assert property (@(posedge i_port_clk) disable iff (!i_rst_n) i_enable |=> active_r);
  a_active_rise :
  assert property (@(posedge i_port_clk) disable iff (!i_rst_n) $rose(
      active_r
  ) |-> $past(
      i_enable
  ));
  a_owed_active :
  assert property (@(posedge i_port_clk) disable iff (!i_rst_n)
    owed_r |-> active_r && (state_r == ST_DROP || state_r == ST_WAIT_START));
  a_port_active :
  assert property (@(posedge i_port_clk) disable iff (!i_rst_n) port_valid_r |-> active_r);

  // CLOCK REQUESTS
  a_port_clk_req :
  assert property (@(posedge i_port_clk) disable iff (!i_rst_n)
    !o_port_clk_req |-> !port_load && state_nxt == state_r && test_nxt == test_r && !owed_nxt
      && !active);
  a_fifo_clk_req :
  assert property (@(posedge i_fifo_clk) disable iff (!i_rst_n)
    !o_fifo_clk_req |-> !cut_write && !forward && !pop);
`endif
`endif

endmodule
