// Formal harness of the lane distributor and its four framers, with the shared checker.
module fv_lane_distributor
  import sby_pkg::*;
#(
    parameter int unsigned SEQ_W = 4
) (
    input logic                                   i_clk,
    input logic                                   i_rst_n,
    input logic          [           7:0]         i_service_period,
    input logic          [ LANE_CODE_W-1:0]         i_lane_code,
    input sby_link_cfg_t                          i_link,
    input logic                                   i_link_inject,
    input logic                                   i_valid,
    input sby_block_t                             i_block,  // data replaced by the sequence
    input logic                                   i_rb_valid,
    input logic          [ NUM_LANES-1:0]         i_lane_ready,
    input logic          [   NUM_AGG-1:0]         i_agg_valid,
    input logic          [   NUM_AGG-1:0][BLOCK_W-1:0] i_agg_data,
    input logic          [   NUM_AGG-1:0]         i_agg_ctrl,
    input logic          [   NUM_AGG-1:0]         i_agg_cut_owed,
    input logic          [     SEQ_W-1:0]         i_index_a,  // held constant, below i_index_b
    input logic          [     SEQ_W-1:0]         i_index_b,  // held constant
    input logic                                   i_agg_watch  // picks the followed neighbor blocks
);

  localparam logic [SEQ_W-1:0] SEQ_MAX = '1;

  sby_block_t block;
  sby_readback_t rb;
  logic ready;
  logic rb_full;
  logic [NUM_LANES-1:0] fr_valid;
  logic [NUM_LANES-1:0][BLOCK_W-1:0] fr_data;
  logic [NUM_LANES-1:0] fr_ctrl;
  logic [NUM_LANES-1:0] fr_ready;
  logic [NUM_LANES-1:0] fr_empty;
  logic [NUM_LANES-1:0] lane_pd;
  logic [NUM_LANES-1:0] fr_inject;
  logic distrib_clk_req;
  logic [NUM_LANES-1:0] lane_valid;
  logic [NUM_LANES-1:0][BLOCK_W-1:0] lane_data;
  logic [NUM_LANES-1:0] lane_ctrl;
  logic [NUM_LANES-1:0] framer_clk_req;
  logic [NUM_AGG-1:0] agg_pop;
  logic agg_take;
  logic [CHIPID_W-1:0] agg_chip_id;

  // DUT
  sby_lane_distributor u_distributor (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_service_period(i_service_period),
      .i_lane_code     (i_lane_code),
      .i_link          (i_link),
      .i_link_inject   (i_link_inject),
      .i_valid         (i_valid),
      .i_block         (block),
      .o_ready         (ready),
      .i_rb_valid      (i_rb_valid),
      .i_rb            (rb),
      .o_rb_full       (rb_full),
      .i_agg_valid     (i_agg_valid),
      .i_agg_data      (i_agg_data),
      .i_agg_ctrl      (i_agg_ctrl),
      .o_agg_pop       (agg_pop),
      .i_agg_cut_owed  (i_agg_cut_owed),
      .o_agg_take      (agg_take),
      .o_agg_chip_id   (agg_chip_id),
      .o_fr_valid      (fr_valid),
      .o_fr_data       (fr_data),
      .o_fr_ctrl       (fr_ctrl),
      .o_fr_inject     (fr_inject),
      .i_fr_ready      (fr_ready),
      .i_fr_empty      (fr_empty),
      .o_lane_pd       (lane_pd),
      .o_clk_req       (distrib_clk_req)
  );

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane
    sby_lane_framer u_framer (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_valid     (fr_valid[l]),
        .i_data      (fr_data[l]),
        .i_ctrl      (fr_ctrl[l]),
        .o_ready     (fr_ready[l]),
        .i_pd        (lane_pd[l]),
        .o_empty     (fr_empty[l]),
        .o_lane_valid(lane_valid[l]),
        .o_lane_data (lane_data[l]),
        .o_lane_ctrl (lane_ctrl[l]),
        .i_lane_ready(i_lane_ready[l]),
        .i_inject    (fr_inject[l]),
        .o_clk_req   (framer_clk_req[l])
    );
  end

  // SOURCES
  // Data blocks carry their input sequence number, saturating so that the
  // tracked indices are never reused. Read-back blocks carry their own,
  // wrapping, since at most four wait.
  logic [SEQ_W-1:0] in_seq_r;
  logic [SEQ_W-1:0] rb_in_seq_r;
  logic accept;
  logic rb_push;

  always_comb begin
    block      = i_block;
    block.data = BLOCK_W'(in_seq_r);
    rb.addr    = '0;
    rb.data    = REG_DATA_W'(rb_in_seq_r);
    rb.hist_sel = HIST_SEL_W'(rb_in_seq_r);
  end

  assign accept  = i_valid && ready;
  assign rb_push = i_rb_valid && !rb_full;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_seq_r    <= '0;
      rb_in_seq_r <= '0;
    end else begin
      if (accept && in_seq_r != SEQ_MAX) begin
        in_seq_r <= in_seq_r + SEQ_W'(1);
      end
      if (rb_push) begin
        rb_in_seq_r <= rb_in_seq_r + SEQ_W'(1);
      end
    end
  end

  // FRAMER STORAGE
  logic [NUM_LANES-1:0][1:0] framer_count;
  logic [NUM_LANES-1:0][1:0][BLOCK_W:0] framer_entry;
  logic [NUM_LANES-1:0] framer_test;
  logic [NUM_LANES-1:0] framer_shown;

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_peek
    assign framer_count[l] = g_lane[l].u_framer.count_r;
    assign framer_test[l]  = g_lane[l].u_framer.test_r;
    assign framer_shown[l] = g_lane[l].u_framer.shown_r;
    for (genvar e = 0; e < 2; e++) begin : g_entry
      assign framer_entry[l][e] = g_lane[l].u_framer.entry_r[e];
    end
  end

  // CHECKER
  fv_lane_distributor_check #(
      .SEQ_W(SEQ_W)
  ) u_check (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_service_period(i_service_period),
      .i_lane_code     (i_lane_code),
      .i_link          (i_link),
      .i_link_inject   (i_link_inject),
      .i_valid         (i_valid),
      .i_block         (block),
      .i_ready         (ready),
      .i_rb_valid      (i_rb_valid),
      .i_rb            (rb),
      .i_rb_full       (rb_full),
      .i_fr_valid      (fr_valid),
      .i_fr_data       (fr_data),
      .i_fr_ctrl       (fr_ctrl),
      .i_fr_ready      (fr_ready),
      .i_fr_empty      (fr_empty),
      .i_lane_pd       (lane_pd),
      .i_fr_inject     (fr_inject),
      .i_lane_valid    (lane_valid),
      .i_lane_data     (lane_data),
      .i_lane_ctrl     (lane_ctrl),
      .i_lane_ready    (i_lane_ready),
      .i_framer_count  (framer_count),
      .i_framer_entry  (framer_entry),
      .i_framer_test   (framer_test),
      .i_framer_shown  (framer_shown),
      .i_agg_valid     (i_agg_valid),
      .i_agg_data      (i_agg_data),
      .i_agg_ctrl      (i_agg_ctrl),
      .i_agg_pop       (agg_pop),
      .i_agg_cut_owed  (i_agg_cut_owed),
      .i_agg_take      (agg_take),
      .i_agg_chip_id   (agg_chip_id),
      .i_index_a       (i_index_a),
      .i_index_b       (i_index_b),
      .i_agg_watch     (i_agg_watch)
  );

  // ASSUMPTIONS
  // The environment's own assumptions sit in the checker, which asserts
  // them in simulation. These bind only the free inputs of the proof.
  logic first_r = 1'b1;
  logic [1:0][SEQ_W-1:0] index;
  logic [1:0][SEQ_W-1:0] index_r;

  assign index = {i_index_b, i_index_a};

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
    index_r <= index;
  end

  m_reset_first :
  assume property (@(posedge i_clk) !first_r || !i_rst_n);
  m_index_constant :
  assume property (@(posedge i_clk) first_r || index == index_r);
  m_index_order :
  assume property (@(posedge i_clk) i_index_a < i_index_b && i_index_b != SEQ_MAX);

endmodule
