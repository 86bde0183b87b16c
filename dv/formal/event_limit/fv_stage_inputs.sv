// Reset and ride-along field rules for the free inputs of a stage harness.
module fv_stage_inputs
  import sby_pkg::*;
#(
    parameter int unsigned PIXELS = HITMAP_W  // hit map bits that may be set
) (
    input  logic      i_clk,
    input  logic      i_rst_n,
    input  sby_beat_t i_beat,
    output logic      o_first_cycle
);

  logic first_r = 1'b1;

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
  end

  assign o_first_cycle = first_r;

  // ASSUMPTIONS
  // ToT and the encoder fields only ride along with their region, so they
  // are held at zero to keep the state small.
  m_reset_first :
  assume property (@(posedge i_clk) i_rst_n == !first_r);

  for (genvar k = 0; k < BEAT_SLOTS; k++) begin : g_slot
    m_pixels :
    assume property (@(posedge i_clk) (i_beat.slot[k].hitmap >> PIXELS) == '0);
    m_quiet_fields :
    assume property (@(posedge i_clk) (i_beat.slot[k].tot == '0) &&
        (i_beat.slot[k].hmap_code == '0) && (i_beat.slot[k].hmap_len == '0) &&
        (i_beat.slot[k].tot_field == '0) && (i_beat.slot[k].tot_len == '0));
  end

endmodule
