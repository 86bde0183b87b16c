// The formal build takes one-expression properties, which simulation runs
// as implications. A rule is assumed in the proof and checked in simulation.
`ifdef FORMAL
`define FV_ASSERT(name, cause, result) \
  name : assert property (@(posedge i_clk) !i_rst_n || !(cause) || (result));
`define FV_RULE(name, cause, result) \
  name : assume property (@(posedge i_clk) !i_rst_n || !(cause) || (result));
`else
`define FV_ASSERT(name, cause, result) \
  name : assert property (@(posedge i_clk) disable iff (!i_rst_n) (cause) |-> (result));
`define FV_RULE(name, cause, result) \
  name : assert property (@(posedge i_clk) disable iff (!i_rst_n) (cause) |-> (result));
`endif
`define FV_COVER(name, cause) \
  name : cover property (@(posedge i_clk) i_rst_n && (cause));
