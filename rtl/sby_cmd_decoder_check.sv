// Checker of the command decoder against a model of the command port rules.
module sby_cmd_decoder_check
  import sby_pkg::*;
(
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic [           7:0] i_cmd,
    // DECODER OUTPUTS
    input logic                  i_trig_valid,
    input logic [     TAG_W-1:0] i_trig_tag,
    input logic                  i_reg_wr,
    input logic                  i_reg_rd,
    input logic [REG_ADDR_W-1:0] i_reg_addr,
    input logic [REG_DATA_W-1:0] i_reg_wdata,
    input logic                  i_clear,
    input logic                  i_mat_clear,
    input logic                  i_locked,
    input logic                  i_cmd_error
);

  localparam int unsigned NIBBLE_W = 4;
  localparam int unsigned ARG_W = REG_ADDR_W + REG_DATA_W;
  localparam int unsigned REMAIN_W = 3;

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

  // PROPERTIES
`ifdef FORMAL
  localparam int unsigned HISTORY = 3;

  // The proof starts in reset, and the registers hold no value before it.
  logic live_r = 1'b0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r <= 1'b1;
    end
  end

  // History, entry 0 is the previous cycle
  logic [HISTORY-1:0][7:0] cmd_hist_r;
  logic [HISTORY-1:0] header_expected_hist_r;
  logic [HISTORY-1:0] locked_hist_r;
  logic [HISTORY-1:0] reset_hist_r;
  logic invalid_locked_r;
  logic trig_command;

  always_ff @(posedge i_clk) begin
    cmd_hist_r <= {cmd_hist_r[HISTORY-2:0], i_cmd};
    header_expected_hist_r <= {header_expected_hist_r[HISTORY-2:0], header_expected && i_rst_n};
    locked_hist_r <= {locked_hist_r[HISTORY-2:0], i_locked && i_rst_n};
    reset_hist_r <= {reset_hist_r[HISTORY-2:0], !i_rst_n};
    invalid_locked_r <= is_invalid && i_locked && i_rst_n;
  end

  assign trig_command = (cmd_hist_r[2] == SYM_TRIG) && (cmd_hist_r[1][7:4] == SYM_DATA_HI) &&
      (cmd_hist_r[0][7:4] == SYM_DATA_HI) && header_expected_hist_r[2] && (reset_hist_r == '0);

  a_trig_exactly :
  assert property (@(posedge i_clk) !live_r || i_trig_valid == trig_command);
  a_trig_tag :
  assert property (@(posedge i_clk) !live_r || !i_trig_valid ||
      i_trig_tag == {cmd_hist_r[1][NIBBLE_W-1:0], cmd_hist_r[0][NIBBLE_W-1:0]});
  a_trig_locked :
  assert property (@(posedge i_clk) !live_r || !i_trig_valid || (&locked_hist_r));
  a_invalid_unlocks :
  assert property (@(posedge i_clk) !live_r || !invalid_locked_r || (!i_locked && i_cmd_error));
  a_locked :
  assert property (@(posedge i_clk) !live_r || i_locked == model_locked_r);
  a_strobes :
  assert property (@(posedge i_clk) !live_r || (i_trig_valid == expect_trig_r &&
      i_reg_rd == expect_rd_r && i_reg_wr == expect_wr_r && i_clear == expect_clear_r &&
      i_cmd_error == expect_error_r));
  a_read_addr :
  assert property (@(posedge i_clk) !live_r || !i_reg_rd ||
      i_reg_addr == model_arg_r[REG_ADDR_W-1:0]);
  a_write_fields :
  assert property (@(posedge i_clk) !live_r || !i_reg_wr ||
      (i_reg_addr == model_arg_r[REG_DATA_W+:REG_ADDR_W] &&
      i_reg_wdata == model_arg_r[REG_DATA_W-1:0]));
  a_mat_clear :
  assert property (@(posedge i_clk) !live_r || i_mat_clear == (!i_rst_n || expect_clear_r));

  c_trig :
  cover property (@(posedge i_clk) live_r && i_trig_valid);
  c_write :
  cover property (@(posedge i_clk) live_r && i_reg_wr && i_reg_wdata == 16'hBEEF);
  c_relock :
  cover property (@(posedge i_clk) live_r && i_cmd_error && i_locked);
`else
  a_trig_exactly :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_trig_valid == ($past(
      i_cmd, 3
  ) == SYM_TRIG && $past(
      header_expected, 3
  ) && $past(
      i_cmd[7:4], 2
  ) == SYM_DATA_HI && $past(
      i_cmd[7:4]
  ) == SYM_DATA_HI && $past(
      i_rst_n, 3
  ) && $past(
      i_rst_n, 2
  ) && $past(
      i_rst_n
  )));

  a_trig_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_trig_valid |-> i_trig_tag == {$past(
      i_cmd[NIBBLE_W-1:0], 2
  ), $past(
      i_cmd[NIBBLE_W-1:0]
  )});

  a_trig_locked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_trig_valid |-> $past(
      i_locked
  ) && $past(
      i_locked, 2
  ) && $past(
      i_locked, 3
  ));

  a_invalid_unlocks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    is_invalid && i_locked |=> !i_locked && i_cmd_error);

  a_locked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_locked == model_locked_r);

  a_strobes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_trig_valid == expect_trig_r && i_reg_rd == expect_rd_r && i_reg_wr == expect_wr_r &&
        i_clear == expect_clear_r && i_cmd_error == expect_error_r);

  a_read_addr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_reg_rd |-> i_reg_addr == model_arg_r[REG_ADDR_W-1:0]);

  a_write_fields :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_reg_wr |-> i_reg_addr == model_arg_r[REG_DATA_W+:REG_ADDR_W] &&
        i_reg_wdata == model_arg_r[REG_DATA_W-1:0]);

  a_mat_clear :
  assert property (@(posedge i_clk) i_mat_clear == (!i_rst_n || expect_clear_r));
`endif

endmodule
