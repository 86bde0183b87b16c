// One copy of a triplicated value.
(* keep_hierarchy *)
module sby_tmr_copy #(
    parameter int unsigned    WIDTH = 1,
    parameter logic [WIDTH-1:0] RESET = '0
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_load,
    input  logic [WIDTH-1:0] i_d,
    output logic [WIDTH-1:0] o_q
);

  // Three copies load the same value, so without keep the synthesizer merges
  // them and the voter collapses to a wire.
  (* keep *) logic [WIDTH-1:0] value_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      value_r <= RESET;
    end else if (i_load) begin
      value_r <= i_d;
    end
  end

  assign o_q = value_r;

endmodule
