// Clock-gate enables and gated clocks of every branch.
module sby_power_ctrl
  import sby_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_test_mode,
    input  logic                    i_gate_en,
    input  logic [NUM_BRANCHES-1:0] i_req,
    output logic [NUM_BRANCHES-1:0] o_en,
    output logic [NUM_BRANCHES-1:0] o_gclk
);

  // ENABLES
  // Nothing is registered here: a request may come from a valid of the same
  // cycle, so its enable must be up before the edge that ends that cycle.
  logic force_on;

  assign force_on = !i_rst_n | i_test_mode | !i_gate_en;
  assign o_en     = {NUM_BRANCHES{force_on}} | i_req;

  // GATES
  for (genvar b = 0; b < NUM_BRANCHES; b++) begin : g_branch
    sby_clock_gate u_gate (
        .i_clk    (i_clk),
        .i_en     (o_en[b]),
        .i_test_en(i_test_mode),
        .o_gclk   (o_gclk[b])
    );
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_forced_on :
  assert property (@(posedge i_clk) force_on |-> (&o_en));
  a_request_on :
  assert property (@(posedge i_clk) (o_en & i_req) == i_req);
`endif

endmodule
