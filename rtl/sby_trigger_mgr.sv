// Trigger manager: ITAG allocation, retirement and the triplicated tag and timestamp table.
module sby_trigger_mgr
  import sby_pkg::*;
(
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    input  logic                                 i_trig_valid,
    input  logic   [      TAG_W-1:0]             i_trig_tag,
    input  logic                                 i_st_valid,
    input  logic   [      TAG_W-1:0]             i_st_tag,
    input  logic                                 i_st_enable,
    input  logic   [       TS_W-1:0]             i_ts,
    input  logic   [            2:0]             i_retire_cnt,
    input  logic   [ BEAT_SLOTS-1:0][ITAG_W-1:0] i_tag_rd_itag,
    output logic   [ BEAT_SLOTS-1:0][ TAG_W-1:0] o_tag_rd_tag,
    output logic   [ BEAT_SLOTS-1:0][  TS_W-1:0] o_tag_rd_ts,
    output itagl_t                               o_alloc_ptr,
    output itagl_t                               o_retire_ptr,
    output logic   [IN_FLIGHT_W-1:0]             o_in_flight,
    output logic                                 o_mat_trig,
    output itagl_t                               o_mat_trig_itag,
    output logic                                 o_accepted,
    output logic   [            1:0]             o_refused,
    output logic   [SEU_COUNT_W-1:0]             o_seu_corrected,
    output logic                                 o_clk_req
);

  localparam int unsigned TABLE_DEPTH = MAX_IN_FLIGHT;
  localparam int unsigned ENTRY_W = TS_W + TAG_W;  // timestamp above the tag
  localparam int unsigned PROTECTED = TABLE_DEPTH + 2;  // table entries and both pointers

  itagl_t alloc_ptr;
  itagl_t retire_ptr;
  itagl_t alloc_nxt;
  itagl_t retire_nxt;
  logic [IN_FLIGHT_W-1:0] in_flight;
  logic full;
  logic st_accept;
  logic cmd_accept;
  logic cmd_refuse;
  logic st_refuse;
  logic accept;
  logic [TAG_W-1:0] accept_tag;
  logic [1:0] refused_nxt;
  logic alloc_disagree;
  logic retire_disagree;

  logic [TABLE_DEPTH-1:0] tag_we;
  logic [TABLE_DEPTH-1:0][ENTRY_W-1:0] entry_q;
  logic [TABLE_DEPTH-1:0] tag_disagree;
  logic [PROTECTED-1:0] disagree;
  logic [SEU_COUNT_W-1:0] seu_count;
  logic [SEU_COUNT_W-1:0] seu_count_r;

  logic mat_trig_r;
  itagl_t mat_trig_itag_r;
  logic [1:0] refused_r;

  // ADMISSION
  // Only the registered pointers count, so a retirement in the same cycle
  // never rescues a trigger that finds 64 in flight. A due self-trigger cannot
  // wait, so it wins the cycle, and a trigger command is refused whenever the
  // mode is on.
  assign in_flight = alloc_ptr - retire_ptr;
  assign full = in_flight >= IN_FLIGHT_W'(MAX_IN_FLIGHT);
  assign st_accept = i_st_valid && !full;
  assign st_refuse = i_st_valid && full;
  assign cmd_accept = i_trig_valid && !i_st_enable && !i_st_valid && !full;
  assign cmd_refuse = i_trig_valid && !cmd_accept;
  assign accept = st_accept || cmd_accept;
  assign accept_tag = i_st_valid ? i_st_tag : i_trig_tag;
  assign refused_nxt = 2'(cmd_refuse) + 2'(st_refuse);

  assign alloc_nxt = accept ? alloc_ptr + 1'b1 : alloc_ptr;
  assign retire_nxt = retire_ptr + itagl_t'(i_retire_cnt);

  // POINTERS
  sby_tmr_reg #(
      .WIDTH(ITAGL_W),
      .RESET('0)
  ) u_alloc_ptr (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_we      (accept),
      .i_wd      (alloc_nxt),
      .o_q       (alloc_ptr),
      .o_disagree(alloc_disagree)
  );

  sby_tmr_reg #(
      .WIDTH(ITAGL_W),
      .RESET('0)
  ) u_retire_ptr (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_we      (i_retire_cnt != '0),
      .i_wd      (retire_nxt),
      .o_q       (retire_ptr),
      .o_disagree(retire_disagree)
  );

  // TAG TABLE
  // Tag and timestamp share one triplicated register per entry, so an entry
  // counts as one repaired register whichever of its bits was upset.
  for (genvar e = 0; e < TABLE_DEPTH; e++) begin : g_tag
    assign tag_we[e] = accept && (alloc_ptr[ITAG_W-1:0] == ITAG_W'(e));

    sby_tmr_reg #(
        .WIDTH(ENTRY_W),
        .RESET('0)
    ) u_tag (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_we      (tag_we[e]),
        .i_wd      ({i_ts, accept_tag}),
        .o_q       (entry_q[e]),
        .o_disagree(tag_disagree[e])
    );
  end

  for (genvar k = 0; k < BEAT_SLOTS; k++) begin : g_rd
    assign o_tag_rd_tag[k] = entry_q[i_tag_rd_itag[k]][TAG_W-1:0];
    assign o_tag_rd_ts[k]  = entry_q[i_tag_rd_itag[k]][TAG_W+:TS_W];
  end

  // MATRIX STROBE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mat_trig_r      <= 1'b0;
      mat_trig_itag_r <= '0;
      refused_r       <= '0;
    end else begin
      mat_trig_r <= accept;
      refused_r  <= refused_nxt;
      if (accept) begin
        mat_trig_itag_r <= alloc_ptr;
      end
    end
  end

  // OUTPUTS
  assign o_alloc_ptr = alloc_ptr;
  assign o_retire_ptr = retire_ptr;
  assign o_in_flight = in_flight;
  // The strobe register only resets at the first edge of reset, so the
  // strobe is also masked by the reset itself to keep it off in every reset
  // cycle.
  assign o_mat_trig = mat_trig_r && i_rst_n;
  assign o_mat_trig_itag = mat_trig_itag_r;
  assign o_accepted = o_mat_trig;
  assign o_refused = refused_r;
  assign o_seu_corrected = seu_count_r;

  // UPSET COUNT
  // One per repaired register, not one per cycle.
  assign disagree = {tag_disagree, retire_disagree, alloc_disagree};

  always_comb begin
    seu_count = '0;
    for (int r = 0; r < PROTECTED; r++) begin
      seu_count = seu_count + SEU_COUNT_W'(disagree[r]);
    end
  end

  // The sum of 66 voter compares is registered before the port, because it
  // misses its output budget after layout. The counter takes it a cycle later.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seu_count_r <= '0;
    end else begin
      seu_count_r <= seu_count;
    end
  end

  // CLOCK REQUEST
  assign o_clk_req = i_trig_valid || i_st_valid || (i_retire_cnt != '0) || mat_trig_r ||
      (refused_r != '0) || (disagree != '0) || (seu_count_r != '0);

  // ASSERTIONS
`ifndef SYNTHESIS
  a_in_flight_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    in_flight <= IN_FLIGHT_W'(MAX_IN_FLIGHT));
  a_retire_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) IN_FLIGHT_W'(i_retire_cnt) <= in_flight);
  a_retire_cnt_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_retire_cnt <= 3'(BEAT_SLOTS));
  a_one_accept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(st_accept && cmd_accept));
  a_refuse_when_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_trig_valid || i_st_valid) && full |=> o_refused == $past(
      2'(i_trig_valid) + 2'(i_st_valid)
  ) && !o_mat_trig);
  a_refuse_in_mode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_trig_valid && (i_st_enable || i_st_valid) |=> o_refused != '0 && o_mat_trig == $past(
      st_accept
  ));
  a_strobe_itag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    accept |=> o_mat_trig && o_mat_trig_itag == $past(
      alloc_ptr
  ));
  a_strobes_fall :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !o_clk_req |-> !mat_trig_r && refused_r == '0 && alloc_nxt == alloc_ptr &&
        retire_nxt == retire_ptr && tag_we == '0 && disagree == '0 && seu_count_r == '0);

  // PORT MODEL
  // Admission, pointers, tags and timestamps kept from the ports alone, so
  // that the properties of the formal check also run in simulation.
  logic [IN_FLIGHT_W-1:0] sva_in_flight_r;
  itagl_t sva_alloc_r;
  itagl_t sva_retire_r;
  itagl_t sva_strobe_itag_r;
  logic sva_free;
  logic sva_accept;
  logic [1:0] sva_refuse;
  logic sva_accept_r;
  logic [1:0] sva_refuse_r;
  logic [TAG_W-1:0] sva_tag_r[MAX_IN_FLIGHT];
  logic [TS_W-1:0] sva_ts_r[MAX_IN_FLIGHT];
  logic [BEAT_SLOTS-1:0] sva_read_ok;

  assign sva_free = sva_in_flight_r < IN_FLIGHT_W'(MAX_IN_FLIGHT);
  assign sva_accept = sva_free && (i_st_valid || (i_trig_valid && !i_st_enable));
  assign sva_refuse = 2'(i_st_valid && !sva_free) +
      2'(i_trig_valid && (i_st_valid || i_st_enable || !sva_free));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sva_in_flight_r   <= '0;
      sva_alloc_r       <= '0;
      sva_retire_r      <= '0;
      sva_strobe_itag_r <= '0;
      sva_accept_r      <= 1'b0;
      sva_refuse_r      <= '0;
    end else begin
      sva_in_flight_r <= sva_in_flight_r + IN_FLIGHT_W'(sva_accept) - IN_FLIGHT_W'(i_retire_cnt);
      sva_alloc_r <= sva_alloc_r + itagl_t'(sva_accept);
      sva_retire_r <= sva_retire_r + itagl_t'(i_retire_cnt);
      sva_strobe_itag_r <= sva_strobe_itag_r + itagl_t'(o_mat_trig);
      sva_accept_r <= sva_accept;
      sva_refuse_r <= sva_refuse;
      if (sva_accept) begin
        sva_tag_r[sva_alloc_r[ITAG_W-1:0]] <= i_st_valid ? i_st_tag : i_trig_tag;
        sva_ts_r[sva_alloc_r[ITAG_W-1:0]]  <= i_ts;
      end
    end
  end

  // Only ITAGs in flight have a defined tag and timestamp
  always_comb begin
    for (int k = 0; k < BEAT_SLOTS; k++) begin
      sva_read_ok[k] = (IN_FLIGHT_W'(ITAG_W'(i_tag_rd_itag[k] - sva_retire_r[ITAG_W-1:0])) >=
          sva_in_flight_r) || (o_tag_rd_tag[k] == sva_tag_r[i_tag_rd_itag[k]] &&
          o_tag_rd_ts[k] == sva_ts_r[i_tag_rd_itag[k]]);
    end
  end

  // FORMAL CHECK PROPERTIES
  a_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_in_flight == sva_in_flight_r);
  a_pointers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_alloc_ptr == sva_alloc_r && o_retire_ptr == sva_retire_r);
  a_strobe :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_mat_trig == sva_accept_r && o_accepted == sva_accept_r);
  a_refused :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_refused == sva_refuse_r);
  a_strobe_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    sva_strobe_itag_r + itagl_t'(sva_accept_r) == sva_alloc_r);
  a_itag_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_mat_trig |-> o_mat_trig_itag == sva_strobe_itag_r);
  a_tag_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &sva_read_ok);
  a_seu_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) |-> o_seu_corrected == $past(
      SEU_COUNT_W'($countones(disagree))
  ));
  a_no_strobe_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_mat_trig);
`endif

endmodule
