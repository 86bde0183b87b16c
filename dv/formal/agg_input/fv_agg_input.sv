// Formal harness of one aggregation input at a reduced FIFO depth, both branches on one clock.
module fv_agg_input
  import sby_pkg::*;
#(
    parameter int unsigned INPUT = 1,
    parameter int unsigned DEPTH = 4
) (
    input logic                i_clk,
    input logic                i_rst_n,
    input logic                i_enable,
    input logic                i_take,
    input logic [CHIPID_W-1:0] i_chip_id,
    input logic                i_agg_valid,
    input logic [ BLOCK_W-1:0] i_agg_data,
    input logic                i_agg_ctrl,
    input logic                i_pop
);

  localparam int unsigned CTRL_TYPE_W = 8;
  localparam int unsigned CHIPID_LSB = NS_BIT - CHIPID_W;
  localparam int unsigned ORDER_LSB = 8;  // marks of the ordered pair
  localparam int unsigned STREAM_LSB = 10;  // marks of the consecutive data pair
  localparam logic [1:0] MARK_NONE = 2'b00;
  localparam logic [1:0] MARK_FIRST = 2'b01;
  localparam logic [1:0] MARK_SECOND = 2'b10;
  localparam logic [CTRL_TYPE_W-1:0] TYPE_OFFSET = CTRL_AGG_BASE + CTRL_TYPE_W'(16 * (INPUT + 1));
  localparam logic [BLOCK_W-1:0] CUT_BLOCK = {
    CTRL_CUT, (BLOCK_W - CTRL_TYPE_W - AGG_W)'(0), AGG_W'(INPUT)
  };

  logic valid;
  logic [BLOCK_W-1:0] data;
  logic ctrl;
  logic cut_owed;
  logic forwarded;
  logic dropped;
  logic error;
  logic port_clk_req;
  logic fifo_clk_req;

  // DUT
  sby_agg_input #(
      .INPUT(INPUT),
      .DEPTH(DEPTH)
  ) u_dut (
      .i_port_clk    (i_clk),
      .i_fifo_clk    (i_clk),
      .i_rst_n       (i_rst_n),
      .i_enable      (i_enable),
      .i_take        (i_take),
      .i_chip_id     (i_chip_id),
      .i_agg_valid   (i_agg_valid),
      .i_agg_data    (i_agg_data),
      .i_agg_ctrl    (i_agg_ctrl),
      .o_valid       (valid),
      .o_data        (data),
      .o_ctrl        (ctrl),
      .i_pop         (i_pop),
      .o_cut_owed    (cut_owed),
      .o_forwarded   (forwarded),
      .o_dropped     (dropped),
      .o_error       (error),
      .o_port_clk_req(port_clk_req),
      .o_fifo_clk_req(fifo_clk_req)
  );

  // ARRIVALS
  // The harness keeps its own view of the port. Link tests run from a
  // test-start block to a marker, and the start rule begins again after
  // every inactive cycle.
  logic [CTRL_TYPE_W-1:0] in_type;
  logic in_info;
  logic in_data;
  logic in_start;
  logic [1:0] in_order_mark;
  logic [1:0] in_stream_mark;
  logic test_r;
  logic rule_r;
  logic started_r;
  logic eligible;
  logic active;
  logic active_r;

  assign in_type = i_agg_data[CTRL_TYPE_LSB+:CTRL_TYPE_W];
  assign in_info = i_agg_valid && i_agg_ctrl &&
      ((in_type == CTRL_READBACK) || (in_type == CTRL_FORMAT));
  assign in_data = i_agg_valid && !i_agg_ctrl && !test_r;
  assign in_start = in_data && i_agg_data[NS_BIT];
  assign in_order_mark = i_agg_data[ORDER_LSB+:2];
  assign in_stream_mark = i_agg_data[STREAM_LSB+:2];

  // A block may be forwarded only if it meets the start rule itself or
  // arrives after it in a stream that started after it.
  assign eligible = active && (in_info || (in_data && (started_r || (in_start && rule_r))));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      test_r <= 1'b0;
    end else if (i_agg_valid && i_agg_ctrl && (in_type == CTRL_TEST_START)) begin
      test_r <= 1'b1;
    end else if (i_agg_valid && i_agg_ctrl && (in_type == CTRL_FORMAT)) begin
      test_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !active) begin
      rule_r    <= 1'b0;
      started_r <= 1'b0;
    end else begin
      rule_r    <= rule_r || in_info;
      started_r <= started_r || (in_start && rule_r);
    end
  end

  // REFERENCE MODEL
  // The decisions of the specification for the block taken in the previous
  // cycle, with the FIFO fill at the start of the cycle as the room. The
  // input is active while its enable is set, and it stays active while it
  // forwards a stream or owes a cut.
  typedef enum logic [1:0] {
    WAIT_MARKER,
    WAIT_START,
    FORWARD,
    DROP
  } model_state_e;

  model_state_e model_state_r, model_state_dec;
  logic model_test_r, model_test_dec;
  logic model_owed_r;
  logic taken_r;
  logic [BLOCK_W-1:0] taken_data_r;
  logic taken_ctrl_r;
  logic [CTRL_TYPE_W-1:0] taken_type;
  logic taken_is_data;
  logic model_cut;
  logic model_room;
  logic model_forward;
  logic model_drop;
  logic model_error;
  logic model_owe;

  assign active = i_enable || (active_r && (model_state_r == FORWARD || model_owed_r));
  assign taken_type = taken_data_r[CTRL_TYPE_LSB+:CTRL_TYPE_W];
  assign taken_is_data = taken_r && !taken_ctrl_r && !model_test_r;
  assign model_cut = model_owed_r && (32'(u_dut.count_r) < DEPTH);
  assign model_room = 32'(u_dut.count_r) + 32'(model_cut) < DEPTH;

  always_comb begin
    model_state_dec = model_state_r;
    model_test_dec  = model_test_r;
    model_forward   = 1'b0;
    model_drop      = 1'b0;
    model_error     = 1'b0;
    model_owe       = 1'b0;
    if (taken_r && taken_ctrl_r) begin
      case (taken_type)
        CTRL_IDLE: ;
        CTRL_READBACK, CTRL_FORMAT: begin
          model_forward = i_take && model_room;
          model_drop = !model_forward;
          if (model_state_r == WAIT_MARKER) begin
            model_state_dec = WAIT_START;
          end
          if (taken_type == CTRL_FORMAT) begin
            model_test_dec = 1'b0;
          end
        end
        CTRL_TEST_START: model_test_dec = 1'b1;
        default: model_error = 1'b1;
      endcase
    end else if (taken_is_data && taken_data_r[NS_BIT] && model_state_r != WAIT_MARKER) begin
      if (!i_enable) begin
        model_state_dec = WAIT_START;
      end else begin
        model_forward = i_take && model_room && taken_data_r[CHIPID_LSB+:CHIPID_W] != i_chip_id;
        model_drop = !model_forward;
        model_error = taken_data_r[CHIPID_LSB+:CHIPID_W] == i_chip_id;
        model_state_dec = model_forward ? FORWARD : DROP;
      end
    end else if (taken_is_data && !taken_data_r[NS_BIT] && model_state_r == FORWARD) begin
      model_forward = i_take && model_room;
      model_drop = !model_forward;
      model_owe = !model_forward;
      model_state_dec = model_forward ? FORWARD : DROP;
    end else if (taken_is_data && !taken_data_r[NS_BIT] && model_state_r == DROP) begin
      model_drop = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r      <= 1'b0;
      taken_r       <= 1'b0;
      model_state_r <= WAIT_MARKER;
      model_test_r  <= 1'b0;
      model_owed_r  <= 1'b0;
    end else begin
      active_r      <= active;
      taken_r       <= active && i_agg_valid;
      model_state_r <= active ? model_state_dec : WAIT_MARKER;
      model_test_r  <= active && model_test_dec;
      model_owed_r  <= (model_owed_r && !model_cut) || model_owe;
    end
  end

  always_ff @(posedge i_clk) begin
    taken_data_r <= i_agg_data;
    taken_ctrl_r <= i_agg_ctrl;
  end

  // DEPARTURES
  logic out_cut;
  logic out_data;
  logic out_item;
  logic [1:0] out_order_mark;
  logic [1:0] out_stream_mark;
  logic [CTRL_TYPE_W-1:0] out_type;

  assign out_type = data[CTRL_TYPE_LSB+:CTRL_TYPE_W];
  assign out_cut = i_pop && ctrl && (out_type == CTRL_CUT);
  assign out_data = i_pop && !ctrl;
  assign out_item = out_cut || out_data;
  assign out_order_mark = out_cut ? MARK_NONE : data[ORDER_LSB+:2];
  assign out_stream_mark = out_cut ? MARK_NONE : data[STREAM_LSB+:2];

  // ORDERED PAIR
  // Two blocks of any kind are marked, the first before the second. The first
  // is recorded with its eligibility. Either leaves at most once, unchanged
  // but for the forwarded type, never before its arrival plus two cycles, and
  // never the first after the second.
  logic first_sent_r;
  logic first_old_r;  // the first arrived two or more cycles ago
  logic second_sent_r;
  logic second_old_r;
  logic first_left_r;
  logic second_left_r;
  logic [BLOCK_W-1:0] first_data_r;
  logic first_ctrl_r;
  logic first_eligible_r;
  logic first_deciding_r;  // the first is decided in this cycle
  logic first_taken_r;  // take was set in its decision cycle
  logic first_foreign_r;  // and its chip ID differed from ours
  logic first_enabled_r;  // and the enable was set
  logic first_forwarded_r;
  logic first_dropped_r;
  logic [BLOCK_W-1:0] first_expect;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      first_sent_r <= 1'b0;
      first_deciding_r <= 1'b0;
      first_old_r <= 1'b0;
      second_sent_r <= 1'b0;
      second_old_r <= 1'b0;
      first_left_r <= 1'b0;
      second_left_r <= 1'b0;
    end else begin
      first_sent_r <= first_sent_r || (i_agg_valid && in_order_mark == MARK_FIRST);
      first_deciding_r <= i_agg_valid && in_order_mark == MARK_FIRST;
      first_old_r <= first_sent_r;
      second_sent_r <= second_sent_r || (i_agg_valid && in_order_mark == MARK_SECOND);
      second_old_r <= second_sent_r;
      first_left_r <= first_left_r || (i_pop && out_order_mark == MARK_FIRST);
      second_left_r <= second_left_r || (i_pop && out_order_mark == MARK_SECOND);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_agg_valid && in_order_mark == MARK_FIRST) begin
      first_data_r     <= i_agg_data;
      first_ctrl_r     <= i_agg_ctrl;
      first_eligible_r <= eligible;
    end
    if (first_deciding_r) begin
      first_taken_r     <= i_take;
      first_foreign_r   <= first_data_r[CHIPID_LSB+:CHIPID_W] != i_chip_id;
      first_enabled_r   <= i_enable;
      first_forwarded_r <= forwarded;
      first_dropped_r   <= dropped;
    end
  end

  assign first_expect = first_ctrl_r ? {
    TYPE_OFFSET + first_data_r[CTRL_TYPE_LSB+:CTRL_TYPE_W], first_data_r[CTRL_TYPE_LSB-1:0]
  } : first_data_r;

  // CONSECUTIVE DATA PAIR
  // One data block of the neighbor's streams is marked, and the next one
  // after it as well. Cuts and data blocks are the items that delimit
  // streams for a receiver, and the harness remembers whether the last item
  // to leave was the first of the pair, or a data block at all.
  logic head_sent_r;
  logic tail_sent_r;
  logic tail_start_r;  // the second of the pair is a stream start
  logic after_head_r;  // the last item to leave was the first of the pair
  logic after_data_r;  // the last item to leave was a data block

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_sent_r  <= 1'b0;
      tail_sent_r  <= 1'b0;
      tail_start_r <= 1'b0;
      after_head_r <= 1'b0;
      after_data_r <= 1'b0;
    end else begin
      if (in_data && in_stream_mark == MARK_FIRST) begin
        head_sent_r <= 1'b1;
      end
      if (in_data && in_stream_mark == MARK_SECOND) begin
        tail_sent_r  <= 1'b1;
        tail_start_r <= in_start;
      end
      if (out_item) begin
        after_head_r <= out_data && (out_stream_mark == MARK_FIRST);
        after_data_r <= out_data;
      end
    end
  end

  // ASSUMPTIONS
  // A neighbor sends no read-back during its link test, which is what the
  // start rule relies on.
  logic first_r = 1'b1;

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
  end

  m_reset_first :
  assume property (@(posedge i_clk) !first_r || !i_rst_n);
  m_pop_head :
  assume property (@(posedge i_clk) !i_pop || valid);
  m_order_marks :
  assume property (@(posedge i_clk) !i_agg_valid || (in_order_mark != 2'b11 &&
      (in_order_mark != MARK_FIRST || !first_sent_r) &&
      (in_order_mark != MARK_SECOND || (first_sent_r && !second_sent_r))));
  m_stream_first :
  assume property (@(posedge i_clk) !i_agg_valid || in_stream_mark != MARK_FIRST ||
      (in_data && !head_sent_r));
  m_stream_second :
  assume property (@(posedge i_clk) !i_agg_valid ||
      ((in_stream_mark == MARK_SECOND) == (in_data && head_sent_r && !tail_sent_r)));
  m_no_readback_in_test :
  assume property (@(posedge i_clk) !test_r || !i_agg_valid || !i_agg_ctrl ||
      in_type != CTRL_READBACK);
  m_stream_marks :
  assume property (@(posedge i_clk) !i_agg_valid || in_stream_mark != 2'b11);

  // ORDER, DUPLICATION, INVENTION
  a_first_once :
  assert property (@(posedge i_clk) !i_rst_n || !i_pop || out_order_mark != MARK_FIRST ||
      (first_old_r && !first_left_r && !second_left_r));
  a_first_unchanged :
  assert property (@(posedge i_clk) !i_rst_n || !i_pop || out_order_mark != MARK_FIRST ||
      (data == first_expect && ctrl == first_ctrl_r));
  a_first_strobed :
  assert property (@(posedge i_clk) !i_rst_n || !i_pop || out_order_mark != MARK_FIRST ||
      (first_forwarded_r && !first_dropped_r));
  a_first_kept :
  assert property (@(posedge i_clk) !i_rst_n || !i_pop || out_order_mark != MARK_SECOND ||
      first_left_r || !first_forwarded_r);
  a_first_chip_id :
  assert property (@(posedge i_clk) !i_rst_n || !i_pop || out_order_mark != MARK_FIRST ||
      (first_taken_r && (first_ctrl_r || !first_data_r[NS_BIT] ||
      (first_foreign_r && first_enabled_r))));
  a_second_once :
  assert property (@(posedge i_clk) !i_rst_n || !i_pop || out_order_mark != MARK_SECOND ||
      (second_old_r && !second_left_r));

  // START RULE AND FILTER
  a_first_eligible :
  assert property (@(posedge i_clk) !i_rst_n || !i_pop || out_order_mark != MARK_FIRST ||
      first_eligible_r);
  a_control_kinds :
  assert property (@(posedge i_clk) !i_rst_n || !i_pop || !ctrl || out_type == CTRL_CUT ||
      out_type == TYPE_OFFSET + CTRL_READBACK || out_type == TYPE_OFFSET + CTRL_FORMAT);

  // ACTIVITY
  a_taken :
  assert property (@(posedge i_clk) !i_rst_n || !u_dut.live_r || u_dut.port_valid_r == taken_r);
  a_port_clk_req :
  assert property (@(posedge i_clk) !i_rst_n || !u_dut.live_r ||
      port_clk_req == (i_enable || active_r || cut_owed));
  a_strobes :
  assert property (@(posedge i_clk) !i_rst_n || !u_dut.live_r ||
      (forwarded == model_forward && dropped == model_drop && error == model_error));
  a_cut_owed :
  assert property (@(posedge i_clk) !i_rst_n || !u_dut.live_r || cut_owed == model_owed_r);

  // CUTS
  a_cut_block :
  assert property (@(posedge i_clk) !i_rst_n || !out_cut || data == CUT_BLOCK);
  a_cut_after_data :
  assert property (@(posedge i_clk) !i_rst_n || !out_cut || after_data_r);
  a_cut_truncates :
  assert property (@(posedge i_clk) !i_rst_n || !out_cut || !after_head_r ||
      (tail_sent_r && !tail_start_r));
  a_stream_prefix :
  assert property (@(posedge i_clk) !i_rst_n || !out_data || out_stream_mark != MARK_SECOND ||
      data[NS_BIT] || after_head_r);
  a_stream_whole :
  assert property (@(posedge i_clk) !i_rst_n || !out_data || !after_head_r ||
      out_stream_mark == MARK_SECOND || (tail_sent_r && tail_start_r));

  // COVERS
  logic live;

  assign live = i_rst_n && u_dut.live_r;

  c_cut :
  cover property (@(posedge i_clk) live && out_cut && after_head_r);
  c_link_test :
  cover property (@(posedge i_clk) live && u_dut.test_r && u_dut.is_marker && forwarded);
  c_full :
  cover property (@(posedge i_clk) live && valid && u_dut.count_r == DEPTH);
  c_cut_and_start :
  cover property (@(posedge i_clk) live && u_dut.cut_write && u_dut.is_start && forwarded);
  c_enable_stop :
  cover property (@(posedge i_clk) live && u_dut.stop && model_state_r == FORWARD);
  c_decided_inactive :
  cover property (@(posedge i_clk) live && taken_r && !active && forwarded);
  c_cut_without_take :
  cover property (@(posedge i_clk) live && u_dut.cut_write && !i_take);
  c_clear_with_cut_owed :
  cover property (@(posedge i_clk) live && !i_enable && active && cut_owed && !u_dut.cut_write);
  c_own_chip_id :
  cover property (@(posedge i_clk) live && error && u_dut.is_start);
  c_ordered_pair :
  cover property (@(posedge i_clk) live && i_pop && out_order_mark == MARK_SECOND && first_left_r);

endmodule
