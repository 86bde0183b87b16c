// Reset start and single-upset stimulus for the formal harnesses of triplicated registers.
module fv_upset_site #(
    parameter int unsigned UPSET_SEL_W = 4,
    parameter int unsigned UPSET_SITES = 1   // mutate sites of the .sby script
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic [UPSET_SEL_W-1:0] i_upset_sel,  // one copy bit flipped, 0 for none
    input  logic                   i_disagree,
    output logic                   o_live
);

  // The upset sites are added by the mutate commands of the .sby script. An
  // upset flips the next value of one bit of one copy.
  logic first_r = 1'b1;
  logic live_r = 1'b0;
  logic upset;

  assign upset  = i_upset_sel != '0;
  assign o_live = live_r;

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
    if (!i_rst_n) begin
      live_r <= 1'b1;
    end
  end

  // PROPERTIES
  m_reset_first :
  assume property (@(posedge i_clk) !first_r || !i_rst_n);
  m_upset_site :
  assume property (@(posedge i_clk) i_upset_sel <= UPSET_SEL_W'(UPSET_SITES));
  m_upset_single :
  assume property (@(posedge i_clk) !upset || (i_rst_n && !i_disagree));

endmodule
