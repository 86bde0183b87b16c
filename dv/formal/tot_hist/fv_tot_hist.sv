// Formal harness of the ToT histogram at a reduced size, with the shared checker.
module fv_tot_hist
  import sby_pkg::*;
#(
    parameter int unsigned ROWS  = 2,
    parameter int unsigned CNT_W = 2
) (
    input logic                       i_clk,
    input logic                       i_rst_n,
    input logic                       i_enable,
    input logic      [  REGION_W-1:0] i_first,
    input logic                       i_clear,
    input logic                       i_valid,
    input sby_beat_t                  i_beat,
    input logic                       i_rd,
    input logic      [HIST_SEL_W-1:0] i_rd_sel,
    input logic      [HIST_ROW_W-1:0] i_watch_row,  // held constant
    input logic      [HIST_BIN_W-1:0] i_watch_bin   // held constant
);

  logic ready;
  logic [HIST_CNT_W-1:0] rd_data;
  logic count;
  logic saturated;
  logic walk_start;
  logic busy;
  logic clk_req;

  // DUT
  sby_tot_hist #(
      .ROWS (ROWS),
      .CNT_W(CNT_W)
  ) u_dut (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_enable    (i_enable),
      .i_first     (i_first),
      .i_clear     (i_clear),
      .i_valid     (i_valid),
      .i_beat      (i_beat),
      .o_ready     (ready),
      .i_rd        (i_rd),
      .i_rd_sel    (i_rd_sel),
      .o_rd_data   (rd_data),
      .o_count     (count),
      .o_saturated (saturated),
      .o_walk_start(walk_start),
      .o_busy      (busy),
      .o_clk_req   (clk_req)
  );

  // CHECKER
  fv_tot_hist_check #(
      .ROWS (ROWS),
      .CNT_W(CNT_W)
  ) u_check (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_enable    (i_enable),
      .i_first     (i_first),
      .i_clear     (i_clear),
      .i_valid     (i_valid),
      .i_beat      (i_beat),
      .i_ready     (ready),
      .i_rd        (i_rd),
      .i_rd_sel    (i_rd_sel),
      .i_rd_data   (rd_data),
      .i_count     (count),
      .i_saturated (saturated),
      .i_walk_start(walk_start),
      .i_busy      (busy),
      .i_clk_req   (clk_req),
      .i_watch_row (i_watch_row),
      .i_watch_bin (i_watch_bin)
  );

  // ASSUMPTIONS
  // The environment's own assumptions sit in the checker, which asserts
  // them in simulation. These bind only the free inputs of the proof.
  logic first_r = 1'b1;
  logic [HIST_SEL_W-1:0] watch;
  logic [HIST_SEL_W-1:0] watch_r;

  assign watch = {i_watch_row, i_watch_bin};

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
    watch_r <= watch;
  end

  m_reset_first :
  assume property (@(posedge i_clk) !first_r || !i_rst_n);
  m_watch_constant :
  assume property (@(posedge i_clk) first_r || watch == watch_r);
  m_watch_row :
  assume property (@(posedge i_clk) i_watch_row < HIST_ROW_W'(ROWS));

endmodule
