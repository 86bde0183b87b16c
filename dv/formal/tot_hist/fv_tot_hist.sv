// Formal harness of the ToT histogram at a reduced size, with the shared checker.
module fv_tot_hist
  import sby_pkg::*;
#(
    parameter int unsigned ROWS  = 2,
    parameter int unsigned CNT_W = 2
) (
    input logic                       i_clk,
    input logic                       i_rst_n,
    input logic                       i_enable,
    input logic      [  REGION_W-1:0] i_first,
    input logic                       i_clear,
    input logic                       i_valid,
    input sby_beat_t                  i_beat,
    input logic                       i_rd,
    input logic      [HIST_SEL_W-1:0] i_rd_sel,
    input logic      [HIST_ROW_W-1:0] i_watch_row,  // held constant
    input logic      [HIST_BIN_W-1:0] i_watch_bin   // held constant
);

  logic ready;
  logic [HIST_CNT_W-1:0] rd_data;
  logic count;
  logic saturated;
  logic walk_start;
  logic busy;
  logic clk_req;

  // DUT
  sby_tot_hist #(
      .ROWS (ROWS),
      .CNT_W(CNT_W)
  ) u_dut (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_enable    (i_enable),
      .i_first     (i_first),
      .i_clear     (i_clear),
      .i_valid     (i_valid),
      .i_beat      (i_beat),
      .o_ready     (ready),
      .i_rd        (i_rd),
      .i_rd_sel    (i_rd_sel),
      .o_rd_data   (rd_data),
      .o_count     (count),
      .o_saturated (saturated),
      .o_walk_start(walk_start),
      .o_busy      (busy),
      .o_clk_req   (clk_req)
  );

  // CHECKER
  // At 2-bit counters every bin of a row lies in the first macro.
  logic [CNT_W-1:0] array_count;

  assign array_count = u_dut.u_sram.g_macro[0].u_macro.array[i_watch_row][CNT_W*i_watch_bin+:CNT_W];

  fv_tot_hist_check #(
      .ROWS (ROWS),
      .CNT_W(CNT_W)
  ) u_check (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_enable       (i_enable),
      .i_first        (i_first),
      .i_clear        (i_clear),
      .i_valid        (i_valid),
      .i_beat         (i_beat),
      .i_ready        (ready),
      .i_rd           (i_rd),
      .i_rd_sel       (i_rd_sel),
      .i_rd_data      (rd_data),
      .i_count        (count),
      .i_saturated    (saturated),
      .i_walk_start   (walk_start),
      .i_busy         (busy),
      .i_clk_req      (clk_req),
      .i_watch_row    (i_watch_row),
      .i_watch_bin    (i_watch_bin),
      .i_queue_region (u_dut.queue_region_r),
      .i_queue_pending(u_dut.queue_pending_r),
      .i_queue_head   (u_dut.queue_head_r),
      .i_queue_count  (u_dut.queue_count_r),
      .i_read_flight  (u_dut.read_flight_r),
      .i_add_valid    (u_dut.add_valid_r),
      .i_add_row      (u_dut.add_row_r),
      .i_add_inc      (u_dut.add_inc_r),
      .i_sram_counts  (u_dut.sram_counts),
      .i_read_counts  (u_dut.read_counts_r),
      .i_write_pending(u_dut.write_pending_r),
      .i_last_valid   (u_dut.last_valid_r),
      .i_last_row     (u_dut.last_row_r),
      .i_last_counts  (u_dut.last_counts_r),
      .i_walk         (u_dut.walk_r),
      .i_walk_row     (u_dut.walk_row_r),
      .i_clear_pending(u_dut.clear_pending_r),
      .i_array_count  (array_count)
  );

  // ASSUMPTIONS
  // The environment's own assumptions sit in the checker, which asserts
  // them in simulation. These bind only the free inputs of the proof.
  logic first_r = 1'b1;
  logic [HIST_SEL_W-1:0] watch;
  logic [HIST_SEL_W-1:0] watch_r;

  assign watch = {i_watch_row, i_watch_bin};

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
    watch_r <= watch;
  end

  m_reset_first :
  assume property (@(posedge i_clk) !first_r || !i_rst_n);
  m_watch_constant :
  assume property (@(posedge i_clk) first_r || watch == watch_r);
  m_watch_row :
  assume property (@(posedge i_clk) i_watch_row < HIST_ROW_W'(ROWS));

endmodule
