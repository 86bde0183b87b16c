// ToT packer stage: four region slices, registered at the output.
module sby_tot_packer
  import sby_pkg::*;
(
    input  logic      i_clk,
    input  logic      i_rst_n,
    input  logic      i_valid,
    input  sby_beat_t i_beat,
    output logic      o_ready,
    output logic      o_valid,
    output sby_beat_t o_beat,
    input  logic      i_ready,
    output logic      o_clk_req
);

  logic [BEAT_SLOTS-1:0][   TOTS_W-1:0] field;
  logic [BEAT_SLOTS-1:0][TOT_LEN_W-1:0] len;
  sby_beat_t beat_nxt;
  sby_beat_t beat_r;
  logic valid_r;
  logic valid_nxt;
  logic accept;

  // SLICES
  for (genvar k = 0; k < BEAT_SLOTS; k++) begin : g_slice
    sby_tot_slice u_slice (
        .i_tot_en(i_beat.fmt.tot_en),
        .i_hitmap(i_beat.slot[k].hitmap),
        .i_tot   (i_beat.slot[k].tot),
        .o_field (field[k]),
        .o_len   (len[k])
    );
  end

  always_comb begin
    beat_nxt = i_beat;
    for (int unsigned k = 0; k < BEAT_SLOTS; k++) begin
      if (i_beat.slot[k].valid && i_beat.slot[k].has_region) begin
        beat_nxt.slot[k].tot_field = field[k];
        beat_nxt.slot[k].tot_len   = len[k];
      end else begin
        beat_nxt.slot[k].tot_field = '0;
        beat_nxt.slot[k].tot_len   = '0;
      end
    end
  end

  // HANDSHAKE
  assign o_ready   = !valid_r || i_ready;
  assign accept    = i_valid && o_ready;
  assign valid_nxt = accept || (valid_r && !i_ready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
    end else begin
      valid_r <= valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      beat_r <= beat_nxt;
    end
  end

  assign o_valid   = valid_r;
  assign o_beat    = beat_r;

  // CLOCK REQUEST
  assign o_clk_req = i_valid || valid_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_out_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && !i_ready |=> o_valid && $stable(
      o_beat
  ));
  a_in_prefix :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> i_beat.slot[0].valid);
  a_clk_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !o_clk_req |-> !accept && valid_nxt == valid_r);
`endif

endmodule
