// Formal harness of the trigger manager: both trigger sources, ITAG order, tag table and upsets.
module fv_trigger_mgr
  import sby_pkg::*;
#(
    parameter int unsigned UPSET_SEL_W = 7,
    parameter int unsigned PAIR_SEL_W  = 2
) (
    input logic                               i_clk,
    input logic                               i_rst_n,
    input logic                               i_trig_valid,
    input logic [      TAG_W-1:0]             i_trig_tag,
    input logic                               i_st_valid,
    input logic [      TAG_W-1:0]             i_st_tag,
    input logic                               i_st_enable,
    input logic [       TS_W-1:0]             i_ts,
    input logic [            2:0]             i_retire_cnt,
    input logic [ BEAT_SLOTS-1:0][ITAG_W-1:0] i_tag_rd_itag,
    input logic [     ITAG_W-1:0]             i_watch_itag,   // held constant
    input logic [UPSET_SEL_W-1:0]             i_upset_sel,    // one copy bit flipped, 0 for none
    input logic [ PAIR_SEL_W-1:0]             i_pair_sel      // a second upset in the same cycle
);

  localparam int unsigned UPSET_SITES = 102;  // mutate sites of the .sby script

  logic [BEAT_SLOTS-1:0][TAG_W-1:0] tag_rd_tag;
  logic [BEAT_SLOTS-1:0][TS_W-1:0] tag_rd_ts;
  itagl_t alloc_ptr;
  itagl_t retire_ptr;
  logic [IN_FLIGHT_W-1:0] in_flight;
  logic mat_trig;
  itagl_t mat_trig_itag;
  logic accepted;
  logic [1:0] refused;
  logic [SEU_COUNT_W-1:0] seu_corrected;
  logic clk_req;

  // DUT
  sby_trigger_mgr u_dut (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_trig_valid   (i_trig_valid),
      .i_trig_tag     (i_trig_tag),
      .i_st_valid     (i_st_valid),
      .i_st_tag       (i_st_tag),
      .i_st_enable    (i_st_enable),
      .i_ts           (i_ts),
      .i_retire_cnt   (i_retire_cnt),
      .i_tag_rd_itag  (i_tag_rd_itag),
      .o_tag_rd_tag   (tag_rd_tag),
      .o_tag_rd_ts    (tag_rd_ts),
      .o_alloc_ptr    (alloc_ptr),
      .o_retire_ptr   (retire_ptr),
      .o_in_flight    (in_flight),
      .o_mat_trig     (mat_trig),
      .o_mat_trig_itag(mat_trig_itag),
      .o_accepted     (accepted),
      .o_refused      (refused),
      .o_seu_corrected(seu_corrected),
      .o_clk_req      (clk_req)
  );

  // REFERENCE
  logic [IN_FLIGHT_W-1:0] expect_in_flight_r;
  itagl_t expect_alloc_r;
  itagl_t expect_retire_r;
  itagl_t expect_strobe_itag_r;  // advanced by the strobes seen
  logic expect_accept_r;
  logic [1:0] expect_refuse_r;
  logic upset;
  logic upset_r;
  logic pair_upset;
  logic pair_upset_r;
  logic upset_rr;
  logic pair_upset_rr;
  logic [1:0] upset_reg;  // alloc, retire, tag 0, tag 1
  logic [1:0] pair_reg;
  logic expect_free;
  logic expect_accept;
  logic [1:0] expect_refuse;
  logic mode_refuse_r;  // a trigger command refused because ENABLE was set
  logic [ITAG_W-1:0] watch_distance;
  logic watch_alloc;
  logic watch_retire;
  logic watch_live_r;
  logic [TAG_W-1:0] watch_tag_r;
  logic [TS_W-1:0] watch_ts_r;
  logic watch_st_r;  // the watched ITAG came from the self-trigger unit

  assign upset = i_upset_sel != '0;
  assign pair_upset = i_pair_sel != '0;

  // Register of each upset site, in the order of the mutate commands. Sites
  // 91 to 102 are timestamp bits of tag entries 0 and 1.
  always_comb begin
    if (i_upset_sel <= UPSET_SEL_W'(21)) begin
      upset_reg = 2'd0;
    end else if (i_upset_sel <= UPSET_SEL_W'(42)) begin
      upset_reg = 2'd1;
    end else if (i_upset_sel <= UPSET_SEL_W'(66)) begin
      upset_reg = 2'd2;
    end else if (i_upset_sel <= UPSET_SEL_W'(90)) begin
      upset_reg = 2'd3;
    end else if (i_upset_sel <= UPSET_SEL_W'(96)) begin
      upset_reg = 2'd2;
    end else begin
      upset_reg = 2'd3;
    end

    unique case (i_pair_sel)
      2'd1: pair_reg = 2'd1;
      2'd2: pair_reg = 2'd3;
      default: pair_reg = 2'd0;
    endcase
  end

  // A due self-trigger takes the cycle, and a trigger command is refused
  // while ENABLE is set or a self-trigger is due.
  assign expect_free = expect_in_flight_r < IN_FLIGHT_W'(MAX_IN_FLIGHT);
  assign expect_accept = expect_free && (i_st_valid || (i_trig_valid && !i_st_enable));
  assign expect_refuse = 2'(i_st_valid && !expect_free) +
      2'(i_trig_valid && (i_st_valid || i_st_enable || !expect_free));

  assign watch_distance = i_watch_itag - expect_retire_r[ITAG_W-1:0];
  assign watch_alloc = expect_accept && (expect_alloc_r[ITAG_W-1:0] == i_watch_itag);
  assign watch_retire = watch_live_r && (ITAG_W'(i_retire_cnt) > watch_distance);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      expect_in_flight_r   <= '0;
      expect_alloc_r       <= '0;
      expect_retire_r      <= '0;
      expect_strobe_itag_r <= '0;
      expect_accept_r      <= 1'b0;
      expect_refuse_r      <= '0;
      mode_refuse_r        <= 1'b0;
      upset_r              <= 1'b0;
      pair_upset_r         <= 1'b0;
      upset_rr             <= 1'b0;
      pair_upset_rr        <= 1'b0;
      watch_live_r         <= 1'b0;
    end else begin
      expect_in_flight_r <= expect_in_flight_r + IN_FLIGHT_W'(expect_accept) -
          IN_FLIGHT_W'(i_retire_cnt);
      expect_alloc_r <= expect_alloc_r + itagl_t'(expect_accept);
      expect_retire_r <= expect_retire_r + itagl_t'(i_retire_cnt);
      if (mat_trig) begin
        expect_strobe_itag_r <= expect_strobe_itag_r + itagl_t'(1);
      end
      expect_accept_r <= expect_accept;
      expect_refuse_r <= expect_refuse;
      mode_refuse_r <= i_trig_valid && i_st_enable && !i_st_valid && expect_free;
      upset_r <= upset;
      pair_upset_r <= pair_upset;
      upset_rr <= upset_r;
      pair_upset_rr <= pair_upset_r;
      if (watch_alloc) begin
        watch_live_r <= 1'b1;
      end else if (watch_retire) begin
        watch_live_r <= 1'b0;
      end
    end
    if (watch_alloc) begin
      watch_tag_r <= i_st_valid ? i_st_tag : i_trig_tag;
      watch_ts_r  <= i_ts;
      watch_st_r  <= i_st_valid;
    end
  end

  logic [BEAT_SLOTS-1:0] watch_read_ok;

  for (genvar k = 0; k < BEAT_SLOTS; k++) begin : g_read
    assign watch_read_ok[k] = !watch_live_r || (i_tag_rd_itag[k] != i_watch_itag) ||
        (tag_rd_tag[k] == watch_tag_r && tag_rd_ts[k] == watch_ts_r);
  end

  // PROPERTIES
`ifdef FORMAL
  // The upset sites are added by the mutate commands of the .sby script: every
  // bit of the three copies of both pointers and every tag bit of entries 0
  // and 1, the lowest and highest timestamp bit of each copy of those entries,
  // and three more sites for a second upset in another register in the same
  // cycle.
  logic first_r = 1'b1;
  logic live_r = 1'b0;
  logic [ITAG_W-1:0] watch_itag_r;

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
    watch_itag_r <= i_watch_itag;
    if (!i_rst_n) begin
      live_r <= 1'b1;
    end
  end

  m_reset_first :
  assume property (@(posedge i_clk) !first_r || !i_rst_n);
  m_watch_constant :
  assume property (@(posedge i_clk) first_r || i_watch_itag == watch_itag_r);
  // Read port 0 always reads the watched ITAG, so the induction sees its tag
  // in every cycle. Reads leave the state alone, and the other ports stay free.
  m_read_watch :
  assume property (@(posedge i_clk) i_tag_rd_itag[0] == i_watch_itag);
  m_retire_in_flight :
  assume property (@(posedge i_clk) !live_r || IN_FLIGHT_W'(i_retire_cnt) <= expect_in_flight_r);
  m_retire_max :
  assume property (@(posedge i_clk) i_retire_cnt <= 3'(BEAT_SLOTS));
  m_upset_site :
  assume property (@(posedge i_clk) i_upset_sel <= UPSET_SEL_W'(UPSET_SITES));
  m_upset_single :
  assume property (@(posedge i_clk) !(upset || pair_upset) || (i_rst_n && u_dut.seu_count == '0));
  m_upset_apart :
  assume property (@(posedge i_clk) !(upset && pair_upset && upset_reg == pair_reg));

`ifdef FV_RESET_OUTPUTS
  a_no_strobe_in_reset :
  assert property (@(posedge i_clk) !live_r || i_rst_n || !mat_trig);
`else
  a_in_flight_max :
  assert property (@(posedge i_clk) !live_r || in_flight <= IN_FLIGHT_W'(MAX_IN_FLIGHT));
  a_in_flight :
  assert property (@(posedge i_clk) !live_r || in_flight == expect_in_flight_r);
  a_pointers :
  assert property (@(posedge i_clk) !live_r ||
      (alloc_ptr == expect_alloc_r && retire_ptr == expect_retire_r));
  a_strobe :
  assert property (@(posedge i_clk) !live_r || (mat_trig == (expect_accept_r && i_rst_n) &&
      accepted == (expect_accept_r && i_rst_n)));
  a_refused :
  assert property (@(posedge i_clk) !live_r || refused == expect_refuse_r);
  a_strobe_count :
  assert property (@(posedge i_clk) !live_r ||
      expect_strobe_itag_r + itagl_t'(expect_accept_r) == expect_alloc_r);
  a_itag_order :
  assert property (@(posedge i_clk) !live_r || !mat_trig || mat_trig_itag == expect_strobe_itag_r);
  a_tag_read :
  assert property (@(posedge i_clk) !live_r || (&watch_read_ok));
  a_seu_count :
  assert property (@(posedge i_clk) !live_r ||
      seu_corrected == SEU_COUNT_W'(upset_rr) + SEU_COUNT_W'(pair_upset_rr));
`endif

`ifdef FV_FULL_TABLE
  // Triggers back to back with no retirement and no upset, so that the
  // 65th trigger finds all 64 ITAGs in flight. The self-trigger source stays
  // free, so a command and a due self-trigger can both meet the full table.
  m_full_trigger :
  assume property (@(posedge i_clk) i_trig_valid);
`ifdef FV_FULL_RETIRE
  // A retirement only with the table full, where it must not rescue a trigger
  logic st_full_retire_r;

  always_ff @(posedge i_clk) begin
    st_full_retire_r <= i_rst_n && i_st_valid && !expect_free && i_retire_cnt != '0;
  end

  m_full_retire :
  assume property (@(posedge i_clk) i_retire_cnt == '0 || !expect_free);

  c_full_retire_refused :
  cover property (@(posedge i_clk) live_r && i_rst_n && st_full_retire_r && refused == 2'd2);
`else
  m_full_no_retire :
  assume property (@(posedge i_clk) i_retire_cnt == '0);
`endif  m_full_no_upset :
  assume property (@(posedge i_clk) !upset && !pair_upset);

  c_full_refused :
  cover property (@(posedge i_clk) live_r && i_rst_n && refused != '0 &&
      in_flight == IN_FLIGHT_W'(MAX_IN_FLIGHT) && expect_alloc_r == itagl_t'(MAX_IN_FLIGHT));
  c_two_refused :
  cover property (@(posedge i_clk) live_r && i_rst_n && refused == 2'd2);
`else
  c_accept_after_retire :
  cover property (@(posedge i_clk) live_r && upset_r && retire_ptr != '0 && accepted);
  c_two_upsets :
  cover property (@(posedge i_clk) live_r && seu_corrected == SEU_COUNT_W'(2));
  c_watch_read :
  cover property (@(posedge i_clk) live_r && watch_live_r && upset_r && watch_tag_r != '0 &&
      i_tag_rd_itag[BEAT_SLOTS-1] == i_watch_itag);
  c_mode_refused :
  cover property (@(posedge i_clk) live_r && i_rst_n && mode_refuse_r && refused == 2'd1);
  c_timestamp_read :
  cover property (@(posedge i_clk) live_r && watch_live_r && watch_st_r && watch_tag_r != '0 &&
      watch_ts_r != '0 && i_tag_rd_itag[BEAT_SLOTS-1] == i_watch_itag);
  c_enable_with_commands :
  cover property (@(posedge i_clk) live_r && i_rst_n && mode_refuse_r && refused == 2'd1 &&
      in_flight != '0);
  c_command_behind_self :
  cover property (@(posedge i_clk) live_r && i_rst_n && watch_live_r && watch_st_r &&
      expect_accept && i_trig_valid && !i_st_valid);
`endif
`else
  a_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    in_flight == expect_in_flight_r && in_flight <= IN_FLIGHT_W'(MAX_IN_FLIGHT));
  a_refused :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_trig_valid || i_st_valid |=> refused == expect_refuse_r && mat_trig == expect_accept_r);
  a_itag_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    mat_trig |-> mat_trig_itag == expect_strobe_itag_r);
  a_tag_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &watch_read_ok);
  a_no_strobe_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !mat_trig);
`endif

endmodule
