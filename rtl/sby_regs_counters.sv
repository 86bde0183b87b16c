// Status counters of the register file, saturating, cleared by a write of their address.
module sby_regs_counters
  import sby_pkg::*;
#(
    parameter int unsigned NUM_TMR = 1  // triplicated registers outside the trigger manager
) (
    input  logic                                     i_clk,
    input  logic                                     i_rst_n,
    input  logic                                     i_wr,
    input  logic [ REG_ADDR_W-1:0]                   i_addr,
    input  logic                                     i_trig_accepted,
    input  logic [            1:0]                   i_trig_refused,
    input  logic [ NUM_GROUPS-1:0]                   i_eoc_overflow,
    input  logic [ NUM_GROUPS-1:0][             2:0] i_col_timeouts,
    input  logic [ NUM_GROUPS-1:0][COL_ERRORS_W-1:0] i_col_errors,
    input  logic                                     i_hit_limit_trunc,
    input  logic                                     i_cmd_error,
    input  logic [SEU_COUNT_W-1:0]                   i_trig_seu,
    input  logic [    NUM_TMR-1:0]                   i_tmr_disagree,
    input  logic                                     i_rb_drop,
    input  logic [    NUM_AGG-1:0]                   i_agg_forwarded,
    input  logic [    NUM_AGG-1:0]                   i_agg_dropped,
    input  logic [    NUM_AGG-1:0]                   i_agg_errors,
    output logic [ REG_DATA_W-1:0]                   o_rd_data
);

  localparam int unsigned CNT_W = REG_DATA_W;
  localparam int unsigned INC_W = 7;  // up to 8 groups x 12 column errors per cycle
  localparam logic [CNT_W-1:0] CNT_MAX = '1;

  // Counters, in address order from REG_TRIG_ACCEPTED
  localparam int unsigned CNT_TRIG_ACCEPTED = 0;
  localparam int unsigned CNT_TRIG_REFUSED = 1;
  localparam int unsigned CNT_EOC_OVERFLOW = 2;
  localparam int unsigned CNT_COL_TIMEOUTS = 3;
  localparam int unsigned CNT_COL_ERRORS = 4;
  localparam int unsigned CNT_HIT_LIMIT_TRUNC = 5;
  localparam int unsigned CNT_CMD_ERRORS = 6;
  localparam int unsigned CNT_SEU_CORRECTED = 7;
  localparam int unsigned CNT_READBACK_DROPPED = 8;
  localparam int unsigned NUM_CNT = 9;

  // Aggregation input counters, one range of NUM_AGG addresses per kind
  localparam int unsigned AGG_FORWARDED = 0;
  localparam int unsigned AGG_DROPPED = 1;
  localparam int unsigned AGG_ERRORS = 2;
  localparam int unsigned AGG_KINDS = 3;

  function automatic logic [REG_ADDR_W-1:0] agg_base(input int unsigned kind);
    case (kind)
      AGG_FORWARDED: agg_base = REG_AGG_FORWARDED;
      AGG_DROPPED: agg_base = REG_AGG_DROPPED;
      default: agg_base = REG_AGG_ERRORS;
    endcase
  endfunction

  logic [NUM_CNT-1:0][CNT_W-1:0] cnt_r, cnt_nxt;
  logic [NUM_CNT-1:0][INC_W-1:0] cnt_inc;
  logic [NUM_CNT-1:0][CNT_W:0] cnt_sum;
  logic [NUM_CNT-1:0] cnt_sel;  // i_addr is the counter's address
  logic [NUM_CNT-1:0] cnt_we;

  logic [AGG_KINDS-1:0][NUM_AGG-1:0][CNT_W-1:0] agg_cnt_r, agg_cnt_nxt;
  logic [AGG_KINDS-1:0][NUM_AGG-1:0] agg_inc;
  logic [AGG_KINDS-1:0][NUM_AGG-1:0] agg_sel;  // i_addr is the counter's address

  // COUNTER INCREMENTS
  // The status events arrive from the capture flops, one cycle after their
  // units raised them.
  always_comb begin
    cnt_inc = '0;
    cnt_inc[CNT_TRIG_ACCEPTED] = INC_W'(i_trig_accepted);
    cnt_inc[CNT_TRIG_REFUSED] = INC_W'(i_trig_refused);
    cnt_inc[CNT_HIT_LIMIT_TRUNC] = INC_W'(i_hit_limit_trunc);
    cnt_inc[CNT_CMD_ERRORS] = INC_W'(i_cmd_error);
    cnt_inc[CNT_SEU_CORRECTED] = INC_W'(i_trig_seu);
    cnt_inc[CNT_READBACK_DROPPED] = INC_W'(i_rb_drop);
    for (int g = 0; g < NUM_GROUPS; g++) begin
      cnt_inc[CNT_EOC_OVERFLOW] += INC_W'(i_eoc_overflow[g]);
      cnt_inc[CNT_COL_TIMEOUTS] += INC_W'(i_col_timeouts[g]);
      cnt_inc[CNT_COL_ERRORS] += INC_W'(i_col_errors[g]);
    end
    for (int r = 0; r < NUM_TMR; r++) begin
      cnt_inc[CNT_SEU_CORRECTED] += INC_W'(i_tmr_disagree[r]);
    end
  end

  // COUNTERS
  // A write clears a counter and wins over an increment in the same cycle.
  always_comb begin
    for (int n = 0; n < NUM_CNT; n++) begin
      cnt_sel[n] = i_addr == REG_TRIG_ACCEPTED + REG_ADDR_W'(n);
      cnt_sum[n] = {1'b0, cnt_r[n]} + (CNT_W + 1)'(cnt_inc[n]);
      cnt_we[n]  = i_wr && cnt_sel[n];
      if (cnt_we[n]) begin
        cnt_nxt[n] = '0;
      end else if (cnt_sum[n][CNT_W]) begin
        cnt_nxt[n] = CNT_MAX;
      end else begin
        cnt_nxt[n] = cnt_sum[n][CNT_W-1:0];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cnt_r <= '0;
    end else begin
      cnt_r <= cnt_nxt;
    end
  end

  // AGGREGATION INPUT COUNTERS
  // Each input raises each strobe at most once per cycle, so these counters
  // step by one and a write wins as above.
  always_comb begin
    agg_inc[AGG_FORWARDED] = i_agg_forwarded;
    agg_inc[AGG_DROPPED] = i_agg_dropped;
    agg_inc[AGG_ERRORS] = i_agg_errors;
  end

  always_comb begin
    for (int k = 0; k < AGG_KINDS; k++) begin
      for (int n = 0; n < NUM_AGG; n++) begin
        agg_sel[k][n] = i_addr == agg_base(k) + REG_ADDR_W'(n);
        if (i_wr && agg_sel[k][n]) begin
          agg_cnt_nxt[k][n] = '0;
        end else if (agg_inc[k][n] && (agg_cnt_r[k][n] != CNT_MAX)) begin
          agg_cnt_nxt[k][n] = agg_cnt_r[k][n] + CNT_W'(1);
        end else begin
          agg_cnt_nxt[k][n] = agg_cnt_r[k][n];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      agg_cnt_r <= '0;
    end else begin
      agg_cnt_r <= agg_cnt_nxt;
    end
  end

  // READ DATA
  always_comb begin
    o_rd_data = '0;
    for (int n = 0; n < NUM_CNT; n++) begin
      if (cnt_sel[n]) begin
        o_rd_data = cnt_r[n];
      end
    end
    for (int k = 0; k < AGG_KINDS; k++) begin
      for (int n = 0; n < NUM_AGG; n++) begin
        if (agg_sel[k][n]) begin
          o_rd_data = agg_cnt_r[k][n];
        end
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_col_counts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cnt_inc[CNT_COL_TIMEOUTS] <= INC_W'(NUM_GROUPS * CCOL_PER_GROUP) &&
        cnt_inc[CNT_COL_ERRORS] <= INC_W'(2 * NUM_GROUPS * CCOL_PER_GROUP));
  a_refused_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_trig_refused <= 2'd2);
  a_seu_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(i_trig_seu) + NUM_TMR < 32'(2 ** INC_W));
  a_agg_sel_one_hot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0({agg_sel, cnt_sel}));

  for (genvar k = 0; k < AGG_KINDS; k++) begin : g_agg_check
    for (genvar n = 0; n < NUM_AGG; n++) begin : g_input
      a_agg_clear :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_wr && agg_sel[k][n] |=> agg_cnt_r[k][n] == '0);
      a_agg_saturate :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        agg_cnt_r[k][n] == CNT_MAX && !(i_wr && agg_sel[k][n]) |=> agg_cnt_r[k][n] == CNT_MAX);
      a_agg_step :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        agg_inc[k][n] && agg_cnt_r[k][n] != CNT_MAX && !(i_wr && agg_sel[k][n]) |=>
            agg_cnt_r[k][n] == $past(
          agg_cnt_r[k][n]
      ) + CNT_W'(1));
    end
  end
`endif

endmodule
