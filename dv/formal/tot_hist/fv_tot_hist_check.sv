// ToT histogram checker of one watched counter, proved by sby and bound into the top-level testbench.
module fv_tot_hist_check
  import sby_pkg::*;
#(
    parameter int unsigned ROWS  = HIST_ROWS,
    parameter int unsigned CNT_W = HIST_CNT_W
) (
    input logic                       i_clk,
    input logic                       i_rst_n,
    // HISTOGRAM PORTS
    input logic                       i_enable,
    input logic      [  REGION_W-1:0] i_first,
    input logic                       i_clear,
    input logic                       i_valid,
    input sby_beat_t                  i_beat,
    input logic                       i_ready,
    input logic                       i_rd,
    input logic      [HIST_SEL_W-1:0] i_rd_sel,
    input logic      [HIST_CNT_W-1:0] i_rd_data,     // upper bits zero at a reduced CNT_W
    input logic                       i_count,
    input logic                       i_saturated,
    input logic                       i_walk_start,
    input logic                       i_busy,
    input logic                       i_clk_req,
    // WATCHED COUNTER
    input logic      [HIST_ROW_W-1:0] i_watch_row,   // held constant, below ROWS
    input logic      [HIST_BIN_W-1:0] i_watch_bin    // held constant
);

  localparam int unsigned BEATS = 4;  // two held and two with adds in flight
  localparam int unsigned BEATS_W = $clog2(BEATS) + 1;
  localparam int unsigned PENDING_W = $clog2(BEATS * BEAT_SLOTS + 1);
  localparam int unsigned WALK_W = $clog2(ROWS + 1);
  localparam int unsigned SUM_W = ((CNT_W > HIST_INC_W) ? CNT_W : HIST_INC_W) + 1;
  localparam logic [CNT_W-1:0] CNT_MAX = '1;

  // REGIONS OF THE OFFERED BEAT
  // Each in-window region takes a place in the pending list, with what it
  // adds to the watched counter (zero outside the watched row).
  logic [BEAT_SLOTS-1:0] present;
  logic [BEAT_SLOTS-1:0] in_window;
  logic [BEAT_SLOTS-1:0][HIST_INC_W-1:0] slot_inc;
  logic [BEAT_SLOTS-1:0] slot_ok;

  for (genvar s = 0; s < BEAT_SLOTS; s++) begin : g_slot
    sby_slot_t slot;
    logic [REGION_W-1:0] number;
    logic [REGION_W-1:0] offset;
    logic [HIST_INC_W-1:0] hits;

    assign slot = i_beat.slot[s];
    assign present[s] = slot.valid && slot.has_region;
    assign number = REGION_W'(slot.ccol - CCOL_W'(1)) * REGION_W'(NUM_QROW) + REGION_W'(slot.qrow);
    assign offset = number - i_first;
    assign in_window[s] = present[s] && number >= i_first && offset < REGION_W'(ROWS);

    always_comb begin
      hits = '0;
      for (int p = 0; p < HITMAP_W; p++) begin
        hits += HIST_INC_W'(slot.hitmap[p] && slot.tot[TOT_W*p+:TOT_W] == i_watch_bin);
      end
    end

    assign slot_inc[s] = (in_window[s] && offset == REGION_W'(i_watch_row)) ? hits : '0;

    // Valid slots form a prefix, and a region lies in the matrix
    if (s == 0) begin : g_first
      assign slot_ok[s] = !present[s] || (slot.ccol >= CCOL_W'(1) &&
          slot.ccol <= CCOL_W'(NUM_CCOL) && slot.qrow < QROW_W'(NUM_QROW));
    end else begin : g_next
      assign slot_ok[s] = (!slot.valid || i_beat.slot[s-1].valid) && (!present[s] ||
          (slot.ccol >= CCOL_W'(1) && slot.ccol <= CCOL_W'(NUM_CCOL) &&
           slot.qrow < QROW_W'(NUM_QROW)));
    end
  end

  // PENDING BEATS
  // The taken beats that still owe a count, oldest first, with their owed
  // in-window slots and what each adds to the watched counter. Each o_count
  // takes the lowest owed slot of the oldest beat.
  logic take;
  logic push;
  logic pop;
  logic overflow;
  logic [BEATS_W-1:0] beats_r;
  logic [BEATS_W-1:0] beats_nxt;
  logic [BEATS-1:0][BEAT_SLOTS-1:0] owed_r;
  logic [BEATS-1:0][BEAT_SLOTS-1:0] owed_nxt;
  logic [BEATS-1:0][BEAT_SLOTS-1:0][HIST_INC_W-1:0] inc_r;
  logic [BEATS-1:0][BEAT_SLOTS-1:0][HIST_INC_W-1:0] inc_nxt;
  logic [BEAT_SLOTS-1:0] head_slot;  // one-hot
  logic [PENDING_W-1:0] count_r;  // regions owed
  logic [PENDING_W-1:0] count_nxt;

  assign take = i_valid && i_ready && i_enable;
  assign push = take && in_window != '0;
  assign pop = i_count && beats_r != '0;
  assign head_slot = owed_r[0] & ~(owed_r[0] - BEAT_SLOTS'(1));

  always_comb begin
    owed_nxt  = owed_r;
    inc_nxt   = inc_r;
    beats_nxt = beats_r;
    overflow  = 1'b0;
    if (pop) begin
      owed_nxt[0] = owed_r[0] & ~head_slot;
      if (owed_nxt[0] == '0) begin
        for (int b = 0; b < BEATS - 1; b++) begin
          owed_nxt[b] = owed_r[b+1];
          inc_nxt[b]  = inc_r[b+1];
        end
        owed_nxt[BEATS-1] = '0;
        beats_nxt = beats_r - BEATS_W'(1);
      end
    end
    if (push) begin
      if (beats_nxt < BEATS_W'(BEATS)) begin
        owed_nxt[beats_nxt[BEATS_W-2:0]] = in_window;
        inc_nxt[beats_nxt[BEATS_W-2:0]] = slot_inc;
        beats_nxt = beats_nxt + BEATS_W'(1);
      end else begin
        overflow = 1'b1;
      end
    end
  end

  always_comb begin
    count_nxt = count_r - PENDING_W'(pop);
    if (take) begin
      for (int s = 0; s < BEAT_SLOTS; s++) begin
        count_nxt += PENDING_W'(in_window[s]);
      end
    end
  end

  // WALKS
  // A reset starts a walk in its first cycle after reset. A clear waits
  // until every taken region is counted and then starts one. Every walk
  // lasts ROWS cycles.
  logic [WALK_W-1:0] walk_left_r;
  logic clear_wait_r;
  logic walk_begin;
  logic walking;
  logic clear_starts;

  assign walk_begin = clear_wait_r && count_r == '0;
  assign walking = walk_left_r != '0 || walk_begin;
  assign clear_starts = i_clear && !walking && !clear_wait_r;

  // SHADOW COUNTER
  logic [CNT_W-1:0] shadow_r;
  logic [HIST_INC_W-1:0] head_inc;
  logic [SUM_W-1:0] sum;
  logic reaches_max;
  logic watched_pop;

  always_comb begin
    head_inc = '0;
    for (int s = 0; s < BEAT_SLOTS; s++) begin
      if (head_slot[s]) begin
        head_inc = inc_r[0][s];
      end
    end
  end

  assign sum = SUM_W'(shadow_r) + SUM_W'(head_inc);
  assign reaches_max = sum >= SUM_W'(CNT_MAX);
  assign watched_pop = pop && head_inc != '0;

  // READS
  logic read_watch;
  logic read_watch_r;
  logic read_walk_r;
  logic [HIST_CNT_W-1:0] read_expect;

  assign read_watch  = i_rd && i_rd_sel == {i_watch_row, i_watch_bin};
  assign read_expect = read_walk_r ? '0 : HIST_CNT_W'(shadow_r);

  // HISTORY
  logic count_prev_r;
  logic [1:0] watched_pop_r;  // bit 1 is two cycles back
  logic clear_walk_r;  // the running walk is a clear's
  logic erased_r;  // and it erased a nonzero count
  logic walk_done_r;  // first cycle after a clear walk
  logic two_beats_r;  // two full beats owed since the last walk
  logic full;

  assign full = count_r == PENDING_W'(2 * BEAT_SLOTS);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beats_r       <= '0;
      owed_r        <= '0;
      inc_r         <= '0;
      count_r       <= '0;
      shadow_r      <= '0;
      walk_left_r   <= WALK_W'(ROWS);
      clear_wait_r  <= 1'b0;
      read_watch_r  <= 1'b0;
      read_walk_r   <= 1'b0;
      count_prev_r  <= 1'b0;
      watched_pop_r <= '0;
      clear_walk_r  <= 1'b0;
      erased_r      <= 1'b0;
      walk_done_r   <= 1'b0;
      two_beats_r   <= 1'b0;
    end else begin
      beats_r       <= beats_nxt;
      owed_r        <= owed_nxt;
      inc_r         <= inc_nxt;
      count_r       <= count_nxt;
      read_watch_r  <= read_watch;
      read_walk_r   <= walking;
      count_prev_r  <= i_count;
      watched_pop_r <= {watched_pop_r[0], watched_pop};
      walk_done_r   <= clear_walk_r && walk_left_r == WALK_W'(1);

      if (walk_begin) begin
        shadow_r <= '0;
      end else if (pop) begin
        shadow_r <= reaches_max ? CNT_MAX : sum[CNT_W-1:0];
      end

      if (walk_begin) begin
        walk_left_r <= WALK_W'(ROWS - 1);
      end else if (walk_left_r != '0) begin
        walk_left_r <= walk_left_r - WALK_W'(1);
      end

      if (walk_begin) begin
        clear_wait_r <= 1'b0;
      end else if (clear_starts) begin
        clear_wait_r <= 1'b1;
      end

      if (walk_begin) begin
        two_beats_r <= 1'b0;
      end else if (full) begin
        two_beats_r <= 1'b1;
      end

      if (walk_begin) begin
        clear_walk_r <= 1'b1;
        erased_r     <= shadow_r != '0;
      end else if (walk_left_r == WALK_W'(1)) begin
        clear_walk_r <= 1'b0;
        erased_r     <= 1'b0;
      end
    end
  end

  // CHECKS
  logic beat_ok;
  logic read_ok;
  logic spacing_ok;
  logic taken_ok;
  logic ready_low_ok;
  logic ready_free_ok;
  logic walk_ok;
  logic saturated_ok;
  logic busy_ok;
  logic clk_req_ok;
  logic remaining;
  logic idle;

  assign beat_ok = &slot_ok;
  assign read_ok = !read_watch_r || i_rd_data == read_expect;
  assign spacing_ok = !i_count || !count_prev_r;
  assign taken_ok = !i_count || count_r != '0;
  assign ready_low_ok = !i_ready || (!walking && !clear_wait_r);
  assign ready_free_ok = i_ready || walking || clear_wait_r || beats_r > BEATS_W'(1);
  assign walk_ok = i_walk_start == walk_begin;
  assign saturated_ok = (!i_saturated || i_count) && (!watched_pop || !reaches_max || i_saturated);
  assign remaining = count_r > PENDING_W'(pop);
  assign idle = count_r == '0 && !walking && !clear_wait_r;
  assign busy_ok = (!(remaining || walking || clear_wait_r) || i_busy) && (!idle || !i_busy);
  assign clk_req_ok = i_clk_req || !(i_clear || i_rd || count_r != '0 || walking ||
      clear_wait_r || i_count || i_saturated || i_walk_start);

  // PROPERTIES
`ifdef FORMAL
  logic live_r = 1'b0;
  logic read_prev_r;
  logic read_prev2_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r       <= 1'b1;
      read_prev_r  <= 1'b0;
      read_prev2_r <= 1'b0;
    end else begin
      read_prev_r  <= i_rd;
      read_prev2_r <= read_prev_r;
    end
  end

  m_valid_enabled :
  assume property (@(posedge i_clk) !i_valid || i_enable);
  m_beat_shape :
  assume property (@(posedge i_clk) !i_valid || beat_ok);
  m_first_range :
  assume property (@(posedge i_clk) i_first <= REGION_W'(HIST_FIRST_MAX));
  m_read_spacing :
  assume property (@(posedge i_clk) !i_rd || (!read_prev_r && !read_prev2_r));
  m_read_row :
  assume property (@(posedge i_clk) !i_rd || i_rd_sel[HIST_SEL_W-1:HIST_BIN_W] < HIST_ROW_W'(ROWS));

  a_count_spacing :
  assert property (@(posedge i_clk) !live_r || !i_rst_n || spacing_ok);
  a_count_taken :
  assert property (@(posedge i_clk) !live_r || !i_rst_n || taken_ok);
  a_pending_fits :
  assert property (@(posedge i_clk) !live_r || !i_rst_n || !overflow);
  a_ready_low :
  assert property (@(posedge i_clk) !live_r || !i_rst_n || ready_low_ok);
  a_ready_free :
  assert property (@(posedge i_clk) !live_r || !i_rst_n || ready_free_ok);
  a_walk_start :
  assert property (@(posedge i_clk) !live_r || !i_rst_n || walk_ok);
  a_busy :
  assert property (@(posedge i_clk) !live_r || !i_rst_n || busy_ok);
  a_clock_request :
  assert property (@(posedge i_clk) !live_r || !i_rst_n || clk_req_ok);

  // The control task leaves out the counter values
`ifndef FV_CONTROL
  a_read_value :
  assert property (@(posedge i_clk) !live_r || !i_rst_n || read_ok);
  a_saturated :
  assert property (@(posedge i_clk) !live_r || !i_rst_n || saturated_ok);
`endif
  c_read_counted :
  cover property (@(posedge i_clk) live_r && i_rst_n && read_watch && !walking && watched_pop);
  c_read_counted_two :
  cover property (@(posedge i_clk) live_r && i_rst_n && read_watch && !walking && watched_pop &&
      watched_pop_r[1]);
  c_read_before_count :
  cover property (@(posedge i_clk) live_r && i_rst_n && read_watch_r && !read_walk_r &&
      watched_pop);
  c_saturated :
  cover property (@(posedge i_clk) live_r && i_rst_n && watched_pop && sum > SUM_W'(CNT_MAX));
  c_read_saturated :
  cover property (@(posedge i_clk) live_r && i_rst_n && read_watch_r && !read_walk_r &&
      shadow_r == CNT_MAX);
  c_clear_waits :
  cover property (@(posedge i_clk) live_r && i_rst_n && clear_wait_r && watched_pop);
  c_clear_walk :
  cover property (@(posedge i_clk) live_r && i_rst_n && walk_begin && shadow_r != '0);
  c_read_in_walk :
  cover property (@(posedge i_clk) live_r && i_rst_n && read_watch && walk_left_r != '0 &&
      erased_r);
  c_take_after_walk :
  cover property (@(posedge i_clk) live_r && i_rst_n && walk_done_r && take && slot_inc != '0);
  c_two_beats :
  cover property (@(posedge i_clk) live_r && i_rst_n && full);
  c_walk_after_two_beats :
  cover property (@(posedge i_clk) live_r && i_rst_n && walk_begin && two_beats_r);
`else
  // Outside reset the environment must keep the assumptions of the proof.
  // Read spacing is not checked here, because the branch clock may stop
  // between two reads and then shows them closer than they were.
  m_valid_enabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> i_enable);
  m_beat_shape :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> beat_ok);
  m_first_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_first <= REGION_W'(HIST_FIRST_MAX));

  a_read_value :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_watch |=> i_rd_data == read_expect);
  a_count_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_count |=> !i_count);
  a_count_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_count |-> count_r != '0);
  a_pending_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !overflow);
  a_ready_low :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) walking || clear_wait_r |-> !i_ready);
  a_ready_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ready_free_ok);
  a_walk_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_walk_start == walk_begin);
  a_saturated :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) saturated_ok);
  a_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) busy_ok);
  a_clock_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) clk_req_ok);

  c_read_counted :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) read_watch && !walking && watched_pop);
  c_read_counted_two :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    read_watch && !walking && watched_pop && watched_pop_r[1]);
  c_read_before_count :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    read_watch_r && !read_walk_r && watched_pop);
  c_saturated :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) watched_pop && sum > SUM_W'(CNT_MAX));
  c_read_saturated :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    read_watch_r && !read_walk_r && shadow_r == CNT_MAX);
  c_clear_waits :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) clear_wait_r && watched_pop);
  c_clear_walk :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) walk_begin && shadow_r != '0);
  c_read_in_walk :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    read_watch && walk_left_r != '0 && erased_r);
  c_take_after_walk :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) walk_done_r && take && slot_inc != '0);
  c_two_beats :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) full);
  c_walk_after_two_beats :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) walk_begin && two_beats_r);

  // EVENT COUNTS
  // Printed at the end of every test, so that a log shows what the
  // assertions above were exercised with.
  longint counted = 0;
  longint watched_counts = 0;
  longint reads = 0;
  longint watched_reads = 0;
  longint nonzero_reads = 0;
  longint clears = 0;
  longint saturations = 0;

  always @(posedge i_clk) begin
    if (i_rst_n) begin
      counted += longint'(pop);
      watched_counts += longint'(watched_pop);
      reads += longint'(i_rd);
      watched_reads += longint'(read_watch);
      nonzero_reads += longint'(read_watch_r && read_expect != '0);
      clears += longint'(walk_begin);
      saturations += longint'(watched_pop && reaches_max);
    end
  end

  final begin
    $write("ToT histogram checker: %0d regions counted, %0d into row %0d bin %0d", counted,
           watched_counts, i_watch_row, i_watch_bin);
    $write(", %0d reads, %0d of the watched counter (%0d nonzero)", reads, watched_reads,
           nonzero_reads);
    $display(", %0d clear walks, %0d saturating adds", clears, saturations);
  end
`endif

endmodule
