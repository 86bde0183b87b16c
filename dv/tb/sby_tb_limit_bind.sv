// Reference checkers of the hit-limit and mark stages in every event builder.
// The netlist testbench runs without them, as it does without the lane
// distributor checker, because it binds nothing into the synthesized units.
`ifndef SBY_NETLIST
bind sby_event_limit fv_limit_check u_limit_check (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_clear      (i_clear),
    .i_valid      (i_valid),
    .i_beat       (i_beat),
    .i_seg_last   (i_seg_last),
    .i_eps        (i_eps),
    .i_hit_limit  (i_hit_limit),
    .o_ready      (o_ready),
    .i_tag_rd_tag (i_tag_rd_tag),
    .i_tag_rd_ts  (i_tag_rd_ts),
    .o_valid      (o_valid),
    .o_beat       (o_beat),
    .o_seg_last   (o_seg_last),
    .o_limit_trunc(o_limit_trunc),
    .o_eps        (o_eps),
    .o_hit_limit  (o_hit_limit),
    .i_ready      (i_ready)
);

bind sby_event_mark fv_mark_check u_mark_check (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_clear          (i_clear),
    .i_valid          (i_valid),
    .i_beat           (i_beat),
    .i_seg_last       (i_seg_last),
    .i_limit_trunc    (i_limit_trunc),
    .o_ready          (o_ready),
    .o_valid          (o_valid),
    .o_beat           (o_beat),
    .i_ready          (i_ready),
    .o_retire_cnt     (o_retire_cnt),
    .o_hit_limit_trunc(o_hit_limit_trunc)
);
`endif
