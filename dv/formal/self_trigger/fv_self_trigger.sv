// Formal harness of the self-trigger unit at a reduced ring.
module fv_self_trigger
  import sby_pkg::*;
#(
    parameter int unsigned RING     = 32,
    parameter int unsigned DEAD_MAX = 5
) (
    input logic                       i_clk,
    input logic                       i_rst_n,
    input logic        [NUM_CCOL-1:0] i_hit_or,
    input sby_st_cfg_t                i_cfg,
    input logic                       i_cfg_written
);

  localparam int unsigned PTR_W = $clog2(RING);
  localparam int unsigned DUE_LAG = 3;

  logic trig_valid;
  logic [TAG_W-1:0] trig_tag;
  logic clk_req;

  // DUT
  sby_self_trigger #(
      .RING(RING)
  ) u_dut (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_hit_or     (i_hit_or),
      .i_cfg        (i_cfg),
      .i_cfg_written(i_cfg_written),
      .o_trig_valid (trig_valid),
      .o_trig_tag   (trig_tag),
      .o_clk_req    (clk_req)
  );

  // ASSUMPTIONS
  // The settings change only with a clearing write or in reset, as the
  // registers make them. The delay fits the ring, and the dead time is at
  // most DEAD_MAX.
  logic first_r = 1'b1;
  logic reset_r;
  sby_st_cfg_t cfg_r;

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
    reset_r <= !i_rst_n;
    cfg_r   <= i_cfg;
  end

  m_reset_first :
  assume property (@(posedge i_clk) !first_r || !i_rst_n);
  m_cfg_held :
  assume property (@(posedge i_clk) first_r || reset_r || i_cfg_written || i_cfg == cfg_r);
  m_delay_range :
  assume property (@(posedge i_clk) i_cfg.delay >= ST_DELAY_W'(ST_DELAY_MIN) &&
      i_cfg.delay <= ST_DELAY_W'(RING - 1));
  m_dead_range :
  assume property (@(posedge i_clk) i_cfg.dead >= ST_DEAD_W'(ST_DEAD_MIN) &&
      i_cfg.dead <= ST_DEAD_W'(DEAD_MAX));

`ifdef FV_SPACING
  // Requests keep the spacing of their candidates. Two requests are more than
  // the dead time apart, unless a clearing write or a reset came between.
  a_request_spacing :
  assert property (@(posedge i_clk) !u_dut.live_r || !trig_valid ||
      u_dut.sva_since_due_r > (ST_DEAD_W + 1)'(u_dut.sva_dead_r));
`endif

`ifdef FV_INVARIANTS
  // INVARIANTS
  // Ring bit ptr + j holds the candidate that falls due j cycles from now,
  // which the history holds in bit delay - 3 - j.
  logic [RING-1:0] ring_expect;
  logic [ST_DEAD_W:0] dead_expect;

  always_comb begin
    ring_expect = '0;
    for (int j = 1; j < RING; j++) begin
      if (j + DUE_LAG <= int'(u_dut.sva_delay_r)) begin
        ring_expect[PTR_W'(u_dut.ptr_r+PTR_W'(j))] =
            u_dut.sva_hist_r[PTR_W'(u_dut.sva_delay_r-ST_DELAY_W'(j + DUE_LAG))];
      end
    end
  end

  assign dead_expect = (u_dut.sva_since_r > (ST_DEAD_W + 1)'(u_dut.sva_dead_r)) ? '0 :
      (ST_DEAD_W + 1)'(u_dut.sva_dead_r) + 1'b1 - u_dut.sva_since_r;

  // REQUEST SPACING
  // The candidate of the last request may have left the history, so the
  // spacing is carried by the oldest candidate not yet due.
  int   read_index;
  logic history_apart;
  logic history_newest;
  logic pending_apart;
  logic last_request;

  assign read_index = int'(u_dut.sva_delay_r) - DUE_LAG;

  always_comb begin
    logic later;

    history_apart  = 1'b1;
    history_newest = 1'b1;
    pending_apart  = 1'b1;
    later          = 1'b0;
    for (int i = 0; i < RING; i++) begin
      for (int j = i + 1; j < RING; j++) begin
        if (u_dut.sva_hist_r[i] && u_dut.sva_hist_r[j] && j - i <= int'(u_dut.sva_dead_r)) begin
          history_apart = 1'b0;
        end
      end
      if (i + 1 < int'(u_dut.sva_since_r) && u_dut.sva_hist_r[i]) begin
        history_newest = 1'b0;
      end
      if (i + 1 == int'(u_dut.sva_since_r) && !u_dut.sva_hist_r[i]) begin
        history_newest = 1'b0;
      end
    end
    for (int j = RING - 1; j >= 0; j--) begin
      if (j <= read_index) begin
        if (u_dut.sva_hist_r[j] && !later &&
            int'(u_dut.sva_since_due_r) + read_index - j <= int'(u_dut.sva_dead_r)) begin
          pending_apart = 1'b0;
        end
        later = later || u_dut.sva_hist_r[j];
      end
    end
  end

  assign last_request = int'(u_dut.sva_since_r) <= read_index + 1 ||
      int'(u_dut.sva_since_due_r) + read_index + 1 >= int'(u_dut.sva_since_r);

  a_inv_history_apart :
  assert property (@(posedge i_clk) !u_dut.live_r || history_apart);
  a_inv_history_newest :
  assert property (@(posedge i_clk) !u_dut.live_r || history_newest);
  a_inv_pending_apart :
  assert property (@(posedge i_clk) !u_dut.live_r || pending_apart);
  a_inv_last_request :
  assert property (@(posedge i_clk) !u_dut.live_r || last_request);

  a_inv_ring :
  assert property (@(posedge i_clk) !u_dut.live_r || u_dut.ring_bits == ring_expect);
  a_inv_port :
  assert property (@(posedge i_clk) !u_dut.live_r || u_dut.port_r == u_dut.sva_port_r);
  a_inv_dead :
  assert property (@(posedge i_clk) !u_dut.live_r || (ST_DEAD_W + 1)'(u_dut.dead_r) == dead_expect);
  a_inv_since :
  assert property (@(posedge i_clk) !u_dut.live_r ||
      (u_dut.sva_since_r != '0 && u_dut.sva_since_r <= {1'b1, {ST_DEAD_W{1'b0}}}));
  a_inv_cleared :
  assert property (@(posedge i_clk) !u_dut.live_r || !(reset_r || u_dut.sva_cleared_r) ||
      (u_dut.ring_r == '0 && u_dut.sva_hist_r == '0 && u_dut.sva_port_r == '0 &&
      u_dut.sva_since_r == {1'b1, {ST_DEAD_W{1'b0}}} &&
      u_dut.sva_since_due_r == {1'b1, {ST_DEAD_W{1'b0}}}));
  a_inv_off :
  assert property (@(posedge i_clk) !u_dut.live_r || cfg_r.enable ||
      (u_dut.ring_r == '0 && u_dut.dead_r == '0 && u_dut.sva_hist_r == '0));
  a_inv_cfg_copy :
  assert property (@(posedge i_clk) !u_dut.live_r ||
      (cfg_r.delay == u_dut.sva_delay_r && cfg_r.dead == u_dut.sva_dead_r));
  a_inv_cfg :
  assert property (@(posedge i_clk) !u_dut.live_r || (
      u_dut.sva_delay_r >= ST_DELAY_W'(ST_DELAY_MIN) &&
      u_dut.sva_delay_r <= ST_DELAY_W'(RING - 1) &&
      u_dut.sva_dead_r >= ST_DEAD_W'(ST_DEAD_MIN) && u_dut.sva_dead_r <= ST_DEAD_W'(DEAD_MAX)));
`endif

  // COVERS
  logic live;

  assign live = u_dut.live_r && i_rst_n;

  c_request :
  cover property (@(posedge i_clk) live && trig_valid && trig_tag == TAG_W'(1));
  c_dead_edge :
  cover property (@(posedge i_clk) live && trig_valid &&
      u_dut.sva_since_due_r == (ST_DEAD_W + 1)'(u_dut.sva_dead_r) + 1'b1);
  c_due_in_write :
  cover property (@(posedge i_clk) live && trig_valid && i_cfg_written);
  c_write_drops :
  cover property (@(posedge i_clk) live && i_cfg_written && u_dut.ring_r != '0);
  c_reset_drops :
  cover property (@(posedge i_clk) u_dut.live_r && !i_rst_n && u_dut.ring_r != '0);
  c_longest_delay :
  cover property (@(posedge i_clk) live && trig_valid &&
      u_dut.sva_delay_r == ST_DELAY_W'(RING - 1));
  c_wrap :
  cover property (@(posedge i_clk) live && u_dut.candidate && u_dut.write_ptr < u_dut.ptr_r);
  c_last_word :
  cover property (@(posedge i_clk) live && u_dut.candidate && u_dut.write_ptr == PTR_W'(RING - 1));

  // Meetings
  c_pulse_before_write :
  cover property (@(posedge i_clk) live && i_cfg_written && i_cfg.enable && u_dut.hit &&
      u_dut.dead_r == '0);
  c_delay_write_pending :
  cover property (@(posedge i_clk) live && i_cfg_written && i_cfg.delay != cfg_r.delay &&
      u_dut.ring_r != '0);
  c_enable_clear_pending :
  cover property (@(posedge i_clk) live && i_cfg_written && !i_cfg.enable && u_dut.ring_r != '0);
  c_dead_write_in_dead :
  cover property (@(posedge i_clk) live && i_cfg_written && i_cfg.dead != cfg_r.dead &&
      u_dut.dead_r != '0);
  c_write_unchanged :
  cover property (@(posedge i_clk) live && i_cfg_written && i_cfg == cfg_r && u_dut.ring_r != '0);
  c_masked_and_unmasked :
  cover property (@(posedge i_clk) live && u_dut.candidate &&
      (u_dut.group_hit & ~i_cfg.groups) != '0);
  c_masked_only :
  cover property (@(posedge i_clk) live && i_cfg.enable && u_dut.dead_r == '0 &&
      u_dut.group_hit != '0 && !u_dut.hit);

endmodule
