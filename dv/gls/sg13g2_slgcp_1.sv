// Behavioural model of the SG13G2 scan clock-gating cell for netlist simulation in Verilator.
module sg13g2_slgcp_1 (
    output logic GCLK,
    input  logic GATE,
    input  logic CLK,
    input  logic SCE
);

  logic enable_latched;

  // ENABLE LATCH
  // The Liberty file gives this cell as a state table, which Yosys does not
  // turn into a model, so the latch and gate are written out here.
  always_latch begin
    if (!CLK) begin
      enable_latched = GATE | SCE;
    end
  end

  assign GCLK = CLK & enable_latched;

endmodule
