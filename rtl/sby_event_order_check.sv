// Checker of the event select output: region, event and stream order, delivery and progress.
module sby_event_order_check
  import sby_pkg::*;
#(
    // The group count shadows the package value so that a reduced build
    // keeps the package names.
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned NUM_GROUPS = sby_pkg::NUM_GROUPS,
    parameter int unsigned STALL_MAX = 2,  // empty output cycles allowed
    localparam int unsigned GROUP_W = $clog2(NUM_GROUPS)
    /* verilator lint_on VARHIDDEN */
) (
    input logic                        i_clk,
    input logic                        i_rst_n,
    input logic                        i_clear,
    // BUILDER OUTPUT
    input logic                        i_sent_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input sby_beat_t                   i_sent_beat,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                        i_sent_ready,
    // SELECTED BEAT
    input logic                        i_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input sby_beat_t                   i_beat,
    /* verilator lint_on UNUSEDSIGNAL */
    input itagl_t     [BEAT_SLOTS-1:0] i_itag,
    input logic                        i_ready,
    // ENTRY TO FOLLOW
    input logic                        i_pick,
    input logic       [   GROUP_W-1:0] i_pick_group,
    /* verilator lint_off UNUSEDSIGNAL */
    input sby_entry_t                  i_pick_ent,
    /* verilator lint_on UNUSEDSIGNAL */
    // EVENT READY TO LEAVE
    input itagl_t                      i_alloc_ptr,
    input itagl_t     [NUM_GROUPS-1:0] i_commit_ptr,
    input logic                        i_drained      // every EoC empty flag is high
);

  localparam int unsigned SEEN_W = 2;
  localparam int unsigned STALL_W = $clog2(STALL_MAX + 2);

  // OUTPUT TRACKING
  // The beat is checked slot by slot against the event, region key and
  // stream state left by the slots before it.
  logic leave;
  itagl_t out_itag_r;
  itagl_t out_itag;
  logic in_event_r;
  logic in_event;
  logic have_region_r;
  logic have_region;
  logic [CCOL_W-1:0] last_ccol_r;
  logic [CCOL_W-1:0] last_ccol;
  logic [QROW_W-1:0] last_qrow_r;
  logic [QROW_W-1:0] last_qrow;
  logic stream_open_r;
  logic stream_open;
  logic [SEEN_W-1:0] seen_r;
  logic [SEEN_W-1:0] seen;
  logic watch_done;
  logic stream_closed;
  logic once_ok;
  logic region_order_ok;
  logic event_order_ok;
  logic stream_ok;

  logic watch_r;
  itagl_t watch_itag_r;
  logic watch_flag_r;  // flag-only entry, so its event must end truncated
  logic [CCOL_W-1:0] watch_ccol_r;
  logic [QROW_W-1:0] watch_qrow_r;

  assign leave = i_valid && i_ready;

  always_comb begin
    out_itag = out_itag_r;
    in_event = in_event_r;
    have_region = have_region_r;
    last_ccol = last_ccol_r;
    last_qrow = last_qrow_r;
    stream_open = stream_open_r;
    seen = seen_r;
    watch_done = 1'b0;
    stream_closed = 1'b0;
    once_ok = 1'b1;
    region_order_ok = 1'b1;
    event_order_ok = 1'b1;
    stream_ok = 1'b1;

    for (int k = 0; k < BEAT_SLOTS; k++) begin
      if (leave && i_beat.slot[k].valid) begin
        stream_ok = stream_ok && !stream_closed;

        // Event start
        if (i_beat.slot[k].ev_start) begin
          event_order_ok = event_order_ok && !in_event;
          stream_ok = stream_ok && (i_beat.slot[k].first_in_stream == !stream_open);
          in_event = 1'b1;
          have_region = 1'b0;
          stream_open = 1'b1;
        end
        event_order_ok = event_order_ok && in_event && (i_itag[k] == out_itag);

        // Region
        if (i_beat.slot[k].has_region) begin
          region_order_ok = region_order_ok && (!have_region ||
              ({i_beat.slot[k].ccol, i_beat.slot[k].qrow} > {last_ccol, last_qrow}));
          have_region = 1'b1;
          last_ccol = i_beat.slot[k].ccol;
          last_qrow = i_beat.slot[k].qrow;
          if (watch_r && !watch_flag_r && (i_itag[k] == watch_itag_r) &&
              (i_beat.slot[k].ccol == watch_ccol_r) && (i_beat.slot[k].qrow == watch_qrow_r)) begin
            once_ok = once_ok && (seen == '0);
            seen = SEEN_W'(1);
          end
        end

        // Event end
        if (i_beat.slot[k].ev_end) begin
          if (watch_r && (i_itag[k] == watch_itag_r)) begin
            once_ok = once_ok && (watch_flag_r ? i_beat.slot[k].ev_trunc : (seen != '0));
            watch_done = 1'b1;
          end
          in_event = 1'b0;
          out_itag = out_itag + itagl_t'(1);
          if (i_beat.slot[k].stream_end) begin
            stream_open   = 1'b0;
            stream_closed = 1'b1;
          end
        end
      end
    end
  end

  // SENT TRACKING
  // What has left the builder, including a beat taken in the cycle of a
  // clear, is all that a clear keeps.
  logic sent_leave;
  itagl_t sent_itag_r;
  itagl_t sent_itag;
  logic sent_in_event_r;
  logic sent_in_event;
  logic sent_stream_open_r;
  logic sent_stream_open;

  assign sent_leave = i_sent_valid && i_sent_ready;

  always_comb begin
    sent_itag = sent_itag_r;
    sent_in_event = sent_in_event_r;
    sent_stream_open = sent_stream_open_r;
    for (int k = 0; k < BEAT_SLOTS; k++) begin
      if (sent_leave && i_sent_beat.slot[k].valid) begin
        if (i_sent_beat.slot[k].ev_start) begin
          sent_in_event = 1'b1;
          sent_stream_open = 1'b1;
        end
        if (i_sent_beat.slot[k].ev_end) begin
          sent_in_event = 1'b0;
          sent_itag = sent_itag + itagl_t'(1);
          if (i_sent_beat.slot[k].stream_end) begin
            sent_stream_open = 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sent_itag_r <= '0;
      sent_in_event_r <= 1'b0;
      sent_stream_open_r <= 1'b0;
    end else begin
      sent_itag_r <= sent_itag;
      sent_in_event_r <= sent_in_event;
      sent_stream_open_r <= sent_stream_open;
    end
  end

  // A clear restarts the output tracking from the sent tracking, so the
  // select must resume with the oldest event whose end has not left the
  // builder. The first region after it is not compared, because the regions
  // sent before the clear are not known here.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_itag_r <= '0;
      in_event_r <= 1'b0;
      have_region_r <= 1'b0;
      last_ccol_r <= '0;
      last_qrow_r <= '0;
      stream_open_r <= 1'b0;
    end else if (i_clear) begin
      out_itag_r <= sent_itag;
      in_event_r <= sent_in_event;
      have_region_r <= 1'b0;
      stream_open_r <= sent_stream_open;
    end else begin
      out_itag_r <= out_itag;
      in_event_r <= in_event;
      have_region_r <= have_region;
      last_ccol_r <= last_ccol;
      last_qrow_r <= last_qrow;
      stream_open_r <= stream_open;
    end
  end

  // WATCHED ENTRY
  // One entry at a time is followed from the pick to the output, where its
  // region must appear once before its event ends.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      watch_r <= 1'b0;
      watch_itag_r <= '0;
      watch_flag_r <= 1'b0;
      watch_ccol_r <= '0;
      watch_qrow_r <= '0;
      seen_r <= '0;
    end else if (!watch_r || watch_done) begin
      watch_r <= i_pick;
      watch_itag_r <= i_pick_ent.itag;
      watch_flag_r <= i_pick_ent.flag_only;
      watch_ccol_r <= CCOL_W'(int'(i_pick_group) * CCOL_PER_GROUP + 1) + CCOL_W'(i_pick_ent.gcol);
      watch_qrow_r <= i_pick_ent.qrow;
      seen_r <= '0;
    end else begin
      seen_r <= seen;
    end
  end

  // PROGRESS
  // The event next to leave is complete once it is allocated, every group's
  // committed pointer has passed it and every stored entry is in view.
  logic [NUM_GROUPS-1:0] passed;
  logic complete;
  logic [STALL_W-1:0] stall_r;

  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      passed[g] = itag_older(out_itag_r, i_commit_ptr[g]);
    end
  end

  assign complete = itag_older(out_itag_r, i_alloc_ptr) && (&passed) && i_drained;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear || !complete || !i_ready || i_valid) begin
      stall_r <= '0;
    end else if (stall_r != '1) begin
      stall_r <= stall_r + STALL_W'(1);
    end
  end

  // PROPERTIES
`ifdef FORMAL
`ifdef FV_ONCE
  a_entry_once :
  assert property (@(posedge i_clk) !i_rst_n || once_ok);
`endif
`ifdef FV_ORDER
  a_region_order :
  assert property (@(posedge i_clk) !i_rst_n || region_order_ok);
  a_event_order :
  assert property (@(posedge i_clk) !i_rst_n || event_order_ok);
  a_stream_order :
  assert property (@(posedge i_clk) !i_rst_n || stream_ok);
`endif
`ifdef FV_PROGRESS
  a_progress :
  assert property (@(posedge i_clk) !i_rst_n || (stall_r <= STALL_W'(STALL_MAX)));
`endif
  c_two_groups :
  cover property (@(posedge i_clk) i_rst_n && leave && i_beat.slot[0].has_region &&
      i_beat.slot[1].has_region && (i_beat.slot[1].ccol > CCOL_W'(CCOL_PER_GROUP)) &&
      (i_beat.slot[0].ccol <= CCOL_W'(CCOL_PER_GROUP)));
  c_two_events :
  cover property (@(posedge i_clk) i_rst_n && leave && i_beat.slot[2].ev_start &&
      i_beat.slot[2].has_region);
  c_watch_seen :
  cover property (@(posedge i_clk) i_rst_n && watch_done && (seen != '0) && (watch_itag_r != '0));
  c_second_stream :
  cover property (@(posedge i_clk) i_rst_n && leave && i_beat.slot[0].first_in_stream &&
      (out_itag_r != '0));
`else
  a_entry_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) leave |-> once_ok);

  a_region_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) leave |-> region_order_ok);

  a_event_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) leave |-> event_order_ok);

  a_stream_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) leave |-> stream_ok);

  a_progress :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stall_r <= STALL_W'(STALL_MAX));
`endif

endmodule
