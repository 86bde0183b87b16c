// Status events of other units captured on the free-running clock for the registers.
module sby_status_capture
  import sby_pkg::*;
(
    input  logic                                     i_clk,
    input  logic                                     i_rst_n,
    input  logic                                     i_trig_accepted,
    input  logic [            1:0]                   i_trig_refused,
    input  logic [ NUM_GROUPS-1:0]                   i_eoc_overflow,
    input  logic [ NUM_GROUPS-1:0][             2:0] i_col_timeouts,
    input  logic [ NUM_GROUPS-1:0][COL_ERRORS_W-1:0] i_col_errors,
    input  logic                                     i_hit_limit_trunc,
    input  logic                                     i_cmd_error,
    input  logic [SEU_COUNT_W-1:0]                   i_trig_seu,
    input  logic                                     i_ts_disagree,
    input  logic [    NUM_AGG-1:0]                   i_agg_forwarded,
    input  logic [    NUM_AGG-1:0]                   i_agg_dropped,
    input  logic [    NUM_AGG-1:0]                   i_agg_errors,
    output logic                                     o_trig_accepted,
    output logic [            1:0]                   o_trig_refused,
    output logic [ NUM_GROUPS-1:0]                   o_eoc_overflow,
    output logic [ NUM_GROUPS-1:0][             2:0] o_col_timeouts,
    output logic [ NUM_GROUPS-1:0][COL_ERRORS_W-1:0] o_col_errors,
    output logic                                     o_hit_limit_trunc,
    output logic                                     o_cmd_error,
    output logic [SEU_COUNT_W-1:0]                   o_trig_seu,
    output logic                                     o_ts_disagree,
    output logic [    NUM_AGG-1:0]                   o_agg_forwarded,
    output logic [    NUM_AGG-1:0]                   o_agg_dropped,
    output logic [    NUM_AGG-1:0]                   o_agg_errors,
    output logic                                     o_any
);

  logic trig_accepted_r;
  logic [1:0] trig_refused_r;
  logic [NUM_GROUPS-1:0] eoc_overflow_r;
  logic [NUM_GROUPS-1:0][2:0] col_timeouts_r;
  logic [NUM_GROUPS-1:0][COL_ERRORS_W-1:0] col_errors_r;
  logic hit_limit_trunc_r;
  logic cmd_error_r;
  logic [SEU_COUNT_W-1:0] trig_seu_r;
  logic ts_disagree_r;  // timestamp counter repaired
  logic [NUM_AGG-1:0] agg_forwarded_r;
  logic [NUM_AGG-1:0] agg_dropped_r;
  logic [NUM_AGG-1:0] agg_errors_r;
  logic any_r;  // one of the captured events is nonzero
  logic any_nxt;

  // EVENTS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      trig_accepted_r   <= 1'b0;
      trig_refused_r    <= '0;
      eoc_overflow_r    <= '0;
      col_timeouts_r    <= '0;
      col_errors_r      <= '0;
      hit_limit_trunc_r <= 1'b0;
      cmd_error_r       <= 1'b0;
      trig_seu_r        <= '0;
      ts_disagree_r     <= 1'b0;
      agg_forwarded_r   <= '0;
      agg_dropped_r     <= '0;
      agg_errors_r      <= '0;
    end else begin
      trig_accepted_r   <= i_trig_accepted;
      trig_refused_r    <= i_trig_refused;
      eoc_overflow_r    <= i_eoc_overflow;
      col_timeouts_r    <= i_col_timeouts;
      col_errors_r      <= i_col_errors;
      hit_limit_trunc_r <= i_hit_limit_trunc;
      cmd_error_r       <= i_cmd_error;
      trig_seu_r        <= i_trig_seu;
      ts_disagree_r     <= i_ts_disagree;
      agg_forwarded_r   <= i_agg_forwarded;
      agg_dropped_r     <= i_agg_dropped;
      agg_errors_r      <= i_agg_errors;
    end
  end

  // ANY EVENT
  // The registers request their clock from this flop alone rather than from an
  // OR of every captured bit, which keeps their request short.
  assign any_nxt = i_trig_accepted || (i_trig_refused != '0) || (i_eoc_overflow != '0) ||
      (i_col_timeouts != '0) || (i_col_errors != '0) || i_hit_limit_trunc || i_cmd_error ||
      (i_trig_seu != '0) || i_ts_disagree || (i_agg_forwarded != '0) || (i_agg_dropped != '0) ||
      (i_agg_errors != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      any_r <= 1'b0;
    end else begin
      any_r <= any_nxt;
    end
  end

  assign o_trig_accepted   = trig_accepted_r;
  assign o_trig_refused    = trig_refused_r;
  assign o_eoc_overflow    = eoc_overflow_r;
  assign o_col_timeouts    = col_timeouts_r;
  assign o_col_errors      = col_errors_r;
  assign o_hit_limit_trunc = hit_limit_trunc_r;
  assign o_cmd_error       = cmd_error_r;
  assign o_trig_seu        = trig_seu_r;
  assign o_ts_disagree     = ts_disagree_r;
  assign o_agg_forwarded   = agg_forwarded_r;
  assign o_agg_dropped     = agg_dropped_r;
  assign o_agg_errors      = agg_errors_r;
  assign o_any             = any_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_any :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_any == (o_trig_accepted || (o_trig_refused != '0) || (o_eoc_overflow != '0) ||
        (o_col_timeouts != '0) || (o_col_errors != '0) || o_hit_limit_trunc || o_cmd_error ||
        (o_trig_seu != '0) || o_ts_disagree || (o_agg_forwarded != '0) ||
        (o_agg_dropped != '0) || (o_agg_errors != '0)));
  a_refused_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_trig_refused <= 2'd2);
`endif

endmodule
