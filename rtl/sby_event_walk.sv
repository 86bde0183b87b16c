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
    input  logic       [NUM_GROUPS-1:0]                    i_passed,
    input  logic       [NUM_GROUPS-1:0]                    i_eoc_empty,
    output logic       [NUM_GROUPS-1:0][EOC_VIEW-1:0]      o_take,
    output logic       [NUM_GROUPS-1:0][EOC_VIEW-1:0]      o_take_region,
    output logic       [NUM_GROUPS-1:0][EOC_VIEW-1:0][1:0] o_position,
    output logic       [           2:0]                    o_regions,
    output logic       [           2:0]                    o_total,
    output logic                                           o_flags,
    output logic       [   GROUP_W-1:0]                    o_stop,
    output logic                                           o_complete
);

  localparam int unsigned SUM_W = 4;  // base plus regions, compared with the beat size
  localparam int unsigned CNT_W = 3;  // regions, saturated at BEAT_SLOTS + 1
  localparam logic [CNT_W-1:0] CNT_SAT = CNT_W'(BEAT_SLOTS + 1);
  localparam int unsigned SLOT_IDX_W = 2;
  localparam int unsigned LEVELS = $clog2(NUM_GROUPS);

  function automatic logic [CNT_W-1:0] sat_add(input logic [CNT_W-1:0] a,
                                               input logic [CNT_W-1:0] b);
    logic [CNT_W:0] sum;
    sum = {1'b0, a} + {1'b0, b};
    sat_add = (sum > {1'b0, CNT_SAT}) ? CNT_SAT : sum[CNT_W-1:0];
  endfunction

  // SEGMENT DECISION
  logic [NUM_GROUPS-1:0][EOC_VIEW-1:0] mine;
  logic [NUM_GROUPS-1:0][EOC_VIEW-1:0] is_region;
  logic [NUM_GROUPS-1:0][EOC_VIEW-1:0][CNT_W-1:0] regions_before;
  logic [NUM_GROUPS-1:0][CNT_W-1:0] seg_regions;
  logic [NUM_GROUPS-1:0] shown;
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
        seg_regions[g] = seg_regions[g] + CNT_W'(is_region[g][j]);
        seg_done[g] = seg_done[g] | (mine[g][j] && i_ent[g][j].seg_end);
      end
      shown[g] = mine[g][0];
      seg_empty[g] = !shown[g] && i_passed[g] && (i_eoc_empty[g] || i_ent_valid[g][0]);
      skip[g] = GROUP_W'(g) < i_first_group;
      decided[g] = skip[g] || (i_usable[g] && (seg_empty[g] || (shown[g] && seg_done[g])));
    end
  end

  // REGION PREFIX
  // Parallel prefix over the groups, so the walk depth grows with the log
  // of the group count. A group fits while the regions before it plus its
  // own leave the sum within the beat, and since the sums only grow, a group
  // is reached when every earlier group is decided and its own prefix fits.
  logic [LEVELS:0][NUM_GROUPS-1:0][CNT_W-1:0] prefix;
  logic [NUM_GROUPS:0][CNT_W-1:0] earlier;
  logic [NUM_GROUPS:0] all_decided;
  logic [NUM_GROUPS:0] reach;

  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_prefix
    assign prefix[0][g] = (skip[g] || !i_usable[g]) ? '0 : seg_regions[g];
    for (genvar l = 0; l < LEVELS; l++) begin : g_level
      if (g >= (1 << l)) begin : g_add
        assign prefix[l+1][g] = sat_add(prefix[l][g], prefix[l][g-(1<<l)]);
      end else begin : g_pass
        assign prefix[l+1][g] = prefix[l][g];
      end
    end
    assign earlier[g+1] = prefix[LEVELS][g];
    assign all_decided[g+1] = all_decided[g] && decided[g];
  end

  assign earlier[0] = '0;
  assign all_decided[0] = 1'b1;

  for (genvar g = 0; g <= NUM_GROUPS; g++) begin : g_reach
    assign reach[g] = i_enable && all_decided[g] &&
        ((SUM_W'(i_base) + SUM_W'(earlier[g])) <= SUM_W'(BEAT_SLOTS));
  end

  // PICK
  logic [NUM_GROUPS-1:0][EOC_VIEW-1:0][SUM_W-1:0] slot_sum;
  logic [BEAT_SLOTS-1:0] occupied;

  always_comb begin
    o_flags  = 1'b0;
    occupied = '0;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      for (int j = 0; j < EOC_VIEW; j++) begin
        slot_sum[g][j] = SUM_W'(i_base) + SUM_W'(earlier[g]) + SUM_W'(regions_before[g][j]);
        o_take[g][j] = reach[g] && !skip[g] && i_usable[g] && mine[g][j] &&
            ((slot_sum[g][j] + SUM_W'(is_region[g][j])) <= SUM_W'(BEAT_SLOTS));
        o_take_region[g][j] = o_take[g][j] && is_region[g][j];
        o_position[g][j] = slot_sum[g][j][SLOT_IDX_W-1:0];
        o_flags = o_flags | (o_take[g][j] && i_ent[g][j].flag_only);
        for (int k = 0; k < BEAT_SLOTS; k++) begin
          occupied[k] = occupied[k] | (o_take_region[g][j] && (o_position[g][j] == 2'(k)));
        end
      end
    end

    o_regions = '0;
    for (int k = 0; k < BEAT_SLOTS; k++) begin
      o_regions = o_regions + 3'(occupied[k]);
    end

    // The walk stops at the last group it reaches
    o_stop = i_first_group;
    for (int g = NUM_GROUPS - 1; g >= 0; g--) begin
      if (reach[g] && !reach[g+1]) begin
        o_stop = GROUP_W'(g);
      end
    end
  end

  // Exact whenever the walk completes, since every region then fits
  assign o_total = earlier[NUM_GROUPS];
  assign o_complete = reach[NUM_GROUPS];

endmodule
