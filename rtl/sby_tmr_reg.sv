// Triplicated register with majority vote and rewrite of a disagreeing copy.
module sby_tmr_reg #(
    parameter int unsigned             WIDTH = 1,
    parameter logic        [WIDTH-1:0] RESET = '0
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_we,
    input  logic [WIDTH-1:0] i_wd,
    output logic [WIDTH-1:0] o_q,
    output logic             o_disagree
);

  localparam int unsigned COPIES = 3;

  logic [COPIES-1:0][WIDTH-1:0] copy_q;
  logic [COPIES-1:0]            copy_bad;
  logic [COPIES-1:0]            copy_load;
  logic [ WIDTH-1:0]            copy_d;
  logic [ WIDTH-1:0]            vote;

  // VOTE
  assign vote = (copy_q[0] & copy_q[1]) | (copy_q[0] & copy_q[2]) | (copy_q[1] & copy_q[2]);

  for (genvar k = 0; k < COPIES; k++) begin : g_bad
    assign copy_bad[k]  = copy_q[k] != vote;
    assign copy_load[k] = i_we || copy_bad[k];
  end

  // A write loads all copies and so also repairs a bad one.
  assign copy_d     = i_we ? i_wd : vote;
  assign o_q        = vote;
  assign o_disagree = |copy_bad;

  // COPIES
  sby_tmr_copy #(
      .WIDTH(WIDTH),
      .RESET(RESET)
  ) u_copy0 (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_load (copy_load[0]),
      .i_d    (copy_d),
      .o_q    (copy_q[0])
  );

  sby_tmr_copy #(
      .WIDTH(WIDTH),
      .RESET(RESET)
  ) u_copy1 (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_load (copy_load[1]),
      .i_d    (copy_d),
      .o_q    (copy_q[1])
  );

  sby_tmr_copy #(
      .WIDTH(WIDTH),
      .RESET(RESET)
  ) u_copy2 (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_load (copy_load[2]),
      .i_d    (copy_d),
      .o_q    (copy_q[2])
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  a_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_we |=> o_q == $past(i_wd));
`endif

endmodule
