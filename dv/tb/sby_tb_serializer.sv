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
  int test_block;
  int first_cycles = 4;  // cycles seen since the last reset ended, up to 4

  initial begin
    o_ready = 1'b0;
    phase = -1;
    last_ready = -8;
    previous_rst_n = 1'b0;
  end

  // READY, FREE-RUNNING PHASE
  // A forced ready after reset can move the next one out by up to three cycles.
  always @(negedge i_clk) begin
    if (phase < 0) phase = timing_rng.below(4);
    ready_now = (cycle % 4 == longint'(phase)) && (cycle - last_ready >= 4) && !ser_hold &&
        !ser_hold_lane[LANE] &&
        !timing_rng.percent(ser_stall_percent);
    if (ready_now) last_ready = cycle;
    o_ready <= ready_now;
  end

  // LANE CHECKS AND TRANSFERS
  always @(posedge i_smp) begin
    lane_pd_now[LANE] = i_pd;

    // First cycles after reset, before any read or trigger can reach a lane
    if (i_rst_n && !previous_rst_n) first_cycles = 0;
    if (i_rst_n && first_cycles < 4) begin
      if (LANE == 0 && (i_pd || !i_valid || !i_ctrl || i_data != {8'(BLOCK_IDLE), 56'h0}))
        tb_fail($sformatf(
                "lane 0 in cycle %0d after reset: pd %0d valid %0d ctrl %0d block %016h, expected an idle block",
                first_cycles + 1,
                i_pd,
                i_valid,
                i_ctrl,
                i_data
                ));
      if (LANE != 0 && (!i_pd || i_valid))
        tb_fail($sformatf(
                "lane %0d in cycle %0d after reset: pd %0d valid %0d, expected powered down",
                LANE,
                first_cycles + 1,
                i_pd,
                i_valid
                ));
    end

    // Ready in the first cycle after reset. It is raised here, after the
    // reset input is known and before the edge that samples it.
    if (LANE == 0 && ser_ready_after_reset && i_rst_n && !previous_rst_n && cycle - last_ready >= 4)
    begin
      ready_now = 1'b1;
      o_ready = 1'b1;
      last_ready = cycle;
      if (i_valid) ser_ready_taken = cycle;
    end
    if (first_cycles < 4) first_cycles++;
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
    if (i_valid && !(i_ctrl && i_data[63:56] == 8'(BLOCK_IDLE))) begin
      last_activity = cycle;
      held = !ready_now;
      held_block = {i_ctrl, i_data};
    end
    if (i_rst_n) link.observe(LANE, i_valid, ready_now, i_ctrl, i_data, cycle);
    if (i_valid && ready_now) begin
      blocks_taken++;
      test_block = link.take(LANE, i_ctrl, i_data, cycle);
      if (test_block != sby_tb_link_monitor::TEST_BLOCK)
        reasm.take(LANE, i_ctrl, i_data, cycle, test_block == sby_tb_link_monitor::TEST_END);
    end
    previous_rst_n = i_rst_n;
  end
endmodule
