// Formal harness of the command decoder and its port checker.
module fv_cmd_decoder
  import sby_pkg::*;
(
    input logic       i_clk,
    input logic       i_rst_n,
    input logic [7:0] i_cmd
);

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

  // CHECKER
  sby_cmd_decoder_check u_check (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_cmd       (i_cmd),
      .i_trig_valid(trig_valid),
      .i_trig_tag  (trig_tag),
      .i_reg_wr    (reg_wr),
      .i_reg_rd    (reg_rd),
      .i_reg_addr  (reg_addr),
      .i_reg_wdata (reg_wdata),
      .i_clear     (clear),
      .i_mat_clear (mat_clear),
      .i_locked    (locked),
      .i_cmd_error (cmd_error)
  );

  // ASSUMPTIONS
  logic first_r = 1'b1;

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
  end

  m_reset_first :
  assume property (@(posedge i_clk) !first_r || !i_rst_n);

endmodule
