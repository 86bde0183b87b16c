// Pixel matrix model: marks the hits of each trigger and answers the 48 column buses.
module sby_tb_matrix (
    input  logic              i_clk,
    input  logic              i_smp,
    input  logic              i_rst_n,
    input  logic              i_mat_trig,
    input  logic [ 6:0]       i_mat_trig_itag,
    input  logic              i_mat_clear,
    input  logic [ 7:0]       i_col_probe,
    input  logic [ 7:0][ 6:0] i_col_probe_itag,
    input  logic [47:0]       i_col_read,
    input  logic [ 7:0][ 6:0] i_col_read_itag,
    input  logic [47:0]       i_col_abort,
    input  logic [ 7:0][ 6:0] i_col_abort_itag,
    output logic [47:0]       o_col_stat_valid,
    output logic [47:0]       o_col_stat_hits,
    output logic [47:0][ 6:0] o_col_stat_itag,
    output logic [47:0]       o_col_beat_valid,
    output logic [47:0][ 6:0] o_col_beat_itag,
    output logic [47:0][ 7:0] o_col_beat_qrow,
    output logic [47:0][15:0] o_col_beat_hitmap,
    output logic [47:0][63:0] o_col_beat_tot,
    output logic [47:0]       o_col_beat_last,
    output logic [47:0]       o_hit_or
);
  import sby_tb_pkg::*;

  // MARKS AND PENDING ANSWERS
  sby_tb_region_t marks[NUM_ITAGL*MATRIX_CCOLS][$];
  int status_itagl[MATRIX_CCOLS][$];
  bit status_hits[MATRIX_CCOLS][$];
  longint status_request[MATRIX_CCOLS][$];
  longint status_due[MATRIX_CCOLS][$];
  sby_tb_trigger status_use[MATRIX_CCOLS][$];
  longint hold_until[MATRIX_CCOLS];
  longint last_status_due[MATRIX_CCOLS];
  bit emitted_status[MATRIX_CCOLS];
  bit answered_hits[MATRIX_CCOLS][NUM_ITAGL];
  sby_tb_drain drains[MATRIX_CCOLS][$];
  sby_tb_trigger use_of[NUM_ITAGL];
  bit status_fake[MATRIX_CCOLS][$];
  sby_tb_drain kept_drains[$];

  typedef struct {
    longint due;
    int itagl;
    sby_tb_region_t region;
    bit last;
  } launched_beat_t;
  launched_beat_t launched[MATRIX_CCOLS][$];

  // FAULT KNOBS, SET BY THE TESTS
  int wrong_status_use = -1;  // trigger index whose probe gets an extra answer with another ITAGL
  int wrong_status_ccol = 0;
  int first_beat_error_use = -1;  // trigger index whose first beat carries the next ITAGL
  int first_beat_error_ccol = 0;
  bit keep_after_abort = 0;  // held answers and stalled drains survive an abort

  // CALIBRATION WORKLOAD, SET BY THE TESTS
  // Every accepted trigger without directed hits gets the same whole regions
  // with new random ToT, as in a charge-injection scan.
  bit calib_on = 0;
  bit calib_with_clusters = 0;  // keep the generator's clusters beside the regions
  int calib_first = 0;  // region number, (ccol - 1) x 192 + qrow
  int calib_regions = 256;  // consecutive region numbers from calib_first
  int calib_pixels = 16;  // hit pixels per region
  int calib_tot_low = 0;
  int calib_tot_high = 15;
  sby_tb_rng calib_rng = new(97);

  // SELF-TRIGGERED MODE, SET BY THE TESTS
  // Every strobe marks the hits of cycle T - st_latency. The hits stay in
  // the latency buffer whether or not a strobe takes them.
  bit st_on = 0;
  int st_latency = 128;
  sby_tb_hit_set st_hits[longint];  // by the cycle of their pulses
  bit [47:0] st_pulses[longint];
  sby_tb_hit_set st_empty = new();
  longint st_pulse_cycles = 0;  // cycles with at least one pulse
  real st_hit_rate = 0.0;  // chance that a cycle gets random clusters
  real st_occupancy = 1e-4;  // hit pixels per pixel in such a cycle
  sby_tb_rng st_rng = new(211);

  initial begin
    o_col_stat_valid = '0;
    o_col_stat_hits = '0;
    o_col_stat_itag = '0;
    o_col_beat_valid = '0;
    o_col_beat_itag = '0;
    o_col_beat_qrow = '0;
    o_col_beat_hitmap = '0;
    o_col_beat_tot = '0;
    o_col_beat_last = '0;
    o_hit_or = '0;
    foreach (hold_until[c]) hold_until[c] = 0;
    foreach (beat_cycle[c]) beat_cycle[c] = -1;
    foreach (probe_cycle[c]) probe_cycle[c] = -1;
    foreach (read_cycle[c]) read_cycle[c] = -1;
    foreach (abort_cycle[c]) abort_cycle[c] = -1;
    foreach (last_status_due[c]) last_status_due[c] = 0;
  end

  // A pulse in a group that SELF_TRIG enables, with ENABLE set, judged in
  // the cycle after the pulse
  function automatic bit st_candidate_cycle(longint pulse);
    if (!st_pulses.exists(pulse)) return 0;
    if ((sb.value_at(ADDR_SELF_TRIG, pulse + 1) & SELF_TRIG_ENABLE) == 0) return 0;
    return (st_pulses[pulse] & sb.enabled_columns(pulse + 1)) != 0;
  endfunction

  function automatic int extra_latency();
    return (col_extra_latency > 0) ? timing_rng.below(col_extra_latency + 1) : 0;
  endfunction

  function automatic void drop_status(int column, int index);
    status_itagl[column].delete(index);
    status_hits[column].delete(index);
    status_request[column].delete(index);
    status_due[column].delete(index);
    status_use[column].delete(index);
    status_fake[column].delete(index);
  endfunction

  function automatic bit is_kept(sby_tb_drain drain);
    foreach (kept_drains[i]) if (kept_drains[i] == drain) return 1;
    return 0;
  endfunction

  function automatic void drop_everything();
    foreach (marks[i]) marks[i].delete();
    for (int c = 0; c < MATRIX_CCOLS; c++) begin
      while (status_itagl[c].size() > 0) drop_status(c, 0);
      drains[c].delete();
      kept_drains.delete();
      hold_until[c] = 0;
      for (int t = 0; t < NUM_ITAGL; t++) answered_hits[c][t] = 0;
    end
  endfunction

  // A column has launched the beats of the next two cycles when it sees the
  // clear, so they still arrive. A read seen in the cycle of the clear
  // launches nothing.
  function automatic void keep_launched_beats();
    sby_tb_drain drain;
    launched_beat_t beat;
    longint due;
    for (int c = 0; c < MATRIX_CCOLS; c++) begin
      if (drains[c].size() == 0 || drains[c][0].read_cycle >= cycle) continue;
      drain = drains[c][0];
      due = (drain.next_due > cycle) ? drain.next_due : cycle + 1;
      for (int i = 0; i < drain.regions.size() && due <= cycle + 2; i++) begin
        beat.due = due;
        beat.itagl = drain.itagl;
        beat.region = drain.regions[i];
        beat.last = (i == drain.regions.size() - 1);
        launched[c].push_back(beat);
        due++;
        if (drain.beats_sent + i == 0) due += longint'(drain.stall_after_first);
      end
    end
  endfunction

  // Bus faults that the block must drop, count and flag
  function automatic void inject_beat_error(
      int column, sby_tb_drain drain, sby_tb_region_t region, ref logic [47:0] beat_valid,
      ref logic [47:0][6:0] beat_itag, ref logic [47:0][7:0] beat_qrow,
      ref logic [47:0][15:0] beat_hitmap, ref logic [47:0][63:0] beat_tot,
      ref logic [47:0] beat_last);
    int other;
    drain.use_of.error_column(column);
    case (beat_error_kind)
      BEAT_ERROR_SECOND_COLUMN: begin
        other = (column / GROUP_CCOLS) * GROUP_CCOLS + (column % GROUP_CCOLS + 1) % GROUP_CCOLS;
        beat_valid[other] = 1'b1;
        beat_itag[other] = beat_itag[column];
        beat_qrow[other] = beat_qrow[column];
        beat_hitmap[other] = beat_hitmap[column];
        beat_tot[other] = beat_tot[column];
        beat_last[other] = 1'b0;
      end
      BEAT_ERROR_REPEAT_QROW: begin
        drain.regions.push_front(region);
        beat_last[column] = 1'b0;
      end
      BEAT_ERROR_WRONG_ITAG: begin
        drain.regions.push_front(region);
        beat_itag[column] = beat_itag[column] ^ 7'h01;
        beat_last[column] = 1'b0;
      end
      default: ;
    endcase
  endfunction

  function automatic void calibration_regions(sby_tb_trigger trig);
    sby_tb_hit_set hits = new();
    int hitmap;
    int number;
    bit [63:0] tot;
    if (calib_with_clusters)
      foreach (trig.regions[i])
      hits.add_region(trig.regions[i].ccol, trig.regions[i].qrow, trig.regions[i].hitmap,
                      trig.regions[i].tot);
    for (int r = 0; r < calib_regions; r++) begin
      number = calib_first + r;
      if (number < 0 || number >= MATRIX_CCOLS * MATRIX_QROWS) continue;
      hitmap = 0;
      if (calib_pixels >= 16) hitmap = 'hFFFF;
      else while (popcount16(hitmap) < calib_pixels) hitmap[calib_rng.below(16)] = 1'b1;
      tot = '0;
      for (int p = 0; p < 16; p++)
      tot[4*p+:4] = 4'(calib_tot_low + calib_rng.below(calib_tot_high - calib_tot_low + 1));
      hits.add_region(number / MATRIX_QROWS + 1, number % MATRIX_QROWS, hitmap, tot);
    end
    hits.to_regions(trig.regions);
    trig.num_hits = hits.num_hits();
    trig.count_regions();
  endfunction

  // ANSWERS AND BEATS
  always @(negedge i_clk) begin
    logic [47:0] stat_valid;
    logic [47:0] stat_hits;
    logic [47:0][6:0] stat_itag;
    logic [47:0] beat_valid;
    logic [47:0][6:0] beat_itag;
    logic [47:0][7:0] beat_qrow;
    logic [47:0][15:0] beat_hitmap;
    logic [47:0][63:0] beat_tot;
    logic [47:0] beat_last;
    sby_tb_drain drain;
    sby_tb_region_t region;
    sby_tb_trigger beat_use[MATRIX_CCOLS];
    launched_beat_t launched_beat;
    int stray;
    int column;
    int read_column;
    stat_valid = '0;
    stat_hits = '0;
    stat_itag = '0;
    beat_valid = '0;
    beat_itag = '0;
    beat_qrow = '0;
    beat_hitmap = '0;
    beat_tot = '0;
    beat_last = '0;
    foreach (beat_use[c]) beat_use[c] = null;
    for (int c = 0; c < MATRIX_CCOLS; c++) begin
      emitted_status[c] = 0;
      if (status_due[c].size() > 0 && status_due[c][0] <= cycle && cycle >= hold_until[c]) begin
        stat_valid[c] = 1'b1;
        stat_hits[c]  = status_hits[c][0];
        stat_itag[c]  = 7'(status_itagl[c][0]);
        if (status_fake[c][0]) status_use[c][0].error_column(c);
        else if (status_hits[c][0]) answered_hits[c][status_itagl[c][0]] = 1;
        drop_status(c, 0);
        emitted_status[c] = 1;
      end
      if (launched[c].size() > 0 && launched[c][0].due <= cycle) begin
        launched_beat = launched[c].pop_front();
        beat_valid[c] = 1'b1;
        beat_itag[c] = 7'(launched_beat.itagl);
        beat_qrow[c] = 8'(launched_beat.region.qrow);
        beat_hitmap[c] = 16'(launched_beat.region.hitmap);
        beat_tot[c] = launched_beat.region.tot;
        beat_last[c] = launched_beat.last;
        launched_beats++;
      end else if (drains[c].size() > 0 && drains[c][0].next_due <= cycle) begin
        drain = drains[c][0];
        region = drain.regions.pop_front();
        beat_valid[c] = 1'b1;
        beat_itag[c] = 7'(drain.itagl);
        beat_qrow[c] = 8'(region.qrow);
        beat_hitmap[c] = 16'(region.hitmap);
        beat_tot[c] = region.tot;
        beat_last[c] = drain.regions.size() == 0;
        if (drain.use_of.index == first_beat_error_use && c == first_beat_error_ccol - 1 &&
            drain.beats_sent == 0) begin
          beat_itag[c] = beat_itag[c] + 7'd1;
          drain.use_of.error_column(c);
        end
        if (drain.use_of.index == beat_error_use && drain.beats_sent == 1 &&
            !drain.use_of.cause_column_error)
          inject_beat_error(c, drain, region, beat_valid, beat_itag, beat_qrow, beat_hitmap,
                            beat_tot, beat_last);
        beat_use[c]   = drain.use_of;
        beat_cycle[c] = cycle;
        drain.last_qrow = region.qrow;
        drain.beats_sent++;
        drain.last_activity = cycle;
        drain.next_due = cycle + 1;
        if (col_gap_percent > 0 && timing_rng.percent(col_gap_percent))
          drain.next_due += longint'(1 + timing_rng.below(3));
        if (drain.beats_sent == 1) drain.next_due += longint'(drain.stall_after_first);
        if (beat_last[c]) begin
          void'(drains[c].pop_front());
          for (int i = kept_drains.size() - 1; i >= 0; i--)
          if (kept_drains[i] == drain) kept_drains.delete(i);
        end
      end else if (drains[c].size() > 0 && drains[c][0].use_of.index == gap_beat_use &&
                   c == gap_beat_ccol - 1 && drains[c][0].beats_sent == gap_beat_after &&
                   gap_beat_sent < 0) begin
        // Beat with a chosen ITAGL in a gap of the read, one qrow above its last beat
        beat_valid[c] = 1'b1;
        beat_itag[c] = 7'(gap_beat_itagl);
        beat_qrow[c] = 8'(drains[c][0].last_qrow + 1);
        beat_hitmap[c] = 16'(1 + timing_rng.below('hFFFF));
        beat_tot[c] = {timing_rng.next(), timing_rng.next()};
        beat_last[c] = 1'b0;
        gap_beat_sent = cycle;
      end
    end

    // Single beats placed by the tests
    foreach (extra_beats[i]) begin
      if (extra_beats[i].at != cycle) continue;
      column = extra_beats[i].ccol - 1;
      if (beat_valid[column])
        tb_fail($sformatf("extra beat on ccol %0d in cycle %0d meets a beat of the column",
                          column + 1, cycle));
      beat_valid[column] = 1'b1;
      beat_itag[column] = 7'(extra_beats[i].itagl);
      beat_qrow[column] = 8'(extra_beats[i].qrow);
      beat_hitmap[column] = 16'(extra_beats[i].hitmap);
      beat_tot[column] = {timing_rng.next(), timing_rng.next()};
      beat_last[column] = extra_beats[i].last;
    end
    while (extra_beats.size() > 0 && extra_beats[0].at <= cycle) void'(extra_beats.pop_front());

    // Stray copy of the group's beat on another column, at a chosen cycle
    if (stray_beat_cycle == cycle) begin
      stray = stray_beat_ccol - 1;
      for (int k = 0; k < GROUP_CCOLS; k++) begin
        column = (stray / GROUP_CCOLS) * GROUP_CCOLS + k;
        if (column != stray && beat_valid[column] && !beat_valid[stray]) begin
          beat_valid[stray] = 1'b1;
          beat_itag[stray] = beat_itag[column];
          beat_qrow[stray] = beat_qrow[column];
          beat_hitmap[stray] = beat_hitmap[column];
          beat_tot[stray] = beat_tot[column];
          beat_last[stray] = 1'b0;
          beat_use[column].error_column(column);
          stray_beat_sent = cycle;
        end
      end
    end

    // Burst of bus errors in one group and one cycle: a status answer with a
    // wrong ITAGL on every column without a real one, and with burst_beats a
    // copy of the read column's beat on every other column
    if (burst_cycle == cycle) begin
      read_column = -1;
      for (int k = 0; k < GROUP_CCOLS; k++)
      if (beat_valid[burst_group*GROUP_CCOLS+k] && beat_use[burst_group*GROUP_CCOLS+k] != null)
        read_column = burst_group * GROUP_CCOLS + k;
      if (read_column < 0) tb_fail($sformatf("no beat in group %0d for the burst", burst_group));
      for (int k = 0; k < GROUP_CCOLS; k++) begin
        column = burst_group * GROUP_CCOLS + k;
        if (!stat_valid[column]) begin
          stat_valid[column] = 1'b1;
          stat_hits[column]  = 1'b1;
          stat_itag[column]  = 7'(burst_status_itagl);
          burst_errors++;
        end
        if (burst_beats && column != read_column && !beat_valid[column]) begin
          beat_valid[column] = 1'b1;
          beat_itag[column] = beat_itag[read_column];
          beat_qrow[column] = beat_qrow[read_column];
          beat_hitmap[column] = beat_hitmap[read_column];
          beat_tot[column] = beat_tot[read_column];
          beat_last[column] = 1'b0;
          burst_errors++;
        end
      end
      beat_use[read_column].error_column(read_column);
    end

    for (int g = 0; g < COLUMN_GROUPS; g++)
    if (stat_valid[g*GROUP_CCOLS+:GROUP_CCOLS] != 0 &&
        beat_valid[g*GROUP_CCOLS+:GROUP_CCOLS] != 0)
      overlap_cycles++;
    if (stat_valid != 0 || beat_valid != 0) last_activity = cycle;
    o_col_stat_valid  <= stat_valid;
    o_col_stat_hits   <= stat_hits;
    o_col_stat_itag   <= stat_itag;
    o_col_beat_valid  <= beat_valid;
    o_col_beat_itag   <= beat_itag;
    o_col_beat_qrow   <= beat_qrow;
    o_col_beat_hitmap <= beat_hitmap;
    o_col_beat_tot    <= beat_tot;
    o_col_beat_last   <= beat_last;
  end

  // HIT-OR PULSES
  always @(negedge i_clk) begin
    bit [47:0] pulses;
    longint oldest;
    sby_tb_hit_set hits;
    pulses = '0;
    if (st_hit_rate > 0.0 && st_rng.uniform() < st_hit_rate) begin
      hits = sb.gen.random_hits(st_occupancy);
      if (hits.num_hits() > 0) begin
        if (!st_hits.exists(cycle)) st_hits[cycle] = new();
        foreach (hits.tot_of_pixel[p]) st_hits[cycle].tot_of_pixel[p] = hits.tot_of_pixel[p];
      end
    end
    if (st_hits.exists(cycle)) begin
      hits = st_hits[cycle];
      foreach (hits.tot_of_pixel[p]) pulses[(p%MATRIX_COLS)/8] = 1'b1;
    end
    if (pulses != 0) begin
      st_pulses[cycle] = pulses;
      st_pulse_cycles++;
      last_activity = cycle;
    end
    o_hit_or <= pulses;

    // Nothing older than the longest delay can be marked
    while (st_hits.first(oldest) && oldest < cycle - 2048) st_hits.delete(oldest);
    while (st_pulses.first(oldest) && oldest < cycle - 2048) st_pulses.delete(oldest);
  end

  // REQUESTS FROM THE BLOCK
  always @(posedge i_smp) begin
    sby_tb_trigger trig;
    sby_tb_drain drain;
    int itagl;
    int outstanding;
    int reads;
    int column;
    longint due;
    longint timeout;
    int directed;
    longint marked;
    sby_tb_hit_set latency_hits;

    // Self-trigger prediction
    sb.st_cycle(cycle, o_hit_or, !i_rst_n);

    // Trigger strobe
    directed = sb.gen.directed.size();
    marked = cycle - longint'(st_latency);

    // A strobe that no trigger command can own is a self-trigger's, whatever
    // the predictor holds, so it is checked ahead of the scoreboard
    if (st_on && i_rst_n && i_mat_trig && sb.strobe_is_self(cycle) && !st_candidate_cycle(marked))
      tb_fail($sformatf(
              "strobe in cycle %0d with no trigger command to own it marks cycle %0d, which had no pulse in an enabled group with ENABLE set",
              cycle,
              marked
              ));

    latency_hits = null;
    if (st_on) latency_hits = st_hits.exists(marked) ? st_hits[marked] : st_empty;
    trig = sb.trigger_slot(cycle, i_mat_trig, int'(i_mat_trig_itag), latency_hits);
    if (trig != null && st_on && sb.last_slot_self &&
        (!st_pulses.exists(marked) || (st_pulses[marked] & sb.enabled_columns(marked + 1)) == 0))
      tb_fail($sformatf(
              "self-trigger strobe in cycle %0d marks cycle %0d, which had no pulse in an enabled group",
              cycle,
              marked
              ));
    if (trig != null && calib_on && sb.gen.directed.size() == directed) calibration_regions(trig);
    if (trig != null) begin
      itagl = trig.itagl;
      for (int c = 0; c < MATRIX_CCOLS; c++) begin
        if (marks[itagl*MATRIX_CCOLS+c].size() != 0)
          tb_fail(
              $sformatf(
              "ITAGL %0d allocated while ccol %0d still holds marks of its last use", itagl, c + 1
              ));
        foreach (drains[c][i])
        if (drains[c][i].itagl == itagl)
          tb_fail($sformatf(
                  "ITAGL %0d allocated while ccol %0d still drains its last use", itagl, c + 1));
        answered_hits[c][itagl] = 0;
      end
      use_of[itagl] = trig;
      foreach (trig.regions[i])
      marks[itagl*MATRIX_CCOLS+trig.regions[i].ccol-1].push_back(trig.regions[i]);
    end

    // Probes
    for (int g = 0; g < COLUMN_GROUPS; g++) begin
      if (!i_col_probe[g]) continue;
      itagl = int'(i_col_probe_itag[g]);
      if (use_of[itagl] == null)
        tb_fail($sformatf("group %0d probes ITAGL %0d, which no trigger strobe has marked", g, itagl
                ));
      for (int k = 0; k < GROUP_CCOLS; k++) begin
        column = g * GROUP_CCOLS + k;
        outstanding = status_due[column].size() + int'(emitted_status[column]);
        if (outstanding >= 2)
          tb_fail($sformatf("group %0d probes ITAGL %0d with two probes outstanding", g, itagl));
        due = cycle + longint'(2 + extra_latency());
        if (due <= last_status_due[column]) due = last_status_due[column] + 1;

        // Extra answer with the next ITAGL, in the cycle before the real one.
        // An older ITAGL would be a legal late answer, dropped without a count.
        if (use_of[itagl].index == wrong_status_use && column == wrong_status_ccol - 1) begin
          status_itagl[column].push_back((itagl + 1) % NUM_ITAGL);
          status_hits[column].push_back(1'b1);
          status_request[column].push_back(cycle);
          status_due[column].push_back(due);
          status_use[column].push_back(use_of[itagl]);
          status_fake[column].push_back(1'b1);
          due++;
        end

        last_status_due[column] = due;
        status_fake[column].push_back(1'b0);
        status_itagl[column].push_back(itagl);
        status_hits[column].push_back(marks[itagl*MATRIX_CCOLS+column].size() != 0);
        status_request[column].push_back(cycle);
        status_due[column].push_back(due);
        status_use[column].push_back(use_of[itagl]);
        probe_cycle[column] = cycle;
        if (stall_kind == STALL_STATUS && use_of[itagl].index == stall_use &&
            column == stall_ccol - 1)
          hold_until[column] = cycle + longint'(2 + stall_cycles);
        if (use_of[itagl].index == hold_status_use && column == hold_status_ccol - 1)
          hold_until[column] = hold_status_until;
      end
    end

    // Reads
    for (int g = 0; g < COLUMN_GROUPS; g++) begin
      reads = 0;
      for (int k = 0; k < GROUP_CCOLS; k++) reads += int'(i_col_read[g*GROUP_CCOLS+k]);
      if (reads > 1) tb_fail($sformatf("group %0d reads %0d columns in one cycle", g, reads));
    end
    for (int c = 0; c < MATRIX_CCOLS; c++) begin
      if (!i_col_read[c]) continue;
      itagl = int'(i_col_read_itag[c/GROUP_CCOLS]);
      if (!answered_hits[c][itagl])
        tb_fail($sformatf(
                "ccol %0d read for ITAGL %0d without a status answer with hits", c + 1, itagl));
      for (int k = 0; k < GROUP_CCOLS; k++) begin
        column = (c / GROUP_CCOLS) * GROUP_CCOLS + k;
        if (drains[column].size() > 0 && !is_kept(drains[column][$]))
          tb_fail($sformatf("ccol %0d read while ccol %0d still sends beats", c + 1, column + 1));
      end
      if (marks[itagl*MATRIX_CCOLS+c].size() == 0)
        tb_fail($sformatf("ccol %0d read for ITAGL %0d holds no marks", c + 1, itagl));
      drain = new(itagl, use_of[itagl], cycle, cycle + longint'(2 + extra_latency()));
      drain.regions = marks[itagl*MATRIX_CCOLS+c];
      marks[itagl*MATRIX_CCOLS+c].delete();
      if (stall_kind == STALL_BEAT && use_of[itagl].index == stall_use && c == stall_ccol - 1)
        drain.stall_after_first = stall_cycles;
      if (stall_kind == STALL_FIRST_BEAT && use_of[itagl].index == stall_use &&
          c == stall_ccol - 1)
        drain.next_due += longint'(stall_cycles);
      read_cycle[c] = cycle;
      drains[c].push_back(drain);
      answered_hits[c][itagl] = 0;
    end

    // Aborts
    for (int c = 0; c < MATRIX_CCOLS; c++) begin
      if (!i_col_abort[c]) continue;
      itagl = int'(i_col_abort_itag[c/GROUP_CCOLS]);
      marks[itagl*MATRIX_CCOLS+c].delete();
      for (int i = drains[c].size() - 1; i >= 0; i--)
      if (drains[c][i].itagl == itagl) begin
        if (keep_after_abort) kept_drains.push_back(drains[c][i]);
        else drains[c].delete(i);
      end
      if (!keep_after_abort)
        for (int i = status_itagl[c].size() - 1; i >= 0; i--)
        if (status_itagl[c][i] == itagl) drop_status(c, i);
      answered_hits[c][itagl] = 0;
      abort_cycle[c] = cycle;
      aborts_seen++;
    end

    // Clear, after the strobe of the same cycle
    if (i_mat_clear) begin
      if (launch_through_clear) keep_launched_beats();
      drop_everything();
      sb.on_clear(cycle);
    end

    // Answers past the timeout are a legal cause of truncation
    timeout = longint'(sb.col_timeout());
    for (int c = 0; c < MATRIX_CCOLS; c++) begin
      foreach (status_request[c][i])
      if (cycle - status_request[c][i] >= timeout - 2) status_use[c][i].late_column(c);
      if (drains[c].size() > 0 && cycle - drains[c][0].last_activity >= timeout - 2)
        drains[c][0].use_of.late_column(c);
    end

    if (i_mat_trig || i_col_probe != 0 || i_col_read != 0 || i_col_abort != 0)
      last_activity = cycle;
  end
endmodule
