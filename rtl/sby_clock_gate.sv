// Clock gate wrapper, the only cell in the block that gates a clock.
module sby_clock_gate (
    input  logic i_clk,
    input  logic i_en,
    input  logic i_test_en,
    output logic o_gclk
);

`ifdef SBY_ASIC

  sg13g2_slgcp_1 u_icg (
      .GCLK(o_gclk),
      .GATE(i_en),
      .CLK (i_clk),
      .SCE (i_test_en)
  );

`else

  logic en_latched;

  // ENABLE LATCH
  // Intended latch, transparent while the clock is low, so an enable that
  // moves during the high phase can neither cut nor stretch a pulse.
  always_latch begin
    if (!i_clk) begin
      en_latched = i_en | i_test_en;
    end
  end

  assign o_gclk = i_clk & en_latched;

`endif

endmodule
