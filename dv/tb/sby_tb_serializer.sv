`timescale 1ns / 1ps
// Serializer model of one lane: one slot every four cycles, optional stalls.
module sby_tb_serializer #(
    parameter int LANE = 0
) (
    input  logic        i_clk,
    input  logic        i_smp,
    input  logic        i_rst_n,
    input  logic        i_valid,
    input  logic [63:0] i_data,
    input  logic        i_ctrl,
    input  logic        i_pd,
    output logic        o_ready
);
  import sby_tb_pkg::*;

  int phase;
  bit ready_now;
  longint last_ready;
  bit previous_rst_n;
  bit held;
  bit [64:0] held_block;

  initial begin
    o_ready = 1'b0;
    phase = -1;
    last_ready = -8;
    previous_rst_n = 1'b0;
  end

  // READY, FREE-RUNNING PHASE
  always @(negedge i_clk) begin
    if (phase < 0) phase = timing_rng.below(4);
    ready_now = (cycle % 4 == longint'(phase)) && !ser_hold &&
        !timing_rng.percent(ser_stall_percent);
    if (ready_now) begin
      if (cycle - last_ready < 4) tb_fail($sformatf("lane %0d ready twice in four cycles", LANE));
      last_ready = cycle;
    end
    o_ready <= ready_now;
  end

  // LANE CHECKS AND TRANSFERS
  always @(posedge i_smp) begin
    lane_pd_now[LANE] = i_pd;
    if (i_pd && i_valid) tb_fail($sformatf("lane %0d is valid while powered down", LANE));
    if (!i_rst_n && !previous_rst_n && i_valid)
      tb_fail($sformatf("lane %0d is valid during reset", LANE));
    if (i_rst_n && !i_pd && !i_valid)
      tb_fail($sformatf("active lane %0d presents no block in cycle %0d", LANE, cycle));
    if (i_rst_n && previous_rst_n && held && i_valid && {i_ctrl, i_data} != held_block)
      tb_fail($sformatf(
              "lane %0d replaced block %017h by %017h before it was taken",
              LANE,
              held_block,
              {
                i_ctrl, i_data
              }
              ));
    held = 1'b0;
    if (i_valid && !(i_ctrl && i_data[63:56] == 8'(CTRL_IDLE))) begin
      last_activity = cycle;
      held = !ready_now;
      held_block = {i_ctrl, i_data};
    end
    if (i_valid && ready_now) begin
      blocks_taken++;
      reasm.take(LANE, i_ctrl, i_data, cycle);
    end
    previous_rst_n = i_rst_n;
  end
endmodule
