// Top-level testbench: sby_top with matrix, serializer and command models.
module tb_top;
  import sby_pkg::*;
  import sby_tb_pkg::*;

  bit clk;  // two-state, so time zero has no false edge
  logic smp;  // sampling strobe, just before each rising edge
  logic rst_n;
  logic [7:0] cmd;

  logic mat_trig;
  itagl_t mat_trig_itag;
  logic mat_clear;
  logic [NUM_GROUPS-1:0] col_probe;
  itagl_t [NUM_GROUPS-1:0] col_probe_itag;
  logic [NUM_CCOL-1:0] col_read;
  itagl_t [NUM_GROUPS-1:0] col_read_itag;
  logic [NUM_CCOL-1:0] col_abort;
  itagl_t [NUM_GROUPS-1:0] col_abort_itag;
  logic [NUM_CCOL-1:0] col_stat_valid;
  logic [NUM_CCOL-1:0] col_stat_hits;
  itagl_t [NUM_CCOL-1:0] col_stat_itag;
  logic [NUM_CCOL-1:0] col_beat_valid;
  itagl_t [NUM_CCOL-1:0] col_beat_itag;
  logic [NUM_CCOL-1:0][QROW_W-1:0] col_beat_qrow;
  logic [NUM_CCOL-1:0][HITMAP_W-1:0] col_beat_hitmap;
  logic [NUM_CCOL-1:0][TOTS_W-1:0] col_beat_tot;
  logic [NUM_CCOL-1:0] col_beat_last;
  logic [NUM_CCOL-1:0] hit_or;
  logic [NUM_LANES-1:0] lane_valid;
  logic [NUM_LANES-1:0][BLOCK_W-1:0] lane_data;
  logic [NUM_LANES-1:0] lane_ctrl;
  logic [NUM_LANES-1:0] lane_ready;
  logic [NUM_LANES-1:0] lane_pd;
  logic [NUM_AGG-1:0] agg_valid;
  logic [NUM_AGG-1:0][BLOCK_W-1:0] agg_data;
  logic [NUM_AGG-1:0] agg_ctrl;

  // CLOCK AND SAMPLING STROBE
  initial begin
    clk = 1'b0;
    smp = 1'b0;
  end

  // The delays are whole units in the default time scale. A timescale here
  // would fail slang, because the RTL sets none.
  always #25 clk = ~clk;

  always @(negedge clk) begin
    #20 smp = 1'b1;
    #4 smp = 1'b0;
  end

  always @(posedge clk) cycle++;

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
      .i_col_stat_valid (col_stat_valid),
      .i_col_stat_hits  (col_stat_hits),
      .i_col_stat_itag  (col_stat_itag),
      .i_col_beat_valid (col_beat_valid),
      .i_col_beat_itag  (col_beat_itag),
      .i_col_beat_qrow  (col_beat_qrow),
      .i_col_beat_hitmap(col_beat_hitmap),
      .i_col_beat_tot   (col_beat_tot),
      .i_col_beat_last  (col_beat_last),
      .i_hit_or         (hit_or),
      .o_lane_valid     (lane_valid),
      .o_lane_data      (lane_data),
      .o_lane_ctrl      (lane_ctrl),
      .i_lane_ready     (lane_ready),
      .o_lane_pd        (lane_pd),
      .i_agg_valid      (agg_valid),
      .i_agg_data       (agg_data),
      .i_agg_ctrl       (agg_ctrl)
  );

  // MODELS
  sby_tb_cmd_driver u_cmd (
      .i_clk  (clk),
      .i_smp  (smp),
      .o_cmd  (cmd),
      .o_rst_n(rst_n)
  );

  sby_tb_matrix u_matrix (
      .i_clk            (clk),
      .i_smp            (smp),
      .i_rst_n          (rst_n),
      .i_mat_trig       (mat_trig),
      .i_mat_trig_itag  (mat_trig_itag),
      .i_mat_clear      (mat_clear),
      .i_col_probe      (col_probe),
      .i_col_probe_itag (col_probe_itag),
      .i_col_read       (col_read),
      .i_col_read_itag  (col_read_itag),
      .i_col_abort      (col_abort),
      .i_col_abort_itag (col_abort_itag),
      .o_col_stat_valid (col_stat_valid),
      .o_col_stat_hits  (col_stat_hits),
      .o_col_stat_itag  (col_stat_itag),
      .o_col_beat_valid (col_beat_valid),
      .o_col_beat_itag  (col_beat_itag),
      .o_col_beat_qrow  (col_beat_qrow),
      .o_col_beat_hitmap(col_beat_hitmap),
      .o_col_beat_tot   (col_beat_tot),
      .o_col_beat_last  (col_beat_last),
      .o_hit_or         (hit_or)
  );

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane
    sby_tb_serializer #(
        .LANE(l)
    ) u_serializer (
        .i_clk  (clk),
        .i_smp  (smp),
        .i_rst_n(rst_n),
        .i_valid(lane_valid[l]),
        .i_data (lane_data[l]),
        .i_ctrl (lane_ctrl[l]),
        .i_pd   (lane_pd[l]),
        .o_ready(lane_ready[l])
    );
  end

  sby_tb_tests u_tests (.i_clk(clk));

  // Neighbor chips live with the tests, which start and stop them
  assign agg_valid = u_tests.agg_valid;
  assign agg_data  = u_tests.agg_data;
  assign agg_ctrl  = u_tests.agg_ctrl;

  sby_tb_cover u_cover (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_cmd           (cmd),
      .i_mat_trig      (mat_trig),
      .i_mat_trig_itag (mat_trig_itag),
      .i_mat_clear     (mat_clear),
      .i_col_probe     (col_probe),
      .i_col_probe_itag(col_probe_itag),
      .i_col_read      (col_read),
      .i_col_read_itag (col_read_itag),
      .i_col_abort     (col_abort),
      .i_col_abort_itag(col_abort_itag),
      .i_col_stat_valid(col_stat_valid),
      .i_col_stat_hits (col_stat_hits),
      .i_col_stat_itag (col_stat_itag),
      .i_col_beat_valid(col_beat_valid),
      .i_col_beat_itag (col_beat_itag),
      .i_col_beat_qrow (col_beat_qrow),
      .i_col_beat_last (col_beat_last),
      .i_lane_valid    (lane_valid),
      .i_lane_data     (lane_data),
      .i_lane_ctrl     (lane_ctrl),
      .i_lane_ready    (lane_ready),
      .i_lane_pd       (lane_pd),
      .i_agg_valid     (agg_valid),
      .i_agg_data      (agg_data),
      .i_agg_ctrl      (agg_ctrl)
  );

  // OUTPUTS DURING RESET
  // The first reset cycle may still show registered outputs, so the check
  // starts with the second.
  logic previous_rst_n = 1'b0;

  always @(posedge smp) begin
    if (!rst_n && !previous_rst_n && cycle > 2) begin
      if (mat_trig || col_probe != 0 || col_read != 0 || col_abort != 0)
        tb_fail($sformatf("trigger strobe or column request during reset in cycle %0d", cycle));
      if (!mat_clear) tb_fail($sformatf("o_mat_clear low during reset in cycle %0d", cycle));
    end
    previous_rst_n = rst_n;
  end

  // CLOCK-ENABLED FLOPS
  // The enables are sampled just before the edge that they gate.
  always @(posedge smp) begin
    if (cycle >= power_from && cycle < power_to) begin
      power_cycles++;
`ifdef SBY_NETLIST
      for (int b = 0; b < NUM_BRANCHES; b++) if (u_gls_probe.branch_en[b]) branch_on_cycles[b]++;
`else
      for (int b = 0; b < NUM_BRANCHES; b++) if (u_dut.u_power_ctrl.o_en[b]) branch_on_cycles[b]++;
`endif
    end
  end

  // WATCHDOG
  always @(posedge smp) begin
    if (cycle > max_cycles)
      tb_fail($sformatf("watchdog: %0d cycles, the test is allowed %0d", cycle, max_cycles));
    if (cycle - last_activity > idle_limit)
      tb_fail($sformatf("watchdog: no activity for %0d cycles", cycle - last_activity));
  end
endmodule
