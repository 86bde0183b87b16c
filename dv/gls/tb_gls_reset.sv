`timescale 1ns / 1ps
// Netlist reset check: every flop starts at X, and the control outputs must be known after reset.
module tb_gls_reset;
  import sby_pkg::*;

  parameter int RESET_CYCLES = 8;
  localparam int CHECK_CYCLES = 64;

  logic clk;
  logic rst_n;
  logic [7:0] cmd;
  logic [NUM_LANES-1:0] lane_ready;

  logic mat_trig;
  logic [ITAGL_W-1:0] mat_trig_itag;
  logic mat_clear;
  logic [NUM_GROUPS-1:0] col_probe;
  logic [NUM_GROUPS*ITAGL_W-1:0] col_probe_itag;
  logic [NUM_CCOL-1:0] col_read;
  logic [NUM_GROUPS*ITAGL_W-1:0] col_read_itag;
  logic [NUM_CCOL-1:0] col_abort;
  logic [NUM_GROUPS*ITAGL_W-1:0] col_abort_itag;
  logic [NUM_LANES-1:0] lane_valid;
  logic [NUM_LANES*BLOCK_W-1:0] lane_data;
  logic [NUM_LANES-1:0] lane_ctrl;
  logic [NUM_LANES-1:0] lane_pd;

  logic [NUM_GROUPS+2*NUM_CCOL+3*NUM_LANES+1:0] control;
  int unknown_control;
  int unknown_data;
  int errors;

  // CLOCK
  initial clk = 1'b0;
  always #6.25 clk = ~clk;

  // DESIGN
  sby_top u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_test_mode      (1'b0),
      .i_cmd            (cmd),
      .o_mat_trig       (mat_trig),
      .o_mat_trig_itag  (mat_trig_itag),
      .o_mat_clear      (mat_clear),
      .o_col_probe      (col_probe),
      .o_col_probe_itag (col_probe_itag),
      .o_col_read       (col_read),
      .o_col_read_itag  (col_read_itag),
      .o_col_abort      (col_abort),
      .o_col_abort_itag (col_abort_itag),
      .i_col_stat_valid ('0),
      .i_col_stat_hits  ('0),
      .i_col_stat_itag  ('0),
      .i_col_beat_valid ('0),
      .i_col_beat_itag  ('0),
      .i_col_beat_qrow  ('0),
      .i_col_beat_hitmap('0),
      .i_col_beat_tot   ('0),
      .i_col_beat_last  ('0),
      .o_lane_valid     (lane_valid),
      .o_lane_data      (lane_data),
      .o_lane_ctrl      (lane_ctrl),
      .i_lane_ready     (lane_ready),
      .o_lane_pd        (lane_pd)
  );

  assign control = {mat_trig, mat_clear, col_probe, col_read, col_abort, lane_valid, lane_ctrl, lane_pd};

  // STIMULUS AND CHECK
  // Inputs change on the falling edge and outputs are sampled just before
  // the rising one.
  initial begin
    errors = 0;
    rst_n = 1'b0;
    cmd = SYM_IDLE;
    lane_ready = '1;
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;

    for (int c = 0; c < CHECK_CYCLES; c++) begin
      #5.0;
      unknown_control = 0;
      unknown_data = 0;
      foreach (control[b]) if (control[b] !== 1'b0 && control[b] !== 1'b1) unknown_control++;
      foreach (lane_data[b]) if (lane_data[b] !== 1'b0 && lane_data[b] !== 1'b1) unknown_data++;
      if (unknown_control != 0) begin
        errors++;
        $display("cycle %0d after reset: %0d control output bits unknown (%b)", c, unknown_control,
                 control);
      end
      if (c == CHECK_CYCLES - 1)
        $display("cycle %0d after reset: %0d of %0d lane data bits unknown", c, unknown_data,
                 $bits(lane_data));
      @(negedge clk);
    end

    if (errors == 0)
      $display("GLS RESET PASS: control outputs known in all %0d cycles after %0d reset cycles",
               CHECK_CYCLES, RESET_CYCLES);
    else $display("GLS RESET FAIL: unknown control outputs in %0d of %0d cycles", errors,
                  CHECK_CYCLES);
    $finish;
  end
endmodule
