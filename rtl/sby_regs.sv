// Configuration and status registers with triplicated configuration.
module sby_regs
  import sby_pkg::*;
(
    input  logic                                              i_clk,
    input  logic                                              i_rst_n,
    input  logic                                              i_wr,
    input  logic                                              i_rd,
    input  logic          [ REG_ADDR_W-1:0]                   i_addr,
    input  logic          [ REG_DATA_W-1:0]                   i_wdata,
    output sby_cfg_t                                          o_cfg,
    output sby_link_cfg_t                                     o_link,
    output logic                                              o_link_inject,
    input  logic                                              i_trig_accepted,
    input  logic          [            1:0]                   i_trig_refused,
    input  logic          [ NUM_GROUPS-1:0]                   i_eoc_overflow,
    input  logic          [ NUM_GROUPS-1:0][             2:0] i_col_timeouts,
    input  logic          [ NUM_GROUPS-1:0][COL_ERRORS_W-1:0] i_col_errors,
    input  logic                                              i_hit_limit_trunc,
    input  logic                                              i_cmd_error,
    input  logic          [SEU_COUNT_W-1:0]                   i_trig_seu,
    input  logic                                              i_ts_disagree,
    input  logic                                              i_status_any,
    input  logic          [IN_FLIGHT_W-1:0]                   i_in_flight,
    input  logic                                              i_cmd_locked,
    input  logic          [       TS_W-1:0]                   i_timestamp,
    // SELF-TRIGGERED MODE
    output sby_st_cfg_t                                       o_st_cfg,
    output logic                                              o_st_written,
    // TOT HISTOGRAM
    output logic                                              o_hist_enable,
    output logic          [   REGION_W-1:0]                   o_hist_first,
    output logic                                              o_hist_clear,
    output logic                                              o_hist_rd,
    output logic          [ HIST_SEL_W-1:0]                   o_hist_rd_sel,
    input  logic          [ HIST_CNT_W-1:0]                   i_hist_rd_data,
    input  logic                                              i_hist_count,
    input  logic                                              i_hist_saturated,
    input  logic                                              i_hist_walk_start,
    input  logic                                              i_hist_busy,
    output logic                                              o_hist_clk_req,
    // AGGREGATION INPUTS
    output logic          [    NUM_AGG-1:0]                   o_agg_enable,
    input  logic          [    NUM_AGG-1:0]                   i_agg_forwarded,
    input  logic          [    NUM_AGG-1:0]                   i_agg_dropped,
    input  logic          [    NUM_AGG-1:0]                   i_agg_errors,
    // READ-BACK
    output logic                                              o_rb_valid,
    output sby_readback_t                                     o_rb,
    input  logic                                              i_rb_full,
    output logic                                              o_clk_req
);

  localparam int unsigned FORMAT_W = FORMAT_TIMESTAMP_BIT + 1;  // enables, chip ID, timestamp
  localparam int unsigned TIMEOUT_W = 8;
  localparam int unsigned PERIOD_W = 8;
  localparam int unsigned ST_CTRL_W = NUM_GROUPS + 1;  // GROUPS above ENABLE
  localparam int unsigned CNT_W = REG_DATA_W;
  localparam logic [CNT_W-1:0] CNT_MAX = '1;

  // Configuration registers, one TMR register each
  localparam int unsigned CFG_FORMAT = 0;
  localparam int unsigned CFG_LANES = 1;
  localparam int unsigned CFG_EPS = 2;
  localparam int unsigned CFG_HIT_LIMIT = 3;
  localparam int unsigned CFG_TIMEOUT = 4;
  localparam int unsigned CFG_WATERMARK = 5;
  localparam int unsigned CFG_PERIOD = 6;
  localparam int unsigned CFG_POWER = 7;
  localparam int unsigned CFG_LINK_TEST = 8;
  localparam int unsigned CFG_LINK_WORD = 9;
  localparam int unsigned CFG_HIST_CTRL = 10;
  localparam int unsigned CFG_HIST_FIRST = 11;
  localparam int unsigned CFG_HIST_ADDR = 12;
  localparam int unsigned CFG_SELF_TRIG = 13;
  localparam int unsigned CFG_ST_DELAY = 14;
  localparam int unsigned CFG_ST_DEAD = 15;
  localparam int unsigned CFG_AGG_CTRL = 16;
  localparam int unsigned NUM_CFG = 17;

  logic [NUM_CFG-1:0] cfg_we;
  logic [NUM_CFG-1:0] cfg_disagree;

  logic [FORMAT_W-1:0] format_wd, format_q;
  logic [LANE_CODE_W-1:0] lanes_wd, lanes_q;
  logic [EPS_W-1:0] eps_wd, eps_q;
  logic [HIT_LIMIT_W-1:0] hit_limit_wd, hit_limit_q;
  logic [TIMEOUT_W-1:0] timeout_wd, timeout_q;
  logic [EOC_FREE_W-1:0] watermark_wd, watermark_q;
  logic [PERIOD_W-1:0] period_wd, period_q;
  logic power_wd, power_q;
  logic [LINK_CODE_W-1:0] link_code_wd, link_code_q;
  logic [LINK_WORD_W-1:0] link_word_wd, link_word_q;
  logic link_inject_r;
  logic link_inject_nxt;
  logic hist_enable_wd, hist_enable_q;
  logic [REGION_W-1:0] hist_first_wd, hist_first_q;
  logic [HIST_SEL_W-1:0] hist_addr_wd, hist_addr_q;
  logic hist_clear_r;
  logic hist_clear_nxt;
  logic [ST_CTRL_W-1:0] st_ctrl_wd, st_ctrl_q;
  logic [ST_DELAY_W-1:0] st_delay_wd, st_delay_q;
  logic [ST_DEAD_W-1:0] st_dead_wd, st_dead_q;
  logic st_written_r;
  logic st_written_nxt;
  logic [NUM_AGG-1:0] agg_ctrl_wd, agg_ctrl_q;

  logic [REG_DATA_W-1:0] count_rd_data;
  logic rb_drop;

  logic [CNT_W-1:0] hist_regions_r;
  logic [CNT_W-1:0] hist_regions_nxt;
  logic hist_saturated_r;  // sticky until the walk of a clear
  logic hist_saturated_nxt;

  logic [REG_DATA_W-1:0] rd_data;
  logic rd_take;  // a read that gets a read-back block
  logic rd_plain;  // such a read of any address but HIST_DATA
  logic hist_rd;
  logic hist_rd_r;  // HIST_DATA read waiting for the histogram's data
  logic rb_valid_r;
  logic rb_valid_nxt;
  sby_readback_t rb_r;

  // WRITE DECODE AND CLAMPING
  // Numeric fields compare the whole 16-bit word, so a value above the field
  // width is clamped rather than truncated.
  always_comb begin
    cfg_we = '0;
    cfg_we[CFG_FORMAT] = i_wr && (i_addr == REG_FORMAT);
    cfg_we[CFG_LANES] = i_wr && (i_addr == REG_LANES);
    cfg_we[CFG_EPS] = i_wr && (i_addr == REG_EVENTS_PER_STREAM);
    cfg_we[CFG_HIT_LIMIT] = i_wr && (i_addr == REG_HIT_LIMIT);
    cfg_we[CFG_TIMEOUT] = i_wr && (i_addr == REG_COL_TIMEOUT);
    cfg_we[CFG_WATERMARK] = i_wr && (i_addr == REG_EOC_WATERMARK);
    cfg_we[CFG_PERIOD] = i_wr && (i_addr == REG_SERVICE_PERIOD);
    cfg_we[CFG_POWER] = i_wr && (i_addr == REG_POWER);
    cfg_we[CFG_LINK_TEST] = i_wr && (i_addr == REG_LINK_TEST);
    cfg_we[CFG_LINK_WORD] = i_wr && (i_addr == REG_LINK_WORD);
    cfg_we[CFG_HIST_CTRL] = i_wr && (i_addr == REG_HIST_CTRL);
    cfg_we[CFG_HIST_FIRST] = i_wr && (i_addr == REG_HIST_FIRST);
    cfg_we[CFG_HIST_ADDR] = (i_wr && (i_addr == REG_HIST_ADDR)) || hist_rd;
    cfg_we[CFG_SELF_TRIG] = i_wr && (i_addr == REG_SELF_TRIG);
    cfg_we[CFG_ST_DELAY] = i_wr && (i_addr == REG_SELF_TRIG_DELAY);
    cfg_we[CFG_ST_DEAD] = i_wr && (i_addr == REG_SELF_TRIG_DEAD);
    cfg_we[CFG_AGG_CTRL] = i_wr && (i_addr == REG_AGG_CTRL);

    format_wd = i_wdata[FORMAT_W-1:0];
    lanes_wd = (i_wdata >= REG_DATA_W'(LANES_4)) ? LANES_4 : i_wdata[LANE_CODE_W-1:0];
    hit_limit_wd = i_wdata;
    power_wd = i_wdata[0];
    link_code_wd = i_wdata[LINK_CODE_W-1:0];
    link_word_wd = i_wdata[LINK_WORD_W-1:0];
    hist_enable_wd = i_wdata[HIST_CTRL_ENABLE_BIT];
    st_ctrl_wd = {i_wdata[SELF_TRIG_GROUPS_LSB+:NUM_GROUPS], i_wdata[SELF_TRIG_ENABLE_BIT]};
    agg_ctrl_wd = i_wdata[NUM_AGG-1:0];

    if (i_wdata < REG_DATA_W'(1)) begin
      eps_wd = EPS_W'(1);
    end else if (i_wdata > REG_DATA_W'(MAX_EPS)) begin
      eps_wd = EPS_W'(MAX_EPS);
    end else begin
      eps_wd = i_wdata[EPS_W-1:0];
    end

    if (i_wdata < REG_DATA_W'(MIN_COL_TIMEOUT)) begin
      timeout_wd = TIMEOUT_W'(MIN_COL_TIMEOUT);
    end else if (i_wdata > REG_DATA_W'({TIMEOUT_W{1'b1}})) begin
      timeout_wd = '1;
    end else begin
      timeout_wd = i_wdata[TIMEOUT_W-1:0];
    end

    if (i_wdata > REG_DATA_W'(EOC_SLOTS)) begin
      watermark_wd = EOC_FREE_W'(EOC_SLOTS);
    end else begin
      watermark_wd = i_wdata[EOC_FREE_W-1:0];
    end

    if (i_wdata < REG_DATA_W'(1)) begin
      period_wd = PERIOD_W'(1);
    end else if (i_wdata > REG_DATA_W'({PERIOD_W{1'b1}})) begin
      period_wd = '1;
    end else begin
      period_wd = i_wdata[PERIOD_W-1:0];
    end

    if (i_wdata > REG_DATA_W'(HIST_FIRST_MAX)) begin
      hist_first_wd = REGION_W'(HIST_FIRST_MAX);
    end else begin
      hist_first_wd = i_wdata[REGION_W-1:0];
    end

    if (i_wdata < REG_DATA_W'(ST_DELAY_MIN)) begin
      st_delay_wd = ST_DELAY_W'(ST_DELAY_MIN);
    end else if (i_wdata > REG_DATA_W'(ST_DELAY_MAX)) begin
      st_delay_wd = ST_DELAY_W'(ST_DELAY_MAX);
    end else begin
      st_delay_wd = i_wdata[ST_DELAY_W-1:0];
    end

    if (i_wdata < REG_DATA_W'(ST_DEAD_MIN)) begin
      st_dead_wd = ST_DEAD_W'(ST_DEAD_MIN);
    end else if (i_wdata > REG_DATA_W'(ST_DEAD_MAX)) begin
      st_dead_wd = ST_DEAD_W'(ST_DEAD_MAX);
    end else begin
      st_dead_wd = i_wdata[ST_DEAD_W-1:0];
    end

    // A HIST_DATA read steps the address through the same write, and a read
    // never meets a write in one cycle.
    if (hist_rd) begin
      hist_addr_wd = hist_addr_q + HIST_SEL_W'(1);
    end else if (i_wdata > REG_DATA_W'({HIST_SEL_W{1'b1}})) begin
      hist_addr_wd = '1;
    end else begin
      hist_addr_wd = i_wdata[HIST_SEL_W-1:0];
    end
  end

  // CONFIGURATION
  sby_tmr_reg #(
      .WIDTH(FORMAT_W),
      .RESET(FORMAT_W'(RST_FORMAT))
  ) u_format (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_we      (cfg_we[CFG_FORMAT]),
      .i_wd      (format_wd),
      .o_q       (format_q),
      .o_disagree(cfg_disagree[CFG_FORMAT])
  );

  sby_tmr_reg #(
      .WIDTH(LANE_CODE_W),
      .RESET(LANE_CODE_W'(RST_LANES))
  ) u_lanes (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_we      (cfg_we[CFG_LANES]),
      .i_wd      (lanes_wd),
      .o_q       (lanes_q),
      .o_disagree(cfg_disagree[CFG_LANES])
  );

  sby_tmr_reg #(
      .WIDTH(EPS_W),
      .RESET(EPS_W'(RST_EVENTS_PER_STREAM))
  ) u_events_per_stream (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_we      (cfg_we[CFG_EPS]),
      .i_wd      (eps_wd),
      .o_q       (eps_q),
      .o_disagree(cfg_disagree[CFG_EPS])
  );

  sby_tmr_reg #(
      .WIDTH(HIT_LIMIT_W),
      .RESET(HIT_LIMIT_W'(RST_HIT_LIMIT))
  ) u_hit_limit (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_we      (cfg_we[CFG_HIT_LIMIT]),
      .i_wd      (hit_limit_wd),
      .o_q       (hit_limit_q),
      .o_disagree(cfg_disagree[CFG_HIT_LIMIT])
  );

  sby_tmr_reg #(
      .WIDTH(TIMEOUT_W),
      .RESET(TIMEOUT_W'(RST_COL_TIMEOUT))
  ) u_col_timeout (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_we      (cfg_we[CFG_TIMEOUT]),
      .i_wd      (timeout_wd),
      .o_q       (timeout_q),
      .o_disagree(cfg_disagree[CFG_TIMEOUT])
  );

  sby_tmr_reg #(
      .WIDTH(EOC_FREE_W),
      .RESET(EOC_FREE_W'(RST_EOC_WATERMARK))
  ) u_eoc_watermark (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_we      (cfg_we[CFG_WATERMARK]),
      .i_wd      (watermark_wd),
      .o_q       (watermark_q),
      .o_disagree(cfg_disagree[CFG_WATERMARK])
  );

  sby_tmr_reg #(
      .WIDTH(PERIOD_W),
      .RESET(PERIOD_W'(RST_SERVICE_PERIOD))
  ) u_service_period (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_we      (cfg_we[CFG_PERIOD]),
      .i_wd      (period_wd),
      .o_q       (period_q),
      .o_disagree(cfg_disagree[CFG_PERIOD])
  );

  sby_tmr_reg #(
      .WIDTH(1),
      .RESET(RST_POWER[0])
  ) u_power (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_we      (cfg_we[CFG_POWER]),
      .i_wd      (power_wd),
      .o_q       (power_q),
      .o_disagree(cfg_disagree[CFG_POWER])
  );

  sby_tmr_reg #(
      .WIDTH(LINK_CODE_W),
      .RESET(LINK_CODE_W'(RST_LINK_TEST))
  ) u_link_test (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_we      (cfg_we[CFG_LINK_TEST]),
      .i_wd      (link_code_wd),
      .o_q       (link_code_q),
      .o_disagree(cfg_disagree[CFG_LINK_TEST])
  );

  sby_tmr_reg #(
      .WIDTH(LINK_WORD_W),
      .RESET(LINK_WORD_W'(RST_LINK_WORD))
  ) u_link_word (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_we      (cfg_we[CFG_LINK_WORD]),
      .i_wd      (link_word_wd),
      .o_q       (link_word_q),
      .o_disagree(cfg_disagree[CFG_LINK_WORD])
  );

  sby_tmr_reg #(
      .WIDTH(1),
      .RESET(RST_HIST_CTRL[HIST_CTRL_ENABLE_BIT])
  ) u_hist_ctrl (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_we      (cfg_we[CFG_HIST_CTRL]),
      .i_wd      (hist_enable_wd),
      .o_q       (hist_enable_q),
      .o_disagree(cfg_disagree[CFG_HIST_CTRL])
  );

  sby_tmr_reg #(
      .WIDTH(REGION_W),
      .RESET(REGION_W'(RST_HIST_FIRST))
  ) u_hist_first (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_we      (cfg_we[CFG_HIST_FIRST]),
      .i_wd      (hist_first_wd),
      .o_q       (hist_first_q),
      .o_disagree(cfg_disagree[CFG_HIST_FIRST])
  );

  sby_tmr_reg #(
      .WIDTH(HIST_SEL_W),
      .RESET(HIST_SEL_W'(RST_HIST_ADDR))
  ) u_hist_addr (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_we      (cfg_we[CFG_HIST_ADDR]),
      .i_wd      (hist_addr_wd),
      .o_q       (hist_addr_q),
      .o_disagree(cfg_disagree[CFG_HIST_ADDR])
  );

  sby_tmr_reg #(
      .WIDTH(ST_CTRL_W),
      .RESET({RST_SELF_TRIG[SELF_TRIG_GROUPS_LSB+:NUM_GROUPS], RST_SELF_TRIG[SELF_TRIG_ENABLE_BIT]})
  ) u_self_trig (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_we      (cfg_we[CFG_SELF_TRIG]),
      .i_wd      (st_ctrl_wd),
      .o_q       (st_ctrl_q),
      .o_disagree(cfg_disagree[CFG_SELF_TRIG])
  );

  sby_tmr_reg #(
      .WIDTH(ST_DELAY_W),
      .RESET(ST_DELAY_W'(RST_SELF_TRIG_DELAY))
  ) u_self_trig_delay (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_we      (cfg_we[CFG_ST_DELAY]),
      .i_wd      (st_delay_wd),
      .o_q       (st_delay_q),
      .o_disagree(cfg_disagree[CFG_ST_DELAY])
  );

  sby_tmr_reg #(
      .WIDTH(ST_DEAD_W),
      .RESET(ST_DEAD_W'(RST_SELF_TRIG_DEAD))
  ) u_self_trig_dead (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_we      (cfg_we[CFG_ST_DEAD]),
      .i_wd      (st_dead_wd),
      .o_q       (st_dead_q),
      .o_disagree(cfg_disagree[CFG_ST_DEAD])
  );

  sby_tmr_reg #(
      .WIDTH(NUM_AGG),
      .RESET(RST_AGG_CTRL[NUM_AGG-1:0])
  ) u_agg_ctrl (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_we      (cfg_we[CFG_AGG_CTRL]),
      .i_wd      (agg_ctrl_wd),
      .o_q       (agg_ctrl_q),
      .o_disagree(cfg_disagree[CFG_AGG_CTRL])
  );

  always_comb begin
    o_cfg                   = '0;
    o_cfg.fmt               = sby_fmt_t'({lanes_q, format_q[FORMAT_TIMESTAMP_BIT-1:0]});
    o_cfg.fmt.ts_en         = format_q[FORMAT_TIMESTAMP_BIT];
    o_cfg.events_per_stream = eps_q;
    o_cfg.hit_limit         = hit_limit_q;
    o_cfg.col_timeout       = timeout_q;
    o_cfg.eoc_watermark     = watermark_q;
    o_cfg.service_period    = period_q;
    o_cfg.gate_en           = power_q;
  end

  assign o_link.code = link_code_q;
  assign o_link.word = link_word_q;

  always_comb begin
    o_st_cfg        = '0;
    o_st_cfg.enable = st_ctrl_q[0];
    o_st_cfg.groups = st_ctrl_q[ST_CTRL_W-1:1];
    o_st_cfg.delay  = st_delay_q;
    o_st_cfg.dead   = st_dead_q;
  end

  assign o_agg_enable = agg_ctrl_q;

  // INJECTION STROBE
  // INJECT is an action and is not stored. It counts only on a write that
  // keeps a running code, and is high in the first cycle of the written value.
  assign link_inject_nxt = cfg_we[CFG_LINK_TEST] && i_wdata[LINK_INJECT_BIT] &&
      (link_code_wd == link_code_q) && (link_code_q != LINK_OFF);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      link_inject_r <= 1'b0;
    end else begin
      link_inject_r <= link_inject_nxt;
    end
  end

  assign o_link_inject  = link_inject_r;

  // HISTOGRAM CLEAR STROBE
  // CLEAR is an action like INJECT, high in the first cycle of the written value.
  assign hist_clear_nxt = cfg_we[CFG_HIST_CTRL] && i_wdata[HIST_CTRL_CLEAR_BIT];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hist_clear_r <= 1'b0;
    end else begin
      hist_clear_r <= hist_clear_nxt;
    end
  end

  assign o_hist_enable  = hist_enable_q;
  assign o_hist_first   = hist_first_q;
  assign o_hist_clear   = hist_clear_r;

  // SELF-TRIGGER WRITE STROBE
  // High in the first cycle of the written value. The self-trigger unit
  // clears its pending candidates on it and the strobe wakes its branch.
  assign st_written_nxt = cfg_we[CFG_SELF_TRIG] || cfg_we[CFG_ST_DELAY] || cfg_we[CFG_ST_DEAD];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      st_written_r <= 1'b0;
    end else begin
      st_written_r <= st_written_nxt;
    end
  end

  assign o_st_written = st_written_r;

  // COUNTERS
  // The timestamp counter's disagreement comes through the status capture,
  // like the other events counted here.
  sby_regs_counters #(
      .NUM_TMR(NUM_CFG + 1)
  ) u_counters (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_wr             (i_wr),
      .i_addr           (i_addr),
      .i_trig_accepted  (i_trig_accepted),
      .i_trig_refused   (i_trig_refused),
      .i_eoc_overflow   (i_eoc_overflow),
      .i_col_timeouts   (i_col_timeouts),
      .i_col_errors     (i_col_errors),
      .i_hit_limit_trunc(i_hit_limit_trunc),
      .i_cmd_error      (i_cmd_error),
      .i_trig_seu       (i_trig_seu),
      .i_tmr_disagree   ({i_ts_disagree, cfg_disagree}),
      .i_rb_drop        (rb_drop),
      .i_agg_forwarded  (i_agg_forwarded),
      .i_agg_dropped    (i_agg_dropped),
      .i_agg_errors     (i_agg_errors),
      .o_rd_data        (count_rd_data)
  );

  assign rb_drop = i_rd && i_rb_full;

  // HISTOGRAM STATUS
  // The walk of a clear erases the regions counted so far, so it clears both
  // like a write and wins over a region counted in its first cycle.
  always_comb begin
    hist_regions_nxt = hist_regions_r;
    if ((i_wr && (i_addr == REG_HIST_REGIONS)) || i_hist_walk_start) begin
      hist_regions_nxt = '0;
    end else if (i_hist_count && (hist_regions_r != CNT_MAX)) begin
      hist_regions_nxt = hist_regions_r + CNT_W'(1);
    end

    hist_saturated_nxt = hist_saturated_r;
    if (i_hist_walk_start) begin
      hist_saturated_nxt = 1'b0;
    end else if (i_hist_saturated) begin
      hist_saturated_nxt = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hist_regions_r   <= '0;
      hist_saturated_r <= 1'b0;
    end else begin
      hist_regions_r   <= hist_regions_nxt;
      hist_saturated_r <= hist_saturated_nxt;
    end
  end

  // READ MUX
  always_comb begin
    rd_data = '0;
    unique case (i_addr)
      REG_FORMAT:               rd_data = REG_DATA_W'(format_q);
      REG_LANES:                rd_data = REG_DATA_W'(lanes_q);
      REG_EVENTS_PER_STREAM:    rd_data = REG_DATA_W'(eps_q);
      REG_HIT_LIMIT:            rd_data = hit_limit_q;
      REG_COL_TIMEOUT:          rd_data = REG_DATA_W'(timeout_q);
      REG_EOC_WATERMARK:        rd_data = REG_DATA_W'(watermark_q);
      REG_SERVICE_PERIOD:       rd_data = REG_DATA_W'(period_q);
      REG_POWER:                rd_data = REG_DATA_W'(power_q);
      REG_LINK_TEST:            rd_data = REG_DATA_W'(link_code_q);
      REG_LINK_WORD:            rd_data = link_word_q;
      REG_HIST_CTRL:            rd_data = REG_DATA_W'(hist_enable_q);
      REG_HIST_FIRST:           rd_data = REG_DATA_W'(hist_first_q);
      REG_HIST_ADDR:            rd_data = REG_DATA_W'(hist_addr_q);
      REG_TRIG_ACCEPTED:        rd_data = count_rd_data;
      REG_TRIG_REFUSED:         rd_data = count_rd_data;
      REG_EOC_OVERFLOW:         rd_data = count_rd_data;
      REG_COL_TIMEOUTS:         rd_data = count_rd_data;
      REG_COL_ERRORS:           rd_data = count_rd_data;
      REG_HIT_LIMIT_TRUNC:      rd_data = count_rd_data;
      REG_CMD_ERRORS:           rd_data = count_rd_data;
      REG_SEU_CORRECTED:        rd_data = count_rd_data;
      REG_READBACK_DROPPED:     rd_data = count_rd_data;
      REG_IN_FLIGHT:            rd_data = REG_DATA_W'(i_in_flight);
      REG_CHIP_STATUS:          rd_data = REG_DATA_W'(i_cmd_locked);
      REG_HIST_STATUS: begin
        rd_data[HIST_STATUS_BUSY_BIT] = i_hist_busy;
        rd_data[HIST_STATUS_SATURATED_BIT] = hist_saturated_r;
      end
      REG_HIST_REGIONS:         rd_data = hist_regions_r;
      REG_CHIP_ID_CODE:         rd_data = CHIP_ID_CODE;
      REG_SELF_TRIG: begin
        rd_data[SELF_TRIG_ENABLE_BIT] = o_st_cfg.enable;
        rd_data[SELF_TRIG_GROUPS_LSB+:NUM_GROUPS] = o_st_cfg.groups;
      end
      REG_SELF_TRIG_DELAY:      rd_data = REG_DATA_W'(st_delay_q);
      REG_SELF_TRIG_DEAD:       rd_data = REG_DATA_W'(st_dead_q);
      REG_TIMESTAMP:            rd_data = i_timestamp;
      REG_AGG_CTRL:             rd_data = REG_DATA_W'(agg_ctrl_q);
      REG_AGG_FORWARDED:        rd_data = count_rd_data;
      REG_AGG_FORWARDED + 8'd1: rd_data = count_rd_data;
      REG_AGG_FORWARDED + 8'd2: rd_data = count_rd_data;
      REG_AGG_DROPPED:          rd_data = count_rd_data;
      REG_AGG_DROPPED + 8'd1:   rd_data = count_rd_data;
      REG_AGG_DROPPED + 8'd2:   rd_data = count_rd_data;
      REG_AGG_ERRORS:           rd_data = count_rd_data;
      REG_AGG_ERRORS + 8'd1:    rd_data = count_rd_data;
      REG_AGG_ERRORS + 8'd2:    rd_data = count_rd_data;
      default:                  rd_data = '0;
    endcase
  end

  // READ-BACK
  // A HIST_DATA read takes the histogram's port in its sampling cycle, and
  // its block is completed one edge later from the counter read out. Reads
  // are at least three cycles apart, so the block register is free by then.
  assign rd_take = i_rd && !i_rb_full;
  assign rd_plain = rd_take && (i_addr != REG_HIST_DATA);
  assign hist_rd = rd_take && (i_addr == REG_HIST_DATA);
  assign rb_valid_nxt = rd_plain || hist_rd_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hist_rd_r  <= 1'b0;
      rb_valid_r <= 1'b0;
      rb_r       <= '0;
    end else begin
      hist_rd_r  <= hist_rd;
      rb_valid_r <= rb_valid_nxt;
      if (rd_take) begin
        rb_r.addr     <= i_addr;
        rb_r.hist_sel <= hist_rd ? hist_addr_q : '0;
      end
      if (rd_plain) begin
        rb_r.data <= rd_data;
      end else if (hist_rd_r) begin
        rb_r.data <= REG_DATA_W'(i_hist_rd_data);
      end
    end
  end

  assign o_rb_valid = rb_valid_r;
  assign o_rb = rb_r;
  assign o_hist_rd = hist_rd;
  assign o_hist_rd_sel = hist_addr_q;

  // The histogram's branch is requested by the read decode before the queue's
  // fullness is known, so its request does not wait for the distributor.
  assign o_hist_clk_req = i_rd && (i_addr == REG_HIST_DATA);

  // CLOCK REQUEST
  // Every term is a flop here or in the unit that drives it, so no late
  // event logic of another unit reaches the clock gate.
  assign o_clk_req = i_wr || i_rd || rb_valid_r || hist_rd_r || link_inject_r || hist_clear_r ||
      st_written_r || i_status_any || i_hist_count || i_hist_saturated || i_hist_walk_start ||
      (cfg_disagree != '0);

  // ASSERTIONS
`ifndef SYNTHESIS
  a_rb_one_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rb_valid |=> !o_rb_valid);
  a_rd_wr_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_rd && i_wr));
  a_rb_follows_rd :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rd_plain |=> o_rb_valid && o_rb.addr == $past(
      i_addr
  ) && o_rb.hist_sel == '0);
  a_hist_rb :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_hist_rd |=> !o_rb_valid ##1 o_rb_valid && o_rb.addr == REG_HIST_DATA &&
        o_rb.hist_sel == $past(
      o_hist_rd_sel, 2
  ) && o_rb.data == REG_DATA_W'($past(
      i_hist_rd_data
  )));
  a_hist_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_hist_rd |=> o_hist_rd_sel == $past(
      o_hist_rd_sel
  ) + HIST_SEL_W'(1));
  a_hist_rd_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_hist_rd |-> o_hist_clk_req);
  a_hist_clear_one_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_hist_clear |=> !o_hist_clear);
  a_clear_after_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_hist_clear |-> $past(
      cfg_we[CFG_HIST_CTRL] && i_wdata[HIST_CTRL_CLEAR_BIT]
  ));
  a_inject_one_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_link_inject |=> !o_link_inject);
  a_inject_not_off :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_link_inject |-> o_link.code != LINK_OFF);
  a_format_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    lanes_q != 2'd3 && eps_q >= EPS_W'(1) && eps_q <= EPS_W'(MAX_EPS) &&
        timeout_q >= TIMEOUT_W'(MIN_COL_TIMEOUT) && watermark_q <= EOC_FREE_W'(EOC_SLOTS) &&
        period_q != '0 && hist_first_q <= REGION_W'(HIST_FIRST_MAX) &&
        st_delay_q >= ST_DELAY_W'(ST_DELAY_MIN) && st_dead_q >= ST_DEAD_W'(ST_DEAD_MIN));
  a_st_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_st_written == $past(
      i_wr && (i_addr inside {REG_SELF_TRIG, REG_SELF_TRIG_DELAY, REG_SELF_TRIG_DEAD})
  ));
  a_st_written_one_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_st_written |=> !o_st_written);
  a_gated_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !o_clk_req |-> !i_wr && !rb_drop && cfg_we == '0 && cfg_disagree == '0 &&
        !i_trig_accepted && i_trig_refused == '0 && i_eoc_overflow == '0 &&
        i_col_timeouts == '0 && i_col_errors == '0 && !i_hit_limit_trunc && !i_cmd_error &&
        i_trig_seu == '0 && !i_ts_disagree && i_agg_forwarded == '0 && i_agg_dropped == '0 &&
        i_agg_errors == '0 && link_inject_nxt == link_inject_r &&
        hist_clear_nxt == hist_clear_r && st_written_nxt == st_written_r &&
        hist_regions_nxt == hist_regions_r && hist_saturated_nxt == hist_saturated_r &&
        rb_valid_nxt == rb_valid_r && hist_rd == hist_rd_r);
`endif

endmodule
