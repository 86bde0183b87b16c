// ToT histogram checker in every top-level test.
`ifndef SBY_NETLIST
// The checker watches row 0, bin 0, the counter that a scan with HIST_FIRST
// set to one of its regions fills first. It runs on the histogram's branch
// clock, so it sees the unit's own cycles. That counter sits in the low bits
// of the first macro's row 0.
bind sby_tot_hist fv_tot_hist_check #(
    .ROWS (ROWS),
    .CNT_W(CNT_W)
) u_tot_hist_check (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_enable       (i_enable),
    .i_first        (i_first),
    .i_clear        (i_clear),
    .i_valid        (i_valid),
    .i_beat         (i_beat),
    .i_ready        (o_ready),
    .i_rd           (i_rd),
    .i_rd_sel       (i_rd_sel),
    .i_rd_data      (o_rd_data),
    .i_count        (o_count),
    .i_saturated    (o_saturated),
    .i_walk_start   (o_walk_start),
    .i_busy         (o_busy),
    .i_clk_req      (o_clk_req),
    .i_watch_row    ('0),
    .i_watch_bin    ('0),
    .i_queue_region (queue_region_r),
    .i_queue_pending(queue_pending_r),
    .i_queue_head   (queue_head_r),
    .i_queue_count  (queue_count_r),
    .i_read_flight  (read_flight_r),
    .i_add_valid    (add_valid_r),
    .i_add_row      (add_row_r),
    .i_add_inc      (add_inc_r),
    .i_sram_counts  (sram_counts),
    .i_read_counts  (read_counts_r),
    .i_write_pending(write_pending_r),
    .i_last_valid   (last_valid_r),
    .i_last_row     (last_row_r),
    .i_last_counts  (last_counts_r),
    .i_walk         (walk_r),
    .i_walk_row     (walk_row_r),
    .i_clear_pending(clear_pending_r),
    .i_array_count  (u_sram.g_macro[0].u_macro.array[0][CNT_W-1:0])
);
`endif
