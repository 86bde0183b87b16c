// Item order of the beats a stage checker accepts, regained after a clear.
module fv_input_order
  import sby_pkg::*;
  import fv_beat_rules_pkg::*;
#(
    parameter logic IDLE_ZERO = 1'b1  // unused slots of a beat must be zero
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_clear,
    input  logic                       i_accept,
    input  sby_beat_t                  i_beat,
    input  logic      [BEAT_SLOTS-1:0] i_seg_last,
    output fv_order_t                  o_order,
    output logic                       o_synced,
    output logic                       o_step_ok
);

  fv_order_t order_r;
  logic synced_r;  // order known, false from a clear to the next event start at slot 0
  fv_order_t resync;
  fv_step_t in_step;
  fv_step_t resync_step;

  // ORDER AFTER A CLEAR
  always_comb begin
    resync = '0;
    resync.stream_open = !i_beat.slot[0].first_in_stream;
  end

  assign in_step = beat_step(order_r, i_beat, i_seg_last, 1'b1, IDLE_ZERO);
  assign resync_step = beat_step(resync, i_beat, i_seg_last, 1'b1, IDLE_ZERO);

  // STATE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      order_r  <= '0;
      synced_r <= 1'b1;
    end else if (i_clear) begin
      synced_r <= 1'b0;
    end else if (i_accept) begin
      if (synced_r) begin
        order_r <= in_step.next;
      end else if (i_beat.slot[0].ev_start) begin
        order_r  <= resync_step.next;
        synced_r <= 1'b1;
      end
    end
  end

  assign o_order   = order_r;
  assign o_synced  = synced_r;
  assign o_step_ok = in_step.ok;

endmodule
