// Formal harness of the command decoder against a model of the command port rules.
module fv_cmd_decoder
  import sby_pkg::*;
(
    input logic       i_clk,
    input logic       i_rst_n,
    input logic [7:0] i_cmd
);

  localparam int unsigned NIBBLE_W = 4;
  localparam int unsigned ARG_W = REG_ADDR_W + REG_DATA_W;
  localparam int unsigned REMAIN_W = 3;
  localparam int unsigned HISTORY = 3;

  logic trig_valid;
  logic [TAG_W-1:0] trig_tag;
  logic reg_wr;
  logic reg_rd;
  logic [REG_ADDR_W-1:0] reg_addr;
  logic [REG_DATA_W-1:0] reg_wdata;
  logic clear;
  logic mat_clear;
  logic locked;
  logic cmd_error;

  // DUT
  sby_cmd_decoder u_dut (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_cmd       (i_cmd),
      .o_trig_valid(trig_valid),
      .o_trig_tag  (trig_tag),
      .o_reg_wr    (reg_wr),
      .o_reg_rd    (reg_rd),
      .o_reg_addr  (reg_addr),
      .o_reg_wdata (reg_wdata),
      .o_clear     (clear),
      .o_mat_clear (mat_clear),
      .o_locked    (locked),
      .o_cmd_error (cmd_error)
  );

  // SYMBOL CLASS
  logic is_data;
  logic is_header;
  logic is_invalid;

  assign is_data = i_cmd[7:4] == SYM_DATA_HI;
  assign is_header = (i_cmd == SYM_IDLE) || (i_cmd == SYM_SYNC) || (i_cmd == SYM_TRIG) ||
      (i_cmd == SYM_RD) || (i_cmd == SYM_WR) || (i_cmd == SYM_CLR);
  assign is_invalid = !is_data && !is_header;

  // REFERENCE
  // A locked model with nothing left to receive expects a header.
  logic model_locked_r;
  logic [REMAIN_W-1:0] model_remain_r;
  logic [7:0] model_header_r;
  logic [ARG_W-1:0] model_arg_r;
  logic expect_trig_r;
  logic expect_rd_r;
  logic expect_wr_r;
  logic expect_clear_r;
  logic expect_error_r;
  logic header_expected;
  logic last_data;

  assign header_expected = model_locked_r && (model_remain_r == '0);
  assign last_data = model_locked_r && (model_remain_r == REMAIN_W'(1)) && is_data;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      model_locked_r <= 1'b0;
      model_remain_r <= '0;
      model_header_r <= SYM_IDLE;
      expect_trig_r  <= 1'b0;
      expect_rd_r    <= 1'b0;
      expect_wr_r    <= 1'b0;
      expect_clear_r <= 1'b0;
      expect_error_r <= 1'b0;
    end else begin
      expect_trig_r  <= last_data && (model_header_r == SYM_TRIG);
      expect_rd_r    <= last_data && (model_header_r == SYM_RD);
      expect_wr_r    <= last_data && (model_header_r == SYM_WR);
      expect_clear_r <= header_expected && (i_cmd == SYM_CLR);
      expect_error_r <= 1'b0;

      if (!model_locked_r) begin
        model_locked_r <= i_cmd == SYM_SYNC;
      end else if (model_remain_r == '0) begin
        if (i_cmd == SYM_TRIG || i_cmd == SYM_RD) begin
          model_remain_r <= REMAIN_W'(2);
          model_header_r <= i_cmd;
        end else if (i_cmd == SYM_WR) begin
          model_remain_r <= REMAIN_W'(6);
          model_header_r <= i_cmd;
        end else if (!is_header) begin
          model_locked_r <= 1'b0;
          expect_error_r <= 1'b1;
        end
      end else if (is_data) begin
        model_remain_r <= model_remain_r - REMAIN_W'(1);
      end else begin
        model_remain_r <= '0;
        model_locked_r <= i_cmd == SYM_SYNC;
        expect_error_r <= 1'b1;
      end
    end
    if (is_data) begin
      model_arg_r <= {model_arg_r[ARG_W-NIBBLE_W-1:0], i_cmd[NIBBLE_W-1:0]};
    end
  end

  // HISTORY
  // Entry 0 is the previous cycle.
  logic [HISTORY-1:0][7:0] cmd_hist_r;
  logic [HISTORY-1:0] header_expected_hist_r;
  logic [HISTORY-1:0] locked_hist_r;
  logic [HISTORY-1:0] reset_hist_r;

  always_ff @(posedge i_clk) begin
    cmd_hist_r <= {cmd_hist_r[HISTORY-2:0], i_cmd};
    header_expected_hist_r <= {header_expected_hist_r[HISTORY-2:0], header_expected && i_rst_n};
    locked_hist_r <= {locked_hist_r[HISTORY-2:0], locked && i_rst_n};
    reset_hist_r <= {reset_hist_r[HISTORY-2:0], !i_rst_n};
  end

  logic trig_command;
  logic invalid_locked_r;

  assign trig_command = (cmd_hist_r[2] == SYM_TRIG) && (cmd_hist_r[1][7:4] == SYM_DATA_HI) &&
      (cmd_hist_r[0][7:4] == SYM_DATA_HI) && header_expected_hist_r[2] && (reset_hist_r == '0);

  always_ff @(posedge i_clk) begin
    invalid_locked_r <= is_invalid && locked && i_rst_n;
  end

  // PROPERTIES
`ifdef FORMAL
  logic first_r = 1'b1;
  logic live_r = 1'b0;

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
    if (!i_rst_n) begin
      live_r <= 1'b1;
    end
  end

  m_reset_first :
  assume property (@(posedge i_clk) !first_r || !i_rst_n);

  a_trig_exactly :
  assert property (@(posedge i_clk) !live_r || trig_valid == trig_command);
  a_trig_tag :
  assert property (@(posedge i_clk) !live_r || !trig_valid ||
      trig_tag == {cmd_hist_r[1][NIBBLE_W-1:0], cmd_hist_r[0][NIBBLE_W-1:0]});
  a_trig_locked :
  assert property (@(posedge i_clk) !live_r || !trig_valid || (&locked_hist_r));
  a_invalid_unlocks :
  assert property (@(posedge i_clk) !live_r || !invalid_locked_r || (!locked && cmd_error));
  a_locked :
  assert property (@(posedge i_clk) !live_r || locked == model_locked_r);
  a_strobes :
  assert property (@(posedge i_clk) !live_r || (trig_valid == expect_trig_r &&
      reg_rd == expect_rd_r && reg_wr == expect_wr_r && clear == expect_clear_r &&
      cmd_error == expect_error_r));
  a_read_addr :
  assert property (@(posedge i_clk) !live_r || !reg_rd || reg_addr == model_arg_r[REG_ADDR_W-1:0]);
  a_write_fields :
  assert property (@(posedge i_clk) !live_r || !reg_wr ||
      (reg_addr == model_arg_r[REG_DATA_W+:REG_ADDR_W] &&
      reg_wdata == model_arg_r[REG_DATA_W-1:0]));
  a_mat_clear :
  assert property (@(posedge i_clk) !live_r || mat_clear == (!i_rst_n || expect_clear_r));

  c_trig :
  cover property (@(posedge i_clk) live_r && trig_valid);
  c_write :
  cover property (@(posedge i_clk) live_r && reg_wr && reg_wdata == 16'hBEEF);
  c_relock :
  cover property (@(posedge i_clk) live_r && cmd_error && locked);
`else
  a_trig_exactly :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) trig_valid == trig_command);
  a_trig_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) trig_valid |-> trig_tag == {$past(
      i_cmd[NIBBLE_W-1:0], 2
  ), $past(
      i_cmd[NIBBLE_W-1:0]
  )});
  a_trig_locked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_cmd == SYM_TRIG && !locked |-> ##3 !trig_valid);
  a_invalid_unlocks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    is_invalid && locked |=> !locked && cmd_error);
  a_model :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    locked == model_locked_r && trig_valid == expect_trig_r && reg_rd == expect_rd_r
        && reg_wr == expect_wr_r && clear == expect_clear_r && cmd_error == expect_error_r);
  a_mat_clear :
  assert property (@(posedge i_clk) !i_rst_n |-> mat_clear);
`endif

endmodule
