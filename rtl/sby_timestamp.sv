// Triplicated timestamp counter on the free-running clock.
module sby_timestamp
  import sby_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_wr,
    input  logic [REG_ADDR_W-1:0] i_addr,
    input  logic [REG_DATA_W-1:0] i_wdata,
    input  logic [ST_DELAY_W-1:0] i_delay,
    output logic [      TS_W-1:0] o_count,
    output logic [      TS_W-1:0] o_event_ts,
    output logic                  o_disagree
);

  logic load;
  logic [TS_W-1:0] count;
  logic [TS_W-1:0] count_nxt;
  logic disagree;

  // LOAD OR COUNT
  // The write is decoded as in the registers, so the counter holds the
  // written value in the same cycle as a configuration register would.
  assign load = i_wr && (i_addr == REG_TIMESTAMP);
  assign count_nxt = load ? i_wdata[TS_W-1:0] : count + 1'b1;

  // COUNTER
  // Written in every cycle, so a disagreeing copy is repaired at the next edge.
  sby_tmr_reg #(
      .WIDTH(TS_W),
      .RESET(TS_W'(RST_TIMESTAMP))
  ) u_count (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_we      (1'b1),
      .i_wd      (count_nxt),
      .o_q       (count),
      .o_disagree(disagree)
  );

  // OUTPUTS
  // A trigger decided in this cycle strobes in the next one, and its
  // timestamp is the count i_delay cycles before that strobe.
  assign o_count = count;
  assign o_event_ts = count + TS_W'(1) - TS_W'(i_delay);
  assign o_disagree = disagree;

  // ASSERTIONS
`ifndef SYNTHESIS
  // PORT MODEL
  logic [TS_W-1:0] sva_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sva_count_r <= TS_W'(RST_TIMESTAMP);
    end else if (i_wr && (i_addr == REG_TIMESTAMP)) begin
      sva_count_r <= i_wdata[TS_W-1:0];
    end else begin
      sva_count_r <= sva_count_r + TS_W'(1);
    end
  end

  a_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_count == sva_count_r);
  a_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wr && i_addr == REG_TIMESTAMP |=> o_count == $past(
      i_wdata[TS_W-1:0]
  ));
  a_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(i_wr && i_addr == REG_TIMESTAMP) |=> o_count == $past(
      o_count
  ) + TS_W'(1));
  a_event_ts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_event_ts == TS_W'(o_count + TS_W'(1) - TS_W'(i_delay)));
  a_repair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_disagree |=> !o_disagree);
`endif

endmodule
