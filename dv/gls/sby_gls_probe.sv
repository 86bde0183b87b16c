`timescale 1ns / 1ps
// Netlist probe in the top testbench: clock-gate enables and the power VCD window.
module sby_gls_probe
  import sby_pkg::*;
  import sby_tb_pkg::*;
(
    input logic i_smp
);

  logic [NUM_BRANCHES-1:0] branch_en;
  string vcd_file;
  longint vcd_cycles;
  longint vcd_from = -1;
  realtime vcd_start;

  // CLOCK-GATE ENABLES
  // The enables are read at the gating cells, whose names come from the RTL
  // hierarchy, because the flattened netlist keeps no bus named clk_en.
  assign branch_en[0] = tb_top.u_dut.u_power_ctrl.\g_branch[0].u_gate .u_icg.GATE;
  assign branch_en[1] = tb_top.u_dut.u_power_ctrl.\g_branch[1].u_gate .u_icg.GATE;
  assign branch_en[2] = tb_top.u_dut.u_power_ctrl.\g_branch[2].u_gate .u_icg.GATE;
  assign branch_en[3] = tb_top.u_dut.u_power_ctrl.\g_branch[3].u_gate .u_icg.GATE;
  assign branch_en[4] = tb_top.u_dut.u_power_ctrl.\g_branch[4].u_gate .u_icg.GATE;
  assign branch_en[5] = tb_top.u_dut.u_power_ctrl.\g_branch[5].u_gate .u_icg.GATE;
  assign branch_en[6] = tb_top.u_dut.u_power_ctrl.\g_branch[6].u_gate .u_icg.GATE;
  assign branch_en[7] = tb_top.u_dut.u_power_ctrl.\g_branch[7].u_gate .u_icg.GATE;
  assign branch_en[8] = tb_top.u_dut.u_power_ctrl.\g_branch[8].u_gate .u_icg.GATE;
  assign branch_en[9] = tb_top.u_dut.u_power_ctrl.\g_branch[9].u_gate .u_icg.GATE;
  assign branch_en[10] = tb_top.u_dut.u_power_ctrl.\g_branch[10].u_gate .u_icg.GATE;
  assign branch_en[11] = tb_top.u_dut.u_power_ctrl.\g_branch[11].u_gate .u_icg.GATE;
  assign branch_en[12] = tb_top.u_dut.u_power_ctrl.\g_branch[12].u_gate .u_icg.GATE;
  assign branch_en[13] = tb_top.u_dut.u_power_ctrl.\g_branch[13].u_gate .u_icg.GATE;
  assign branch_en[14] = tb_top.u_dut.u_power_ctrl.\g_branch[14].u_gate .u_icg.GATE;
  assign branch_en[15] = tb_top.u_dut.u_power_ctrl.\g_branch[15].u_gate .u_icg.GATE;
  assign branch_en[16] = tb_top.u_dut.u_power_ctrl.\g_branch[16].u_gate .u_icg.GATE;
  assign branch_en[17] = tb_top.u_dut.u_power_ctrl.\g_branch[17].u_gate .u_icg.GATE;
  assign branch_en[18] = tb_top.u_dut.u_power_ctrl.\g_branch[18].u_gate .u_icg.GATE;
  assign branch_en[19] = tb_top.u_dut.u_power_ctrl.\g_branch[19].u_gate .u_icg.GATE;
  assign branch_en[20] = tb_top.u_dut.u_power_ctrl.\g_branch[20].u_gate .u_icg.GATE;
  assign branch_en[21] = tb_top.u_dut.u_power_ctrl.\g_branch[21].u_gate .u_icg.GATE;
  assign branch_en[22] = tb_top.u_dut.u_power_ctrl.\g_branch[22].u_gate .u_icg.GATE;
  assign branch_en[23] = tb_top.u_dut.u_power_ctrl.\g_branch[23].u_gate .u_icg.GATE;
  assign branch_en[24] = tb_top.u_dut.u_power_ctrl.\g_branch[24].u_gate .u_icg.GATE;
  assign branch_en[25] = tb_top.u_dut.u_power_ctrl.\g_branch[25].u_gate .u_icg.GATE;
  assign branch_en[26] = tb_top.u_dut.u_power_ctrl.\g_branch[26].u_gate .u_icg.GATE;

  // POWER VCD WINDOW
  // The dump starts with the test's power window, one sample strobe before
  // the first edge of that window. Verilator ignores $dumpoff and traces
  // every net, so the run ends with the window to keep the VCD small. The
  // test's own checks run in the RTL regression.
  initial begin
    if (!$value$plusargs("VCD=%s", vcd_file)) vcd_file = "";
    if (!$value$plusargs("VCD_CYCLES=%d", vcd_cycles)) vcd_cycles = 0;
  end

  always @(posedge i_smp) begin
    if (vcd_file != "" && vcd_from < 0 && power_from >= 0 && cycle == power_from) begin
      vcd_from  = cycle;
      vcd_start = $realtime;
      $dumpfile(vcd_file);
      $dumpvars(0, tb_top.u_dut);
    end
    if (vcd_from >= 0 && cycle == vcd_from + vcd_cycles) begin
      $dumpflush;
      $display("GLS VCD window cycles %0d to %0d, ps %0.0f to %0.0f", vcd_from, cycle,
               vcd_start * 1000.0, $realtime * 1000.0);
      $finish;
    end
  end

endmodule

bind tb_top sby_gls_probe u_gls_probe (.i_smp(smp));
