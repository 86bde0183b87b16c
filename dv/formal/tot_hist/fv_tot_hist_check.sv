// ToT histogram checker of one watched counter, proved by sby and bound into the top-level testbench.
module fv_tot_hist_check
  import sby_pkg::*;
#(
    parameter int unsigned ROWS = HIST_ROWS,
    parameter int unsigned CNT_W = HIST_CNT_W,
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1,
    localparam int unsigned QUEUE_DEPTH = 2,
    localparam int unsigned REGION_BITS = ROW_W + HITMAP_W + TOTS_W  // row, hitmap, ToT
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
    input logic      [HIST_BIN_W-1:0] i_watch_bin,   // held constant

    // UNIT STATE
    input logic [QUEUE_DEPTH-1:0][BEAT_SLOTS-1:0][REGION_BITS-1:0] i_queue_region,
    input logic [QUEUE_DEPTH-1:0][BEAT_SLOTS-1:0] i_queue_pending,
    input logic i_queue_head,
    input logic [1:0] i_queue_count,
    input logic i_read_flight,
    input logic i_add_valid,
    input logic [ROW_W-1:0] i_add_row,
    input logic [HIST_BINS-1:0][HIST_INC_W-1:0] i_add_inc,
    input logic [HIST_BINS-1:0][CNT_W-1:0] i_sram_counts,  // macro output
    input logic [HIST_BINS-1:0][CNT_W-1:0] i_read_counts,
    input logic i_write_pending,
    input logic i_last_valid,
    input logic [ROW_W-1:0] i_last_row,
    input logic [HIST_BINS-1:0][CNT_W-1:0] i_last_counts,
    input logic i_walk,
    input logic [ROW_W-1:0] i_walk_row,
    input logic i_clear_pending,
    input logic [CNT_W-1:0] i_array_count  // watched counter in the SRAM array
);

  localparam int unsigned BEATS = 4;  // two held and two with adds in flight
  localparam int unsigned BEATS_W = $clog2(BEATS) + 1;
  localparam int unsigned PENDING_W = $clog2(BEATS * BEAT_SLOTS + 1);
  localparam int unsigned WALK_W = $clog2(ROWS + 1);
  localparam int unsigned SUM_W = ((CNT_W > HIST_INC_W) ? CNT_W : HIST_INC_W) + 1;
  localparam logic [CNT_W-1:0] CNT_MAX = '1;

  function automatic logic [HIST_INC_W-1:0] bin_hits(input logic [HITMAP_W-1:0] hitmap,
                                                     input logic [TOTS_W-1:0] tot,
                                                     input logic [HIST_BIN_W-1:0] bin);
    bin_hits = '0;
    for (int p = 0; p < HITMAP_W; p++) begin
      bin_hits += HIST_INC_W'(hitmap[p] && tot[TOT_W*p+:TOT_W] == bin);
    end
  endfunction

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

    assign hits = bin_hits(slot.hitmap, slot.tot, i_watch_bin);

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

  // UNIT STATE AGAINST THE PENDING LIST
  // The oldest owed regions have left the unit's queue, one behind o_count
  // and one in the SRAM read or the add. Dropping them from the list must
  // leave the queue, beat by beat, with the same increments.
  typedef struct packed {
    logic [BEATS_W-1:0] beats;
    logic [BEATS-1:0][BEAT_SLOTS-1:0] owed;
    logic [BEATS-1:0][BEAT_SLOTS-1:0][HIST_INC_W-1:0] inc;
  } list_t;

  function automatic logic [BEAT_SLOTS-1:0] oldest_slot(input list_t list);
    oldest_slot = list.owed[0] & ~(list.owed[0] - BEAT_SLOTS'(1));
  endfunction

  function automatic logic [HIST_INC_W-1:0] oldest_inc(input list_t list);
    logic [BEAT_SLOTS-1:0] oldest;
    oldest = oldest_slot(list);
    oldest_inc = '0;
    for (int s = 0; s < BEAT_SLOTS; s++) begin
      if (oldest[s]) begin
        oldest_inc = list.inc[0][s];
      end
    end
  endfunction

  function automatic list_t drop_oldest(input list_t list);
    drop_oldest = list;
    drop_oldest.owed[0] = list.owed[0] & ~oldest_slot(list);
    if (drop_oldest.owed[0] == '0 && list.beats != '0) begin
      for (int b = 0; b < BEATS - 1; b++) begin
        drop_oldest.owed[b] = list.owed[b+1];
        drop_oldest.inc[b]  = list.inc[b+1];
      end
      drop_oldest.owed[BEATS-1] = '0;
      drop_oldest.beats = list.beats - BEATS_W'(1);
    end
  endfunction

  logic [1:0] staged;
  list_t owed_list;
  list_t after_one;
  list_t after_two;
  list_t rest;  // the queue's share
  logic [HIST_INC_W-1:0] stage_list_inc;  // of the region in the read or the add
  logic [QUEUE_DEPTH-1:0][BEAT_SLOTS-1:0] queue_owed;  // from the head
  logic [QUEUE_DEPTH-1:0][BEAT_SLOTS-1:0][HIST_INC_W-1:0] queue_inc;
  logic [CNT_W-1:0] shadow_counted;  // with this cycle's count
  logic [CNT_W-1:0] unit_value;
  logic last_watched;
  logic add_watched;
  logic [HIST_INC_W-1:0] add_inc;
  logic row_cleared;

  assign staged = 2'(i_count) + 2'(i_read_flight || i_add_valid);
  assign owed_list = {beats_r, owed_r, inc_r};
  assign after_one = drop_oldest(owed_list);
  assign after_two = drop_oldest(after_one);
  assign stage_list_inc = i_count ? oldest_inc(after_one) : oldest_inc(owed_list);

  always_comb begin
    case (staged)
      2'd0: rest = owed_list;
      2'd1: rest = after_one;
      default: rest = after_two;
    endcase
  end

  // The queue has two entries, so the second is the one after the head.
  for (genvar q = 0; q < QUEUE_DEPTH; q++) begin : g_queue
    logic entry;

    assign entry = i_queue_head ^ 1'(q);
    assign queue_owed[q] = i_queue_pending[entry];

    for (genvar s = 0; s < BEAT_SLOTS; s++) begin : g_slot
      logic [REGION_BITS-1:0] region;
      logic [ HIST_INC_W-1:0] hits;

      assign region = i_queue_region[entry][s];
      assign hits = bin_hits(region[TOTS_W+:HITMAP_W], region[TOTS_W-1:0], i_watch_bin);
      assign queue_inc[q][s] =
          (HIST_ROW_W'(region[REGION_BITS-1-:ROW_W]) == i_watch_row) ? hits : '0;
    end
  end

  assign shadow_counted = pop ? (reaches_max ? CNT_MAX : sum[CNT_W-1:0]) : shadow_r;
  assign last_watched = i_last_valid && HIST_ROW_W'(i_last_row) == i_watch_row;
  assign add_watched = HIST_ROW_W'(i_add_row) == i_watch_row;
  assign add_inc = add_watched ? i_add_inc[i_watch_bin] : '0;
  assign unit_value = last_watched ? i_last_counts[i_watch_bin] : i_array_count;
  assign row_cleared = !i_walk || HIST_ROW_W'(i_walk_row) > i_watch_row;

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

  // INVARIANTS
  // These tie the unit's state to the checker's, so that the checks above
  // can be proved by induction.
  logic list_ok;
  logic unit_list_ok;
  logic stages_ok;
  logic unit_walk_ok;
  logic unit_ready_ok;
  logic unit_busy_ok;
  logic walk_state_ok;
  logic queue_inc_ok;
  logic stage_inc_ok;
  logic value_ok;
  logic written_ok;
  logic read_data_ok;
  logic [PENDING_W-1:0] owed_total;

  always_comb begin
    owed_total = '0;
    list_ok = beats_r <= BEATS_W'(BEATS);
    for (int b = 0; b < BEATS; b++) begin
      list_ok &= (BEATS_W'(b) < beats_r) == (owed_r[b] != '0);
      for (int s = 0; s < BEAT_SLOTS; s++) begin
        owed_total += PENDING_W'(owed_r[b][s]);
      end
    end
    list_ok &= owed_total == count_r;
  end

  always_comb begin
    unit_list_ok = count_r >= PENDING_W'(staged) && rest.beats == BEATS_W'(i_queue_count);
    queue_inc_ok = 1'b1;
    for (int q = 0; q < QUEUE_DEPTH; q++) begin
      if (2'(q) < i_queue_count) begin
        unit_list_ok &= rest.owed[q] == queue_owed[q];
        for (int s = 0; s < BEAT_SLOTS; s++) begin
          queue_inc_ok &= !queue_owed[q][s] || rest.inc[q][s] == queue_inc[q][s];
        end
      end
    end
  end

  assign stages_ok = !(i_read_flight && i_add_valid) && !(i_count && i_add_valid) &&
      (!i_write_pending || i_last_valid) && i_queue_count <= 2'(QUEUE_DEPTH);
  assign unit_walk_ok = (!i_walk || (i_queue_count == '0 && !i_read_flight && !i_add_valid &&
      !i_write_pending && !i_last_valid && !i_clear_pending && !i_count)) &&
      (i_walk || i_walk_row == '0) && (!i_walk_start || (i_walk && i_walk_row == '0));
  assign unit_ready_ok = i_ready == (!i_walk && !i_clear_pending &&
      i_queue_count < 2'(QUEUE_DEPTH));
  assign unit_busy_ok = i_busy == (i_queue_count != '0 || i_read_flight || i_add_valid ||
      i_walk || i_clear_pending);
  assign walk_state_ok = walking == i_walk && clear_wait_r == (i_clear_pending || i_walk_start) &&
      walk_left_r == ((i_walk && !i_walk_start) ? WALK_W'(ROWS) - WALK_W'(i_walk_row) : '0) &&
      (!i_walk || i_walk_start || shadow_r == '0);

  // Counter values
  assign stage_inc_ok = !(i_read_flight || i_add_valid) || stage_list_inc == add_inc;
  assign value_ok = !row_cleared || unit_value == shadow_counted;
  assign written_ok = !last_watched || i_write_pending ||
      i_array_count == i_last_counts[i_watch_bin];
  assign read_data_ok = !add_watched || last_watched ||
      ((!i_read_flight || i_sram_counts[i_watch_bin] == i_array_count) &&
       (!i_add_valid || i_read_counts[i_watch_bin] == i_array_count));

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

  // The invariants are asserted only in the prove task, which proves them.
  // With them the bmc task ran about twenty times longer.
`ifdef FV_INVARIANTS
  a_list_shape :
  assert property (@(posedge i_clk) !live_r || !i_rst_n || list_ok);
  a_unit_list :
  assert property (@(posedge i_clk) !live_r || !i_rst_n || unit_list_ok);
  a_unit_stages :
  assert property (@(posedge i_clk) !live_r || !i_rst_n || stages_ok);
  a_unit_walk :
  assert property (@(posedge i_clk) !live_r || !i_rst_n || unit_walk_ok);
  a_unit_ready :
  assert property (@(posedge i_clk) !live_r || !i_rst_n || unit_ready_ok);
  a_unit_busy :
  assert property (@(posedge i_clk) !live_r || !i_rst_n || unit_busy_ok);
  a_walk_state :
  assert property (@(posedge i_clk) !live_r || !i_rst_n || walk_state_ok);
`ifndef FV_CONTROL
  a_queue_increments :
  assert property (@(posedge i_clk) !live_r || !i_rst_n || queue_inc_ok);
  a_stage_increment :
  assert property (@(posedge i_clk) !live_r || !i_rst_n || stage_inc_ok);
  a_unit_value :
  assert property (@(posedge i_clk) !live_r || !i_rst_n || value_ok);
  a_unit_written :
  assert property (@(posedge i_clk) !live_r || !i_rst_n || written_ok);
  a_read_data :
  assert property (@(posedge i_clk) !live_r || !i_rst_n || read_data_ok);
`endif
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
  a_list_shape :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) list_ok);
  a_unit_list :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) unit_list_ok);
  a_unit_stages :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stages_ok);
  a_unit_walk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) unit_walk_ok);
  a_unit_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) unit_ready_ok);
  a_unit_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) unit_busy_ok);
  a_walk_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) walk_state_ok);
  a_queue_increments :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) queue_inc_ok);
  a_stage_increment :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stage_inc_ok);
  a_unit_value :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) value_ok);
  a_unit_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) written_ok);
  a_read_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_data_ok);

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
