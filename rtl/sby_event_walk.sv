// Segment decision and region pick of one event over the eight group views.
module sby_event_walk
  import sby_pkg::*;
#(
    // The group count shadows the package value so that a reduced build
    // keeps the package names.
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned NUM_GROUPS = sby_pkg::NUM_GROUPS,
    parameter int unsigned FIRST_BASE = 0,  // slots taken before the event
    parameter int unsigned BASES = 1,  // picks made for FIRST_BASE and up
    localparam int unsigned GROUP_W = $clog2(NUM_GROUPS)
    /* verilator lint_on VARHIDDEN */
) (
    input  logic                                                      i_enable,
    input  logic       [   GROUP_W-1:0]                               i_first_group,
    input  logic       [NUM_GROUPS-1:0]                               i_usable,
    input  logic       [NUM_GROUPS-1:0][  EOC_VIEW-1:0]               i_ent_valid,
    input  logic       [NUM_GROUPS-1:0][  EOC_VIEW-1:0]               i_owned,
    input  sby_entry_t [NUM_GROUPS-1:0][  EOC_VIEW-1:0]               i_ent,
    input  logic       [NUM_GROUPS-1:0][  EOC_VIEW-1:0]               i_ended_before,
    input  logic       [NUM_GROUPS-1:0]                               i_passed,
    input  logic       [NUM_GROUPS-1:0]                               i_eoc_empty,
    output logic       [     BASES-1:0][NUM_GROUPS-1:0][EOC_VIEW-1:0] o_take,
    output logic       [NUM_GROUPS-1:0][  EOC_VIEW-1:0][         1:0] o_position,
    output logic       [     BASES-1:0][           2:0]               o_regions,
    output logic       [  BEAT_SLOTS:0]                               o_total,
    output logic       [     BASES-1:0]                               o_flags,
    output logic       [     BASES-1:0][   GROUP_W-1:0]               o_stop,
    output logic       [     BASES-1:0]                               o_complete
);

  // Region counts are unary (bit i set when the count exceeds i) and
  // saturate at BEAT_SLOTS + 1, so a sum is an AND-OR and a bound test is
  // one bit.
  localparam int unsigned FILL_W = BEAT_SLOTS + 1;
  localparam int unsigned FILL_CNT_W = $clog2(FILL_W + 1);
  localparam int unsigned SLOT_IDX_W = 2;
  localparam int unsigned LEVELS = $clog2(NUM_GROUPS);

  function automatic logic [FILL_W-1:0] unary_add(input logic [FILL_W-1:0] a,
                                                  input logic [FILL_W-1:0] b);
    logic [FILL_W-1:0] sum;
    for (int i = 0; i < FILL_W; i++) begin
      sum[i] = a[i] || b[i];
      for (int m = 0; m < i; m++) begin
        sum[i] = sum[i] || (a[m] && b[i-1-m]);
      end
    end
    return sum;
  endfunction

  // SEGMENT DECISION
  logic [NUM_GROUPS-1:0][EOC_VIEW-1:0] mine;
  logic [NUM_GROUPS-1:0][EOC_VIEW-1:0] is_region;
  logic [NUM_GROUPS-1:0][FILL_W-1:0] seg_regions;
  logic [NUM_GROUPS-1:0] shown;
  logic [NUM_GROUPS-1:0] seg_empty;
  logic [NUM_GROUPS-1:0] seg_done;
  logic [NUM_GROUPS-1:0] skip;
  logic [NUM_GROUPS-1:0] decided;

  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      seg_done[g] = 1'b0;
      for (int j = 0; j < EOC_VIEW; j++) begin
        mine[g][j] = i_ent_valid[g][j] && i_owned[g][j] && !i_ended_before[g][j];
        is_region[g][j] = mine[g][j] && !i_ent[g][j].flag_only;
        seg_done[g] = seg_done[g] | (mine[g][j] && i_ent[g][j].seg_end);
      end

      // The event's entries open the view and only its last can be flag-only,
      // so the region flags already are the unary count.
      seg_regions[g] = FILL_W'(is_region[g]);
      shown[g] = mine[g][0];
      seg_empty[g] = !shown[g] && (i_eoc_empty[g] || i_ent_valid[g][0]);
      skip[g] = GROUP_W'(g) < i_first_group;

      // A shown segment end also waits for the committed pointer, so the head
      // never passes a group's committed pointer, and the equality tests on
      // that pointer stay valid.
      decided[g] = skip[g] ||
          (i_usable[g] && i_passed[g] && (seg_empty[g] || (shown[g] && seg_done[g])));
    end
  end

  // REGION PREFIX
  // Parallel prefix over the groups, so the walk depth grows with the log
  // of the group count. A group fits while the regions before it plus its
  // own leave the sum within the beat, and since the sums only grow, a group
  // is reached when every earlier group is decided and its own prefix fits.
  // No base enters the prefix, because the next walk's base comes from the
  // head walk's total.
  logic [LEVELS:0][NUM_GROUPS-1:0][FILL_W-1:0] prefix;
  logic [NUM_GROUPS:0][FILL_W-1:0] earlier;
  logic [NUM_GROUPS:0] all_decided;

  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_prefix
    assign prefix[0][g] = (skip[g] || !i_usable[g]) ? '0 : seg_regions[g];
    for (genvar l = 0; l < LEVELS; l++) begin : g_level
      if (g >= (1 << l)) begin : g_add
        assign prefix[l+1][g] = unary_add(prefix[l][g], prefix[l][g-(1<<l)]);
      end else begin : g_pass
        assign prefix[l+1][g] = prefix[l][g];
      end
    end
    assign earlier[g+1] = prefix[LEVELS][g];
    assign all_decided[g+1] = all_decided[g] && decided[g];
  end

  assign earlier[0] = '0;
  assign all_decided[0] = 1'b1;

  // PICK FOR EVERY BASE
  // The walk picks for each number of slots that can be taken before the
  // event, so the caller chooses among finished picks late in the cycle and
  // the base never reaches the prefix. A constant base turns the add into a
  // shift of the prefix bits. Entry j of an event's segment has j regions
  // before it in the group, so a region fits while the fill is at most
  // BEAT_SLOTS - 1 - j and the flag-only entry while it is at most
  // BEAT_SLOTS - j.
  logic [NUM_GROUPS-1:0][FILL_CNT_W-1:0] earlier_count;

  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      earlier_count[g] = FILL_CNT_W'($countones(earlier[g]));
      for (int j = 0; j < EOC_VIEW; j++) begin
        o_position[g][j] = SLOT_IDX_W'(earlier_count[g] + FILL_CNT_W'(j));
      end
    end
  end

  for (genvar b = 0; b < BASES; b++) begin : g_base
    localparam logic [FILL_W-1:0] BASE_FILL = FILL_W'((1 << (FIRST_BASE + b)) - 1);

    logic [NUM_GROUPS:0][FILL_W-1:0] fill;  // base plus earlier groups
    logic [NUM_GROUPS:0] reach;
    logic [NUM_GROUPS-1:0][EOC_VIEW-1:0] fits;
    logic [NUM_GROUPS-1:0][EOC_VIEW-1:0] take_region;
    logic [BEAT_SLOTS-1:0] occupied;

    for (genvar g = 0; g <= NUM_GROUPS; g++) begin : g_reach
      assign fill[g]  = unary_add(BASE_FILL, earlier[g]);
      assign reach[g] = i_enable && all_decided[g] && !fill[g][BEAT_SLOTS];
    end

    always_comb begin
      o_flags[b] = 1'b0;
      occupied   = '0;
      for (int g = 0; g < NUM_GROUPS; g++) begin
        for (int j = 0; j < EOC_VIEW; j++) begin
          fits[g][j] = is_region[g][j] ? !fill[g][BEAT_SLOTS-1-j] : !fill[g][BEAT_SLOTS-j];
          o_take[b][g][j] = reach[g] && !skip[g] && i_usable[g] && mine[g][j] && fits[g][j];
          take_region[g][j] = o_take[b][g][j] && is_region[g][j];
          o_flags[b] = o_flags[b] | (o_take[b][g][j] && i_ent[g][j].flag_only);
          for (int k = 0; k < BEAT_SLOTS; k++) begin
            occupied[k] = occupied[k] | (take_region[g][j] && (o_position[g][j] == 2'(k)));
          end
        end
      end

      o_regions[b] = '0;
      for (int k = 0; k < BEAT_SLOTS; k++) begin
        o_regions[b] = o_regions[b] + 3'(occupied[k]);
      end

      // The walk stops at the last group it reaches
      o_stop[b] = i_first_group;
      for (int g = NUM_GROUPS - 1; g >= 0; g--) begin
        if (reach[g] && !reach[g+1]) begin
          o_stop[b] = GROUP_W'(g);
        end
      end
    end

    assign o_complete[b] = reach[NUM_GROUPS];
  end

  // Exact whenever the walk completes, since every region then fits
  assign o_total = earlier[NUM_GROUPS];

endmodule
