// Item order of a back-end beat stream, shared by the limit and mark checkers.
package fv_beat_rules_pkg;
  import sby_pkg::*;

  // Order state after the items seen so far
  typedef struct packed {
    logic in_event;
    logic stream_open;
    logic have_region;  // the open event has a region
    logic [CCOL_W-1:0] ccol;  // its last region
    logic [QROW_W-1:0] qrow;
    logic ccol_closed;  // that region ended its segment
  } fv_order_t;

  typedef struct packed {
    logic ok;
    fv_order_t next;
  } fv_step_t;

  // Steps the order state over one beat and says whether every item of the
  // beat may follow the items before it. With check_marks the mark fields
  // must still be clear, and with idle_zero the unused slots must be zero.
  function automatic fv_step_t beat_step(input fv_order_t state, input sby_beat_t beat,
                                         input logic [BEAT_SLOTS-1:0] seg_last,
                                         input logic check_marks, input logic idle_zero);
    fv_step_t result;
    sby_slot_t slot;
    logic ended;  // a stream end was seen earlier in the beat

    result.ok = beat.slot[0].valid;
    result.next = state;
    ended = 1'b0;
    for (int k = 0; k < BEAT_SLOTS; k++) begin
      slot = beat.slot[k];
      if (!slot.valid) begin
        result.ok = result.ok && (!idle_zero || (slot == '0));
        if (k + 1 < BEAT_SLOTS) begin
          result.ok = result.ok && !beat.slot[(k+1)%BEAT_SLOTS].valid;
        end
      end else begin
        result.ok = result.ok && !ended;
        result.ok = result.ok && (slot.ev_start || slot.has_region || slot.ev_end);
        if (check_marks) begin
          result.ok = result.ok && !slot.islast && !slot.isneighbor && !slot.first_in_ccol;
        end
        result.ok = result.ok && (slot.has_region ||
            ((slot.ccol == '0) && (slot.qrow == '0) && (slot.hitmap == '0) && (slot.tot == '0)));

        // Event start
        result.ok = result.ok && (slot.first_in_stream == (slot.ev_start && !result.next.stream_open));
        if (slot.ev_start) begin
          result.ok = result.ok && !result.next.in_event;
          result.next.in_event = 1'b1;
          result.next.stream_open = 1'b1;
          result.next.have_region = 1'b0;
          result.next.ccol_closed = 1'b0;
        end

        // Region
        if (slot.has_region) begin
          result.ok = result.ok && result.next.in_event;
          if (result.next.have_region) begin
            result.ok = result.ok &&
                ({slot.ccol, slot.qrow} > {result.next.ccol, result.next.qrow}) &&
                !(result.next.ccol_closed && (slot.ccol == result.next.ccol));
          end
          result.next.have_region = 1'b1;
          result.next.ccol = slot.ccol;
          result.next.qrow = slot.qrow;
          result.next.ccol_closed = seg_last[k];
        end

        // Event end
        result.ok = result.ok && (slot.ev_end || (!slot.ev_trunc && !slot.stream_end));
        if (slot.ev_end) begin
          result.ok = result.ok && result.next.in_event;
          result.next.in_event = 1'b0;
          result.next.have_region = 1'b0;
          result.next.ccol_closed = 1'b0;
          if (slot.stream_end) begin
            result.next.stream_open = 1'b0;
            ended = 1'b1;
          end
        end
      end
    end
    return result;
  endfunction

  localparam int unsigned FV_HITS_W = $clog2(HITMAP_W + 1);

  function automatic logic [FV_HITS_W-1:0] hit_count(input sby_slot_t slot);
    return slot.has_region ? FV_HITS_W'($countones(slot.hitmap)) : '0;
  endfunction

endpackage
