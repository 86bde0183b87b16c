// Column readout sequencer of one group of six core columns.
module sby_col_seq
  import sby_pkg::*;
#(
    parameter int unsigned GROUP = 0
) (
    input  logic                                           i_clk,
    input  logic                                           i_rst_n,
    input  logic                                           i_clear,
    input  itagl_t                                         i_alloc_ptr,
    input  itagl_t                                         i_head_ptr,
    input  logic        [               7:0]               i_cfg_timeout,
    input  logic        [    EOC_FREE_W-1:0]               i_cfg_watermark,
    // COLUMN REQUESTS
    output logic                                           o_probe,
    output itagl_t                                         o_probe_itag,
    output logic        [CCOL_PER_GROUP-1:0]               o_read,
    output itagl_t                                         o_read_itag,
    output logic        [CCOL_PER_GROUP-1:0]               o_abort,
    output itagl_t                                         o_abort_itag,
    // STATUS ANSWERS
    input  logic        [CCOL_PER_GROUP-1:0]               i_stat_valid,
    input  logic        [CCOL_PER_GROUP-1:0]               i_stat_hits,
    input  itagl_t      [CCOL_PER_GROUP-1:0]               i_stat_itag,
    // REGION BEATS
    input  logic        [CCOL_PER_GROUP-1:0]               i_beat_valid,
    input  itagl_t      [CCOL_PER_GROUP-1:0]               i_beat_itag,
    input  logic        [CCOL_PER_GROUP-1:0][  QROW_W-1:0] i_beat_qrow,
    input  logic        [CCOL_PER_GROUP-1:0][HITMAP_W-1:0] i_beat_hitmap,
    input  logic        [CCOL_PER_GROUP-1:0][  TOTS_W-1:0] i_beat_tot,
    input  logic        [CCOL_PER_GROUP-1:0]               i_beat_last,
    // EOC BUFFER
    output logic                                           o_wr_valid,
    output sby_eoc_wr_t                                    o_wr,
    input  logic        [    EOC_FREE_W-1:0]               i_free_slots,
    // COUNTS AND CLOCK REQUEST
    output logic        [               2:0]               o_timeouts,
    output logic        [  COL_ERRORS_W-1:0]               o_errors,
    output logic                                           o_clk_req
);

  localparam int unsigned COLS = CCOL_PER_GROUP;
  localparam int unsigned SEGS = 2;  // probes in flight
  localparam int unsigned TIMER_W = 8;
  localparam int unsigned COUNT_W = 3;

  // One ITAGL of the group from its probe to its seg_end write.
  typedef struct packed {
    logic               valid;
    itagl_t             itag;
    logic [COLS-1:0]    answered;  // status taken, or column aborted
    logic [COLS-1:0]    aborted;
    logic [COLS-1:0]    to_read;   // answered hits, read not yet issued
    logic               trunc;
    logic [TIMER_W-1:0] timer;     // cycles since the probe
  } seg_t;

  // HELPERS
  function automatic logic [COLS-1:0] lowest_one(input logic [COLS-1:0] mask);
    logic found;
    found      = 1'b0;
    lowest_one = '0;
    for (int c = 0; c < COLS; c++) begin
      if (mask[c] && !found) begin
        lowest_one[c] = 1'b1;
        found         = 1'b1;
      end
    end
  endfunction

  function automatic logic [GCOL_W-1:0] hot_index(input logic [COLS-1:0] hot);
    hot_index = '0;
    for (int c = 0; c < COLS; c++) begin
      if (hot[c]) begin
        hot_index = hot_index | GCOL_W'(c);
      end
    end
  endfunction

  function automatic logic [COUNT_W-1:0] count_ones(input logic [COLS-1:0] mask);
    count_ones = '0;
    for (int c = 0; c < COLS; c++) begin
      count_ones = count_ones + COUNT_W'(mask[c]);
    end
  endfunction

  function automatic logic [TIMER_W-1:0] timer_step(input logic [TIMER_W-1:0] timer);
    timer_step = (&timer) ? timer : timer + TIMER_W'(1);
  endfunction

  // STATE
  seg_t        [        SEGS-1:0]           seg_r;
  seg_t        [        SEGS-1:0]           seg_nxt;
  itagl_t                                   trig_ptr_r;  // ITAGLs already strobed to the matrix
  itagl_t                                   trig_ptr_nxt;
  itagl_t                                   probe_ptr_r;
  itagl_t                                   probe_ptr_nxt;
  logic                                     lap_closed_r;  // a lap behind open_ptr is closed
  logic                                     lap_closed_nxt;

  logic                                     read_open_r;
  logic                                     read_open_nxt;
  logic        [      GCOL_W-1:0]           read_col_r;
  logic        [      GCOL_W-1:0]           read_col_nxt;
  logic                                     read_seen_r;
  logic                                     read_seen_nxt;
  logic        [      QROW_W-1:0]           read_qrow_r;
  logic        [      QROW_W-1:0]           read_qrow_nxt;
  logic        [     TIMER_W-1:0]           read_timer_r;
  logic        [     TIMER_W-1:0]           read_timer_nxt;

  logic                                     wr_valid_r;
  logic                                     wr_valid_nxt;
  sby_eoc_wr_t                              wr_r;
  sby_eoc_wr_t                              wr_nxt;

  logic        [     COUNT_W-1:0]           timeouts_r;
  logic        [     COUNT_W-1:0]           timeouts_nxt;
  logic        [COL_ERRORS_W-1:0]           errors_r;
  logic        [COL_ERRORS_W-1:0]           errors_nxt;

  // COMBINATIONAL
  itagl_t                                   open_ptr;  // oldest ITAGL not yet closed
  logic        [        COLS-1:0]           stat_closed;
  logic        [        COLS-1:0]           beat_closed;
  logic        [        SEGS-1:0]           seg_due;  // wait at or past the bound
  logic        [        SEGS-1:0]           seg_over;  // wait past the bound
  logic        [        SEGS-1:0][COLS-1:0] stat_hit;
  logic        [        SEGS-1:0][COLS-1:0] stat_match;
  logic        [        SEGS-1:0][COLS-1:0] stat_late;
  logic        [        SEGS-1:0][COLS-1:0] seg_abort;
  logic        [        COLS-1:0]           stat_ignore;
  logic        [        COLS-1:0]           stat_error;
  logic        [        COLS-1:0]           read_sel;
  logic        [        COLS-1:0]           beat_of_read;
  logic        [        COLS-1:0]           beat_cut;
  logic        [        COLS-1:0]           beat_take;
  logic        [        COLS-1:0]           beat_ignore;
  logic        [        COLS-1:0]           beat_error;
  logic        [     COUNT_W-1:0]           stat_errors;
  logic        [     COUNT_W-1:0]           beat_errors;
  logic                                     read_beat;
  logic                                     read_take;
  logic                                     read_last;
  logic                                     read_due;
  logic                                     read_over;
  logic                                     read_late;
  logic        [        COLS-1:0]           read_pending;
  logic        [        COLS-1:0]           read_hot;
  logic                                     read_free;
  logic                                     watermark_ok;
  logic                                     read_go;
  logic                                     any_error;
  logic                                     seg_done;
  logic                                     close_region;
  logic                                     close_empty;
  logic                                     seg_close;
  logic                                     probe_go;
  seg_t                                     seg_new;
  seg_t        [        SEGS-1:0]           seg_upd;
  logic        [        SEGS-1:0]           seg_waiting;

  // TIMER COMPARES
  // Only flops and the register port feed these, so they settle in parallel
  // with the column bus checks. A wait past the bound has missed even with an
  // answer in this cycle, which happens in the first cycle of a lowered
  // COL_TIMEOUT or for a column of the second segment held back by an abort.
  always_comb begin
    for (int s = 0; s < SEGS; s++) begin
      seg_due[s]  = seg_r[s].valid && (seg_r[s].timer >= i_cfg_timeout);
      seg_over[s] = seg_r[s].valid && (seg_r[s].timer > i_cfg_timeout);
    end
  end

  assign read_due = read_open_r && (read_timer_r >= i_cfg_timeout);
  assign read_over = read_open_r && (read_timer_r > i_cfg_timeout);

  // ANSWER CLASSIFICATION
  // Anything for an ITAGL that is already closed (late after an abort, or
  // older than the last clear) is ignored without a count, because the
  // columns may still deliver what they had launched. An answer past the
  // bound is dropped the same way, since its column is aborted.
  // Reset keeps no record, so until the open pointer first reaches the upper
  // half of the ITAGL range or a clear comes, only ITAGLs below it are closed.
  assign open_ptr = seg_r[0].valid ? seg_r[0].itag : probe_ptr_r;
  assign lap_closed_nxt = lap_closed_r || i_clear || open_ptr[ITAGL_W-1];

  always_comb begin
    for (int c = 0; c < COLS; c++) begin
      for (int s = 0; s < SEGS; s++) begin
        stat_hit[s][c] = i_stat_valid[c] && seg_r[s].valid && !seg_r[s].answered[c] &&
            (i_stat_itag[c] == seg_r[s].itag);
        stat_match[s][c] = stat_hit[s][c] && !seg_over[s];
      end

      stat_closed[c] = itag_older(i_stat_itag[c], open_ptr) &&
          (lap_closed_r || !i_stat_itag[c][ITAGL_W-1]);
      stat_ignore[c] = stat_closed[c] ||
          (seg_r[0].valid && seg_r[0].aborted[c] && (i_stat_itag[c] == seg_r[0].itag)) ||
          (seg_r[1].valid && seg_r[1].aborted[c] && (i_stat_itag[c] == seg_r[1].itag));
      stat_error[c] = i_stat_valid[c] && !stat_hit[0][c] && !stat_hit[1][c] && !stat_ignore[c];
    end
  end

  // BEAT CHECKS
  assign read_sel = read_open_r ? (COLS'(1) << read_col_r) : '0;

  always_comb begin
    for (int c = 0; c < COLS; c++) begin
      beat_cut[c] = i_beat_valid[c] && read_sel[c] && (i_beat_itag[c] == seg_r[0].itag) &&
          read_over;
      beat_of_read[c] = i_beat_valid[c] && read_sel[c] && (i_beat_itag[c] == seg_r[0].itag) &&
          !read_over;
      beat_take[c] = beat_of_read[c] && (!read_seen_r || (i_beat_qrow[c] > read_qrow_r));
      beat_closed[c] = itag_older(i_beat_itag[c], open_ptr) &&
          (lap_closed_r || !i_beat_itag[c][ITAGL_W-1]);
      beat_ignore[c] = beat_closed[c] || beat_cut[c] ||
          (seg_r[0].valid && seg_r[0].aborted[c] && (i_beat_itag[c] == seg_r[0].itag));
      beat_error[c] = i_beat_valid[c] && !beat_take[c] && !beat_ignore[c];
    end
  end

  assign read_beat = |beat_of_read;
  assign read_take = (|beat_take) && !i_clear;
  assign read_last = |(beat_of_read & i_beat_last);
  assign read_late = read_due && !read_beat;
  assign any_error = (|stat_error) || (|beat_error);

  // TIMEOUTS
  // One abort ITAGL per cycle. The current segment goes first, and a late
  // column of the next segment is aborted in a following cycle, since its
  // timer stays past the limit.
  always_comb begin
    for (int s = 0; s < SEGS; s++) begin
      stat_late[s] = seg_due[s] ? (~seg_r[s].answered & ~stat_match[s]) : '0;
    end

    seg_abort[0] = stat_late[0] | (read_late ? read_sel : '0);
    seg_abort[1] = (seg_abort[0] == '0) ? stat_late[1] : '0;
    if (i_clear) begin
      seg_abort = '0;
    end
  end

  // The ITAGL follows the older segment's aborts alone, which keeps the
  // second segment's answer checks off the output. It is only read with an abort.
  assign o_abort      = seg_abort[0] | seg_abort[1];
  assign o_abort_itag = (seg_abort[0] != '0) ? seg_r[0].itag : seg_r[1].itag;

  // STATUS COUNTS
  // Both counts are registered, so that no path runs from the column bus
  // through the unit to the status counters.
  assign timeouts_nxt = count_ones(o_abort);

  assign stat_errors  = count_ones(stat_error);
  assign beat_errors  = count_ones(beat_error);
  assign errors_nxt   = COL_ERRORS_W'(stat_errors) + COL_ERRORS_W'(beat_errors);

  assign o_timeouts   = timeouts_r;
  assign o_errors     = errors_r;

  // READ ISSUE
  // Columns are read in order, so a column with hits waits for every column
  // below it to answer. The next read may go out on the last beat of the
  // current one.
  assign read_pending = seg_r[0].valid ? (seg_r[0].to_read | ~seg_r[0].answered) : '0;
  assign read_hot     = lowest_one(read_pending) & seg_r[0].to_read;
  assign read_free    = !read_open_r || read_last;
  assign watermark_ok = (i_free_slots >= i_cfg_watermark) || (seg_r[0].itag == i_head_ptr);
  assign read_go      = (read_hot != '0) && read_free && watermark_ok && !i_clear;

  assign o_read       = read_go ? read_hot : '0;
  assign o_read_itag  = seg_r[0].itag;

  // SEGMENT CLOSE
  assign seg_done     = seg_r[0].valid && (&seg_r[0].answered) && (seg_r[0].to_read == '0);
  assign close_region = read_take && read_last && seg_done;
  assign close_empty  = seg_done && !read_open_r && !i_clear;
  assign seg_close    = close_region || close_empty;

  // PROBE ISSUE
  assign probe_go     = (probe_ptr_r != trig_ptr_r) && !seg_r[1].valid && !i_clear;

  assign o_probe      = probe_go;
  assign o_probe_itag = probe_ptr_r;

  always_comb begin
    seg_new       = '0;
    seg_new.valid = 1'b1;
    seg_new.itag  = probe_ptr_r;
    seg_new.timer = TIMER_W'(1);
  end

  // SEGMENT UPDATE
  always_comb begin
    for (int s = 0; s < SEGS; s++) begin
      seg_upd[s] = seg_r[s];
      seg_upd[s].answered = seg_r[s].answered | stat_match[s] | seg_abort[s];
      seg_upd[s].aborted = seg_r[s].aborted | seg_abort[s];
      seg_upd[s].to_read = seg_r[s].to_read | (stat_match[s] & i_stat_hits);
      seg_upd[s].trunc = seg_r[s].trunc || (seg_abort[s] != '0);
      if (seg_r[s].valid && !(&seg_r[s].answered)) begin
        seg_upd[s].timer = timer_step(seg_r[s].timer);
      end
    end

    seg_upd[0].to_read = seg_upd[0].to_read & ~o_read;
    seg_upd[0].trunc   = seg_upd[0].trunc || (seg_r[0].valid && any_error);

    if (i_clear) begin
      seg_nxt = '0;
    end else if (seg_close) begin
      seg_nxt[0] = seg_r[1].valid ? seg_upd[1] : (probe_go ? seg_new : '0);
      seg_nxt[1] = '0;
    end else begin
      seg_nxt[0] = seg_r[0].valid ? seg_upd[0] : (probe_go ? seg_new : '0);
      seg_nxt[1] = seg_r[1].valid ? seg_upd[1] : ((probe_go && seg_r[0].valid) ? seg_new : '0);
    end
  end

  // POINTERS
  always_comb begin
    trig_ptr_nxt  = i_alloc_ptr;
    probe_ptr_nxt = probe_go ? probe_ptr_r + itagl_t'(1) : probe_ptr_r;
    if (i_clear) begin
      probe_ptr_nxt = i_alloc_ptr;
    end
  end

  // OPEN READ
  always_comb begin
    read_open_nxt  = read_open_r;
    read_col_nxt   = read_col_r;
    read_seen_nxt  = read_seen_r;
    read_qrow_nxt  = read_qrow_r;
    read_timer_nxt = read_timer_r;

    if (i_clear) begin
      read_open_nxt = 1'b0;
    end else if (read_go) begin
      read_open_nxt  = 1'b1;
      read_col_nxt   = hot_index(read_hot);
      read_seen_nxt  = 1'b0;
      read_timer_nxt = TIMER_W'(1);
    end else if (read_open_r) begin
      if (read_last || read_late) begin
        read_open_nxt = 1'b0;
      end
      read_timer_nxt = read_beat ? TIMER_W'(1) : timer_step(read_timer_r);
      if (read_take) begin
        read_seen_nxt = 1'b1;
        read_qrow_nxt = i_beat_qrow[read_col_r];
      end
    end
  end

  // EOC WRITE
  always_comb begin
    wr_valid_nxt = read_take || close_empty;
    wr_nxt       = wr_r;
    if (wr_valid_nxt) begin
      wr_nxt.itag       = seg_r[0].itag;
      wr_nxt.has_region = read_take;
      wr_nxt.seg_end    = seg_close;
      wr_nxt.seg_trunc  = seg_upd[0].trunc;
    end
    if (read_take) begin
      wr_nxt.gcol   = read_col_r;
      wr_nxt.qrow   = i_beat_qrow[read_col_r];
      wr_nxt.hitmap = i_beat_hitmap[read_col_r];
      wr_nxt.tot    = i_beat_tot[read_col_r];
    end
  end

  assign o_wr_valid = wr_valid_r;
  assign o_wr       = wr_r;

  // REGISTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seg_r           <= '0;
      trig_ptr_r      <= '0;
      probe_ptr_r     <= '0;
      lap_closed_r    <= 1'b0;
      read_open_r     <= 1'b0;
      read_col_r      <= '0;
      read_seen_r     <= 1'b0;
      read_qrow_r     <= '0;
      read_timer_r    <= '0;
      wr_valid_r      <= 1'b0;
      wr_r.itag       <= '0;
      wr_r.has_region <= 1'b0;
      wr_r.seg_end    <= 1'b0;
      wr_r.seg_trunc  <= 1'b0;
      timeouts_r      <= '0;
      errors_r        <= '0;
    end else begin
      seg_r           <= seg_nxt;
      trig_ptr_r      <= trig_ptr_nxt;
      probe_ptr_r     <= probe_ptr_nxt;
      lap_closed_r    <= lap_closed_nxt;
      read_open_r     <= read_open_nxt;
      read_col_r      <= read_col_nxt;
      read_seen_r     <= read_seen_nxt;
      read_qrow_r     <= read_qrow_nxt;
      read_timer_r    <= read_timer_nxt;
      wr_valid_r      <= wr_valid_nxt;
      wr_r.itag       <= wr_nxt.itag;
      wr_r.has_region <= wr_nxt.has_region;
      wr_r.seg_end    <= wr_nxt.seg_end;
      wr_r.seg_trunc  <= wr_nxt.seg_trunc;
      timeouts_r      <= timeouts_nxt;
      errors_r        <= errors_nxt;
    end
  end

  // Region data is qualified by wr_valid_r and needs no reset
  always_ff @(posedge i_clk) begin
    wr_r.gcol   <= wr_nxt.gcol;
    wr_r.qrow   <= wr_nxt.qrow;
    wr_r.hitmap <= wr_nxt.hitmap;
    wr_r.tot    <= wr_nxt.tot;
  end

  // CLOCK REQUEST
  always_comb begin
    for (int s = 0; s < SEGS; s++) begin
      seg_waiting[s] = seg_r[s].valid && !(&seg_r[s].answered);
    end
  end

  // A count register that is not zero keeps the clock running for one more
  // edge, which returns it to zero. Otherwise the gated clock would hold the
  // count and the status counters would add it again every cycle.
  assign o_clk_req = i_clear || (|i_stat_valid) || (|i_beat_valid) || (trig_ptr_r != i_alloc_ptr) ||
      probe_go || read_go || read_open_r || (|seg_waiting) || close_empty || wr_valid_r ||
      (timeouts_r != '0) || (errors_r != '0);

  // ASSERTIONS
`ifndef SYNTHESIS
  itagl_t end_expect_r;  // next ITAGL owed a seg_end write

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      end_expect_r <= '0;
    end else if (i_clear) begin
      end_expect_r <= i_alloc_ptr;
    end else if (o_wr_valid && o_wr.seg_end) begin
      end_expect_r <= end_expect_r + itagl_t'(1);
    end
  end

  a_seg_end_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_wr_valid && o_wr.seg_end |-> o_wr.itag == end_expect_r)
  else $error("group %0d: seg_end for ITAGL %0d, expected %0d", GROUP, o_wr.itag, end_expect_r);

  a_regionless_ends :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_wr_valid && !o_wr.has_region |-> o_wr.seg_end);

  a_segs_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    seg_r[1].valid |-> seg_r[0].valid && (seg_r[1].itag == seg_r[0].itag + itagl_t'(1)));

  a_probe_ptr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    seg_r[0].valid |-> probe_ptr_r == (seg_r[1].valid ? seg_r[1].itag : seg_r[0].itag) +
        itagl_t'(1));

  a_two_probes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_probe |-> !seg_r[1].valid);

  a_probe_strobed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_probe |-> itag_older(
      o_probe_itag, i_alloc_ptr
  ));

  a_read_one_hot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_read));

  a_read_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_read != '0) |-> !read_open_r || read_last);

  a_read_hits_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_read & ~(seg_r[0].answered & seg_r[0].to_read & ~seg_r[0].aborted)) == '0)
  else $error("group %0d: read of a column without hits", GROUP);

  a_read_in_segment :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_open_r |-> seg_r[0].valid);

  a_abort_one_itag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (seg_abort[0] == '0) || (seg_abort[1] == '0));

  a_abort_itag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (seg_abort[1] != '0) |-> o_abort_itag == seg_r[1].itag);

  a_over_aborts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    seg_over[0] && !i_clear |-> (~seg_r[0].answered & ~seg_abort[0]) == '0)
  else $error("group %0d: column past COL_TIMEOUT not aborted", GROUP);

  a_over_answer_dropped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (!seg_over[0] || ((seg_upd[0].to_read & ~seg_r[0].to_read) == '0)) &&
        (!seg_over[1] || ((seg_upd[1].to_read & ~seg_r[1].to_read) == '0)));

  a_over_read_aborts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    read_over && !i_clear |-> ((o_abort & read_sel) != '0) && !read_take);

  a_bound_answer_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (stat_hit[0] & ~stat_match[0]) != '0 |-> seg_over[0]);

  a_timeouts_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) timeouts_r <= COUNT_W'(COLS));

  a_errors_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) errors_r <= COL_ERRORS_W'(2 * COLS));

  a_timeouts_registered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ##1 timeouts_r == $past(timeouts_nxt));

  a_errors_registered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ##1 errors_r == $past(errors_nxt));

  a_write_in_segment :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_valid_nxt |-> seg_r[0].valid);

  a_gated_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !o_clk_req |-> (seg_nxt == seg_r) && (trig_ptr_nxt == trig_ptr_r) &&
        (probe_ptr_nxt == probe_ptr_r) && (lap_closed_nxt == lap_closed_r) &&
        (read_open_nxt == read_open_r) && (read_col_nxt == read_col_r) &&
        (read_seen_nxt == read_seen_r) && (read_qrow_nxt == read_qrow_r) &&
        (read_timer_nxt == read_timer_r) &&
        (wr_valid_nxt == wr_valid_r) && (wr_nxt == wr_r) && (timeouts_nxt == timeouts_r) &&
        (errors_nxt == errors_r))
  else $error("group %0d: state changes with the clock request low", GROUP);
`endif

endmodule
