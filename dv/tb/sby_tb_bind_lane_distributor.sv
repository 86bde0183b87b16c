// Lane distributor checker in every top-level test.
`ifndef SBY_NETLIST
// The checker is bound into sby_top rather than the distributor because it
// follows the framers' lane outputs, and it runs on the ungated clock because
// each framer pops on its own branch clock while the distributor's may be
// stopped.
bind sby_top fv_lane_distributor_check u_lane_distributor_check (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_service_period(cfg.service_period),
    .i_lane_code     (cfg.fmt.lane_code),
    .i_link          (link),
    .i_link_inject   (link_inject),
    .i_valid         (dist_in_valid),
    .i_block         (dist_in_block),
    .i_ready         (dist_in_ready),
    .i_rb_valid      (rb_valid),
    .i_rb            (rb),
    .i_rb_full       (rb_full),
    .i_fr_valid      (fr_valid),
    .i_fr_data       (fr_data),
    .i_fr_ctrl       (fr_ctrl),
    .i_fr_ready      (fr_ready),
    .i_fr_empty      (fr_empty),
    .i_lane_pd       (lane_pd),
    .i_fr_inject     (fr_inject),
    .i_lane_valid    (o_lane_valid),
    .i_lane_data     (o_lane_data),
    .i_lane_ctrl     (o_lane_ctrl),
    .i_lane_ready    (i_lane_ready),
    .i_framer_count  ({
      g_lane[3].u_lane_framer.count_r,
      g_lane[2].u_lane_framer.count_r,
      g_lane[1].u_lane_framer.count_r,
      g_lane[0].u_lane_framer.count_r
    }),
    .i_framer_entry  ({
      g_lane[3].u_lane_framer.entry_r,
      g_lane[2].u_lane_framer.entry_r,
      g_lane[1].u_lane_framer.entry_r,
      g_lane[0].u_lane_framer.entry_r
    }),
    .i_framer_test   ({
      g_lane[3].u_lane_framer.test_r,
      g_lane[2].u_lane_framer.test_r,
      g_lane[1].u_lane_framer.test_r,
      g_lane[0].u_lane_framer.test_r
    }),
    .i_framer_shown  ({
      g_lane[3].u_lane_framer.shown_r,
      g_lane[2].u_lane_framer.shown_r,
      g_lane[1].u_lane_framer.shown_r,
      g_lane[0].u_lane_framer.shown_r
    }),
    .i_agg_valid     (u_lane_distributor.i_agg_valid),
    .i_agg_data      (u_lane_distributor.i_agg_data),
    .i_agg_ctrl      (u_lane_distributor.i_agg_ctrl),
    .i_agg_pop       (u_lane_distributor.o_agg_pop),
    .i_agg_cut_owed  (u_lane_distributor.i_agg_cut_owed),
    .i_agg_take      (u_lane_distributor.o_agg_take),
    .i_agg_chip_id   (u_lane_distributor.o_agg_chip_id),
    .i_index_a       ('0),
    .i_index_b       ('0),
    .i_agg_watch     (1'b0)
);
`endif
