// Formal harness of the timestamp counter: load, count, event timestamp and upsets.
module fv_timestamp
  import sby_pkg::*;
#(
    parameter int unsigned UPSET_SEL_W = 2
) (
    input logic                   i_clk,
    input logic                   i_rst_n,
    input logic                   i_wr,
    input logic [ REG_ADDR_W-1:0] i_addr,
    input logic [ REG_DATA_W-1:0] i_wdata,
    input logic [ ST_DELAY_W-1:0] i_delay,
    input logic [UPSET_SEL_W-1:0] i_upset_sel  // one copy bit flipped, 0 for none
);

  localparam int unsigned UPSET_SITES = 3;  // mutate sites of the .sby script

  logic [TS_W-1:0] count;
  logic [TS_W-1:0] event_ts;
  logic disagree;

  // DUT
  sby_timestamp u_dut (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_wr      (i_wr),
      .i_addr    (i_addr),
      .i_wdata   (i_wdata),
      .i_delay   (i_delay),
      .o_count   (count),
      .o_event_ts(event_ts),
      .o_disagree(disagree)
  );

  // REFERENCE
  logic load;
  logic upset;
  logic upset_r;
  logic load_r;
  logic [TS_W-1:0] expect_r;
  logic [TS_W-1:0] previous_r;

  assign load  = i_wr && (i_addr == REG_TIMESTAMP);
  assign upset = i_upset_sel != '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      expect_r <= '0;
      upset_r  <= 1'b0;
    end else begin
      expect_r <= load ? i_wdata : expect_r + 1'b1;
      upset_r  <= upset;
    end
    load_r     <= load;
    previous_r <= count;
  end

  // PROPERTIES
  logic live;

  fv_upset_site #(
      .UPSET_SEL_W(UPSET_SEL_W),
      .UPSET_SITES(UPSET_SITES)
  ) u_upset_site (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_upset_sel(i_upset_sel),
      .i_disagree (disagree),
      .o_live     (live)
  );

  a_count :
  assert property (@(posedge i_clk) !live || count == expect_r);
  a_event_ts :
  assert property (@(posedge i_clk) !live || event_ts == expect_r + TS_W'(1) - TS_W'(i_delay));
  a_disagree :
  assert property (@(posedge i_clk) !live || disagree == upset_r);

  c_load_then_count :
  cover property (@(posedge i_clk) live && i_rst_n && count == 16'h1235 && previous_r == 16'h1234);
  c_wrap :
  cover property (@(posedge i_clk) live && i_rst_n && count == '0 && previous_r == '1);
  c_upset_in_load :
  cover property (@(posedge i_clk) live && i_rst_n && upset_r && load_r && disagree);
  c_upset_repaired :
  cover property (@(posedge i_clk) live && upset_r && disagree && count == 16'h00FF);

endmodule
