// Sibuyan-ROC readout periphery: command port to four output lanes.
module sby_top
  import sby_pkg::*;
(
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    input  logic                                  i_test_mode,
    // COMMAND PORT
    input  logic   [           7:0]               i_cmd,
    // HIT-OR
    input  logic   [  NUM_CCOL-1:0]               i_hit_or,
    // MATRIX CONTROL
    output logic                                  o_mat_trig,
    output itagl_t                                o_mat_trig_itag,
    output logic                                  o_mat_clear,
    // COLUMN BUSES
    output logic   [NUM_GROUPS-1:0]               o_col_probe,
    output itagl_t [NUM_GROUPS-1:0]               o_col_probe_itag,
    output logic   [  NUM_CCOL-1:0]               o_col_read,
    output itagl_t [NUM_GROUPS-1:0]               o_col_read_itag,
    output logic   [  NUM_CCOL-1:0]               o_col_abort,
    output itagl_t [NUM_GROUPS-1:0]               o_col_abort_itag,
    input  logic   [  NUM_CCOL-1:0]               i_col_stat_valid,
    input  logic   [  NUM_CCOL-1:0]               i_col_stat_hits,
    input  itagl_t [  NUM_CCOL-1:0]               i_col_stat_itag,
    input  logic   [  NUM_CCOL-1:0]               i_col_beat_valid,
    input  itagl_t [  NUM_CCOL-1:0]               i_col_beat_itag,
    input  logic   [  NUM_CCOL-1:0][  QROW_W-1:0] i_col_beat_qrow,
    input  logic   [  NUM_CCOL-1:0][HITMAP_W-1:0] i_col_beat_hitmap,
    input  logic   [  NUM_CCOL-1:0][  TOTS_W-1:0] i_col_beat_tot,
    input  logic   [  NUM_CCOL-1:0]               i_col_beat_last,
    // LANES
    output logic   [ NUM_LANES-1:0]               o_lane_valid,
    output logic   [ NUM_LANES-1:0][ BLOCK_W-1:0] o_lane_data,
    output logic   [ NUM_LANES-1:0]               o_lane_ctrl,
    input  logic   [ NUM_LANES-1:0]               i_lane_ready,
    output logic   [ NUM_LANES-1:0]               o_lane_pd,
    // AGGREGATION INPUTS
    input  logic   [   NUM_AGG-1:0]               i_agg_valid,
    input  logic   [   NUM_AGG-1:0][ BLOCK_W-1:0] i_agg_data,
    input  logic   [   NUM_AGG-1:0]               i_agg_ctrl
);

  // CLOCK BRANCHES
  logic [NUM_BRANCHES-1:0] clk_req;
  logic [NUM_BRANCHES-1:0] clk_en;
  logic [NUM_BRANCHES-1:0] gclk;

  // COMMANDS AND TRIGGERS
  logic trig_valid;
  logic [TAG_W-1:0] trig_tag;
  logic reg_wr;
  logic reg_rd;
  logic [REG_ADDR_W-1:0] reg_addr;
  logic [REG_DATA_W-1:0] reg_wdata;
  logic clear;
  logic cmd_locked;
  logic cmd_error;

  itagl_t alloc_ptr;
  itagl_t retire_ptr;
  logic [IN_FLIGHT_W-1:0] in_flight;
  logic [2:0] retire_cnt;
  logic [BEAT_SLOTS-1:0][ITAG_W-1:0] tag_rd_itag;
  logic [BEAT_SLOTS-1:0][TAG_W-1:0] tag_rd_tag;
  logic [BEAT_SLOTS-1:0][TS_W-1:0] tag_rd_ts;
  logic trig_accepted;
  logic [1:0] trig_refused;
  logic [SEU_COUNT_W-1:0] trig_seu;

  // SELF-TRIGGERED MODE
  sby_st_cfg_t st_cfg;
  logic st_written;
  logic st_valid;
  logic [TAG_W-1:0] st_tag;
  logic [TS_W-1:0] ts_count;
  logic [TS_W-1:0] event_ts;
  logic ts_disagree;

  // CAPTURED STATUS EVENTS
  logic status_trig_accepted;
  logic [1:0] status_trig_refused;
  logic [NUM_GROUPS-1:0] status_eoc_overflow;
  logic [NUM_GROUPS-1:0][2:0] status_col_timeouts;
  logic [NUM_GROUPS-1:0][COL_ERRORS_W-1:0] status_col_errors;
  logic status_hit_limit_trunc;
  logic status_cmd_error;
  logic [SEU_COUNT_W-1:0] status_trig_seu;
  logic status_ts_disagree;
  logic [NUM_AGG-1:0] status_agg_forwarded;
  logic [NUM_AGG-1:0] status_agg_dropped;
  logic [NUM_AGG-1:0] status_agg_errors;
  logic status_any;

  // CONFIGURATION AND READ-BACK
  sby_cfg_t cfg;
  sby_link_cfg_t link;
  logic link_inject;
  logic rb_valid;
  sby_readback_t rb;
  logic rb_full;

  // TOT HISTOGRAM
  logic hist_enable;
  logic [REGION_W-1:0] hist_first;
  logic hist_clear;
  logic hist_valid;
  logic hist_ready;
  logic hist_rd;
  logic [HIST_SEL_W-1:0] hist_rd_sel;
  logic [HIST_CNT_W-1:0] hist_rd_data;
  logic hist_count;
  logic hist_saturated;
  logic hist_walk_start;
  logic hist_busy;
  logic hist_clk_req;
  logic regs_hist_clk_req;

  // FRONT END
  logic [NUM_GROUPS-1:0] eoc_wr_valid;
  sby_eoc_wr_t [NUM_GROUPS-1:0] eoc_wr;
  logic [NUM_GROUPS-1:0][EOC_FREE_W-1:0] eoc_free;
  logic [NUM_GROUPS-1:0][EOC_VIEW-1:0] ent_valid;
  sby_entry_t [NUM_GROUPS-1:0][EOC_VIEW-1:0] ent;
  logic [NUM_GROUPS-1:0][POP_W-1:0] ent_pop;
  itagl_t [NUM_GROUPS-1:0] commit_ptr;
  logic [NUM_GROUPS-1:0] eoc_empty;
  logic [NUM_GROUPS-1:0] eoc_overflow;
  logic [NUM_GROUPS-1:0][2:0] col_timeouts;
  logic [NUM_GROUPS-1:0][COL_ERRORS_W-1:0] col_errors;

  // BACK END
  logic hit_limit_trunc;
  logic build_valid;
  logic build_ready;
  sby_beat_t build_beat;
  logic enc_valid;
  logic enc_ready;
  sby_beat_t enc_beat;
  logic pack_valid;
  logic pack_ready;
  sby_beat_t pack_beat;
  logic chunk_valid;
  logic chunk_ready;
  sby_chunk_t chunk;
  logic block_valid;
  logic block_ready;
  sby_block_t block;

  // SKID BUFFERS
  logic enc_skid_valid;
  logic enc_skid_ready;
  logic enc_in_valid;
  logic enc_in_ready;
  sby_beat_t enc_in_beat;
  logic asm_in_valid;
  logic asm_in_ready;
  sby_beat_t asm_in_beat;
  logic split_in_valid;
  logic split_in_ready;
  sby_chunk_t split_in_chunk;
  logic dist_in_valid;
  logic dist_in_ready;
  sby_block_t dist_in_block;

  // LANES
  logic [NUM_LANES-1:0] fr_valid;
  logic [NUM_LANES-1:0][BLOCK_W-1:0] fr_data;
  logic [NUM_LANES-1:0] fr_ctrl;
  logic [NUM_LANES-1:0] fr_ready;
  logic [NUM_LANES-1:0] fr_empty;
  logic [NUM_LANES-1:0] lane_pd;
  logic [NUM_LANES-1:0] fr_inject;

  // AGGREGATION INPUTS
  logic [NUM_AGG-1:0] agg_enable;
  logic agg_take;
  logic [CHIPID_W-1:0] agg_chip_id;
  logic [NUM_AGG-1:0] agg_valid;
  logic [NUM_AGG-1:0][BLOCK_W-1:0] agg_data;
  logic [NUM_AGG-1:0] agg_ctrl;
  logic [NUM_AGG-1:0] agg_pop;
  logic [NUM_AGG-1:0] agg_cut_owed;
  logic [NUM_AGG-1:0] agg_forwarded;
  logic [NUM_AGG-1:0] agg_dropped;
  logic [NUM_AGG-1:0] agg_errors;

  // COMMAND DECODER
  sby_cmd_decoder u_cmd_decoder (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_cmd       (i_cmd),
      .o_trig_valid(trig_valid),
      .o_trig_tag  (trig_tag),
      .o_reg_wr    (reg_wr),
      .o_reg_rd    (reg_rd),
      .o_reg_addr  (reg_addr),
      .o_reg_wdata (reg_wdata),
      .o_clear     (clear),
      .o_mat_clear (o_mat_clear),
      .o_locked    (cmd_locked),
      .o_cmd_error (cmd_error)
  );

  // SELF-TRIGGER
  sby_self_trigger u_self_trigger (
      .i_clk        (gclk[BR_SELF_TRIG]),
      .i_rst_n      (i_rst_n),
      .i_hit_or     (i_hit_or),
      .i_cfg        (st_cfg),
      .i_cfg_written(st_written),
      .o_trig_valid (st_valid),
      .o_trig_tag   (st_tag),
      .o_clk_req    (clk_req[BR_SELF_TRIG])
  );

  // TIMESTAMP COUNTER
  // On the free-running clock, so the count never stops while a branch is off.
  sby_timestamp u_timestamp (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_wr      (reg_wr),
      .i_addr    (reg_addr),
      .i_wdata   (reg_wdata),
      .i_delay   (st_cfg.delay),
      .o_count   (ts_count),
      .o_event_ts(event_ts),
      .o_disagree(ts_disagree)
  );

  // TRIGGER MANAGER
  sby_trigger_mgr u_trigger_mgr (
      .i_clk          (gclk[BR_TRIG_TABLE]),
      .i_rst_n        (i_rst_n),
      .i_trig_valid   (trig_valid),
      .i_trig_tag     (trig_tag),
      .i_st_valid     (st_valid),
      .i_st_tag       (st_tag),
      .i_st_enable    (st_cfg.enable),
      .i_ts           (event_ts),
      .i_retire_cnt   (retire_cnt),
      .i_tag_rd_itag  (tag_rd_itag),
      .o_tag_rd_tag   (tag_rd_tag),
      .o_tag_rd_ts    (tag_rd_ts),
      .o_alloc_ptr    (alloc_ptr),
      .o_retire_ptr   (retire_ptr),
      .o_in_flight    (in_flight),
      .o_mat_trig     (o_mat_trig),
      .o_mat_trig_itag(o_mat_trig_itag),
      .o_accepted     (trig_accepted),
      .o_refused      (trig_refused),
      .o_seu_corrected(trig_seu),
      .o_clk_req      (clk_req[BR_TRIG_TABLE])
  );

  // STATUS CAPTURE
  // On the free-running clock, so the registers request their branch from
  // these flops instead of from the late event logic of the other units.
  sby_status_capture u_status_capture (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_trig_accepted  (trig_accepted),
      .i_trig_refused   (trig_refused),
      .i_eoc_overflow   (eoc_overflow),
      .i_col_timeouts   (col_timeouts),
      .i_col_errors     (col_errors),
      .i_hit_limit_trunc(hit_limit_trunc),
      .i_cmd_error      (cmd_error),
      .i_trig_seu       (trig_seu),
      .i_ts_disagree    (ts_disagree),
      .i_agg_forwarded  (agg_forwarded),
      .i_agg_dropped    (agg_dropped),
      .i_agg_errors     (agg_errors),
      .o_trig_accepted  (status_trig_accepted),
      .o_trig_refused   (status_trig_refused),
      .o_eoc_overflow   (status_eoc_overflow),
      .o_col_timeouts   (status_col_timeouts),
      .o_col_errors     (status_col_errors),
      .o_hit_limit_trunc(status_hit_limit_trunc),
      .o_cmd_error      (status_cmd_error),
      .o_trig_seu       (status_trig_seu),
      .o_ts_disagree    (status_ts_disagree),
      .o_agg_forwarded  (status_agg_forwarded),
      .o_agg_dropped    (status_agg_dropped),
      .o_agg_errors     (status_agg_errors),
      .o_any            (status_any)
  );

  // REGISTERS
  sby_regs u_regs (
      .i_clk            (gclk[BR_REGS]),
      .i_rst_n          (i_rst_n),
      .i_wr             (reg_wr),
      .i_rd             (reg_rd),
      .i_addr           (reg_addr),
      .i_wdata          (reg_wdata),
      .o_cfg            (cfg),
      .o_link           (link),
      .o_link_inject    (link_inject),
      .i_trig_accepted  (status_trig_accepted),
      .i_trig_refused   (status_trig_refused),
      .i_eoc_overflow   (status_eoc_overflow),
      .i_col_timeouts   (status_col_timeouts),
      .i_col_errors     (status_col_errors),
      .i_hit_limit_trunc(status_hit_limit_trunc),
      .i_cmd_error      (status_cmd_error),
      .i_trig_seu       (status_trig_seu),
      .i_ts_disagree    (status_ts_disagree),
      .i_status_any     (status_any),
      .i_in_flight      (in_flight),
      .i_cmd_locked     (cmd_locked),
      .i_timestamp      (ts_count),
      .o_st_cfg         (st_cfg),
      .o_st_written     (st_written),
      .o_hist_enable    (hist_enable),
      .o_hist_first     (hist_first),
      .o_hist_clear     (hist_clear),
      .o_hist_rd        (hist_rd),
      .o_hist_rd_sel    (hist_rd_sel),
      .i_hist_rd_data   (hist_rd_data),
      .i_hist_count     (hist_count),
      .i_hist_saturated (hist_saturated),
      .i_hist_walk_start(hist_walk_start),
      .i_hist_busy      (hist_busy),
      .o_hist_clk_req   (regs_hist_clk_req),
      .o_agg_enable     (agg_enable),
      .i_agg_forwarded  (status_agg_forwarded),
      .i_agg_dropped    (status_agg_dropped),
      .i_agg_errors     (status_agg_errors),
      .o_rb_valid       (rb_valid),
      .o_rb             (rb),
      .i_rb_full        (rb_full),
      .o_clk_req        (clk_req[BR_REGS])
  );

  // COLUMN GROUPS
  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_group
    localparam int unsigned C0 = g * CCOL_PER_GROUP;

    sby_col_seq #(
        .GROUP(g)
    ) u_col_seq (
        .i_clk          (gclk[BR_SEQ+g]),
        .i_rst_n        (i_rst_n),
        .i_clear        (clear),
        .i_alloc_ptr    (alloc_ptr),
        .i_head_ptr     (retire_ptr),
        .i_cfg_timeout  (cfg.col_timeout),
        .i_cfg_watermark(cfg.eoc_watermark),
        .o_probe        (o_col_probe[g]),
        .o_probe_itag   (o_col_probe_itag[g]),
        .o_read         (o_col_read[C0+:CCOL_PER_GROUP]),
        .o_read_itag    (o_col_read_itag[g]),
        .o_abort        (o_col_abort[C0+:CCOL_PER_GROUP]),
        .o_abort_itag   (o_col_abort_itag[g]),
        .i_stat_valid   (i_col_stat_valid[C0+:CCOL_PER_GROUP]),
        .i_stat_hits    (i_col_stat_hits[C0+:CCOL_PER_GROUP]),
        .i_stat_itag    (i_col_stat_itag[C0+:CCOL_PER_GROUP]),
        .i_beat_valid   (i_col_beat_valid[C0+:CCOL_PER_GROUP]),
        .i_beat_itag    (i_col_beat_itag[C0+:CCOL_PER_GROUP]),
        .i_beat_qrow    (i_col_beat_qrow[C0+:CCOL_PER_GROUP]),
        .i_beat_hitmap  (i_col_beat_hitmap[C0+:CCOL_PER_GROUP]),
        .i_beat_tot     (i_col_beat_tot[C0+:CCOL_PER_GROUP]),
        .i_beat_last    (i_col_beat_last[C0+:CCOL_PER_GROUP]),
        .o_wr_valid     (eoc_wr_valid[g]),
        .o_wr           (eoc_wr[g]),
        .i_free_slots   (eoc_free[g]),
        .o_timeouts     (col_timeouts[g]),
        .o_errors       (col_errors[g]),
        .o_clk_req      (clk_req[BR_SEQ+g])
    );

    sby_eoc_buffer u_eoc_buffer (
        .i_clk       (gclk[BR_EOC+g]),
        .i_rst_n     (i_rst_n),
        .i_clear     (clear),
        .i_alloc_ptr (alloc_ptr),
        .i_wr_valid  (eoc_wr_valid[g]),
        .i_wr        (eoc_wr[g]),
        .o_free_slots(eoc_free[g]),
        .o_ent_valid (ent_valid[g]),
        .o_ent       (ent[g]),
        .i_pop       (ent_pop[g]),
        .o_commit_ptr(commit_ptr[g]),
        .o_empty     (eoc_empty[g]),
        .o_overflow  (eoc_overflow[g]),
        .o_clk_req   (clk_req[BR_EOC+g])
    );
  end

  // EVENT BUILDER
  sby_event_builder u_event_builder (
      .i_clk            (gclk[BR_BUILDER]),
      .i_rst_n          (i_rst_n),
      .i_clear          (clear),
      .i_alloc_ptr      (alloc_ptr),
      .i_retire_ptr     (retire_ptr),
      .i_cfg            (cfg),
      .i_ent_valid      (ent_valid),
      .i_ent            (ent),
      .o_pop            (ent_pop),
      .i_commit_ptr     (commit_ptr),
      .i_eoc_empty      (eoc_empty),
      .o_tag_rd_itag    (tag_rd_itag),
      .i_tag_rd_tag     (tag_rd_tag),
      .i_tag_rd_ts      (tag_rd_ts),
      .o_retire_cnt     (retire_cnt),
      .o_hit_limit_trunc(hit_limit_trunc),
      .o_valid          (build_valid),
      .o_beat           (build_beat),
      .i_ready          (build_ready),
      .o_clk_req        (clk_req[BR_BUILDER])
  );

  // BUILDER OUTPUT FORK
  // While ENABLE is set a beat goes to the encoder and the histogram together
  // or waits, so each side sees a valid only when the other is ready.
  assign build_ready = enc_skid_ready & (hist_ready | ~hist_enable);
  assign enc_skid_valid = build_valid & (hist_ready | ~hist_enable);
  assign hist_valid = build_valid & enc_skid_ready & hist_enable;

  // TOT HISTOGRAM
  // The offered beat and the read decode join the branch's request, so the
  // first beat after ENABLE rises, a CLEAR and a read find the branch on.
  assign clk_req[BR_HIST] = hist_clk_req | (build_valid & hist_enable) | regs_hist_clk_req;

  sby_tot_hist u_tot_hist (
      .i_clk       (gclk[BR_HIST]),
      .i_rst_n     (i_rst_n),
      .i_enable    (hist_enable),
      .i_first     (hist_first),
      .i_clear     (hist_clear),
      .i_valid     (hist_valid),
      .i_beat      (build_beat),
      .o_ready     (hist_ready),
      .i_rd        (hist_rd),
      .i_rd_sel    (hist_rd_sel),
      .o_rd_data   (hist_rd_data),
      .o_count     (hist_count),
      .o_saturated (hist_saturated),
      .o_walk_start(hist_walk_start),
      .o_busy      (hist_busy),
      .o_clk_req   (hist_clk_req)
  );

  // HIT-MAP ENCODER
  // The encoder and the ToT packer share one branch.
  logic enc_clk_req;
  logic pack_clk_req;
  logic enc_skid_clk_req;

  assign clk_req[BR_ENCODE] = enc_clk_req | pack_clk_req | enc_skid_clk_req;

  sby_skid_buffer #(
      .T(sby_beat_t)
  ) u_enc_skid (
      .i_clk    (gclk[BR_ENCODE]),
      .i_rst_n  (i_rst_n),
      .i_valid  (enc_skid_valid),
      .i_data   (build_beat),
      .o_ready  (enc_skid_ready),
      .o_valid  (enc_in_valid),
      .o_data   (enc_in_beat),
      .i_ready  (enc_in_ready),
      .o_clk_req(enc_skid_clk_req)
  );

  sby_hitmap_encoder u_hitmap_encoder (
      .i_clk    (gclk[BR_ENCODE]),
      .i_rst_n  (i_rst_n),
      .i_valid  (enc_in_valid),
      .i_beat   (enc_in_beat),
      .o_ready  (enc_in_ready),
      .o_valid  (enc_valid),
      .o_beat   (enc_beat),
      .i_ready  (enc_ready),
      .o_clk_req(enc_clk_req)
  );

  // TOT PACKER
  sby_tot_packer u_tot_packer (
      .i_clk    (gclk[BR_ENCODE]),
      .i_rst_n  (i_rst_n),
      .i_valid  (enc_valid),
      .i_beat   (enc_beat),
      .o_ready  (enc_ready),
      .o_valid  (pack_valid),
      .o_beat   (pack_beat),
      .i_ready  (pack_ready),
      .o_clk_req(pack_clk_req)
  );

  // STREAM ASSEMBLER
  logic asm_clk_req;
  logic asm_skid_clk_req;

  assign clk_req[BR_ASSEMBLER] = asm_clk_req | asm_skid_clk_req;

  sby_skid_buffer #(
      .T(sby_beat_t)
  ) u_asm_skid (
      .i_clk    (gclk[BR_ASSEMBLER]),
      .i_rst_n  (i_rst_n),
      .i_valid  (pack_valid),
      .i_data   (pack_beat),
      .o_ready  (pack_ready),
      .o_valid  (asm_in_valid),
      .o_data   (asm_in_beat),
      .i_ready  (asm_in_ready),
      .o_clk_req(asm_skid_clk_req)
  );

  sby_stream_assembler u_stream_assembler (
      .i_clk    (gclk[BR_ASSEMBLER]),
      .i_rst_n  (i_rst_n),
      .i_valid  (asm_in_valid),
      .i_beat   (asm_in_beat),
      .o_ready  (asm_in_ready),
      .o_valid  (chunk_valid),
      .o_chunk  (chunk),
      .i_ready  (chunk_ready),
      .o_clk_req(asm_clk_req)
  );

  // BLOCK SPLITTER
  logic split_clk_req;
  logic split_skid_clk_req;

  assign clk_req[BR_SPLITTER] = split_clk_req | split_skid_clk_req;

  sby_skid_buffer #(
      .T(sby_chunk_t)
  ) u_split_skid (
      .i_clk    (gclk[BR_SPLITTER]),
      .i_rst_n  (i_rst_n),
      .i_valid  (chunk_valid),
      .i_data   (chunk),
      .o_ready  (chunk_ready),
      .o_valid  (split_in_valid),
      .o_data   (split_in_chunk),
      .i_ready  (split_in_ready),
      .o_clk_req(split_skid_clk_req)
  );

  sby_block_splitter u_block_splitter (
      .i_clk    (gclk[BR_SPLITTER]),
      .i_rst_n  (i_rst_n),
      .i_valid  (split_in_valid),
      .i_chunk  (split_in_chunk),
      .o_ready  (split_in_ready),
      .o_valid  (block_valid),
      .o_block  (block),
      .i_ready  (block_ready),
      .o_clk_req(split_clk_req)
  );

  // LANE DISTRIBUTOR
  logic dist_clk_req;
  logic dist_skid_clk_req;

  assign clk_req[BR_DISTRIB] = dist_clk_req | dist_skid_clk_req;

  sby_skid_buffer #(
      .T(sby_block_t)
  ) u_dist_skid (
      .i_clk    (gclk[BR_DISTRIB]),
      .i_rst_n  (i_rst_n),
      .i_valid  (block_valid),
      .i_data   (block),
      .o_ready  (block_ready),
      .o_valid  (dist_in_valid),
      .o_data   (dist_in_block),
      .i_ready  (dist_in_ready),
      .o_clk_req(dist_skid_clk_req)
  );

  sby_lane_distributor u_lane_distributor (
      .i_clk           (gclk[BR_DISTRIB]),
      .i_rst_n         (i_rst_n),
      .i_service_period(cfg.service_period),
      .i_lane_code     (cfg.fmt.lane_code),
      .i_link          (link),
      .i_link_inject   (link_inject),
      .i_valid         (dist_in_valid),
      .i_block         (dist_in_block),
      .o_ready         (dist_in_ready),
      .i_rb_valid      (rb_valid),
      .i_rb            (rb),
      .o_rb_full       (rb_full),
      .o_fr_valid      (fr_valid),
      .o_fr_data       (fr_data),
      .o_fr_ctrl       (fr_ctrl),
      .i_fr_ready      (fr_ready),
      .i_fr_empty      (fr_empty),
      .o_lane_pd       (lane_pd),
      .o_fr_inject     (fr_inject),
      .i_agg_valid     (agg_valid),
      .i_agg_data      (agg_data),
      .i_agg_ctrl      (agg_ctrl),
      .o_agg_pop       (agg_pop),
      .i_agg_cut_owed  (agg_cut_owed),
      .o_agg_take      (agg_take),
      .o_agg_chip_id   (agg_chip_id),
      .o_clk_req       (dist_clk_req)
  );

  // AGGREGATION INPUTS
  for (genvar n = 0; n < NUM_AGG; n++) begin : g_agg
    sby_agg_input #(
        .INPUT(n)
    ) u_agg_input (
        .i_port_clk    (gclk[BR_AGG_PORT+n]),
        .i_fifo_clk    (gclk[BR_AGG_FIFO+n]),
        .i_rst_n       (i_rst_n),
        .i_enable      (agg_enable[n]),
        .i_take        (agg_take),
        .i_chip_id     (agg_chip_id),
        .i_agg_valid   (i_agg_valid[n]),
        .i_agg_data    (i_agg_data[n]),
        .i_agg_ctrl    (i_agg_ctrl[n]),
        .o_valid       (agg_valid[n]),
        .o_data        (agg_data[n]),
        .o_ctrl        (agg_ctrl[n]),
        .i_pop         (agg_pop[n]),
        .o_cut_owed    (agg_cut_owed[n]),
        .o_forwarded   (agg_forwarded[n]),
        .o_dropped     (agg_dropped[n]),
        .o_error       (agg_errors[n]),
        .o_port_clk_req(clk_req[BR_AGG_PORT+n]),
        .o_fifo_clk_req(clk_req[BR_AGG_FIFO+n])
    );
  end

  // LANE FRAMERS
  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane
    sby_lane_framer u_lane_framer (
        .i_clk       (gclk[BR_FRAMER+l]),
        .i_rst_n     (i_rst_n),
        .i_valid     (fr_valid[l]),
        .i_data      (fr_data[l]),
        .i_ctrl      (fr_ctrl[l]),
        .o_ready     (fr_ready[l]),
        .i_pd        (lane_pd[l]),
        .o_empty     (fr_empty[l]),
        .o_lane_valid(o_lane_valid[l]),
        .o_lane_data (o_lane_data[l]),
        .o_lane_ctrl (o_lane_ctrl[l]),
        .i_lane_ready(i_lane_ready[l]),
        .i_inject    (fr_inject[l]),
        .o_clk_req   (clk_req[BR_FRAMER+l])
    );
  end

  assign o_lane_pd = lane_pd;

  // POWER CONTROLLER
  sby_power_ctrl u_power_ctrl (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_test_mode(i_test_mode),
      .i_gate_en  (cfg.gate_en),
      .i_req      (clk_req),
      .o_en       (clk_en),
      .o_gclk     (gclk)
  );

endmodule
