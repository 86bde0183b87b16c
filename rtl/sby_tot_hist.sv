// ToT histogram of a 256-region window, counted from the builder's beats.
module sby_tot_hist
  import sby_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_enable,
    input  logic [  REGION_W-1:0] i_first,
    input  logic                  i_clear,
    input  logic                  i_valid,
    input  sby_beat_t             i_beat,
    output logic                  o_ready,
    input  logic                  i_rd,
    input  logic [HIST_SEL_W-1:0] i_rd_sel,
    output logic [HIST_CNT_W-1:0] o_rd_data,
    output logic                  o_count,
    output logic                  o_saturated,
    output logic                  o_walk_start,
    output logic                  o_busy,
    output logic                  o_clk_req
);

  // Port list only; the pipeline is not written yet.
  assign o_ready      = 1'b1;
  assign o_rd_data    = '0;
  assign o_count      = 1'b0;
  assign o_saturated  = 1'b0;
  assign o_walk_start = 1'b0;
  assign o_busy       = 1'b0;
  assign o_clk_req    = 1'b0;

endmodule
