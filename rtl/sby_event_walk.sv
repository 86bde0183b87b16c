// Segment decision and region pick of one event over the eight group views.
module sby_event_walk
  import sby_pkg::*;
(
    input  itagl_t                                         i_itag,
    input  logic                                           i_enable,
    input  logic       [   GROUP_W-1:0]                    i_first_group,
    input  logic       [NUM_GROUPS-1:0]                    i_usable,
    input  logic       [           2:0]                    i_base,
    input  logic       [NUM_GROUPS-1:0][EOC_VIEW-1:0]      i_ent_valid,
    input  sby_entry_t [NUM_GROUPS-1:0][EOC_VIEW-1:0]      i_ent,
    input  logic       [NUM_GROUPS-1:0][EOC_VIEW-1:0]      i_ended_before,
    input  itagl_t     [NUM_GROUPS-1:0]                    i_commit_ptr,
    input  logic       [NUM_GROUPS-1:0]                    i_eoc_empty,
    output logic       [NUM_GROUPS-1:0][EOC_VIEW-1:0]      o_take,
    output logic       [NUM_GROUPS-1:0][EOC_VIEW-1:0]      o_take_region,
    output logic       [NUM_GROUPS-1:0][EOC_VIEW-1:0][1:0] o_position,
    output logic       [           2:0]                    o_regions,
    output logic                                           o_flags,
    output logic       [   GROUP_W-1:0]                    o_stop,
    output logic                                           o_complete
);

  localparam int unsigned SUM_W = 6;  // regions counted over all views
  localparam int unsigned SLOT_CNT_W = 3;
  localparam int unsigned SLOT_IDX_W = 2;

  // SEGMENT DECISION
  logic [NUM_GROUPS-1:0][EOC_VIEW-1:0] mine;
  logic [NUM_GROUPS-1:0][EOC_VIEW-1:0] is_region;
  logic [NUM_GROUPS-1:0][EOC_VIEW-1:0][SLOT_CNT_W-1:0] regions_before;
  logic [NUM_GROUPS-1:0][SLOT_CNT_W-1:0] seg_regions;
  logic [NUM_GROUPS-1:0] shown;
  logic [NUM_GROUPS-1:0] passed;
  logic [NUM_GROUPS-1:0] seg_empty;
  logic [NUM_GROUPS-1:0] seg_done;
  logic [NUM_GROUPS-1:0] skip;
  logic [NUM_GROUPS-1:0] decided;

  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      seg_regions[g] = '0;
      seg_done[g] = 1'b0;
      for (int j = 0; j < EOC_VIEW; j++) begin
        mine[g][j] = i_ent_valid[g][j] && (i_ent[g][j].itag == i_itag) && !i_ended_before[g][j];
        is_region[g][j] = mine[g][j] && !i_ent[g][j].flag_only;
        regions_before[g][j] = seg_regions[g];
        seg_regions[g] = seg_regions[g] + SLOT_CNT_W'(is_region[g][j]);
        seg_done[g] = seg_done[g] | (mine[g][j] && i_ent[g][j].seg_end);
      end
      shown[g] = mine[g][0];
      passed[g] = itag_older(i_itag, i_commit_ptr[g]);
      seg_empty[g] = !shown[g] && passed[g] && (i_eoc_empty[g] || i_ent_valid[g][0]);
      skip[g] = GROUP_W'(g) < i_first_group;
      decided[g] = skip[g] || (i_usable[g] && (seg_empty[g] || (shown[g] && seg_done[g])));
    end
  end

  // WALK IN GROUP ORDER
  logic [NUM_GROUPS:0][SUM_W-1:0] base;
  logic [NUM_GROUPS:0] reach;
  logic [NUM_GROUPS-1:0] group_ok;

  logic [SUM_W-1:0] running_base;
  logic running_reach;

  always_comb begin
    running_base  = SUM_W'(i_base);
    running_reach = i_enable;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      base[g] = running_base;
      reach[g] = running_reach;
      running_base = running_base + ((skip[g] || !i_usable[g]) ? '0 : SUM_W'(seg_regions[g]));
      group_ok[g] = decided[g] && (running_base <= SUM_W'(BEAT_SLOTS));
      running_reach = running_reach && group_ok[g];
    end
    base[NUM_GROUPS]  = running_base;
    reach[NUM_GROUPS] = running_reach;
  end

  // PICK
  logic [NUM_GROUPS-1:0][EOC_VIEW-1:0][SUM_W-1:0] slot_sum;

  always_comb begin
    o_regions = '0;
    o_flags   = 1'b0;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      for (int j = 0; j < EOC_VIEW; j++) begin
        slot_sum[g][j] = base[g] + SUM_W'(regions_before[g][j]);
        o_take[g][j] = reach[g] && !skip[g] && i_usable[g] && mine[g][j] &&
            ((slot_sum[g][j] + SUM_W'(is_region[g][j])) <= SUM_W'(BEAT_SLOTS));
        o_take_region[g][j] = o_take[g][j] && is_region[g][j];
        o_position[g][j] = slot_sum[g][j][SLOT_IDX_W-1:0];
        o_regions = o_regions + SLOT_CNT_W'(o_take_region[g][j]);
        o_flags = o_flags | (o_take[g][j] && i_ent[g][j].flag_only);
      end
    end

    o_stop = i_first_group;
    for (int g = NUM_GROUPS - 1; g >= 0; g--) begin
      if (reach[g] && !group_ok[g]) begin
        o_stop = GROUP_W'(g);
      end
    end
  end

  assign o_complete = reach[NUM_GROUPS];

endmodule
