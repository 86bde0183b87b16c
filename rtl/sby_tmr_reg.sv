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
  logic                         disagree;
  logic                         copy_load;
  logic [ WIDTH-1:0]            copy_d;
  logic [ WIDTH-1:0]            vote;

  // VOTE
  assign vote       = (copy_q[0] & copy_q[1]) | (copy_q[0] & copy_q[2]) | (copy_q[1] & copy_q[2]);

  // All copies load on a disagreement, because loading the vote into a copy
  // that already holds it changes nothing. A write repairs a bad copy too.
  assign disagree   = (copy_q[0] != copy_q[1]) || (copy_q[0] != copy_q[2]);
  assign copy_load  = i_we || disagree;
  assign copy_d     = i_we ? i_wd : vote;
  assign o_q        = vote;
  assign o_disagree = disagree;

  // COPIES
  sby_tmr_copy #(
      .WIDTH(WIDTH),
      .RESET(RESET)
  ) u_copy0 (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_load (copy_load),
      .i_d    (copy_d),
      .o_q    (copy_q[0])
  );

  sby_tmr_copy #(
      .WIDTH(WIDTH),
      .RESET(RESET)
  ) u_copy1 (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_load (copy_load),
      .i_d    (copy_d),
      .o_q    (copy_q[1])
  );

  sby_tmr_copy #(
      .WIDTH(WIDTH),
      .RESET(RESET)
  ) u_copy2 (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_load (copy_load),
      .i_d    (copy_d),
      .o_q    (copy_q[2])
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  a_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_we |=> o_q == $past(i_wd));

  // FORMAL CHECK PROPERTIES
  // A simulation has no upset input, so an upset shows only as copies that
  // disagree. The vote must hide it and the next edge must repair it.
  logic [WIDTH-1:0] sva_value_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sva_value_r <= RESET;
    end else if (i_we) begin
      sva_value_r <= i_wd;
    end
  end

  a_vote :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_q == sva_value_r);
  a_disagree_on_upset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_disagree == ((copy_q[0] != copy_q[1]) || (copy_q[1] != copy_q[2])));
  a_repair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_disagree |=> !o_disagree);
  // The write is checked at the copies' inputs, because an upset in the
  // cycle after the write may already change one copy's output.
  a_write_all :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_we |-> copy_load && copy_d == i_wd);
`endif

endmodule
