// ToT histogram checker in every top-level test.
`ifndef SBY_NETLIST
// The checker watches row 0, bin 0, the counter that a scan with HIST_FIRST
// set to one of its regions fills first. It runs on the histogram's branch
// clock, so it sees the unit's own cycles.
bind sby_tot_hist fv_tot_hist_check #(
    .ROWS (ROWS),
    .CNT_W(CNT_W)
) u_tot_hist_check (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_enable    (i_enable),
    .i_first     (i_first),
    .i_clear     (i_clear),
    .i_valid     (i_valid),
    .i_beat      (i_beat),
    .i_ready     (o_ready),
    .i_rd        (i_rd),
    .i_rd_sel    (i_rd_sel),
    .i_rd_data   (o_rd_data),
    .i_count     (o_count),
    .i_saturated (o_saturated),
    .i_walk_start(o_walk_start),
    .i_busy      (o_busy),
    .i_clk_req   (o_clk_req),
    .i_watch_row ('0),
    .i_watch_bin ('0)
);
`endif
